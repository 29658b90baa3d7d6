# Dot unit proofs, INT4 and E2M1
FORMAL_DOT4 := res pair_01 pair_23 pair_45 pair_67 cover e2m1_res e2m1_pair_01 e2m1_pair_23 \
	e2m1_pair_45 e2m1_pair_67 e2m1_cover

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
