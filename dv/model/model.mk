# Reference model checks and vector generation
# Needs PY (the virtual environment's python) and BUILD from the including Makefile.

MODEL_DIR := dv/model
MODEL_SRC := $(addprefix $(MODEL_DIR)/,erm_fp.py erm_model.py erm_gen.py)
MODEL_CASES := $(wildcard dv/tests/cases/*.txt)
MODEL_TESTS := bf16_directed bf16_random bf16_stall fmt_random proto_errors reset_traffic \
	reset_short rate dp_directed dp_random dp_stall dp_proto_errors dp_reset_traffic \
	dp_reset_short dp_rate
CELL_COUNT ?= 20000
CELL_SEED ?= 1

.PHONY: model-check model-vectors

model-check: venv
	JOBS=$(JOBS) $(PY) $(MODEL_DIR)/check_model.py

model-vectors: $(addprefix $(BUILD)/vectors/,$(addsuffix .vec,$(MODEL_TESTS)) cell_bf16.txt cell_mixed.txt cell_mx.txt)

$(BUILD)/vectors:
	mkdir -p $@

$(BUILD)/vectors/cell_%.txt: $(MODEL_SRC) | $(BUILD)/vectors venv
	$(PY) $(MODEL_DIR)/erm_gen.py cell --fmt $* --seed $(CELL_SEED) --count $(CELL_COUNT) --out $@

$(BUILD)/vectors/%.vec: $(MODEL_SRC) $(MODEL_CASES) | $(BUILD)/vectors venv
	$(PY) $(MODEL_DIR)/erm_gen.py top --test $* --out $@
