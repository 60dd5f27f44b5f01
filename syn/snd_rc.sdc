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

# Port environment
# Every data input is driven by sg13g2_buf_4, a mid-strength buffer that
# stands for the output driver of the neighbouring unit, so each input pin
# is timed with a real transition and its first cell is sized for it. The clock input is left ideal until clock tree synthesis.
# Every output drives 10 fF, the inputs of a few cells of the receiving unit
# and a short wire (Metal2 has about 0.17 fF per um), so each output driver
# is sized for a load and its transition and capacitance are checked.
set port_driver sg13g2_buf_4
set port_load   0.010
set_driving_cell -lib_cell $port_driver -pin X $data_inputs
set_load $port_load [all_outputs]

# Register inputs of a layout unit
# The ports that the layout configuration names in PNR_REG_INPUTS are wired
# straight to a flop of their source (a configuration field, the timer tick,
# the retired-write count) with at most one gate after it, so they get the
# delay of a register output and a wire across the die instead of the budget
# of a logic port. The top level names none.
set reg_in_max  1.5
if {[info exists ::env(PNR_REG_INPUTS)] && $::env(PNR_REG_INPUTS) ne ""} {
  set_input_delay -max $reg_in_max -clock clk [get_ports $::env(PNR_REG_INPUTS)]
}
