// Checker bound to mdh_hwy_lane: FIFO pushes never find a full FIFO, transmit
// bookkeeping invariants, no TXF underflow while ALIGNED, core-side streams hold,
// core halves leave reset after the highway half and find the FIFOs empty.
module mdh_hwy_lane_chk
  import mdh_pkg::*;
(
  input logic           hw_clk_i,
  input logic           hw_rst_ni,
  input logic           word_push_i,
  input logic           rx_wr_ready_i,
  input logic           req_push_i,
  input logic           req_wr_ready_i,
  input logic           ufl_i,
  input logic           aligned_i,
  input logic           aligned_next_i,
  input logic           tx_busy_i,
  input logic     [1:0] pend_i,
  input logic           expect_i,
  input logic           resync_i,
  input logic           clk_i,
  input logic           rst_ni,
  input logic           rx_valid_i,
  input logic           rx_ready_i,
  input rx_word_t       rx_data_i,
  input logic           req_valid_i,
  input logic           req_ready_i,
  input tx_req_t        req_data_i,
  input logic           byte_ready_i,
  input logic           lane_up_i,
  input logic           lane_rst_ni
);
  // Bit-clock domain.
  a_rx_no_overflow :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) word_push_i |-> rx_wr_ready_i)
  else $error("receive word pushed into a full FIFO");
  a_req_no_overflow :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) req_push_i |-> req_wr_ready_i)
  else $error("transmit request pushed into a full FIFO");
  a_no_ufl_aligned :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) ufl_i |-> !aligned_i)
  else $error("transmit FIFO underflow while ALIGNED");
  a_pend_max :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) pend_i <= 2'd1)
  else $error("more than one transmit request outstanding");
  a_resync_no_expect :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) resync_i |-> !expect_i)
  else $error("a byte expected while resynchronising");
  a_expect_pend :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni) !resync_i |-> (pend_i == 2'(expect_i)))
  else $error("outstanding requests disagree with the expected byte");
  a_aligned_balanced :
  assert property (@(posedge hw_clk_i) disable iff (!hw_rst_ni)
      !aligned_i && aligned_next_i |-> !tx_busy_i)
  else $error("ALIGNED entered with stale transmit bytes in flight");

  // Core domain.
  a_rx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_i && !rx_ready_i |=> rx_valid_i && $stable(
      rx_data_i
  ))
  else $error("receive word not held while stalled");
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_i |=> req_valid_i && $stable(
      req_data_i
  ))
  else $error("transmit request not held while stalled");
  a_req_not_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !req_data_i.fill)
  else $error("a fill request from the line");

  // Reset handshake: the core halves follow lane_up, which follows the highway reset.
  a_core_rst_after_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rst_ni |-> $past(lane_up_i))
  else $error("a core-side FIFO half left reset before lane_up");
  // The highway half was reset, so the first pointers synchronised show empty FIFOs
  // (the first highway push comes eight bit times after its reset).
  a_core_rst_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      lane_rst_ni
  ) |-> (!rx_valid_i && !req_valid_i && byte_ready_i) [* 4])
  else $error("FIFOs not empty when their core halves left reset");
endmodule
