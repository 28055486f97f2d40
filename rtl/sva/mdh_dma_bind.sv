// Binds the DMA checker (simulation and lint only).
bind mdh_dma mdh_dma_chk u_dma_chk (
  .clk_i,
  .rst_ni,
  .sel_pop      (tbl.alloc),             // a new service: a pop or a continuation
  .free_idx     (tbl.alloc_idx),
  .pop_dir      (tbl.alloc_dir),
  .pop_chan     (tbl.alloc_chan),
  .tb_valid     (tbl.valid),
  .tb_dir       (tbl.dir),
  .tb_chan      (tbl.chan),
  .ctl_cnt      (ctl_cnt),
  .ctl_push     (ctl_push),
  .ev_cnt       (ev_cnt),
  .ev_push      (ev_push),
  .cd_cnt       (cd_cnt),
  .cd_push      (cd_push),
  .txb_credit   (txb_credit),
  .txb_reserve  (txb_reserve),
  .txb_reserve_n(txb_reserve_n),
  .txb_resv     (u_txbuf.resv_q),
  .it_valid     (it.valid),
  .it_item      (it.item),
  .cont_valid   (u_sched.cont_valid_q),
  .cont_chan    (u_sched.cont_chan_q),
  .cfg_gnt      (cfg.gnt),
  .cfg_rvalid   (cfg.rvalid)
);
