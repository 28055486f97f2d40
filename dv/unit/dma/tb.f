dv/bfm/mdh_dv_pkg.sv
dv/bfm/mdh_wb_mem_bfm.sv
dv/unit/dma/tb_mdh_dma.sv
