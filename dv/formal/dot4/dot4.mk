# INT4 dot unit proof
.PHONY: formal-dot4

formal: formal-dot4

formal-dot4: formal-dot4-prove formal-dot4-cover

formal-dot4-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/dot4 && $(SBY) -f -d $(abspath $(BUILD))/formal/dot4_$* dot4.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/dot4_$*)

ifeq ($(CI_ORDER),1)
formal-dot4-prove formal-dot4-cover: | $(TOP_MODEL_DP)
endif
