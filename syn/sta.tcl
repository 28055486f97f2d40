# OpenROAD: setup timing of the synthesized netlist at the slow corner, 80 MHz core,
# after repair_design has buffered high-fanout nets (Yosys maps without buffering).
# No placement: wire delay is not included, so this is a lower bound on path delay.
set cfg $::env(MDH_CFG)
set out $::env(MDH_OUT)
set plat $::env(FLOW_HOME)/platforms/ihp-sg13g2
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
read_lef $plat/lef/sg13g2_tech.lef
read_lef $plat/lef/sg13g2_stdcell.lef
foreach f [glob $sram/lef/*.lef] { read_lef $f }
read_liberty $plat/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach f [glob $sram/lib/*_slow_1p08V_125C.lib] { read_liberty $f }
read_verilog $out/mdh_top_${cfg}.v
link_design mdh_top
read_sdc syn/mdh_top.sdc
repair_design -buffer_gain 4.0
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded > $out/sta_max.txt
set fh [open $out/sta_summary.txt w]
puts $fh [format "wns_ns %.2f" [expr {[sta::worst_slack_cmd max] * 1e9}]]
puts $fh [format "tns_ns %.2f" [expr {[sta::total_negative_slack_cmd max] * 1e9}]]
set n 0
foreach p [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
             -slack_max 0] {
  incr n
}
puts $fh "violating_endpoints $n"
# Core-highway crossings (set_max_delay in the SDC): worst slack and path count each way.
set hw_clks [get_clocks hw_clk*]
foreach {dir from to} [list core_to_hwy [get_clocks clk] $hw_clks hwy_to_core $hw_clks [get_clocks clk]] {
  set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 100000 \
               -endpoint_path_count 1]
  set worst ""
  foreach p $paths {
    set s [get_property $p slack]
    if {$worst eq "" || $s < $worst} { set worst $s }
  }
  if {$worst eq ""} { error "no $dir crossing path found: the crossing constraints match nothing" }
  puts $fh [format "%s_paths %d" $dir [llength $paths]]
  puts $fh [format "%s_wns_ns %.2f" $dir $worst]
}
report_checks -path_delay max -from [get_clocks clk] -to $hw_clks -format full_clock_expanded \
  > $out/sta_cross.txt
report_checks -path_delay max -from $hw_clks -to [get_clocks clk] -format full_clock_expanded \
  >> $out/sta_cross.txt
close $fh
