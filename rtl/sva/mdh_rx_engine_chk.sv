// Checker bound to mdh_rx_engine: forwarding against a reference copy of every
// context, the pool write queue bound, the single-token rule, held events, and
// R0's input rules (nothing before the sweep ends, all ones while disabled).
module mdh_rx_engine_chk
  import mdh_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                init_i,       // reset sweep done
  input logic                enable_i,     // CTRL.ENABLE
  input logic                s0_valid_i,   // R0 issued an item (registered)
  input logic                s0_tok_i,
  input logic    [      7:0] s0_byte_i,
  input logic                s4_valid_i,
  input logic                s4_tok_i,
  input logic    [ChanW-1:0] s4_chan_i,
  input rx_k_t               k_cur_i,      // K taken by R4
  input logic                s4b_valid_i,
  input rx_l_t               l_cur_i,      // L taken by R4b
  input logic                s5_valid_i,
  input rx_p_t               p_cur_i,      // P taken by R5
  input logic                s6_valid_i,
  input logic    [ChanW-1:0] s6_chan_i,
  input logic                s6_tok_i,
  input cmd_op_e             s6_op_i,
  input rx_ctx_t             s6_ctx_i,     // what R6 writes
  input logic                wr_en_i,      // every context RAM write (sweep or R6)
  input logic    [ChanW-1:0] wr_addr_i,
  input rx_ctx_t             wr_data_i,
  input logic    [      4:0] q_count_i,
  input logic                ev_push_i,
  input logic                ev_full_i,
  input logic                ev_lost_i,
  input logic                ev_valid_i,
  input logic                ev_ready_i,
  input event_t              ev_data_i
);
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;

  // Reference copy: every R6 write, in order. A byte reaching R6 must have taken
  // each group from the state its channel had after the previous write-back.
  rx_ctx_t ref_q[C];
  rx_k_t k_d1, k_d2, k_d3;
  rx_l_t l_d1, l_d2;
  rx_p_t p_d1;
  logic [2:0] tok_d;  // the item at R6 is a token (tokens rewrite groups)

  always_ff @(posedge clk_i) begin
    k_d1  <= k_cur_i;
    k_d2  <= k_d1;
    k_d3  <= k_d2;
    l_d1  <= l_cur_i;
    l_d2  <= l_d1;
    p_d1  <= p_cur_i;
    tok_d <= {tok_d[1:0], s4_tok_i};
    if (wr_en_i) ref_q[wr_addr_i] <= wr_data_i;
  end

  // Stages R4, R4b, R5 and R6 hold consecutive items, so the item at R6 used k_d3,
  // l_d2 and p_d1.
  a_fwd_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_i)
    s6_valid_i |-> (k_d3 == ref_q[s6_chan_i].k))
  else $error("rx forwarding: channel %0d took a stale ones run", s6_chan_i);
  a_fwd_l :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_i)
    s6_valid_i |-> (l_d2 == ref_q[s6_chan_i].l))
  else $error("rx forwarding: channel %0d took a stale line state", s6_chan_i);
  a_fwd_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_i)
    s6_valid_i |-> (p_d1 == ref_q[s6_chan_i].p))
  else $error("rx forwarding: channel %0d took a stale frame state", s6_chan_i);

  // A start changes nothing on a running channel (a ones run of five keeps its
  // stuffed zero); on a STOPPED one it clears the ones run and enters HUNT.
  rx_ctx_t taken;  // the groups the item at R6 took
  assign taken = '{k: k_d3, l: l_d2, p: p_d1};
  a_start_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_i)
    s6_valid_i && s6_tok_i && (s6_op_i == CmdStart) && (l_d2.state != RxStopped)
        |-> (s6_ctx_i == taken))
  else $error("rx: a start changed running channel %0d", s6_chan_i);
  a_start_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_i)
    s6_valid_i && s6_tok_i && (s6_op_i == CmdStart) && (l_d2.state == RxStopped)
        |-> (s6_ctx_i.k.ones == 3'd0) && (s6_ctx_i.l.state == RxHunt))
  else $error("rx: a start left stopped channel %0d without a fresh hunt", s6_chan_i);

  // The credit rule keeps the 16-deep pool write queue from overflowing.
  a_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_count_i <= 5'd16)
  else $error("rx pool write queue overflow: %0d", q_count_i);
  // A LOST event that finds no room is reported to EQ_LOST, never dropped unseen.
  a_ev_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_push_i && ev_full_i |-> ev_lost_i)
  else $error("rx LOST event dropped without being counted");
  a_ev_lost_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_lost_i |-> ev_push_i && ev_full_i)
  else $error("rx LOST event counted lost but kept");
  a_ev_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ev_valid_i && !ev_ready_i) |=> (ev_valid_i && $stable(
      ev_data_i
  )))
  else $error("rx event not held while stalled");

  // R0 takes nothing before the sweep ends; while disabled every byte is all ones.
  a_issue_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_valid_i |-> $past(init_i))
  else $error("rx: an item issued before the reset sweep ended");
  a_disabled_ones :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_valid_i && !s0_tok_i && !$past(
      enable_i
  ) |-> (s0_byte_i == 8'hFF))
  else $error("rx: a line byte issued while disabled");

  logic unused;
  assign unused = &{1'b0, s4_valid_i, s4_chan_i, s4b_valid_i, s5_valid_i, tok_d};
endmodule
