# Top-level testbench: one Verilator binary per build, one run folder per test
# Needs BUILD, VERILATOR, VFLAGS and RUN_FLAGS from the including Makefile.

TOP_TESTS_LP := bf16_directed bf16_random fmt_random bf16_stall proto_errors reset_mid apb rate \
	fault_transient fault_double fault_hold review_stage7 review_preload review_slot_poison \
	review_enable review_regs review_fifo review_ctl_state
TOP_TESTS_DP := dp_directed dp_random dp_stall dp_proto_errors dp_reset_mid dp_apb dp_rate \
	dp_fault_transient dp_fault_double dp_fault_hold \
	dp_review_stage7 dp_review_preload dp_review_slot_poison dp_review_enable \
	dp_review_regs dp_review_ctl_state
TOP_TESTS := $(TOP_TESTS_LP) $(TOP_TESTS_DP)

TOP_DIR := $(BUILD)/top
TOP_DIR_DP := $(BUILD)/top_dp
TOP_BIN := $(TOP_DIR)/obj/erm_tb_top
TOP_BIN_DP := $(TOP_DIR_DP)/obj/erm_tb_top
TOP_FILE_LISTS := rtl/erm_dpas_lp.f rtl/sva/erm_dpas_lp_sva.f dv/tb/files.f
TOP_FILE_LISTS_DP := rtl/erm_dpas_dp.f rtl/sva/erm_dpas_dp_sva.f dv/tb/files.f
TOP_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/sva/*.sv dv/tb/*.sv dv/tb/*.svh) $(TOP_FILE_LISTS) \
	$(TOP_FILE_LISTS_DP)

# Vector file and plusargs of each test
TOP_VEC_bf16_directed := bf16_directed
TOP_VEC_bf16_random := bf16_random
TOP_VEC_fmt_random := fmt_random
TOP_VEC_bf16_stall := bf16_stall
TOP_VEC_proto_errors := proto_errors
TOP_VEC_reset_mid := reset_traffic
TOP_VEC_apb := bf16_directed
TOP_VEC_rate := rate
TOP_VEC_fault_transient := bf16_random
TOP_VEC_fault_double := bf16_random
TOP_VEC_fault_hold := bf16_random

TOP_VEC_review_stage7 := bf16_random
TOP_VEC_review_preload := bf16_random
TOP_VEC_review_slot_poison := bf16_random
TOP_VEC_review_enable := bf16_random
TOP_VEC_review_regs := bf16_random
TOP_VEC_review_fifo := review_fifo
TOP_VEC_review_ctl_state := bf16_random

TOP_VEC_dp_directed := dp_directed
TOP_VEC_dp_random := dp_random
TOP_VEC_dp_stall := dp_stall
TOP_VEC_dp_proto_errors := dp_proto_errors
TOP_VEC_dp_reset_mid := dp_reset_traffic
TOP_VEC_dp_apb := dp_directed
TOP_VEC_dp_rate := dp_rate
TOP_VEC_dp_fault_transient := dp_random
TOP_VEC_dp_fault_double := dp_random
TOP_VEC_dp_fault_hold := dp_random

TOP_ARGS_bf16_directed := +mode=stream +seed=1 +stall=10 +rstall=10
TOP_ARGS_bf16_random := +mode=stream +seed=2 +stall=10 +rstall=10
TOP_ARGS_fmt_random := +mode=stream +seed=3 +stall=10 +rstall=10
TOP_ARGS_bf16_stall := +mode=stream +seed=4 +stall=30 +rstall=30
TOP_ARGS_proto_errors := +mode=proto +seed=5 +stall=10 +rstall=10
TOP_ARGS_reset_mid := +mode=reset +seed=6 +stall=10 +rstall=10
TOP_ARGS_apb := +mode=apb +seed=7 +instrs=6
TOP_ARGS_rate := +mode=rate +seed=8
TOP_ARGS_fault_transient := +mode=fault +fault=transient +seed=9 +stall=10 +rstall=0 +passes=4
TOP_ARGS_fault_double := +mode=fault +fault=double +seed=10 +stall=10 +rstall=0 +passes=4
TOP_ARGS_fault_hold := +mode=fault +fault=hold +seed=11 +stall=10 +rstall=0 +passes=4

TOP_ARGS_review_stage7 := +mode=review +review=stage7 +seed=12 +stall=10 +rstall=0 +passes=2
TOP_ARGS_review_preload := +mode=review +review=preload +seed=13 +stall=10 +rstall=0 +passes=3
TOP_ARGS_review_slot_poison := +mode=review +review=slot_poison +seed=14 +stall=10 +rstall=0 \
	+gapmin=60 +gapmax=120
TOP_ARGS_review_enable := +mode=review +review=enable +seed=15 +stall=10 +rstall=10
TOP_ARGS_review_regs := +mode=review +review=regs +seed=16 +stall=10 +rstall=0
TOP_ARGS_review_fifo := +mode=review +review=fifo +seed=17 +stall=10 +rstall=0
TOP_ARGS_review_ctl_state := +mode=review +review=ctl_state +seed=18 +stall=10 +rstall=10 +passes=20

TOP_VEC_dp_review_stage7 := dp_random
TOP_VEC_dp_review_preload := dp_random
TOP_VEC_dp_review_slot_poison := dp_random
TOP_VEC_dp_review_enable := dp_random
TOP_VEC_dp_review_regs := dp_random
TOP_VEC_dp_review_ctl_state := dp_random
TOP_ARGS_dp_review_stage7 := $(TOP_ARGS_review_stage7)
TOP_ARGS_dp_review_preload := $(TOP_ARGS_review_preload)
TOP_ARGS_dp_review_slot_poison := $(TOP_ARGS_review_slot_poison)
TOP_ARGS_dp_review_enable := $(TOP_ARGS_review_enable)
TOP_ARGS_dp_review_regs := $(TOP_ARGS_review_regs)
TOP_ARGS_dp_review_ctl_state := +mode=review +review=ctl_state +seed=18 +stall=10 +rstall=10 +passes=30

# The review_fifo vectors come from the model through a small script of the testbench
$(BUILD)/vectors/review_fifo.vec: dv/tb/review_vectors.py $(MODEL_SRC) | $(BUILD)/vectors venv
	$(PY) dv/tb/review_vectors.py --out $@

TOP_ARGS_dp_directed := +mode=stream +seed=21 +stall=10 +rstall=10
TOP_ARGS_dp_random := +mode=stream +seed=22 +stall=10 +rstall=10
TOP_ARGS_dp_stall := +mode=stream +seed=24 +stall=30 +rstall=30
TOP_ARGS_dp_proto_errors := +mode=proto +seed=25 +stall=10 +rstall=10
TOP_ARGS_dp_reset_mid := +mode=reset +seed=26 +stall=10 +rstall=10
TOP_ARGS_dp_apb := +mode=apb +seed=27 +instrs=6
TOP_ARGS_dp_rate := +mode=rate +seed=28
TOP_ARGS_dp_fault_transient := +mode=fault +fault=transient +seed=29 +stall=10 +rstall=0 +passes=6
TOP_ARGS_dp_fault_double := +mode=fault +fault=double +seed=30 +stall=10 +rstall=0 +passes=6
TOP_ARGS_dp_fault_hold := +mode=fault +fault=hold +seed=31 +stall=10 +rstall=0 +passes=6

# Output register TLAST and voted retire flips with beats parked on the port
TOP_TESTS_LP += review_out_last review_retire
TOP_TESTS_DP += dp_review_out_last dp_review_retire
TOP_TESTS += review_out_last review_retire dp_review_out_last dp_review_retire
TOP_VEC_review_out_last := bf16_random
TOP_VEC_review_retire := bf16_random
TOP_VEC_dp_review_out_last := dp_random
TOP_VEC_dp_review_retire := dp_random
TOP_ARGS_review_out_last := +mode=review +review=out_last +seed=42 +stall=10 +rstall=10 \
	+passes=8 +gapmin=20 +gapmax=60
TOP_ARGS_review_retire := +mode=review +review=retire +seed=43 +stall=10 +rstall=10 +passes=40
TOP_ARGS_dp_review_out_last := +mode=review +review=out_last +seed=44 +stall=10 +rstall=10 \
	+passes=8 +gapmin=20 +gapmax=60
TOP_ARGS_dp_review_retire := +mode=review +review=retire +seed=45 +stall=10 +rstall=10 +passes=40

# Live result FIFO words and the output register's retire bits
TOP_TESTS_LP += review_fifo_live review_out_retire
TOP_TESTS_DP += dp_review_fifo_live dp_review_out_retire
TOP_TESTS += review_fifo_live review_out_retire dp_review_fifo_live dp_review_out_retire
TOP_VEC_review_fifo_live := bf16_random
TOP_VEC_dp_review_fifo_live := dp_random
TOP_ARGS_review_fifo_live := +mode=review +review=fifo_live +seed=46 +stall=10 +rstall=0 +passes=3
TOP_ARGS_dp_review_fifo_live := +mode=review +review=fifo_live +seed=48 +stall=10 +rstall=0 \
	+passes=3

# The retire bit tests run on the directed vectors, because every TLAST beat
# of the random sets raises nx and a flip of nx from 0 to 1 needs one that
# does not
TOP_VEC_review_out_retire := bf16_directed
TOP_VEC_dp_review_out_retire := dp_directed
TOP_ARGS_review_out_retire := +mode=review +review=out_retire +seed=47 +stall=10 +rstall=0 \
	+passes=60 +gapmin=20 +gapmax=60
TOP_ARGS_dp_review_out_retire := +mode=review +review=out_retire +seed=49 +stall=10 +rstall=0 \
	+passes=30 +gapmin=20 +gapmax=60

# Poison bit of the output register flipped from 1 to 0 on a parked TLAST beat
# whose row a second upset in the replay poisoned
TOP_TESTS_LP += review_out_poison
TOP_TESTS_DP += dp_review_out_poison
TOP_TESTS += review_out_poison dp_review_out_poison
TOP_VEC_review_out_poison := bf16_random
TOP_VEC_dp_review_out_poison := dp_random
TOP_ARGS_review_out_poison := +mode=review +review=out_poison +seed=56 +stall=10 +rstall=0 \
	+passes=3 +gapmin=20 +gapmax=60
TOP_ARGS_dp_review_out_poison := +mode=review +review=out_poison +seed=57 +stall=10 +rstall=0 \
	+passes=3 +gapmin=20 +gapmax=60

# Cell register flips, targets picked by name from each build's flop list
TOP_TESTS_LP += fault_cell fault_cell_double
TOP_TESTS_DP += dp_fault_cell dp_fault_cell_double
TOP_TESTS += fault_cell fault_cell_double dp_fault_cell dp_fault_cell_double
TOP_VEC_fault_cell := fmt_random
TOP_VEC_fault_cell_double := fmt_random
TOP_VEC_dp_fault_cell := dp_random
TOP_VEC_dp_fault_cell_double := dp_random
TOP_ARGS_fault_cell := +mode=fault +fault=cell +seed=12 +stall=10 +rstall=0 +passes=8
TOP_ARGS_fault_cell_double := +mode=fault +fault=cell_double +seed=13 +stall=10 +rstall=0 \
	+passes=8
TOP_ARGS_dp_fault_cell := +mode=fault +fault=cell +seed=32 +stall=10 +rstall=0 +passes=12
TOP_ARGS_dp_fault_cell_double := +mode=fault +fault=cell_double +seed=33 +stall=10 +rstall=0 \
	+passes=12

# Flips of the protected control registers, one test per class
TOP_CTL_TESTS := slot_records drain_table b_route framing rst_sync checker stage_failed \
	stage_records
TOP_TESTS_LP += $(addprefix review_,$(TOP_CTL_TESTS))
TOP_TESTS_DP += $(addprefix dp_review_,$(TOP_CTL_TESTS))
TOP_TESTS += $(addprefix review_,$(TOP_CTL_TESTS)) $(addprefix dp_review_,$(TOP_CTL_TESTS))
$(foreach class,$(TOP_CTL_TESTS),$(eval TOP_VEC_review_$(class) := bf16_random))
$(foreach class,$(TOP_CTL_TESTS),$(eval TOP_VEC_dp_review_$(class) := dp_random))
$(foreach class,$(TOP_CTL_TESTS),$(eval TOP_ARGS_review_$(class) := +mode=review +review=$(class) \
	+seed=40 +stall=10 +rstall=10 +passes=3))
$(foreach class,$(TOP_CTL_TESTS),$(eval TOP_ARGS_dp_review_$(class) := +mode=review \
	+review=$(class) +seed=41 +stall=10 +rstall=10 +passes=4))

# Stochastic rounding and INT4 in the LP build
TOP_SR_INT4_TESTS := sr_directed int4_directed mix_stall rate_sr_int4 fault_sr_int4 \
	fault_cell_sr_int4
TOP_TESTS_LP += $(TOP_SR_INT4_TESTS)
TOP_TESTS += $(TOP_SR_INT4_TESTS)
TOP_VEC_sr_directed := sr_directed
TOP_VEC_int4_directed := int4_directed
TOP_VEC_mix_stall := mix_stall
TOP_VEC_rate_sr_int4 := rate_sr_int4
TOP_VEC_fault_sr_int4 := fault_sr_int4
TOP_VEC_fault_cell_sr_int4 := fault_sr_int4
TOP_ARGS_sr_directed := +mode=stream +seed=50 +stall=10 +rstall=10
TOP_ARGS_int4_directed := +mode=stream +seed=51 +stall=10 +rstall=10
TOP_ARGS_mix_stall := +mode=stream +seed=52 +stall=30 +rstall=30
TOP_ARGS_rate_sr_int4 := +mode=rate +seed=53 +ratemix
# Sideband flips include sr and the seed, and each test must correct at least
# one stochastic and one INT4 row
TOP_ARGS_fault_sr_int4 := +mode=fault +fault=transient +seed=54 +stall=10 +rstall=0 +passes=12 \
	+sbseed +needsrint4
TOP_ARGS_fault_cell_sr_int4 := +mode=fault +fault=cell +seed=55 +stall=10 +rstall=0 +passes=16 \
	+needsrint4

# Transposed B load in both builds
TOP_BT_TESTS := bt_equiv bt_b2b rate_bt bt_proto bt_reset bt_mix_stall
TOP_TESTS_LP += $(TOP_BT_TESTS)
TOP_TESTS_DP += $(addprefix dp_,$(TOP_BT_TESTS))
TOP_TESTS += $(TOP_BT_TESTS) $(addprefix dp_,$(TOP_BT_TESTS))
$(foreach test,$(TOP_BT_TESTS),$(eval TOP_VEC_$(test) := $(test)))
$(foreach test,$(TOP_BT_TESTS),$(eval TOP_VEC_dp_$(test) := dp_$(test)))
TOP_VEC_bt_reset := bt_reset_traffic
TOP_VEC_dp_bt_reset := dp_bt_reset_traffic
TOP_ARGS_bt_equiv := +mode=stream +seed=60 +stall=10 +rstall=10
TOP_ARGS_bt_b2b := +mode=stream +seed=61 +stall=0 +rstall=0 +btearly
TOP_ARGS_rate_bt := +mode=rate +seed=62 +needbt
TOP_ARGS_bt_proto := +mode=proto +seed=63 +stall=10 +rstall=10 +needbt
TOP_ARGS_bt_reset := +mode=reset +seed=64 +stall=10 +rstall=10 +needbt
TOP_ARGS_bt_mix_stall := +mode=stream +seed=65 +stall=30 +rstall=30
TOP_ARGS_dp_bt_equiv := +mode=stream +seed=70 +stall=10 +rstall=10
TOP_ARGS_dp_bt_b2b := +mode=stream +seed=71 +stall=0 +rstall=0 +btearly
TOP_ARGS_dp_rate_bt := +mode=rate +seed=72 +needbt
TOP_ARGS_dp_bt_proto := +mode=proto +seed=73 +stall=10 +rstall=10 +needbt
TOP_ARGS_dp_bt_reset := +mode=reset +seed=74 +stall=10 +rstall=10 +needbt
TOP_ARGS_dp_bt_mix_stall := +mode=stream +seed=75 +stall=30 +rstall=30

# Short reset pulses with c_zero and C-carrying instructions in flight, after a
# power-up pulse given before the clock starts
TOP_TESTS_LP += reset_short
TOP_TESTS_DP += dp_reset_short
TOP_TESTS += reset_short dp_reset_short
TOP_VEC_reset_short := reset_short
TOP_VEC_dp_reset_short := dp_reset_short
TOP_ARGS_reset_short := +mode=reset_short +seed=90 +stall=30 +rstall=30 +powerup=0
TOP_ARGS_dp_reset_short := +mode=reset_short +seed=91 +stall=30 +rstall=30 +powerup=0

TOP_CELL_SOURCES := $(wildcard rtl/*.v rtl/*.vh) dv/fault/erm_flops.py dv/fault/erm_cell_targets.py
TOP_CELL := $(TOP_DIR)/cell/erm_tb_cell_targets.svh
TOP_CELL_DP := $(TOP_DIR_DP)/cell/erm_tb_cell_targets.svh
TOP_CELL_FLAGS := +define+ERM_TB_CELL_TARGETS -I$(TOP_DIR)/cell
TOP_CELL_FLAGS_DP := +define+ERM_TB_CELL_TARGETS -I$(TOP_DIR_DP)/cell

$(TOP_CELL): $(TOP_CELL_SOURCES) rtl/erm_dpas_lp.f
	@mkdir -p $(@D)
	$(PYTHON) dv/fault/erm_flops.py --files rtl/erm_dpas_lp.f --top erm_cell_lp --out $(@D)/cell.flops
	$(PYTHON) dv/fault/erm_cell_targets.py --flops $(@D)/cell.flops --scope g_lp --out $(@D)

$(TOP_CELL_DP): $(TOP_CELL_SOURCES) rtl/erm_dpas_dp.f
	@mkdir -p $(@D)
	$(PYTHON) dv/fault/erm_flops.py --files rtl/erm_dpas_dp.f --top erm_cell_dp --out $(@D)/cell.flops
	$(PYTHON) dv/fault/erm_cell_targets.py --flops $(@D)/cell.flops --scope g_dp --out $(@D)

# Control register targets of the review flip tests, from a one-lane flop list
# of the whole block (no register of these classes depends on the lane count)
TOP_CTL_SOURCES := $(wildcard rtl/*.v rtl/*.vh) dv/fault/erm_flops.py dv/tb/erm_ctl_targets.py
TOP_CTL := $(TOP_DIR)/ctl/erm_tb_ctl_targets.svh
TOP_CTL_DP := $(TOP_DIR_DP)/ctl/erm_tb_ctl_targets.svh
TOP_CTL_FLAGS := +define+ERM_TB_CTL_TARGETS -I$(TOP_DIR)/ctl
TOP_CTL_FLAGS_DP := +define+ERM_TB_CTL_TARGETS -I$(TOP_DIR_DP)/ctl

$(TOP_CTL): $(TOP_CTL_SOURCES) rtl/erm_dpas_lp.f
	@mkdir -p $(@D)
	$(PYTHON) dv/fault/erm_flops.py --files rtl/erm_dpas_lp.f --top erm_dpas --param LANES=1 \
		--out $(@D)/ctl.flops
	$(PYTHON) dv/tb/erm_ctl_targets.py --flops $(@D)/ctl.flops --out $@

$(TOP_CTL_DP): $(TOP_CTL_SOURCES) rtl/erm_dpas_dp.f
	@mkdir -p $(@D)
	$(PYTHON) dv/fault/erm_flops.py --files rtl/erm_dpas_dp.f --top erm_dpas --param VARIANT=1 \
		--param LANES=1 --out $(@D)/ctl.flops
	$(PYTHON) dv/tb/erm_ctl_targets.py --flops $(@D)/ctl.flops --out $@

# Flip task of the fault campaign, one arm per register of each build's own
# flop list, so the campaign runs in the same binary as the other tests
TOP_FLIP_SOURCES := dv/fault/erm_flip_targets.py dv/fault/erm_targets.py dv/fault/erm_classes.txt
TOP_FLIP := $(TOP_DIR)/flip/erm_flip_targets.svh
TOP_FLIP_DP := $(TOP_DIR_DP)/flip/erm_flip_targets.svh
TOP_FLIP_FLAGS := +define+ERM_FAULT_CAMPAIGN +incdir+dv/fault -I$(TOP_DIR)/flip
TOP_FLIP_FLAGS_DP := +define+ERM_FAULT_CAMPAIGN +incdir+dv/fault -I$(TOP_DIR_DP)/flip

# The generator keeps the file's date when its text is unchanged, so a class
# change that leaves the set of registers alone does not rebuild the binary
$(TOP_FLIP): $(BUILD)/fault/lp.flops $(TOP_FLIP_SOURCES)
	$(PYTHON) dv/fault/erm_flip_targets.py --flops $< --scope u_dpas \
		--classes dv/fault/erm_classes.txt --build lp --out $@

$(TOP_FLIP_DP): $(BUILD)/fault/dp.flops $(TOP_FLIP_SOURCES)
	$(PYTHON) dv/fault/erm_flip_targets.py --flops $< --scope u_dpas \
		--classes dv/fault/erm_classes.txt --build dp --out $@

# Binary and run folder of each test
$(foreach test,$(TOP_TESTS_LP),$(eval TOP_BIN_$(test) := $(TOP_BIN)))
$(foreach test,$(TOP_TESTS_LP),$(eval TOP_RUN_$(test) := $(TOP_DIR)/$(test)))
$(foreach test,$(TOP_TESTS_DP),$(eval TOP_BIN_$(test) := $(TOP_BIN_DP)))
$(foreach test,$(TOP_TESTS_DP),$(eval TOP_RUN_$(test) := $(TOP_DIR_DP)/$(test)))

.PHONY: top-build top-build-lp top-build-dp top-tests $(addprefix top-run-,$(TOP_TESTS))

top-build: top-build-lp top-build-dp
top-build-lp: $(TOP_BIN)
top-build-dp: $(TOP_BIN_DP)

# Each binary is verilated in a rule of its own, so that the steps that only
# wait for the memory of the Verilator step can start before the C++ compile
TOP_MODEL := $(TOP_DIR)/obj/Verm_tb_top.mk
TOP_MODEL_DP := $(TOP_DIR_DP)/obj/Verm_tb_top.mk

# Verilator writes the C++ files in threads, and they are the same files as
# from one thread
TOP_VLT := dv/tb/erm_tb_top.vlt
TOP_VFLAGS := --verilate-jobs $(JOBS) $(TOP_VLT)

# The DP cell submodules stay out of line, so that the 32 lanes share their code, and case
# statements are not turned into tables, whose numbered index temporaries would keep a copy
# per lane. This took make top-build-dp from about 1,860 to 860 s of user CPU.
TOP_VLT_DP := dv/tb/erm_tb_top_dp.vlt
TOP_VFLAGS_DP := $(TOP_VLT_DP) -fno-table

# The models themselves stay on one thread. An LP model built with --threads 2
# ran 20,000 cycles of review_retire in 52 s instead of 88 s when run alone,
# but four such runs side by side took 590 s each instead of 130 s. A thread
# that waits for the other one spins and yields, and while make test keeps
# every core busy the other one is often not running.

$(TOP_MODEL): $(TOP_SOURCES) $(TOP_CELL) $(TOP_CTL) $(TOP_FLIP) dv/fault/erm_campaign.svh \
		$(TOP_VLT) $(filter %.vlt,$(COV_VFLAGS_TOP_LP))
	@mkdir -p $(TOP_DIR)
	start=$$(date +%s); \
	$(call VERILATE,$(TOP_DIR),erm_tb_top,$(TOP_VFLAGS) $(COV_VFLAGS_TOP_LP) $(TOP_CELL_FLAGS) \
		$(TOP_CTL_FLAGS) $(TOP_FLIP_FLAGS) $(addprefix -f ,$(TOP_FILE_LISTS)) --top-module erm_tb_top) \
		&& echo "Verilator step $$(($$(date +%s) - start)) s" >> $(TOP_DIR)/build.log \
		|| (tail -40 $(TOP_DIR)/build.log; exit 1)

# The testbench top takes the build parameters and passes them down
$(TOP_MODEL_DP): $(TOP_SOURCES) $(TOP_CELL_DP) $(TOP_CTL_DP) $(TOP_FLIP_DP) \
		dv/fault/erm_campaign.svh $(TOP_VLT) $(TOP_VLT_DP) $(filter %.vlt,$(COV_VFLAGS_TOP_DP))
	@mkdir -p $(TOP_DIR_DP)
	start=$$(date +%s); \
	$(call VERILATE,$(TOP_DIR_DP),erm_tb_top,$(TOP_VFLAGS) $(TOP_VFLAGS_DP) $(COV_VFLAGS_TOP_DP) \
		$(TOP_CELL_FLAGS_DP) $(TOP_CTL_FLAGS_DP) $(TOP_FLIP_FLAGS_DP) \
		$(addprefix -f ,$(TOP_FILE_LISTS_DP)) --top-module erm_tb_top $(DP_PARAMS)) \
		&& echo "Verilator step $$(($$(date +%s) - start)) s" >> $(TOP_DIR_DP)/build.log \
		|| (tail -40 $(TOP_DIR_DP)/build.log; exit 1)

# In make ci the LP compile runs JOBS jobs of its own instead of waiting for
# slots of the job server, which proofs started beside the Verilator step can
# hold for minutes. Its raised priority leaves the other jobs the idle cores.
ifeq ($(CI_ORDER),1)
TOP_COMPILE_LP = env -u MAKEFLAGS -u MFLAGS $(MAKE) -j$(JOBS) --no-print-directory -C $(TOP_DIR)/obj \
	-f Verm_tb_top.mk $(VMAKEFLAGS) >> $(TOP_DIR)/build.log 2>&1
else
TOP_COMPILE_LP = $(call VCOMPILE,$(TOP_DIR),erm_tb_top)
endif

$(TOP_BIN): $(TOP_MODEL)
	+start=$$(date +%s); $(TOP_COMPILE_LP) \
		&& echo "C++ compile $$(($$(date +%s) - start)) s" >> $(TOP_DIR)/build.log \
		|| (tail -40 $(TOP_DIR)/build.log; exit 1)

$(TOP_BIN_DP): $(TOP_MODEL_DP)
	+start=$$(date +%s); $(call VCOMPILE,$(TOP_DIR_DP),erm_tb_top) \
		&& echo "C++ compile $$(($$(date +%s) - start)) s" >> $(TOP_DIR_DP)/build.log \
		|| (tail -40 $(TOP_DIR_DP)/build.log; exit 1)

# Passes only when the run exits cleanly and its last testbench line is
# TEST PASSED (Verilator adds its own $finish line after it)
define TOP_RUN_RULE
top-run-$(1): $(TOP_BIN_$(1)) $(BUILD)/vectors/$(TOP_VEC_$(1)).vec
	@mkdir -p $(TOP_RUN_$(1))
	@cd $(TOP_RUN_$(1)) && ../obj/erm_tb_top $(RUN_FLAGS) $(COV_RUN_FLAGS) \
		+vec=$(abspath $(BUILD)/vectors/$(TOP_VEC_$(1)).vec) $(TOP_ARGS_$(1)) \
		> run.log 2>&1; status=$$$$?; \
		grep -v '^- ' run.log | tail -5; $(SVA_VERDICT); \
		[ $$$$status -eq 0 ] && [ "$$$$(grep -v '^- ' run.log | tail -1)" = "TEST PASSED" ]

TEST_NEEDS_top-run-$(1) := $(TOP_BIN_$(1)) $(BUILD)/vectors/$(TOP_VEC_$(1)).vec
endef

$(foreach test,$(TOP_TESTS),$(eval $(call TOP_RUN_RULE,$(test))))

# Short fault campaigns, run from the same binaries by the rules of dv/fault/faults.mk
TOP_TESTS += faults_short_lp faults_short_dp

top-tests: top-build
	@fail=0; for t in $(TOP_TESTS); do \
		echo "=== top-run-$$t"; \
		$(MAKE) --no-print-directory top-run-$$t || { echo "FAIL $$t"; fail=$$((fail+1)); }; \
	done; echo "top tests: $$fail failed"; [ $$fail -eq 0 ]


# Block-scaled format tests
-include dv/tb/mx.mk
