// Binds the receive and transmit engine checkers (simulation and lint only).
module mdh_engine_bind;
  bind mdh_rx_engine mdh_rx_engine_chk u_rx_engine_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_i     (init_q),
    .enable_i   (enable_i),
    .s0_valid_i (s0_valid),
    .s0_tok_i   (s0_tok),
    .s0_byte_i  (s0_byte),
    .s4_valid_i (s4_q.valid),
    .s4_tok_i   (s4_q.tok),
    .s4_chan_i  (s4_q.chan),
    .k_cur_i    (k_cur),
    .s4b_valid_i(s4b_q.valid),
    .l_cur_i    (l_cur),
    .s5_valid_i (s5_q.valid),
    .p_cur_i    (p_cur),
    .s6_valid_i (s6_q.valid),
    .s6_chan_i  (s6_q.chan),
    .s6_ctx_i   (s6_ctx),
    .wr_en_i    (ctx_wr_en),
    .wr_addr_i  (ctx_wr_addr),
    .wr_data_i  (ctx_wr_data),
    .q_count_i  (q_count),
    .ev_push_i  (s6_lost),
    .ev_full_i  (ev_fifo_full),
    .ev_valid_i (ev.valid),
    .ev_ready_i (ev.ready),
    .ev_data_i  (ev.data)
  );
  bind mdh_tx_engine mdh_tx_engine_chk u_tx_engine_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i({
      s9_q.valid && s9_q.ctx,
      s8_q.valid && s8_q.ctx,
      s7_q.valid && s7_q.ctx,
      s6_q.valid && s6_q.ctx,
      s5_q.valid && s5_q.ctx,
      s4_q.valid && s4_q.ctx,
      s3_q.valid && s3_q.ctx
    }),
    .chan_i({s9_q.chan, s8_q.chan, s7_q.chan, s6_q.chan, s5_q.chan, s4_q.chan, s3_q.chan}),
    .byte_valid_i(hwy.byte_valid),
    .byte_ready_i(hwy.byte_ready),
    .hold_full_i(hold_full),
    .hold_push_i(s2_valid),
    .fill_out_i(s9_q.valid && !s9_q.tok && s9_q.fill),
    .ev_valid_i(ev.valid),
    .ev_ready_i(ev.ready),
    .ev_data_i(ev.data),
    .sym_valid_i(s7_q.valid && s7_q.ctx),
    .sym_state_in_i(s7_ctx.state),
    .sym_state_out_i(sym_ctx.state),
    .sym_cut_i((s7_q.tok && (s7_q.op == CmdReset || s7_q.op == CmdAbort)) || s7_ctx.abort_req),
    .sym_skip_remain_i(s7_pre.skip_remain),
    .sym_tok_i(s7_q.tok),
    .sym_op_i(s7_q.op),
    .sym_sent_i(sym_sent),
    // A reset appends the abort; otherwise it is the only 8-bit symbol with seven ones.
    .sym_abort_i(s7_q.tok ? (sym_ctx.acc_n != s7_ctx.acc_n) : (sym_n == 4'd8 && sym == 10'h0FE))
  );
endmodule
