// Receive pool write queue: takes up to two writes per cycle (an octet and a
// status word), drains one per cycle into the pool in order.
module mdh_rx_poolq
  import mdh_pkg::*;
#(
  parameter  int unsigned Depth = 16,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic wr0_i,
  input logic [PoolAddrW-1:0] addr0_i,
  input logic [31:0] data0_i,
  input logic [3:0] be0_i,
  input logic wr1_i,  // status word: always after wr0 of the same cycle
  input logic [PoolAddrW-1:0] addr1_i,
  input logic [31:0] data1_i,
  output logic [CntW-1:0] count_o,
  mdh_poolwr_if.src pool
);
  typedef struct packed {
    logic [PoolAddrW-1:0] addr;
    logic [31:0]          data;
    logic [3:0]           be;
    logic                 tag;
  } entry_t;

  entry_t e0, e1, head;

  assign e0 = '{addr: addr0_i, data: data0_i, be: be0_i, tag: 1'b0};
  assign e1 = '{addr: addr1_i, data: data1_i, be: 4'hF, tag: 1'b1};

  mdh_fifo_w2 #(
    .Width($bits(entry_t)),
    .Depth(Depth)
  ) u_fifo (
    .clk_i,
    .rst_ni,
    .push0_i(wr0_i),
    .data0_i(e0),
    .push1_i(wr1_i),
    .data1_i(e1),
    .pop_i  (pool.ready),
    .valid_o(pool.valid),
    .data_o (head),
    .count_o
  );

  assign pool.addr = head.addr;
  assign pool.data = head.data;
  assign pool.be   = head.be;
  assign pool.tag  = head.tag;
endmodule
