# Mutation campaign, included by the Makefile after VFLAGS and RUN_FLAGS
MUT_JOBS ?= $(shell nproc)
MUT_BUILD = $(abspath $(BUILD)/mutants)

# Flags of unit-% with one build job and no C++ optimisation per mutant. The
# sampled runs are short, so many cheap builds side by side finish first.
MUT_VFLAGS = $(subst -O1,-O0,$(subst -j $(JOBS),-j 1,$(VFLAGS))) \
	-MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

MUT_ENV = MUT_BUILD='$(MUT_BUILD)' MUT_JOBS=$(MUT_JOBS) MUT_VFLAGS='$(MUT_VFLAGS)' \
	MUT_RUN_FLAGS='$(RUN_FLAGS)' PY='$(PY)' \
	$(foreach t,$(UNIT_TESTS),UNIT_ARGS_$(t)='$(UNIT_ARGS_$(t))')

.PHONY: mutants mutants-record

mutants: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@$(MUT_ENV) dv/mutants/mutate.sh $(MUT_ARGS)

# Also writes each result into the status column of the table
mutants-record: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@$(MUT_ENV) dv/mutants/mutate.sh --record $(MUT_ARGS)
