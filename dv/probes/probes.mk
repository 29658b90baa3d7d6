# Check-point tie-off probes, outside make ci

PROBE_ARGS ?=

.PHONY: probes

probes: venv
	$(PY) dv/probes/run_probes.py --out $(BUILD)/probes --jobs $(JOBS) $(PROBE_ARGS)
