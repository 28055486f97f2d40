// Binds the DMA checker (simulation and lint only).
bind mdh_dma mdh_dma_chk u_dma_chk (
  .clk_i,
  .rst_ni,
  .sel_pop   (sel_pop || sel_cont),  // a new service: a pop or a continuation
  .free_idx  (free_idx),
  .pop_dir   (d0_item.dir),
  .pop_chan  (d0_item.chan),
  .tb_valid  (tb_valid_q),
  .tb_dir    (tb_dir_q),
  .tb_chan   (tb_chan_q),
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
