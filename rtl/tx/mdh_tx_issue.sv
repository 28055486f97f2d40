// Transmit stage T0: round robin over the highways' requests (one timeslot
// ahead); command tokens take a cycle with no request pending.
module mdh_tx_issue
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic credit_i,  // room in the T2 hold buffer
  input logic tok_ok_i,  // no token in flight and room for its completion
  mdh_hwy_tx_if.eng hwy,  // request side only
  mdh_stream_if.snk tok,
  output logic valid_o,
  output logic is_tok_o,
  output cmd_t tok_o,
  output logic [HwyW-1:0] hwy_o,
  output logic [SlotW-1:0] slot_o,
  output logic frame_start_o,
  output logic line_ok_o,
  output logic fill_o  // made in the core for a lane that is down: no byte
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;

  logic gnt_valid, take_req, take_tok;
  logic [HwyW-1:0] gnt_idx;

  mdh_rr_arb #(
    .N(H)
  ) u_arb (
    .clk_i,
    .rst_ni,
    .req_i      (hwy.req_valid),
    .advance_i  (take_req),
    .gnt_valid_o(gnt_valid),
    .gnt_idx_o  (gnt_idx)
  );

  // Requests first: they are due one timeslot ahead; tokens are rare.
  assign take_req = gnt_valid && credit_i;
  assign take_tok = tok.valid && tok_ok_i && !gnt_valid && credit_i;

  always_comb begin
    hwy.req_ready = '0;
    if (take_req) hwy.req_ready[gnt_idx] = 1'b1;
  end
  assign tok.ready = take_tok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      is_tok_o <= 1'b0;
    end else begin
      valid_o  <= take_req || take_tok;
      is_tok_o <= take_tok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_tok) tok_o <= tok.data;
    if (take_req) begin
      hwy_o <= gnt_idx;
      slot_o <= hwy.req_data[gnt_idx].slot;
      frame_start_o <= hwy.req_data[gnt_idx].frame_start;
      line_ok_o <= hwy.req_data[gnt_idx].line_ok;
      fill_o <= hwy.req_data[gnt_idx].fill;
    end
  end
endmodule
