# The flow's timing repair stops once it has added buffers for a fifth of the cells. A run whose
# inputs drive the data pins of its macros with no logic between needs a hold buffer on nearly every
# such pin after clock-tree synthesis, so the run may set a higher share.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(SCP_HOLD_BUFFER_PERCENT)
}
