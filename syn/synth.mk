# Synthesis and pre-placement timing of the lane cells, the layout parts and
# the full-size tops (OpenROAD flow, ASAP7). The cells come first, because
# the tops read their timing models.
SYN_CELLS := cell_lp cell_dp
SYN_TOPS := lp_top dp_top
SYN_PARTS := $(SYN_CELLS) lp_stage dp_stage ctl $(SYN_TOPS)
SYN_DIR := $(abspath $(BUILD))/synth
SYN_CORES ?= 3
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_DIR)/$* ERM_PART=$* \
	NUM_CORES=$(SYN_CORES)
syn_model = $(SYN_DIR)/$(1)/erm_$(1)_model.lib
syn_results = $(SYN_DIR)/$(1)/results/asap7/erm_$(1)/base

# Flops of the RTL that synthesis started from, for the count of the voted copies
syn_rtl_flops = read_rtlil $(1)/$(2)/results/asap7/erm_$(2)/base/1_1_yosys_canonicalize.rtlil; \
	proc; select t:$$*dff* t:$$*dff* %x:+[Q]; write_json -selected $(1)/$(2)/rtl_flops.json

.PHONY: synth

synth: $(addprefix synth-,$(SYN_PARTS))
	$(PYTHON) syn/report.py $(SYN_DIR) $(SYN_PARTS)

# Yosys abc hangs with a long TMPDIR
synth-%:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		(echo "synth: FLOW_HOME does not name an OpenROAD flow"; exit 1)
	@mkdir -p $(SYN_DIR)/$*
	@netlist=$(SYN_DIR)/$*/results/asap7/erm_$*/base/1_2_yosys.v; \
		if [ -f $$netlist ] && [ -n "$$(find syn/config.mk syn/erm_syn.sdc -newer $$netlist)" ]; then \
		$(SYN_FLOW) clean_synth; fi
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=erm_sta \
		$(if $(filter $*,$(SYN_CELLS)),ERM_TIMING_MODEL=$(call syn_model,$*))
	@rm -f $(SYN_DIR)/$*/rtl_flops.json
	TMPDIR=/tmp $(YOSYS) -q -p '$(call syn_rtl_flops,$(SYN_DIR),$*)'
	$(PYTHON) syn/report.py $(SYN_DIR) $*

# A full-size top is synthesized with its lane cell as a black box, which
# leaves no layout view for the flow's database, so OpenSTA times the netlist
# with the cell's timing model in place of the cell. The black box costs as
# many gates as the cell part has cells.
syn_top_cell = $(patsubst %_top,cell_%,$(1))

# The black-box cells keep the shared localparams as instance parameters,
# which the OpenSTA netlist reader does not take, so the timed copy drops them
define SYN_STRIP_PARAMETERS
import re, sys
text = open(sys.argv[1]).read()
text, count = re.subn(r"^(\s*erm_cell_\w+) #\(\n.*?^\s*\) ", r"\1 ", text, flags=re.M | re.S)
if count == 0:
    sys.exit("synth: no lane cell instance in " + sys.argv[1])
open(sys.argv[2], "w").write(text)
endef
export SYN_STRIP_PARAMETERS
syn_cell_count = awk '/=== design hierarchy ===/ { found = 1 } found && $$NF == "erm_$(1)" { print $$1; exit }' \
	$(SYN_DIR)/$(1)/reports/asap7/erm_$(1)/base/synth_stat.txt

$(addprefix synth-,$(SYN_TOPS)): synth-%:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		(echo "synth: FLOW_HOME does not name an OpenROAD flow"; exit 1)
	@test -f $(call syn_model,$(call syn_top_cell,$*)) || \
		(echo "synth-$*: no timing model, run synth-$(call syn_top_cell,$*) first"; exit 1)
	@netlist=$(call syn_results,$*)/1_2_yosys.v; \
		if [ -f $$netlist ] && [ -n "$$(find syn/config.mk syn/erm_syn.sdc -newer $$netlist)" ]; then \
		$(SYN_FLOW) clean_synth; fi
	cost=$$($(call syn_cell_count,$(call syn_top_cell,$*))); \
		TMPDIR=/tmp $(SYN_FLOW) ERM_BLACKBOX_COST=$$cost $(call syn_results,$*)/1_2_yosys.v
	@rm -f $(SYN_DIR)/$*/reports/asap7/erm_$*/base/erm_sta.rpt
	$(PYTHON) -c "$$SYN_STRIP_PARAMETERS" $(call syn_results,$*)/1_2_yosys.v $(SYN_DIR)/$*/sta_netlist.v
	ERM_STA_NETLIST=$(SYN_DIR)/$*/sta_netlist.v ERM_STA_REPORT=$(SYN_DIR)/$*/reports/asap7/erm_$*/base/erm_sta.rpt \
		ERM_STA_LIBS="$$($(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p') \
		$(call syn_model,$(call syn_top_cell,$*))" DESIGN_NAME=erm_dpas SDC_FILE=$(CURDIR)/syn/erm_syn.sdc \
		/usr/bin/time -v sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/$*/sta.log 2>&1 \
		|| (tail -20 $(SYN_DIR)/$*/sta.log; exit 1)
	@rm -f $(SYN_DIR)/$*/rtl_flops.json
	TMPDIR=/tmp $(YOSYS) -q -p '$(call syn_rtl_flops,$(SYN_DIR),$*)'
	$(PYTHON) syn/report.py $(SYN_DIR) $*

# Check of the copy count: the control part synthesized from a copy of the RTL
# without its keep attributes must fail the count
SYN_NOKEEP := $(SYN_DIR)/nokeep
SYN_NOKEEP_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_NOKEEP)/src/syn/config.mk WORK_HOME=$(SYN_NOKEEP)/ctl ERM_PART=ctl \
	NUM_CORES=$(SYN_CORES)

.PHONY: synth-keep-check
synth-keep-check:
	rm -rf $(SYN_NOKEEP)
	mkdir -p $(SYN_NOKEEP)/src
	cp -r rtl syn $(SYN_NOKEEP)/src/
	grep -q '(\* keep \*)' $(SYN_NOKEEP)/src/rtl/erm_seq.v
	sed -i '/^ *(\* keep \*) *$$/d' $(SYN_NOKEEP)/src/rtl/*.v
	! grep -n 'keep \*)' $(SYN_NOKEEP)/src/rtl/*.v
	TMPDIR=/tmp $(SYN_NOKEEP_FLOW) synth
	TMPDIR=/tmp $(SYN_NOKEEP_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=erm_sta
	TMPDIR=/tmp $(YOSYS) -q -p '$(call syn_rtl_flops,$(SYN_NOKEEP),ctl)'
	$(PYTHON) syn/report.py $(SYN_NOKEEP) ctl > $(SYN_NOKEEP)/report.txt 2>&1; \
		status=$$?; sed -n '/^voted copies/,$$p' $(SYN_NOKEEP)/report.txt; \
		[ $$status -ne 0 ] && grep -q 'voted copies merged or removed' $(SYN_NOKEEP)/report.txt

# Staging testbench with the hold RAMs built from the macro models
SYN_RAM_SIM := $(BUILD)/unit/stage_buf_macro

.PHONY: synth-ram-sim
synth-ram-sim: venv
	@mkdir -p $(SYN_RAM_SIM)
	$(VERILATOR) $(VFLAGS) +define+ERM_RAM_MACRO $(wildcard syn/models/*.v) \
		-f dv/unit/stage_buf/files.f --top-module tb_stage_buf \
		-Mdir $(SYN_RAM_SIM)/obj -o tb_stage_buf > $(SYN_RAM_SIM)/build.log 2>&1 \
		|| (tail -40 $(SYN_RAM_SIM)/build.log; exit 1)
	cd $(SYN_RAM_SIM) && PY=$(PY) ROOT=$(CURDIR) \
		./obj/tb_stage_buf $(RUN_FLAGS) +root=$(CURDIR) +build=$(abspath $(SYN_RAM_SIM)) \
		> run.log 2>&1; status=$$?; tail -5 run.log; \
		grep -q '^TEST PASSED' run.log && [ $$status -eq 0 ]
