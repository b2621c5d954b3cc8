# figures of the finished layout for the results script, one name and value a line
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/6_layout.rpt w]

# worst slack at each corner, on the extracted parasitics
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack_%s %.4f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack_%s %.4f" $corner [worst_slack -min -corner $corner]]
}

# recovery and removal at each corner: the worst path into an asynchronous reset pin that rst_ni reaches, and
# how many of these pins have a timed check, which must be all of them; registers without a reset have their
# pins tied off
set async_names {}
foreach pin [all_registers -async_pins] {
  dict set async_names [get_full_name $pin] 1
}
set reset_pins {}
foreach pin [get_fanout -from [get_ports rst_ni] -endpoints_only] {
  if {[dict exists $async_names [get_full_name $pin]]} {
    lappend reset_pins $pin
  }
}
puts $out "reset_pins [llength $reset_pins]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set worst none
    set timed {}
    if {[llength $reset_pins] > 0} {
      set ends [find_timing_paths -to $reset_pins -path_delay $delay -corner $corner \
        -group_path_count [llength $reset_pins] -endpoint_path_count 1]
      foreach end $ends {
        dict set timed [get_full_name [get_property $end endpoint]] 1
        set slack [get_property $end slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst ne "none"} {
      set worst [format %.4f $worst]
    }
    puts $out "${check}_slack_$corner $worst"
    puts $out "${check}_pins_$corner [dict size $timed]"
  }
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
