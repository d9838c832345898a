# netlist sign-off, outside CI
SIGNOFF_DIR = $(BUILD_DIR)/signoff
EQ_BUDGET_S ?= 3600
EQ_CLOCKS := clk
GLS_TESTS ?= smoke reset_traffic commit_traffic spy
GLS_ROUTED_TESTS ?= $(GLS_TESTS)
GLS_SEED ?= 1
GLS_TIMEOUT ?= 3600
GLS_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v))
GLS_EMPTY_MODELS = $(GLS_MODEL_DIR)/empty.v
gls_macro_models_default := $(MACRO_MODELS)
gls_macro_models_stripped :=

# routed netlists, by default where the layout leaves them
routed_netlist = $(or $(ROUTED_NETLIST_$(1)),$(abspath $(BUILD_DIR))/pnr/results/asap7/$(TOP)/$(1)/6_final.v)

EQ_SYNTH_RUNS := $(foreach build,$(TP_BUILDS),$(SIGNOFF_DIR)/$(build)/eq-synth.result)
EQ_ROUTED_RUNS := $(foreach build,$(TP_BUILDS),$(SIGNOFF_DIR)/$(build)/eq-routed.result)
gls_runs = $(foreach build,$(TP_BUILDS),$(foreach test,$(2),$(SIGNOFF_DIR)/$(build)/gls-$(1)-$(test).result))
GLS_RUNS := $(call gls_runs,synth,$(GLS_TESTS))
GLS_ROUTED_RUNS := $(call gls_runs,routed,$(GLS_ROUTED_TESTS))

.PHONY: signoff lec lec-routed gls gls-routed
.SECONDARY: $(foreach build,$(TP_BUILDS),$(foreach kind,synth routed gls-synth gls-routed,$(SIGNOFF_DIR)/$(build)/$(kind)/$(TOP).v))
signoff: lec lec-routed gls gls-routed

# $(1) target name, then the result files
signoff_summary = cat /dev/null $(2) | awk '{ print } /^PASS/ { passed++ } /^FAIL/ { failed++ } \
	END { print "$(1): " passed + 0 " passed, " failed + 0 " failed"; exit failed > 0 || NR == 0 }'

lec: $(EQ_SYNTH_RUNS)
	@$(call signoff_summary,lec,$^)

lec-routed: $(EQ_ROUTED_RUNS)
	@$(call signoff_summary,lec-routed,$^)

gls: $(GLS_RUNS)
	@$(call signoff_summary,gls,$^)

gls-routed: $(GLS_ROUTED_RUNS)
	@$(call signoff_summary,gls-routed,$^)

# synthesis as make synth does it, also writing the reference and the stages that
# guide the proof; the netlist is the same
$(SIGNOFF_DIR)/%/synth/report.txt: $(filter rtl/%,$(SOURCES)) $(SDC) tools/synth.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@if [ -z "$(FLOW_HOME)" ]; then echo "FAIL signoff synth $* (FLOW_HOME is not set)"; exit 1; fi
	@start=$$(date +%s); $(call syn_run,build=$* top=$(TOP) list=$(call rtl_list,$*) sdc=$(SDC) \
	out=$(@D) threads=$(SYN_THREADS) parameters="$(subst -G,,$(top_params_$*))" \
	defines=$(MACRO_DEFINE) std_libs="$(SYN_STD_LIBS)" macro_libs="$(SYN_MACRO_LIBS)" \
	dont_use="$(SYN_DONT_USE)" stages=$(@D)/stages reference=$(@D)/reference.v) \
	> $(@D)/synth.log 2>&1 || { echo "FAIL signoff synth $* (see $(@D)/synth.log)"; exit 1; }; \
	echo "synthesis of $* took $$(( $$(date +%s) - start )) s" > $(@D)/wall.txt

# The checker refuses inputs in its own folder and paths through symbolic links, so
# each job runs in the real build folder with its netlist one folder below.
# $(1) netlist kind (synth or routed)
define eq_rule
$(SIGNOFF_DIR)/%/eq-$(1).result: $(SIGNOFF_DIR)/%/$(1)/$(TOP).v $(SIGNOFF_DIR)/%/synth/report.txt \
	$(EQ_JOB_TEMPLATE)
	@rm -f $$@ $$(@D)/eq-$(1).json
	@$$(call eq_job,$$(@D)/eq-$(1).yaml,synth/reference.v,$(1)/$(TOP).v,synth/stages,\
	$$(SYN_STD_LIBS) $$(SYN_MACRO_LIBS),$$(EQ_CLOCKS),eq-$(1),$$(EQ_BUDGET_S))
	@cd $$$$(realpath $$(@D)) || exit 1; start=$$$$(date +%s); \
	$$(call eq_run,eq-$(1).yaml) > eq-$(1).out 2>&1; status=$$$$?; \
	wall=$$$$(( $$$$(date +%s) - start )); \
	verdict=$$$$($$(call eq_verdict,eq-$(1).json)); \
	if [ $$$$status -eq 0 ]; then line="PASS lec $(1) $$*"; else line="FAIL lec $(1) $$*"; fi; \
	echo "$$$$line (exit $$$$status, $$$${verdict:-no verdict}, $$$$wall s; see $$(@D)/eq-$(1).log)" \
	> eq-$(1).result.tmp; mv eq-$(1).result.tmp eq-$(1).result
endef
$(eval $(call eq_rule,synth))
$(eval $(call eq_rule,routed))

# the netlist is written before the report, so it is touched once to stay up to date
$(SIGNOFF_DIR)/%/synth/$(TOP).v: $(SIGNOFF_DIR)/%/synth/report.txt
	@test -s $@ && touch $@

# Cells with no logic (taps, fillers, decaps) are left out of the routed copy, as
# the kit's empty models name them.
define routed_rule
$(SIGNOFF_DIR)/$(1)/routed/$(TOP).v: $(wildcard $(call routed_netlist,$(1))) $(GLS_EMPTY_MODELS) \
	$(SIGNOFF_DIR)/$(1)/synth/report.txt
	@if [ ! -s "$(call routed_netlist,$(1))" ]; then echo "FAIL routed netlist $(1) (none at \
	$(call routed_netlist,$(1)); run make pnr or set ROUTED_NETLIST_$(1))"; exit 1; fi
	@layout_input=$$(dir $(call routed_netlist,$(1)))1_2_yosys.v; \
	if [ -f $$$$layout_input ] && ! cmp -s $$$$layout_input $(SIGNOFF_DIR)/$(1)/synth/$(TOP).v; then \
	echo "FAIL routed netlist $(1) (the layout started from $$$$layout_input, which is not the \
	netlist of this RTL; run make pnr again)"; exit 1; fi
	@mkdir -p $$(@D)
	@awk 'FNR == NR { if ($$$$1 == "module") { name = $$$$2; sub(/[ (;].*/, "", name); empty[name] = 1 } next } \
	skip { if (/;/) skip = 0; next } ($$$$1 in empty) { if (!/;/) skip = 1; next } { print }' \
	$(GLS_EMPTY_MODELS) $(call routed_netlist,$(1)) > $$@.tmp && mv $$@.tmp $$@
endef
$(foreach build,$(TP_BUILDS),$(eval $(call routed_rule,$(build))))

# the netlist takes the bench's parameters, and refuses values other than its build's
# $(1) netlist kind (synth or routed)
define gls_copy_rule
$(SIGNOFF_DIR)/%/gls-$(1)/$(TOP).v: $(SIGNOFF_DIR)/%/$(1)/$(TOP).v
	@mkdir -p $$(@D)
	@awk -v top=$(TOP) -v params="$$(subst -G,,$$(top_params_$$*))" '{ print } \
	!done && $$$$1 ~ "^module" && ($$$$2 == top || index($$$$2, top "(") == 1) { header = 1 } \
	!done && header && /\);[ \t]*$$$$/ { n = split(params, list, " "); condition = ""; \
	  for (i = 1; i <= n; i++) { split(list[i], pair, "="); \
	    print "  parameter " pair[1] " = " pair[2] ";"; \
	    condition = condition (i > 1 ? " || " : "") pair[1] " != " pair[2] } \
	  print "  if (" condition ") begin : g_build_check"; \
	  print "    $$$$error(\"this netlist is built with " params "\");"; \
	  print "  end"; done = 1 } \
	END { if (!done) exit 1 }' $$< > $$@.tmp && mv $$@.tmp $$@
endef
$(eval $(call gls_copy_rule,synth))
$(eval $(call gls_copy_rule,routed))

# the run's name keeps the label gls for the synthesized netlist
gls_label_synth := gls
gls_label_routed := gls-routed

# $(1) netlist kind, $(2) test
define gls_run_rule
$(SIGNOFF_DIR)/%/gls-$(1)-$(2).result: $(SIGNOFF_DIR)/%/gls-$(1)/$(TOP).v dv/top_gls.f $(SOURCES) \
	$(TEST_INPUTS) scripts/run_test.sh FORCE
	@start=$$$$(date +%s); TEST_TIMEOUT=$(GLS_TIMEOUT) scripts/run_test.sh $$@ $$(@D)/gls-$(1)-$(2).log \
	"top $(2) $$* $(gls_label_$(1)) $(GLS_SEED)" -- $$(call gls_run,$$(bench_params_$$*) -f dv/top_gls.f \
	$$(GLS_CELL_MODELS) $$(GLS_EMPTY_MODELS) $$(gls_macro_models_$$*) $$<,$(GLS_SEED),\
	$$(call run_plusargs,$(2),$(GLS_SEED))); \
	echo "$$$$(cat $$@), $$$$(( $$$$(date +%s) - start )) s" > $$@.tmp; mv $$@.tmp $$@
endef
$(foreach test,$(sort $(GLS_TESTS)),$(eval $(call gls_run_rule,synth,$(test))))
$(foreach test,$(sort $(GLS_ROUTED_TESTS)),$(eval $(call gls_run_rule,routed,$(test))))
