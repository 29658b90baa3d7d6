# Unit test sweep sizes: sampled in make test, in full in make soak
#
# +sample is the kept share of every flip sweep of a testbench in per mille,
# drawn with +sample_seed. The counts are random rows or products. A unit not
# listed here runs its sweeps in full in make test too, and so do the flips of
# the stochastic rounding and INT4 dot unit registers in every unit.
SAMPLE_SEED ?= 1

# A unit is a folder with a file list, so this file and the shared sampling
# include are not taken for units
UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

UNIT_ARGS_cell_lp ?= +sample=60 +sample_seed=$(SAMPLE_SEED) +count=50000 +rand_ops=100000 \
	+sr_count=10000 +int4_count=2000
UNIT_ARGS_cell_dp ?= +sample=250 +sample_seed=$(SAMPLE_SEED) +count=50000 +silent=100000
UNIT_ARGS_mul_lp ?= +sample=50 +sample_seed=$(SAMPLE_SEED) +products=100000
UNIT_ARGS_mul_dp ?= +sample=100 +sample_seed=$(SAMPLE_SEED) +products=100000
UNIT_ARGS_stage ?= +sample=100 +sample_seed=$(SAMPLE_SEED)
UNIT_ARGS_stage_lp ?= +sample=150 +sample_seed=$(SAMPLE_SEED)

# The cell, stage and symmetry benches keep the cell submodules out of line,
# without lookup tables, and their C++ in four files of each kind. Their
# verdicts and logs are unchanged and coverage marks the same points as hit,
# but the counts are not all the same. Line and branch counts of the
# combinational cell logic count evaluations, also those made while inputs
# still settle, and the evaluation order changes. Most of them move by less
# than 2%, and a few rare arms of erm_round_lp in unit-sym by several times.
# A few cover properties of the cell checkers (c_wrap, c_below_grid,
# c_tiny_on_grid and c_sr_float) gain or lose one or two hits in unit-stage
# and unit-sym.
UNIT_SPLIT_LP := dv/unit/cell_lp/cell_split.vlt -fno-table --output-groups 4
UNIT_SPLIT_DP := dv/unit/cell_dp/cell_split.vlt -fno-table --output-groups 4
UNIT_VFLAGS_cell_lp ?= $(UNIT_SPLIT_LP)
UNIT_VFLAGS_stage_lp ?= $(UNIT_SPLIT_LP)
UNIT_VFLAGS_sym ?= $(UNIT_SPLIT_LP)
UNIT_VFLAGS_cell_dp ?= $(UNIT_SPLIT_DP)
UNIT_VFLAGS_stage ?= $(UNIT_SPLIT_DP)

# These units upset voted copies with their checkers on, so the checkers'
# no-repair-without-an-upset assertions are off in them
UNIT_ARGS_seq ?= +erm_upsets +seed=13
UNIT_ARGS_drain ?= +erm_upsets
UNIT_ARGS_drain_wait ?= +erm_upsets

# Full sweeps, the same runs as the testbench defaults
SOAK_ARGS_cell_lp := +sample=1000 +count=100000 +rand_ops=1000000 +sr_count=40000 +int4_count=10000
SOAK_ARGS_cell_dp := +sample=1000 +count=200000 +silent=850000
SOAK_ARGS_mul_lp := +sample=1000 +products=1000000
SOAK_ARGS_mul_dp := +sample=1000 +products=1000000
SOAK_ARGS_stage := +sample=1000
SOAK_ARGS_stage_lp := +sample=1000

# The LP stage testbench is built from the bench body in dv/unit/stage
$(BUILD)/unit/stage_lp/obj/tb_stage_lp: $(wildcard dv/unit/stage/*)

SOAK_UNITS := $(patsubst SOAK_ARGS_%,%,$(filter SOAK_ARGS_%,$(.VARIABLES)))

.PHONY: soak

soak: $(addprefix soak-,$(SOAK_UNITS))

soak-%: venv
	$(MAKE) --no-print-directory unit-$* UNIT_ARGS_$*='$(SOAK_ARGS_$*)'

# Sequencer bench at several seeds, each run in a folder of its own, for
# example make unit-seq-seeds SEQ_SEEDS="2 14". make test keeps the one seed
# in UNIT_ARGS_seq.
SEQ_SEEDS ?= $(shell seq 1 20)

.PHONY: unit-seq-seeds

unit-seq-seeds: $(addprefix unit-seq-seed-,$(SEQ_SEEDS))

unit-seq-seed-%: $(BUILD)/unit/seq/obj/tb_seq venv
	@mkdir -p $(BUILD)/unit/seq/seed$*
	@cd $(BUILD)/unit/seq/seed$* && PY=$(PY) ROOT=$(CURDIR) \
		../obj/tb_seq $(RUN_FLAGS) $(COV_RUN_FLAGS) +root=$(CURDIR) \
		$(filter-out +seed=%,$(UNIT_ARGS_seq)) +seed=$* > run.log 2>&1; \
		status=$$?; $(SVA_VERDICT); \
		if grep -q '^TEST PASSED' run.log && [ $$status -eq 0 ]; then \
			echo "unit-seq seed $*: passed"; \
		else grep -m5 '^ERROR' run.log; echo "unit-seq seed $*: FAILED"; exit 1; fi
