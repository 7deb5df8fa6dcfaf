# The resizer stops at hold buffers for 20 % of the instances. A unit whose
# flops are mostly loaded straight from its ports needs a chain of hold
# buffers on each of them, because the input minimum delay is measured from
# the ideal clock while the flops see the propagated one, so the limit is
# raised for such a unit.
if { [info commands repair_timing_flow] == "" } {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper { args } {
    repair_timing_flow {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
