// Transmit engine: one time-shared pipeline T0..T9, one output byte per
// highway request, for all channels (doc: Transmit engine).
module mdh_tx_engine
  import mdh_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               enable_i,
         mdh_hwy_tx_if.eng   hwy,
         mdh_map_if.eng      map,
         mdh_regbus_if.dev   cfg,
         mdh_stream_if.snk   tok,
         mdh_stream_if.src   tok_done,
         mdh_poolrd_if.src   pool,
         mdh_mirror_if.peer  wp_mirror,
         mdh_mirror_if.owner rp_mirror,
         mdh_svc_if.eng      svc,
         mdh_stream_if.src   ev,
  output logic               ev_lost_o,   // an UNDERRUN event found its FIFO full
  output logic               init_done_o
);
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned HoldDepth = 4;
  localparam int unsigned InFlight = 7;  // T3..T9
  localparam int unsigned SizeW = RegionWordW + 1;

  // One item per request (or token) travels T2..T9.
  typedef struct packed {
    logic             valid;
    logic             tok;
    cmd_op_e          op;
    logic             ctx;      // uses a channel context (mapped and enabled, or a token)
    logic [ChanW-1:0] chan;
    logic [HwyW-1:0]  hwy;
    logic [7:0]       mask;
    logic [3:0]       need;     // popcount of mask
    logic             line_ok;
    logic             fill;     // request of a lane that is down: no byte to the highway
  } item_t;

  ////// Reset sweep //////
  logic init_q;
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

  ////// T0: issue; T1: map access //////
  logic s0_valid, s0_tok, s0_fs, s0_ok, s1_valid, s1_tok, s1_ok, s2_valid, s2_tok, s2_ok;
  logic s0_fill, s1_fill, s2_fill;
  cmd_t s0_cmd, s1_cmd, s2_cmd;
  logic [HwyW-1:0] s0_hwy, s1_hwy, s2_hwy;
  logic [SlotW-1:0] s0_slot;
  logic [$clog2(HoldDepth+1)-1:0] hold_count;
  logic credit, tok_busy, tok_fifo_full;
  item_t s3_q, s4_q, s5_q, s6_q, s7_q, s8_q, s9_q;

  assign credit = (32'(hold_count) + 32'(s0_valid) + 32'(s1_valid) + 32'(s2_valid))
      < (HoldDepth - 1);
  assign tok_busy = (s0_valid && s0_tok) || (s1_valid && s1_tok) || (s2_valid && s2_tok)
      || (s3_q.valid && s3_q.tok)
      || (s4_q.valid && s4_q.tok) || (s5_q.valid && s5_q.tok) || (s6_q.valid && s6_q.tok)
      || (s7_q.valid && s7_q.tok) || (s8_q.valid && s8_q.tok) || (s9_q.valid && s9_q.tok)
      || (hold_count != '0);

  mdh_tx_issue u_issue (
    .clk_i,
    .rst_ni,
    .credit_i     (credit),
    .tok_ok_i     (!tok_busy && !tok_fifo_full && init_q),
    .hwy,
    .tok,
    .valid_o      (s0_valid),
    .is_tok_o     (s0_tok),
    .tok_o        (s0_cmd),
    .hwy_o        (s0_hwy),
    .slot_o       (s0_slot),
    .frame_start_o(s0_fs),
    .line_ok_o    (s0_ok),
    .fill_o       (s0_fill)
  );

  assign map.req_valid = s0_valid && !s0_tok;
  assign map.req_hwy = s0_hwy;
  assign map.req_slot = s0_slot;
  assign map.req_frame_start = s0_fs;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) {s2_valid, s1_valid} <= 2'b00;
    else {s2_valid, s1_valid} <= {s1_valid, s0_valid};
  end
  always_ff @(posedge clk_i) begin
    s1_tok  <= s0_tok;
    s1_cmd  <= s0_cmd;
    s1_hwy  <= s0_hwy;
    s1_ok   <= s0_ok;
    s1_fill <= s0_fill;
    s2_tok  <= s1_tok;
    s2_cmd  <= s1_cmd;
    s2_hwy  <= s1_hwy;
    s2_ok   <= s1_ok;
    s2_fill <= s1_fill;
  end

  ////// T2: map entry into the hold buffer; same-channel interlock //////
  item_t arrive, head;
  map_entry_t entry;
  logic hold_valid, hold_full, conflict, pop;

  assign entry = map.rsp_entry;
  always_comb begin
    arrive = '0;
    arrive.valid = s2_valid;
    arrive.tok = s2_tok;
    arrive.op = s2_cmd.op;
    arrive.hwy = s2_hwy;
    arrive.line_ok = s2_ok;
    arrive.fill = !s2_tok && s2_fill;
    arrive.mask = s2_tok ? 8'h00 : entry.mask;
    arrive.need = 4'($countones(entry.mask));
    arrive.chan = s2_tok ? s2_cmd.chan : entry.chan;
    arrive.ctx = s2_tok || (entry.en && entry.mask != '0 && init_q);
  end

  mdh_fifo #(
    .Width($bits(item_t)),
    .Depth(HoldDepth)
  ) u_hold (
    .clk_i,
    .rst_ni,
    .push_i (s2_valid),
    .data_i (arrive),
    .full_o (hold_full),
    .pop_i  (pop),
    .valid_o(hold_valid),
    .data_o (head),
    .count_o(hold_count)
  );

  // A channel in T3..T9 is read again only after its write-back: the head waits
  // behind a token or its own highway's request; a request of another highway
  // (a channel on several highways, a map violation) sends it on as unmapped, so
  // no map content holds the other highways' requests.
  item_t [InFlight-1:0] in_flight;
  logic meet, foreign, head_ctx;
  assign in_flight = {s9_q, s8_q, s7_q, s6_q, s5_q, s4_q, s3_q};
  always_comb begin
    meet = 1'b0;
    foreign = 1'b0;
    for (int i = 0; i < int'(InFlight); i++) begin
      if (in_flight[i].valid && in_flight[i].ctx && head.ctx && in_flight[i].chan == head.chan)
      begin
        meet = 1'b1;
        if (!in_flight[i].tok && !head.tok && in_flight[i].hwy != head.hwy) foreign = 1'b1;
      end
    end
  end
  assign conflict = meet && !foreign;
  assign pop = hold_valid && !conflict;
  assign head_ctx = head.ctx && !foreign;

  logic rd_ctx;
  assign rd_ctx = pop && head_ctx;

  tx_ctx_t ctx_rd_data, ctx_wr_data;
  logic ctx_wr_en;
  logic [ChanW-1:0] ctx_wr_addr;
  logic [63:0] cfg_raw;
  tx_wp_mirror_t wp_rd;

  mdh_ram_2p #(
    .Depth(C),
    .Width($bits(tx_ctx_t))
  ) u_ctx_ram (
    .clk_i,
    .rd_en_i  (rd_ctx),
    .rd_addr_i(head.chan),
    .rd_data_o(ctx_rd_data),
    .wr_en_i  (ctx_wr_en),
    .wr_addr_i(ctx_wr_addr),
    .wr_data_i(ctx_wr_data),
    .wr_mask_i('1)
  );

  mdh_chan_cfg #(
    .Word0Mask(TxCfgMask),
    .Word1Mask(PoolMask)
  ) u_cfg (
    .clk_i,
    .rst_ni,
    .init_i     (!init_q),
    .init_addr_i(sweep_q),
    .rd_en_i    (rd_ctx),
    .rd_addr_i  (head.chan),
    .rd_data_o  (cfg_raw),
    .bus        (cfg)
  );

  assign wp_mirror.rd_en = rd_ctx;
  assign wp_mirror.rd_chan = head.chan;
  assign wp_rd = wp_mirror.rd_data;

  ////// T3..T6: registered reads, pool read //////
  tx_ctx_t s4_ctx, s5_ctx, s6_ctx, s7_ctx;
  tx_cfg_t s4_cfg, s5_cfg, s6_cfg, s7_cfg;
  tx_wp_mirror_t s4_wp, s5_wp, s6_wp, s7_wp;
  logic [31:0] s7_word;
  logic s7_tag;
  tx_pre_t s6_pre, s7_pre;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_q.valid <= 1'b0;
      s4_q.valid <= 1'b0;
      s5_q.valid <= 1'b0;
      s6_q.valid <= 1'b0;
      s7_q.valid <= 1'b0;
    end else begin
      s3_q.valid <= pop;
      s4_q.valid <= s3_q.valid;
      s5_q.valid <= s4_q.valid;
      s6_q.valid <= s5_q.valid;
      s7_q.valid <= s6_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      s3_q[$bits(item_t)-2:0] <= head[$bits(item_t)-2:0];
      s3_q.ctx <= head_ctx;
    end
    s4_q[$bits(item_t)-2:0] <= s3_q[$bits(item_t)-2:0];
    s5_q[$bits(item_t)-2:0] <= s4_q[$bits(item_t)-2:0];
    s6_q[$bits(item_t)-2:0] <= s5_q[$bits(item_t)-2:0];
    s7_q[$bits(item_t)-2:0] <= s6_q[$bits(item_t)-2:0];
    s4_ctx <= ctx_rd_data;
    s4_cfg <= tx_cfg_decode(cfg_raw);
    s4_wp <= wp_rd;
    s5_ctx <= s4_ctx;
    s5_cfg <= s4_cfg;
    s5_wp <= s4_wp;
    s6_ctx <= s5_ctx;
    s6_cfg <= s5_cfg;
    s6_wp <= s5_wp;
    s7_ctx <= s6_ctx;
    s7_cfg <= s6_cfg;
    s7_wp <= s6_wp;
    s7_word <= pool.rdata;
    s7_tag <= pool.rtag;
    s7_pre <= s6_pre;
  end

  // T6: what the context alone decides, a stage ahead of the symbol.
  mdh_tx_pre u_pre (
    .cfg_i    (s6_cfg),
    .line_ok_i(s6_q.line_ok),
    .ctx_i    (s6_ctx),
    .wp_i     (s6_wp.wp),
    .pre_o    (s6_pre)
  );

  // T4: the word at rp is read for every request of a channel.
  assign pool.valid = s4_q.valid && s4_q.ctx && !s4_q.tok;
  assign pool.addr = PoolAddrW'({s4_cfg.pool_base, 2'b00}) + PoolAddrW'(s4_ctx.rp[RegionWordW+1:2]);

  ////// T7: symbol //////
  tx_ctx_t sym_ctx;
  logic [9:0] sym;
  logic [3:0] sym_n;
  logic sym_underrun, sym_sent, sym_freed, sym_done;

  mdh_tx_symbol u_symbol (
    .tok_i     (s7_q.tok),
    .tok_op_i  (s7_q.op),
    .cfg_i     (s7_cfg),
    .need_i    (s7_q.ctx ? s7_q.need : 4'd0),
    .line_ok_i (s7_q.line_ok),
    .ctx_i     (s7_ctx),
    .pre_i     (s7_pre),
    .word_i    (s7_word),
    .tag_i     (s7_tag),
    .wp_i      (s7_wp.wp),
    .ctx_o     (sym_ctx),
    .sym_o     (sym),
    .sym_n_o   (sym_n),
    .underrun_o(sym_underrun),
    .sent_o    (sym_sent),
    .freed_o   (sym_freed),
    .done_o    (sym_done)
  );

  tx_ctx_t s8_ctx;
  tx_cfg_t s8_cfg;
  logic [RegionWordW-1:0] s8_wp;
  logic [9:0] s8_sym;
  logic [3:0] s8_sym_n;
  logic s8_underrun, s8_sent, s8_freed, s8_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s8_q.valid <= 1'b0;
      s9_q.valid <= 1'b0;
    end else begin
      s8_q.valid <= s7_q.valid;
      s9_q.valid <= s8_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s8_q[$bits(item_t)-2:0] <= s7_q[$bits(item_t)-2:0];
    s8_ctx <= sym_ctx;
    s8_cfg <= s7_cfg;
    s8_wp <= s7_wp.wp;
    s8_sym <= sym;
    s8_sym_n <= sym_n;
    s8_underrun <= s7_q.ctx && sym_underrun;
    s8_sent <= s7_q.ctx && sym_sent;
    s8_freed <= s7_q.ctx && sym_freed;
    s8_done <= s7_q.ctx && sym_done;
  end

  ////// T8: bit accumulator and output byte //////
  tx_ctx_t emit_ctx;
  logic [7:0] emit_byte;

  always_comb begin
    logic [23:0] acc;
    logic [ 4:0] acc_n;
    logic [ 7:0] bits;
    logic [ 3:0] k;
    emit_ctx = s8_ctx;
    acc = 24'(s8_ctx.acc) | (24'(s8_sym) << s8_ctx.acc_n);
    acc_n = s8_ctx.acc_n + 5'(s8_sym_n);
    bits = acc[7:0];
    emit_byte = 8'hFF;  // unused bits and unmapped slots are ones
    k = '0;
    if (s8_q.ctx && !s8_q.tok) begin
      for (int i = 0; i < 8; i++) begin
        if (s8_q.mask[i]) begin
          emit_byte[i] = bits[k[2:0]];
          k = k + 4'd1;
        end
      end
      acc   = acc >> s8_q.need;
      acc_n = acc_n - 5'(s8_q.need);
    end
    emit_ctx.acc   = acc[16:0];
    emit_ctx.acc_n = acc_n;
  end

  tx_ctx_t s9_ctx;
  tx_cfg_t s9_cfg;
  logic [RegionWordW-1:0] s9_wp;
  logic [7:0] s9_byte;
  logic s9_underrun, s9_sent, s9_freed, s9_done;

  always_ff @(posedge clk_i) begin
    s9_q[$bits(item_t)-2:0] <= s8_q[$bits(item_t)-2:0];
    s9_ctx <= emit_ctx;
    s9_cfg <= s8_cfg;
    s9_wp <= s8_wp;
    s9_byte <= emit_byte;
    s9_underrun <= s8_underrun;
    s9_sent <= s8_sent;
    s9_freed <= s8_freed;
    s9_done <= s8_done;
  end

  ////// T9: write back, byte out, events //////
  localparam tx_ctx_t CtxReset = '{
      state: TxStopped,
      acc: '0,
      acc_n: '0,
      ones: '0,
      crc: '1,
      flags: '0,
      remain: '0,
      hdr_ok: 1'b0,
      fcs_n: '0,
      rp: '0,
      sent: '0,
      stop_req: 1'b0,
      abort_req: 1'b0,
      flag_tail: 1'b0
  };
  logic s9_live;
  tx_rp_mirror_t rp_entry;
  assign s9_live = s9_q.valid && s9_q.ctx;

  assign ctx_wr_en = !init_q || s9_live;
  assign ctx_wr_addr = init_q ? s9_q.chan : sweep_q;
  assign ctx_wr_data = init_q ? s9_ctx : CtxReset;

  always_comb begin
    rp_entry.stopped = !init_q || (s9_ctx.state == TxStopped);
    rp_entry.sent = init_q ? s9_ctx.sent : '0;
    rp_entry.rp = init_q ? s9_ctx.rp : '0;
  end
  assign rp_mirror.wr_en   = !init_q || s9_live;
  assign rp_mirror.wr_chan = init_q ? s9_q.chan : sweep_q;
  assign rp_mirror.wr_data = rp_entry;

  // Every request from a lane gets exactly one byte, in request order per highway;
  // a fill request gets none.
  always_comb begin
    hwy.byte_valid = '0;
    for (int h = 0; h < int'(H); h++) hwy.byte_data[h] = s9_byte;
    if (s9_q.valid && !s9_q.tok && !s9_q.fill) hwy.byte_valid[s9_q.hwy] = 1'b1;
  end

  // Service: a word freed with enough space behind it, a frame sent, a stop.
  logic [SizeW-1:0] s9_free, s9_size;
  logic [4:0] s9_thresh;
  always_comb begin
    logic [SizeW-1:0] used;
    s9_size = SizeW'({s9_cfg.pool_units, 2'b00});
    used = (s9_wp >= s9_ctx.rp[RegionWordW+1:2])
        ? SizeW'(s9_wp) - SizeW'(s9_ctx.rp[RegionWordW+1:2])
        : SizeW'(s9_wp) + s9_size - SizeW'(s9_ctx.rp[RegionWordW+1:2]);
    s9_free = s9_size - used;
    s9_thresh = svc_thresh(s9_cfg.thresh, s9_cfg.pool_units, 1'b0);
  end
  assign svc.req_valid = s9_live && ((s9_freed && s9_free >= SizeW'(s9_thresh)) || s9_sent
                                     || s9_done);
  assign svc.req_chan = s9_q.chan;

  ////// Token completions and events //////
  // Every token is answered once it has passed; what a stop or an abort
  // then takes (the pool to drain, the abort on the line) shows in the rp mirror's
  // stopped bit, which the DMA waits for.
  cmd_t done_entry, tok_fifo_data;
  logic tok_fifo_valid;
  logic [1:0] tok_fifo_count;
  assign done_entry = '{op: s9_q.op, dir: 1'b1, chan: s9_q.chan};

  mdh_fifo #(
    .Width($bits(cmd_t)),
    .Depth(2)
  ) u_tok_fifo (
    .clk_i,
    .rst_ni,
    .push_i (s9_q.valid && s9_q.tok),
    .data_i (done_entry),
    .full_o (tok_fifo_full),
    .pop_i  (tok_done.ready),
    .valid_o(tok_fifo_valid),
    .data_o (tok_fifo_data),
    .count_o(tok_fifo_count)
  );
  assign tok_done.valid = tok_fifo_valid;
  assign tok_done.data  = tok_fifo_data;

  event_t ur_ev, ev_data;
  logic ev_valid, ev_full;
  logic [2:0] ev_count;
  always_comb begin
    ur_ev = '0;
    ur_ev.ev_type = EvUnderrun;
    ur_ev.dir = 1'b1;
    ur_ev.chan = RegChanW'(s9_q.chan);
    ur_ev.info = 16'(s9_ctx.sent - 8'd1);
  end
  // T9 cannot wait: an UNDERRUN event with no room is dropped and counted in EQ_LOST.
  assign ev_lost_o = s9_q.valid && s9_underrun && ev_full;

  mdh_fifo #(
    .Width($bits(event_t)),
    .Depth(4)
  ) u_ev_fifo (
    .clk_i,
    .rst_ni,
    .push_i (s9_q.valid && s9_underrun),
    .data_i (ur_ev),
    .full_o (ev_full),
    .pop_i  (ev.ready),
    .valid_o(ev_valid),
    .data_o (ev_data),
    .count_o(ev_count)
  );
  assign ev.valid = ev_valid;
  assign ev.data  = ev_data;

  logic unused;
  assign unused = &{1'b0, enable_i, ev_count, tok_fifo_count, pool.rvalid, hwy.byte_ready,
                    s8_cfg.fcs32, s9_ctx.abort_req, hold_full, s2_cmd.dir, s9_cfg.fcs32,
                    s9_cfg.idle_ones, s9_cfg.min_flags, s9_cfg.pool_base, s9_q.mask,
                    s9_q.need, s9_q.line_ok, head.valid};
endmodule
