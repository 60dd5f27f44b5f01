# =============================================================================
# sta.tcl
# Post-synthesis timing at one corner of IHP SG13G2
# =============================================================================

set corner   $::env(SND_CORNER)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set macros   {RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist}

if {$corner eq "slow"} {
  read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
  foreach m $macros { read_liberty $sram/${m}_slow_1p08V_125C.lib }
} else {
  read_liberty $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
  foreach m $macros { read_liberty $sram/${m}_fast_1p32V_m55C.lib }
}

read_verilog $::env(SND_NETLIST)
link_design snd_rc_top
read_sdc $::env(SND_SDC)

# Reset is not yet buffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_n]

puts "corner $corner"
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -digits 3
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -fields {fanout}
