// Synchronous FIFO in flops taking up to two entries per cycle (entry 0 first) and
// giving one; Depth a power of two, show-ahead read. The writer checks count_o.
module mdh_fifo_w2 #(
  parameter  int unsigned Width = 8,
  parameter  int unsigned Depth = 8,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push0_i,
  input  logic [Width-1:0] data0_i,
  input  logic             push1_i,  // after entry 0 of the same cycle, if any
  input  logic [Width-1:0] data1_i,
  input  logic             pop_i,
  output logic             valid_o,
  output logic [Width-1:0] data_o,
  output logic [ CntW-1:0] count_o
);
  localparam int unsigned AddrW = $clog2(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [AddrW-1:0] wr_q, rd_q;
  logic [CntW-1:0] count_q;
  logic pop;

  assign valid_o = (count_q != '0);
  assign pop = pop_i && valid_o;
  assign data_o = mem_q[rd_q];
  assign count_o = count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      wr_q <= wr_q + AddrW'(push0_i) + AddrW'(push1_i);
      if (pop) rd_q <= rd_q + AddrW'(1);
      count_q <= count_q + CntW'(push0_i) + CntW'(push1_i) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push0_i) mem_q[wr_q] <= data0_i;
    if (push1_i) mem_q[wr_q+AddrW'(push0_i)] <= data1_i;
  end
endmodule
