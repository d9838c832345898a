`verilator_config

// testbench arithmetic mixes int, longint and field widths as SystemVerilog extends
// them, while the RTL itself is held to every width warning by lint
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// testbench names that are also C++ words (reference, for one) are renamed in the
// generated code, so the clash has no effect
lint_off -rule SYMRSVDWORD -file "*dv/*"
