# planted test bugs of dv/mutants.tsv, dv/mutants_classifier.tsv and dv/mutants_correlator.tsv,
# each on its own copy of the RTL against its row test
MUTANT_JOBS ?= 2
MUTANT_BLOCKS ?= trigger classifier correlator
mutant_table_trigger := dv/mutants.tsv
mutant_survivors_trigger := dv/mutants_survivors.list
mutant_table_classifier := dv/mutants_classifier.tsv
mutant_survivors_classifier := dv/mutants_classifier_survivors.list
mutant_table_correlator := dv/mutants_correlator.tsv
mutant_survivors_correlator := dv/mutants_correlator_survivors.list

.PHONY: mutants $(addprefix mutants-,$(MUTANT_BLOCKS))
mutants: $(addprefix mutants-,$(MUTANT_BLOCKS))

# one block at a time, because each run already takes MUTANT_JOBS jobs
mutants-classifier: $(filter mutants-trigger,$(addprefix mutants-,$(MUTANT_BLOCKS)))
mutants-correlator: $(filter mutants-classifier,$(addprefix mutants-,$(MUTANT_BLOCKS)))

$(addprefix mutants-,$(MUTANT_BLOCKS)): mutants-%:
	+@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(BUILD_DIR)/mutants/$* MUTANT_VECTOR_DIR=$(VECTOR_DIR) \
	MUTANT_TABLE=$(mutant_table_$*) MUTANT_SURVIVORS=$(mutant_survivors_$*) \
	scripts/mutants_run.sh $(MUTANT_ROWS)
