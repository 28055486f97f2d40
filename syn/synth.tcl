# Yosys: synthesis of one configuration on IHP SG13G2 (slow corner), SRAMs as macros.
# Environment: MDH_CFG (linecard|minimal), MDH_OUT (output directory).
set cfg $::env(MDH_CFG)
set out $::env(MDH_OUT)
set plat $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set lib $plat/sg13g2_stdcell_slow_1p08V_125C.lib
foreach f [glob $sram/*_slow_1p08V_125C.lib] { yosys read_liberty -lib $f }
yosys read_liberty -lib $lib
yosys read_slang -DSYNTHESIS --top mdh_top -f syn/mdh_${cfg}_sg13g2.f
yosys synth -top mdh_top -flatten
yosys dfflibmap -liberty $lib
yosys abc -liberty $lib -D 12500
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys opt_clean
yosys autoname
yosys tee -o $out/synth_stat.txt stat -liberty $lib
yosys write_verilog -noattr -noexpr $out/mdh_top_${cfg}.v
