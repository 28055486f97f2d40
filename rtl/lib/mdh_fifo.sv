// Synchronous FIFO in flops, Depth a power of two; show-ahead read (data valid
// with valid_o). Storage is not reset; pointers are.
module mdh_fifo #(
  parameter  int unsigned Width = 8,
  parameter  int unsigned Depth = 4,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [Width-1:0] data_i,
  output logic             full_o,
  input  logic             pop_i,
  output logic             valid_o,
  output logic [Width-1:0] data_o,
  output logic [ CntW-1:0] count_o
);
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [AddrW-1:0] wr_q, rd_q;
  logic [CntW-1:0] count_q;
  logic push, pop;

  assign full_o = (count_q == CntW'(Depth));
  assign valid_o = (count_q != '0);
  assign push = push_i && !full_o;
  assign pop = pop_i && valid_o;
  assign data_o = mem_q[rd_q];
  assign count_o = count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      if (push) wr_q <= wr_q + AddrW'(1);
      if (pop) rd_q <= rd_q + AddrW'(1);
      count_q <= count_q + CntW'(push) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_q] <= data_i;
  end
endmodule
