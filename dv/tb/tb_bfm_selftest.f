dv/bfm/mdh_dv_pkg.sv
dv/bfm/mdh_framer_bfm.sv
dv/bfm/mdh_wb_host_bfm.sv
dv/bfm/mdh_wb_mem_bfm.sv
dv/tb/tb_bfm_selftest.sv
