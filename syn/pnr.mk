# Layout of the synthesis parts through the OpenROAD flow (ASAP7)
PNR_PARTS := ctl dp_stage lp_stage
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 4

# Top of each part, and the lane count it is laid out at. A part past about
# 60,000 cells does not fit the 24 GB of the build machine. The control part
# at 16 lanes placed and routed globally, but its detailed route needed more
# than 24 GB, so it is laid out at 4 lanes.
PNR_TOP_ctl := erm_ctl
PNR_TOP_dp_stage := erm_syn_stage
PNR_TOP_lp_stage := erm_syn_stage
PNR_LANES_dp_stage := 1
PNR_LANES_lp_stage := 1
PNR_LANES_ctl := 4

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/$* ERM_PART=$* \
	NUM_CORES=$(PNR_CORES) $(if $(PNR_LANES_$*),ERM_LANES=$(PNR_LANES_$*))

.PHONY: pnr

# One part at a time, because two at once do not fit in memory
pnr:
	@status=0; for part in $(or $(ERM_PART),$(PNR_PARTS)); do \
		$(MAKE) --no-print-directory pnr-$$part || status=1; \
	done; exit $$status

# Yosys abc hangs with a long TMPDIR
pnr-%:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		(echo "pnr: FLOW_HOME does not name an OpenROAD flow"; exit 1)
	@test -n "$(PNR_TOP_$*)" || (echo "pnr: unknown part $*"; exit 1)
	@mkdir -p $(PNR_DIR)/$*
	TMPDIR=/tmp $(PNR_FLOW) finish > $(PNR_DIR)/$*/flow.log 2>&1 || \
		(tail -30 $(PNR_DIR)/$*/flow.log; exit 1)
	TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr.tcl RUN_LOG_NAME_STEM=erm_pnr \
		> $(PNR_DIR)/$*/erm_pnr.log 2>&1
	$(PYTHON) syn/pnr_check.py $(PNR_DIR)/$* $* $(PNR_TOP_$*)

# Gate-level checks of the control part netlist
GATE_DIR := $(abspath $(BUILD))/gate
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
GATE_ICARUS_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_LIBS = $(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk ERM_PART=ctl NUM_CORES=$(PNR_CORES)
GATE_NETLIST = $(1)/results/asap7/erm_ctl/base/1_2_yosys.v

# Synthesis of the control part for a gate-level check. The flow rebuilds its
# netlist when an RTL file changes, but not for the included definitions, the
# config or the SDC, so a netlist older than any of them is cleaned first.
# Arguments: work folder, log, flow variables.
define GATE_SYNTH
	@mkdir -p $(GATE_DIR)
	@netlist=$(call GATE_NETLIST,$(1)); \
		if [ -f $$netlist ] && [ -n "$$(find syn/config.mk syn/erm_syn.sdc $(wildcard rtl/*.vh) -newer $$netlist)" ]; then \
		$(GATE_FLOW) WORK_HOME=$(1) $(3) clean_synth > $(2) 2>&1; fi
	$(GATE_FLOW) WORK_HOME=$(1) $(3) synth > $(2) 2>&1 || (tail -30 $(2); exit 1)
endef

.PHONY: gate-reset gate-rows gate-rows-lp gate-ctl gate-ctl-lp gate-check-flow

gate-check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		(echo "gate: FLOW_HOME does not name an OpenROAD flow"; exit 1)

# The layout part (LP, 16 lanes) from an unknown state through reset in
# Icarus, with the platform's cell models. The netlist is the one of make
# synth-ctl.
gate-reset: gate-check-flow
	$(call GATE_SYNTH,$(abspath $(BUILD))/synth/ctl,$(GATE_DIR)/ctl_lp.log,)
	@mkdir -p $(GATE_DIR)/reset
	@awk '/^module erm_ctl\(/, /^endmodule/' $(call GATE_NETLIST,$(abspath $(BUILD))/synth/ctl) | \
		sed -n 's/^ *output \(\[[0-9:]*\] \)\{0,1\}\([a-z_0-9]*\);$$/\2/p' | sort > $(GATE_DIR)/reset/ports.txt
	@sed -n 's/^ *check_\(control\|data\)("\([a-z_0-9]*\)".*/\2/p' dv/gate/tb_gate_reset.v | sort \
		> $(GATE_DIR)/reset/checked.txt
	@test -s $(GATE_DIR)/reset/ports.txt && cmp -s $(GATE_DIR)/reset/ports.txt $(GATE_DIR)/reset/checked.txt || \
		(echo "gate-reset: the testbench does not check exactly the outputs of erm_ctl"; \
		diff $(GATE_DIR)/reset/ports.txt $(GATE_DIR)/reset/checked.txt; exit 1)
	iverilog -g2005 -s tb_gate_reset -o $(GATE_DIR)/reset/tb_gate_reset dv/gate/tb_gate_reset.v \
		$(call GATE_NETLIST,$(abspath $(BUILD))/synth/ctl) $(GATE_ICARUS_MODELS) $(wildcard syn/models/*.v) \
		> $(GATE_DIR)/reset/build.log 2>&1 || (tail -30 $(GATE_DIR)/reset/build.log; exit 1)
	cd $(GATE_DIR)/reset && vvp -n tb_gate_reset > run.log 2>&1; status=$$?; tail -5 run.log; \
		[ $$status -eq 0 ] && [ "$$(grep -v 'finish called' run.log | tail -1)" = "TEST PASSED" ]

# The netlist beside its RTL in the top-level testbench of its build. The
# platform's cell models are UDP tables, which Verilator does not read, so the
# cells are modelled from their Liberty functions by Yosys. Arguments: build
# folder, synthesis work folder, file lists, parameters, test.
#
# VFLAGS lets warnings pass, so width and port connection warnings are made
# errors here. A netlist port that differs in width from the lockstep's wire
# then fails the build. The waivers of the netlist, cell models and top-level
# testbench are in the lockstep's configuration file, each by rule and file.
GATE_VFLAGS := -Werror-WIDTHEXPAND -Werror-WIDTHTRUNC -Werror-PINMISSING -Werror-IMPLICIT \
	dv/gate/erm_gate_lockstep.vlt

define GATE_LOCKSTEP
	@mkdir -p $(1)/run
	sed 's/^module erm_ctl(/module erm_ctl_netlist(/' $(call GATE_NETLIST,$(2)) > $(1)/erm_ctl_netlist.v
	grep -q '^module erm_ctl_netlist(' $(1)/erm_ctl_netlist.v
	TMPDIR=/tmp $(YOSYS) -q -p 'read_liberty -ignore_miss_func $(GATE_LIBS); write_verilog -noattr $(1)/asap7_cells.v'
	start=$$(date +%s); \
	$(VERILATOR) $(VFLAGS) $(GATE_VFLAGS) $(addprefix -f ,$(3)) \
		dv/gate/erm_gate_lockstep.sv $(1)/erm_ctl_netlist.v $(1)/asap7_cells.v \
		$(wildcard syn/models/*.v) --top-module erm_tb_top $(4) \
		-Mdir $(1)/obj -o erm_tb_top > $(1)/build.log 2>&1 \
		&& echo "Verilator step and C++ compile $$(($$(date +%s) - start)) s" >> $(1)/build.log \
		|| (tail -40 $(1)/build.log; exit 1)
	@cd $(1)/run && ../obj/erm_tb_top $(RUN_FLAGS) \
		+vec=$(abspath $(BUILD)/vectors/$(TOP_VEC_$(5)).vec) $(TOP_ARGS_$(5)) \
		> run.log 2>&1; status=$$?; \
		grep -v '^- ' run.log | tail -6; $(SVA_VERDICT); \
		[ $$status -eq 0 ] && [ "$$(grep -v '^- \|^gate: compared' run.log | tail -1)" = "TEST PASSED" ] && \
		grep -Eq '^gate: compared [0-9]+ cycles, [1-9][0-9]* A rows, [1-9][0-9]* C rows, [1-9][0-9]* result beats, [1-9][0-9]* held B writes' run.log || \
		(echo "TEST FAILED: no pass, or a compare count of rows, beats or B writes is missing or zero"; exit 1)
endef

# DP control part at 4 lanes
GATE_TEST ?= dp_directed

gate-ctl: gate-check-flow venv $(BUILD)/vectors/$(TOP_VEC_$(GATE_TEST)).vec
	$(call GATE_SYNTH,$(GATE_DIR)/ctl_dp,$(GATE_DIR)/ctl_dp.log,ERM_VARIANT=1 ERM_LANES=4)
	$(call GATE_LOCKSTEP,$(GATE_DIR)/top_dp,$(GATE_DIR)/ctl_dp,$(TOP_FILE_LISTS_DP),$(DP_PARAMS),$(GATE_TEST))

# The netlist beside its RTL in Icarus with the platform's cell models, over
# two instructions (one with C = 0), without the stage array. Rows are compared
# with === so that a register never loaded shows as X in both copies.
# Arguments: run folder, synthesis work folder, file list, parameters.
define GATE_ROWS
	@mkdir -p $(1)
	sed 's/^module erm_ctl(/module erm_ctl_netlist(/' $(call GATE_NETLIST,$(2)) > $(1)/erm_ctl_netlist.v
	grep -q '^module erm_ctl_netlist(' $(1)/erm_ctl_netlist.v
	iverilog -g2005 -s tb_gate_rows $(4) -Irtl -o $(1)/tb_gate_rows dv/gate/tb_gate_rows.v \
		$(filter-out +%,$(shell cat $(3))) $(1)/erm_ctl_netlist.v \
		$(GATE_ICARUS_MODELS) $(wildcard syn/models/*.v) > $(1)/build.log 2>&1 || \
		(tail -30 $(1)/build.log; exit 1)
	cd $(1) && vvp -n tb_gate_rows > run.log 2>&1; status=$$?; tail -5 run.log; \
		[ $$status -eq 0 ] && [ "$$(grep -v 'finish called' run.log | tail -1)" = "TEST PASSED" ]
endef

gate-rows: gate-check-flow
	$(call GATE_SYNTH,$(GATE_DIR)/ctl_dp,$(GATE_DIR)/ctl_dp.log,ERM_VARIANT=1 ERM_LANES=4)
	$(call GATE_ROWS,$(GATE_DIR)/rows,$(GATE_DIR)/ctl_dp,$(DP_FILES),)

gate-rows-lp: gate-check-flow
	$(call GATE_SYNTH,$(abspath $(BUILD))/synth/ctl,$(GATE_DIR)/ctl_lp.log,)
	$(call GATE_ROWS,$(GATE_DIR)/rows_lp,$(abspath $(BUILD))/synth/ctl,$(LP_FILES),-Ptb_gate_rows.VARIANT=0 -Ptb_gate_rows.LANES=16)

# LP control part at 16 lanes, the netlist of make gate-reset. Its Verilator
# step is the LP top's and needs as much memory.
GATE_TEST_LP ?= bf16_directed

gate-ctl-lp: gate-check-flow venv $(BUILD)/vectors/$(TOP_VEC_$(GATE_TEST_LP)).vec
	$(call GATE_SYNTH,$(abspath $(BUILD))/synth/ctl,$(GATE_DIR)/ctl_lp.log,)
	$(call GATE_LOCKSTEP,$(GATE_DIR)/top_lp,$(abspath $(BUILD))/synth/ctl,$(TOP_FILE_LISTS),,$(GATE_TEST_LP))
