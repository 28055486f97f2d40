// Checker bound to mdh_buf_pool: the engine's port never waits, read data
// arrive two cycles after acceptance, one access per cycle. Simulation only.
module mdh_buf_pool_chk #(
  parameter bit WrFirst = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic wr_valid,
  input logic wr_ready,
  input logic rd_valid,
  input logic rd_ready,
  input logic rvalid
);
  a_engine_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) WrFirst ? wr_ready : rd_ready);
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_valid && wr_ready && rd_valid && rd_ready));
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, 2
  ) |-> (rvalid == $past(
      rd_valid && rd_ready, 2
  )));
endmodule
