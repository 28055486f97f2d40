// Beat issuer of the Wishbone master (mdh_wbm): takes the next transaction (a
// table slot to re-issue, the fenced head, the work head), offers its beats with
// STB held while stalled, and streams receive pool words through the prefetch.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_wbm_issue
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // Candidates, first that applies: re-issue, fenced head (its tag completed), work head.
  // Whole slot and entry words come in; the issuer uses the request fields.
  input logic re_valid_i,
  input logic [1:0] re_slot_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input wbm_slot_t re_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic fen_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input fen_entry_t fen_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic wk_valid_i,
  input wk_entry_t wk_i,
  input logic [1:0][NumChannels-1:0] err_bits_i,
  input logic fen_dep_fail_i,  // the fenced head is an event whose fence failed
  output logic wk_pop_o,
  output logic fen_pop_o,
  // Outstanding table.
  input logic full_i,  // four transactions in the table
  input logic [1:0] tail_i,
  input logic out_i,  // beats accepted, not answered
  input logic drained_i,  // none after this clock (last one ACKed now), no ERR in the cycle
  input logic failed_i,  // slot iss_slot_o got ERR
  input logic abort_i,  // the cycle ends now
  input logic hold_i,  // CYC low after an abort
  output logic start_o,  // a new slot at tail_i
  output wbm_slot_t slot_o,
  output logic re_start_o,  // slot re_slot_i starts again
  output logic [1:0] iss_slot_o,
  output logic upd_o,  // the fields below apply to upd_slot_o
  output logic [1:0] upd_slot_o,
  output logic upd_first_o,  // the slot's first cycle
  output logic upd_end_o,  // no further beat
  output logic upd_cancel_o,
  output logic upd_word_o,  // a receive pool word consumed
  output logic upd_status_o,  // ... and it is the status word
  output logic [31:0] status_o,
  // Receive pool words.
  mdh_poolrd_if.src rx_pool,
  // Request side of the bus.
  input logic stall_i,
  output logic stb_o,
  output logic we_o,
  output logic [31:2] adr_o,
  output logic [3:0] sel_o,
  output logic [31:0] dat_o,
  output logic [1:0] stb_slot_o
);
  // Context of the transaction whose beats are being offered.
  typedef struct packed {
    logic             reiss;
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

  logic iss_active_q;
  logic [1:0] iss_slot_q;
  ctx_t ctx_q;
  logic stb_q, we_q;
  logic [31:2] adr_q;
  logic [ 3:0] sel_q;
  logic [31:0] dat_q;
  logic [ 1:0] stb_slot_q;

  ////// Candidate //////
  logic beat_acc, can_load;
  logic cand_valid, cand_err, cand_we, cand_beats, cand_hb, dir_block, hb_block, start;
  ctx_t cand_ctx, ctx;
  logic ctx_active, ctx_err, ctx_stop, ctx_rx;
  logic lk_dir;
  logic [ChanW-1:0] lk_chan;
  logic load, load_we, iss_end, st_capture, word_take, set_cancel;
  logic [31:0] load_dat;

  assign beat_acc   = stb_q && !stall_i;
  assign can_load   = !stb_q || !stall_i;
  assign cand_valid = re_valid_i || fen_valid_i || wk_valid_i;

  always_comb begin
    cand_ctx = '0;
    if (re_valid_i) begin
      cand_ctx.reiss   = 1'b1;
      cand_ctx.fenced  = re_i.fenced;
      cand_ctx.from_ev = re_i.from_ev;
      cand_ctx.kind    = re_i.kind;
      cand_ctx.dir     = re_i.dir;
      cand_ctx.chan    = re_i.chan;
      cand_ctx.adr     = re_i.adr;
      cand_ctx.left    = re_i.n;
      cand_ctx.sel     = re_i.sel;
      cand_ctx.wdata   = re_i.wdata;
    end else if (fen_valid_i) begin
      cand_ctx.fenced  = 1'b1;
      cand_ctx.from_ev = fen_i.from_ev;
      cand_ctx.kind    = WkWrite;
      cand_ctx.dir     = fen_i.dir;
      cand_ctx.chan    = fen_i.chan;
      cand_ctx.adr     = fen_i.addr;
      cand_ctx.left    = BeatW'(1);
      cand_ctx.sel     = fen_i.sel;
      cand_ctx.wdata   = fen_i.data;
    end else begin
      cand_ctx.kind  = wk_i.kind;
      cand_ctx.dir   = wk_i.dir;
      cand_ctx.chan  = wk_i.chan;
      cand_ctx.adr   = wk_i.addr;
      cand_ctx.left  = wk_i.n;
      cand_ctx.sel   = wk_i.sel;
      cand_ctx.wdata = wk_i.wdata;
    end
  end

  assign cand_we = (cand_ctx.kind != WkDesc) && (cand_ctx.kind != WkTxData);
  assign cand_beats = cand_ctx.kind != WkRxSkip;
  // Status write or write-back: it hands a descriptor to software, so it must never be
  // performed twice. Event writes may be (software never writes an event entry).
  assign cand_hb = (cand_ctx.kind == WkWrite) && !cand_ctx.from_ev;

  // One error-bit lookup: the issuing transaction's channel, or the candidate's.
  assign lk_dir = iss_active_q ? ctx_q.dir : cand_ctx.dir;
  assign lk_chan = iss_active_q ? ctx_q.chan : cand_ctx.chan;
  // An event fenced on a write that failed is not written (a hole, as an ERR).
  assign cand_err = (!cand_ctx.from_ev && err_bits_i[lk_dir][lk_chan]) ||
      (!re_valid_i && fen_valid_i && fen_dep_fail_i);
  assign ctx_err = !ctx_q.from_ev && err_bits_i[lk_dir][lk_chan];

  // WE changes only once every response of the other direction is in. A
  // re-issue takes its own slot; a new transaction needs a free one.
  assign dir_block = cand_beats && !cand_err && (stb_q || out_i) && (we_q != cand_we);
  // A hand-back write goes only with every older beat answered in a cycle without ERR: then
  // no abort can leave it unanswered, so it is never issued again. Nothing starts in its place.
  assign hb_block = cand_hb && !cand_err && (stb_q || !drained_i);
  assign start = !iss_active_q && !abort_i && !hold_i && cand_valid && (re_valid_i || !full_i)
      && !dir_block && !hb_block;

  assign ctx_active = !abort_i && (iss_active_q || (start && !cand_err));
  assign ctx = iss_active_q ? ctx_q : cand_ctx;
  assign ctx_stop = iss_active_q && (ctx_err || failed_i);
  assign ctx_rx = (ctx.kind == WkRxData) || (ctx.kind == WkRxSkip);

  ////// Receive prefetch: streams the next receive transaction's pool words //////
  logic pf_busy_q, pf_src_valid, pf_start, pf_end, pf_valid, pf_tag, pf_pop;
  logic [31:0] pf_data;
  wk_kind_e pf_src_kind;
  logic [PoolAddrW-1:0] pf_src_addr;
  logic [BeatW-1:0] pf_src_n;

  // A re-issue comes first, so its stream does too (restarted at its first word).
  assign pf_src_valid = re_valid_i || wk_valid_i;
  assign pf_src_kind = re_valid_i ? re_i.kind : wk_i.kind;
  assign pf_src_addr = re_valid_i ? re_i.pool_base : wk_i.pool_addr;
  assign pf_src_n = re_valid_i ? re_i.n : wk_i.n;
  assign pf_end = iss_end && ctx_rx;
  assign pf_start = pf_src_valid && ((pf_src_kind == WkRxData) || (pf_src_kind == WkRxSkip)) &&
      !pf_busy_q && !pf_end && !abort_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pf_busy_q <= 1'b0;
    end else if (abort_i || pf_end) begin
      pf_busy_q <= 1'b0;
    end else if (pf_start) begin
      pf_busy_q <= 1'b1;
    end
  end

  mdh_wbm_rxpf u_rxpf (
    .clk_i,
    .rst_ni,
    .start_i(pf_start),
    .addr_i (pf_src_addr),
    .n_i    (pf_src_n),
    .flush_i(abort_i || (pf_end && pf_busy_q)),
    .pool   (rx_pool),
    .valid_o(pf_valid),
    .data_o (pf_data),
    .tag_o  (pf_tag),
    .pop_i  (pf_pop)
  );

  ////// Beats //////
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
        set_cancel = ctx_err && !failed_i;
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

  // The slot of a new transaction.
  always_comb begin
    slot_o            = '0;
    slot_o.fenced     = cand_ctx.fenced;
    slot_o.from_ev    = cand_ctx.from_ev;
    slot_o.kind       = cand_ctx.kind;
    slot_o.dir        = cand_ctx.dir;
    slot_o.chan       = cand_ctx.chan;
    slot_o.svc        = fen_valid_i ? '0 : wk_i.svc;
    slot_o.adr        = cand_ctx.adr;
    slot_o.n          = cand_ctx.left;
    slot_o.sel        = cand_ctx.sel;
    slot_o.wdata      = cand_ctx.wdata;
    slot_o.pool_base  = fen_valid_i ? '0 : wk_i.pool_addr;
    slot_o.cancelled  = cand_err;
    slot_o.issue_done = cand_err;
    if (!fen_valid_i && (wk_i.kind == WkTxData)) begin
      slot_o.hdr_pend  = wk_i.hdr;
      slot_o.hdr_len   = wk_i.hdr_len;
      slot_o.pool_idx  = wk_i.pool_idx;
      slot_o.pool_size = wk_i.pool_size;
      slot_o.planned   = wk_i.n + BeatW'(wk_i.hdr);
    end
  end

  logic [1:0] cur_slot;
  logic ctx_pop;
  assign cur_slot = iss_active_q ? iss_slot_q : (re_valid_i ? re_slot_i : tail_i);
  // A queue entry leaves at its last beat, or when an abort ends it (its slot keeps it).
  assign ctx_pop = (iss_end && !ctx.reiss) || (abort_i && iss_active_q && !ctx_q.reiss);
  assign wk_pop_o = ctx_pop && !ctx.fenced;
  assign fen_pop_o = ctx_pop && ctx.fenced;

  assign start_o = start && !re_valid_i;
  assign re_start_o = start && re_valid_i;
  assign iss_slot_o = iss_slot_q;
  assign upd_o = ctx_active || (start && cand_err);
  assign upd_slot_o = cur_slot;
  assign upd_first_o = !iss_active_q;
  assign upd_end_o = iss_end;
  assign upd_cancel_o = set_cancel;
  assign upd_word_o = word_take || st_capture;
  assign upd_status_o = st_capture;
  assign status_o = pf_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iss_active_q <= 1'b0;
      stb_q        <= 1'b0;
      we_q         <= 1'b0;
    end else begin
      iss_active_q <= ctx_active && !iss_end;
      if (abort_i) begin
        stb_q <= 1'b0;  // the cycle ends: a stalled beat is withdrawn
      end else if (load) begin
        stb_q <= 1'b1;
        we_q  <= load_we;
      end else if (beat_acc) begin
        stb_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      iss_slot_q <= cur_slot;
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

  assign stb_o = stb_q;
  assign we_o = we_q;
  assign adr_o = adr_q;
  assign sel_o = sel_q;
  assign dat_o = dat_q;
  assign stb_slot_o = stb_slot_q;
endmodule
