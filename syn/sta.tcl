# OpenSTA: setup timing of the synthesized netlist at the slow corner, 80 MHz core.
set cfg $::env(MDH_CFG)
set out $::env(MDH_OUT)
set plat $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
read_liberty $plat/sg13g2_stdcell_slow_1p08V_125C.lib
foreach f [glob $sram/*_slow_1p08V_125C.lib] { read_liberty $f }
read_verilog $out/mdh_top_${cfg}.v
link_design mdh_top
read_sdc syn/mdh_top.sdc
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded > $out/sta_max.txt
report_tns > $out/sta_summary.txt
report_wns >> $out/sta_summary.txt
