// Two-flop synchronizer for single bits or Gray codes only; the first stage is
// named sync_meta_q so constraints can find it.
module mdh_sync_2ff #(
  parameter int unsigned Width = 1,
  parameter logic [Width-1:0] ResetVal = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] async_i,
  output logic [Width-1:0] sync_o
);
  (* ASYNC_REG = "TRUE" *)logic [Width-1:0] sync_meta_q;
  (* ASYNC_REG = "TRUE" *)logic [Width-1:0] sync_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sync_meta_q <= ResetVal;
      sync_out_q  <= ResetVal;
    end else begin
      sync_meta_q <= async_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_o = sync_out_q;
endmodule
