# formal proofs, one task of a proof file per run
SBY ?= sby
FORMAL_TIMEOUT ?= 300
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_RUNS := deskew_fifo.prove deskew_fifo.cover sorter.prove_small sorter.prove_large sorter.prove_long \
	sorter.prove_wide sorter.prove_full \
	sorter.cover receiver.prove receiver.cover latency.default_prove latency.stripped_prove \
	latency.default_cover
FORMAL_RUNS += bdt_latency.prove_small bdt_latency.prove_deep bdt_latency.cover bdt_hold.prove_small \
	bdt_hold.prove_wide bdt_hold.cover bdt_commit.models_small bdt_commit.models_wide \
	bdt_commit.epochs_small bdt_commit.epochs_wide bdt_commit.cover
FORMAL_RUNS += pf_latency.prove_w0 pf_latency.prove_w8 pf_latency.prove_w15 pf_latency.cover \
	pf_slots.prove_w0 pf_slots.prove_w8 pf_slots.cover pf_hold.framer_hold pf_hold.cover
FORMAL_RESULTS := $(addprefix formal-,$(FORMAL_RUNS))

.PHONY: formal $(FORMAL_RESULTS)
formal: $(FORMAL_RESULTS)

# a run passes only when the tool exits cleanly and marks the task PASS
$(FORMAL_RESULTS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@$(call check,formal $*,$(FORMAL_DIR)/$*.log,\
	( timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$(basename $*).sby \
	$(patsubst .%,%,$(suffix $*)) && test -f $(FORMAL_DIR)/$*/PASS ))
	@sed -n -e 's/.*summary: \(Elapsed clock time.*\)/  \1/p' $(FORMAL_DIR)/$*.log
