# one 80 MHz clock for the whole block
create_clock -name clk -period 12.5 [get_ports clk_i]
set_clock_uncertainty 0.3 [get_clocks clk]

# ports: the peers are registered, a fifth of the period outside on each side
# a part of a lane unit that holds no reset register has no rst_ni
set reset_port [get_ports -quiet rst_ni]
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
if {[llength $reset_port] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_port]
}
set_input_delay -max 2.5 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 2.5 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

# port drive and load: a unit's neighbour lies across the die, so every port sees a mid-size buffer
# (sg13g2_buf_4, 4 fF of input) and 400 um of routed wire (0.173 fF a um, 69 fF) on the other side
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 0.069 [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 0.073 [all_outputs]

# reset: the block's own pin is asynchronous and reaches only the synchronizer (u_rst_sync); a unit's rst_ni
# is the synchronizer's output, a release on the clock that every register must meet for recovery and removal
# max 5.5 ns: clock-to-output 0.4 ns and 11 mm of buffered wire at 0.45 ns a mm, the middle of the die to a
# corner, slow corner
# min 0.25 ns: clock-to-output 0.15 ns and one buffer, fast corner
if {[llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from $reset_port
} elseif {[llength $reset_port] > 0} {
  set_input_delay -max 5.5 -clock clk $reset_port
  set_input_delay -min 0.25 -clock clk $reset_port
}
