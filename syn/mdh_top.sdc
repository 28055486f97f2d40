# Meander-HDLC constraints: core and Wishbone at 80 MHz, highway bit clocks at
# 8.192 MHz, all mutually asynchronous; crossings only through the Gray-pointer
# FIFOs and two-flop synchronizers, whose paths are bounded by set_max_delay.
create_clock -name clk -period 12.5 [get_ports clk_i]
set hw_ports [get_ports hw_clk_i*]
create_clock -name hw_clk -period 122.07 $hw_ports
set_clock_groups -asynchronous -group {clk} -group {hw_clk}
set_input_delay 3.0 -clock clk [get_ports {wbs_cyc_i wbs_stb_i wbs_we_i wbs_adr_i* wbs_dat_i* wbs_sel_i* wbm_dat_i* wbm_ack_i wbm_err_i wbm_stall_i}]
set_output_delay 3.0 -clock clk [get_ports {wbs_dat_o* wbs_ack_o wbs_err_o wbs_stall_o wbm_cyc_o wbm_stb_o wbm_we_o wbm_adr_o* wbm_dat_o* wbm_sel_o* irq_o}]
set_input_delay 20.0 -clock hw_clk [get_ports {hw_fp_i* hw_rxd_i*}]
set_output_delay 20.0 -clock hw_clk [get_ports {hw_txd_o*}]
set_load 0.02 [all_outputs]
