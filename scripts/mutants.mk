# planted faults, each on its own copy of the RTL against the test of its row
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	+@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(BUILD_DIR)/mutants MUTANT_VECTOR_DIR=$(VECTOR_DIR) \
	VERILATOR=$(VERILATOR) scripts/mutants_run.sh
