// Binds the DMA checker (simulation and lint only).
bind mdh_dma mdh_dma_chk u_dma_chk (
  .clk_i,
  .rst_ni,
  .sel_pop   (tbl.alloc),       // a new service: a pop or a continuation
  .free_idx  (tbl.alloc_idx),
  .pop_dir   (tbl.alloc_dir),
  .pop_chan  (tbl.alloc_chan),
  .tb_valid  (tbl.valid),
  .tb_dir    (tbl.dir),
  .tb_chan   (tbl.chan),
  .ctl_cnt   (ctl_cnt),
  .ctl_push  (ctl_push),
  .ev_cnt    (ev_cnt),
  .ev_push   (ev_push),
  .cd_cnt    (cd_cnt),
  .cd_push   (cd_push),
  .txb_credit(txb_credit),
  .cfg_gnt   (cfg.gnt),
  .cfg_rvalid(cfg.rvalid)
);
