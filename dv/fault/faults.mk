# Fault-injection campaign
# Needs BUILD, PYTHON, RUN_FLAGS and the top-level binaries of dv/tb/top.mk
# from the including Makefile.

FAULT_DIR := $(BUILD)/fault
FAULT_CLASSES := dv/fault/erm_classes.txt
FLOPS := $(PYTHON) dv/fault/erm_flops.py

# Builds
FAULT_RTL_lp := rtl/erm_dpas_lp.f
FAULT_RTL_dp := rtl/erm_dpas_dp.f
FAULT_PARAMS_lp := VARIANT=0 LANES=16
FAULT_PARAMS_dp := VARIANT=1 LANES=4
FAULT_BIN_lp := $(TOP_BIN)
FAULT_BIN_dp := $(TOP_BIN_DP)
# Random campaigns run the first instructions of a set with bt rows in both
# builds and block-scaled rows of every MX format in the LP build
FAULT_VEC_lp := fault_kinds_lp
FAULT_VEC_dp := fault_kinds_dp

# Trials: the short runs are part of make test, the full ones are make faults
FAULT_SHORT_TRIALS := 300
FAULT_FULL_TRIALS := 3000
FAULT_SHORT_SEED := 101
FAULT_FULL_SEED := 202
# Every fourth trial, between the class draws, runs with TREADY low in half
# the cycles, so that rows wait in the result FIFO and on the port
FAULT_STALL_EVERY := 4
# The report replays the draws, so it needs the same control share and class period
FAULT_CONTROL_PERCENT := 20
FAULT_CLASS_EVERY := 4
FAULT_RUN_ARGS := +mode=campaign +stall=10 +rstall=0 +idlecycles=1000000000 +maxcycles=1000000000000
FAULT_ARGS := $(FAULT_RUN_ARGS) +controlpct=$(FAULT_CONTROL_PERCENT) \
	+classevery=$(FAULT_CLASS_EVERY) +stallevery=$(FAULT_STALL_EVERY) +stallpct=50
FAULT_ARGS_lp := $(FAULT_ARGS) +workload=8
FAULT_ARGS_dp := $(FAULT_ARGS) +workload=6

# Directed flips of the stochastic rounding registers, the sr and seed fields
# of the sideband and the INT4 dot unit, each on a live row of its kind. The
# groups take turns, so every group gets the same number of trials.
FAULT_DIRECTED_GROUPS := dv/fault/erm_directed_lp.txt
FAULT_DIRECTED_VEC := fault_mix_lp
FAULT_DIRECTED_TRIALS := 54
FAULT_DIRECTED_SEED := 303
FAULT_DIRECTED_ARGS := $(FAULT_RUN_ARGS) +workload=6 +stallevery=0 \
	+directed=$(abspath $(FAULT_DIR)/lp.directed)

# Directed flips of the DP drain, hold RAMs and last stage on rows whose
# instruction raises different flags row by row, so that a row's flags lost
# or added on the way out change a beat
FAULT_FLAGS_GROUPS := dv/fault/erm_directed_dp.txt
FAULT_FLAGS_VEC := fault_flags_dp
FAULT_FLAGS_TRIALS := 64
FAULT_FLAGS_SEED := 404
FAULT_FLAGS_ARGS := $(FAULT_RUN_ARGS) +workload=4 +stallevery=0 \
	+directed=$(abspath $(FAULT_DIR)/dp.directed)

.PHONY: fault-selftest faults faults-short fault-full-lp fault-full-dp \
	top-run-faults_short_lp top-run-faults_short_dp top-run-faults_directed_lp \
	top-run-faults_flags_dp

# Both flip mechanisms on a small design of their own: the generated flip task
# of the campaign and the VPI library of the unit testbenches
FAULT_SELF := $(FAULT_DIR)/selftest

fault-selftest:
	@mkdir -p $(FAULT_SELF)
	$(FLOPS) --files dv/fault/test/files.f --top flip_dut --out $(FAULT_SELF)/flops.list
	$(PYTHON) dv/fault/erm_flip_targets.py --flops $(FAULT_SELF)/flops.list --scope u_dut \
		--out $(FAULT_SELF)/task/erm_flip_targets.svh
	$(VERILATOR) $(VFLAGS) -I$(FAULT_SELF)/task dv/fault/test/flip_dut.v \
		dv/fault/test/tb_flip_task.sv --top-module tb_flip_task -Mdir $(FAULT_SELF)/task/obj \
		-o tb_flip_task > $(FAULT_SELF)/task/build.log 2>&1 \
		|| (tail -40 $(FAULT_SELF)/task/build.log; exit 1)
	$(VERILATOR) $(VFLAGS) --vpi --public-flat-rw dv/fault/erm_flip.cpp dv/fault/test/flip_dut.v \
		dv/fault/test/tb_flip.sv --top-module tb_flip -Mdir $(FAULT_SELF)/obj -o tb_flip \
		> $(FAULT_SELF)/build.log 2>&1 || (tail -40 $(FAULT_SELF)/build.log; exit 1)
	@cd $(FAULT_SELF) && status=0; \
	for bench in task/obj/tb_flip_task obj/tb_flip; do \
		./$$bench +list=flops.list > $$(basename $$bench).log 2>&1; bench_status=$$?; \
		grep -v '^- ' $$(basename $$bench).log | tail -3; \
		[ $$bench_status -eq 0 ] && \
			[ "$$(grep -v '^- ' $$(basename $$bench).log | tail -1)" = "TEST PASSED" ] || status=1; \
	done; exit $$status

# Flop list and targets of one build. The flop list also feeds the flip task
# of the top-level testbench.
define FAULT_BUILD_RULES
$(FAULT_DIR)/$(1).flops: $(wildcard rtl/*.v rtl/*.vh) $(FAULT_RTL_$(1)) dv/fault/erm_flops.py
	@mkdir -p $(FAULT_DIR)
	$(FLOPS) --files $(FAULT_RTL_$(1)) --top erm_dpas \
		$(addprefix --param ,$(FAULT_PARAMS_$(1))) --out $$@

$(FAULT_DIR)/$(1).targets: $(FAULT_DIR)/$(1).flops $(FAULT_CLASSES) dv/fault/erm_targets.py
	$(PYTHON) dv/fault/erm_targets.py --flops $$< --classes $(FAULT_CLASSES) --build $(1) \
		--out $$@
endef

$(foreach build,lp dp,$(eval $(call FAULT_BUILD_RULES,$(build))))

$(FAULT_DIR)/lp.directed: $(FAULT_DIR)/lp.targets $(FAULT_DIRECTED_GROUPS) dv/fault/erm_directed.py
	$(PYTHON) dv/fault/erm_directed.py --targets $< --groups $(FAULT_DIRECTED_GROUPS) --build lp \
		--out $@

$(FAULT_DIR)/dp.directed: $(FAULT_DIR)/dp.targets $(FAULT_FLAGS_GROUPS) dv/fault/erm_directed.py
	$(PYTHON) dv/fault/erm_directed.py --targets $< --groups $(FAULT_FLAGS_GROUPS) --build dp \
		--out $@

# Campaign run: build, run name, trials, seed, report options, and for other
# than the random campaigns the vector set, the plusargs and the stall period
define FAULT_RUN
	@mkdir -p $(FAULT_DIR)/$(1)/$(2)
	@cd $(FAULT_DIR)/$(1)/$(2) && start=$$$$(date +%s) && $(abspath $(FAULT_BIN_$(1))) $(RUN_FLAGS) \
		+vec=$(abspath $(BUILD)/vectors/$(or $(6),$(FAULT_VEC_$(1))).vec) \
		+targets=$(abspath $(FAULT_DIR)/$(1).targets) +trials=$(3) +seed=$(4) $(or $(7),$(FAULT_ARGS)) \
		> run.log 2>&1; echo "simulator exit status $$$$?" >> run.log; \
		echo "run time $$$$(($$$$(date +%s) - start)) s" >> run.log
	$(PYTHON) dv/fault/erm_report.py --log $(FAULT_DIR)/$(1)/$(2)/run.log \
		--targets $(FAULT_DIR)/$(1).targets --classes $(FAULT_CLASSES) --build $(1) \
		--trials $(3) --stall-every $(or $(8),$(FAULT_STALL_EVERY)) \
		--control-percent $(FAULT_CONTROL_PERCENT) --class-every $(FAULT_CLASS_EVERY) $(5) \
		> $(FAULT_DIR)/$(1)/$(2)/report.txt; \
		status=$$$$?; cat $(FAULT_DIR)/$(1)/$(2)/report.txt; exit $$$$status
endef

define FAULT_RUN_RULES
TEST_NEEDS_top-run-faults_short_$(1) := $(FAULT_BIN_$(1)) $(FAULT_DIR)/$(1).targets \
	$(BUILD)/vectors/$(FAULT_VEC_$(1)).vec

top-run-faults_short_$(1): $$(TEST_NEEDS_top-run-faults_short_$(1))
	$(call FAULT_RUN,$(1),short,$(FAULT_SHORT_TRIALS),$(FAULT_SHORT_SEED),,,$(FAULT_ARGS_$(1)))

fault-full-$(1): $(FAULT_BIN_$(1)) $(FAULT_DIR)/$(1).targets $(BUILD)/vectors/$(FAULT_VEC_$(1)).vec
	$(call FAULT_RUN,$(1),full,$(FAULT_FULL_TRIALS),$(FAULT_FULL_SEED),--target 99,,$(FAULT_ARGS_$(1)))
endef

$(foreach build,lp dp,$(eval $(call FAULT_RUN_RULES,$(build))))

# The directed runs are part of make test. Arguments: test, build, run
# folder and the prefix of the run's variables.
define FAULT_DIRECTED_RULES
TEST_NEEDS_top-run-$(1) := $(FAULT_BIN_$(2)) $(FAULT_DIR)/$(2).targets \
	$(FAULT_DIR)/$(2).directed $(BUILD)/vectors/$($(4)_VEC).vec

top-run-$(1): $$(TEST_NEEDS_top-run-$(1))
	$(call FAULT_RUN,$(2),$(3),$($(4)_TRIALS),$($(4)_SEED),--directed \
		$(FAULT_DIR)/$(2).directed,$($(4)_VEC),$($(4)_ARGS),0)

TOP_TESTS += $(1)
endef

$(eval $(call FAULT_DIRECTED_RULES,faults_directed_lp,lp,directed,FAULT_DIRECTED))
$(eval $(call FAULT_DIRECTED_RULES,faults_flags_dp,dp,flags,FAULT_FLAGS))

# Both builds, the second runs even when the first fails
faults-short:
	@status=0; for build in lp dp; do \
		$(MAKE) --no-print-directory top-run-faults_short_$$build || status=1; \
	done; exit $$status

faults:
	@status=0; for build in lp dp; do \
		$(MAKE) --no-print-directory fault-full-$$build || status=1; \
	done; exit $$status
