# the trained forest of the chained bench, committed and regenerated on request
PYTHON ?= python3
FOREST_DIR := dv/tests/cases
FOREST_CASES := $(FOREST_DIR)/wv_bdt_forest.hex $(FOREST_DIR)/wv_bdt_forest_frames.hex
TEST_INPUTS += $(FOREST_CASES)

.PHONY: forest
forest:
	@mkdir -p $(FOREST_DIR)
	@$(PYTHON) -B dv/model/wv_bdt_train.py --out $(FOREST_DIR)
