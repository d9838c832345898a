# line, branch and cover-point coverage over every Verilator run of the test list
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_TEST_LIST := dv/tests.list
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.vlt
COVERAGE_KNOWN_MISSES := dv/coverage/known_misses.list
COVERAGE_BAR ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# every build of the test list, the deep classifier and the track-wait benches included
COVERAGE_BUILDS := $(BUILDS) classifier_deep $(VARIANT_BUILDS)

# bench,test,build,seed of every Verilator line of the test list, whatever FILTER says
COVERAGE_RUNS := $(shell awk -v builds='$(COVERAGE_BUILDS)' \
	'BEGIN { n = split(builds, list, " "); for (i = 1; i <= n; i++) known[list[i]] = 1 } \
	{ sub(/\#.*/, "") } NF == 0 { next } \
	NF == 5 && ($$3 in known) && $$4 ~ /^(verilator|sim)$$/ && $$5 ~ /^[0-9]+$$/ \
	{ if ($$4 == "verilator") print $$1 "," $$2 "," $$3 "," $$5; next } \
	{ print "invalid,line" NR }' $(COVERAGE_TEST_LIST))

coverage_comma := ,
coverage_build_dir = $(COVERAGE_DIR)/verilator/$(2)/$(1)
coverage_run_dir = $(COVERAGE_DIR)/run/$(3)/$(1)/$(2).$(4)

# one instrumented build per bench and build
define coverage_build_rule
$(COVERAGE_DIR)/verilator/$(1)/%/status: $(SOURCES) Makefile dv/coverage/coverage.mk
	@mkdir -p $$(@D)
	@$(VERILATOR) --binary --timing --assert -j 2 -O2 --x-assign unique --x-initial unique \
	--coverage-line --coverage-user --top-module tb --Mdir $$(@D)/obj -o ../Vtb $(bench_params_$(1)) \
	lint/verilator.vlt $(wildcard lint/verilator_dv.vlt) $(COVERAGE_EXCLUSIONS) \
	-f $(call bench_rtl_list,$(1)) -f dv/$$*.f > $$(@D)/build.log 2>&1; echo $$$$? > $$@
endef
$(foreach build,$(COVERAGE_BUILDS),$(eval $(call coverage_build_rule,$(build))))

# The runs read the vectors, whose fragment is included after this one, so their list is
# expanded a second time, once every fragment has been read. The plusargs are defined after
# this fragment too, so the recipe expands them when it runs.
.SECONDEXPANSION:

# $(1) bench, $(2) test, $(3) build, $(4) seed
define coverage_run_rule
$(call coverage_run_dir,$(1),$(2),$(3),$(4))/result: $(call coverage_build_dir,$(1),$(3))/status \
	$$$$(TEST_INPUTS) scripts/run_test.sh FORCE
	@rm -f $$(@D)/coverage.dat
	@scripts/run_test.sh $$@ $$(@D)/log "$(1) $(2) $(3) verilator $(4)" \
	--build-status $(call coverage_build_dir,$(1),$(3))/status -- \
	$(call coverage_build_dir,$(1),$(3))/Vtb $$(call run_plusargs,$(2),$(4)) \
	+verilator+rand+reset+2 +verilator+seed+$(4) +verilator+error+limit+1000 \
	+verilator+coverage+file+$$(@D)/coverage.dat
COVERAGE_RESULTS += $(call coverage_run_dir,$(1),$(2),$(3),$(4))/result
endef

define coverage_invalid_rule
$(COVERAGE_DIR)/run/invalid/$(1)/result: FORCE
	@mkdir -p $$(@D)
	@echo "FAIL $(1) of $(COVERAGE_TEST_LIST) is not: bench test build simulator seed" > $$@
COVERAGE_RESULTS += $(COVERAGE_DIR)/run/invalid/$(1)/result
endef

coverage_field = $(word $(2),$(subst $(coverage_comma), ,$(1)))
coverage_line_rule = $(call coverage_run_rule,$(call coverage_field,$(1),1),$(call coverage_field,$(1),2),$(call coverage_field,$(1),3),$(call coverage_field,$(1),4))

COVERAGE_RESULTS :=
$(foreach run,$(COVERAGE_RUNS),$(if $(filter invalid,$(call coverage_field,$(run),1)),\
	$(eval $(call coverage_invalid_rule,$(call coverage_field,$(run),2))),$(eval $(call coverage_line_rule,$(run)))))

# merge, then the table of units and cover points
.PHONY: coverage
coverage: $(COVERAGE_RESULTS) dv/coverage/coverage_report.sh $(COVERAGE_KNOWN_MISSES)
	@VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) COVERAGE_EXCLUSIONS=$(COVERAGE_EXCLUSIONS) \
	dv/coverage/coverage_report.sh $(COVERAGE_DIR) \
	$(COVERAGE_BAR) $(COVERAGE_KNOWN_MISSES) \
	$(sort $(foreach build,$(COVERAGE_BUILDS),$(call bench_rtl_list,$(build)))) \
	-- $(COVERAGE_RESULTS)
