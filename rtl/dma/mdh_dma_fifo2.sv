// Two-entry flop FIFO for the DMA's outputs (control ops, events, command
// completions); the pipeline reserves a place before it pushes.
module mdh_dma_fifo2 #(
  parameter int unsigned Width = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [Width-1:0] data_i,
  output logic             valid_o,
  output logic [Width-1:0] data_o,
  input  logic             ready_i,
  output logic [      1:0] cnt_o
);
  logic [Width-1:0] mem_q[2];
  logic rd_q, wr_q;
  logic [1:0] cnt_q;
  logic pop;

  assign pop = valid_o && ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q  <= 1'b0;
      wr_q  <= 1'b0;
      cnt_q <= '0;
    end else begin
      if (push_i) begin
        wr_q <= !wr_q;
      end
      if (pop) begin
        rd_q <= !rd_q;
      end
      cnt_q <= cnt_q + 2'(push_i) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_q] <= data_i;
    end
  end

  assign valid_o = cnt_q != 2'd0;
  assign data_o  = mem_q[rd_q];
  assign cnt_o   = cnt_q;
endmodule
