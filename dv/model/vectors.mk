# test vectors, written by the NumPy model with the fixed seed of each case
PYTHON ?= python3
VECTOR_DIR := $(BUILD_DIR)/vectors
VECTOR_CASES := solver_corner solver_random solver_negative solver_clamp solver_sat solver_shower top_shower
VECTORS := $(foreach case,$(VECTOR_CASES),$(VECTOR_DIR)/$(case)_meta.hex)
TEST_INPUTS += $(VECTORS)

.PHONY: vectors
vectors: $(VECTORS)

# the meta file is written last, so it stands for every file of a case
$(VECTOR_DIR)/%_meta.hex: dv/model/wv_vectors.py dv/model/wv_numerics.py
	@mkdir -p $(@D)
	@$(PYTHON) -B dv/model/wv_vectors.py --out $(@D) --case $*
