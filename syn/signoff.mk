# netlist sign-off, outside CI
SIGNOFF_BUILDS ?= $(BUILDS)
SIGNOFF_DIR = $(BUILD_DIR)/signoff
EQ_BUDGET_S ?= 3600
EQ_CLOCKS := clk
GLS_TESTS ?= smoke reset_traffic commit_traffic spy spy_rearm read_point_gap read_point_gap_wide \
	review_gap_all read_point_flaps
GLS_ROUTED_TESTS ?= $(GLS_TESTS)
GLS_BDT_TESTS ?= smoke reset_traffic
GLS_BDT_ROUTED_TESTS ?= $(GLS_BDT_TESTS)
GLS_PF_TESTS ?= smoke reset_phase
GLS_PF_ROUTED_TESTS ?= $(GLS_PF_TESTS)
GLS_SEED ?= 1
GLS_TIMEOUT ?= 3600
GLS_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v))
GLS_EMPTY_MODELS = $(GLS_MODEL_DIR)/empty.v

# bench, tests and macro models of the gate-level runs of each build
gls_bench_default := top
gls_bench_stripped := top
gls_bench_classifier := bdt_top
gls_bench_correlator := pf_top
gls_tests_synth_default = $(GLS_TESTS)
gls_tests_synth_stripped = $(GLS_TESTS)
gls_tests_synth_classifier = $(GLS_BDT_TESTS)
gls_tests_synth_correlator = $(GLS_PF_TESTS)
gls_tests_routed_default = $(GLS_ROUTED_TESTS)
gls_tests_routed_stripped = $(GLS_ROUTED_TESTS)
gls_tests_routed_classifier = $(GLS_BDT_ROUTED_TESTS)
gls_tests_routed_correlator = $(GLS_PF_ROUTED_TESTS)
gls_macro_models_default := $(MACRO_MODELS)
gls_macro_models_stripped :=
gls_macro_models_classifier :=
gls_macro_models_correlator :=

# The classifier and the correlator are synthesized with the top's default
# parameters, and their benches pass them by name, so their netlists declare them.
gls_params_classifier := NUM_TREES=16 TREE_DEPTH=4
gls_params_correlator := TRACK_WAIT=8
gls_params = $(or $(gls_params_$(1)),$(subst -G,,$(top_params_$(1))))

# macro Liberty files where the build maps macros, as in make synth
signoff_macro_libs = $(if $(filter $(TP_BUILDS),$(1)),$(SYN_MACRO_LIBS))

# $(1) build, $(2) netlist kind (synth, routed, gls-synth or gls-routed)
signoff_netlist = $(SIGNOFF_DIR)/$(1)/$(2)/$(top_$(1)).v

# routed netlists, by default where the layout leaves them
routed_netlist = $(or $(ROUTED_NETLIST_$(1)),$(abspath $(BUILD_DIR))/pnr/results/asap7/$(top_$(1))/$(1)/6_final.v)

EQ_SYNTH_RUNS := $(foreach build,$(SIGNOFF_BUILDS),$(SIGNOFF_DIR)/$(build)/eq-synth.result)
EQ_ROUTED_RUNS := $(foreach build,$(SIGNOFF_BUILDS),$(SIGNOFF_DIR)/$(build)/eq-routed.result)
gls_runs = $(foreach build,$(SIGNOFF_BUILDS),\
	$(foreach test,$(gls_tests_$(1)_$(build)),$(SIGNOFF_DIR)/$(build)/gls-$(1)-$(test).result))
GLS_RUNS := $(call gls_runs,synth)
GLS_ROUTED_RUNS := $(call gls_runs,routed)

.PHONY: signoff lec lec-routed gls gls-routed
.SECONDARY: $(foreach build,$(BUILDS),$(foreach kind,synth routed gls-synth gls-routed,\
	$(call signoff_netlist,$(build),$(kind))))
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
	@start=$$(date +%s); $(call syn_run,build=$* top=$(top_$*) list=$(call rtl_list,$*) sdc=$(SDC) \
	out=$(@D) threads=$(SYN_THREADS) parameters="$(subst -G,,$(top_params_$*))" \
	defines=$(MACRO_DEFINE) std_libs="$(SYN_STD_LIBS)" macro_libs="$(call signoff_macro_libs,$*)" \
	dont_use="$(SYN_DONT_USE)" stages=$(@D)/stages reference=$(@D)/reference.v) \
	> $(@D)/synth.log 2>&1 || { echo "FAIL signoff synth $* (see $(@D)/synth.log)"; exit 1; }; \
	echo "synthesis of $* took $$(( $$(date +%s) - start )) s" > $(@D)/wall.txt

# The checker refuses inputs in its own folder and paths through symbolic links, so
# each job runs in the real build folder with its netlist one folder below.
# $(1) build, $(2) netlist kind (synth or routed)
define eq_rule
$(SIGNOFF_DIR)/$(1)/eq-$(2).result: $(call signoff_netlist,$(1),$(2)) $(SIGNOFF_DIR)/$(1)/synth/report.txt \
	$(EQ_JOB_TEMPLATE)
	@rm -f $$@ $$(@D)/eq-$(2).json
	@$$(call eq_job,$$(@D)/eq-$(2).yaml,synth/reference.v,$(2)/$(top_$(1)).v,synth/stages,\
	$$(SYN_STD_LIBS) $$(call signoff_macro_libs,$(1)),$$(EQ_CLOCKS),eq-$(2),$$(EQ_BUDGET_S),$(top_$(1)))
	@cd $$$$(realpath $$(@D)) || exit 1; start=$$$$(date +%s); \
	$$(call eq_run,eq-$(2).yaml) > eq-$(2).out 2>&1; status=$$$$?; \
	wall=$$$$(( $$$$(date +%s) - start )); \
	verdict=$$$$($$(call eq_verdict,eq-$(2).json)); \
	if [ $$$$status -eq 0 ]; then line="PASS lec $(2) $(1)"; else line="FAIL lec $(2) $(1)"; fi; \
	echo "$$$$line (exit $$$$status, $$$${verdict:-no verdict}, $$$$wall s; see $$(@D)/eq-$(2).log)" \
	> eq-$(2).result.tmp; mv eq-$(2).result.tmp eq-$(2).result
endef
$(foreach build,$(BUILDS),$(eval $(call eq_rule,$(build),synth)))
$(foreach build,$(BUILDS),$(eval $(call eq_rule,$(build),routed)))

# the netlist is written before the report, so it is touched once to stay up to date
define synth_netlist_rule
$(call signoff_netlist,$(1),synth): $(SIGNOFF_DIR)/$(1)/synth/report.txt
	@test -s $$@ && touch $$@
endef
$(foreach build,$(BUILDS),$(eval $(call synth_netlist_rule,$(build))))

# Cells with no logic (taps, fillers, decaps) are left out of the routed copy, as
# the kit's empty models name them.
define routed_rule
$(call signoff_netlist,$(1),routed): $(wildcard $(call routed_netlist,$(1))) $(GLS_EMPTY_MODELS) \
	$(SIGNOFF_DIR)/$(1)/synth/report.txt
	@if [ ! -s "$(call routed_netlist,$(1))" ]; then echo "FAIL routed netlist $(1) (none at \
	$(call routed_netlist,$(1)); run make pnr or set ROUTED_NETLIST_$(1))"; exit 1; fi
	@layout_input=$$(dir $(call routed_netlist,$(1)))1_2_yosys.v; \
	if [ -f $$$$layout_input ] && ! cmp -s $$$$layout_input $(call signoff_netlist,$(1),synth); then \
	echo "FAIL routed netlist $(1) (the layout started from $$$$layout_input, which is not the \
	netlist of this RTL; run make pnr again)"; exit 1; fi
	@mkdir -p $$(@D)
	@awk 'FNR == NR { if ($$$$1 == "module") { name = $$$$2; sub(/[ (;].*/, "", name); empty[name] = 1 } next } \
	skip { if (/;/) skip = 0; next } ($$$$1 in empty) { if (!/;/) skip = 1; next } { print }' \
	$(GLS_EMPTY_MODELS) $(call routed_netlist,$(1)) > $$@.tmp && mv $$@.tmp $$@
endef
$(foreach build,$(BUILDS),$(eval $(call routed_rule,$(build))))

# the netlist takes the bench's parameters, and refuses values other than its build's
# $(1) build, $(2) netlist kind (synth or routed)
define gls_copy_rule
$(call signoff_netlist,$(1),gls-$(2)): $(call signoff_netlist,$(1),$(2))
	@mkdir -p $$(@D)
	@awk -v top=$(top_$(1)) -v params="$(call gls_params,$(1))" '{ print } \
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
$(foreach build,$(BUILDS),$(eval $(call gls_copy_rule,$(build),synth)))
$(foreach build,$(BUILDS),$(eval $(call gls_copy_rule,$(build),routed)))

# the run's name keeps the label gls for the synthesized netlist
gls_label_synth := gls
gls_label_routed := gls-routed

# $(1) build, $(2) netlist kind, $(3) test
define gls_run_rule
$(SIGNOFF_DIR)/$(1)/gls-$(2)-$(3).result: $(call signoff_netlist,$(1),gls-$(2)) \
	dv/$(gls_bench_$(1))_gls.f $(SOURCES) $(TEST_INPUTS) scripts/run_test.sh FORCE
	@start=$$$$(date +%s); TEST_TIMEOUT=$(GLS_TIMEOUT) scripts/run_test.sh $$@ $$(@D)/gls-$(2)-$(3).log \
	"$(gls_bench_$(1)) $(3) $(1) $(gls_label_$(2)) $(GLS_SEED)" -- $$(call gls_run,$$(bench_params_$(1)) \
	-f dv/$(gls_bench_$(1))_gls.f $$(GLS_CELL_MODELS) $$(GLS_EMPTY_MODELS) $$(gls_macro_models_$(1)) $$<,$(GLS_SEED),\
	$$(call run_plusargs,$(3),$(GLS_SEED))); \
	echo "$$$$(cat $$@), $$$$(( $$$$(date +%s) - start )) s" > $$@.tmp; mv $$@.tmp $$@
endef
$(foreach build,$(BUILDS),$(foreach kind,synth routed,$(foreach test,$(sort $(gls_tests_$(kind)_$(build))),\
	$(eval $(call gls_run_rule,$(build),$(kind),$(test))))))
