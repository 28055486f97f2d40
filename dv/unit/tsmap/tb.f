--timescale 1ns/1ps
--top-module tb_mdh_tsmap
rtl/mdh_pkg.sv
rtl/if/mdh_map_if.sv
rtl/if/mdh_regbus_if.sv
rtl/if/mdh_stream_if.sv
rtl/ram/behav/mdh_ram_1p.sv
rtl/map/mdh_tsmap.sv
rtl/sva/mdh_tsmap_chk.sv
rtl/sva/mdh_tsmap_bind.sv
dv/unit/tsmap/tb_mdh_tsmap.sv
