// Binds the buffer manager checkers (simulation and lint only).
bind mdh_buf_svc mdh_buf_chk u_buf_chk (
  .clk_i,
  .rst_ni,
  .push      (fifo_push),
  .push_chan (fifo_chan),
  .pop_valid (svc.pop_valid),
  .pop_ready (svc.pop_ready),
  .pop_chan  (svc.pop_chan),
  .ctl_valid (svc.ctl_valid),
  .ctl_ready (svc.ctl_ready),
  .hold_valid(hold_valid_q)
);

bind mdh_buf_pool mdh_buf_pool_chk #(
  .WrFirst(WrFirst)
) u_buf_pool_chk (
  .clk_i,
  .rst_ni,
  .wr_valid(wr.valid),
  .wr_ready(wr.ready),
  .rd_valid(rd.valid),
  .rd_ready(rd.ready),
  .rvalid  (rd.rvalid)
);
