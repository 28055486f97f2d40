// Reset synchronizer: asserts with the asynchronous input, releases two clocks
// after it, in the destination domain. Downstream flops reset synchronously.
module mdh_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);
  (* ASYNC_REG = "TRUE" *)logic rst_meta_q;
  (* ASYNC_REG = "TRUE" *)logic rst_out_q;

  // The only asynchronous reset in the design: it must assert without a clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_no = rst_out_q;
endmodule
