# ============================================================================
# repair.tcl : hold buffer limit for timing repair
# ============================================================================
# Every input port has a 0.8 ns minimum delay against the ideal clock, and the
# clock tree reaches the flops about 1 ns later, so each input path needs hold
# buffers. The APB write data of nvu_host alone feeds over 1,000 flops, which
# passes the resizer's default limit of 20 % of the instances, so the limit is
# raised to 50 % at clock tree synthesis and global routing.
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 50
}
