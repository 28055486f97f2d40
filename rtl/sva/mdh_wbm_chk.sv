// Checker bound to mdh_wbm: Wishbone B4 pipelined master rules (STB within
// CYC, a stalled request held, CYC only while a beat is offered or answered,
// WE stable while responses are outstanding), at most four transactions,
// queues never overflow. Simulation only.
module mdh_wbm_chk (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        cyc,
  input logic        stb,
  input logic        we,
  input logic [31:0] adr,
  input logic [31:0] dat,
  input logic [ 3:0] sel,
  input logic        ack,
  input logic        err,
  input logic        stall,
  input logic [ 6:0] out_beats,
  input logic [ 2:0] ot_cnt,
  input logic [ 2:0] wk_cnt,
  input logic        wk_push,
  input logic        wk_pop,
  input logic [ 3:0] fen_cnt,
  input logic        dma_fen_push
);
  a_stb_in_cyc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stb |-> cyc);
  a_stall_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stb && stall |=> stb && $stable(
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
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack || err |-> out_beats != '0);
  a_ack_xor_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack && err));
  a_we_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      we
  ) |-> ($past(
      out_beats
  ) == '0));
  a_four_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ot_cnt <= 3'd4);
  a_work_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_push |-> (wk_cnt < 3'd4) || wk_pop);
  a_fenced_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_fen_push |-> fen_cnt < 4'd8);
endmodule
