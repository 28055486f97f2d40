// Receive engine: one time-shared pipeline R0..R6, one byte per cycle for all
// channels, with context forwarding at every distance (doc: Receive engine).
module mdh_rx_engine
  import mdh_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               enable_i,
         mdh_hwy_rx_if.eng   words,
         mdh_map_if.eng      map,
         mdh_regbus_if.dev   cfg,
         mdh_stream_if.snk   tok,
         mdh_stream_if.src   tok_done,
         mdh_poolwr_if.src   pool,
         mdh_mirror_if.owner wp_mirror,
         mdh_mirror_if.peer  rp_mirror,
         mdh_svc_if.eng      svc,
         mdh_stream_if.src   ev,
  output logic               ev_lost_o,   // a LOST event found its FIFO full
  output logic               init_done_o
);
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QCntW = $clog2(QueueDepth + 1);

  ////// Pipeline records //////
  typedef struct packed {
    logic             valid;
    logic             tok;
    cmd_op_e          op;
    logic [ChanW-1:0] chan;
  } tag_t;

  tag_t s3_q, s4_q, s4b_q, s5_q, s6_q, w_q;
  logic [7:0] s3_bits, s4_bits, s4b_bits;
  logic [3:0] s3_n, s4_n, s4b_n;
  rx_ctx_t s4_ctx, s4b_ctx, s5_ctx, s6_ctx, w_ctx;
  rx_k_t s4b_k;  // K leaving R4b (a start token may clear it)
  rx_cfg_t s4_cfg, s4b_cfg, s5_cfg;
  rx_rp_mirror_t s4_rp, s4b_rp, s5_rp;
  logic [7:0] s4b_enter, s4b_flag, s4b_abort;
  logic [7:0] s5_commit;
  logic [3:0] s5_commit_n;
  logic s5_was_open, s5_ev_flag, s5_ev_abort, s5_any_ev, s5_went_stopped;

  ////// Reset sweep //////
  logic             init_q;
  logic [ChanW-1:0] sweep_q;

  mdh_sweep #(
    .Depth(C)
  ) u_sweep (
    .clk_i,
    .rst_ni,
    .addr_o(sweep_q),
    .done_o(init_q)
  );
  assign init_done_o = init_q;

  ////// R0: issue //////
  logic s0_valid, s0_tok, s0_fs;
  cmd_t s0_cmd;
  logic [HwyW-1:0] s0_hwy;
  logic [SlotW-1:0] s0_slot;
  logic [7:0] s0_byte;
  logic [QCntW-1:0] q_count;
  logic [3:0] in_flight;
  logic credit, tok_in_flight, tok_fifo_full;

  logic s1_valid, s1_tok, s2_valid, s2_tok;
  cmd_t s1_cmd, s2_cmd;
  logic [7:0] s1_byte, s2_byte;

  assign in_flight = 4'(s0_valid) + 4'(s1_valid) + 4'(s2_valid) + 4'(s3_q.valid)
      + 4'(s4_q.valid) + 4'(s4b_q.valid) + 4'(s5_q.valid);
  // Every byte in flight may still add two pool writes.
  assign credit = (32'(QueueDepth) - 32'(q_count) - 2 * 32'(in_flight)) >= 32'd4;
  assign tok_in_flight = (s0_valid && s0_tok) || (s1_valid && s1_tok) || (s2_valid && s2_tok)
      || (s3_q.valid && s3_q.tok) || (s4_q.valid && s4_q.tok) || (s4b_q.valid && s4b_q.tok)
      || (s5_q.valid && s5_q.tok) || (s6_q.valid && s6_q.tok);

  mdh_rx_issue u_issue (
    .clk_i,
    .rst_ni,
    .run_i        (init_q),
    .enable_i     (enable_i),
    .credit_i     (credit),
    .tok_ok_i     (!tok_in_flight && !tok_fifo_full),
    .words,
    .tok,
    .valid_o      (s0_valid),
    .is_tok_o     (s0_tok),
    .tok_o        (s0_cmd),
    .hwy_o        (s0_hwy),
    .slot_o       (s0_slot),
    .byte_o       (s0_byte),
    .frame_start_o(s0_fs)
  );

  assign map.req_valid = s0_valid && !s0_tok;
  assign map.req_hwy = s0_hwy;
  assign map.req_slot = s0_slot;
  assign map.req_frame_start = s0_fs;

  ////// R1: map RAM access; R2: map entry, compaction, context read //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_tok  <= s0_tok;
    s1_cmd  <= s0_cmd;
    s1_byte <= s0_byte;
    s2_tok  <= s1_tok;
    s2_cmd  <= s1_cmd;
    s2_byte <= s1_byte;
  end

  map_entry_t s2_entry;
  logic s2_live;
  logic [ChanW-1:0] s2_chan;
  logic [7:0] s2_bits;
  logic [3:0] s2_n;

  assign s2_entry = map.rsp_entry;
  assign s2_live  = s2_valid && (s2_tok || (s2_entry.en && s2_entry.mask != '0));
  assign s2_chan  = s2_tok ? s2_cmd.chan : s2_entry.chan;

  // Masked bits packed to the bottom, in line order.
  always_comb begin
    s2_bits = '0;
    s2_n = '0;
    for (int i = 0; i < 8; i++) begin
      if (s2_entry.mask[i] && !s2_tok) begin
        s2_bits[s2_n[2:0]] = s2_byte[i];
        s2_n = s2_n + 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_q.valid <= 1'b0;
    end else begin
      s3_q.valid <= s2_live;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q.tok <= s2_tok;
    s3_q.op <= s2_cmd.op;
    s3_q.chan <= s2_chan;
    s3_bits <= s2_bits;
    s3_n <= s2_n;
  end

  ////// Context, configuration and rp-mirror reads //////
  rx_ctx_t ctx_rd_data, ctx_wr_data;
  logic ctx_wr_en;
  logic [ChanW-1:0] ctx_wr_addr;
  rx_cfg_t cfg_rd_data;

  mdh_ram_2p #(
    .Depth(C),
    .Width($bits(rx_ctx_t))
  ) u_ctx_ram (
    .clk_i,
    .rd_en_i  (s2_live),
    .rd_addr_i(s2_chan),
    .rd_data_o(ctx_rd_data),
    .wr_en_i  (ctx_wr_en),
    .wr_addr_i(ctx_wr_addr),
    .wr_data_i(ctx_wr_data),
    .wr_mask_i('1)
  );

  logic [63:0] cfg_raw;
  mdh_chan_cfg #(
    .Word0Mask(RxCfgMask),
    .Word1Mask(PoolMask)
  ) u_cfg (
    .clk_i,
    .rst_ni,
    .init_i     (!init_q),
    .init_addr_i(sweep_q),
    .rd_en_i    (s2_live),
    .rd_addr_i  (s2_chan),
    .rd_data_o  (cfg_raw),
    .bus        (cfg)
  );
  assign cfg_rd_data = rx_cfg_decode(cfg_raw);

  rx_rp_mirror_t rp_rd_entry;
  assign rp_rd_entry = rp_mirror.rd_data;
  assign rp_mirror.rd_en = s2_live;
  assign rp_mirror.rd_chan = s2_chan;

  ////// R3: merge with in-flight results //////
  function automatic logic hit(logic valid, logic [ChanW-1:0] older, logic [ChanW-1:0] chan);
    return valid && (older == chan);
  endfunction

  rx_ctx_t s3_ctx;
  always_comb begin
    if (hit(s6_q.valid, s6_q.chan, s3_q.chan)) s3_ctx = s6_ctx;  // 4 ahead
    else if (hit(w_q.valid, w_q.chan, s3_q.chan)) s3_ctx = w_ctx;  // 5 ahead: written while we read
    else s3_ctx = ctx_rd_data;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_q.valid <= 1'b0;
    end else begin
      s4_q.valid <= s3_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_q.tok <= s3_q.tok;
    s4_q.op <= s3_q.op;
    s4_q.chan <= s3_q.chan;
    s4_bits <= s3_bits;
    s4_n <= s3_n;
    s4_ctx <= s3_ctx;
    s4_cfg <= cfg_rd_data;
    s4_rp <= rp_rd_entry;
  end

  ////// R4: scan (group K) //////
  rx_k_t k_cur, k_next;
  rx_l_t s4_l_merged;
  rx_p_t s4_p_merged;
  logic [7:0] scan_enter, scan_flag, scan_abort;
  logic [2:0] scan_ones;

  always_comb begin
    if (hit(s4b_q.valid, s4b_q.chan, s4_q.chan)) k_cur = s4b_k;
    else if (hit(s5_q.valid, s5_q.chan, s4_q.chan)) k_cur = s5_ctx.k;
    else if (hit(s6_q.valid, s6_q.chan, s4_q.chan)) k_cur = s6_ctx.k;
    else k_cur = s4_ctx.k;
    if (hit(s5_q.valid, s5_q.chan, s4_q.chan)) s4_l_merged = s5_ctx.l;
    else if (hit(s6_q.valid, s6_q.chan, s4_q.chan)) s4_l_merged = s6_ctx.l;
    else s4_l_merged = s4_ctx.l;
    if (hit(s6_q.valid, s6_q.chan, s4_q.chan)) s4_p_merged = s6_ctx.p;
    else s4_p_merged = s4_ctx.p;
  end

  mdh_rx_scan u_scan (
    .bits_i (s4_bits),
    .n_i    (s4_n),
    .ones_i (k_cur.ones),
    .enter_o(scan_enter),
    .flag_o (scan_flag),
    .abort_o(scan_abort),
    .ones_o (scan_ones)
  );

  // Reset and abort clear the ones run; stop and start keep it here (a start that
  // finds the channel STOPPED clears it in R4b, where the line state is known).
  always_comb begin
    k_next.ones = scan_ones;
    if (s4_q.tok) begin
      k_next.ones = (s4_q.op == CmdReset || s4_q.op == CmdAbort) ? 3'd0 : k_cur.ones;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4b_q.valid <= 1'b0;
    end else begin
      s4b_q.valid <= s4_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s4b_q.tok <= s4_q.tok;
    s4b_q.op <= s4_q.op;
    s4b_q.chan <= s4_q.chan;
    s4b_bits <= s4_bits;
    s4b_n <= s4_n;
    s4b_enter <= scan_enter;
    s4b_flag <= scan_flag;
    s4b_abort <= scan_abort;
    s4b_ctx <= '{k: k_next, l: s4_l_merged, p: s4_p_merged};
    s4b_cfg <= s4_cfg;
    s4b_rp <= s4_rp;
  end

  ////// R4b: hold-back (group L) //////
  rx_l_t l_cur, l_next;
  rx_p_t s4b_p_merged;
  logic [7:0] hold_commit;
  logic [3:0] hold_commit_n;
  logic hold_was_open, hold_ev_flag, hold_ev_abort, hold_any_ev;
  logic start_from_stopped;

  always_comb begin
    if (hit(s5_q.valid, s5_q.chan, s4b_q.chan)) l_cur = s5_ctx.l;
    else l_cur = s4b_ctx.l;
    if (hit(s6_q.valid, s6_q.chan, s4b_q.chan)) s4b_p_merged = s6_ctx.p;
    else s4b_p_merged = s4b_ctx.p;
  end

  // A start clears the ones run only on a STOPPED channel: on a running one the
  // run may be five ones whose stuffed zero is still to come. R4 takes this K.
  assign start_from_stopped = s4b_q.tok && (s4b_q.op == CmdStart) && (l_cur.state == RxStopped);
  assign s4b_k = start_from_stopped ? '{ones: 3'd0} : s4b_ctx.k;

  mdh_rx_hold u_hold (
    .tok_i     (s4b_q.tok),
    .tok_op_i  (s4b_q.op),
    .bits_i    (s4b_bits),
    .n_i       (s4b_n),
    .enter_i   (s4b_enter),
    .flag_i    (s4b_flag),
    .abort_i   (s4b_abort),
    .l_i       (l_cur),
    .l_o       (l_next),
    .commit_o  (hold_commit),
    .commit_n_o(hold_commit_n),
    .was_open_o(hold_was_open),
    .ev_flag_o (hold_ev_flag),
    .ev_abort_o(hold_ev_abort),
    .any_ev_o  (hold_any_ev)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s5_q.valid <= 1'b0;
    end else begin
      s5_q.valid <= s4b_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_q.tok <= s4b_q.tok;
    s5_q.op <= s4b_q.op;
    s5_q.chan <= s4b_q.chan;
    s5_ctx <= '{k: s4b_k, l: l_next, p: s4b_p_merged};
    s5_cfg <= s4b_cfg;
    s5_rp <= s4b_rp;
    s5_commit <= hold_commit;
    s5_commit_n <= hold_commit_n;
    s5_was_open <= hold_was_open;
    s5_ev_flag <= hold_ev_flag;
    s5_ev_abort <= hold_ev_abort;
    s5_any_ev <= hold_any_ev;
    s5_went_stopped <= (l_cur.state != RxStopped) && (l_next.state == RxStopped);
  end

  ////// R5: frame (group P) //////
  rx_p_t p_cur, p_next;
  logic fr_data_wr, fr_stat_wr, fr_lost, fr_svc;
  logic [PoolAddrW-1:0] fr_data_addr, fr_stat_addr;
  logic [31:0] fr_data, fr_stat;
  logic [3:0] fr_data_be;

  assign p_cur = hit(s6_q.valid, s6_q.chan, s5_q.chan) ? s6_ctx.p : s5_ctx.p;

  mdh_rx_frame u_frame (
    .tok_i      (s5_q.tok),
    .tok_op_i   (s5_q.op),
    .cfg_i      (s5_cfg),
    .rp_i       (s5_rp),
    .p_i        (p_cur),
    .commit_i   (s5_commit),
    .commit_n_i (s5_commit_n),
    .was_open_i (s5_was_open),
    .ev_flag_i  (s5_ev_flag),
    .ev_abort_i (s5_ev_abort),
    .any_ev_i   (s5_any_ev),
    .p_o        (p_next),
    .data_wr_o  (fr_data_wr),
    .data_addr_o(fr_data_addr),
    .data_o     (fr_data),
    .data_be_o  (fr_data_be),
    .stat_wr_o  (fr_stat_wr),
    .stat_addr_o(fr_stat_addr),
    .stat_o     (fr_stat),
    .lost_o     (fr_lost),
    .svc_o      (fr_svc)
  );

  logic s6_data_wr, s6_stat_wr, s6_lost, s6_svc;
  logic [PoolAddrW-1:0] s6_data_addr, s6_stat_addr;
  logic [31:0] s6_data, s6_stat;
  logic [3:0] s6_data_be;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s6_q.valid <= 1'b0;
      s6_data_wr <= 1'b0;
      s6_stat_wr <= 1'b0;
      s6_lost <= 1'b0;
      s6_svc <= 1'b0;
    end else begin
      s6_q.valid <= s5_q.valid;
      s6_data_wr <= s5_q.valid && fr_data_wr;
      s6_stat_wr <= s5_q.valid && fr_stat_wr;
      s6_lost <= s5_q.valid && fr_lost;
      // A channel that has just stopped asks too, so the DMA can finish a stop.
      s6_svc <= s5_q.valid && (fr_svc || s5_went_stopped);
    end
  end

  always_ff @(posedge clk_i) begin
    s6_q.tok <= s5_q.tok;
    s6_q.op <= s5_q.op;
    s6_q.chan <= s5_q.chan;
    s6_ctx <= '{k: s5_ctx.k, l: s5_ctx.l, p: p_next};
    s6_data_addr <= fr_data_addr;
    s6_data <= fr_data;
    s6_data_be <= fr_data_be;
    s6_stat_addr <= fr_stat_addr;
    s6_stat <= fr_stat;
  end

  ////// R6: write back //////
  localparam rx_ctx_t CtxReset = '{
      k: '{ones: 3'd0},
      l: '{state: RxStopped, hold: '0, hold_n: '0, stop_req: 1'b0},
      p: '{
          octet: '0,
          octet_n: '0,
          crc: '1,
          len: '0,
          ovr: 1'b0,
          lv: 1'b0,
          wp_lap: 1'b0,
          wp: '0
      }
  };

  assign ctx_wr_en   = !init_q || s6_q.valid;
  assign ctx_wr_addr = init_q ? s6_q.chan : sweep_q;
  assign ctx_wr_data = init_q ? s6_ctx : CtxReset;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_q.valid <= 1'b0;
    end else begin
      w_q.valid <= s6_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    w_q.tok <= s6_q.tok;
    w_q.op <= s6_q.op;
    w_q.chan <= s6_q.chan;
    w_ctx <= s6_ctx;
  end

  // The mirror is written after the pool writes are queued; the pool port gives
  // the DMA a cycle only when this queue is empty, so it never reads ahead of them.
  assign wp_mirror.wr_en   = !init_q || s6_q.valid;
  assign wp_mirror.wr_chan = init_q ? s6_q.chan : sweep_q;
  rx_wp_mirror_t wp_mirror_entry;
  always_comb begin
    wp_mirror_entry.stopped = !init_q || (s6_ctx.l.state == RxStopped);
    wp_mirror_entry.wp = init_q ? s6_ctx.p.wp[RegionWordW+1:2] : '0;
    wp_mirror_entry.lap = init_q && s6_ctx.p.wp_lap;
  end
  assign wp_mirror.wr_data = wp_mirror_entry;

  mdh_rx_poolq #(
    .Depth(QueueDepth)
  ) u_poolq (
    .clk_i,
    .rst_ni,
    .wr0_i  (s6_data_wr),
    .addr0_i(s6_data_addr),
    .data0_i(s6_data),
    .be0_i  (s6_data_be),
    .wr1_i  (s6_stat_wr),
    .addr1_i(s6_stat_addr),
    .data1_i(s6_stat),
    .count_o(q_count),
    .pool
  );

  assign svc.req_valid = s6_svc;
  assign svc.req_chan  = s6_q.chan;

  ////// Token completions and events //////
  logic tok_fifo_valid, ev_fifo_full, ev_fifo_valid;
  logic [1:0] tok_fifo_count;
  logic [2:0] ev_fifo_count;
  cmd_t tok_fifo_data, tok_done_entry;

  assign tok_done_entry = '{op: s6_q.op, dir: 1'b0, chan: s6_q.chan};
  event_t lost_ev, ev_fifo_data;

  mdh_fifo #(
    .Width($bits(cmd_t)),
    .Depth(2)
  ) u_tok_fifo (
    .clk_i,
    .rst_ni,
    .push_i (s6_q.valid && s6_q.tok),
    .data_i (tok_done_entry),
    .full_o (tok_fifo_full),
    .pop_i  (tok_done.ready),
    .valid_o(tok_fifo_valid),
    .data_o (tok_fifo_data),
    .count_o(tok_fifo_count)
  );
  assign tok_done.valid = tok_fifo_valid;
  assign tok_done.data  = tok_fifo_data;

  always_comb begin
    lost_ev = '0;
    lost_ev.ev_type = EvLost;
    lost_ev.dir = 1'b0;
    lost_ev.chan = RegChanW'(s6_q.chan);
  end

  mdh_fifo #(
    .Width($bits(event_t)),
    .Depth(4)
  ) u_ev_fifo (
    .clk_i,
    .rst_ni,
    .push_i (s6_lost),
    .data_i (lost_ev),
    .full_o (ev_fifo_full),
    .pop_i  (ev.ready),
    .valid_o(ev_fifo_valid),
    .data_o (ev_fifo_data),
    .count_o(ev_fifo_count)
  );
  assign ev.valid  = ev_fifo_valid;
  assign ev.data   = ev_fifo_data;

  // Holding R0 back would stall every highway: a LOST event with no room is
  // dropped and counted in EQ_LOST instead.
  assign ev_lost_o = s6_lost && ev_fifo_full;

  // Unused: the aligned flag (the highway already replaced unaligned bytes by 0xFF).
  logic unused;
  assign unused = &{1'b0, tok_fifo_count, ev_fifo_count, s2_cmd.dir, w_q.tok, w_q.op};
endmodule
