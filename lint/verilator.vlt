`verilator_config

// the package also holds frame, register-map and status constants that only software
// and the testbenches read
lint_off -rule UNUSEDPARAM -file "*rtl/wv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wv_bdt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wv_pf_pkg.sv"

// a staging word packs two 14-bit coefficients at bits 13:0 and 29:16, and the bits
// between them are reserved
lint_off -rule UNUSEDSIGNAL -file "*rtl/wv_coef_bank.sv" -match "*'ctrl_bank_wdata'*"

// both sorters take the same last-row strobe and finish together, so the framer waits
// on the jet sorter alone
lint_off -rule PINCONNECTEMPTY -file "*rtl/wv_top.sv" -match "*'sorter_framer_done'*"

// without the spy buffer its taps and control outputs have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/wv_top.sv" -match "*'rx_spy_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wv_top.sv" -match "*'ctrl_spy_*'*"

// without the e/gamma path the candidate builder's e/gamma slots have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/wv_top.sv" -match "*'cand_eg_slots'*"

// the feature unit reads the candidate fields of the slot, and the sideband goes to the
// framer only
lint_off -rule UNUSEDSIGNAL -file "*rtl/wv_bdt_features.sv" -match "*'rx_slot_x1'*"
