// Checker bound to mdh_dma: at most one service per channel in flight, none at a
// channel's reset, output FIFOs never pushed full, every step answered once and in
// the order it reached D1 (kicks aside), the register window answers three cycles
// after its grant, and the transmit buffer never over-committed and all given back
// when no service is in flight. Simulation only.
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
  input logic      [           2:0] cd_cnt,
  input logic                       cd0_push,                   // step answers, cd0 first
  input dma_cmd_t                   cd0,
  input logic                       cd1_push,
  input dma_cmd_t                   cd1,
  input dma_pend_e                  pend,                       // the D1 item's pending step
  input logic                       pend_wr,                    // ... answered or replaced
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(cd_cnt) + 32'(cd0_push) + 32'(cd1_push) <= 32'd4);
  a_cd_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cd1_push |-> cd0_push);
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
  ////// Step answers //////
  function automatic dma_pend_e pend_of(dma_op_e op);
    case (op)
      DmaStop:  return PendStop;
      DmaDrain: return PendDrain;
      DmaAbort: return PendAbort;
      default:  return PendNone;
    endcase
  endfunction

  logic d1_cmd, d1_rec;
  assign d1_cmd = it_valid && (it_item.kind == ItCmd);
  assign d1_rec = d1_cmd && (it_item.op != DmaKick);

  // Start and clear never find a pending step (a reset's quiesce comes first); any other
  // step but a kick that finds one answers it first, with its op.
  a_no_pend_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d1_cmd && (it_item.op inside {DmaStart, DmaClear}) |-> pend == PendNone);
  a_replaced_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d1_rec && pend != PendNone |-> cd0_push && pend_of(
      cd0.op
  ) == pend && pend_wr);
  // A stop, drain or abort is answered only by what clears its pending flag.
  a_pend_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cd0_push && pend_of(
      cd0.op
  ) != PendNone |-> pend == pend_of(
      cd0.op
  ) && pend_wr);
  a_pend_answer1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cd1_push |-> pend_of(
      cd1.op
  ) == PendNone && cd1.op != DmaKick);

  // Per channel and direction, the steps taken at D1 and not yet answered, oldest
  // first. All answers of a cycle are the D1 item's, so one key changes per cycle.
  localparam int unsigned Keys = 2 * mdh_cfg_pkg::NumChannels;
  localparam int unsigned OrdDepth = 4;
  dma_op_e ord_op_q[Keys][OrdDepth];
  logic [1:0] ord_rd_q[Keys];
  logic [2:0] ord_n_q[Keys];
  logic [ChanW:0] key;
  logic ans0, ans1;
  dma_op_e exp0, exp1;
  logic have0, have1;

  assign key  = {it_item.dir, it_item.chan};
  assign ans0 = cd0_push && (cd0.op != DmaKick);
  assign ans1 = cd1_push && (cd1.op != DmaKick);

  // The i-th oldest unanswered step of the key, counting the one D1 takes now.
  always_comb begin
    logic [2:0] n;
    logic [1:0] rd;
    n = ord_n_q[key];
    rd = ord_rd_q[key];
    have0 = (n > 3'd0) || d1_rec;
    exp0 = (n > 3'd0) ? ord_op_q[key][rd] : it_item.op;
    have1 = (n > 3'd1) || ((n == 3'd1) && d1_rec);
    exp1 = (n > 3'd1) ? ord_op_q[key][rd+2'd1] : it_item.op;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) begin
        ord_rd_q[k] <= '0;
        ord_n_q[k]  <= '0;
      end
    end else if (it_valid) begin
      if (d1_rec) ord_op_q[key][ord_rd_q[key]+ord_n_q[key][1:0]] <= it_item.op;
      ord_rd_q[key] <= ord_rd_q[key] + 2'(ans0) + 2'(ans1);
      ord_n_q[key]  <= ord_n_q[key] + 3'(d1_rec) - 3'(ans0) - 3'(ans1);
    end
  end

  a_answer_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cd0_push |-> {cd0.dir, cd0.chan} == key) and (cd1_push |-> {cd1.dir, cd1.chan} == key));
  a_answer_order0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ans0 |-> it_valid && have0 && cd0.op == exp0);
  a_answer_order1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans1 |-> ans0 && have1 && cd1.op == exp1);
  a_steps_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_rec |-> 32'(ord_n_q[key]) < OrdDepth);
endmodule
