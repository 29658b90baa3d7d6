# Line and branch coverage of the RTL over the unit tests and a subset of the top-level tests
# Needs BUILD, PY, VERILATOR, VFLAGS, RUN_FLAGS, DP_PARAMS, UNIT_TESTS and the top.mk variables.

COV_DIR := $(BUILD)/coverage
# Compiled without optimization to shorten the C++ compile of the large models, at the price
# of slower runs. Leave Verilator's DFG optimizer on: without it the LP top-level build
# needed more memory, not less.
COV_VFLAGS := $(VFLAGS) --coverage-line dv/coverage/coverage.vlt -CFLAGS -O0 \
	-MAKEFLAGS OPT_FAST=-O0

# Every build records its time and the peak memory of its largest process
COV_TIME = /usr/bin/time -v -o $(1)/build.time
COV_BIN := $(COV_DIR)/top/obj/erm_tb_top
COV_BIN_DP := $(COV_DIR)/top_dp/obj/erm_tb_top

# Top-level tests, picked by feature for now. coverage-all-top runs and ranks every test, so
# that the list can be picked by measurement.
COV_TOP_LP := bf16_directed fmt_random proto_errors reset_mid apb fault_transient fault_double \
	fault_hold fault_cell review_stage7 review_preload review_slot_poison review_regs \
	review_fifo review_ctl_state
COV_TOP_DP := dp_directed dp_random dp_proto_errors dp_reset_mid dp_apb dp_fault_transient \
	dp_fault_double dp_fault_hold dp_fault_cell dp_review_stage7 dp_review_preload \
	dp_review_slot_poison dp_review_ctl_state
COV_TOP := $(COV_TOP_LP) $(COV_TOP_DP)
COV_UNITS := $(UNIT_TESTS)

$(foreach test,$(TOP_TESTS_LP),$(eval COV_RUN_$(test) := $(COV_DIR)/top/$(test)))
$(foreach test,$(TOP_TESTS_DP),$(eval COV_RUN_$(test) := $(COV_DIR)/top_dp/$(test)))
$(foreach test,$(TOP_TESTS_LP),$(eval COV_BIN_$(test) := $(COV_BIN)))
$(foreach test,$(TOP_TESTS_DP),$(eval COV_BIN_$(test) := $(COV_BIN_DP)))

COV_STAMPS := $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/status) \
	$(foreach test,$(COV_TOP),$(COV_RUN_$(test))/status)

.PHONY: coverage coverage-builds coverage-runs coverage-all-top

# Runs record their exit status and never stop make, so the report sees every failure.
# A run without coverage data is left out of the merge and fails in the report.
coverage: venv
	@mkdir -p $(COV_DIR)
	@date +%s > $(COV_DIR)/start
	$(MAKE) --no-print-directory -j1 coverage-builds
	$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	@date +%s > $(COV_DIR)/end
	rm -rf $(COV_DIR)/merged.dat $(COV_DIR)/annotate
	verilator_coverage --write $(COV_DIR)/merged.dat \
		$$(for run in $(dir $(COV_STAMPS)); do [ -f $$run/coverage.dat ] && echo $$run/coverage.dat; done)
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat \
		> /dev/null
	$(PY) dv/coverage/report.py --merged $(COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
		--rtl $(wildcard rtl/*.v) \
		--unit-runs $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)) \
		--top-runs $(foreach test,$(COV_TOP_LP),lp:$(COV_RUN_$(test))) \
			$(foreach test,$(COV_TOP_DP),dp:$(COV_RUN_$(test))) \
		--builds $(COV_BUILDS) \
		--elapsed $(COV_DIR)/start $(COV_DIR)/end --out $(COV_DIR)/report.txt

# The binaries are built one at a time, each with JOBS compiler processes, because two
# top-level builds side by side need 10 GB or more.
COV_BUILDS := $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)) $(COV_DIR)/top $(COV_DIR)/top_dp
coverage-builds: $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/obj/tb_$(unit)) \
	$(COV_BIN_DP) $(COV_BIN)

coverage-runs: $(COV_STAMPS)

# Unit testbenches, with the flags and plusargs of unit-%
COV_UNIT_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/sva/*.sv dv/unit/*/* dv/fault/erm_flip.cpp) \
	dv/coverage/coverage.vlt

define COV_UNIT_RULE
$(COV_DIR)/unit/$(1)/obj/tb_$(1): $(COV_UNIT_SOURCES)
	@mkdir -p $(COV_DIR)/unit/$(1)
	$(call COV_TIME,$(COV_DIR)/unit/$(1)) $(VERILATOR) $(COV_VFLAGS) -f dv/unit/$(1)/files.f \
		--top-module tb_$(1) -Mdir $(COV_DIR)/unit/$(1)/obj -o tb_$(1) \
		> $(COV_DIR)/unit/$(1)/build.log 2>&1 \
		|| (tail -40 $(COV_DIR)/unit/$(1)/build.log; exit 1)

$(COV_DIR)/unit/$(1)/status: $(COV_DIR)/unit/$(1)/obj/tb_$(1)
	@rm -f $$(@D)/coverage.dat
	@cd $$(@D) && start=$$$$(date +%s) && PY=$(PY) ROOT=$(CURDIR) \
		./obj/tb_$(1) $(RUN_FLAGS) +root=$(CURDIR) +build=$$(abspath $$(@D)) \
		+verilator+coverage+file+coverage.dat $(UNIT_ARGS_$(1)) > run.log 2>&1; \
		echo $$$$? > status; echo $$$$(($$$$(date +%s) - start)) > seconds; \
		echo "unit $(1): exit $$$$(cat status), $$$$(grep -m1 '^TEST' run.log)"
endef

$(foreach unit,$(COV_UNITS),$(eval $(call COV_UNIT_RULE,$(unit))))

# Top-level testbench of each build, with the cell and control targets of top.mk
$(COV_BIN): $(TOP_SOURCES) $(TOP_CELL) $(TOP_CTL) dv/coverage/coverage.vlt \
		dv/coverage/coverage_top_lp.vlt
	@mkdir -p $(COV_DIR)/top
	$(call COV_TIME,$(COV_DIR)/top) $(VERILATOR) $(COV_VFLAGS) dv/coverage/coverage_top_lp.vlt \
		$(TOP_CELL_FLAGS) $(TOP_CTL_FLAGS) $(addprefix -f ,$(TOP_FILE_LISTS)) \
		--top-module erm_tb_top \
		-Mdir $(COV_DIR)/top/obj -o erm_tb_top > $(COV_DIR)/top/build.log 2>&1 \
		|| (tail -40 $(COV_DIR)/top/build.log; exit 1)

$(COV_BIN_DP): $(TOP_SOURCES) $(TOP_CELL_DP) $(TOP_CTL_DP) dv/coverage/coverage.vlt
	@mkdir -p $(COV_DIR)/top_dp
	$(call COV_TIME,$(COV_DIR)/top_dp) $(VERILATOR) $(COV_VFLAGS) $(TOP_CELL_FLAGS_DP) \
		$(TOP_CTL_FLAGS_DP) $(addprefix -f ,$(TOP_FILE_LISTS_DP)) \
		--top-module erm_tb_top \
		$(DP_PARAMS) -Mdir $(COV_DIR)/top_dp/obj -o erm_tb_top > $(COV_DIR)/top_dp/build.log 2>&1 \
		|| (tail -40 $(COV_DIR)/top_dp/build.log; exit 1)

define COV_TOP_RULE
$(COV_RUN_$(1))/status: $(COV_BIN_$(1)) $(BUILD)/vectors/$(TOP_VEC_$(1)).vec
	@mkdir -p $$(@D)
	@rm -f $$(@D)/coverage.dat
	@cd $$(@D) && start=$$$$(date +%s) && ../obj/erm_tb_top $(RUN_FLAGS) \
		+verilator+coverage+file+coverage.dat \
		+vec=$(abspath $(BUILD)/vectors/$(TOP_VEC_$(1)).vec) $(TOP_ARGS_$(1)) \
		> run.log 2>&1; echo $$$$? > status; echo $$$$(($$$$(date +%s) - start)) > seconds; \
		echo "top $(1): exit $$$$(cat status), $$$$(grep -v '^- ' run.log | tail -1)"
endef

$(foreach test,$(TOP_TESTS_LP) $(TOP_TESTS_DP),$(eval $(call COV_TOP_RULE,$(test))))

# Every top-level test with coverage, ranked by the RTL points each adds to the unit runs.
# verilator_coverage --rank keys its points by instance, so a unit run and a top-level run
# never share a point there.
COV_ALL_TOP := $(foreach test,$(TOP_TESTS_LP) $(TOP_TESTS_DP),$(COV_RUN_$(test)))
coverage-all-top: venv
	$(MAKE) --no-print-directory -j1 coverage-builds
	$(MAKE) --no-print-directory -j$(JOBS) $(addsuffix /status,$(COV_ALL_TOP)) \
		$(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/status)
	$(PY) dv/coverage/rank.py --rtl $(wildcard rtl/*.v) \
		--keep $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)) -- $(COV_ALL_TOP) \
		> $(COV_DIR)/rank.txt; status=$$?; cat $(COV_DIR)/rank.txt; exit $$status
