// Wishbone B4 pipelined master of the DMA (doc/architecture.rst, mdh_wbm): a
// 4-deep work queue and an 8-deep fenced queue (status and event writes) with
// sequence tags, up to 4 transactions outstanding, in-order responses, ERR per
// beat, and the bus abort after an ERR that is followed by silence.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_wbm
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
         mdh_wbm_if.wbm           dma,
         mdh_fence_if.snk         ev_wr,
         mdh_poolrd_if.src        rx_pool,
  output logic                    wbm_cyc_o,
  output logic                    wbm_stb_o,
  output logic                    wbm_we_o,
  output logic             [31:0] wbm_adr_o,
  output logic             [31:0] wbm_dat_o,
  output logic             [ 3:0] wbm_sel_o,
  input  logic             [31:0] wbm_dat_i,
  input  logic                    wbm_ack_i,
  input  logic                    wbm_err_i,
  input  logic                    wbm_stall_i
);
  localparam int unsigned WkDepth = 4;
  localparam int unsigned FenDepth = 8;
  localparam int unsigned OtDepth = 4;

  ////// Work and fenced queues //////
  wk_entry_t wkq_q[WkDepth];
  logic [1:0] wk_rd_q, wk_wr_q;
  logic [2:0] wk_cnt_q;
  fen_entry_t fenq_q[FenDepth];
  logic [2:0] fen_rd_q, fen_wr_q;
  logic [3:0] fen_cnt_q;
  logic [SeqW-1:0] wk_alloc_q, wk_cpl_q, fen_alloc_q, fen_cpl_q;
  logic wk_pop, fen_pop, fen_push, ev_push;
  fen_entry_t fen_in, ev_entry;
  wk_entry_t  wk_head;
  fen_entry_t fen_head;

  assign wk_head = wkq_q[wk_rd_q];
  assign fen_head = fenq_q[fen_rd_q];

  assign ev_entry = '{
          from_ev: 1'b1,
          dir: 1'b0,
          chan: '0,
          addr: ev_wr.addr[31:2],
          sel: 4'hF,
          data: ev_wr.data,
          dep_valid: ev_wr.dep_valid,
          dep_tag: ev_wr.dep_tag
      };
  // The DMA's status write has priority; it has checked fen_free before.
  logic unused_ev_lsb;
  assign unused_ev_lsb = ^ev_wr.addr[1:0];  // event entries are word aligned
  assign ev_wr.ready = !dma.fen_valid && (fen_cnt_q != 4'(FenDepth));
  assign ev_push = ev_wr.valid && ev_wr.ready;
  assign fen_push = dma.fen_valid || ev_push;
  assign fen_in = dma.fen_valid ? dma.fen : ev_entry;

  assign dma.wk_tag = {1'b0, wk_alloc_q};
  assign dma.fen_tag = {1'b1, fen_alloc_q};
  assign dma.fen_free = 4'(FenDepth) - fen_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wk_rd_q     <= '0;
      wk_wr_q     <= '0;
      wk_cnt_q    <= '0;
      fen_rd_q    <= '0;
      fen_wr_q    <= '0;
      fen_cnt_q   <= '0;
      wk_alloc_q  <= '0;
      fen_alloc_q <= '0;
    end else begin
      if (dma.wk_valid) begin
        wk_wr_q    <= wk_wr_q + 2'd1;
        wk_alloc_q <= wk_alloc_q + SeqW'(1);
      end
      if (wk_pop) begin
        wk_rd_q <= wk_rd_q + 2'd1;
      end
      wk_cnt_q <= wk_cnt_q + 3'(dma.wk_valid) - 3'(wk_pop);
      if (fen_push) begin
        fen_wr_q    <= fen_wr_q + 3'd1;
        fen_alloc_q <= fen_alloc_q + SeqW'(1);
      end
      if (fen_pop) begin
        fen_rd_q <= fen_rd_q + 3'd1;
      end
      fen_cnt_q <= fen_cnt_q + 4'(fen_push) - 4'(fen_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma.wk_valid) begin
      wkq_q[wk_wr_q] <= dma.wk;
    end
    if (fen_push) begin
      fenq_q[fen_wr_q] <= fen_in;
    end
  end

  // A tag is pending while it lies in [completed, allocated) of its space; a
  // tag outside that window has completed (an old one can only look pending
  // for a few completions, never the other way round).
  function automatic logic tag_pending(logic [TagW-1:0] tag, logic [SeqW-1:0] wk_alloc,
                                       logic [SeqW-1:0] wk_cpl, logic [SeqW-1:0] fen_alloc,
                                       logic [SeqW-1:0] fen_cpl);
    logic [SeqW-1:0] seq;
    seq = tag[SeqW-1:0];
    if (tag[TagW-1]) begin
      return (seq - fen_cpl) < (fen_alloc - fen_cpl);
    end
    return (seq - wk_cpl) < (wk_alloc - wk_cpl);
  endfunction

  ////// Outstanding table, issue and bus state //////
  wbm_slot_t ot_q[OtDepth];
  logic [1:0] ot_head_q, ot_tail_q;
  logic [2:0] ot_cnt_q;
  logic [6:0] out_beats_q;  // accepted beats without a response
  logic cand_fen, beat_acc, abort, hold;
  logic stb, stb_we;
  logic [31:2] stb_adr;
  logic [ 3:0] stb_sel;
  logic [31:0] stb_dat;
  logic [1:0] stb_slot, iss_slot;
  logic start, re_start, re_valid;
  logic [1:0] re_slot;
  wbm_slot_t start_slot;
  logic upd, upd_first, upd_end, upd_cancel, upd_word, upd_status;
  logic [1:0] upd_slot;
  logic [31:0] upd_st_word;

  logic fen_dep_fail;  // the fenced head is an event whose fence failed
  logic drained;  // no beat outstanding after this clock, and no ERR in the cycle

  // Fenced head first once its tag has completed; otherwise the work head.
  assign cand_fen = (fen_cnt_q != '0) && !(fen_head.dep_valid && tag_pending(
      fen_head.dep_tag, wk_alloc_q, wk_cpl_q, fen_alloc_q, fen_cpl_q
  ));

  mdh_wbm_issue u_issue (
    .clk_i,
    .rst_ni,
    .re_valid_i    (re_valid),
    .re_slot_i     (re_slot),
    .re_i          (ot_q[re_slot]),
    .fen_valid_i   (cand_fen),
    .fen_i         (fen_head),
    .wk_valid_i    (wk_cnt_q != '0),
    .wk_i          (wk_head),
    .err_bits_i    (dma.err_bits),
    .fen_dep_fail_i(fen_dep_fail),
    .wk_pop_o      (wk_pop),
    .fen_pop_o     (fen_pop),
    .full_i        (ot_cnt_q == 3'(OtDepth)),
    .tail_i        (ot_tail_q),
    .out_i         (out_beats_q != '0),
    .drained_i     (drained),
    .failed_i      (ot_q[iss_slot].failed),
    .abort_i       (abort),
    .hold_i        (hold),
    .start_o       (start),
    .slot_o        (start_slot),
    .re_start_o    (re_start),
    .iss_slot_o    (iss_slot),
    .upd_o         (upd),
    .upd_slot_o    (upd_slot),
    .upd_first_o   (upd_first),
    .upd_end_o     (upd_end),
    .upd_cancel_o  (upd_cancel),
    .upd_word_o    (upd_word),
    .upd_status_o  (upd_status),
    .status_o      (upd_st_word),
    .rx_pool       (rx_pool),
    .stall_i       (wbm_stall_i),
    .stb_o         (stb),
    .we_o          (stb_we),
    .adr_o         (stb_adr),
    .sel_o         (stb_sel),
    .dat_o         (stb_dat),
    .stb_slot_o    (stb_slot)
  );

  assign beat_acc = stb && !wbm_stall_i;

  // Slots by age: in_tab[i] while physical slot i is in the table; pend[i] while
  // a beat of slot i is offered; unans[i] while slot i has an accepted beat
  // without an answer (before this clock).
  logic [OtDepth-1:0] in_tab, pend, unans;
  logic [1:0] pos[OtDepth];
  always_comb begin
    for (int i = 0; i < OtDepth; i++) begin
      pos[i]    = 2'(i) - ot_head_q;
      in_tab[i] = 3'(pos[i]) < ot_cnt_q;
      pend[i]   = stb && (stb_slot == 2'(i));
      unans[i]  = in_tab[i] && (ot_q[i].acc != ot_q[i].ack);
    end
  end

  // The oldest slot waiting to be issued again.
  always_comb begin
    re_slot  = ot_head_q;
    re_valid = 1'b0;
    for (int p = OtDepth - 1; p >= 0; p--) begin
      if ((3'(p) < ot_cnt_q) && ot_q[(ot_head_q+2'(p))].reiss) begin
        re_slot  = ot_head_q + 2'(p);
        re_valid = 1'b1;
      end
    end
  end

  ////// Responses //////
  logic rsp;
  logic [1:0] rsp_slot, old_slot;
  logic rsp_hit, old_hit, rsp_acc_now, rsp_last;
  // Slot copies for the response and retire paths; each uses the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wbm_slot_t rsp_ot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RegionWordW-1:0] idx_hdr, idx_dat, idx_nxt;

  // Answers while CYC is low belong to an abandoned cycle.
  assign rsp = (wbm_ack_i || wbm_err_i) && wbm_cyc_o;

  // In order: the oldest slot with a beat accepted and not yet answered, else
  // the beat accepted in this clock (a slave may answer it in the same clock).
  // Only the hit depends on STALL; the slot comes from registers.
  always_comb begin
    old_slot = ot_head_q;
    old_hit  = 1'b0;
    for (int p = OtDepth - 1; p >= 0; p--) begin
      if (unans[(ot_head_q+2'(p))]) begin
        old_slot = ot_head_q + 2'(p);
        old_hit  = 1'b1;
      end
    end
  end

  assign rsp_slot = old_hit ? old_slot : stb_slot;
  assign rsp_hit = old_hit || beat_acc;

  assign rsp_ot = ot_q[rsp_slot];
  // The answer ends its burst: no beat of the slot left to offer or to answer.
  assign rsp_acc_now = beat_acc && pend[rsp_slot];
  assign rsp_last = rsp_ot.issue_done && !(pend[rsp_slot] && !beat_acc) &&
      (rsp_ot.ack + BeatW'(1) == rsp_ot.acc + BeatW'(rsp_acc_now));

  function automatic logic [RegionWordW-1:0] idx_inc(logic [RegionWordW-1:0] idx,
                                                     logic [RegionW-1:0] size);
    return (RegionW'(idx) + RegionW'(1) == size) ? '0 : idx + RegionWordW'(1);
  endfunction

  assign idx_hdr = rsp_ot.pool_idx;
  assign idx_dat = rsp_ot.hdr_pend ? idx_inc(idx_hdr, rsp_ot.pool_size) : idx_hdr;
  assign idx_nxt = idx_inc(idx_dat, rsp_ot.pool_size);

  ////// Bus timeout after an ERR, and the abort //////
  // After an ERR the other answers are collected with CYC high. If none comes
  // for BUS_TIMEOUT clocks while beats are outstanding, the cycle ends: CYC low
  // two clocks, every outstanding beat abandoned. Then the slots older than the
  // oldest unanswered one (rsp_slot) are complete; rsp_slot fails if it got ERR
  // or some of its answers (a slave that stopped mid-burst); it and every
  // younger slot with a beat, or not yet ended, is issued again from its first
  // beat, in table order.
  logic to_arm_q, hold_q, ab_fail, ab_newfail;
  logic [15:0] to_cnt_q;
  logic [6:0] out_next;
  logic [OtDepth-1:0] ab_reset;

  assign out_next = out_beats_q + 7'(beat_acc) - 7'(rsp);
  // to_cnt_q counts the silent clocks before this one: this is the BUS_TIMEOUT-th.
  assign abort = to_arm_q && (dma.bus_timeout != '0) && (to_cnt_q >= dma.bus_timeout - 16'd1) &&
      !rsp && (out_beats_q != '0);
  assign hold = hold_q;  // the issuer loads again one clock later: CYC is low two clocks
  // Nothing outstanding (CYC low unless a beat is offered), or the last answer is an ACK now
  // in a cycle without ERR: a beat loaded now is the oldest unanswered one of its cycle.
  assign drained = (out_beats_q == '0) || ((out_beats_q == 7'd1) && wbm_ack_i && !to_arm_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      to_arm_q <= 1'b0;
      to_cnt_q <= '0;
      hold_q   <= 1'b0;
    end else begin
      // Armed from an ERR until the cycle ends; counts silent clocks with beats outstanding.
      to_arm_q <= !abort && wbm_cyc_o && (to_arm_q || (rsp && wbm_err_i));
      to_cnt_q <= (abort || rsp || !to_arm_q || (out_beats_q == '0)) ? '0 :
          to_cnt_q + 16'(to_cnt_q != '1);
      hold_q <= abort;
    end
  end

  assign ab_fail = rsp_hit && (rsp_ot.failed || (rsp_ot.ack != '0));
  assign ab_newfail = abort && rsp_hit && !rsp_ot.failed && (rsp_ot.ack != '0);

  always_comb begin
    for (int i = 0; i < OtDepth; i++) begin
      // A younger slot that ended without a beat (cancelled, a skip pass) is complete.
      if (2'(i) == rsp_slot) begin
        ab_reset[i] = rsp_hit && !ab_fail;
      end else begin
        ab_reset[i] = in_tab[i] && (pos[i] > pos[rsp_slot]) &&
            !(ot_q[i].issue_done && (ot_q[i].acc == '0) && !pend[i]);
      end
    end
  end

  ////// Results to the DMA //////
  logic txb_push;
  assign txb_push = rsp && wbm_ack_i && rsp_hit && (rsp_ot.kind == WkTxData) && !rsp_ot.fenced
      && !rsp_ot.failed;
  assign dma.txb_dat_valid = txb_push;
  assign dma.txb_hdr_valid = txb_push && rsp_ot.hdr_pend;
  assign dma.txb_hdr = '{
          chan: rsp_ot.chan,
          addr: PoolAddrW'(rsp_ot.pool_base + PoolAddrW'(idx_hdr)),
          next_idx: idx_inc(idx_hdr, rsp_ot.pool_size),
          tag: 1'b1,
          data: 32'(rsp_ot.hdr_len)
      };
  assign dma.txb_dat = '{
          chan: rsp_ot.chan,
          addr: PoolAddrW'(rsp_ot.pool_base + PoolAddrW'(idx_dat)),
          next_idx: idx_nxt,
          tag: 1'b0,
          data: wbm_dat_i
      };

  assign dma.desc_valid = rsp && wbm_ack_i && rsp_hit && (rsp_ot.kind == WkDesc) && !rsp_ot.fenced;
  assign dma.desc_svc = rsp_ot.svc;
  assign dma.desc_idx = !rsp_ot.ack[0];  // word 1 first
  assign dma.desc_data = wbm_dat_i;

  // An ERR, or an abort that fails a slot without one, sets the error bit.
  logic slot_fails;
  assign slot_fails = (rsp && wbm_err_i && rsp_hit) || ab_newfail;
  assign dma.err_set = slot_fails && !rsp_ot.from_ev;
  assign dma.err_set_dir = rsp_ot.dir;
  assign dma.err_set_chan = rsp_ot.chan;

  ////// Retire //////
  logic ferr_full, retire;
  /* verilator lint_off UNUSEDSIGNAL */
  wbm_slot_t head_ot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] ferr_cnt_q, ferr_rd_q, ferr_wr_q;
  logic ferr_dir_q[4];
  logic [ChanW-1:0] ferr_chan_q[4];
  logic ferr_push, ferr_pop;

  assign head_ot = ot_q[ot_head_q];
  assign ferr_full = ferr_cnt_q == 2'd3;
  // The counters hold the beats accepted and answered before this clock, so a
  // beat still offered (or taken now) keeps the slot; it retires a clock later.
  assign retire = (ot_cnt_q != '0) && head_ot.issue_done && (head_ot.acc == head_ot.ack) &&
      !pend[ot_head_q] && !(head_ot.fenced && !head_ot.from_ev && head_ot.failed && ferr_full);

  assign dma.done_valid = retire && !head_ot.fenced;
  assign dma.done = '{
          svc: head_ot.svc,
          failed: head_ot.failed,
          cancelled: head_ot.cancelled,
          beats: head_ot.ack,
          words: head_ot.words,
          st_found: head_ot.st_found,
          st_word: head_ot.st_word
      };
  // Transmit words are committed by the last response of their burst (or at
  // retire after a cancel) and discarded when their burst fails, which finds
  // only the failing burst's words open.
  assign dma.txb_commit = (txb_push && rsp_last) ||
      (retire && !head_ot.fenced && (head_ot.kind == WkTxData));
  assign dma.txb_discard = slot_fails && !rsp_ot.fenced && (rsp_ot.kind == WkTxData);
  assign dma.txb_unres = (retire && !head_ot.fenced && (head_ot.kind == WkTxData)) ?
      head_ot.planned - head_ot.pushed : '0;

  assign ev_wr.done_valid = retire && head_ot.fenced && head_ot.from_ev;
  assign ev_wr.done_err = head_ot.failed || head_ot.cancelled;

  // DMA fenced writes that got ERR, for BUS_ERR(kind 2).
  assign ferr_push = retire && head_ot.fenced && !head_ot.from_ev && head_ot.failed;
  assign ferr_pop = dma.ferr_valid && dma.ferr_ready;
  assign dma.ferr_valid = ferr_cnt_q != '0;
  assign dma.ferr_dir = ferr_dir_q[ferr_rd_q];
  assign dma.ferr_chan = ferr_chan_q[ferr_rd_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ferr_cnt_q <= '0;
      ferr_rd_q  <= '0;
      ferr_wr_q  <= '0;
    end else begin
      if (ferr_push) begin
        ferr_wr_q <= ferr_wr_q + 2'd1;
      end
      if (ferr_pop) begin
        ferr_rd_q <= ferr_rd_q + 2'd1;
      end
      ferr_cnt_q <= ferr_cnt_q + 2'(ferr_push) - 2'(ferr_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ferr_push) begin
      ferr_dir_q[ferr_wr_q]  <= head_ot.dir;
      ferr_chan_q[ferr_wr_q] <= head_ot.chan;
    end
  end

  // Tags whose transaction failed or was cancelled, per space, written at retire
  // (tags complete in order); an event fenced on one of them is not written.
  logic [1:0][(2**SeqW)-1:0] tag_fail_q;
  logic [SeqW-1:0] cpl_seq;

  assign cpl_seq = head_ot.fenced ? fen_cpl_q : wk_cpl_q;
  assign fen_dep_fail = fen_head.from_ev && fen_head.dep_valid &&
      tag_fail_q[fen_head.dep_tag[TagW-1]][fen_head.dep_tag[SeqW-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_fail_q <= '0;
    end else if (retire) begin
      tag_fail_q[head_ot.fenced][cpl_seq] <= head_ot.failed || head_ot.cancelled;
    end
  end

  ////// Table and counters //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ot_head_q   <= '0;
      ot_tail_q   <= '0;
      ot_cnt_q    <= '0;
      out_beats_q <= '0;
      wk_cpl_q    <= '0;
      fen_cpl_q   <= '0;
    end else begin
      if (start) begin
        ot_tail_q <= ot_tail_q + 2'd1;
      end
      if (retire) begin
        ot_head_q <= ot_head_q + 2'd1;
        if (head_ot.fenced) begin
          fen_cpl_q <= fen_cpl_q + SeqW'(1);
        end else begin
          wk_cpl_q <= wk_cpl_q + SeqW'(1);
        end
      end
      ot_cnt_q    <= ot_cnt_q + 3'(start) - 3'(retire);
      out_beats_q <= abort ? '0 : out_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ot_q[ot_tail_q] <= start_slot;
    end
    if (re_start) begin
      ot_q[re_slot].reiss <= 1'b0;
    end
    if (upd) begin
      if (upd_end) begin
        ot_q[upd_slot].issue_done <= 1'b1;
      end
      if (upd_cancel) begin
        ot_q[upd_slot].cancelled <= 1'b1;
      end
      if (upd_word) begin
        ot_q[upd_slot].words <= (upd_first ? '0 : ot_q[upd_slot].words) + BeatW'(1);
      end
      if (upd_status) begin
        ot_q[upd_slot].st_found <= 1'b1;
        ot_q[upd_slot].st_word  <= upd_st_word;
      end
    end
    if (beat_acc) begin
      ot_q[stb_slot].acc <= ot_q[stb_slot].acc + BeatW'(1);
    end
    if (rsp && rsp_hit) begin
      ot_q[rsp_slot].ack <= rsp_ot.ack + BeatW'(1);
      if (wbm_err_i) begin
        ot_q[rsp_slot].failed <= 1'b1;
      end
      if (txb_push) begin
        ot_q[rsp_slot].hdr_pend <= 1'b0;
        ot_q[rsp_slot].pool_idx <= idx_nxt;
        ot_q[rsp_slot].pushed   <= rsp_ot.pushed + BeatW'(1) + BeatW'(rsp_ot.hdr_pend);
      end
    end
    // Abort: last, so that it overrides a beat taken in this clock.
    if (abort) begin
      for (int i = 0; i < OtDepth; i++) begin
        if (ab_reset[i]) begin
          ot_q[i].reiss      <= 1'b1;
          ot_q[i].acc        <= '0;
          ot_q[i].ack        <= '0;
          ot_q[i].issue_done <= 1'b0;
          ot_q[i].cancelled  <= 1'b0;
          ot_q[i].words      <= '0;
          ot_q[i].st_found   <= 1'b0;
        end
      end
      if (ab_fail) begin
        ot_q[rsp_slot].failed     <= 1'b1;
        ot_q[rsp_slot].issue_done <= 1'b1;
        ot_q[rsp_slot].acc        <= rsp_ot.ack;
      end
    end
  end

  ////// Quiesce query: anything of this channel queued or outstanding //////
  // The transaction being issued has its slot, so the table covers it.
  always_comb begin
    dma.q_busy = 1'b0;
    for (int i = 0; i < WkDepth; i++) begin
      if ((3'(i) < wk_cnt_q) && (wkq_q[(wk_rd_q+2'(i))].dir == dma.q_dir) &&
          (wkq_q[(wk_rd_q+2'(i))].chan == dma.q_chan)) begin
        dma.q_busy = 1'b1;
      end
    end
    for (int i = 0; i < FenDepth; i++) begin
      if ((4'(i) < fen_cnt_q) && !fenq_q[(fen_rd_q+3'(i))].from_ev &&
          (fenq_q[(fen_rd_q+3'(i))].dir == dma.q_dir) &&
          (fenq_q[(fen_rd_q+3'(i))].chan == dma.q_chan)) begin
        dma.q_busy = 1'b1;
      end
    end
    for (int i = 0; i < OtDepth; i++) begin
      if (in_tab[i] && !ot_q[i].from_ev && (ot_q[i].dir == dma.q_dir) &&
          (ot_q[i].chan == dma.q_chan)) begin
        dma.q_busy = 1'b1;
      end
    end
  end

  ////// Bus outputs //////
  assign wbm_cyc_o = stb || (out_beats_q != '0);
  assign wbm_stb_o = stb;
  assign wbm_we_o  = stb_we;
  assign wbm_adr_o = {stb_adr, 2'b00};
  assign wbm_dat_o = stb_dat;
  assign wbm_sel_o = stb_sel;
endmodule
