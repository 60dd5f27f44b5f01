# =============================================================================
# repair.tcl
# Buffer allowance of the flow's timing repair
# =============================================================================

# Every SRAM input pin carries the macro's hold requirement (about 0.35 ns at
# the fast corner), so a small unit around its macros needs more hold buffers
# than the default share of its instance count. The repair itself is the
# flow's own.
if {[llength [info commands flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
