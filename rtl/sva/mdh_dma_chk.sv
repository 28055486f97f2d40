// Checker bound to mdh_dma: at most one service per channel in flight, output
// FIFOs never pushed full, the register window answers in order, and the
// transmit buffer never over-committed. Simulation only.
module mdh_dma_chk
  import mdh_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  sel_pop,
  input logic [   SvcIdxW-1:0] free_idx,
  input logic                  pop_dir,
  input logic [     ChanW-1:0] pop_chan,
  input logic [SvcEntries-1:0] tb_valid,
  input logic                  tb_dir    [SvcEntries],
  input logic [     ChanW-1:0] tb_chan   [SvcEntries],
  input logic [           1:0] ctl_cnt,
  input logic                  ctl_push,
  input logic [           1:0] ev_cnt,
  input logic                  ev_push,
  input logic [           1:0] cd_cnt,
  input logic                  cd_push,
  input logic [ TxCreditW-1:0] txb_credit,
  input logic                  cfg_gnt,
  input logic                  cfg_rvalid
);
  logic dup;
  int unsigned pending_q;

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
  a_answer_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rvalid |-> pending_q != 0);
endmodule
