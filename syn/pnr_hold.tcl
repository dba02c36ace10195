# Hold repair of a block whose ports reach RAM macros or flops without logic. The
# flow stops repair at a fixed share of the instance count, which a block made
# mostly of macros reaches long before its input hold paths are padded.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
