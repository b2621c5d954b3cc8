# where the routed layout misses hold, hold is repaired on its extracted parasitics and it is routed again
# the repair after global routing works on estimated wires, and at the pins of the sram macros these have
# left the fast corner up to 0.25 ns short of what the extraction gives
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
read_spef $::env(RESULTS_DIR)/5_2_route_hold.spef

# the HOLD_SLACK_MARGIN of config.mk, which the routing stage does not see
set hold_margin 0.2
set hold_slack [worst_slack -min]
puts "hold slack of the routed layout: [format %.4f $hold_slack]"
if {$hold_slack < 0.0} {
  repair_timing -hold -hold_margin $hold_margin -match_cell_footprint -verbose
  detailed_placement
  check_placement

  foreach net [[ord::get_db_block] getNets] {
    set wire [$net getWire]
    if {![$net isSpecial] && $wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  source $::env(FASTROUTE_TCL)
  global_route -congestion_report_file $::env(REPORTS_DIR)/congestion_hold.rpt
  detailed_route {*}$::all_args
}
