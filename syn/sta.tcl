# =============================================================================
# sta.tcl
# Post-synthesis timing at one corner of IHP SG13G2
# =============================================================================

set corner   $::env(SND_CORNER)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set macros   $::env(SND_SRAM_MACROS)

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
if {$corner eq "slow"} {
  read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
  foreach macro $macros { read_liberty $sram/${macro}_slow_1p08V_125C.lib }
} else {
  read_liberty $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
  foreach macro $macros { read_liberty $sram/${macro}_fast_1p32V_m55C.lib }
}

read_verilog $::env(SND_NETLIST)
link_design snd_rc_top
read_sdc $::env(SND_SDC)

# Reset is not yet buffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_n]

# -----------------------------------------------------------------------------
# Unit of a pin, from its top-level instance
# -----------------------------------------------------------------------------
proc unit_of {pin_name} {
  foreach {pattern unit} {
    u_host_bridge* host
    *u_ds_sched*   sched
    *u_cpl_tracker* tracker
    *u_rx_check*   rx
    u_us_dma*      dma
    u_containment* cont
    u_regs*        regs
  } {
    if {[string match $pattern $pin_name]} { return $unit }
  }
  return top
}

# -----------------------------------------------------------------------------
# Summary figures
# -----------------------------------------------------------------------------
puts "corner $corner"
puts [format "worst setup slack %.3f ns, tns %.3f ns" [worst_slack -max] [total_negative_slack -max]]
puts [format "worst hold slack  %.3f ns, tns %.3f ns" [worst_slack -min] [total_negative_slack -min]]

foreach macro $macros {
  puts [format "macro %-34s %d" $macro [llength [get_cells -hierarchical -filter "ref_name == $macro"]]]
}

# -----------------------------------------------------------------------------
# Worst paths, one per endpoint
# -----------------------------------------------------------------------------
proc path_line {path} {
  set cells {}
  foreach point [get_property $path points] {
    set cell [file dirname [get_full_name [get_property $point pin]]]
    if {[lsearch -exact $cells $cell] < 0} { lappend cells $cell }
  }
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  return [list [get_property $path slack] [expr {max(0, [llength $cells] - 2)}] \
    [unit_of $start]/[unit_of $end] $start $end]
}

proc at_macro {pin macros} {
  if {[catch {get_property [get_cells -of_objects $pin] ref_name} ref]} { return 0 }
  return [expr {[lsearch -exact $macros $ref] >= 0}]
}

foreach delay {max min} {
  puts "worst $delay paths: slack, logic levels, units, start and end"
  set paths [find_timing_paths -path_delay $delay -group_path_count 100000 -endpoint_path_count 1 \
    -slack_max 0 -sort_by_slack]
  set worst [dict create]
  set count [dict create]
  set index 0
  set macro_ends 0
  foreach path $paths {
    incr macro_ends [at_macro [get_property $path endpoint] $macros]
    set line [path_line $path]
    set units [lindex $line 2]
    if {$index < 20} {
      puts [format "path %8.3f %3d %-15s %s -> %s" {*}$line]
    }
    incr index
    dict incr count $units
    if {![dict exists $worst $units]} { dict set worst $units $line }
  }
  puts [format "failing %s endpoints %d, at macro pins %d" $delay [llength $paths] $macro_ends]
  puts "failing $delay endpoints by units: count, worst slack, logic levels, start and end"
  dict for {units line} $worst {
    lassign $line slack levels - start end
    puts [format "units %-15s %5d %8.3f %3d %s -> %s" $units [dict get $count $units] $slack $levels $start $end]
  }
}

# -----------------------------------------------------------------------------
# Setup slack through the ports of each layout unit
# -----------------------------------------------------------------------------
# Instances of every unit in PNR_UNITS, with %p standing for each port
set ports {0 1}
set unit_instances {
  regs         {u_regs}
  cont         {u_containment}
  sched        {g_port[%p].u_ds_sched}
  tracker      {g_port[%p].u_cpl_tracker}
  rx           {g_port[%p].u_rx_check}
  dma_post     {u_us_dma/g_post[%p].u_post}
  dma_wr       {u_us_dma/u_wr}
  dma_rdq      {u_us_dma/g_read[%p].u_rdq}
  dma_rd       {u_us_dma/u_rd}
  dma_cplgen   {u_us_dma/u_cplgen}
  dma_cplout   {u_us_dma/g_read[%p].u_cplout}
  host_decode  {u_host_bridge/u_ar_decode u_host_bridge/u_aw_decode}
  host_rd      {u_host_bridge/g_port[%p].u_rd}
  host_wq      {u_host_bridge/g_port[%p].u_wq}
  host_np      {u_host_bridge/g_port[%p].u_np}
  host_wr      {u_host_bridge/u_wr}
  host_resp    {u_host_bridge/u_resp}
}

proc slack_through {pins} {
  if {[llength $pins] == 0} { return none }
  set worst none
  foreach path [find_timing_paths -through $pins -path_delay max -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} { set worst $slack }
  }
  if {$worst eq "none"} { return none }
  return [format %.3f $worst]
}

foreach unit $::env(SND_UNITS) {
  set instances {}
  if {[dict exists $unit_instances $unit]} {
    foreach instance [dict get $unit_instances $unit] {
      if {[string match *%p* $instance]} {
        foreach port $ports { lappend instances [string map [list %p $port] $instance] }
      } else {
        lappend instances $instance
      }
    }
  }
  if {$instances eq {}} { set instances none }

  foreach instance $instances {
    # Clock and reset pins carry no timed data path.
    set pattern [string map {[ \\[ ] \\]} $instance]/*
    set inputs  [get_pins -quiet -filter "direction == input && name != clk && name != rst_n" $pattern]
    set outputs [get_pins -quiet -filter "direction == output" $pattern]
    puts [format "unit %-11s %-34s in %8s out %8s" $unit $instance \
      [slack_through $inputs] [slack_through $outputs]]
  }
}

report_checks -path_delay max -fields {fanout} -digits 3
report_checks -path_delay min -digits 3
check_setup -verbose
