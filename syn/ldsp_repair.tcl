# The flow stops its hold repair once the new buffers reach 20 % of the cells.
# A unit with wide ports, such as the AXI port, needs a hold buffer on most of
# its inputs, so the limit is raised to 50 %.
rename repair_timing_helper ldsp_flow_repair_timing
proc repair_timing_helper {args} {
  ldsp_flow_repair_timing {*}$args -max_buffer_percent 50
}
