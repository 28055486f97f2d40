// Binds the master checker (simulation and lint only).
bind mdh_wbm mdh_wbm_chk u_wbm_chk (
  .clk_i,
  .rst_ni,
  .cyc         (wbm_cyc_o),
  .stb         (wbm_stb_o),
  .we          (wbm_we_o),
  .adr         (wbm_adr_o),
  .dat         (wbm_dat_o),
  .sel         (wbm_sel_o),
  .ack         (wbm_ack_i),
  .err         (wbm_err_i),
  .stall       (wbm_stall_i),
  .out_beats   (out_beats_q),
  .ot_cnt      (ot_cnt_q),
  .wk_cnt      (wk_cnt_q),
  .wk_push     (dma.wk_valid),
  .wk_pop      (wk_pop),
  .fen_cnt     (fen_cnt_q),
  .dma_fen_push(dma.fen_valid)
);
