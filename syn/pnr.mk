# layout of every build by the stock flow, not part of CI
PNR_BUILDS ?= $(BUILDS)
PNR_THREADS ?= 2
PNR_WORK = $(abspath $(BUILD_DIR))/pnr
PNR_PYTHON ?= python3
# $(1) stage folder, $(2) build
pnr_stage_dir = $(PNR_WORK)/$(1)/asap7/$(top_$(2))/$(2)

# RAM macros that each build places
pnr_macros_default := 1
pnr_macros_stripped := 0
pnr_macros_classifier := 0
pnr_macros_correlator := 0

PNR_RUNS := $(foreach build,$(PNR_BUILDS),$(BUILD_DIR)/pnr/$(build)/checks.txt)
.PHONY: pnr
pnr: $(PNR_RUNS)
	@cat $^

# The flow starts from the synthesis netlist. Both files of its synthesis step are
# placed by hand and kept from remaking (-o), so the flow's own synthesis never runs,
# and every call starts over from the floorplan. The flow makes some files as side
# effects of others, so it runs serially (-j1).
$(BUILD_DIR)/pnr/%/checks.txt: $(BUILD_DIR)/synth/%/report.txt syn/%/config.mk syn/wv_top.sdc \
	syn/pnr_checks.tcl syn/pnr_check.py syn/pnr.mk
	@rm -f $@
	@for stage in logs objects reports results; do rm -rf $(call pnr_stage_dir,$$stage,$*); done
	@mkdir -p $(@D) $(call pnr_stage_dir,results,$*)
	@cp $(BUILD_DIR)/synth/$*/$(top_$*).v $(call pnr_stage_dir,results,$*)/1_2_yosys.v
	@cp $(SDC) $(call pnr_stage_dir,results,$*)/1_2_yosys.sdc
	@date +%s > $(@D)/start
	@$(call pnr_flow,-j1 DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk WORK_HOME=$(PNR_WORK) \
	WV_SYNTH_DIR=$(abspath $(BUILD_DIR)/synth/$*) NUM_CORES=$(PNR_THREADS) \
	-o $(call pnr_stage_dir,results,$*)/1_2_yosys.v -o $(call pnr_stage_dir,results,$*)/1_2_yosys.sdc \
	finish) > $(@D)/flow.log 2>&1; echo $$? > $(@D)/flow_status
	@date +%s > $(@D)/end
	@$(PNR_PYTHON) syn/pnr_check.py --build $* --flow-status $(@D)/flow_status \
	--wall $(@D)/start $(@D)/end --reports $(call pnr_stage_dir,reports,$*) \
	--results $(call pnr_stage_dir,results,$*) --logs $(call pnr_stage_dir,logs,$*) \
	--macros $(pnr_macros_$*) > $@.tmp; status=$$?; cat $@.tmp; \
	if [ $$status -eq 0 ]; then mv $@.tmp $@; else echo "FAIL pnr $* (see $(@D))"; exit 1; fi
