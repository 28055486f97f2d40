// Command executor, update stage: applies one event (a new command, a step
// completion, or a launch) to the state of its channel and direction, and says
// what to launch and which CMD_DONE events to post (doc/architecture.rst, Commands).
module mdh_cmd_step
  import mdh_pkg::*;
(
  input  logic              is_cmd_i,     // a command from the FIFO
  input  logic              is_tok_i,     // an engine's token completion
  input  logic              is_dma_i,     // a DMA step completion
  input  logic              is_launch_i,  // the entry's turn in its launch FIFO
  input  cmd_op_e           op_i,         // command op, or the token op completed
  input  dma_op_e           dma_op_i,     // DMA op completed
  input  logic              dir_i,
  input  cmd_ent_t          ent_i,
  output cmd_ent_t          ent_o,
  output logic              wr_o,         // the entry changes
  output logic              lq_o,         // put the entry into its launch FIFO
  output logic              tok_o,        // launch the token ent_i.run_op
  output logic              dma_o,        // launch DMA step dma_op_o
  output dma_op_e           dma_op_o,
  output logic        [1:0] post_n_o,     // CMD_DONE events, 0..2, post0 first
  output cmd_op_e           post0_op_o,
  output cmd_result_e       post0_res_o,
  output cmd_op_e           post1_op_o
);
  // One step of a sequence: an engine token, a DMA step, or both; the step ends when
  // both are complete.
  typedef struct packed {
    logic    tok;
    logic    dma;
    dma_op_e dma_op;
    logic    last;    // CMD_DONE after this step
  } step_t;

  function automatic step_t plan(cmd_op_e op, logic dir, logic [1:0] step);
    step_t p;
    p = '{tok: 1'b0, dma: 1'b0, dma_op: DmaStart, last: 1'b1};
    if (op == CmdStart) begin
      p = '{tok: 1'b1, dma: 1'b1, dma_op: DmaStart, last: 1'b1};
    end else if ((op == CmdStop || op == CmdAbort) && !dir) begin
      // Receive: the DMA answers once the engine stopped and every word is delivered.
      p = '{tok: 1'b1, dma: 1'b1, dma_op: DmaStop, last: 1'b1};
    end else if (op == CmdStop) begin
      // Transmit stop: finish the frame being read, stop the engine, then wait for the
      // engine to stop and every sent frame to be written back.
      case (step)
        2'd0: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaStop, last: 1'b0};
        2'd1: p = '{tok: 1'b1, dma: 1'b0, dma_op: DmaStop, last: 1'b0};
        default: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaDrain, last: 1'b1};
      endcase
    end else if (op == CmdAbort || op == CmdReset) begin
      // Transmit abort and reset: the DMA quiesces the channel, the engine token, then
      // the DMA rewinds (abort) or clears the channel (reset).
      case (step)
        2'd0: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaQuiesce, last: 1'b0};
        2'd1: p = '{tok: 1'b1, dma: 1'b0, dma_op: DmaQuiesce, last: 1'b0};
        default:
        p = '{tok: 1'b0, dma: 1'b1, dma_op: (op == CmdReset) ? DmaClear : DmaAbort, last: 1'b1};
      endcase
    end
    return p;
  endfunction

  step_t cur, nxt;
  cmd_ent_t e;
  logic start, next_step;
  logic taken;  // an answer completes the running step's wait (seen by the checker)
  cmd_op_e start_op;

  assign cur = plan(ent_i.run_op, dir_i, ent_i.step);

  always_comb begin
    e = ent_i;
    wr_o = 1'b0;
    start = 1'b0;
    next_step = 1'b0;
    start_op = op_i;
    taken = 1'b0;
    tok_o = 1'b0;
    dma_o = 1'b0;
    dma_op_o = cur.dma_op;
    post_n_o = 2'd0;
    post0_op_o = op_i;
    post0_res_o = CmdDoneOk;
    post1_op_o = ent_i.held_op;

    if (is_cmd_i) begin
      if (op_i == CmdKick) begin
        // Acts at once and is never held or counted; its CMD_DONE is posted at once,
        // outside the channel's command order.
        dma_o = 1'b1;
        dma_op_o = DmaKick;
        post_n_o = 2'd1;
      end else if (ent_i.run_op == CmdNone) begin
        start = 1'b1;
      end else if (op_i == CmdReset || (op_i == CmdAbort && ent_i.run_op == CmdStop)) begin
        // Ends the running and the held command, each with RESULT 1, in command order.
        post0_op_o = ent_i.run_op;
        post0_res_o = CmdDoneEnded;
        post_n_o = (ent_i.held_op != CmdNone) ? 2'd2 : 2'd1;
        e.held_op = CmdNone;
        wr_o = 1'b1;
        start = 1'b1;
      end else if (ent_i.held_op == CmdNone) begin
        e.held_op = op_i;
        wr_o = 1'b1;
      end else begin
        post0_res_o = CmdDoneRefused;
        post_n_o = 2'd1;
      end
    end else if (is_launch_i) begin
      // Launch what the running step still has to launch and its unit can take; the
      // rest waits for the answer that frees the unit. A step of an ended command was
      // replaced by the later command's, so nothing stale goes out.
      tok_o = ent_i.tok_todo && !ent_i.tok_out;
      dma_o = ent_i.dma_todo && (ent_i.dma_out != CmdDmaOutFull);
      if (tok_o) begin
        e.tok_todo = 1'b0;
        e.tok_out  = 1'b1;
      end
      if (dma_o) begin
        e.dma_todo = 1'b0;
        e.dma_out  = ent_i.dma_out + CmdDmaOutW'(1);
      end
      e.queued = 1'b0;
      wr_o = 1'b1;
    end else if (is_tok_i || is_dma_i) begin
      // Every answer is counted. It is the running step's own only if the step was
      // launched to that unit, still waits for it, and no older answer of that unit
      // is still out (each unit answers in launch order); any other belongs to an
      // ended command.
      wr_o = 1'b1;
      if (is_tok_i) begin
        e.tok_out = 1'b0;
        taken = (ent_i.run_op != CmdNone) && ent_i.wait_tok && !ent_i.tok_todo && ent_i.tok_out &&
            (op_i == ent_i.run_op);
      end else begin
        if (ent_i.dma_out != '0) begin
          e.dma_out = ent_i.dma_out - CmdDmaOutW'(1);
        end
        taken = (ent_i.run_op != CmdNone) && ent_i.wait_dma && !ent_i.dma_todo &&
            (ent_i.dma_out == CmdDmaOutW'(1)) && (dma_op_i == cur.dma_op);
      end
      if (taken) begin
        if (is_tok_i) begin
          e.wait_tok = 1'b0;
        end else begin
          e.wait_dma = 1'b0;
        end
        if (!e.wait_tok && !e.wait_dma) begin
          if (cur.last) begin
            post0_op_o = ent_i.run_op;
            post_n_o   = 2'd1;
            e.run_op   = CmdNone;
            // The held command starts once the running one has posted.
            if (ent_i.held_op != CmdNone) begin
              start = 1'b1;
              start_op = ent_i.held_op;
              e.held_op = CmdNone;
            end
          end else begin
            e.step = ent_i.step + 2'd1;
            next_step = 1'b1;
          end
        end
      end
    end

    // A start rewrites the command and its step, never the counts: answers of the ended
    // command's steps are still to come.
    if (start) begin
      e.run_op = start_op;
      e.step   = 2'd0;
    end
    // A new step waits for its answers and queues its launches; a pending launch of an
    // ended command is overwritten here.
    nxt = plan(e.run_op, dir_i, e.step);
    if (start || next_step) begin
      e.wait_tok = nxt.tok;
      e.wait_dma = nxt.dma;
      e.tok_todo = nxt.tok;
      e.dma_todo = nxt.dma;
      wr_o = 1'b1;
    end
    // Into the launch FIFO whenever the entry is out of it with a launch its counts
    // allow: at a start, or at the answer that frees a held launch's unit.
    lq_o = !e.queued && ((e.tok_todo && !e.tok_out) || (e.dma_todo && (e.dma_out != CmdDmaOutFull)));
    if (lq_o) begin
      e.queued = 1'b1;
      wr_o = 1'b1;
    end
    ent_o = e;
  end

  // The launch reads the plan again; the running step's own launch bits are in the entry.
  wire unused_step = &{1'b0, nxt.dma_op, nxt.last, cur.tok, cur.dma};
endmodule
