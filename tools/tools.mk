# simulator, which compiles and runs in one call
POPPY ?= poppy
SIM_THREADS ?= 1
sim_run = $(POPPY) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) --top tb $(1) \
	--seed $(2) --two-state=random:$(2) --two-state-scope tb.dut $(3)

# synthesis
GATESYN ?= gatesyn
SYN_THREADS ?= 2
syn_lint = $(GATESYN) lint --top wv_top --rules chip --no-latches --portable $(1)
syn_run = $(GATESYN) tools/synth.tcl $(1)
syn_estimate = sed -n -e 's/^Note: \[FLOW-040\] /layout estimate              /p'
