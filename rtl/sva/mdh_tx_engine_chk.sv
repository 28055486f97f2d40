// Checker bound to mdh_tx_engine: the interlock (no channel twice in T3..T9, no
// wait for another highway), one byte per request in order and none for a fill,
// held handshakes, and what commands may do to open frames and running channels.
module mdh_tx_engine_chk
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [6:0] valid_i,  // T3..T9 items using a context
  input logic [6:0][ChanW-1:0] chan_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] byte_valid_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] byte_ready_i,
  input logic hold_full_i,
  input logic hold_push_i,
  input logic fill_out_i,  // a fill request leaves T9
  input logic ev_valid_i,
  input logic ev_ready_i,
  input event_t ev_data_i,
  // T7: a context item, its state before and after, and what ends a frame at once.
  input logic sym_valid_i,
  input tx_state_e sym_state_in_i,
  input tx_state_e sym_state_out_i,
  input logic sym_cut_i,  // a reset or abort token, or an abort going out
  input logic [LenW-1:0] sym_skip_remain_i,
  input logic sym_tok_i,
  input cmd_op_e sym_op_i,
  input tx_ctx_t sym_ctx_in_i,
  input tx_ctx_t sym_ctx_out_i,
  input logic sym_sent_i,  // the item counts a frame as sent
  input logic sym_abort_i,  // the item puts the abort 0xFE into the accumulator
  // T2: the head of the hold buffer, and what T3..T9 hold
  input logic head_valid_i,
  input logic head_pop_i,
  input logic head_ctx_i,
  input logic head_tok_i,
  input logic [ChanW-1:0] head_chan_i,
  input logic [HwyW-1:0] head_hwy_i,
  input logic [6:0] tok_i,
  input logic [6:0][HwyW-1:0] hwy_i
);
  logic dup;
  always_comb begin
    dup = 1'b0;
    for (int i = 0; i < 7; i++) begin
      for (int j = i + 1; j < 7; j++) begin
        if (valid_i[i] && valid_i[j] && chan_i[i] == chan_i[j]) dup = 1'b1;
      end
    end
  end

  a_interlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dup)
  else $error("tx: one channel twice in T3..T9");
  // Every byte finds room: at most two bytes per highway are ever outstanding.
  a_byte_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (byte_valid_i & ~byte_ready_i) == '0)
  else $error("tx byte FIFO full");
  a_no_fill_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_out_i |-> (byte_valid_i == '0))
  else $error("tx: a byte pushed for a fill request");
  a_hold_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_push_i |-> !hold_full_i)
  else $error("tx hold buffer overflow");
  a_ev_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ev_valid_i && !ev_ready_i) |=> (ev_valid_i && $stable(
      ev_data_i
  )))
  else $error("tx event not held while stalled");
  // A stop takes effect between frames: a skip finishes first (its last step may stop
  // the channel), and a frame in DATA ends only by an abort.
  a_stop_after_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sym_valid_i && sym_state_in_i == TxSkip && sym_state_out_i == TxStopped && !sym_cut_i
        |-> sym_skip_remain_i == '0)
  else $error("tx: a stop ended a skip early");
  a_stop_not_in_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sym_valid_i && sym_state_in_i == TxData && sym_state_out_i == TxStopped |-> sym_cut_i)
  else $error("tx: a stop cut a frame");

  // An open frame (DATA, FCS, CLOSE) ends counted as sent (closing flag or abort), or
  // by a reset that appends the abort: it never goes out whole uncounted.
  logic open_in, open_out;
  assign open_in  = sym_state_in_i inside {TxData, TxFcs, TxClose};
  assign open_out = sym_state_out_i inside {TxData, TxFcs, TxClose};
  a_open_frame_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sym_valid_i && open_in && !open_out
        |-> sym_tok_i ? (sym_op_i == CmdReset && sym_abort_i) : sym_sent_i)
  else $error("tx: an open frame ended without being counted or aborted");
  // A start on a running channel changes nothing.
  a_start_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sym_valid_i && sym_tok_i && sym_op_i == CmdStart && sym_ctx_in_i.state != TxStopped
        |-> sym_ctx_out_i == sym_ctx_in_i)
  else $error("tx: a start changed a running channel");
  // The head waits only behind a token or its own highway's request of its channel;
  // one from another highway (a map violation) sends it on without its context.
  logic meet_tok, meet_own, meet_other;
  always_comb begin
    meet_tok   = 1'b0;
    meet_own   = 1'b0;
    meet_other = 1'b0;
    for (int i = 0; i < 7; i++) begin
      if (valid_i[i] && head_ctx_i && chan_i[i] == head_chan_i) begin
        if (tok_i[i] || head_tok_i) meet_tok = 1'b1;
        else if (hwy_i[i] == head_hwy_i) meet_own = 1'b1;
        else meet_other = 1'b1;
      end
    end
  end
  a_wait_own_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_i && !head_pop_i |-> (meet_tok || meet_own) && !meet_other)
  else $error("tx: the hold buffer head waits for another highway");
  a_other_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_i && head_pop_i && meet_other |=> !valid_i[0])
  else $error("tx: a request met by another highway's request read its context");
  c_wait_token :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_valid_i && !head_pop_i && meet_tok);
  c_wait_own :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_i && !head_pop_i && meet_own && !meet_tok);
  c_other_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_valid_i && head_pop_i && meet_other);
endmodule
