# Mutation campaign, included by the Makefile after VFLAGS and RUN_FLAGS
MUT_JOBS ?= $(shell nproc)
MUT_BUILD = $(abspath $(BUILD)/mutants)

# Flags of unit-% with one job and no C++ optimisation per mutant, and make
# run apart from Verilator so that a mutant can reuse the unchanged build. The
# sampled runs are short, so many cheap builds side by side finish first.
# With one job Verilator would group the model into a single C++ file, so
# grouping is off and a mutant recompiles only the files its fault changed.
MUT_VFLAGS = $(subst --binary,--cc --exe --main,$(subst -O1,-O0,$(subst -j $(JOBS),-j 1, \
	$(filter-out -MAKEFLAGS OPT_FAST=%,$(VFLAGS))))) --output-groups 0
MUT_MAKEFLAGS = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# The campaign runs its own builds beside make's jobs, so it leaves make's
# jobserver alone: its inner makes would take every token that comes free.
# Wall-clock guards against a hung build or run on a loaded machine, never a kill
MUT_BUILD_TIMEOUT ?= 3600
MUT_RUN_TIMEOUT ?= 1800

MUT_ENV = MUT_BUILD='$(MUT_BUILD)' MUT_JOBS=$(MUT_JOBS) MUT_VFLAGS='$(MUT_VFLAGS)' \
	MUT_MAKEFLAGS='$(MUT_MAKEFLAGS)' MUT_BUILD_TIMEOUT=$(MUT_BUILD_TIMEOUT) \
	MUT_RUN_TIMEOUT=$(MUT_RUN_TIMEOUT) MUT_RUN_FLAGS='$(RUN_FLAGS)' PY='$(PY)' \
	$(foreach t,$(UNIT_TESTS),UNIT_ARGS_$(t)='$(UNIT_ARGS_$(t))')

.PHONY: mutants mutants-record

mutants: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@env -u MAKEFLAGS -u MFLAGS $(MUT_ENV) dv/mutants/mutate.sh $(MUT_ARGS)

# Also writes each result into the status column of the table
mutants-record: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@env -u MAKEFLAGS -u MFLAGS $(MUT_ENV) dv/mutants/mutate.sh --record $(MUT_ARGS)
