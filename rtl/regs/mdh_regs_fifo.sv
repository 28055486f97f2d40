// Small synchronous flop FIFO for the register unit (command FIFO, event staging).
// Depth a power of two; storage unreset (qualified by the count), pointers reset.
module mdh_regs_fifo #(
  parameter  int unsigned Depth  = 8,
  parameter  type         data_t = logic,
  localparam int unsigned PtrW   = $clog2(Depth)
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  push_i,       // ignored while full
  input  data_t push_data_i,
  input  logic  pop_i,        // ignored while empty
  output data_t head_o,
  output logic  empty_o,
  output logic  full_o
);
  data_t mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [PtrW:0] count_q;
  logic do_push, do_pop;

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == (PtrW + 1)'(Depth));
  assign head_o  = mem_q[rd_ptr_q];
  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(do_push) - (PtrW + 1)'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end
endmodule
