// Wishbone B4 pipelined master of the DMA (doc/architecture.rst, mdh_wbm): a
// 4-deep work queue and an 8-deep fenced queue (status and event writes) with
// sequence tags, up to 4 transactions outstanding, in-order responses, ERR per beat.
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

  // Outstanding table slot: one transaction from its start until its last response.
  typedef struct packed {
    logic                   fenced;
    logic                   from_ev;
    wk_kind_e               kind;
    logic                   dir;
    logic [ChanW-1:0]       chan;
    logic [SvcIdxW-1:0]     svc;
    logic [BeatW-1:0]       acc;         // beats accepted by the slave
    logic [BeatW-1:0]       ack;         // responses received
    logic                   issue_done;  // no further beat will be offered
    logic                   failed;
    logic                   cancelled;
    logic [BeatW-1:0]       words;       // receive: pool words consumed
    logic                   st_found;
    logic [31:0]            st_word;
    logic                   hdr_pend;    // transmit: header not yet pushed
    logic [LenW-1:0]        hdr_len;
    logic [PoolAddrW-1:0]   pool_base;
    logic [RegionWordW-1:0] pool_idx;    // transmit: next region index to fill
    logic [RegionW-1:0]     pool_size;
    logic [BeatW-1:0]       planned;     // transmit: buffer words reserved
    logic [BeatW-1:0]       pushed;
  } ot_t;

  // Issue context of the transaction whose beats are being offered.
  typedef struct packed {
    logic             fenced;
    logic             from_ev;
    wk_kind_e         kind;
    logic             dir;
    logic [ChanW-1:0] chan;
    logic [31:2]      adr;
    logic [BeatW-1:0] left;
    logic [3:0]       sel;
    logic [31:0]      wdata;
  } ctx_t;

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

  ////// Outstanding table and bus state //////
  ot_t ot_q[OtDepth];
  logic [1:0] ot_head_q, ot_tail_q;
  logic [2:0] ot_cnt_q;
  logic iss_active_q;
  logic [1:0] iss_slot_q;
  ctx_t ctx_q;
  logic stb_q, we_q;
  logic [31:2] adr_q;
  logic [ 3:0] sel_q;
  logic [31:0] dat_q;
  logic [ 1:0] stb_slot_q;
  logic [ 6:0] out_beats_q;  // accepted beats without a response

  ////// Receive prefetch //////
  logic pf_busy_q, pf_start, pf_valid, pf_tag, pf_pop;
  logic [31:0] pf_data;

  assign pf_start = (wk_cnt_q != '0) && ((wk_head.kind == WkRxData) || (wk_head.kind == WkRxSkip))
      && !pf_busy_q && !wk_pop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pf_busy_q <= 1'b0;
    end else if (wk_pop) begin
      pf_busy_q <= 1'b0;
    end else if (pf_start) begin
      pf_busy_q <= 1'b1;
    end
  end

  mdh_wbm_rxpf u_rxpf (
    .clk_i,
    .rst_ni,
    .start_i(pf_start),
    .addr_i (wk_head.pool_addr),
    .n_i    (wk_head.n),
    .flush_i(wk_pop && pf_busy_q),
    .pool   (rx_pool),
    .valid_o(pf_valid),
    .data_o (pf_data),
    .tag_o  (pf_tag),
    .pop_i  (pf_pop)
  );

  ////// Issue //////
  logic beat_acc, can_load;
  logic cand_fen, cand_valid, cand_err, cand_we, cand_beats, dir_block, start;
  ctx_t cand_ctx, ctx;
  logic ctx_active, ctx_err, ctx_stop;
  logic lk_dir;
  logic [ChanW-1:0] lk_chan;
  logic load, load_we, iss_end, st_capture, word_take, set_cancel;
  logic [31:0] load_dat;
  ot_t start_slot;

  assign beat_acc = stb_q && !wbm_stall_i;
  assign can_load = !stb_q || !wbm_stall_i;

  // Fenced head first once its tag has completed; otherwise the work head.
  assign cand_fen = (fen_cnt_q != '0) && !(fen_head.dep_valid && tag_pending(
      fen_head.dep_tag, wk_alloc_q, wk_cpl_q, fen_alloc_q, fen_cpl_q
  ));
  assign cand_valid = cand_fen || (wk_cnt_q != '0);

  always_comb begin
    cand_ctx = '0;
    if (cand_fen) begin
      cand_ctx.fenced  = 1'b1;
      cand_ctx.from_ev = fen_head.from_ev;
      cand_ctx.kind    = WkWrite;
      cand_ctx.dir     = fen_head.dir;
      cand_ctx.chan    = fen_head.chan;
      cand_ctx.adr     = fen_head.addr;
      cand_ctx.left    = BeatW'(1);
      cand_ctx.sel     = fen_head.sel;
      cand_ctx.wdata   = fen_head.data;
    end else begin
      cand_ctx.kind  = wk_head.kind;
      cand_ctx.dir   = wk_head.dir;
      cand_ctx.chan  = wk_head.chan;
      cand_ctx.adr   = wk_head.addr;
      cand_ctx.left  = wk_head.n;
      cand_ctx.sel   = wk_head.sel;
      cand_ctx.wdata = wk_head.wdata;
    end
  end

  assign cand_we = (cand_ctx.kind != WkDesc) && (cand_ctx.kind != WkTxData);
  assign cand_beats = cand_ctx.kind != WkRxSkip;

  // One error-bit lookup: the issuing transaction's channel, or the candidate's.
  assign lk_dir = iss_active_q ? ctx_q.dir : cand_ctx.dir;
  assign lk_chan = iss_active_q ? ctx_q.chan : cand_ctx.chan;
  assign cand_err = !cand_ctx.from_ev && dma.err_bits[lk_dir][lk_chan];
  assign ctx_err = !ctx_q.from_ev && dma.err_bits[lk_dir][lk_chan];

  // WE changes only once every response of the other direction is in.
  assign dir_block = cand_beats && !cand_err && (stb_q || (out_beats_q != '0)) && (we_q != cand_we);
  assign start = !iss_active_q && cand_valid && (ot_cnt_q != 3'(OtDepth)) && !dir_block;

  assign ctx_active = iss_active_q || (start && !cand_err);
  assign ctx = iss_active_q ? ctx_q : cand_ctx;
  assign ctx_stop = iss_active_q && (ctx_err || ot_q[iss_slot_q].failed);

  // Offer the next beat of the context, or read words out of the prefetch.
  always_comb begin
    load       = 1'b0;
    load_we    = 1'b1;
    load_dat   = ctx.wdata;
    iss_end    = 1'b0;
    st_capture = 1'b0;
    word_take  = 1'b0;
    pf_pop     = 1'b0;
    set_cancel = 1'b0;
    if (start && cand_err) begin
      iss_end    = 1'b1;
      set_cancel = 1'b1;
    end else if (ctx_active) begin
      if (ctx_stop) begin
        iss_end    = 1'b1;
        set_cancel = ctx_err && !ot_q[iss_slot_q].failed;
      end else if (ctx.left == '0) begin
        iss_end = 1'b1;
      end else begin
        case (ctx.kind)
          WkRxData: begin
            if (can_load && pf_valid) begin
              pf_pop = 1'b1;
              if (pf_tag) begin
                st_capture = 1'b1;
                iss_end    = 1'b1;
              end else begin
                load      = 1'b1;
                load_dat  = pf_data;
                word_take = 1'b1;
                iss_end   = ctx.left == BeatW'(1);
              end
            end
          end
          WkRxSkip: begin
            if (pf_valid) begin
              pf_pop = 1'b1;
              if (pf_tag) begin
                st_capture = 1'b1;
                iss_end    = 1'b1;
              end else begin
                word_take = 1'b1;
                iss_end   = ctx.left == BeatW'(1);
              end
            end
          end
          WkDesc, WkTxData: begin
            if (can_load) begin
              load    = 1'b1;
              load_we = 1'b0;
              iss_end = ctx.left == BeatW'(1);
            end
          end
          default: begin  // WkWrite and fenced writes: one beat
            if (can_load) begin
              load    = 1'b1;
              iss_end = 1'b1;
            end
          end
        endcase
      end
    end
  end

  // The slot of the starting transaction.
  always_comb begin
    start_slot            = '0;
    start_slot.fenced     = cand_ctx.fenced;
    start_slot.from_ev    = cand_ctx.from_ev;
    start_slot.kind       = cand_ctx.kind;
    start_slot.dir        = cand_ctx.dir;
    start_slot.chan       = cand_ctx.chan;
    start_slot.svc        = cand_fen ? '0 : wk_head.svc;
    start_slot.cancelled  = cand_err;
    start_slot.issue_done = cand_err;
    if (!cand_fen && (wk_head.kind == WkTxData)) begin
      start_slot.hdr_pend  = wk_head.hdr;
      start_slot.hdr_len   = wk_head.hdr_len;
      start_slot.pool_base = wk_head.pool_addr;
      start_slot.pool_idx  = wk_head.pool_idx;
      start_slot.pool_size = wk_head.pool_size;
      start_slot.planned   = wk_head.n + BeatW'(wk_head.hdr);
    end
  end

  logic [1:0] cur_slot;
  assign cur_slot = iss_active_q ? iss_slot_q : ot_tail_q;
  assign wk_pop   = iss_end && !ctx.fenced;
  assign fen_pop  = iss_end && ctx.fenced;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iss_active_q <= 1'b0;
      stb_q        <= 1'b0;
      we_q         <= 1'b0;
    end else begin
      iss_active_q <= ctx_active && !iss_end;
      if (load) begin
        stb_q <= 1'b1;
        we_q  <= load_we;
      end else if (beat_acc) begin
        stb_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      iss_slot_q <= ot_tail_q;
    end
    if (ctx_active) begin
      ctx_q <= ctx;
      if (load || word_take) begin
        ctx_q.left <= ctx.left - BeatW'(1);
      end
      if (load) begin
        // Descriptors are read OWN word first, then the address word: software
        // writes the address before OWN, so a set OWN means the address is new.
        ctx_q.adr <= (ctx.kind == WkDesc) ? ctx.adr - 30'd1 : ctx.adr + 30'd1;
      end
    end
    if (load) begin
      adr_q      <= ctx.adr;
      sel_q      <= load_we ? ctx.sel : 4'hF;
      dat_q      <= load_dat;
      stb_slot_q <= cur_slot;
    end
  end

  ////// Responses //////
  logic rsp;
  logic [1:0] rsp_slot;
  logic rsp_hit;
  // Slot copies for the response and retire paths; each uses the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  ot_t rsp_ot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RegionWordW-1:0] idx_hdr, idx_dat, idx_nxt;

  assign rsp = wbm_ack_i || wbm_err_i;

  // In order: the oldest slot with a beat accepted and not yet answered.
  always_comb begin
    rsp_slot = ot_head_q;
    rsp_hit  = 1'b0;
    for (int i = OtDepth - 1; i >= 0; i--) begin
      if ((3'(i) < ot_cnt_q) && (ot_q[(ot_head_q+2'(i))].acc != ot_q[(ot_head_q+2'(i))].ack)) begin
        rsp_slot = (ot_head_q + 2'(i));
        rsp_hit  = 1'b1;
      end
    end
  end

  assign rsp_ot = ot_q[rsp_slot];

  function automatic logic [RegionWordW-1:0] idx_inc(logic [RegionWordW-1:0] idx,
                                                     logic [RegionW-1:0] size);
    return (RegionW'(idx) + RegionW'(1) == size) ? '0 : idx + RegionWordW'(1);
  endfunction

  assign idx_hdr = rsp_ot.pool_idx;
  assign idx_dat = rsp_ot.hdr_pend ? idx_inc(idx_hdr, rsp_ot.pool_size) : idx_hdr;
  assign idx_nxt = idx_inc(idx_dat, rsp_ot.pool_size);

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

  assign dma.err_set = rsp && wbm_err_i && rsp_hit && !rsp_ot.from_ev;
  assign dma.err_set_dir = rsp_ot.dir;
  assign dma.err_set_chan = rsp_ot.chan;

  ////// Retire //////
  logic ferr_full, retire;
  /* verilator lint_off UNUSEDSIGNAL */
  ot_t head_ot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] ferr_cnt_q, ferr_rd_q, ferr_wr_q;
  logic ferr_dir_q[4];
  logic [ChanW-1:0] ferr_chan_q[4];
  logic ferr_push, ferr_pop;

  assign head_ot = ot_q[ot_head_q];
  assign ferr_full = ferr_cnt_q == 2'd3;
  assign retire = (ot_cnt_q != '0) && head_ot.issue_done && (head_ot.acc == head_ot.ack) &&
      !(stb_q && (stb_slot_q == ot_head_q)) &&
      !(head_ot.fenced && !head_ot.from_ev && head_ot.failed && ferr_full);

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
  // retire after a cancel) and discarded by an ERR, which finds only the
  // failing burst's words open.
  assign dma.txb_commit = (txb_push && rsp_ot.issue_done && (rsp_ot.ack + BeatW'(1) == rsp_ot.acc)
      && !(stb_q && (stb_slot_q == rsp_slot))) ||
      (retire && !head_ot.fenced && (head_ot.kind == WkTxData));
  assign dma.txb_discard = rsp && wbm_err_i && rsp_hit && !rsp_ot.fenced &&
      (rsp_ot.kind == WkTxData);
  assign dma.txb_unres = (retire && !head_ot.fenced && (head_ot.kind == WkTxData)) ?
      head_ot.planned - head_ot.pushed : '0;

  assign ev_wr.done_valid = retire && head_ot.fenced && head_ot.from_ev;
  assign ev_wr.done_err = head_ot.failed;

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
      out_beats_q <= out_beats_q + 7'(beat_acc) - 7'(rsp);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ot_q[ot_tail_q] <= start_slot;
    end
    if (ctx_active || (start && cand_err)) begin
      if (iss_end) begin
        ot_q[cur_slot].issue_done <= 1'b1;
      end
      if (set_cancel) begin
        ot_q[cur_slot].cancelled <= 1'b1;
      end
      if (word_take) begin
        ot_q[cur_slot].words <= (iss_active_q ? ot_q[cur_slot].words : '0) + BeatW'(1);
      end
      if (st_capture) begin
        ot_q[cur_slot].st_found <= 1'b1;
        ot_q[cur_slot].st_word  <= pf_data;
        ot_q[cur_slot].words    <= (iss_active_q ? ot_q[cur_slot].words : '0) + BeatW'(1);
      end
    end
    if (beat_acc) begin
      ot_q[stb_slot_q].acc <= ot_q[stb_slot_q].acc + BeatW'(1);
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
  end

  ////// Quiesce query: anything of this channel queued or outstanding //////
  always_comb begin
    dma.q_busy = iss_active_q && !ctx_q.from_ev && (ctx_q.dir == dma.q_dir) &&
        (ctx_q.chan == dma.q_chan);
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
      if ((3'(i) < ot_cnt_q) && !ot_q[(ot_head_q+2'(i))].from_ev &&
          (ot_q[(ot_head_q+2'(i))].dir == dma.q_dir) &&
          (ot_q[(ot_head_q+2'(i))].chan == dma.q_chan)) begin
        dma.q_busy = 1'b1;
      end
    end
  end

  ////// Bus outputs //////
  assign wbm_cyc_o = stb_q || (out_beats_q != '0);
  assign wbm_stb_o = stb_q;
  assign wbm_we_o  = we_q;
  assign wbm_adr_o = {adr_q, 2'b00};
  assign wbm_dat_o = dat_q;
  assign wbm_sel_o = sel_q;
endmodule
