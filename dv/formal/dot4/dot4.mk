# INT4 dot unit proofs
FORMAL_DOT4 := res pair_01 pair_23 pair_45 pair_67 cover

.PHONY: formal-dot4

formal: formal-dot4

formal-dot4: $(addprefix formal-dot4-,$(FORMAL_DOT4))

formal-dot4-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/dot4 && $(SBY) -f -d $(abspath $(BUILD))/formal/dot4_$* dot4.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/dot4_$*)

ifeq ($(CI_ORDER),1)
$(addprefix formal-dot4-,$(FORMAL_DOT4)): | $(TOP_MODEL_DP)
endif
