// Binds the event-unit checker to mdh_evq (simulation and lint only).
bind mdh_evq mdh_evq_chk #(
  .NumSrc (NumSrc),
  .NumLost(NumLost)
) u_evq_chk (
  .clk_i,
  .rst_ni,
  .lost_i(lost_i),
  .lost_pend(lost_pend_q),
  .eq_lost(lost_q),
  .irq_ovf(ovf_q),
  .align_loss(align_loss_i),
  .irq_loa(loa_q),
  .irq_loa_w1c(regs.irq_w1c[3]),
  .src_valid(src_valid),
  .src_ready({
    ev_cmd.ready,
    ev_dma.ready,
    ev_tx.ready,
    ev_rx.ready,
    ev_tx_map.ready,
    ev_rx_map.ready,
    ev_hwy.ready
  }),
  .src_data(src_data),
  .wr_valid(ev_wr.valid),
  .wr_ready(ev_wr.ready),
  .wr_addr(ev_wr.addr),
  .wr_data(ev_wr.data),
  .wr_dep_valid(ev_wr.dep_valid),
  .wr_dep_tag(ev_wr.dep_tag),
  .done_valid(ev_wr.done_valid),
  .cfg_wr(cfg_wr),
  .alloc(ovf_push || ev_write),
  .alloc_cnt(alloc_q),
  .prod_cnt(prod_q),
  .cons_cnt(regs.eq_cons),
  .qsize(qsize),
  .eq_en(regs.eq_en),
  .eq_busy(regs.eq_busy)
);
