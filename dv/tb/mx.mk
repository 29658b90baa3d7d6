# Top-level tests of the block-scaled formats and the bt vote, run from the
# binaries of top.mk

TOP_MX_TESTS_LP := mx_directed mx_illegal mx_stall rate_mx fault_mx fault_cell_mx review_bt_vote
TOP_MX_TESTS_DP := dp_mx_illegal dp_review_bt_vote
TOP_TESTS_LP += $(TOP_MX_TESTS_LP)
TOP_TESTS_DP += $(TOP_MX_TESTS_DP)
TOP_TESTS += $(TOP_MX_TESTS_LP) $(TOP_MX_TESTS_DP)

TOP_VEC_mx_directed := mx_directed
TOP_VEC_mx_illegal := mx_illegal
TOP_VEC_mx_stall := mx_stall
TOP_VEC_rate_mx := rate_mx
TOP_VEC_fault_mx := fault_mx
TOP_VEC_fault_cell_mx := fault_mx
TOP_VEC_review_bt_vote := bt_vote
TOP_VEC_dp_mx_illegal := dp_mx_illegal
TOP_VEC_dp_review_bt_vote := dp_bt_vote

TOP_ARGS_mx_directed := +mode=stream +seed=80 +stall=10 +rstall=10
TOP_ARGS_mx_illegal := +mode=proto +seed=81 +stall=10 +rstall=10
TOP_ARGS_dp_mx_illegal := +mode=proto +seed=82 +stall=10 +rstall=10
TOP_ARGS_mx_stall := +mode=stream +seed=83 +stall=30 +rstall=30
TOP_ARGS_rate_mx := +mode=review +review=mx_rate +seed=84 +stall=0 +rstall=0
TOP_ARGS_fault_mx := +mode=review +review=mx_scale +seed=85 +stall=10 +rstall=0 +passes=3 \
	+gapmin=20 +gapmax=60
# Every register of the lane cell on mixed mx traffic, so the scale sum and the
# widened exponents are among the targets
TOP_ARGS_fault_cell_mx := +mode=fault +fault=cell +seed=88 +stall=10 +rstall=0 +passes=4
TOP_ARGS_review_bt_vote := +mode=review +review=bt_vote +seed=86 +stall=10 +rstall=10 \
	+gapmin=0 +gapmax=8
TOP_ARGS_dp_review_bt_vote := +mode=review +review=bt_vote +seed=87 +stall=10 +rstall=10 \
	+gapmin=0 +gapmax=8

# Flip targets from the one-lane flop lists that the control targets use
TOP_MX := $(TOP_DIR)/ctl/erm_tb_mx_targets.svh
TOP_MX_DP := $(TOP_DIR_DP)/ctl/erm_tb_mx_targets.svh
TOP_MX_SOURCES := dv/tb/erm_mx_targets.py dv/tb/erm_ctl_targets.py
TOP_CTL_FLAGS += +define+ERM_TB_MX_TARGETS
TOP_CTL_FLAGS_DP += +define+ERM_TB_MX_TARGETS

$(TOP_MX): $(TOP_CTL) $(TOP_MX_SOURCES)
	$(PYTHON) dv/tb/erm_mx_targets.py --flops $(TOP_DIR)/ctl/ctl.flops --out $@

$(TOP_MX_DP): $(TOP_CTL_DP) $(TOP_MX_SOURCES)
	$(PYTHON) dv/tb/erm_mx_targets.py --flops $(TOP_DIR_DP)/ctl/ctl.flops --out $@

$(TOP_MODEL): $(TOP_MX)
$(TOP_MODEL_DP): $(TOP_MX_DP)

# top.mk has made its run rules by now, so these tests get theirs here
$(foreach test,$(TOP_MX_TESTS_LP),$(eval TOP_BIN_$(test) := $(TOP_BIN)))
$(foreach test,$(TOP_MX_TESTS_LP),$(eval TOP_RUN_$(test) := $(TOP_DIR)/$(test)))
$(foreach test,$(TOP_MX_TESTS_DP),$(eval TOP_BIN_$(test) := $(TOP_BIN_DP)))
$(foreach test,$(TOP_MX_TESTS_DP),$(eval TOP_RUN_$(test) := $(TOP_DIR_DP)/$(test)))
$(foreach test,$(TOP_MX_TESTS_LP) $(TOP_MX_TESTS_DP),$(eval $(call TOP_RUN_RULE,$(test))))

.PHONY: top-mx-tests $(addprefix top-run-,$(TOP_MX_TESTS_LP) $(TOP_MX_TESTS_DP))
top-mx-tests:
	@fail=0; for t in $(TOP_MX_TESTS_LP) $(TOP_MX_TESTS_DP); do \
		echo "=== top-run-$$t"; \
		$(MAKE) --no-print-directory top-run-$$t || { echo "FAIL $$t"; fail=$$((fail+1)); }; \
	done; echo "mx tests: $$fail failed"; [ $$fail -eq 0 ]
