// Binds the command-executor checker to mdh_cmd (simulation and lint only).
bind mdh_cmd mdh_cmd_chk #(
  .NumEnt(NumEnt)
) u_cmd_chk (
  .clk_i,
  .rst_ni,
  .cmd_valid   (cmd.valid),
  .cmd_ready   (cmd.ready),
  .cmd_data    (cmd.data),
  .rx_tok_valid(rx_tok.valid),
  .rx_tok_ready(rx_tok.ready),
  .rx_tok_data (rx_tok.data),
  .tx_tok_valid(tx_tok.valid),
  .tx_tok_ready(tx_tok.ready),
  .tx_tok_data (tx_tok.data),
  .dma_valid   (dma_cmd.valid),
  .dma_ready   (dma_cmd.ready),
  .dma_data    (dma_cmd.data),
  .ev_valid    (ev.valid),
  .ev_ready    (ev.ready),
  .ev_data     (ev.data),
  .ent_valid   (valid_q),
  .ent_reset   (is_reset)
);
