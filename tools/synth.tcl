# arguments are key=value words
array set arg {
  top wv_top
  threads 2
  parameters {}
  defines {}
  exclude {}
  dont_use {}
  macro_libs {}
  stages {}
  reference {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "argument '$word' is not key=value"
  }
  set arg($key) $value
}
foreach key {build list sdc out std_libs} {
  if {![info exists arg($key)]} {
    error "argument $key is missing"
  }
}

# sources from a file list, nested lists included
proc list_files {path} {
  set files {}
  set channel [open $path]
  set text [read $channel]
  close $channel
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> inner]} {
      lappend files {*}[list_files $inner]
      continue
    }
    lappend files $line
  }
  return $files
}

set sources {}
foreach path [list_files $arg(list)] {
  if {[lsearch -exact $arg(exclude) $path] < 0} {
    lappend sources $path
  }
}

# libraries, standard cells first for the time unit
set_thread_count $arg(threads)
foreach lib [concat $arg(std_libs) $arg(macro_libs)] {
  read_liberty $lib
}
if {[llength $arg(dont_use)] > 0} {
  set_dont_use $arg(dont_use)
}
set_design_rules -same_polarity

# design
set options [list -top $arg(top)]
foreach parameter $arg(parameters) {
  lappend options -parameter $parameter
}
foreach define $arg(defines) {
  lappend options -define $define
}
read_rtl {*}$options {*}$sources
read_sdc $arg(sdc)

# reference and stages for the equivalence check
set synth_options {}
if {$arg(reference) ne ""} {
  file mkdir [file dirname $arg(reference)]
  write_reference -findings $arg(reference).findings $arg(reference)
}
if {$arg(stages) ne ""} {
  lappend synth_options -stages $arg(stages)
}
synthesize {*}$synth_options

# reports
file mkdir $arg(out)
report_results > $arg(out)/results.txt
report_checks -path_count 10 > $arg(out)/timing.txt
report_cell_usage > $arg(out)/cells.txt
write_netlist $arg(out)/$arg(top).v

set cell_area 0.0
set cell_count 0
set macro_area 0.0
set macro_count 0
foreach cell [get_cells *] {
  set area [get_property $cell area]
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } else {
    set cell_area [expr {$cell_area + $area}]
    incr cell_count
  }
}
set slack [worst_slack -max]
set period [get_property [lindex [all_clocks] 0] period]

set report [open $arg(out)/report.txt w]
puts $report [format "%-28s %s" "build" $arg(build)]
puts $report [format "%-28s %s" "parameters" $arg(parameters)]
puts $report [format "%-28s %.1f ps" "clock period" $period]
puts $report [format "%-28s %d" "standard cells" $cell_count]
puts $report [format "%-28s %.1f um2" "standard-cell area" $cell_area]
puts $report [format "%-28s %.4f mm2" "standard-cell area" [expr {$cell_area * 1e-6}]]
puts $report [format "%-28s %d (%.1f um2)" "macros" $macro_count $macro_area]
puts $report [format "%-28s %.1f ps" "worst setup slack" $slack]
puts $report [format "%-28s %s" "slack taken at" "ideal clock, wires by fan-out"]
close $report

