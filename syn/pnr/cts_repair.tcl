# Timing repair after the clock tree, with room for the port hold buffers.
# The port hold checks take the neighbouring flop's clock as ideal, so an input
# that reaches a flop directly needs about that flop's clock insertion delay in
# hold buffers. On a unit with many such inputs that passes the repair's default
# cap of 20% of the instances, so the flow's own repair is skipped and run here
# with the cap of PNR_HOLD_BUFFER_PERCENT.
repair_timing_helper -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)

if { [catch { detailed_placement } msg] } {
  save_progress 4_1_error
  error "Detailed placement failed after timing repair: $msg"
}
check_placement -verbose
