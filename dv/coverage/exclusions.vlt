`verilator_config

// The line counters of this build sit in the continuous assignments of the cluster adder
// tree, so Verilator no longer splits its levels and warns of a loop that the plain build
// does not see.
lint_off -rule UNOPTFLAT -file "*rtl/wv_pf_finalizer.sv" -match "*'*eg_terms_r23'*"

// Line numbers must follow every edit of these files. The report fails on a single excluded
// line without an if, and on a range that no longer runs from a function to its end.

// The if arms below end in a return, and the coverage counters never count such an arm of a
// function, so each reads zero whether it runs or not and is excluded with its line.

// pointer wrap, taken every nine words on every lane
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 31

// fill across a lap, taken after every wrap of the write pointer
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 108

// fill with the read address ahead on the same lap, not measured by any other means
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 111

// signed top slice of the difference, taken at every call for the upper slice
coverage_off -file "*rtl/wv_solver_column.sv" -lines 83

// higher index of a pair of link candidates, taken at every link to an object of odd index
// (the cover point wv_cover_pf_link.c_link_to_odd_index)
coverage_off -file "*rtl/wv_pf_link.sv" -lines 58

// The functions below size the carry-save tree and are called by localparams alone, so they
// run at elaboration and never in simulation.

// rows_after
coverage_off -file "*rtl/wv_bdt_score.sv" -lines 33-40

// layers_needed
coverage_off -file "*rtl/wv_bdt_score.sv" -lines 42-52
