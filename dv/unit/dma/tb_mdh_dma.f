rtl/cfg/mdh_cfg_minimal.sv
rtl/mdh_pkg.sv
rtl/if/mdh_evq_regs_if.sv
rtl/if/mdh_fence_if.sv
rtl/if/mdh_mirror_if.sv
rtl/if/mdh_poolrd_if.sv
rtl/if/mdh_poolwr_if.sv
rtl/if/mdh_regbus_if.sv
rtl/if/mdh_stream_if.sv
rtl/if/mdh_svc_if.sv
rtl/if/mdh_wbm_if.sv
rtl/if/mdh_dma_item_if.sv
rtl/if/mdh_dma_tbl_if.sv
rtl/lib/mdh_fifo_w2.sv
rtl/lib/mdh_fifo.sv
rtl/ram/behav/mdh_ram_1p.sv
rtl/ram/behav/mdh_ram_2p.sv
rtl/buf/mdh_buf_pool.sv
rtl/buf/mdh_buf_mirror.sv
rtl/buf/mdh_buf_svc_fifo.sv
rtl/buf/mdh_buf_svc.sv
rtl/buf/mdh_bufmgr.sv
rtl/dma/mdh_dma_flags.sv
rtl/dma/mdh_dma_txbuf.sv
rtl/dma/mdh_dma_rx_calc.sv
rtl/dma/mdh_dma_rx_plan.sv
rtl/dma/mdh_dma_rx_done.sv
rtl/dma/mdh_dma_tx_calc.sv
rtl/dma/mdh_dma_tx_plan.sv
rtl/dma/mdh_dma_tx_done.sv
rtl/dma/mdh_wbm_rxpf.sv
rtl/dma/mdh_wbm_issue.sv
rtl/dma/mdh_wbm.sv
rtl/dma/mdh_dma_sched.sv
rtl/dma/mdh_dma_cpl.sv
rtl/dma/mdh_dma_svc.sv
rtl/dma/mdh_dma.sv
dv/bfm/mdh_dv_pkg.sv
dv/bfm/mdh_wb_mem_bfm.sv
dv/unit/dma/tb_mdh_dma.sv
