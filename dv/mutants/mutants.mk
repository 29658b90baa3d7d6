# Mutation campaign, included by the Makefile after VFLAGS and RUN_FLAGS
MUT_JOBS ?= 4
MUT_VJOBS ?= 2
MUT_BUILD = $(BUILD)/mutants

# Same Verilator flags as unit-%, with fewer build jobs per mutant
MUT_ENV = MUT_VFLAGS='$(subst -j $(JOBS),-j $(MUT_VJOBS),$(VFLAGS))' \
	MUT_RUN_FLAGS='$(RUN_FLAGS)' MUT_PY='$(PY)' \
	$(foreach t,$(UNIT_TESTS),UNIT_ARGS_$(t)='$(UNIT_ARGS_$(t))')

.PHONY: mutants mutants-record

mutants: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@$(MUT_ENV) $(PY) dv/mutants/mutate.py run --build $(MUT_BUILD) --jobs $(MUT_JOBS) $(MUT_ARGS)

# Also writes each result into the status column of the table
mutants-record: venv
	$(if $(VFLAGS),,$(error mutants.mk must be included by the Makefile))
	@$(MUT_ENV) $(PY) dv/mutants/mutate.py run --build $(MUT_BUILD) --jobs $(MUT_JOBS) --record $(MUT_ARGS)
