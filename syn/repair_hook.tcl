# Hold repair buffers every input port of a unit against its 50 ps minimum
# input delay. On a small unit with many ports (dr_dpd_branch) that passes
# the resizer's default limit of 20 % added buffers, so the limit is raised.
rename repair_timing_helper repair_timing_helper_stock

proc repair_timing_helper { args } {
  repair_timing_helper_stock -max_buffer_percent 40 {*}$args
}
