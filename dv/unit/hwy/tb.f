--timescale 1ns/1ps
--top-module tb_mdh_hwy
rtl/mdh_pkg.sv
rtl/if/mdh_hwy_rx_if.sv
rtl/if/mdh_hwy_tx_if.sv
rtl/if/mdh_stream_if.sv
rtl/cdc/mdh_sync_2ff.sv
rtl/cdc/mdh_rst_sync.sv
rtl/cdc/mdh_afifo.sv
rtl/hwy/mdh_hwy_align.sv
rtl/hwy/mdh_hwy_lane.sv
rtl/hwy/mdh_hwy_bank.sv
rtl/sva/mdh_hwy_lane_chk.sv
rtl/sva/mdh_hwy_bank_chk.sv
rtl/sva/mdh_hwy_bind.sv
dv/unit/hwy/tb_hwy_pkg.sv
dv/unit/hwy/tb_hwy_framer.sv
dv/unit/hwy/tb_mdh_hwy.sv
