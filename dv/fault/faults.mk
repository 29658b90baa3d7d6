# Fault-injection campaign and its flip library
# Needs BUILD, PYTHON, VERILATOR, VFLAGS, RUN_FLAGS, DP_PARAMS and TOP_SOURCES from the
# including Makefile.

FAULT_DIR := $(BUILD)/fault
FAULT_LIB := dv/fault/erm_flip.cpp
FAULT_VFLAGS := --vpi --public-flat-rw $(abspath $(FAULT_LIB))

# The campaign build makes only the flop names public (a .vlt file written with
# the targets), because --public-flat-rw on the whole top ran the campaign about
# four times slower. The symbol table code is still large, so it is built
# without optimization, which cuts its compile time from about an hour.
FAULT_TOP_VFLAGS := $(subst -CFLAGS -O1,,$(VFLAGS)) -MAKEFLAGS OPT_SLOW=-O0 --vpi \
	$(abspath $(FAULT_LIB))
FAULT_CLASSES := dv/fault/erm_classes.txt
FAULT_SOURCES := $(TOP_SOURCES) $(FAULT_LIB) dv/fault/erm_campaign.svh
FLOPS := $(PYTHON) dv/fault/erm_flops.py

# Builds
FAULT_RTL_lp := rtl/erm_dpas_lp.f
FAULT_RTL_dp := rtl/erm_dpas_dp.f
FAULT_PARAMS_lp := VARIANT=0 LANES=16
FAULT_PARAMS_dp := VARIANT=1 LANES=4
FAULT_LISTS_lp := rtl/erm_dpas_lp.f rtl/sva/erm_dpas_lp_sva.f dv/tb/files.f
FAULT_LISTS_dp := rtl/erm_dpas_dp.f rtl/sva/erm_dpas_dp_sva.f dv/tb/files.f
FAULT_GFLAGS_dp := $(DP_PARAMS)
FAULT_VEC_lp := fmt_random
FAULT_VEC_dp := dp_random

# Trials: the short runs are make faults-short, the full ones make faults
FAULT_SHORT_TRIALS := 300
FAULT_FULL_TRIALS := 3000
FAULT_SHORT_SEED := 101
FAULT_FULL_SEED := 202
FAULT_ARGS := +mode=campaign +stall=10 +rstall=0 +workload=6 +controlpct=20 +classevery=4 \
	+idlecycles=1000000000 +maxcycles=1000000000000

# The short runs are not in make test, because the two campaign simulators
# take longer to build than the whole CI run may take

.PHONY: fault-selftest faults faults-short fault-full-lp fault-full-dp \
	top-run-faults_short_lp top-run-faults_short_dp

# Flip library self-test on a small design of its own
fault-selftest:
	@mkdir -p $(FAULT_DIR)/selftest
	$(FLOPS) --files dv/fault/test/files.f --top flip_dut --out $(FAULT_DIR)/selftest/flops.list
	$(VERILATOR) $(VFLAGS) $(FAULT_VFLAGS) dv/fault/test/flip_dut.v dv/fault/test/tb_flip.sv \
		--top-module tb_flip -Mdir $(FAULT_DIR)/selftest/obj -o tb_flip \
		> $(FAULT_DIR)/selftest/build.log 2>&1 || (tail -40 $(FAULT_DIR)/selftest/build.log; exit 1)
	cd $(FAULT_DIR)/selftest && ./obj/tb_flip +list=flops.list > run.log 2>&1; status=$$?; \
		grep -v '^- ' run.log | tail -5; \
		[ $$status -eq 0 ] && [ "$$(grep -v '^- ' run.log | tail -1)" = "TEST PASSED" ]

# Flop list, targets and simulator of one build
define FAULT_BUILD_RULES
$(FAULT_DIR)/$(1).flops: $(wildcard rtl/*.v rtl/*.vh) $(FAULT_RTL_$(1)) dv/fault/erm_flops.py
	@mkdir -p $(FAULT_DIR)
	$(FLOPS) --files $(FAULT_RTL_$(1)) --top erm_dpas \
		$(addprefix --param ,$(FAULT_PARAMS_$(1))) --out $$@

# The .vlt file keeps its date unless a public name changes, so a new class
# or window does not rebuild the simulator
$(FAULT_DIR)/$(1).targets $(FAULT_DIR)/$(1).vlt &: $(FAULT_DIR)/$(1).flops $(FAULT_CLASSES) \
		dv/fault/erm_targets.py
	$(PYTHON) dv/fault/erm_targets.py --flops $$< --classes $(FAULT_CLASSES) --build $(1) \
		--out $(FAULT_DIR)/$(1).targets --vlt $(FAULT_DIR)/$(1).vlt

$(FAULT_DIR)/$(1)/obj/erm_tb_top: $(FAULT_SOURCES) $(FAULT_DIR)/$(1).vlt
	@mkdir -p $(FAULT_DIR)/$(1)
	$(VERILATOR) $(FAULT_TOP_VFLAGS) $(FAULT_DIR)/$(1).vlt +define+ERM_FAULT_CAMPAIGN +incdir+dv/fault \
		$(addprefix -f ,$(FAULT_LISTS_$(1))) --top-module erm_tb_top $(FAULT_GFLAGS_$(1)) \
		-Mdir $(FAULT_DIR)/$(1)/obj -o erm_tb_top > $(FAULT_DIR)/$(1)/build.log 2>&1 \
		|| (tail -40 $(FAULT_DIR)/$(1)/build.log; exit 1)
endef

$(foreach build,lp dp,$(eval $(call FAULT_BUILD_RULES,$(build))))

# Campaign run: build, run name, trials, seed, report options
define FAULT_RUN
	@mkdir -p $(FAULT_DIR)/$(1)/$(2)
	@cd $(FAULT_DIR)/$(1)/$(2) && ../obj/erm_tb_top $(RUN_FLAGS) \
		+vec=$(abspath $(BUILD)/vectors/$(FAULT_VEC_$(1)).vec) \
		+targets=$(abspath $(FAULT_DIR)/$(1).targets) +trials=$(3) +seed=$(4) $(FAULT_ARGS) \
		> run.log 2>&1; echo "simulator exit status $$?" >> run.log
	$(PYTHON) dv/fault/erm_report.py --log $(FAULT_DIR)/$(1)/$(2)/run.log \
		--targets $(FAULT_DIR)/$(1).targets --classes $(FAULT_CLASSES) --build $(1) \
		--trials $(3) $(5) > $(FAULT_DIR)/$(1)/$(2)/report.txt; \
		status=$$?; cat $(FAULT_DIR)/$(1)/$(2)/report.txt; exit $$status
endef

top-run-faults_short_lp: $(FAULT_DIR)/lp/obj/erm_tb_top $(FAULT_DIR)/lp.targets \
		$(BUILD)/vectors/$(FAULT_VEC_lp).vec
	$(call FAULT_RUN,lp,short,$(FAULT_SHORT_TRIALS),$(FAULT_SHORT_SEED),--ci)

top-run-faults_short_dp: $(FAULT_DIR)/dp/obj/erm_tb_top $(FAULT_DIR)/dp.targets \
		$(BUILD)/vectors/$(FAULT_VEC_dp).vec
	$(call FAULT_RUN,dp,short,$(FAULT_SHORT_TRIALS),$(FAULT_SHORT_SEED),--ci)

fault-full-lp: $(FAULT_DIR)/lp/obj/erm_tb_top $(FAULT_DIR)/lp.targets \
		$(BUILD)/vectors/$(FAULT_VEC_lp).vec
	$(call FAULT_RUN,lp,full,$(FAULT_FULL_TRIALS),$(FAULT_FULL_SEED),--ci --target 99)

fault-full-dp: $(FAULT_DIR)/dp/obj/erm_tb_top $(FAULT_DIR)/dp.targets \
		$(BUILD)/vectors/$(FAULT_VEC_dp).vec
	$(call FAULT_RUN,dp,full,$(FAULT_FULL_TRIALS),$(FAULT_FULL_SEED),--ci --target 99)

# Both builds, the second runs even when the first fails
faults-short:
	@status=0; for build in lp dp; do \
		$(MAKE) --no-print-directory top-run-faults_short_$$build || status=1; \
	done; exit $$status

faults:
	@status=0; for build in lp dp; do \
		$(MAKE) --no-print-directory fault-full-$$build || status=1; \
	done; exit $$status
