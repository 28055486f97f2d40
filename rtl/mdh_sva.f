# Bound checker modules and their binds: simulation and lint only, never synthesis.
rtl/sva/mdh_buf_chk.sv
rtl/sva/mdh_buf_pool_chk.sv
rtl/sva/mdh_buf_bind.sv
rtl/sva/mdh_wbm_chk.sv
rtl/sva/mdh_wbm_bind.sv
rtl/sva/mdh_dma_chk.sv
rtl/sva/mdh_dma_svc_chk.sv
rtl/sva/mdh_dma_bind.sv
rtl/sva/mdh_hwy_lane_chk.sv
rtl/sva/mdh_hwy_bank_chk.sv
rtl/sva/mdh_hwy_bind.sv
rtl/sva/mdh_tsmap_chk.sv
rtl/sva/mdh_tsmap_bind.sv
rtl/sva/mdh_regs_chk.sv
rtl/sva/mdh_regs_bind.sv
rtl/sva/mdh_cmd_chk.sv
rtl/sva/mdh_cmd_bind.sv
rtl/sva/mdh_evq_chk.sv
rtl/sva/mdh_evq_bind.sv
rtl/sva/mdh_rx_engine_chk.sv
rtl/sva/mdh_tx_engine_chk.sv
rtl/sva/mdh_engine_bind.sv
