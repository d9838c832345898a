set block [ord::get_db_block]
set dbu [$block getDefUnits]
set out [open $::env(REPORTS_DIR)/6_checks.txt w]

# cells and area
set cells 0
set macros 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE_SPACER"} {
    continue
  }
  set placed_area [expr {$placed_area + double([$master getWidth]) * [$master getHeight]}]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ne "CORE_WELLTAP"} {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "core area %.1f um2" [expr {$core_area / $dbu / $dbu}]]
puts $out [format "utilization %.1f %%" [expr {100.0 * $placed_area / $core_area}]]

# signal nets with two pins or more, and those without wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $out "unrouted [$net getName]"
    }
  }
}
puts $out "nets $nets"
puts $out "unrouted nets $unrouted"
puts $out "design routed [design_is_routed]"

# design rules of the routed layout, as the router checks them
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -marker_name final_drc
set category [$block findMarkerCategory final_drc]
if {$category eq "NULL"} {
  error "the rule check stored no results"
}
puts $out "drc violations [$category getMarkerCount]"

# worst slack by corner, parasitics as extracted by the final report
foreach corner $::env(CORNERS) {
  puts $out [format "setup slack %s %.1f ps" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold slack %s %.1f ps" $corner [sta::worst_slack -min -corner $corner]]
}
close $out
