# =============================================================================
# constraints.sdc : 600 MHz core clock, ASAP7 times in ps
# =============================================================================

set clk_period 1667
set io_max     [expr {round(0.3 * $clk_period)}]
set io_min     0

# Clock
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock i_clk -max $io_max $data_inputs
set_input_delay  -clock i_clk -min $io_min $data_inputs
set_output_delay -clock i_clk -max $io_max [all_outputs]
set_output_delay -clock i_clk -min $io_min [all_outputs]
