# Meander-HDLC constraints: core and Wishbone at 80 MHz, one 8.192 MHz bit clock per
# highway, all mutually asynchronous. Core-highway paths go only through the Gray-pointer
# FIFOs and two-flop synchronizers (doc/architecture.rst, Clocks, resets and crossings).
set core_period 12.5
set hw_period 122.07
create_clock -name clk -period $core_period [get_ports clk_i]

# By bit index: get_ports returns the bits of a bus in no fixed order.
set hw_clocks {}
for {set h 0} {$h < [llength [get_ports hw_clk_i*]]} {incr h} {
  create_clock -name hw_clk$h -period $hw_period [get_ports "hw_clk_i\[$h\]"]
  lappend hw_clocks hw_clk$h
}

# Highways never exchange data: each highway clock is asynchronous to the others.
set hw_groups {}
foreach c $hw_clocks { lappend hw_groups -group $c }
if {[llength $hw_clocks] > 1} { set_clock_groups -name hw_async -asynchronous {*}$hw_groups }

# Gray pointers and FIFO storage read across the boundary: one core period, clock
# latency ignored, so Gray bits cannot skew past one read and data settle before the
# pointer that announces them. No hold check across asynchronous clocks.
foreach c $hw_clocks {
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks $c]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks $c] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $c]
  set_false_path -hold -from [get_clocks $c] -to [get_clocks clk]
}

# Level synchronizers (lane up, aligned and the two event toggles, enable and force-hunt):
# each bit is sampled on its own and held for many clocks, so it needs no bound.
set level_sync [get_pins -quiet {*u_sync_up.sync_meta_q_*/D *u_sync_status.sync_meta_q_*/D
  *u_sync_ctl.sync_meta_q_*/D}]
if {[llength $level_sync] != 6 * [llength $hw_clocks]} {
  error "level synchronizers: [llength $level_sync] first-stage flops found, 6 per highway expected"
}
set_false_path -to $level_sync

# rst_ni asserts asynchronously and is released through mdh_rst_sync in each domain, so
# its paths need no bound; the input delay is there for tools that check every port.
set_input_delay 3.0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_input_delay 3.0 -clock clk [get_ports {wbs_cyc_i wbs_stb_i wbs_we_i wbs_adr_i* wbs_dat_i*
  wbs_sel_i* wbm_dat_i* wbm_ack_i wbm_err_i wbm_stall_i}]
set_output_delay 3.0 -clock clk [get_ports {wbs_dat_o* wbs_ack_o wbs_err_o wbs_stall_o
  wbm_cyc_o wbm_stb_o wbm_we_o wbm_adr_o* wbm_dat_o* wbm_sel_o* irq_o}]

# Line pins of each highway on its own clock; the framer samples transmit data on the
# falling edge (doc/architecture.rst, Line conventions).
set h 0
foreach c $hw_clocks {
  set_input_delay 20.0 -clock $c [get_ports "hw_fp_i\[$h\] hw_rxd_i\[$h\]"]
  set_output_delay 20.0 -clock $c -clock_fall [get_ports "hw_txd_o\[$h\]"]
  incr h
}
set_load 0.02 [all_outputs]
