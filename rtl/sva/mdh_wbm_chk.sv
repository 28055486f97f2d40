// Checker bound to mdh_wbm: Wishbone B4 pipelined master rules (STB within
// CYC, a stalled request held, CYC only while a beat is offered or answered,
// WE stable while responses are outstanding), the table (four transactions,
// answers matched to accepted beats, re-issue first), the abort, hand-back
// writes alone on the port, fences and receive pool addresses. Simulation only.
module mdh_wbm_chk
  import mdh_pkg::*;
#(
  parameter int unsigned OtDepth = 4,
  parameter int unsigned KindW   = $bits(wk_kind_e)
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            cyc,
  input logic                            stb,
  input logic                            we,
  input logic [         31:0]            adr,
  input logic [         31:0]            dat,
  input logic [          3:0]            sel,
  input logic                            ack,
  input logic                            err,
  input logic                            stall,
  input logic [          6:0]            out_beats,
  input logic [          2:0]            ot_cnt,
  input logic [          2:0]            wk_cnt,
  input logic                            wk_push,
  input logic                            wk_pop,
  input logic [          3:0]            fen_cnt,
  input logic                            dma_fen_push,
  // Table.
  input logic [  OtDepth-1:0]            in_tab,
  input logic [  OtDepth-1:0][BeatW-1:0] acc,
  input logic [  OtDepth-1:0][BeatW-1:0] ack_cnt,
  input logic                            rsp_hit,
  input logic                            start,          // a new slot
  input logic                            re_valid,       // a slot waits for re-issue
  input logic                            re_start,       // ... and starts again
  input logic                            abort,
  input logic                            hold,           // CYC low after an abort
  input logic [  OtDepth-1:0]            ab_reset,       // slots the abort issues again
  // Hand-back writes (status writes, write-backs).
  input logic [          1:0]            ot_head,
  input logic [          1:0]            stb_slot,
  input logic [  OtDepth-1:0]            issue_done,
  input logic [  OtDepth-1:0][KindW-1:0] kind,
  input logic [  OtDepth-1:0]            from_ev,
  input logic                            err_seen,       // ERR taken in this cycle
  input logic                            iss_idle,       // the issuer can take a candidate
  input logic                            room,           // the first candidate has a slot
  input logic                            cand_hb,        // the first candidate is a hand-back
  // Tags: pushes, retires, and the fenced head when it starts.
  input logic [     TagW-1:0]            wk_tag,
  input logic                            fen_push,
  input logic [     TagW-1:0]            fen_tag,
  input logic                            retire,
  input logic                            retire_fenced,
  input logic                            fen_start,
  input logic                            fen_dep_valid,
  input logic [     TagW-1:0]            fen_dep_tag,
  // Receive pool words: reads, the prefetch, and each word a slot takes.
  input logic                            pool_req,
  input logic [PoolAddrW-1:0]            pool_addr,
  input logic                            pool_rvalid,
  input logic                            pf_keep,
  input logic                            pf_flush,
  input logic                            word_take,
  input logic [PoolAddrW-1:0]            word_base,      // the slot's first pool word
  input logic [    BeatW-1:0]            word_idx        // words it took before
);
  a_stb_in_cyc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stb |-> cyc);
  // Ending the cycle (abort) withdraws a stalled request.
  a_stall_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stb && stall && !abort |=> stb && $stable(
      adr
  ) && $stable(
      we
  ) && $stable(
      sel
  ) && $stable(
      dat
  ));
  a_cyc_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cyc |-> stb || (out_beats != '0));
  // An answer may come in the clock its beat is accepted.
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ack || err) && cyc |->
      (out_beats != '0) || (stb && !stall));
  a_rsp_matched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ack || err) && cyc |-> rsp_hit);
  a_ack_xor_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack && err));
  a_we_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      we
  ) |-> ($past(
      out_beats
  ) == '0));
  a_four_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ot_cnt <= 3'(OtDepth));
  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> ot_cnt < 3'(OtDepth));
  a_reissue_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid |-> !start);
  a_work_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_push |-> (wk_cnt < 3'd4) || wk_pop);
  a_fenced_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_fen_push |-> fen_cnt < 4'd8);

  // No slot counts more answers than beats accepted.
  for (genvar i = 0; i < OtDepth; i++) begin : g_slot
    a_ack_le_acc :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_tab[i] |-> ack_cnt[i] <= acc[i]);
  end

  // Abort: CYC low two clocks, nothing left outstanding, decided only while beats are.
  a_abort_cyc_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> !cyc [* 2]);
  a_abort_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> (out_beats == '0) && !stb);
  a_abort_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |-> (out_beats != '0) && rsp_hit);

  ////// Hand-back writes: alone behind answered beats, never issued again //////
  logic [OtDepth-1:0] slot_hb;  // status write or write-back
  logic hb_offer, port_busy;
  for (genvar i = 0; i < OtDepth; i++) begin : g_kind
    assign slot_hb[i] = (kind[i] == WkWrite) && !from_ev[i];
  end
  assign hb_offer  = stb && slot_hb[stb_slot];
  // A beat still offered, or one accepted and not answered by an ACK in this clock
  // of a cycle without ERR.
  assign port_busy = stb || ((out_beats != '0) && !((out_beats == 7'd1) && ack && !err_seen));

  a_handback_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hb_offer |-> (out_beats == '0) &&
      !err_seen);
  a_handback_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |-> (ab_reset & slot_hb) == '0);
  // Nothing starts in place of a hand-back write that waits, and it goes once the port is free.
  a_handback_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_idle && cand_hb && port_busy |->
      !start && !re_start);
  a_handback_goes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_idle && cand_hb && room && !stb &&
      (out_beats == '0) && !abort && !hold |-> start || re_start);

  for (genvar i = 0; i < OtDepth; i++) begin : g_hb
    // Every older slot of the table has ended and has all its answers.
    a_handback_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hb_offer && in_tab[i] &&
        ((2'(i) - ot_head) < (stb_slot - ot_head)) |-> issue_done[i] && (ack_cnt[i] == acc[i]));
  end

  ////// Fences: a tag is pending from its push until its slot retires //////
  logic [2**TagW-1:0] pend_q;
  logic [TagW-2:0] ret_wk_q, ret_fen_q;
  logic [TagW-1:0] ret_tag;

  assign ret_tag = retire_fenced ? {1'b1, ret_fen_q} : {1'b0, ret_wk_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      ret_wk_q  <= '0;
      ret_fen_q <= '0;
    end else begin
      if (retire) begin
        pend_q[ret_tag] <= 1'b0;
        if (retire_fenced) begin
          ret_fen_q <= ret_fen_q + 1'b1;
        end else begin
          ret_wk_q <= ret_wk_q + 1'b1;
        end
      end
      if (wk_push) begin
        pend_q[wk_tag] <= 1'b1;
      end
      if (fen_push) begin
        pend_q[fen_tag] <= 1'b1;
      end
    end
  end

  a_tag_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wk_push |-> !pend_q[wk_tag]) and
      (fen_push |-> !pend_q[fen_tag]));
  a_fence_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fen_start && fen_dep_valid |->
      !pend_q[fen_dep_tag]);

  ////// Receive words: the address of every pool word, through the prefetch //////
  // Reads return in order; the prefetch keeps some (keep) and drops the rest.
  localparam int unsigned Depth = 4;
  logic [PoolAddrW-1:0] fly_q[Depth], held_q[Depth];
  logic [1:0] fly_rd_q, fly_wr_q, held_rd_q, held_wr_q;
  logic [2:0] held_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fly_rd_q   <= '0;
      fly_wr_q   <= '0;
      held_rd_q  <= '0;
      held_wr_q  <= '0;
      held_cnt_q <= '0;
    end else begin
      if (pool_req) begin
        fly_q[fly_wr_q] <= pool_addr;
        fly_wr_q <= fly_wr_q + 2'd1;
      end
      if (pool_rvalid) begin
        fly_rd_q <= fly_rd_q + 2'd1;
      end
      if (pf_flush) begin
        held_rd_q  <= held_wr_q;
        held_cnt_q <= '0;
      end else begin
        if (pf_keep) begin
          held_q[held_wr_q] <= fly_q[fly_rd_q];
          held_wr_q <= held_wr_q + 2'd1;
        end
        if (word_take) begin
          held_rd_q <= held_rd_q + 2'd1;
        end
        held_cnt_q <= held_cnt_q + 3'(pf_keep) - 3'(word_take);
      end
    end
  end

  a_word_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_take |-> held_cnt_q != '0);
  a_word_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_take |->
      held_q[held_rd_q] == word_base + PoolAddrW'(word_idx));
endmodule
