# one 80 MHz clock for the whole block
create_clock -name clk -period 12.5 [get_ports clk_i]
set_clock_uncertainty 0.3 [get_clocks clk]

# ports: the peers are registered, a fifth of the period outside on each side
set_input_delay -max 2.5 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -min 0.5 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay -max 2.5 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

# the reset is asynchronous and released through a synchronizer
set_false_path -from [get_ports rst_ni]
