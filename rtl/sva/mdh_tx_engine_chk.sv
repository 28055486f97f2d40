// Checker bound to mdh_tx_engine: no channel twice in T3..T9 (the interlock),
// one byte per request in order, held handshakes, and a stop that never cuts a
// frame or a skip short.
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
  input logic ev_valid_i,
  input logic ev_ready_i,
  input event_t ev_data_i,
  // T7: a context item, its state before and after, and what ends a frame at once.
  input logic sym_valid_i,
  input tx_state_e sym_state_in_i,
  input tx_state_e sym_state_out_i,
  input logic sym_cut_i,  // a reset or abort token, or an abort going out
  input logic [LenW-1:0] sym_skip_remain_i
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
endmodule
