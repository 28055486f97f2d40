// Binds the timeslot map checker (simulation and lint only).
module mdh_tsmap_bind;
  bind mdh_tsmap mdh_tsmap_chk u_tsmap_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sweep_i      (sweep_q),
    .ram_req_i    (ram_req_q),
    .ram_we_i     (ram_we_q),
    .ram_addr_i   (ram_addr_q),
    .active_bank_i(active_bank_q),
    .swap_pend_i  (swap_pend_q),
    .busy_i       (busy_o),
    .flip_i       (flip),
    .eng_hwy_i    (eng.req_hwy),
    .sw_ram_i     (sw_ram),
    .sw_we_i      (sw.we),
    .sw_active_i  (sw_active),
    .sw_hwy_i     (sw_hwy),
    .buf_cnt_i    (buf_cnt_q),
    .ev_valid_i   (ev_valid_q),
    .ev_ready_i   (ev.ready),
    .ev_data_i    (ev_q),
    .ev_new_i     (ev_new),
    .ev_pend_i    (ev_pend_q),
    .ev_take_i    (ev_take),
    .ev_lost_i    (ev_lost_o)
  );
endmodule
