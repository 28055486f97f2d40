// Receive stage R0: round robin over the highways' receive words and command
// tokens; unpacks a word into four bytes on consecutive cycles (all ones while
// CTRL.ENABLE = 0).
module mdh_rx_issue
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic run_i,  // initialised; before, words are dropped and no token is taken
  input logic enable_i,  // CTRL.ENABLE; while 0 every byte is issued as 0xFF
  input logic credit_i,  // room downstream for one more byte
  input logic tok_ok_i,  // a token may enter (none in flight)
  mdh_hwy_rx_if.eng words,
  mdh_stream_if.snk tok,
  // Issued item, registered: drives the map request.
  output logic valid_o,
  output logic is_tok_o,
  output cmd_t tok_o,
  output logic [HwyW-1:0] hwy_o,
  output logic [SlotW-1:0] slot_o,
  output logic [7:0] byte_o,
  output logic frame_start_o
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;

  // Unpacker: the word being issued, byte by byte.
  logic                held_q;
  rx_word_t            word_q;
  logic     [HwyW-1:0] word_hwy_q;
  logic     [     1:0] idx_q;

  logic                gnt_valid;
  logic     [HwyW-1:0] gnt_idx;
  logic issue_byte, last_byte, load, take_tok;

  mdh_rr_arb #(
    .N(H)
  ) u_arb (
    .clk_i,
    .rst_ni,
    .req_i      (words.valid),
    .advance_i  (load || (!run_i && gnt_valid)),
    .gnt_valid_o(gnt_valid),
    .gnt_idx_o  (gnt_idx)
  );

  assign issue_byte = held_q && credit_i;
  assign last_byte = issue_byte && (idx_q == 2'd3);
  // Load the next word when the unpacker is empty or gives its last byte now.
  assign load = run_i && gnt_valid && (!held_q || last_byte);
  // Tokens use cycles with no byte to issue.
  assign take_tok = run_i && tok.valid && tok_ok_i && !issue_byte && credit_i;

  always_comb begin
    words.ready = '0;
    // While not running, words are taken and dropped so the FIFOs never fill.
    if (load || (!run_i && gnt_valid)) words.ready[gnt_idx] = 1'b1;
  end
  assign tok.ready = take_tok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      idx_q  <= '0;
    end else begin
      if (load) begin
        held_q <= 1'b1;
        idx_q  <= '0;
      end else if (last_byte || !run_i) begin
        held_q <= 1'b0;
      end else if (issue_byte) begin
        idx_q <= idx_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      word_q <= words.data[gnt_idx];
      word_hwy_q <= gnt_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      is_tok_o <= 1'b0;
    end else begin
      valid_o  <= issue_byte || take_tok;
      is_tok_o <= take_tok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_tok) begin
      tok_o <= tok.data;
    end
    if (issue_byte) begin
      hwy_o <= word_hwy_q;
      slot_o <= {word_q.group, idx_q};
      // Disabled: mapped channels see ones as on a highway not aligned, so open frames
      // close with ABORT and no frame is spliced across the disabled time.
      byte_o <= enable_i ? word_q.bytes[idx_q] : 8'hFF;
      frame_start_o <= word_q.frame_start && (idx_q == 2'd0);
    end
  end
  // The highway already turned bytes of an unaligned frame into ones.
  logic unused;
  assign unused = &{1'b0, word_q.aligned};
endmodule
