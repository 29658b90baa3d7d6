# Coverage of the RTL, counted by the builds and runs of make test
# Needs BUILD, PY, UNIT_TESTS and the top.mk variables.

# Flags that the unit and top-level rules add to their builds and runs. Only the design is
# counted. The LP top level leaves the cell files uninstrumented, because with them its
# Verilator step grew past the memory of the machine, and the unit runs count those files.
COV_VLT := dv/coverage/coverage.vlt
COV_VLT_TOP_LP := $(COV_VLT) dv/coverage/coverage_top_lp.vlt
COV_UNIT_COVERS := dv/coverage/erm_lp_covers.sv
COV_VFLAGS_UNIT := --coverage-line --coverage-user $(COV_VLT) $(COV_UNIT_COVERS)
COV_VFLAGS_TOP_DP := --coverage-line --coverage-user $(COV_VLT)
COV_VFLAGS_TOP_LP := --coverage-line --coverage-user $(COV_VLT_TOP_LP)
COV_RUN_FLAGS := +verilator+coverage+file+coverage.dat

# The cover points of stochastic rounding and INT4 are bound into every unit build. A bind
# to a module that a build lacks is ignored.
$(foreach unit,$(UNIT_TESTS),$(BUILD)/unit/$(unit)/obj/tb_$(unit)): $(COV_UNIT_COVERS)

COV_DIR := $(BUILD)/coverage
COV_UNIT_RUNS = $(addprefix $(BUILD)/unit/,$(UNIT_TESTS))
COV_TOP_RUNS = $(foreach test,$(TOP_TESTS_LP) $(TOP_TESTS_DP),$(TOP_RUN_$(test)))
COV_RUNS = $(addprefix unit:,$(COV_UNIT_RUNS)) \
	$(foreach test,$(TOP_TESTS_LP),lp:$(TOP_RUN_$(test))) \
	$(foreach test,$(TOP_TESTS_DP),dp:$(TOP_RUN_$(test)))

.PHONY: coverage coverage-rank

# Merge and report the data that make test left in its run folders. The annotated sources
# are written even when the report fails, to show the holes. The status file holds 0, 1
# for a target missed, or 2 for a report that could not be made whole.
coverage: venv
	rm -rf $(COV_DIR)
	$(PY) dv/coverage/report.py --dir $(COV_DIR) --runs $(COV_RUNS) --rtl $(wildcard rtl/*.v) \
		--exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
		--known-failures dv/known_failures.txt --lp-top-off dv/coverage/coverage_top_lp.vlt; \
	status=$$?; \
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 \
		$$(ls $(COV_DIR)/*.dat 2>/dev/null) > /dev/null || status=2; \
	echo $$status > $(COV_DIR)/status; exit $$status

# Top-level runs ranked by the points each adds to the unit runs, to trim the test list
coverage-rank: venv
	$(PY) dv/coverage/rank.py --rtl $(wildcard rtl/*.v) --keep $(COV_UNIT_RUNS) -- $(COV_TOP_RUNS)
