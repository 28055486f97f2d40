// Checker bound to mdh_cmd: stream handshakes; a reference of the ordering rules per
// channel and direction (running and held command) against every decision of the
// update stage: one CMD_DONE per command, in command order, refusals, no step
// launched for an ended command; a record of every launch (its own sequence numbers)
// against the counted answers: each step answered once and in launch order, the
// entry's counts, no launch while its unit is full, an answer taken only if it is
// the running step's own, the launch FIFO holding an entry at most once. Simulation
// only.
module mdh_cmd_chk
  import mdh_pkg::*;
#(
  parameter int unsigned PostDepth = 16
) (
  input logic clk_i,
  input logic rst_ni,
  input logic cmd_valid,
  input logic cmd_ready,
  input cmd_t cmd_data,
  input logic rx_tok_valid,
  input logic rx_tok_ready,
  input cmd_t rx_tok_data,
  input logic tx_tok_valid,
  input logic tx_tok_ready,
  input cmd_t tx_tok_data,
  input logic rx_done_valid,
  input logic rx_done_ready,
  input cmd_t rx_done_data,
  input logic tx_done_valid,
  input logic tx_done_ready,
  input cmd_t tx_done_data,
  input logic dma_valid,
  input logic dma_ready,
  input dma_cmd_t dma_data,
  input logic dma_done_valid,
  input logic dma_done_ready,
  input dma_cmd_t dma_done_data,
  input logic ev_valid,
  input logic ev_ready,
  input event_t ev_data,
  // Update stage (E3).
  input logic s2_valid,
  input logic [2:0] s2_kind,  // 0 token done, 1 DMA done, 2 launch, 3 command
  input cmd_op_e s2_op,
  input dma_op_e s2_ans_op,  // the DMA op answered
  input logic s2_dir,
  input logic [ChanW-1:0] s2_chan,
  input cmd_ent_t s2_ent,  // entry before the event
  input cmd_ent_t s2_ent_new,  // ... after it
  input logic s2_taken,  // the answer completes the running step's wait
  input logic s2_wr,
  input logic s2_lq,
  input logic s2_tok,
  input logic s2_dma,
  input dma_op_e s2_dma_op,
  input logic [1:0] s2_post_n,
  input cmd_op_e s2_post0_op,
  input cmd_result_e s2_post0_res,
  input cmd_op_e s2_post1_op,
  input logic [$clog2(PostDepth+1)-1:0] post_cnt,
  // Launch FIFOs: push (from W0) and pops.
  input logic lq_push,
  input logic lq_push_dir,
  input logic [ChanW-1:0] lq_push_chan,
  input logic lq_rx_pop,
  input logic [ChanW-1:0] lq_rx_chan,
  input logic lq_tx_pop,
  input logic [ChanW-1:0] lq_tx_chan
);
  localparam int unsigned Keys = 2 * mdh_cfg_pkg::NumChannels;
  localparam int unsigned KeyW = ChanW + 1;

  ////// Handshakes //////
  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));
  a_rx_tok_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_tok_valid && !rx_tok_ready |=> rx_tok_valid && $stable(
      rx_tok_data
  ));
  a_tx_tok_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tok_valid && !tx_tok_ready |=> tx_tok_valid && $stable(
      tx_tok_data
  ));
  a_dma_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid && !dma_ready |=> dma_valid && $stable(
      dma_data
  ));
  a_ev_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_data
  ));
  a_rx_tok_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_tok_valid |-> !rx_tok_data.dir);
  a_tx_tok_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_tok_valid |-> tx_tok_data.dir);
  a_rx_done_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_done_valid |-> !rx_done_data.dir);
  a_tx_done_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_done_valid |-> tx_done_data.dir);
  a_ev_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid |-> ev_data.ev_type == EvCmdDone && !ev_data.fenced && ev_data.info[15:6] == '0
      && ev_data.info[5:4] != 2'd3 && ev_data.info[2:0] inside {CmdStart, CmdStop, CmdAbort, CmdReset, CmdKick});
  a_cmd_op_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid |-> cmd_data.op inside {CmdStart, CmdStop, CmdAbort, CmdReset, CmdKick});
  a_post_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid |-> 32'(post_cnt) + 32'(s2_post_n) <= PostDepth);

  ////// Each token and each DMA step answered once, with its op //////
  logic tok_given_q[Keys];
  cmd_op_e tok_op_q[Keys];
  logic [2:0] dma_given_q[Keys];  // DMA steps given and not answered, kicks aside
  logic [KeyW-1:0] rx_key, tx_key, rx_done_key, tx_done_key, dma_key, done_key;
  logic dma_give, dma_answer;

  assign rx_key = {1'b0, rx_tok_data.chan};
  assign tx_key = {1'b1, tx_tok_data.chan};
  assign rx_done_key = {1'b0, rx_done_data.chan};
  assign tx_done_key = {1'b1, tx_done_data.chan};
  assign dma_key = {dma_data.dir, dma_data.chan};
  assign done_key = {dma_done_data.dir, dma_done_data.chan};
  assign dma_give = dma_valid && dma_ready && (dma_data.op != DmaKick);
  assign dma_answer = dma_done_valid && dma_done_ready && (dma_done_data.op != DmaKick);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) begin
        tok_given_q[k] <= 1'b0;
        dma_given_q[k] <= '0;
      end
    end else begin
      if (rx_done_valid && rx_done_ready) tok_given_q[rx_done_key] <= 1'b0;
      if (tx_done_valid && tx_done_ready) tok_given_q[tx_done_key] <= 1'b0;
      if (rx_tok_valid && rx_tok_ready) begin
        tok_given_q[rx_key] <= 1'b1;
        tok_op_q[rx_key] <= rx_tok_data.op;
      end
      if (tx_tok_valid && tx_tok_ready) begin
        tok_given_q[tx_key] <= 1'b1;
        tok_op_q[tx_key] <= tx_tok_data.op;
      end
      if (dma_give && dma_answer && (dma_key == done_key)) begin
        dma_given_q[dma_key] <= dma_given_q[dma_key];
      end else begin
        if (dma_give) dma_given_q[dma_key] <= dma_given_q[dma_key] + 3'd1;
        if (dma_answer) dma_given_q[done_key] <= dma_given_q[done_key] - 3'd1;
      end
    end
  end

  a_rx_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_done_valid && rx_done_ready |-> tok_given_q[rx_done_key]
      && rx_done_data.op == tok_op_q[rx_done_key]);
  a_tx_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_done_valid && tx_done_ready |-> tok_given_q[tx_done_key]
      && tx_done_data.op == tok_op_q[tx_done_key]);
  a_rx_tok_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_tok_valid && rx_tok_ready |-> !tok_given_q[rx_key]);
  a_tx_tok_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tok_valid && tx_tok_ready |-> !tok_given_q[tx_key]);
  a_dma_answer_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_answer |-> dma_given_q[done_key] != '0 || (dma_give && dma_key == done_key));

  ////// Launch record against the counted answers (E3) //////
  // Each launch gets a sequence number; per channel and direction the token out, the
  // DMA steps out in launch order, and the launches of the running step. An answer is
  // the running step's own if it answers one of those launches.
  localparam int unsigned OutDepth = 4;
  int unsigned seq_q;
  logic ref_tok_n_q[Keys];
  int unsigned ref_tok_seq_q[Keys];
  int unsigned ref_dma_seq_q[Keys][OutDepth];
  dma_op_e ref_dma_op_q[Keys][OutDepth];
  logic [1:0] ref_dma_rd_q[Keys];
  logic [2:0] ref_dma_n_q[Keys];
  logic [2:0] ref_quiesce_n_q[Keys];  // quiesces among the DMA steps out
  logic own_tok_v_q[Keys], own_dma_v_q[Keys];
  int unsigned own_tok_seq_q[Keys], own_dma_seq_q[Keys];
  logic lq_in_q[Keys];
  logic [KeyW-1:0] key;
  logic is_cmd, is_cpl, is_tok_ans, is_dma_ans, is_launch, kick;
  logic exp_taken, new_cmd, dma_launch;
  int unsigned head_seq;
  dma_op_e head_op;

  assign key = {s2_dir, s2_chan};
  assign is_cmd = s2_valid && (s2_kind == 3'd3);
  assign is_tok_ans = s2_valid && (s2_kind == 3'd0);
  assign is_dma_ans = s2_valid && (s2_kind == 3'd1);
  assign is_cpl = is_tok_ans || is_dma_ans;
  assign is_launch = s2_valid && (s2_kind == 3'd2);
  assign kick = is_cmd && (s2_op == CmdKick);
  assign dma_launch = is_launch && s2_dma;
  assign head_seq = ref_dma_seq_q[key][ref_dma_rd_q[key]];
  assign head_op = ref_dma_op_q[key][ref_dma_rd_q[key]];
  assign exp_taken = is_tok_ans ? (own_tok_v_q[key] && ref_tok_n_q[key]
      && own_tok_seq_q[key] == ref_tok_seq_q[key]) : is_dma_ans ? (own_dma_v_q[key]
      && ref_dma_n_q[key] != '0 && own_dma_seq_q[key] == head_seq) : 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q <= 0;
      for (int k = 0; k < int'(Keys); k++) begin
        ref_tok_n_q[k] <= 1'b0;
        ref_dma_rd_q[k] <= '0;
        ref_dma_n_q[k] <= '0;
        ref_quiesce_n_q[k] <= '0;
        own_tok_v_q[k] <= 1'b0;
        own_dma_v_q[k] <= 1'b0;
      end
    end else if (s2_valid) begin
      seq_q <= seq_q + 2;
      if (is_launch && s2_tok) begin
        ref_tok_n_q[key]   <= 1'b1;
        ref_tok_seq_q[key] <= seq_q;
        own_tok_v_q[key]   <= 1'b1;
        own_tok_seq_q[key] <= seq_q;
      end
      if (dma_launch) begin
        ref_dma_seq_q[key][ref_dma_rd_q[key]+ref_dma_n_q[key][1:0]] <= seq_q + 1;
        ref_dma_op_q[key][ref_dma_rd_q[key]+ref_dma_n_q[key][1:0]] <= s2_dma_op;
        ref_dma_n_q[key] <= ref_dma_n_q[key] + 3'd1;
        if (s2_dma_op == DmaQuiesce) ref_quiesce_n_q[key] <= ref_quiesce_n_q[key] + 3'd1;
        own_dma_v_q[key]   <= 1'b1;
        own_dma_seq_q[key] <= seq_q + 1;
      end
      if (is_tok_ans) begin
        ref_tok_n_q[key] <= 1'b0;
        if (exp_taken) own_tok_v_q[key] <= 1'b0;
      end
      if (is_dma_ans && ref_dma_n_q[key] != '0) begin
        ref_dma_rd_q[key] <= ref_dma_rd_q[key] + 2'd1;
        ref_dma_n_q[key]  <= ref_dma_n_q[key] - 3'd1;
        if (head_op == DmaQuiesce) ref_quiesce_n_q[key] <= ref_quiesce_n_q[key] - 3'd1;
        if (exp_taken) own_dma_v_q[key] <= 1'b0;
      end
      // A command starts: the launches out belong to ended commands.
      if (new_cmd) begin
        own_tok_v_q[key] <= 1'b0;
        own_dma_v_q[key] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) lq_in_q[k] <= 1'b0;
    end else begin
      if (lq_rx_pop) lq_in_q[{1'b0, lq_rx_chan}] <= 1'b0;
      if (lq_tx_pop) lq_in_q[{1'b1, lq_tx_chan}] <= 1'b0;
      if (lq_push) lq_in_q[{lq_push_dir, lq_push_chan}] <= 1'b1;
    end
  end

  logic new_can_launch;
  assign new_can_launch = (s2_ent_new.tok_todo && !s2_ent_new.tok_out) ||
      (s2_ent_new.dma_todo && (s2_ent_new.dma_out != CmdDmaOutFull));

  function automatic cmd_ent_t no_counts(cmd_ent_t e);
    cmd_ent_t r;
    r = e;
    r.tok_out = 1'b0;
    r.dma_out = '0;
    r.queued = 1'b0;
    return r;
  endfunction

  // The entry's counts are the launches out; a launch only while its unit has room.
  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid |-> s2_ent.tok_out == ref_tok_n_q[key] && 32'(s2_ent.dma_out) == 32'(ref_dma_n_q[key]));
  a_tok_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_launch && s2_tok |-> !s2_ent.tok_out && !ref_tok_n_q[key]);
  a_dma_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_launch |-> s2_ent.dma_out != CmdDmaOutFull && ref_dma_n_q[key] < 3'd3);
  // An answer only of a launch out, in launch order, the count never below 0.
  a_tok_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_tok_ans |-> ref_tok_n_q[key] && s2_ent.tok_out);
  a_dma_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_dma_ans |-> ref_dma_n_q[key] != '0 && s2_ent.dma_out != '0 && s2_ans_op == head_op);
  // The answer taken is the running step's own launch, and that one is always taken.
  a_taken_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_cpl |-> s2_taken == exp_taken);
  // While a quiesce is out, only further quiesces go to the DMA (kicks aside), so its
  // late answer is never overtaken.
  a_quiesce_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_launch && s2_dma_op != DmaQuiesce |-> ref_quiesce_n_q[key] == '0);
  // Commands never touch the counts; an update that writes nothing changes nothing.
  a_cmd_keeps_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cmd |-> s2_ent_new.tok_out == s2_ent.tok_out && s2_ent_new.dma_out == s2_ent.dma_out);
  a_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && !s2_wr |-> s2_ent_new == s2_ent && !s2_lq);
  // An entry with a launch its counts allow is in the launch FIFO, which holds it once.
  a_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid |-> !new_can_launch || s2_ent_new.queued);
  a_lq_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && s2_lq |-> !s2_ent.queued && s2_ent_new.queued);
  a_lq_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_push |-> !lq_in_q[{
    lq_push_dir, lq_push_chan
  }]);
  a_lq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lq_rx_pop |-> lq_in_q[{
    1'b0, lq_rx_chan
  }]) and(lq_tx_pop |-> lq_in_q[{
    1'b1, lq_tx_chan
  }]));

  ////// Reference of the ordering rules //////
  cmd_op_e ref_run_q[Keys], ref_held_q[Keys];
  cmd_op_e run, held;
  logic supersede;
  // What the rules expect of this event.
  logic [1:0] exp_n;
  cmd_op_e exp_op0, exp_op1;
  cmd_result_e exp_res0;
  logic exp_start;  // a command starts
  cmd_op_e exp_run, exp_held;

  assign run = ref_run_q[key];
  assign held = ref_held_q[key];
  assign supersede = (run != CmdNone) && ((s2_op == CmdReset) ||
      ((s2_op == CmdAbort) && (run == CmdStop)));
  // A command starts (new, superseding, or held behind a command that posts).
  assign new_cmd = (is_cmd && !kick && exp_start) || (is_cpl && s2_post_n != 2'd0 && held != CmdNone);

  always_comb begin
    exp_n = 2'd0;
    exp_op0 = s2_op;
    exp_op1 = held;
    exp_res0 = CmdDoneOk;
    exp_start = 1'b0;
    exp_run = run;
    exp_held = held;
    if (kick) begin
      exp_n = 2'd1;  // posted at once, outside the command order
    end else if (is_cmd) begin
      if (run == CmdNone) begin
        exp_start = 1'b1;
        exp_run   = s2_op;
      end else if (supersede) begin
        exp_n = (held != CmdNone) ? 2'd2 : 2'd1;
        exp_op0 = run;
        exp_res0 = CmdDoneEnded;
        exp_held = CmdNone;
        exp_start = 1'b1;
        exp_run = s2_op;
      end else if (held == CmdNone) begin
        exp_held = s2_op;
      end else begin
        exp_n = 2'd1;
        exp_res0 = CmdDoneRefused;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) begin
        ref_run_q[k]  <= CmdNone;
        ref_held_q[k] <= CmdNone;
      end
    end else if (is_cmd && !kick) begin
      ref_run_q[key]  <= exp_run;
      ref_held_q[key] <= exp_held;
    end else if (is_cpl && (s2_post_n != 2'd0)) begin
      // The running command is done; the held one starts.
      ref_run_q[key]  <= held;
      ref_held_q[key] <= CmdNone;
    end
  end

  // The design keeps the same running and held command as the rules.
  a_state_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid |-> s2_ent.run_op == run);
  a_state_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid |-> s2_ent.held_op == held);
  // A command: posted as the rules say, in command order, with RESULT 1 for each
  // command it ends and RESULT 2 when refused.
  a_cmd_posts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cmd |-> s2_post_n == exp_n && (exp_n == 2'd0 || (s2_post0_op == exp_op0
      && s2_post0_res == exp_res0)) && (exp_n != 2'd2 || s2_post1_op == exp_op1));
  a_kick_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kick |-> s2_dma && s2_dma_op == DmaKick && !s2_wr && !s2_tok);
  // An answer posts only the running command's CMD_DONE, RESULT 0; one of an ended
  // command changes nothing but the counts (and may put the entry into its launch
  // FIFO).
  a_cpl_post :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cpl && s2_post_n != 2'd0 |-> exp_taken && s2_post_n == 2'd1 && s2_post0_op == run
      && s2_post0_res == CmdDoneOk);
  a_stale_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_cpl && !exp_taken |-> no_counts(
      s2_ent_new
  ) == no_counts(
      s2_ent
  ) && s2_post_n == 2'd0);
  // Launches belong to the running command; only launches and kicks reach the units.
  a_launch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_launch && (s2_tok || s2_dma) |-> run != CmdNone);
  a_launch_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && (s2_tok || s2_dma) |-> is_launch || kick);
  a_launch_no_post :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_launch |-> s2_post_n == 2'd0);
endmodule
