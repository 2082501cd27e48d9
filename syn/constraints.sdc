# =============================================================================
# constraints.sdc : 600 MHz core clock, ASAP7 times in ps
# =============================================================================

set clk_period 1667
set io_max     [expr {round(0.3 * $clk_period)}]
set io_min     0

# Clock
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port delays
# Port delays are taken from the clock at one flop of the design rather than
# at i_clk. Each unit laid out alone meets, across every port, flops of other
# units on the same clock tree, and without this the whole insertion delay of
# its own tree shows up as hold violations on every input.
set data_inputs   [delete_from_list [all_inputs] [get_ports i_clk]]
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -clock i_clk -max $io_max -reference_pin $reference_pin $data_inputs
set_input_delay  -clock i_clk -min $io_min -reference_pin $reference_pin $data_inputs
set_output_delay -clock i_clk -max $io_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock i_clk -min $io_min -reference_pin $reference_pin [all_outputs]
