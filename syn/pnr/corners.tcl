# figures of the finished layout for the results script, one name and value a line
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/6_layout.rpt w]

# worst slack at each corner, on the extracted parasitics
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack_%s %.4f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack_%s %.4f" $corner [worst_slack -min -corner $corner]]
}

# cells without fill, and their area over the core
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "core_um2 %.1f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out
