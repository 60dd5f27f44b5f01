# =============================================================================
# repair.tcl
# Buffer allowance and macro hold margin of the timing repair
# =============================================================================

# Every SRAM input pin carries the macro's hold requirement (about 0.35 ns at
# the fast corner), so a small unit around its macros needs more hold buffers
# than the default share of its instance count. The repair itself is the
# flow's own.
#
# The routed hold slack at the macro data pins came out up to 0.34 ns below
# the estimate after global routing, so the repair adds PNR_MACRO_HOLD_MARGIN
# to the hold uncertainty at the macro clock pins and takes it off again
# afterwards. Every other endpoint keeps the flow's hold margin, so the delay
# cells in front of the flops stay as short as the constraints allow.

# Hold uncertainty of the clock as the constraints give it
proc clock_hold_uncertainty {} {
  set file [file join $::env(RESULTS_DIR) repair_probe.sdc]
  write_sdc -no_timestamp $file
  set channel [open $file r]
  set text [read $channel]
  close $channel
  file delete $file
  if {![regexp -line {^set_clock_uncertainty -hold ([0-9.]+) clk$} $text -> value]} {
    error "repair.tcl: no hold uncertainty of clk in the constraints"
  }
  return $value
}

if {[llength [info commands flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    set macro_clocks {}
    if {[info exists ::env(PNR_MACRO_HOLD_MARGIN)]} {
      set macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13*"]
      set macro_clocks [get_pins -quiet -of_objects $macros -filter "is_clock==1"]
    }

    if {[llength $macro_clocks] > 0} {
      set base [clock_hold_uncertainty]
      set_clock_uncertainty -hold [expr {$base + $::env(PNR_MACRO_HOLD_MARGIN)}] $macro_clocks
      puts [format "repair: hold uncertainty %.2f ns at %d macro clock pins" \
        [expr {$base + $::env(PNR_MACRO_HOLD_MARGIN)}] [llength $macro_clocks]]
    }

    flow_repair_timing_helper -max_buffer_percent 100 {*}$args

    if {[llength $macro_clocks] > 0} {
      unset_clock_uncertainty -hold $macro_clocks
    }
  }
}
