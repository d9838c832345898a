include tools/tools.mk

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

# the trigger processor's two builds, the classifier's build and the correlator's build
TOP := wv_top
TP_BUILDS := default stripped
BUILDS := $(TP_BUILDS) classifier correlator
RTL_DIR ?= rtl
rtl_list = $(RTL_DIR)/wv_$(1).f
top_default := $(TOP)
top_stripped := $(TOP)
top_classifier := wv_bdt_top
top_correlator := wv_pf_top

# parameters of the top, and of the top-level bench in the stripped build
top_params_default := -GEG_EN=1 -GSPY_EN=1
top_params_stripped := -GEG_EN=0 -GSPY_EN=0
top_params_classifier :=
top_params_correlator :=
bench_params_default :=
bench_params_stripped := -GEG_EN=0 -GSPY_EN=0
bench_params_classifier :=
bench_params_correlator :=

# benches of the correlator at the shortest and the longest track wait
VARIANT_BUILDS := correlator_w0 correlator_w15
bench_params_correlator_w0 := -GTRACK_WAIT=0
bench_params_correlator_w15 := -GTRACK_WAIT=15
list_build_correlator_w0 := correlator
list_build_correlator_w15 := correlator

# benches of the classifier at a small forest of deep trees, in the event-driven simulator only
bench_params_classifier_deep := -GNUM_TREES=3 -GTREE_DEPTH=7
list_build_classifier_deep := classifier
bench_rtl_list = $(call rtl_list,$(or $(list_build_$(1)),$(1)))

# simulation models of library macros, read only where the macros are mapped
MACRO_MODELS := dv/models/wv_fakeram7_128x64.sv
MACRO_CELLS := fakeram7_128x64
MACRO_DEFINE := WV_SYNTH_MACROS
macro_options = $(if $(filter $(TP_BUILDS),$(1)),-D $(MACRO_DEFINE) \
	$(foreach model,$(MACRO_MODELS),--ours $(model)) $(foreach cell,$(MACRO_CELLS),--blackbox $(cell)))

SOURCES := $(shell find rtl dv lint -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

VERILATOR ?= verilator
SLANG ?= slang
TEST_TIMEOUT ?= 600
export TEST_TIMEOUT

# $(1) name, $(2) log, $(3) command
check = mkdir -p $(dir $(2)); if $(3) > $(2) 2>&1; then echo "PASS $(1)"; \
	else echo "FAIL $(1) (see $(2))"; exit 1; fi

.PHONY: all lint elab test synth clean FORCE
all: lint test elab

# lint
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)
lint: $(LINT_VERILATOR) $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@$(call check,lint verilator $*,$(BUILD_DIR)/lint/verilator-$*.log,\
	$(VERILATOR) --lint-only -Wall --top-module $(top_$*) $(top_params_$*) \
	lint/verilator.vlt -f $(call rtl_list,$*))

$(LINT_SLANG): lint-slang-%:
	@$(call check,lint slang $*,$(BUILD_DIR)/lint/slang-$*.log,\
	$(SLANG) --top $(top_$*) $(top_params_$*) -f lint/slang.f -f $(call rtl_list,$*))

# elaboration by synthesis, with the macros mapped
ELAB_RUNS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_RUNS)
elab: $(ELAB_RUNS)

$(ELAB_RUNS): elab-%:
	@$(call check,elab $*,$(BUILD_DIR)/elab/$*.log,\
	$(call syn_lint,$(top_$*),$(top_params_$*) $(call macro_options,$*) -f $(call rtl_list,$*)))

# test runs, one a line of dv/tests.list
# make fragments of the testbench add the files that the runs read to TEST_INPUTS
TEST_INPUTS :=
include $(wildcard dv/*/*.mk)
include scripts/mutants.mk
include syn/pnr.mk
include syn/signoff.mk

TEST_LIST := dv/tests.list
KNOWN_FAILURES := dv/known_failures.list
export KNOWN_FAILURES
FILTER ?=
TEST_LINES := $(shell awk -v filter='$(FILTER)' '{ sub(/\#.*/, "") } NF == 0 { next } \
	index($$0, filter) == 0 { next } \
	NF == 5 && $$3 ~ /^(default|stripped|classifier|classifier_deep|correlator|correlator_w0|correlator_w15)$$/ && $$4 ~ /^(verilator|sim)$$/ && $$5 ~ /^[0-9]+$$/ \
	{ print $$1 "," $$2 "," $$3 "," $$4 "," $$5; next } { print "invalid,line" NR }' $(TEST_LIST))

comma := ,
field = $(word $(2),$(subst $(comma), ,$(1)))
run_dir = $(BUILD_DIR)/test/$(3)/$(1)/$(4)/$(2).$(5)
verilator_dir = $(BUILD_DIR)/verilator/$(2)/$(1)

# one verilator build per bench and build, then many runs
define verilator_build_rule
$(BUILD_DIR)/verilator/$(1)/%/status: $(SOURCES) Makefile
	@mkdir -p $$(@D)
	@$(VERILATOR) --binary --timing --assert -j 2 -O2 --x-assign unique --x-initial unique \
	--top-module tb --Mdir $$(@D)/obj -o ../Vtb $(bench_params_$(1)) \
	lint/verilator.vlt $(wildcard lint/verilator_dv.vlt) -f $(call bench_rtl_list,$(1)) -f dv/$$*.f \
	> $$(@D)/build.log 2>&1; echo $$$$? > $$@
endef
$(foreach build,$(BUILDS) $(VARIANT_BUILDS),$(eval $(call verilator_build_rule,$(build))))

# plusargs of every run, the last for the bench's APB host
run_plusargs = +test=$(1) +seed=$(2) +wv_regs=$(CURDIR)/sw/wv_regs.h \
	+wv_bdt_regs=$(CURDIR)/sw/wv_bdt_regs.h +wv_pf_regs=$(CURDIR)/sw/wv_pf_regs.h +vectors=$(abspath $(BUILD_DIR))/vectors

verilator_prerequisites = $(call verilator_dir,$(1),$(3))/status
verilator_command = --build-status $(call verilator_dir,$(1),$(3))/status -- \
	$(call verilator_dir,$(1),$(3))/Vtb $(call run_plusargs,$(2),$(5)) \
	+verilator+rand+reset+2 +verilator+seed+$(5) +verilator+error+limit+1000

sim_prerequisites = $(SOURCES)
sim_command = -- $(call sim_run,$(bench_params_$(3)) -f $(call bench_rtl_list,$(3)) -f dv/$(1).f,$(5),\
	$(call run_plusargs,$(2),$(5)))

# $(1) bench, $(2) test, $(3) build, $(4) simulator, $(5) seed
define run_rule
$(call run_dir,$(1),$(2),$(3),$(4),$(5))/result: $(call $(4)_prerequisites,$(1),$(2),$(3),$(4),$(5)) \
	$(TEST_INPUTS) scripts/run_test.sh $(KNOWN_FAILURES) FORCE
	@scripts/run_test.sh $$@ $$(@D)/log "$(1) $(2) $(3) $(4) $(5)" \
	$(call $(4)_command,$(1),$(2),$(3),$(4),$(5))
TEST_RESULTS += $(call run_dir,$(1),$(2),$(3),$(4),$(5))/result
endef

define invalid_rule
$(BUILD_DIR)/test/invalid/$(1)/result: FORCE
	@mkdir -p $$(@D)
	@echo "FAIL $(1) of $(TEST_LIST) is not: bench test build simulator seed" > $$@
TEST_RESULTS += $(BUILD_DIR)/test/invalid/$(1)/result
endef

line_rule = $(call run_rule,$(call field,$(1),1),$(call field,$(1),2),$(call field,$(1),3),$(call field,$(1),4),$(call field,$(1),5))

TEST_RESULTS :=
$(foreach line,$(TEST_LINES),$(if $(filter invalid,$(call field,$(line),1)),\
	$(eval $(call invalid_rule,$(call field,$(line),2))),$(eval $(call line_rule,$(line)))))

test: $(TEST_RESULTS)
	@cat /dev/null $^ | awk '{ print } /^PASS/ { passed++ } /^FAIL/ { failed++ } \
	/^KNOWN FAILURE/ { known++ } END { if (NR == 0) { print "no runs in $(TEST_LIST)"; failed++ } \
	if (known) print known " known failures"; print passed + 0 " passed, " failed + 0 " failed"; \
	exit failed > 0 }'

FORCE:

# synthesis at the slow corner, not part of CI
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STD_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_128x64.lib
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/wv_top.sdc

SYNTH_RUNS := $(foreach build,$(BUILDS),$(BUILD_DIR)/synth/$(build)/report.txt)
synth: $(SYNTH_RUNS)
	@awk '/^build / { line = line separator $$2 } /^standard-cell area .* mm2$$/ { line = line " " $$3 " mm2" } \
	/^worst setup slack / { line = line " slack " $$4 " ps"; separator = ", " } \
	END { print "synth: " line }' $^

$(BUILD_DIR)/synth/%/report.txt: $(SOURCES) $(SDC) tools/synth.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@if [ -z "$(FLOW_HOME)" ]; then echo "FAIL synth $* (FLOW_HOME is not set)"; exit 1; fi
	@$(call syn_run,build=$* top=$(top_$*) list=$(call rtl_list,$*) sdc=$(SDC) out=$(@D) \
	threads=$(SYN_THREADS) parameters="$(subst -G,,$(top_params_$*))" defines=$(MACRO_DEFINE) \
	std_libs="$(SYN_STD_LIBS)" macro_libs="$(if $(filter $(TP_BUILDS),$*),$(SYN_MACRO_LIBS))" \
	dont_use="$(SYN_DONT_USE)") \
	> $(@D)/synth.log 2>&1 || { echo "FAIL synth $* (see $(@D)/synth.log)"; exit 1; }
	@$(syn_estimate) $(@D)/synth.log >> $@

clean:
	rm -rf $(BUILD_DIR)
