# planted test bugs of dv/mutants.tsv, each on its own copy of the RTL against its row test
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	+@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(BUILD_DIR)/mutants MUTANT_VECTOR_DIR=$(VECTOR_DIR) \
	scripts/mutants_run.sh $(MUTANT_ROWS)
