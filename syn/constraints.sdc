# One clock on i_clk at 450 MHz (ASAP7 units are picoseconds)
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports i_clk]

# Ports are registered at both ends outside the block, so a fifth of the
# period is budgeted for each side of every port.
set io_delay [expr {0.2 * $clk_period}]
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  $io_delay -clock clk $inputs
set_output_delay $io_delay -clock clk [all_outputs]
