// Binds the highway interface checkers (simulation and lint only).
module mdh_hwy_bind;
  bind mdh_hwy_lane mdh_hwy_lane_chk u_lane_chk (
    .hw_clk_i      (hw_clk_i),
    .hw_rst_ni     (hw_rst_n),
    .word_push_i   (word_push_q),
    .rx_wr_ready_i (rx_wr_ready),
    .req_push_i    (push),
    .req_wr_ready_i(req_wr_ready),
    .ufl_i         (ufl),
    .aligned_i     (aligned),
    .aligned_next_i(aligned_next),
    .tx_busy_i     (tx_busy),
    .pend_i        (pend_q),
    .expect_i      (expect_q),
    .resync_i      (resync_q),
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rx_valid_i    (rx_valid_o),
    .rx_ready_i    (rx_ready_i),
    .rx_data_i     (rx_data_o),
    .req_valid_i   (req_valid_o),
    .req_ready_i   (req_ready_i),
    .req_data_i    (req_data_o),
    .byte_ready_i  (byte_ready_o),
    .lane_up_i     (lane_up),
    .lane_rst_ni   (lane_rst_n_q)
  );

  bind mdh_hwy_bank mdh_hwy_bank_chk u_bank_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ev_valid_i      (ev_valid_q),
    .ev_ready_i      (ev.ready),
    .ev_data_i       (ev_q),
    .ev_drop_i       (ev_drop),
    .fp_err_i        (fp_err_o),
    .txf_ufl_i       (txf_ufl_o),
    .tick_i          (slot_tick),
    .lane_up_i       (lane_up),
    .clk_loss_i      (clk_loss_q),
    .lane_rx_valid_i (lane_rx_valid),
    .lane_req_valid_i(lane_req_valid),
    .rx_valid_i      (rx.valid),
    .rx_ready_i      (rx.ready),
    .rx_data_i       (rx.data),
    .req_valid_i     (tx.req_valid),
    .req_ready_i     (tx.req_ready),
    .req_data_i      (tx.req_data),
    .byte_valid_i    (tx.byte_valid)
  );
endmodule
