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
  localparam int unsigned AddrW = $clog2(Depth);

  typedef struct packed {
    logic [PoolAddrW-1:0] addr;
    logic [31:0]          data;
    logic [3:0]           be;
    logic                 tag;
  } entry_t;

  entry_t mem_q[Depth];
  logic [AddrW-1:0] wr_q, rd_q;
  logic [CntW-1:0] count_q;
  logic pop;
  entry_t e0, e1;

  assign e0 = '{addr: addr0_i, data: data0_i, be: be0_i, tag: 1'b0};
  assign e1 = '{addr: addr1_i, data: data1_i, be: 4'hF, tag: 1'b1};
  assign pop = pool.valid && pool.ready;
  assign count_o = count_q;

  assign pool.valid = (count_q != '0);
  assign pool.addr = mem_q[rd_q].addr;
  assign pool.data = mem_q[rd_q].data;
  assign pool.be = mem_q[rd_q].be;
  assign pool.tag = mem_q[rd_q].tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      wr_q <= wr_q + AddrW'(wr0_i) + AddrW'(wr1_i);
      rd_q <= rd_q + AddrW'(pop);
      count_q <= count_q + CntW'(wr0_i) + CntW'(wr1_i) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr0_i) mem_q[wr_q] <= e0;
    if (wr1_i) mem_q[wr_q+AddrW'(wr0_i)] <= e1;
  end
endmodule
