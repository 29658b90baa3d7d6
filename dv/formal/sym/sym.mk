# Lane and row symmetry proofs at one and two stages. The proofs read a copy
# of the shared definitions with three slots, an eight-row result FIFO and hold
# RAMs of three slots, built here.
FORMAL_SYM_DEFS := $(abspath $(BUILD))/formal/sym_defs.vh
FORMAL_SYM := column_prove row_prove column_cover row_cover \
	column2_prove row2_prove column2_cover row2_cover

.PHONY: formal-sym

formal: formal-sym

formal-sym: $(addprefix formal-sym-,$(FORMAL_SYM))

$(FORMAL_SYM_DEFS): rtl/erm_dpas_defs.vh
	@mkdir -p $(dir $@)
	sed -e 's/^\(localparam integer ERM_SLOTS =\) 10;/\1 3;/' \
		-e 's/^\(localparam integer ERM_FIFO_ROWS =\) 64;/\1 8;/' \
		-e 's/^\(localparam integer ERM_HOLD_ROWS =\) 80;/\1 24;/' $< > $@.tmp
	grep -q '^localparam integer ERM_SLOTS = 3;' $@.tmp
	grep -q '^localparam integer ERM_FIFO_ROWS = 8;' $@.tmp
	grep -q '^localparam integer ERM_HOLD_ROWS = 24;' $@.tmp
	mv $@.tmp $@

formal-sym-%: export FV_SYM_DEFS := $(FORMAL_SYM_DEFS)

formal-sym-%: $(FORMAL_SYM_DEFS)
	@mkdir -p $(BUILD)/formal
	cd dv/formal/sym && $(SBY) -f -d $(abspath $(BUILD))/formal/sym_$* sym.sby $*
	@$(call FORMAL_PASS,$(abspath $(BUILD))/formal/sym_$*)
