// Command executor: runs each CMD {op, dir, chan} as steps of engine tokens and DMA
// commands (doc/architecture.rst, Registers and events) and posts CMD_DONE when done.
// Commands in progress wait in an 8-entry table; only a reset stops new commands.
module mdh_cmd
  import mdh_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
        mdh_stream_if.snk cmd,
        mdh_stream_if.src rx_tok,
        mdh_stream_if.src tx_tok,
        mdh_stream_if.snk rx_tok_done,
        mdh_stream_if.snk tx_tok_done,
        mdh_stream_if.src dma_cmd,
        mdh_stream_if.snk dma_done,
        mdh_stream_if.src ev
);
  localparam int unsigned NumEnt = 8;

  typedef logic [NumEnt-1:0] ent_vec_t;
  typedef logic [1:0] step_idx_t;

  // What one step of a sequence issues; the step ends when its completions are in.
  typedef struct packed {
    logic    tok;     // engine token, op = the command's op
    logic    dma;     // DMA command dma_op
    dma_op_e dma_op;
    logic    last;    // CMD_DONE after this step
  } step_t;

  // Sequences per op and direction. Transmit stop and abort, and reset, are chains:
  // a step is issued only when the previous step has completed.
  function automatic step_t plan(cmd_op_e op, logic dir, step_idx_t step);
    step_t p;
    p = '{tok: 1'b0, dma: 1'b0, dma_op: DmaStart, last: 1'b1};
    case (op)
      CmdStart: p = '{tok: 1'b1, dma: 1'b1, dma_op: DmaStart, last: 1'b1};
      CmdStop: begin
        if (!dir) begin
          // Receive: the DMA answers once the engine stopped and all is delivered.
          p = '{tok: 1'b1, dma: 1'b1, dma_op: DmaStop, last: 1'b1};
        end else if (step == 2'd0) begin
          // Transmit: stop fetching first, then let the engine drain its pool, then
          // let the DMA write back every frame sent.
          p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaStop, last: 1'b0};
        end else if (step == 2'd1) begin
          p = '{tok: 1'b1, dma: 1'b0, dma_op: DmaStop, last: 1'b0};
        end else begin
          p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaStop, last: 1'b1};
        end
      end
      CmdAbort: begin
        if (!dir) begin
          p = '{tok: 1'b1, dma: 1'b1, dma_op: DmaStop, last: 1'b1};
        end else begin
          case (step)
            2'd0: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaQuiesce, last: 1'b0};
            2'd1: p = '{tok: 1'b1, dma: 1'b0, dma_op: DmaQuiesce, last: 1'b0};
            default: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaAbort, last: 1'b1};
          endcase
        end
      end
      CmdReset: begin
        case (step)
          2'd0: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaQuiesce, last: 1'b0};
          2'd1: p = '{tok: 1'b1, dma: 1'b0, dma_op: DmaQuiesce, last: 1'b0};
          default: p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaClear, last: 1'b1};
        endcase
      end
      CmdKick:  p = '{tok: 1'b0, dma: 1'b1, dma_op: DmaKick, last: 1'b1};
      default:  ;
    endcase
    return p;
  endfunction

  ////// Table //////
  ent_vec_t valid_q, tok_todo_q, tok_pend_q, dma_todo_q, dma_pend_q, ev_todo_q;
  ent_vec_t valid_d, tok_todo_d, tok_pend_d, dma_todo_d, dma_pend_d, ev_todo_d;
  ent_vec_t zombie_q, zombie_d;  // ended by a reset; only absorbs its quiesce completion
  cmd_t ent_cmd_q[NumEnt];
  step_idx_t step_q[NumEnt], step_d[NumEnt];
  ent_vec_t older_q[NumEnt], older_d[NumEnt];  // older_q[i][j]: entry i came before j
  ent_vec_t wait_q[NumEnt], wait_d[NumEnt];  // entries that must issue all steps first
  step_t cur[NumEnt], nxt[NumEnt];  // this step and the next
  ent_vec_t all_issued, idle, is_reset;

  always_comb begin
    for (int i = 0; i < int'(NumEnt); i++) begin
      cur[i] = plan(ent_cmd_q[i].op, ent_cmd_q[i].dir, step_q[i]);
      nxt[i] = plan(ent_cmd_q[i].op, ent_cmd_q[i].dir, step_q[i] + 2'd1);
      all_issued[i] = ev_todo_q[i] || zombie_q[i] || (!tok_todo_q[i] && !dma_todo_q[i] && cur[i].last);
      idle[i] = valid_q[i] && !tok_todo_q[i] && !tok_pend_q[i] && !dma_todo_q[i]
          && !dma_pend_q[i] && !ev_todo_q[i];
      is_reset[i] = valid_q[i] && (ent_cmd_q[i].op == CmdReset);
    end
  end

  // Oldest candidate (one-hot), from the age matrix.
  function automatic ent_vec_t pick_oldest(ent_vec_t cand, ent_vec_t older[NumEnt]);
    ent_vec_t sel;
    for (int i = 0; i < int'(NumEnt); i++) begin
      sel[i] = cand[i];
      for (int j = 0; j < int'(NumEnt); j++) begin
        if (cand[j] && older[j][i]) begin
          sel[i] = 1'b0;
        end
      end
    end
    return sel;
  endfunction

  ////// Completions, registered first //////
  logic rx_done_valid_q, tx_done_valid_q, dma_done_valid_q;
  cmd_t rx_done_q, tx_done_q;
  dma_cmd_t dma_done_q;

  assign rx_tok_done.ready = 1'b1;
  assign tx_tok_done.ready = 1'b1;
  assign dma_done.ready    = 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_done_valid_q  <= 1'b0;
      tx_done_valid_q  <= 1'b0;
      dma_done_valid_q <= 1'b0;
    end else begin
      rx_done_valid_q  <= rx_tok_done.valid;
      tx_done_valid_q  <= tx_tok_done.valid;
      dma_done_valid_q <= dma_done.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rx_done_q  <= rx_tok_done.data;
    tx_done_q  <= tx_tok_done.data;
    dma_done_q <= dma_done.data;
  end

  // A completion belongs to the oldest entry waiting for exactly it. One that matches
  // nothing belongs to a command a reset ended, and is dropped.
  ent_vec_t rx_done_sel, tx_done_sel, dma_done_sel;
  always_comb begin
    ent_vec_t cand_rx, cand_tx, cand_dma;
    for (int i = 0; i < int'(NumEnt); i++) begin
      cand_rx[i] = rx_done_valid_q && valid_q[i] && tok_pend_q[i] && !ent_cmd_q[i].dir
          && (ent_cmd_q[i].chan == rx_done_q.chan) && (ent_cmd_q[i].op == rx_done_q.op);
      cand_tx[i] = tx_done_valid_q && valid_q[i] && tok_pend_q[i] && ent_cmd_q[i].dir
          && (ent_cmd_q[i].chan == tx_done_q.chan) && (ent_cmd_q[i].op == tx_done_q.op);
      cand_dma[i] = dma_done_valid_q && valid_q[i] && dma_pend_q[i]
          && (ent_cmd_q[i].dir == dma_done_q.dir) && (ent_cmd_q[i].chan == dma_done_q.chan)
          && (cur[i].dma_op == dma_done_q.op);
    end
    rx_done_sel  = pick_oldest(cand_rx, older_q);
    tx_done_sel  = pick_oldest(cand_tx, older_q);
    dma_done_sel = pick_oldest(cand_dma, older_q);
  end

  ////// Issue: one output register per stream, loaded from the oldest ready entry //////
  logic rx_tok_valid_q, tx_tok_valid_q, dma_valid_q, ev_valid_q;
  cmd_t rx_tok_q, tx_tok_q;
  dma_cmd_t dma_q;
  event_t   ev_q;
  logic rx_tok_load, tx_tok_load, dma_load, ev_load;
  ent_vec_t rx_tok_sel, tx_tok_sel, dma_sel, ev_sel;
  cmd_t rx_tok_next, tx_tok_next, ev_cmd;
  dma_cmd_t dma_next;

  assign rx_tok_load = !rx_tok_valid_q || rx_tok.ready;
  assign tx_tok_load = !tx_tok_valid_q || tx_tok.ready;
  assign dma_load    = !dma_valid_q || dma_cmd.ready;
  assign ev_load     = !ev_valid_q || ev.ready;

  always_comb begin
    ent_vec_t cand_rx, cand_tx, cand_dma, cand_ev;
    for (int i = 0; i < int'(NumEnt); i++) begin
      cand_rx[i] = rx_tok_load && valid_q[i] && tok_todo_q[i] && !ent_cmd_q[i].dir
          && (wait_q[i] == '0);
      cand_tx[i] = tx_tok_load && valid_q[i] && tok_todo_q[i] && ent_cmd_q[i].dir
          && (wait_q[i] == '0);
      cand_dma[i] = dma_load && valid_q[i] && dma_todo_q[i] && (wait_q[i] == '0);
      cand_ev[i] = ev_load && valid_q[i] && ev_todo_q[i];
    end
    rx_tok_sel  = pick_oldest(cand_rx, older_q);
    tx_tok_sel  = pick_oldest(cand_tx, older_q);
    dma_sel     = pick_oldest(cand_dma, older_q);
    ev_sel      = pick_oldest(cand_ev, older_q);
    rx_tok_next = '0;
    tx_tok_next = '0;
    dma_next    = '0;
    ev_cmd      = '0;
    for (int i = 0; i < int'(NumEnt); i++) begin
      if (rx_tok_sel[i]) begin
        rx_tok_next = ent_cmd_q[i];
      end
      if (tx_tok_sel[i]) begin
        tx_tok_next = ent_cmd_q[i];
      end
      if (dma_sel[i]) begin
        dma_next = '{op: cur[i].dma_op, dir: ent_cmd_q[i].dir, chan: ent_cmd_q[i].chan};
      end
      if (ev_sel[i]) begin
        ev_cmd = ent_cmd_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_tok_valid_q <= 1'b0;
      tx_tok_valid_q <= 1'b0;
      dma_valid_q    <= 1'b0;
      ev_valid_q     <= 1'b0;
    end else begin
      if (rx_tok_load) begin
        rx_tok_valid_q <= (rx_tok_sel != '0);
      end
      if (tx_tok_load) begin
        tx_tok_valid_q <= (tx_tok_sel != '0);
      end
      if (dma_load) begin
        dma_valid_q <= (dma_sel != '0);
      end
      if (ev_load) begin
        ev_valid_q <= (ev_sel != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_tok_load) begin
      rx_tok_q <= rx_tok_next;
    end
    if (tx_tok_load) begin
      tx_tok_q <= tx_tok_next;
    end
    if (dma_load) begin
      dma_q <= dma_next;
    end
    if (ev_load) begin
      ev_q.ev_type   <= EvCmdDone;
      ev_q.dir       <= ev_cmd.dir;
      ev_q.chan      <= RegChanW'(ev_cmd.chan);
      ev_q.info      <= 16'(ev_cmd.op);
      ev_q.fenced    <= 1'b0;
      ev_q.fence_tag <= '0;
    end
  end

  assign rx_tok.valid  = rx_tok_valid_q;
  assign rx_tok.data   = rx_tok_q;
  assign tx_tok.valid  = tx_tok_valid_q;
  assign tx_tok.data   = tx_tok_q;
  assign dma_cmd.valid = dma_valid_q;
  assign dma_cmd.data  = dma_q;
  assign ev.valid      = ev_valid_q;
  assign ev.data       = ev_q;

  ////// Taking commands //////
  logic take, alloc, op_ok;
  ent_vec_t free_sel, same_dc, cancel, keep;
  step_t first;

  assign cmd.ready = !(&valid_q) && !(|is_reset);
  assign take = cmd.valid && cmd.ready;
  assign op_ok = (cmd.data.op inside {CmdStart, CmdStop, CmdAbort, CmdReset, CmdKick});
  assign alloc = take && op_ok;  // regs never sends another op; one would be dropped
  assign first = plan(cmd.data.op, cmd.data.dir, 2'd0);

  always_comb begin
    logic found;
    found    = 1'b0;
    free_sel = '0;
    for (int i = 0; i < int'(NumEnt); i++) begin
      if (!found && !valid_q[i]) begin
        free_sel[i] = 1'b1;
        found       = 1'b1;
      end
      same_dc[i] = valid_q[i] && (ent_cmd_q[i].dir == cmd.data.dir)
          && (ent_cmd_q[i].chan == cmd.data.chan);
      // A reset ends the stops and aborts of its channel in progress; their late
      // completions then match nothing.
      cancel[i] = alloc && (cmd.data.op == CmdReset) && same_dc[i] && !ev_todo_q[i]
          && (ent_cmd_q[i].op inside {CmdStop, CmdAbort});
      // A transmit abort waiting for DmaQuiesce stays until that answer arrives, so the
      // reset's own DmaQuiesce is not matched by it; the DMA answers every quiesce.
      keep[i] = (dma_pend_q[i] || dma_sel[i]) && (cur[i].dma_op == DmaQuiesce);
    end
  end

  ////// Entry updates //////
  always_comb begin
    for (int i = 0; i < int'(NumEnt); i++) begin
      valid_d[i]    = valid_q[i];
      tok_todo_d[i] = tok_todo_q[i];
      tok_pend_d[i] = tok_pend_q[i];
      dma_todo_d[i] = dma_todo_q[i];
      dma_pend_d[i] = dma_pend_q[i];
      ev_todo_d[i]  = ev_todo_q[i];
      zombie_d[i]   = zombie_q[i];
      step_d[i]     = step_q[i];
      older_d[i]    = older_q[i];
      // A wait ends once the older entry has issued everything (or is gone).
      wait_d[i]     = wait_q[i] & valid_q & ~all_issued;

      if (rx_tok_sel[i] || tx_tok_sel[i]) begin
        tok_todo_d[i] = 1'b0;
        tok_pend_d[i] = 1'b1;
      end
      if (dma_sel[i]) begin
        dma_todo_d[i] = 1'b0;
        dma_pend_d[i] = 1'b1;
      end
      if (rx_done_sel[i] || tx_done_sel[i]) begin
        tok_pend_d[i] = 1'b0;
      end
      if (dma_done_sel[i]) begin
        dma_pend_d[i] = 1'b0;
      end
      if (idle[i]) begin
        if (zombie_q[i]) begin
          valid_d[i]  = 1'b0;
          zombie_d[i] = 1'b0;
        end else if (cur[i].last) begin
          ev_todo_d[i] = 1'b1;
        end else begin
          step_d[i]     = step_q[i] + 2'd1;
          tok_todo_d[i] = nxt[i].tok;
          dma_todo_d[i] = nxt[i].dma;
        end
      end
      if (ev_sel[i]) begin
        valid_d[i] = 1'b0;
      end
      if (cancel[i]) begin
        valid_d[i]    = keep[i];
        zombie_d[i]   = keep[i];
        tok_todo_d[i] = 1'b0;
        tok_pend_d[i] = 1'b0;  // a late token answer then matches nothing
        dma_todo_d[i] = 1'b0;
      end

      if (alloc && free_sel[i]) begin
        valid_d[i]    = 1'b1;
        tok_todo_d[i] = first.tok;
        tok_pend_d[i] = 1'b0;
        dma_todo_d[i] = first.dma;
        dma_pend_d[i] = 1'b0;
        ev_todo_d[i]  = 1'b0;
        zombie_d[i]   = 1'b0;
        step_d[i]     = 2'd0;
        older_d[i]    = '0;  // younger than everything present
        wait_d[i]     = same_dc & ~all_issued & ~cancel;
      end else if (alloc) begin
        older_d[i] = older_q[i] | free_sel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      tok_todo_q <= '0;
      tok_pend_q <= '0;
      dma_todo_q <= '0;
      dma_pend_q <= '0;
      ev_todo_q  <= '0;
      zombie_q   <= '0;
      for (int i = 0; i < int'(NumEnt); i++) begin
        step_q[i]  <= '0;
        older_q[i] <= '0;
        wait_q[i]  <= '0;
      end
    end else begin
      valid_q    <= valid_d;
      tok_todo_q <= tok_todo_d;
      tok_pend_q <= tok_pend_d;
      dma_todo_q <= dma_todo_d;
      dma_pend_q <= dma_pend_d;
      ev_todo_q  <= ev_todo_d;
      zombie_q   <= zombie_d;
      for (int i = 0; i < int'(NumEnt); i++) begin
        step_q[i]  <= step_d[i];
        older_q[i] <= older_d[i];
        wait_q[i]  <= wait_d[i];
      end
    end
  end

  // The command of an entry is payload, qualified by valid_q.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(NumEnt); i++) begin
      if (alloc && free_sel[i]) begin
        ent_cmd_q[i] <= cmd.data;
      end
    end
  end


  // The done streams' dir is implied by the stream; a first step never ends a sequence
  // alone and its DMA op is recomputed at issue.
  wire unused_bits = &{1'b0, rx_done_q.dir, tx_done_q.dir, first.dma_op, first.last};
  for (genvar i = 0; i < int'(NumEnt); i++) begin : gen_unused
    wire unused_nxt = &{1'b0, nxt[i].dma_op, nxt[i].last};  // only tok/dma start a step
  end
endmodule
