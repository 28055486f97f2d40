// Checker bound to mdh_dma: at most one service per channel in flight, none at a
// channel's reset, output FIFOs never pushed full, the register window answers
// three cycles after its grant, and the transmit buffer never over-committed and
// all given back when no service is in flight. Simulation only.
module mdh_dma_chk
  import mdh_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       sel_pop,
  input logic      [   SvcIdxW-1:0] free_idx,
  input logic                       pop_dir,
  input logic      [     ChanW-1:0] pop_chan,
  input logic      [SvcEntries-1:0] tb_valid,
  input logic                       tb_dir       [SvcEntries],
  input logic      [     ChanW-1:0] tb_chan      [SvcEntries],
  input logic      [           1:0] ctl_cnt,
  input logic                       ctl_push,
  input logic      [           1:0] ev_cnt,
  input logic                       ev_push,
  input logic      [           1:0] cd_cnt,
  input logic                       cd_push,
  input logic      [ TxCreditW-1:0] txb_credit,
  input logic                       txb_reserve,
  input logic      [     BeatW-1:0] txb_reserve_n,
  input logic      [ TxCreditW-1:0] txb_resv,                   // places reserved, data not yet in
  input logic                       it_valid,                   // the D1 item
  // A reset's channel: kind, op, dir and chan of the item are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input dma_item_t                  it_item,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       cont_valid,                 // a receive continuation waits
  input logic      [     ChanW-1:0] cont_chan,
  input logic                       cfg_gnt,
  input logic                       cfg_rvalid
);
  logic dup, clear, clear_busy;
  int unsigned pending_q;

  // A channel's reset rewrites its state: its service must have ended (the reset's
  // quiesce waits for it) and no continuation may write its old state back.
  assign clear = it_valid && (it_item.kind == ItCmd) && (it_item.op == DmaClear);
  always_comb begin
    clear_busy = cont_valid && !it_item.dir && (cont_chan == it_item.chan);
    for (int i = 0; i < SvcEntries; i++) begin
      if (tb_valid[i] && (tb_dir[i] == it_item.dir) && (tb_chan[i] == it_item.chan)) begin
        clear_busy = 1'b1;
      end
    end
  end

  always_comb begin
    dup = 1'b0;
    for (int i = 0; i < SvcEntries; i++) begin
      if (tb_valid[i] && (tb_dir[i] == pop_dir) && (tb_chan[i] == pop_chan)) begin
        dup = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= 0;
    end else begin
      pending_q <= pending_q + (cfg_gnt ? 1 : 0) - (cfg_rvalid ? 1 : 0);
    end
  end

  a_one_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_pop |-> !dup);
  a_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_pop |-> !tb_valid[free_idx]);
  a_ctl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_push |-> ctl_cnt < 2'd2);
  a_ev_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_push |-> ev_cnt < 2'd2);
  a_cd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cd_push |-> cd_cnt < 2'd2);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txb_credit <= TxCreditW'(TxBufDepth));
  a_reserve_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      txb_reserve |-> TxCreditW'(txb_reserve_n) <= txb_credit);
  a_reserve_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_valid == '0 |-> txb_resv == '0);
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |-> !clear_busy);
  a_answer_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rvalid |-> pending_q != 0);
  a_answer_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_gnt |-> ##3 cfg_rvalid);
endmodule
