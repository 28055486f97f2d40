rtl/sva/mdh_buf_chk.sv
rtl/sva/mdh_buf_pool_chk.sv
rtl/sva/mdh_buf_bind.sv
rtl/sva/mdh_wbm_chk.sv
rtl/sva/mdh_wbm_bind.sv
rtl/sva/mdh_dma_chk.sv
rtl/sva/mdh_dma_svc_chk.sv
rtl/sva/mdh_dma_bind.sv
