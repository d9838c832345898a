# alpha vectors of the correlator's pass core, written by the NumPy model with the fixed seed of each case
PYTHON ?= python3
PF_VECTOR_DIR := $(BUILD_DIR)/vectors
PF_ALPHA_CASES := zero smallest full_scale terms random equal_terms equal_sweep
PF_VECTORS := $(foreach case,$(PF_ALPHA_CASES),$(PF_VECTOR_DIR)/pf_alpha_$(case).meta.hex)
TEST_INPUTS += $(PF_VECTORS)

.PHONY: pf_vectors
pf_vectors: $(PF_VECTORS)

# the meta file is written last, so it stands for both files of a case
$(PF_VECTOR_DIR)/pf_alpha_%.meta.hex: dv/model/wv_pf_alpha.py
	@mkdir -p $(@D)
	@$(PYTHON) -B dv/model/wv_pf_alpha.py --out $(@D) --case $*
