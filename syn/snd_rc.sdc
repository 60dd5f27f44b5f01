# =============================================================================
# snd_rc.sdc
# 80 MHz core clock and port delays
# =============================================================================

set clk_period  12.5
set in_max      4.0
set in_min      0.5
set out_max     4.0
set out_min     0.5

create_clock -name clk -period $clk_period [get_ports clk]

# Hold is checked on one edge, so period jitter does not enter it and only a
# skew allowance is kept until clock tree synthesis gives the real skew.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Inputs and outputs, separate minimum and maximum delays
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Configuration inputs of a layout unit
# Every configuration field and the timer tick come from a flop of the
# register file with at most one gate after it, so the ports that the layout
# configuration names in PNR_CFG_PORTS get the delay of a register output and
# a wire across the die instead of the budget of a logic port. The top level
# names none.
set cfg_max     1.5
if {[info exists ::env(PNR_CFG_PORTS)] && $::env(PNR_CFG_PORTS) ne ""} {
  set_input_delay -max $cfg_max -clock clk [get_ports $::env(PNR_CFG_PORTS)]
}
