# Transposed B load: B port into the held B stores of every stage
FORMAL_BT := lp_prove dp_prove lp_cover dp_cover

.PHONY: formal-bt

formal-bt: $(addprefix formal-bt-,$(FORMAL_BT))

formal-bt-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/bt && $(SBY) -f -d $(abspath $(BUILD))/formal/bt_$* bt.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/bt_$*)

ifeq ($(CI_ORDER),1)
$(addprefix formal-bt-,$(FORMAL_BT)): | $(TOP_MODEL_DP)
endif
