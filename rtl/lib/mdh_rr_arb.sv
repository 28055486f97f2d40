// Round-robin arbiter: grants one requester per cycle when advance_i, starting
// after the last grant. Two priority searches (masked, then all), no loops over RAM.
module mdh_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [   N-1:0] req_i,
  input  logic            advance_i,    // the grant is taken this cycle
  output logic            gnt_valid_o,
  output logic [IdxW-1:0] gnt_idx_o
);
  logic [N-1:0] mask_q;  // requesters after the last grant
  logic [N-1:0] masked;
  logic masked_any, any;
  logic [IdxW-1:0] masked_idx, any_idx;

  assign masked = req_i & mask_q;

  always_comb begin
    masked_any = 1'b0;
    masked_idx = '0;
    any = 1'b0;
    any_idx = '0;
    // Lowest set bit wins in each search.
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) begin
        masked_any = 1'b1;
        masked_idx = IdxW'(i);
      end
      if (req_i[i]) begin
        any = 1'b1;
        any_idx = IdxW'(i);
      end
    end
  end

  assign gnt_valid_o = any;
  assign gnt_idx_o   = masked_any ? masked_idx : any_idx;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && any) begin
      // Next search starts above the granted index.
      for (int i = 0; i < N; i++) begin
        mask_q[i] <= (i > int'(gnt_idx_o));
      end
    end
  end
endmodule
