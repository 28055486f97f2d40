// Synchronous FIFO in flops, Depth a power of two; show-ahead read (data valid
// with valid_o). A push while full is dropped. Storage is not reset; pointers are.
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
  assign full_o = (count_o == CntW'(Depth));

  mdh_fifo_w2 #(
    .Width(Width),
    .Depth(Depth)
  ) u_fifo (
    .clk_i,
    .rst_ni,
    .push0_i(push_i && !full_o),
    .data0_i(data_i),
    .push1_i(1'b0),
    .data1_i(data_i),
    .pop_i,
    .valid_o,
    .data_o,
    .count_o
  );
endmodule
