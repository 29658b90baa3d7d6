# Ermine-DPAS build and test targets
BUILD ?= build
PYTHON ?= python3
VENV := $(BUILD)/venv
PY := $(abspath $(VENV))/bin/python
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# Jobs of make test and make ci: one per core, and no more than one per 3 GB
# of memory, because the LP Verilator step alone needs about 8.6 GB. The
# memory is rounded to the nearest GB, because the kernel keeps part of it
# and a 24 GB machine shows 23.5.
MEMORY_GB := $(shell awk '/^MemTotal/ {print int($$2 / 1048576 + 0.5)}' /proc/meminfo)
TEST_JOBS ?= $(shell echo $$(( $(JOBS) < $(MEMORY_GB) / 3 ? $(JOBS) : $(MEMORY_GB) / 3 )))

LP_FILES := rtl/erm_dpas_lp.f
DP_FILES := rtl/erm_dpas_dp.f
DP_PARAMS := -GVARIANT=1 -GLANES=4

VFLAGS_MODEL := --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	-Wno-UNUSEDPARAM --x-initial unique --x-assign unique -Irtl
VFLAGS := --binary $(VFLAGS_MODEL) -CFLAGS -O1 -j $(JOBS) -MAKEFLAGS OPT_FAST=-O1

# Test binaries are verilated first and their C++ is then compiled by a make
# of our own, so that the compiler jobs take their slots from this make's jobs.
# The code that runs once (construction, initial blocks, coverage tables) is
# compiled without optimization, because it is a third of the C++ and the
# optimizer gains nothing there. The rest stays at -O1. On LP cell files -Os
# and -O2 took 1.5 and 1.8 times as long to compile for code of about the same
# size, and -O2 on the runtime library made an LP run slower (106 s against
# 97 s, side by side).
# Usage: $(call VBUILD,folder,binary,flags)
VMAKEFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATE = $(VERILATOR) --cc --exe --main $(VFLAGS_MODEL) $(3) -Mdir $(1)/obj -o $(2) \
		> $(1)/build.log 2>&1
VCOMPILE = $(MAKE) --no-print-directory -C $(1)/obj -f V$(2).mk $(VMAKEFLAGS) >> $(1)/build.log 2>&1
VBUILD = $(VERILATE) && $(VCOMPILE) || (tail -40 $(1)/build.log; exit 1)

# The unit benches share the Verilator run-time library, which is a fifth of
# their C++. It is compiled once for each set of its compile flags, by the
# generated makefile of the first bench that needs it, and copied into the
# object folder of every bench after its Verilator step. The copies are newer
# than the generated makefile, so that the bench's own compile takes them as
# built. The flags are read from the generated makefile, so a bench with other
# flags (the VPI ones) gets a library of its own.
UNIT_RUNTIME := $(abspath $(BUILD))/unit/runtime
RUNTIME_MAKE = $(MAKE) --no-print-directory -I $(abspath $(1))/obj -f $(abspath $(1))/obj/V$(2).mk \
	-f $(CURDIR)/dv/unit/compile.mk $(VMAKEFLAGS)
RUNTIME_COPY = key=$$($(RUNTIME_MAKE) -s -C $(1)/obj runtime-key | md5sum | cut -c1-16) && \
	mkdir -p $(UNIT_RUNTIME)/$$key && \
	flock $(UNIT_RUNTIME)/$$key.lock $(RUNTIME_MAKE) -C $(UNIT_RUNTIME)/$$key -o V$(2).mk \
		runtime-objects >> $(1)/build.log 2>&1 && \
	cp $(UNIT_RUNTIME)/$$key/*.o $(1)/obj/
UNIT_COMPILE = $(MAKE) --no-print-directory -C $(1)/obj -f V$(2).mk -f $(CURDIR)/dv/unit/compile.mk \
	$(VMAKEFLAGS) >> $(1)/build.log 2>&1
UNIT_BUILD = $(VERILATE) && $(RUNTIME_COPY) && $(UNIT_COMPILE) || (tail -40 $(1)/build.log; exit 1)

RUN_FLAGS := +verilator+rand+reset+2

# Verilator aborts on a failing assertion before the testbench can report, so
# the run's verdict line is printed from the first failure in its log
SVA_VERDICT := if grep -q 'Assertion failed in' run.log; then \
	grep -m1 'Assertion failed in' run.log | \
	sed -E 's/.*%Error: ([^ ]+): Assertion failed in ([^:]+):.*/TEST FAILED: assertion \2 at \1/'; \
	exit 1; fi

UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))
RESULTS := $(BUILD)/results

.PHONY: all ci ci-coverage lint lint-verilator lint-slang test test-results elab formal \
	formal-mul8 formal-port formal-drain formal-seq venv clean

# The whole check is one make graph, so that lint, elaboration, the proofs and
# the mutants run beside the builds and tests. The two top-level builds are
# named first because they are the longest chain. Coverage is read as soon as
# the test runs are done, and the test summary comes last. When a test binary
# fails to build, coverage is read after the graph instead. The virtual
# environment is made in the graph by the first rule that needs it, so that the
# flop lists of the top-level builds do not wait for it.
all: ci
ci:
	@rm -rf $(RESULTS) $(COV_DIR); status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -O -j$(TEST_JOBS) CI_ORDER=1 $(TOP_BIN) $(TOP_BIN_DP) \
		test-results ci-coverage mutants lint elab formal || status=1; \
	echo "make ci: graph done after $$(($$(date +%s) - start)) s"; \
	[ -f $(COV_DIR)/status ] || $(MAKE) --no-print-directory coverage; \
	coverage=$$(cat $(COV_DIR)/status 2>/dev/null || echo 2); \
	if [ "$$coverage" = 1 ] && grep -qx coverage dv/known_failures.txt; then \
		echo "known failure: coverage target missed"; \
	elif [ "$$coverage" != 0 ]; then status=1; fi; \
	$(TEST_SUMMARY) || status=1; exit $$status

# Its verdict is taken from the status file by make ci
ci-coverage: test-results
	-@$(MAKE) --no-print-directory coverage

venv: $(VENV)/.done
$(VENV)/.done: dv/model/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/model/requirements.txt
	touch $@

# The coverage flags come first, because the top-level rules expand them as they are defined
-include dv/coverage/coverage.mk
-include dv/model/model.mk
-include dv/tb/top.mk
-include dv/unit/unit.mk
-include dv/mutants/mutants.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/fault/faults.mk
-include dv/formal/sym/sym.mk
-include dv/formal/bt/bt.mk
-include dv/formal/dot4/dot4.mk
-include dv/probes/probes.mk

# Order of make ci. The Verilator lint and the elaboration read the whole LP
# build, in 7 and 11 GB, so both wait for the Verilator steps of both
# top-level builds, the largest memory peak, and then run beside the C++
# compiles, so that the lint's 7 minutes do not come after the last test. The
# elaboration also waits for the lint, because the two side by side with the
# compiles needed more than the 23 GB of the build machine. The
# proofs and the mutants only fill the cores
# around the LP build, which is the longest chain, so make runs their recipes
# through nice. A target-specific shell is inherited by every prerequisite,
# the sby runs and the mutant builds included. The 78 proofs are ready at
# once, so they wait for the DP Verilator step. By then the LP Verilator step,
# the longest single step, has started, and the proofs fill the cores beside
# it.
ifeq ($(CI_ORDER),1)
elab: | $(TOP_MODEL) $(TOP_MODEL_DP) lint-verilator
lint-verilator: | $(TOP_MODEL) $(TOP_MODEL_DP)
formal mutants: SHELL := /usr/bin/nice
formal mutants: .SHELLFLAGS := -n 10 /bin/sh -c
endif

# Make comes back to a target only after a pass over the whole graph, and in
# that pass it waits for a free slot at every ready recipe it meets. The unit
# builds and the vector files are ready at once, so the top-level Verilator
# steps started only when the last unit build had found a slot. In make ci
# the unit builds and the virtual environment, and with it the vectors, wait
# instead for the generated includes of both top-level builds, which take
# seconds. A failed generator then leaves the unit tests unbuilt as well.
TOP_INCLUDES := $(TOP_CELL) $(TOP_CTL) $(TOP_MX) $(TOP_FLIP) $(TOP_CELL_DP) $(TOP_CTL_DP) \
	$(TOP_MX_DP) $(TOP_FLIP_DP)
ifeq ($(CI_ORDER),1)
$(VENV)/.done $(foreach unit,$(UNIT_TESTS),$(BUILD)/unit/$(unit)/obj/tb_$(unit)): | $(TOP_INCLUDES)
endif

# The LP chain (flop list, Verilator step, C++ compile and campaign) runs at a
# raised priority in make ci. With the kernel's autogroup scheduling, which is
# on for this machine, the raise only takes CPU from the other jobs of make ci
# and not from other processes of the machine. It needs root, so only a root
# run makes it.
ifeq ($(CI_ORDER) $(shell id -u),1 0)
$(TOP_MODEL) $(TOP_BIN) $(RESULTS)/top-run-faults_short_lp.status: SHELL := /usr/bin/nice
$(TOP_MODEL) $(TOP_BIN) $(RESULTS)/top-run-faults_short_lp.status: .SHELLFLAGS := -n -5 /bin/sh -c
endif

# sby joins make's jobserver and takes every token that comes free, which kept
# the LP Verilator step from starting, so each proof runs outside it and holds
# only its own recipe's slot
SBY := env -u MAKEFLAGS -u MFLAGS sby

# Lint of both shipped builds
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/erm_dpas.vlt -f $(LP_FILES) --top-module erm_dpas
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/erm_dpas.vlt -f $(DP_FILES) --top-module erm_dpas \
		$(DP_PARAMS)

# Waivers: the shared definitions are included in every module, which uses only
# some of them, and unconnected output ports are deliberate
lint-slang:
	$(SLANG) -Irtl -f $(LP_FILES) --top erm_dpas -Weverything -Wno-unused-but-set-net \
		-Wno-unused-port -Wno-unconnected-port -Wno-implicit-net-port \
		--suppress-warnings rtl/erm_dpas_defs.vh,rtl/erm_mod3.vh -q
	$(SLANG) -Irtl -f $(DP_FILES) --top erm_dpas -Weverything -Wno-unused-but-set-net \
		-Wno-unused-port -Wno-unconnected-port -Wno-implicit-net-port \
		--suppress-warnings rtl/erm_dpas_defs.vh,rtl/erm_mod3.vh -q -G VARIANT=1 -G LANES=4

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	ERM_FILES=$(LP_FILES) ERM_VARIANT=0 ERM_LANES=16 \
		$(YOSYS) -q -l $(BUILD)/elab/lp.log -c syn/elab.tcl
	ERM_FILES=$(DP_FILES) ERM_VARIANT=1 ERM_LANES=4 \
		$(YOSYS) -q -l $(BUILD)/elab/dp.log -c syn/elab.tcl

# Unit testbench: dv/unit/NAME/files.f with top module tb_NAME, and the
# Verilator flags UNIT_VFLAGS_NAME of dv/unit/unit.mk
UNIT_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/sva/*.sv dv/fault/erm_flip.cpp)

define UNIT_RULES
$(BUILD)/unit/$(1)/obj/tb_$(1): $(UNIT_SOURCES) $(wildcard dv/unit/$(1)/*) \
		$(filter %.vlt,$(COV_VFLAGS_UNIT) $(UNIT_VFLAGS_$(1))) dv/unit/compile.mk
	@mkdir -p $(BUILD)/unit/$(1)
	+$$(call UNIT_BUILD,$(BUILD)/unit/$(1),tb_$(1),$(COV_VFLAGS_UNIT) -f dv/unit/$(1)/files.f \
		--top-module tb_$(1) $(UNIT_VFLAGS_$(1)))

unit-$(1): $(BUILD)/unit/$(1)/obj/tb_$(1) venv
	cd $(BUILD)/unit/$(1) && PY=$(PY) ROOT=$(CURDIR) \
		./obj/tb_$(1) $(RUN_FLAGS) $(COV_RUN_FLAGS) +root=$(CURDIR) \
		+build=$(abspath $(BUILD)/unit/$(1)) $$(UNIT_ARGS_$(1)) > run.log 2>&1; \
		status=$$$$?; tail -5 run.log; $(SVA_VERDICT); \
		grep -q '^TEST PASSED' run.log && [ $$$$status -eq 0 ]

TEST_NEEDS_unit-$(1) := $(BUILD)/unit/$(1)/obj/tb_$(1) venv
endef

$(foreach unit,$(UNIT_TESTS),$(eval $(call UNIT_RULES,$(unit))))

# Every test. Each one runs in a make of its own once this make has built its
# binary and inputs, so its log and verdict are kept whatever the others do.
# Failures listed in dv/known_failures.txt are reported but do not fail the
# target.
TESTS := model-check $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-run-,$(TOP_TESTS))
TEST_NEEDS_model-check := venv

define RESULT_RULE
$(RESULTS)/$(1).status: $(TEST_NEEDS_$(1))
	@mkdir -p $(RESULTS)
	@start=$$$$(date +%s); \
		$(MAKE) --no-print-directory $(1) > $(RESULTS)/$(1).log 2>&1; \
		status=$$$$?; echo $$$$status > $$@; took="$$$$(($$$$(date +%s) - start)) s"; \
		if [ $$$$status -eq 0 ]; then echo "PASS $(1) ($$$$took)"; \
		else tail -15 $(RESULTS)/$(1).log; echo "FAIL $(1) ($$$$took)"; fi
endef

$(foreach test,$(TESTS),$(eval $(call RESULT_RULE,$(test))))

# Make starts the recipes that became ready together in the order of this
# list, so the longest runs of each binary come first, by their measured
# times. The LP runs are all ready when the LP binary is built, and
# review_retire (about 87,000 cycles, against 50,000 in the LP campaign) ends
# the test phase unless it takes the first free slot. The shorter runs follow
# in the order of TESTS.
TEST_FIRST := $(addprefix top-run-,review_retire faults_short_lp review_ctl_state review_out_last \
	review_out_retire fault_cell_double fault_cell faults_directed_lp dp_review_retire \
	faults_short_dp dp_review_ctl_state dp_fault_cell dp_fault_cell_double)
TEST_ORDER := $(filter $(TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(TESTS))

test-results: $(foreach test,$(TEST_ORDER),$(RESULTS)/$(test).status)

# A test without a verdict could not be built
define TEST_SUMMARY
pass=0; fail=0; unexpected=0; \
for t in $(TESTS); do \
	if [ "$$(cat $(RESULTS)/$$t.status 2>/dev/null)" = 0 ]; then pass=$$((pass + 1)); continue; fi; \
	fail=$$((fail + 1)); [ -f $(RESULTS)/$$t.status ] || echo "not run: $$t"; \
	if grep -qx "$$t" dv/known_failures.txt; then echo "known failure: $$t"; \
	else echo "unexpected failure: $$t"; unexpected=$$((unexpected + 1)); fi; \
done; \
echo "test: $$pass passed, $$fail failed"; [ $$unexpected -eq 0 ]
endef

test: venv
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -O -j$(TEST_JOBS) test-results; $(TEST_SUMMARY)

# Multiplier proofs in steps at reduced widths
FORMAL_MUL := booth_enc booth_pp csa_tree mul_slice

# The bt proof comes first because its LP task is the longest
formal: formal-bt $(addprefix formal-mul-,$(FORMAL_MUL)) formal-mul8 formal-port formal-drain \
	formal-seq

# Every task of the run must end in PASS, a cover task fails on an unreached cover
FORMAL_PASS = for status in $(1)/status; do \
	grep -q '^PASS' $$status || { echo "$$status: $$(cat $$status)"; exit 1; }; done

formal-mul-%:
	@mkdir -p $(BUILD)/formal
	rm -rf $(abspath $(BUILD))/formal/$*_*
	cd dv/formal/mul && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$* $*.sby
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/$*_*)

# DP multiplier: radix-8 encoder and rows, the two compressor trees, the
# carry-save pair at reduced width, and the registers at full width
FORMAL_MUL8 := booth8_enc booth8_pp csa_dp pair_dp mul_dp

formal-mul8: $(addprefix formal-mul8-,$(FORMAL_MUL8))

formal-mul8-%:
	@mkdir -p $(BUILD)/formal
	rm -rf $(abspath $(BUILD))/formal/$*_*
	cd dv/formal/mul8 && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$* $*.sby
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/$*_*)

# Operand port with its framing and register slice, unbounded (PDR)
formal-port:
	@mkdir -p $(BUILD)/formal
	rm -rf $(abspath $(BUILD))/formal/port_*
	cd dv/formal/port && $(SBY) -f --prefix $(abspath $(BUILD))/formal/port port.sby
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/port_*)

# Drain and sequencer, bounded. The small tasks read a copy of the shared
# definitions with three slots and a four-row FIFO, built here, so that a full
# FIFO and a slot wrap fit in the depth.
FORMAL_SMALL_DEFS := $(abspath $(BUILD))/formal/small_defs.vh
FORMAL_DRAIN := small_acc small_count small_watch small_retire small_port full_acc full_count \
	small_cover
FORMAL_SEQ := small_own small_fill small_order small_progress small_vote full_own full_order \
	small_cover

formal-drain: $(addprefix formal-drain-,$(FORMAL_DRAIN))
formal-seq: $(addprefix formal-seq-,$(FORMAL_SEQ))

$(FORMAL_SMALL_DEFS): rtl/erm_dpas_defs.vh
	@mkdir -p $(dir $@)
	sed -e 's/^\(localparam integer ERM_SLOTS =\) 10;/\1 3;/' \
		-e 's/^\(localparam integer ERM_FIFO_ROWS =\) 64;/\1 4;/' $< > $@.tmp
	grep -q '^localparam integer ERM_SLOTS = 3;' $@.tmp
	grep -q '^localparam integer ERM_FIFO_ROWS = 4;' $@.tmp
	mv $@.tmp $@

formal-drain-% formal-seq-%: export FV_SMALL_DEFS := $(FORMAL_SMALL_DEFS)

formal-drain-%: $(FORMAL_SMALL_DEFS)
	cd dv/formal/drain && $(SBY) -f -d $(abspath $(BUILD))/formal/drain_$* drain.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/drain_$*)

formal-seq-%: $(FORMAL_SMALL_DEFS)
	cd dv/formal/seq && $(SBY) -f -d $(abspath $(BUILD))/formal/seq_$* seq.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/seq_$*)

clean:
	rm -rf $(BUILD)

# Proofs of make ci after the DP Verilator step, see the order above
ifeq ($(CI_ORDER),1)
$(addprefix formal-mul-,$(FORMAL_MUL)) $(addprefix formal-mul8-,$(FORMAL_MUL8)) formal-port \
	$(addprefix formal-drain-,$(FORMAL_DRAIN)) $(addprefix formal-seq-,$(FORMAL_SEQ)) \
	$(addprefix formal-sym-,$(FORMAL_SYM)): | $(TOP_MODEL_DP)
endif
