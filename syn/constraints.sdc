# One clock on i_clk at 450 MHz (ASAP7 units are picoseconds)
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports i_clk]

# PORT DELAYS
# Ports are registered at both ends outside the block, so a fifth of the
# period is budgeted for each side of every port in the setup check. The hold
# check models the neighbouring flop (DFFHQNx1 at the fast corner): its
# clock-to-Q of 32 ps on inputs, and its hold time of up to 34 ps on outputs.
# The neighbour's clock is taken as ideal, so an input's hold check also
# carries the whole clock insertion delay of the capturing flop.
set io_delay [expr {0.2 * $clk_period}]
set in_min_delay 32
set out_min_delay -34
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $io_delay -clock clk $inputs
set_input_delay  -min $in_min_delay -clock clk $inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min $out_min_delay -clock clk [all_outputs]
