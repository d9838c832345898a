`verilator_config

// The if arms below end in a return, and the coverage counters never count such an arm of a
// function, so each reads zero whether it runs or not and is excluded with its line. The line
// numbers must follow every edit of these files, and the report fails on a line without an if.

// pointer wrap, taken every nine words on every lane
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 31

// fill across a lap, taken after every wrap of the write pointer
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 108

// fill with the read address ahead on the same lap, not measured by any other means
coverage_off -file "*rtl/wv_deskew_fifo.sv" -lines 111

// signed top slice of the difference, taken at every call for the upper slice
coverage_off -file "*rtl/wv_solver_column.sv" -lines 83
