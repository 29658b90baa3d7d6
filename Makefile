# Ermine-DPAS build and test targets
BUILD ?= build
PYTHON ?= python3
VENV := $(BUILD)/venv
PY := $(VENV)/bin/python
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--x-initial unique --x-assign unique -Irtl -j $(JOBS) \
	-CFLAGS -O1 -OPT_FAST=-O1
RUN_FLAGS := +verilator+rand+reset+2

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint test elab venv model-check unit top-tests clean $(addprefix unit-,$(UNITS))

all: lint test elab

venv: $(VENV)/.done
$(VENV)/.done: dv/model/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/model/requirements.txt
	touch $@

# Unit testbench: dv/unit/NAME/files.f with top module tb_NAME
unit-%: venv
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
		-Mdir $(BUILD)/unit/$*/obj -o tb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit/$*/build.log; exit 1)
	cd $(BUILD)/unit/$* && PY=$(abspath $(PY)) ROOT=$(CURDIR) \
		./obj/tb_$* $(RUN_FLAGS) +root=$(CURDIR) +build=$(abspath $(BUILD)/unit/$*) \
		> run.log 2>&1; status=$$?; tail -5 run.log; \
		grep -q '^TEST PASSED' run.log && [ $$status -eq 0 ]

clean:
	rm -rf $(BUILD)
