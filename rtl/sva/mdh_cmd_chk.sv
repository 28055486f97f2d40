// Checker bound to mdh_cmd: stream handshakes; a reference of the ordering rules per
// channel and direction (running and held command) against every decision of the
// update stage: one CMD_DONE per command, in command order, refusals, no step
// launched for an ended command, completions of ended commands dropped; the units
// echo the tags of the steps they were given. Simulation only.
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
  input cmd_tag_t s2_tag,
  input logic s2_dir,
  input logic [ChanW-1:0] s2_chan,
  input cmd_op_e s2_run_op,  // entry before the event
  input cmd_op_e s2_held_op,
  input cmd_tag_t s2_ent_tag,
  input cmd_tag_t s2_new_tag,  // entry tag after the event
  input logic s2_wr,
  input logic s2_lq,
  input logic s2_tok,
  input logic s2_dma,
  input dma_op_e s2_dma_op,
  input logic [1:0] s2_post_n,
  input cmd_op_e s2_post0_op,
  input cmd_result_e s2_post0_res,
  input cmd_op_e s2_post1_op,
  input logic [$clog2(PostDepth+1)-1:0] post_cnt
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

  ////// Each token is answered once, with its op and tag //////
  // Per channel and direction, the tokens given and not answered, by tag (a command
  // has at most one token step, and at most three commands have steps out).
  localparam int unsigned Tags = 1 << CmdTagW;
  logic [Tags-1:0] tok_out_q[Keys];
  cmd_op_e tok_op_q[Keys][Tags];
  logic [KeyW-1:0] rx_key, tx_key, rx_done_key, tx_done_key;

  assign rx_key = {1'b0, rx_tok_data.chan};
  assign tx_key = {1'b1, tx_tok_data.chan};
  assign rx_done_key = {1'b0, rx_done_data.chan};
  assign tx_done_key = {1'b1, tx_done_data.chan};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) tok_out_q[k] <= '0;
    end else begin
      if (rx_done_valid && rx_done_ready) tok_out_q[rx_done_key][rx_done_data.tag] <= 1'b0;
      if (tx_done_valid && tx_done_ready) tok_out_q[tx_done_key][tx_done_data.tag] <= 1'b0;
      if (rx_tok_valid && rx_tok_ready) begin
        tok_out_q[rx_key][rx_tok_data.tag] <= 1'b1;
        tok_op_q[rx_key][rx_tok_data.tag]  <= rx_tok_data.op;
      end
      if (tx_tok_valid && tx_tok_ready) begin
        tok_out_q[tx_key][tx_tok_data.tag] <= 1'b1;
        tok_op_q[tx_key][tx_tok_data.tag]  <= tx_tok_data.op;
      end
    end
  end

  a_rx_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_done_valid && rx_done_ready |-> tok_out_q[rx_done_key][rx_done_data.tag]
      && rx_done_data.op == tok_op_q[rx_done_key][rx_done_data.tag]);
  a_tx_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_done_valid && tx_done_ready |-> tok_out_q[tx_done_key][tx_done_data.tag]
      && tx_done_data.op == tok_op_q[tx_done_key][tx_done_data.tag]);
  a_rx_tok_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_tok_valid && rx_tok_ready |-> !tok_out_q[rx_key][rx_tok_data.tag]);
  a_tx_tok_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tok_valid && tx_tok_ready |-> !tok_out_q[tx_key][tx_tok_data.tag]);

  ////// The DMA answers a step with a tag it was given for that channel //////
  logic [Tags-1:0] dma_tags_q[Keys];  // tags of steps given and not answered (replaced: never)
  logic [KeyW-1:0] dma_key, done_key;

  assign dma_key  = {dma_data.dir, dma_data.chan};
  assign done_key = {dma_done_data.dir, dma_done_data.chan};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(Keys); k++) dma_tags_q[k] <= '0;
    end else begin
      if (dma_done_valid && dma_done_ready && (dma_done_data.op != DmaKick)) begin
        dma_tags_q[done_key][dma_done_data.tag] <= 1'b0;
      end
      if (dma_valid && dma_ready && (dma_data.op != DmaKick)) begin
        dma_tags_q[dma_key][dma_data.tag] <= 1'b1;
      end
    end
  end

  a_dma_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_done_valid && dma_done_ready && (dma_done_data.op != DmaKick)
      |-> dma_tags_q[done_key][dma_done_data.tag]);

  ////// Reference of the ordering rules //////
  cmd_op_e ref_run_q[Keys], ref_held_q[Keys];
  cmd_tag_t ref_tag_q[Keys];
  logic [KeyW-1:0] key;
  cmd_op_e run, held;
  cmd_tag_t run_tag;
  logic is_cmd, is_cpl, is_launch, kick, supersede, live;
  // What the rules expect of this event.
  logic [1:0] exp_n;
  cmd_op_e exp_op0, exp_op1;
  cmd_result_e exp_res0;
  logic exp_start;  // a command starts: a new tag
  cmd_op_e exp_run, exp_held;

  assign key = {s2_dir, s2_chan};
  assign run = ref_run_q[key];
  assign held = ref_held_q[key];
  assign run_tag = ref_tag_q[key];
  assign is_cmd = s2_valid && (s2_kind == 3'd3);
  assign is_cpl = s2_valid && (s2_kind <= 3'd1);
  assign is_launch = s2_valid && (s2_kind == 3'd2);
  assign kick = is_cmd && (s2_op == CmdKick);
  assign supersede = (run != CmdNone) && ((s2_op == CmdReset) ||
      ((s2_op == CmdAbort) && (run == CmdStop)));
  // A completion belongs to the running command if it carries its tag.
  assign live = (run != CmdNone) && (s2_tag == run_tag);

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
        ref_tag_q[k]  <= '0;
      end
    end else if (is_cmd && !kick) begin
      ref_run_q[key]  <= exp_run;
      ref_held_q[key] <= exp_held;
      if (exp_start) ref_tag_q[key] <= s2_new_tag;
    end else if (is_cpl && (s2_post_n != 2'd0)) begin
      // The running command is done; the held one starts.
      ref_run_q[key]  <= held;
      ref_held_q[key] <= CmdNone;
      if (held != CmdNone) ref_tag_q[key] <= s2_new_tag;
    end
  end

  // The design keeps the same running and held command as the rules.
  a_state_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid |-> s2_run_op == run);
  a_state_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid |-> s2_held_op == held);
  // A command: posted as the rules say, in command order, with RESULT 1 for each
  // command it ends and RESULT 2 when refused; a started command takes a new tag.
  a_cmd_posts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cmd |-> s2_post_n == exp_n && (exp_n == 2'd0 || (s2_post0_op == exp_op0
      && s2_post0_res == exp_res0)) && (exp_n != 2'd2 || s2_post1_op == exp_op1));
  a_new_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cmd && exp_start |-> s2_new_tag != run_tag);
  a_kick_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kick |-> s2_dma && s2_dma_op == DmaKick && !s2_wr && !s2_tok);
  // A completion posts only the running command's CMD_DONE, RESULT 0; one of an
  // ended command changes nothing.
  a_cpl_post :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cpl && s2_post_n != 2'd0 |-> live && s2_post_n == 2'd1 && s2_post0_op == run
      && s2_post0_res == CmdDoneOk);
  a_stale_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cpl && !live |-> !s2_wr && !s2_lq && s2_post_n == 2'd0);
  a_cpl_new_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_cpl && s2_post_n != 2'd0 && held != CmdNone |-> s2_new_tag != run_tag);
  // Launches belong to the running command and carry its tag; only launches and
  // kicks reach the units.
  a_launch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_launch && (s2_tok || s2_dma) |-> run != CmdNone && s2_ent_tag == run_tag);
  a_launch_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && (s2_tok || s2_dma) |-> is_launch || kick);
  a_launch_no_post :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_launch |-> s2_post_n == 2'd0);
endmodule
