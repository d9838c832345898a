# simulator, which compiles and runs in one call
POPPY ?= poppy
SIM_THREADS ?= 1
sim_run = $(POPPY) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) --top tb $(1) \
	--seed $(2) --two-state=random:$(2) --two-state-scope tb.dut $(3)

# synthesis
GATESYN ?= gatesyn
SYN_THREADS ?= 2
syn_lint = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable $(2)
syn_run = $(GATESYN) tools/synth.tcl $(1)
syn_estimate = sed -n -e 's/^Note: \[FLOW-040\] /layout estimate              /p'

# layout, the stock flow run by laypnr in place of OpenROAD
LAYPNR ?= laypnr
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	OPENROAD_EXE=$(shell command -v $(LAYPNR)) $(1)

# equivalence, one job file a netlist from the template eqcheck.yaml
EQCHECK ?= eqcheck
EQ_THREADS ?= 2
EQ_JOB_TEMPLATE := tools/eqcheck.yaml
# $(1) job, $(2) reference, $(3) netlist, $(4) stages, $(5) Liberty files, $(6) clocks,
# $(7) name of the report and log, $(8) budget in seconds, $(9) top; paths relative to the
# job's folder
eq_job = sed -e "s|@REFERENCE@|$(2)|g" -e "s|@NETLIST@|$(3)|g" -e "s|@TOP@|$(9)|g" \
	-e "s|@STAGES@|$(4)|g" -e "s|@LIBS@|$(subst $(eq_space),$(eq_comma) ,$(patsubst %,'%',$(5)))|g" \
	-e "s|@CLOCKS@|$(subst $(eq_space),$(eq_comma) ,$(patsubst %,'%',$(6)))|g" \
	-e "s|@THREADS@|$(EQ_THREADS)|g" -e "s|@REPORT@|$(7).json|g" -e "s|@LOG@|$(7).log|g" \
	-e "s|@BUDGET@|$(8)|g" $(EQ_JOB_TEMPLATE) > $(1)
eq_comma := ,
eq_space := $(eq_comma:,=) $(eq_comma:,=)
# run in the job's own folder; only exit status 0 is a proof
eq_run = $(EQCHECK) --config $(1)
eq_verdict = sed -n -e 's/^"verdict":"\([^"]*\)".*/\1/p' $(1)

# gate-level simulation, four states from unknown values, cell delays off
gls_run = $(POPPY) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) --top tb -nospecify \
	$(1) --seed $(2) $(3)
