// Checker bound to mdh_dma_svc: D3 writes only its own service's table entry, and a
// transmit read fits the pool's free words, the region's wrap and the burst before
// the credit clamp shortens it. Simulation only.
module mdh_dma_svc_chk
  import mdh_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  // D3 table write.
  input logic                  d3_wr,
  input logic [   SvcIdxW-1:0] d3_idx,
  input logic                  d3_dir,
  input logic [     ChanW-1:0] d3_chan,
  input logic [SvcEntries-1:0] tb_valid,
  input logic [SvcEntries-1:0] tb_done,
  input logic                  tb_dir    [SvcEntries],
  input logic [     ChanW-1:0] tb_chan   [SvcEntries],
  // D3 transmit length, before the credit.
  input logic                  tx_d3,
  input logic                  tx_hdr,
  input logic [   RegionW-1:0] tx_n,
  input logic [   RegionW-1:0] tx_free,
  input logic [   RegionW-1:0] tx_to_wrap,
  input logic [   RegionW-1:0] tx_left,
  // D4 transmit read.
  input logic                  tx_read,
  input logic [     BeatW-1:0] tx_read_n,
  input logic [     BeatW-1:0] tx_terms_n
);
  a_d3_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d3_wr |-> tb_valid[d3_idx] && !tb_done[d3_idx] && (tb_dir[d3_idx] == d3_dir) &&
          (tb_chan[d3_idx] == d3_chan));
  a_tx_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_d3 && (tx_n != '0) |-> (RegionW'(tx_hdr) + tx_n <= tx_free) && (tx_n <= tx_to_wrap) &&
          (tx_n <= tx_left) && (tx_n <= RegionW'(MaxBurst)));
  a_tx_read_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_read |-> (tx_read_n != '0) && (tx_read_n <= tx_terms_n));
endmodule
