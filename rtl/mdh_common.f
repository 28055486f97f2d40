rtl/mdh_pkg.sv
rtl/if/mdh_stream_if.sv
rtl/if/mdh_hwy_rx_if.sv
rtl/if/mdh_hwy_tx_if.sv
rtl/if/mdh_map_if.sv
rtl/if/mdh_regbus_if.sv
rtl/if/mdh_poolwr_if.sv
rtl/if/mdh_poolrd_if.sv
rtl/if/mdh_mirror_if.sv
rtl/if/mdh_svc_if.sv
rtl/if/mdh_fence_if.sv
rtl/if/mdh_evq_regs_if.sv
rtl/if/mdh_wbm_if.sv
rtl/if/mdh_dma_item_if.sv
rtl/if/mdh_dma_tbl_if.sv
rtl/cdc/mdh_sync_2ff.sv
rtl/cdc/mdh_rst_sync.sv
rtl/cdc/mdh_afifo.sv
rtl/lib/mdh_rr_arb.sv
rtl/lib/mdh_fifo.sv
rtl/lib/mdh_fifo_w2.sv
rtl/lib/mdh_sweep.sv
rtl/rx/mdh_rx_issue.sv
rtl/rx/mdh_rx_scan.sv
rtl/rx/mdh_rx_hold.sv
rtl/rx/mdh_rx_frame.sv
rtl/lib/mdh_chan_cfg.sv
rtl/rx/mdh_rx_poolq.sv
rtl/rx/mdh_rx_engine.sv
rtl/tx/mdh_tx_issue.sv
rtl/tx/mdh_tx_pre.sv
rtl/tx/mdh_tx_symbol.sv
rtl/tx/mdh_tx_engine.sv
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
rtl/hwy/mdh_hwy_align.sv
rtl/hwy/mdh_hwy_lane.sv
rtl/hwy/mdh_hwy_fill.sv
rtl/hwy/mdh_hwy_bank.sv
rtl/map/mdh_tsmap.sv
rtl/regs/mdh_regs_glob.sv
rtl/regs/mdh_regs.sv
rtl/regs/mdh_cmd_step.sv
rtl/regs/mdh_cmd.sv
rtl/regs/mdh_evq.sv
rtl/top/mdh_top.sv
