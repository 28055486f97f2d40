// Build: verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_mdh_regs --Mdir build/unit_regs -o simv -f rtl/mdh_minimal.f -f rtl/mdh_sva.f -f dv/unit/regs/tb.f
// Run:   build/unit_regs/simv +seed=1   (line-card: rtl/mdh_linecard.f; checks mdh_regs, mdh_cmd, mdh_evq)
`timescale 1ns / 1ps
module tb_mdh_regs;
  import mdh_pkg::*;
  import tb_regs_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  ////// DUT: mdh_regs, mdh_cmd, mdh_evq wired as in mdh_top //////
  logic wbs_cyc, wbs_stb, wbs_we, wbs_ack, wbs_err, wbs_stall;
  logic [19:0] wbs_adr;
  logic [31:0] wbs_dat_w, wbs_dat_r;
  logic [3:0] wbs_sel;
  logic enable, irq;
  logic [H-1:0] rx_swap_req, tx_swap_req;
  logic [H-1:0] rx_map_busy = '0, tx_map_busy = '0, aligned = '0, clk_ok = '0;
  logic [H-1:0] fp_err = '0, txf_ufl = '0;
  logic init_done = 1'b0;
  logic align_loss = 1'b0;  // the highway bank's loss pulse, driven by test_loa

  mdh_regbus_if rx_map_bus ();
  mdh_regbus_if tx_map_bus ();
  mdh_regbus_if rx_cfg_bus ();
  mdh_regbus_if tx_cfg_bus ();
  mdh_regbus_if dma_bus ();
  mdh_stream_if #(.data_t(cmd_t)) cmd_in ();
  mdh_stream_if #(.data_t(cmd_t)) rx_tok ();
  mdh_stream_if #(.data_t(cmd_t)) tx_tok ();
  mdh_stream_if #(.data_t(cmd_t)) rx_tok_done ();
  mdh_stream_if #(.data_t(cmd_t)) tx_tok_done ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_done ();
  mdh_stream_if #(.data_t(event_t)) ev_src[6] ();
  mdh_stream_if #(.data_t(event_t)) ev_cmd ();
  mdh_fence_if ev_wr ();
  mdh_evq_regs_if evq_regs ();

  mdh_regs u_regs (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .wbs_cyc_i    (wbs_cyc),
    .wbs_stb_i    (wbs_stb),
    .wbs_we_i     (wbs_we),
    .wbs_adr_i    (wbs_adr),
    .wbs_dat_i    (wbs_dat_w),
    .wbs_sel_i    (wbs_sel),
    .wbs_dat_o    (wbs_dat_r),
    .wbs_ack_o    (wbs_ack),
    .wbs_err_o    (wbs_err),
    .wbs_stall_o  (wbs_stall),
    .rx_map_bus   (rx_map_bus),
    .tx_map_bus   (tx_map_bus),
    .rx_cfg_bus   (rx_cfg_bus),
    .tx_cfg_bus   (tx_cfg_bus),
    .dma_bus      (dma_bus),
    .cmd          (cmd_in),
    .evq          (evq_regs),
    .enable_o     (enable),
    .rx_swap_req_o(rx_swap_req),
    .tx_swap_req_o(tx_swap_req),
    .rx_map_busy_i(rx_map_busy),
    .tx_map_busy_i(tx_map_busy),
    .aligned_i    (aligned),
    .clk_ok_i     (clk_ok),
    .fp_err_i     (fp_err),
    .txf_ufl_i    (txf_ufl),
    .init_done_i  (init_done),
    .bus_timeout_o()
  );

  mdh_cmd u_cmd (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cmd        (cmd_in),
    .rx_tok     (rx_tok),
    .tx_tok     (tx_tok),
    .rx_tok_done(rx_tok_done),
    .tx_tok_done(tx_tok_done),
    .dma_cmd    (dma_cmd),
    .dma_done   (dma_done),
    .ev         (ev_cmd)
  );

  mdh_evq u_evq (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .lost_i      (1'b0),
    .align_loss_i(align_loss),
    .ev_hwy      (ev_src[0]),
    .ev_rx_map   (ev_src[1]),
    .ev_tx_map   (ev_src[2]),
    .ev_rx       (ev_src[3]),
    .ev_tx       (ev_src[4]),
    .ev_dma      (ev_src[5]),
    .ev_cmd      (ev_cmd),
    .ev_wr       (ev_wr),
    .regs        (evq_regs),
    .irq_o       (irq)
  );

  ////// Models //////
  tb_regs_wb u_wb (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cyc_o  (wbs_cyc),
    .stb_o  (wbs_stb),
    .we_o   (wbs_we),
    .adr_o  (wbs_adr),
    .dat_o  (wbs_dat_w),
    .sel_o  (wbs_sel),
    .dat_i  (wbs_dat_r),
    .ack_i  (wbs_ack),
    .err_i  (wbs_err),
    .stall_i(wbs_stall)
  );

  tb_regs_win #(
    .Bus(BRxMap)
  ) u_win_rx_map (
    .clk_i(clk),
    .rst_ni(rst_n),
    .bus(rx_map_bus)
  );
  tb_regs_win #(
    .Bus(BTxMap)
  ) u_win_tx_map (
    .clk_i(clk),
    .rst_ni(rst_n),
    .bus(tx_map_bus)
  );
  tb_regs_win #(
    .Bus(BRxCfg)
  ) u_win_rx_cfg (
    .clk_i(clk),
    .rst_ni(rst_n),
    .bus(rx_cfg_bus)
  );
  tb_regs_win #(
    .Bus(BTxCfg)
  ) u_win_tx_cfg (
    .clk_i(clk),
    .rst_ni(rst_n),
    .bus(tx_cfg_bus)
  );
  tb_regs_win #(
    .Bus(BDma)
  ) u_win_dma (
    .clk_i(clk),
    .rst_ni(rst_n),
    .bus(dma_bus)
  );

  tb_regs_cpl #(
    .data_t(cmd_t)
  ) u_rx_eng (
    .clk_i(clk),
    .rst_ni(rst_n),
    .in(rx_tok),
    .out(rx_tok_done)
  );
  tb_regs_cpl #(
    .data_t(cmd_t)
  ) u_tx_eng (
    .clk_i(clk),
    .rst_ni(rst_n),
    .in(tx_tok),
    .out(tx_tok_done)
  );
  tb_regs_cpl #(
    .data_t (dma_cmd_t),
    .Replace(1'b1)
  ) u_dma (
    .clk_i(clk),
    .rst_ni(rst_n),
    .in(dma_cmd),
    .out(dma_done)
  );

  tb_regs_fence u_fence (
    .clk_i(clk),
    .rst_ni(rst_n),
    .wr(ev_wr)
  );

  tb_regs_evsrc u_src0 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[0])
  );
  tb_regs_evsrc u_src1 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[1])
  );
  tb_regs_evsrc u_src2 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[2])
  );
  tb_regs_evsrc u_src3 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[3])
  );
  tb_regs_evsrc u_src4 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[4])
  );
  tb_regs_evsrc u_src5 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ev(ev_src[5])
  );

  task automatic send_ev(int src, event_t e);
    case (src)
      0: u_src0.send(e);
      1: u_src1.send(e);
      2: u_src2.send(e);
      3: u_src3.send(e);
      4: u_src4.send(e);
      default: u_src5.send(e);
    endcase
  endtask

  function automatic int src_backlog();
    return u_src0.q.size() + u_src1.q.size() + u_src2.q.size() + u_src3.q.size()
        + u_src4.q.size() + u_src5.q.size();
  endfunction

  ////// Wishbone helpers //////
  task automatic rd(bit [19:0] adr, output bit [31:0] d);
    bit e;
    u_wb.read(adr, d, e);
    if (e) fail($sformatf("read 0x%05x answered ERR", adr));
  endtask

  task automatic wr(bit [19:0] adr, bit [31:0] d);
    bit e;
    u_wb.write(adr, d, e);
    if (e) fail($sformatf("write 0x%05x answered ERR", adr));
  endtask

  task automatic expect_rd(bit [19:0] adr, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] d;
    rd(adr, d);
    if ((d & mask) != (exp & mask))
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, d, exp));
  endtask

  ////// Swap pulse counters //////
  int swap_cnt_rx[H] = '{default: 0};
  int swap_cnt_tx[H] = '{default: 0};
  always @(posedge clk) begin
    // Out of reset only: until its first edge in reset a flop holds its power-up value.
    if (rst_n) begin
      for (int h = 0; h < H; h++) begin
        if (rx_swap_req[h]) swap_cnt_rx[h]++;
        if (tx_swap_req[h]) swap_cnt_tx[h]++;
      end
    end
  end

  ////// Command checker //////
  // The executor as architecture.rst, Commands states it, per {dir, chan}: one command runs and
  // at most one is held. A new command starts if none runs; a reset ends the running
  // and the held command (CMD_DONE RESULT 1 each) and starts; an abort while a stop
  // runs ends that stop and the held command the same way; otherwise it is held, or,
  // with one held already, refused at once (RESULT 2). A held command starts when the
  // running one is done. A kick is never held: its DMA step and its CMD_DONE (RESULT 0)
  // come at once, outside the order. CMD_DONE of start, stop, abort and reset come in
  // command order, RESULT 0 only once every step completed, RESULT 1 only for a command
  // a later reset or abort ended. The executor applies events in the order it picks them
  // (E0: engine completions, DMA completions, launches, commands, each a handshake on
  // its ports or its launch FIFOs), so the running and the held command are modelled in
  // that order: a completion picked before a command counts for it, though it is applied
  // a few cycles after the command was taken.
  // Steps: a launch (the channel's turn in its direction's launch FIFO, observed at the
  // FIFO's pop) sends what the running command's current step has not sent yet, which
  // needs the previous step completed, and only to a unit that is not full: a token
  // while none of the channel's tokens is out, a DMA step while fewer than three of its
  // DMA steps are out (kicks aside); the rest waits for a later pop. Steps reach their
  // units in launch order, even if a reset or abort ends the command meanwhile. Every
  // step is answered once, in launch order per unit (a kick's answer aside); an answer
  // completes the step it answers, so one of an ended command never advances anything.
  localparam int MaxCmd = 4096;
  localparam int ResDone = 0;
  localparam int ResEnded = 1;
  localparam int ResRefused = 2;
  cmd_op_e c_op[MaxCmd];
  bit c_dir[MaxCmd];
  int c_chan[MaxCmd];
  plan_t c_plan[MaxCmd];
  bit [2:0] c_tok_lau[MaxCmd], c_dma_lau[MaxCmd];  // parts of each step launched
  bit [2:0] c_tok_iss[MaxCmd], c_dma_iss[MaxCmd], c_tok_cpl[MaxCmd], c_dma_cpl[MaxCmd];
  bit c_posted[MaxCmd], c_ended[MaxCmd], c_refused[MaxCmd];
  int c_res[MaxCmd];
  longint c_take_t[MaxCmd], c_post_t[MaxCmd];
  int n_cmd = 0;
  int n_cmd_done = 0;
  int n_res[3] = '{0, 0, 0};
  int chq[2048][$];  // open start, stop, abort and reset commands, in command order
  int run_id[2048];  // the executor's running command, -1 none
  int held_id[2048];  // its held command, -1 none
  int kq[2048][$];  // open kicks
  int kick_out[2048];  // kicks at the DMA, not answered
  int exp_tok[2048][$];  // steps launched, not yet at their unit (id*4 + step), in order
  int exp_dma[2048][$];
  int tokf[2048][$];  // steps at their unit, not yet completed
  int dmaf[2048][$];

  initial begin
    foreach (run_id[k]) begin
      run_id[k]   = -1;
      held_id[k]  = -1;
      kick_out[k] = 0;
    end
  end

  function automatic int ckey(bit dir, int chan);
    return (int'(dir) << 10) | chan;
  endfunction

  function automatic bit step_done(int id, int s);
    return (!c_plan[id].tok[s] || c_tok_cpl[id][s]) && (c_plan[id].dma[s] == 0 || c_dma_cpl[id][s]);
  endfunction

  function automatic bit all_done(int id);
    for (int s = 0; s < c_plan[id].n; s++) if (!step_done(id, s)) return 0;
    return 1;
  endfunction

  function automatic void dump_key(int key);
    foreach (chq[key][k]) begin
      int id;
      id = chq[key][k];
      $display(
          "  id %0d op %0d take %0d ended %0d refused %0d launched tok %b dma %b tok_iss %b tok_cpl %b dma_iss %b dma_cpl %b",
          id, c_op[id], c_take_t[id], c_ended[id], c_refused[id], c_tok_lau[id], c_dma_lau[id],
          c_tok_iss[id], c_tok_cpl[id], c_dma_iss[id], c_dma_cpl[id]);
    end
    foreach (kq[key][k]) $display("  kick id %0d take %0d", kq[key][k], c_take_t[kq[key][k]]);
    $display(
        "  running id %0d, held id %0d, %0d token and %0d DMA steps launched not yet issued, %0d and %0d at their units",
        run_id[key], held_id[key], exp_tok[key].size(), exp_dma[key].size(), tokf[key].size(),
        dmaf[key].size());
  endfunction

  // What the random test reaches: steps that wait for a full unit, answers of ended
  // commands, the most DMA steps out, and events of one channel picked back to back or
  // two and three apart (the update stage forwards from the three writes in flight):
  // launch then answer, answer then launch, two answers, a reset and an ended command's
  // answer in either order.
  localparam int PairLa = 0, PairAl = 1, PairAa = 2, PairRs = 3, PairSr = 4;
  int n_held = 0, n_stale = 0, max_dma_out = 0;
  int pair_cnt[5][3];
  int ev_kind_h[3] = '{0, 0, 0};  // 0 none, 1 launch, 2 answer, 3 ended command's answer,
  int ev_key_h[3] = '{-1, -1, -1};  // 4 reset, 5 other command
  int ev_kind, ev_key;
  initial foreach (pair_cnt[i, j]) pair_cnt[i][j] = 0;

  function automatic void count_pairs();
    for (int d = 0; d < 3; d++) begin
      int k;
      k = ev_kind_h[d];
      if (ev_kind == 0 || ev_key_h[d] != ev_key) continue;
      if (k == 1 && ev_kind >= 2 && ev_kind <= 3) pair_cnt[PairLa][d]++;
      if (k >= 2 && k <= 3 && ev_kind == 1) pair_cnt[PairAl][d]++;
      if (k >= 2 && k <= 3 && ev_kind >= 2 && ev_kind <= 3) pair_cnt[PairAa][d]++;
      if (k == 4 && ev_kind == 3) pair_cnt[PairRs][d]++;
      if (k == 3 && ev_kind == 4) pair_cnt[PairSr][d]++;
    end
    for (int d = 2; d > 0; d--) begin
      ev_kind_h[d] = ev_kind_h[d-1];
      ev_key_h[d]  = ev_key_h[d-1];
    end
    ev_kind_h[0] = ev_kind;
    ev_key_h[0]  = ev_key;
  endfunction

  // Steps launched and not yet answered, per unit (kicks aside).
  function automatic int tok_out(int key);
    return exp_tok[key].size() + tokf[key].size();
  endfunction

  function automatic int dma_out(int key);
    return exp_dma[key].size() + dmaf[key].size();
  endfunction

  function automatic bit step_launched(int id, int s);
    return (!c_plan[id].tok[s] || c_tok_lau[id][s]) && (c_plan[id].dma[s] == 0 || c_dma_lau[id][s]);
  endfunction

  // Step s of command id becomes the running step: count it if a unit it needs is full.
  function automatic void note_step(int key, int id, int s);
    bit tok_full, dma_full;
    if (s >= c_plan[id].n) return;
    tok_full = c_plan[id].tok[s] && tok_out(key) != 0;
    dma_full = c_plan[id].dma[s] != 0 && dma_out(key) >= 3;
    if (tok_full || dma_full) n_held++;
  endfunction

  // A pop of the channel's launch FIFO: what the running command's current step still
  // has to send, to each unit that has room.
  function automatic void launch(int key);
    int id, s;
    id = run_id[key];
    if (id < 0) begin
      fail($sformatf("launch on dir %0d chan %0d with no command running", key >> 10, key & 1023));
      return;
    end
    s = 0;
    while (s < c_plan[id].n && step_launched(id, s)) s++;
    if (s >= c_plan[id].n) begin
      fail($sformatf(
           "launch on dir %0d chan %0d: command %0d has no step left", key >> 10, key & 1023, id));
      dump_key(key);
      return;
    end
    for (int p = 0; p < s; p++) begin
      if (!step_done(id, p)) begin
        fail($sformatf(
             "launch on dir %0d chan %0d: step %0d before step %0d completed",
             key >> 10,
             key & 1023,
             s,
             p
             ));
        dump_key(key);
        return;
      end
    end
    if (c_plan[id].tok[s] && !c_tok_lau[id][s] && tok_out(key) == 0) begin
      c_tok_lau[id][s] = 1;
      exp_tok[key].push_back(id * 4 + s);
    end
    if (c_plan[id].dma[s] != 0 && !c_dma_lau[id][s] && dma_out(key) < 3) begin
      c_dma_lau[id][s] = 1;
      exp_dma[key].push_back(id * 4 + s);
      if (dma_out(key) > max_dma_out) max_dma_out = dma_out(key);
    end
  endfunction

  // A step's token or DMA command at its unit: the next launched one, with its op.
  function automatic int issued(bit is_dma, int key, int op);
    int it, id, exp_op;
    string what;
    what = "token";
    if (is_dma) what = "DMA";
    if (is_dma && op == int'(DmaKick)) begin
      foreach (kq[key][k]) if (!c_dma_iss[kq[key][k]][0]) return kq[key][k] * 4;
      return -1;
    end
    if ((is_dma ? exp_dma[key].size() : exp_tok[key].size()) == 0) return -1;
    it = is_dma ? exp_dma[key].pop_front() : exp_tok[key].pop_front();
    id = it / 4;
    exp_op = is_dma ? c_plan[id].dma[it%4] : int'(c_op[id]);
    if (op != exp_op)
      fail($sformatf(
           "%s op %0d dir %0d chan %0d, the launched step has op %0d",
           what,
           op,
           key >> 10,
           key & 1023,
           exp_op
           ));
    return it;
  endfunction

  int trace_key = -1;
  initial void'($value$plusargs("trace_key=%d", trace_key));
  always @(posedge clk) begin
    if (rst_n && trace_key >= 0) begin
      if (u_cmd.take_lq_rx && ckey(0, int'(u_cmd.lq_rx_chan)) == trace_key)
        $display("T@%0d launch", cycle);
      if (u_cmd.take_lq_tx && ckey(1, int'(u_cmd.lq_tx_chan)) == trace_key)
        $display("T@%0d launch", cycle);
      if (rx_tok.valid && rx_tok.ready && ckey(
              rx_tok.data.dir, int'(rx_tok.data.chan)
          ) == trace_key)
        $display("T@%0d rx_tok op %0d", cycle, rx_tok.data.op);
      if (tx_tok.valid && tx_tok.ready && ckey(
              tx_tok.data.dir, int'(tx_tok.data.chan)
          ) == trace_key)
        $display("T@%0d tx_tok op %0d", cycle, tx_tok.data.op);
      if (dma_cmd.valid && dma_cmd.ready && ckey(
              dma_cmd.data.dir, int'(dma_cmd.data.chan)
          ) == trace_key)
        $display("T@%0d dma op %0d", cycle, dma_cmd.data.op);
      if (rx_tok_done.valid && ckey(rx_tok_done.data.dir, int'(rx_tok_done.data.chan)) == trace_key)
        $display("T@%0d rx_done op %0d", cycle, rx_tok_done.data.op);
      if (tx_tok_done.valid && ckey(tx_tok_done.data.dir, int'(tx_tok_done.data.chan)) == trace_key)
        $display("T@%0d tx_done op %0d", cycle, tx_tok_done.data.op);
      if (dma_done.valid && ckey(dma_done.data.dir, int'(dma_done.data.chan)) == trace_key)
        $display("T@%0d dma_done op %0d", cycle, dma_done.data.op);
      if (ev_cmd.valid && ev_cmd.ready && ckey(
              ev_cmd.data.dir, int'(ev_cmd.data.chan)
          ) == trace_key)
        $display("T@%0d CMD_DONE info %02x", cycle, ev_cmd.data.info);
      if (cmd_in.valid && cmd_in.ready && ckey(
              cmd_in.data.dir, int'(cmd_in.data.chan)
          ) == trace_key)
        $display("T@%0d take op %0d id %0d", cycle, cmd_in.data.op, n_cmd);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      ev_kind = 0;
      ev_key  = -1;
      // Launches (the executor's pops of its launch FIFOs, observed only).
      if (u_cmd.take_lq_rx) begin
        ev_kind = 1;
        ev_key  = ckey(0, int'(u_cmd.lq_rx_chan));
        launch(ev_key);
      end
      if (u_cmd.take_lq_tx) begin
        ev_kind = 1;
        ev_key  = ckey(1, int'(u_cmd.lq_tx_chan));
        launch(ev_key);
      end
      // Issued items.
      for (int d = 0; d < 2; d++) begin
        bit   v;
        cmd_t t;
        v = (d == 1) ? (tx_tok.valid && tx_tok.ready) : (rx_tok.valid && rx_tok.ready);
        t = (d == 1) ? tx_tok.data : rx_tok.data;
        if (v) begin
          int key, it;
          key = ckey(t.dir, int'(t.chan));
          if (t.dir != d[0]) fail("token on the wrong engine");
          it = issued(0, key, int'(t.op));
          if (it < 0) begin
            fail($sformatf("unexpected token op %0d dir %0d chan %0d", t.op, t.dir, t.chan));
            dump_key(key);
          end else begin
            c_tok_iss[it/4][it%4] = 1;
            tokf[key].push_back(it);
          end
        end
      end
      if (dma_cmd.valid && dma_cmd.ready) begin
        int key, it;
        key = ckey(dma_cmd.data.dir, int'(dma_cmd.data.chan));
        it  = issued(1, key, int'(dma_cmd.data.op));
        if (it < 0) begin
          fail($sformatf(
               "unexpected DMA op %0d dir %0d chan %0d",
               dma_cmd.data.op,
               dma_cmd.data.dir,
               dma_cmd.data.chan
               ));
          dump_key(key);
        end else begin
          c_dma_iss[it/4][it%4] = 1;
          // A kick's answer comes outside the channel's order and is not counted.
          if (dma_cmd.data.op == DmaKick) kick_out[key]++;
          else dmaf[key].push_back(it);
          // A kick's CMD_DONE is posted at once: it may come before or after its DMA op.
          if (dma_cmd.data.op == DmaKick && c_posted[it/4]) begin
            int at;
            at = -1;
            foreach (kq[key][k]) if (at < 0 && kq[key][k] == it / 4) at = k;
            if (at >= 0) kq[key].delete(at);
          end
        end
      end
      // CMD_DONE: INFO [2:0] OP, [5:4] RESULT (architecture.rst, Commands).
      if (ev_cmd.valid && ev_cmd.ready) begin
        int key, id, op, res, found;
        event_t e;
        e   = ev_cmd.data;
        key = ckey(e.dir, int'(e.chan));
        op  = int'(e.info[2:0]);
        res = int'(e.info[5:4]);
        id  = -1;
        if (e.ev_type != EvCmdDone || e.fenced || e.info[15:6] != 0 || e.info[3] != 0
            || res > ResRefused)
          fail($sformatf("malformed CMD_DONE info 0x%04x", e.info));
        else if (op == int'(CmdKick)) begin
          found = -1;
          foreach (kq[key][k]) if (found < 0 && !c_posted[kq[key][k]]) found = k;
          if (found < 0) fail("CMD_DONE of a kick that was not taken");
          else begin
            id = kq[key][found];
            if (res != ResDone) fail($sformatf("kick CMD_DONE with RESULT %0d", res));
            if (c_dma_iss[id][0]) kq[key].delete(found);
          end
        end else if (res == ResRefused) begin
          // Posted at once: the first refused command of that op not yet posted.
          found = -1;
          foreach (chq[key][k]) begin
            int j;
            j = chq[key][k];
            if (found < 0 && int'(c_op[j]) == op && c_refused[j]) found = k;
          end
          if (found < 0) begin
            fail($sformatf(
                 "CMD_DONE op %0d dir %0d chan %0d RESULT 2 without a refused command",
                 op,
                 e.dir,
                 e.chan
                 ));
            dump_key(key);
          end else begin
            id = chq[key][found];
            chq[key].delete(found);
          end
        end else if (chq[key].size() == 0 || int'(c_op[chq[key][0]]) != op) begin
          fail($sformatf(
               "CMD_DONE op %0d dir %0d chan %0d RESULT %0d out of command order",
               op,
               e.dir,
               e.chan,
               res
               ));
          dump_key(key);
        end else begin
          id = chq[key][0];
          if (res == ResDone && !all_done(id)) begin
            fail($sformatf(
                 "CMD_DONE op %0d dir %0d chan %0d RESULT 0 before its steps completed",
                 op,
                 e.dir,
                 e.chan
                 ));
            dump_key(key);
          end
          if (res == ResEnded && !c_ended[id])
            fail($sformatf(
                 "CMD_DONE op %0d dir %0d chan %0d RESULT 1 without a reset or abort after it",
                 op,
                 e.dir,
                 e.chan
                 ));
          if (res == ResDone && c_ended[id])
            fail($sformatf(
                 "CMD_DONE op %0d dir %0d chan %0d RESULT 0 of a command a later one ended",
                 op,
                 e.dir,
                 e.chan
                 ));
          void'(chq[key].pop_front());
        end
        if (id >= 0) begin
          c_posted[id] = 1;
          c_res[id] = res;
          c_post_t[id] = cycle;
          n_res[res]++;
          n_cmd_done++;
        end
      end
      // Completions (of ended commands too: the executor drops those).
      for (int u = 0; u < 3; u++) begin
        bit v;
        int key, op;
        v = (u == 0) ? rx_tok_done.valid && rx_tok_done.ready :
            (u == 1) ? tx_tok_done.valid && tx_tok_done.ready : dma_done.valid && dma_done.ready;
        if (v) begin
          int it;
          if (u == 0) begin
            key = ckey(rx_tok_done.data.dir, int'(rx_tok_done.data.chan));
            op  = int'(rx_tok_done.data.op);
          end else if (u == 1) begin
            key = ckey(tx_tok_done.data.dir, int'(tx_tok_done.data.chan));
            op  = int'(tx_tok_done.data.op);
          end else begin
            key = ckey(dma_done.data.dir, int'(dma_done.data.chan));
            op  = int'(dma_done.data.op);
          end
          if (u == 2 && op == int'(DmaKick)) begin
            if (kick_out[key] == 0) fail("kick answered that was not given");
            else kick_out[key]--;
          end else if ((u < 2 ? tokf[key].size() : dmaf[key].size()) == 0)
            fail("completion without an item");
          else begin
            it = (u < 2) ? tokf[key].pop_front() : dmaf[key].pop_front();
            if (op != ((u < 2) ? int'(c_op[it/4]) : c_plan[it/4].dma[it%4]))
              fail($sformatf(
                   "completion op %0d out of order on dir %0d chan %0d", op, key >> 10, key & 1023
                   ));
            if (u < 2) c_tok_cpl[it/4][it%4] = 1;
            else c_dma_cpl[it/4][it%4] = 1;
            ev_kind = (it / 4 == run_id[key]) ? 2 : 3;
            ev_key  = key;
            if (ev_kind == 3) n_stale++;
            // The running command's last completion: it posts, and the held one starts.
            // One of an ended command is dropped.
            if (it / 4 == run_id[key] && all_done(it / 4)) begin
              run_id[key]  = held_id[key];
              held_id[key] = -1;
              if (run_id[key] >= 0) note_step(key, run_id[key], 0);
            end else if (it / 4 == run_id[key] && step_done(it / 4, it % 4)) begin
              note_step(key, it / 4, it % 4 + 1);
            end
          end
        end
      end
      // Commands taken.
      if (cmd_in.valid && cmd_in.ready) begin
        int id, key;
        id = n_cmd++;
        key = ckey(cmd_in.data.dir, int'(cmd_in.data.chan));
        ev_kind = (cmd_in.data.op == CmdReset) ? 4 : 5;
        ev_key = key;
        c_op[id] = cmd_in.data.op;
        c_dir[id] = cmd_in.data.dir;
        c_chan[id] = int'(cmd_in.data.chan);
        c_plan[id] = cmd_plan(cmd_in.data.op, cmd_in.data.dir);
        c_take_t[id] = cycle;
        c_res[id] = -1;
        if (cmd_in.data.op == CmdKick) kq[key].push_back(id);
        else begin
          int run;
          run = run_id[key];
          if (run < 0) begin
            run_id[key] = id;
            note_step(key, id, 0);
          end else if (cmd_in.data.op == CmdReset || (cmd_in.data.op == CmdAbort
                                                       && c_op[run] == CmdStop)) begin
            // Ends the running and the held command, then starts.
            c_ended[run] = 1;
            if (held_id[key] >= 0) c_ended[held_id[key]] = 1;
            run_id[key]  = id;
            held_id[key] = -1;
            note_step(key, id, 0);
          end else if (held_id[key] < 0) begin
            held_id[key] = id;
          end else begin
            c_refused[id] = 1;
          end
          chq[key].push_back(id);
        end
      end
      count_pairs();
    end
  end

  ////// Event-queue checker //////
  // Each entry written: address and PHASE from its index, content equal to the next
  // event of its source (events skipped were dropped), fence taken from the event.
  // EQ_LOST = drops + holes - N of the OVERFLOW events written.
  typedef struct packed {
    logic stale;
    logic ovf;
    logic [15:0] n;
    logic [31:0] addr;
    logic [31:0] data;
  } prec_t;
  event_t srcq [7] [$];
  prec_t  pushq[$];
  int ev_acc = 0, ev_written = 0, ev_dropped = 0, ev_holes = 0, ovf_sub = 0, ovf_events = 0;
  int src_acc[7];  // events accepted per source, for the round-robin test
  int k_live = 0;
  bit next_push_stale = 0;
  bit ovf_due = 0;
  bit loa_expect = 0;
  bit [15:0] last_ovf_n;
  int hole_addr[bit [31:0]];
  bit [31:0] last_push_addr;
  bit eq_en_now = 0;
  longint eq_en_t = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Answers, in push order.
      if (ev_wr.done_valid) begin
        prec_t r;
        if (pushq.size() == 0) fail("event write answer without a write");
        else begin
          r = pushq.pop_front();
          if (r.stale) begin
            if (r.ovf) ovf_sub += int'(r.n);
          end else begin
            if (ev_wr.done_err) begin
              ev_holes++;
              hole_addr[r.addr] = 1;
            end else if (r.ovf) ovf_sub += int'(r.n);
            if (!ev_wr.done_err && hole_addr.exists(r.addr)) hole_addr.delete(r.addr);
          end
        end
      end
      // Writes pushed.
      if (ev_wr.valid && ev_wr.ready) begin
        prec_t r;
        event_t e;
        bit [31:0] exp_addr;
        int sz, src, found;
        r.stale = next_push_stale;
        r.addr = ev_wr.addr;
        r.data = ev_wr.data;
        r.ovf = (ev_wr.data[30:27] == 4'(EvOverflow));
        r.n = ev_wr.data[15:0];
        next_push_stale = 0;
        if (!eq_en_now && cycle > eq_en_t)
          fail($sformatf("event entry 0x%08x written while CTRL.EQ_EN = 0", ev_wr.data));
        sz = int'(evq_regs.eq_size);
        if (!r.stale) begin
          exp_addr = {evq_regs.eq_base, 2'b00} + 32'(4 * (k_live % (1 << sz)));
          if (ev_wr.addr != exp_addr)
            fail($sformatf("event %0d at 0x%08x, expected 0x%08x", k_live, ev_wr.addr, exp_addr));
          if (ev_wr.data[31] != (((k_live >> sz) & 1) == 0))
            fail($sformatf("event %0d PHASE %0d", k_live, ev_wr.data[31]));
          k_live++;
        end
        last_push_addr = ev_wr.addr;
        e.ev_type = ev_type_e'(ev_wr.data[30:27]);
        e.dir = ev_wr.data[26];
        e.chan = ev_wr.data[25:16];
        e.info = ev_wr.data[15:0];
        // After a drop the writer is empty, so the next entry must be the OVERFLOW report.
        if (ovf_due && !r.ovf) fail("entry written before the OVERFLOW report");
        if (r.ovf) ovf_due = 0;
        if (r.ovf) begin
          ovf_events++;
          last_ovf_n = r.n;
          if (ev_wr.dep_valid) fail("OVERFLOW entry fenced");
          if (r.n == 0) fail("OVERFLOW entry with N = 0");
        end else begin
          src   = (e.ev_type == EvCmdDone) ? 6 : int'(e.chan[9:7]);
          found = -1;
          foreach (srcq[src][k]) begin
            event_t s;
            s = srcq[src][k];
            if (found < 0 && s.ev_type == e.ev_type && s.dir == e.dir && s.chan == e.chan
                && s.info == e.info && s.fenced == ev_wr.dep_valid
                && (!s.fenced || s.fence_tag == ev_wr.dep_tag))
              found = k;
          end
          if (found < 0) fail($sformatf("event entry 0x%08x from no source", ev_wr.data));
          else begin
            ev_dropped += found;
            for (int k = 0; k <= found; k++) void'(srcq[src].pop_front());
            ev_written++;
          end
        end
        pushq.push_back(r);
      end
      if (u_evq.ev_drop) ovf_due = 1;  // the unit's drop strobe, observed only
      // Reconfiguration: indices restart; writes in flight belong to the old queue.
      if (evq_regs.eq_cfg_wr) begin
        for (int i = 0; i < pushq.size(); i++) pushq[i].stale = 1;
        if (ev_wr.valid && !ev_wr.ready) next_push_stale = 1;
        k_live = 0;
      end
      // Events accepted from the sources.
      for (int i = 0; i < 6; i++) begin
        bit v;
        event_t e;
        case (i)
          0: begin
            v = ev_src[0].valid && ev_src[0].ready;
            e = ev_src[0].data;
          end
          1: begin
            v = ev_src[1].valid && ev_src[1].ready;
            e = ev_src[1].data;
          end
          2: begin
            v = ev_src[2].valid && ev_src[2].ready;
            e = ev_src[2].data;
          end
          3: begin
            v = ev_src[3].valid && ev_src[3].ready;
            e = ev_src[3].data;
          end
          4: begin
            v = ev_src[4].valid && ev_src[4].ready;
            e = ev_src[4].data;
          end
          default: begin
            v = ev_src[5].valid && ev_src[5].ready;
            e = ev_src[5].data;
          end
        endcase
        if (v) begin
          src_acc[i]++;
          srcq[i].push_back(e);
          ev_acc++;
        end
      end
      if (ev_cmd.valid && ev_cmd.ready) begin
        srcq[6].push_back(ev_cmd.data);
        ev_acc++;
      end
    end
  end

  function automatic int lost_expect();
    int pending;
    pending = 0;
    for (int i = 0; i < 7; i++) pending += srcq[i].size();
    return ev_dropped + pending + ev_holes - ovf_sub;
  endfunction

  ////// Stimulus helpers //////
  int ev_seq[6] = '{default: 0};
  function automatic event_t mk_ev(int src, bit loa = 0);
    event_t e;
    ev_type_e types[9] = '{
        EvFrameDone,
        EvRingEmpty,
        EvUnderrun,
        EvLost,
        EvBusErr,
        EvMapSwapped,
        EvLoa,
        EvClkLoss,
        EvTxfUfl
    };
    e.ev_type = loa ? EvLoa : types[$urandom_range(8)];
    e.dir = 1'($urandom_range(1));
    e.chan = {3'(src), 7'(ev_seq[src])};
    e.info = 16'(ev_seq[src]);
    e.fenced = 1'($urandom_range(1));
    e.fence_tag = TagW'($urandom);
    ev_seq[src]++;
    return e;
  endfunction

  task automatic wait_evq_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      if (src_backlog() == 0 && !ev_wr.valid && u_fence.n_done == u_fence.n_acc
          && !(|{ev_src[0].valid, ev_src[1].valid, ev_src[2].valid, ev_src[3].valid,
                 ev_src[4].valid, ev_src[5].valid, ev_cmd.valid}))
        quiet++;
      else quiet = 0;
    end
  endtask

  // CTRL.EQ_EN (registers.rst, CTRL.EQ_EN); the checker fails any event write pushed after it reads 0.
  task automatic set_eq_en(bit en);
    wr(20'h0000C, {30'b0, en, enable});
    eq_en_now = en;
    eq_en_t   = cycle;
  endtask

  task automatic wait_eq_idle();
    bit [31:0] d;
    int t;
    t = 0;
    do begin
      rd(20'h00010, d);
      t++;
    end while (d[2] && t < 2000);
    if (d[2]) fail("STATUS.EQ_BUSY stays 1");
  endtask

  // registers.rst, EQ_BASE: the queue moves only with EQ_EN = 0 and no event write outstanding.
  task automatic eq_config(bit [31:0] base, int size);
    set_eq_en(0);
    wait_eq_idle();
    wr(20'h00030, base);
    wr(20'h00034, 32'(size));
    set_eq_en(1);
  endtask

  ////// Test: accesses while the reset sweep runs //////
  task automatic test_init_stall();
    bit [31:0] d;
    int n0;
    expect_rd(20'h00010, 32'h1, 32'h3, "STATUS.INIT_BUSY during the sweep");
    n0 = u_wb.n_rsp;
    u_wb.post(1'b0, 20'h10000, '0, 4'hF);
    u_wb.post(1'b0, 20'h00000, '0, 4'hF);
    repeat (100) @(posedge clk);
    if (u_wb.n_rsp != n0) fail("window access answered during the reset sweep");
    if (u_wb.n_acc != n0) fail("window access accepted during the reset sweep");
    init_done = 1'b1;
    u_wb.wait_idle();
    d = u_wb.rspq[u_wb.rspq.size()-2].dat;
    if (d != win_default(BRxMap, 0)) fail("map read after the sweep");
    if (u_wb.rspq[u_wb.rspq.size()-1].dat != 32'h4D444843) fail("ID after the window read");
    expect_rd(20'h00010, 32'h0, 32'h3, "STATUS after the sweep");
  endtask

  ////// Test: the host drops CYC with window accesses outstanding //////
  task automatic test_cyc_abort();
    int ab0;
    u_wb.wait_idle();
    ab0 = u_wb.n_aborted;
    u_win_rx_map.lat_max = 40;
    for (int i = 0; i < 3; i++) u_wb.post(1'b0, 20'h10000 + 20'(4 * i), '0, 4'hF);
    while (u_wb.n_acc < u_wb.n_posted) @(posedge clk);
    u_wb.abort_req = 1;
    while (u_wb.abort_req) @(posedge clk);
    if (u_wb.n_aborted == ab0) fail("CYC abort: nothing was outstanding");
    repeat (80) @(posedge clk);
    u_win_rx_map.lat_max = 6;
    expect_rd(20'h00000, 32'h4D444843, '1, "ID after an abandoned cycle");
    if (u_wb.n_stray != 0) fail($sformatf("%0d responses after CYC was dropped", u_wb.n_stray));
    $display("cyc_abort: %0d requests abandoned", u_wb.n_aborted - ab0);
  endtask

  ////// Test: random pipelined accesses to every register and window //////
  bit m_enable, m_eq_en;
  bit [29:0] m_base;
  bit [ 3:0] m_size;
  bit [15:0] m_cons, m_cc, m_ct, m_bt;
  bit [3:0] m_irq_en;
  int m_map_wr_err = 0;
  int m_swap_rx[H] = '{default: 0};
  int m_swap_tx[H] = '{default: 0};
  bit [31:0] wref[int];

  function automatic void glob_model(bit we, int word, bit [31:0] d, output bit err,
                                     output bit [31:0] rdat, output bit [31:0] mask);
    err  = 0;
    rdat = 0;
    mask = '1;
    case (word)
      'h00: begin
        rdat = 32'h4D444843;
        err  = we;
      end
      'h01: begin
        rdat = 32'h00000100;
        err  = we;
      end
      'h02: begin
        rdat = {16'(C), 8'(S / 4), 8'(H)};
        err  = we;
      end
      'h03: begin
        if (we) begin
          m_enable = d[0];
          m_eq_en  = d[1];
        end
        rdat = {30'b0, m_eq_en, m_enable};
      end
      'h04: begin
        rdat = 0;
        err  = we;
      end
      'h05: rdat = 0;
      'h06:
      if (we)
        for (int h = 0; h < H; h++) begin
          if (d[h] == 1'b1) m_swap_rx[h]++;
          if (d[16+h] == 1'b1) m_swap_tx[h]++;
        end
      'h07: begin
        rdat = {16'(tx_map_busy), 16'(rx_map_busy)};
        err  = we;
      end
      'h08: begin
        rdat = {16'(clk_ok), 16'(aligned)};
        err  = we;
      end
      'h09: rdat = 0;
      'h0A: begin
        err  = we;
        mask = 0;
      end
      'h0C: begin
        // registers.rst, EQ_BASE: ERR while EQ_EN = 1 (no event write is outstanding in this test).
        if (we && m_eq_en) err = 1;
        else if (we) begin
          m_base = d[31:2];
          m_cons = 0;
        end
        rdat = {m_base, 2'b00};
      end
      'h0D: begin
        if (we && m_eq_en) err = 1;
        else if (we) begin
          m_size = d[3:0];
          m_cons = 0;
        end
        rdat = 32'(m_size);
      end
      'h0E: begin
        rdat = 0;
        err  = we;
      end
      'h0F: begin
        if (we) m_cons = d[15:0];
        rdat = 32'(m_cons);
      end
      'h10: begin
        rdat = 0;
        err  = we;
      end
      'h11: begin
        rdat = 0;
        mask = 32'hE;
      end
      'h12: begin
        if (we) m_irq_en = d[3:0];
        rdat = 32'(m_irq_en);
      end
      'h13: begin
        if (we) m_cc = d[15:0];
        rdat = 32'(m_cc);
      end
      'h14: begin
        if (we) m_ct = d[15:0];
        rdat = 32'(m_ct);
      end
      'h15: begin
        if (we) m_bt = d[15:0];
        rdat = 32'(m_bt);
      end
      default: err = 1;
    endcase
    if (we) rdat = 0;
  endfunction

  function automatic bit [19:0] rand_adr();
    int r, idxw, off, ch;
    bit [19:0] a;
    idxw = log2i(H) + log2i(S);
    r = $urandom_range(99);
    if (r < 35) a = 20'(4 * $urandom_range(63));
    else if (r < 65) begin
      if ($urandom_range(99) < 85)
        off = ($urandom_range(
            1
        ) << idxw) | ($urandom_range(
            H - 1
        ) << log2i(
            S
        )) | $urandom_range(
            S - 1
        );
      else off = $urandom_range(4095);
      a = ((r < 50) ? 20'h10000 : 20'h14000) + 20'(4 * off);
    end else if (r < 85) begin
      ch = ($urandom_range(99) < 90) ? $urandom_range(C - 1) : $urandom_range(1023);
      a  = 20'h40000 + 20'(32 * ch + 4 * $urandom_range(7));
    end else if (r < 96) begin
      ch = ($urandom_range(99) < 90) ? $urandom_range(C - 1) : $urandom_range(1023);
      a  = 20'h50000 + 20'(16 * ch + 4 * $urandom_range(3));
    end else begin
      a = 20'($urandom);  // anywhere: mostly unmapped
    end
    return a | 20'($urandom_range(3));
  endfunction

  task automatic test_regs_random(int n);
    typedef struct packed {
      logic err;
      logic [31:0] dat;
      logic [31:0] mask;
      logic [19:0] adr;
      logic we;
    } exp_t;
    exp_t expq [$];
    int   base;
    u_wb.wait_idle();
    base = u_wb.rspq.size();
    m_base = '0;
    m_size = 4'd4;
    m_cons = '0;
    m_enable = 0;
    m_eq_en = eq_en_now;
    m_irq_en = 0;
    m_cc = 0;
    m_ct = 0;
    m_bt = 16'd64;
    for (int i = 0; i < n; i++) begin
      bit we;
      bit [19:0] adr;
      bit [31:0] d, rdat, mask;
      bit [3:0] sel;
      bit err;
      acc_t a;
      adr = rand_adr();
      we  = 1'($urandom_range(1));
      d   = $urandom;
      sel = ($urandom_range(99) < 4) ? 4'($urandom_range(14)) : 4'hF;
      if (adr < 20'h100 && adr[7:2] == 6'h05) we = 0;  // commands have their own test
      a = decode(adr, we, sel);
      mask = '1;
      rdat = 0;
      err = 0;
      if (a.local_err) err = 1;
      else if (a.glob) glob_model(we, a.word, d, err, rdat, mask);
      else if (we) begin
        int k0, k1;
        k0  = a.bus0 * 65536 + a.addr0;
        k1  = a.bus1 * 65536 + a.addr1;
        err = win_err(a.bus0, a.addr0) || (a.nbus == 2 && win_err(a.bus1, a.addr1));
        if (!win_err(a.bus0, a.addr0)) wref[k0] = d;
        else if (a.bus0 <= BTxMap) m_map_wr_err++;
        if (a.nbus == 2 && !win_err(a.bus1, a.addr1)) wref[k1] = d;
      end else begin
        int k0;
        k0   = a.bus0 * 65536 + a.addr0;
        err  = win_err(a.bus0, a.addr0);
        rdat = err ? 0 : (wref.exists(k0) ? wref[k0] : win_default(a.bus0, a.addr0));
      end
      if (err) rdat = 0;
      expq.push_back('{err: err, dat: rdat, mask: mask, adr: adr, we: we});
      u_wb.post(we, adr, d, sel);
    end
    u_wb.wait_idle();
    for (int i = 0; i < n; i++) begin
      exp_t x;
      x = expq[i];
      if (u_wb.rspq[base+i].err != x.err)
        fail($sformatf(
             "access %0d (%s 0x%05x): ERR %0d, expected %0d",
             i,
             x.we ? "wr" : "rd",
             x.adr,
             u_wb.rspq[base+i].err,
             x.err
             ));
      else if ((u_wb.rspq[base+i].dat & x.mask) != (x.dat & x.mask))
        fail($sformatf(
             "access %0d (%s 0x%05x): data 0x%08x, expected 0x%08x",
             i,
             x.we ? "wr" : "rd",
             x.adr,
             u_wb.rspq[base+i].dat,
             x.dat
             ));
    end
    // Window contents: exactly the words written, at the addresses of the register map.
    begin
      int cnt[5];
      cnt = '{0, 0, 0, 0, 0};
      foreach (wref[k]) begin
        bit [31:0] got;
        int b, ad;
        b  = k / 65536;
        ad = k % 65536;
        cnt[b]++;
        case (b)
          BRxMap:  got = u_win_rx_map.mem.exists(ad) ? u_win_rx_map.mem[ad] : 32'hDEAD;
          BTxMap:  got = u_win_tx_map.mem.exists(ad) ? u_win_tx_map.mem[ad] : 32'hDEAD;
          BRxCfg:  got = u_win_rx_cfg.mem.exists(ad) ? u_win_rx_cfg.mem[ad] : 32'hDEAD;
          BTxCfg:  got = u_win_tx_cfg.mem.exists(ad) ? u_win_tx_cfg.mem[ad] : 32'hDEAD;
          default: got = u_win_dma.mem.exists(ad) ? u_win_dma.mem[ad] : 32'hDEAD;
        endcase
        if (got != wref[k])
          fail($sformatf("window %0d word 0x%04x holds 0x%08x, expected 0x%08x", b, ad, got, wref[k]
               ));
      end
      if (cnt[0] != u_win_rx_map.mem.size() || cnt[1] != u_win_tx_map.mem.size()
          || cnt[2] != u_win_rx_cfg.mem.size() || cnt[3] != u_win_tx_cfg.mem.size()
          || cnt[4] != u_win_dma.mem.size())
        fail("a window holds words never written there");
    end
    for (int h = 0; h < H; h++) begin
      if (swap_cnt_rx[h] != m_swap_rx[h] || swap_cnt_tx[h] != m_swap_tx[h])
        fail($sformatf(
             "MAP_SWAP pulses on highway %0d: %0d/%0d, expected %0d/%0d",
             h,
             swap_cnt_rx[h],
             swap_cnt_tx[h],
             m_swap_rx[h],
             m_swap_tx[h]
             ));
    end
    expect_rd(20'h00028, 32'(m_map_wr_err), '1, "MAP_WR_ERR");
    if (enable != m_enable) fail("CTRL.ENABLE output");
    eq_en_now = m_eq_en;
    eq_en_t   = cycle;
    $display("regs_random: %0d accesses, %0d window words, %0d stalled cycles", n, wref.size(),
             u_wb.stall_cycles);
  endtask

  ////// Test: status inputs and HWY_ERR //////
  task automatic test_status();
    bit [H-1:0] v;
    v = H'($urandom);
    rx_map_busy = v;
    tx_map_busy = ~v;
    aligned = H'($urandom);
    clk_ok = H'($urandom);
    repeat (2) @(posedge clk);
    expect_rd(20'h0001C, {16'(tx_map_busy), 16'(rx_map_busy)}, '1, "MAP_BUSY");
    expect_rd(20'h00020, {16'(clk_ok), 16'(aligned)}, '1, "HWY_STATUS");
    @(posedge clk);
    fp_err  <= H'(2);
    txf_ufl <= H'(1);
    @(posedge clk);
    fp_err  <= '0;
    txf_ufl <= '0;
    expect_rd(20'h00024, 32'h0001_0002, '1, "HWY_ERR set");
    wr(20'h00024, 32'h0000_0002);
    expect_rd(20'h00024, 32'h0001_0000, '1, "HWY_ERR after W1C of FP_ERR");
    wr(20'h00024, 32'hFFFF_FFFF);
    expect_rd(20'h00024, 32'h0, '1, "HWY_ERR cleared");
  endtask

  ////// Test: commands //////
  task automatic post_cmd(cmd_op_e op, bit dir, int chan, ref bit exp_err[$]);
    u_wb.post(1'b1, 20'h00014, {6'b0, 10'(chan), 7'b0, dir, 5'b0, 3'(op)}, 4'hF);
    exp_err.push_back(0);
  endtask

  task automatic check_cmd_rsp(int base, ref bit exp_err[$]);
    u_wb.wait_idle();
    foreach (exp_err[i]) begin
      if (u_wb.rspq[base+i].err != exp_err[i])
        fail($sformatf("CMD write %0d: ERR %0d, expected %0d", i, u_wb.rspq[base+i].err, exp_err[i]
             ));
    end
  endtask

  function automatic bit cmds_open();
    for (int k = 0; k < 2048; k++) if (chq[k].size() != 0 || kq[k].size() != 0) return 1;
    return 0;
  endfunction

  task automatic wait_cmds_done(int limit);
    int t;
    t = 0;
    while (t < limit) begin
      @(posedge clk);
      t++;
      if (!((u_wb.n_rsp + u_wb.n_aborted < u_wb.n_posted) || cmd_in.valid || cmds_open())) break;
    end
    if (t >= limit) begin
      fail("commands did not finish");
      for (int k = 0; k < 2048; k++)
      if (chq[k].size() != 0 || kq[k].size() != 0) begin
        $display("  open on dir %0d chan %0d:", k >> 10, k & 1023);
        dump_key(k);
      end
    end
  endtask

  task automatic test_cmd_random(int n);
    bit exp_err[$];
    int base, chans[3], first, res0[3];
    chans = '{0, 1, C - 1};
    u_wb.wait_idle();
    base  = u_wb.rspq.size();
    first = n_cmd;
    res0  = n_res;
    for (int i = 0; i < n; i++) begin
      int r;
      cmd_op_e op;
      r = $urandom_range(99);
      if (r < 3) begin
        // Not a command: ERR, nothing executed.
        bit [31:0] d;
        d = (C < 1024 && $urandom_range(1) == 1) ?
            {6'b0, 10'(C + $urandom_range(1023 - C)), 16'h0001} :
            32'(($urandom_range(1) == 1 ? 6 : 0) + $urandom_range(1));
        if (d[2:0] == 3'd1 && int'(d[25:16]) < C) d[2:0] = 3'd7;
        u_wb.post(1'b1, 20'h00014, d, 4'hF);
        exp_err.push_back(1);
        continue;
      end
      op = (r < 25) ? CmdStart : (r < 45) ? CmdStop : (r < 62) ? CmdAbort : (r < 75) ? CmdReset
          : CmdKick;
      post_cmd(op, 1'($urandom_range(1)), chans[$urandom_range(2)], exp_err);
      if ($urandom_range(99) < 10) repeat ($urandom_range(60)) @(posedge clk);
    end
    check_cmd_rsp(base, exp_err);
    wait_cmds_done(200000);
    $display(
        "cmd_random: %0d commands, %0d CMD_DONE: %0d done, %0d ended, %0d refused; %0d DMA steps answered at their replacement",
        n_cmd - first, n_cmd_done, n_res[0] - res0[0], n_res[1] - res0[1], n_res[2] - res0[2],
        u_dma.n_replaced);
    $display(
        "cmd_random: %0d steps waited for a full unit, %0d answers of ended commands, up to %0d DMA steps out",
        n_held, n_stale, max_dma_out);
    $display(
        "cmd_random: back to back, 1/2/3 apart: launch-answer %0d/%0d/%0d, answer-launch %0d/%0d/%0d, answer-answer %0d/%0d/%0d, reset-ended answer %0d/%0d/%0d, ended answer-reset %0d/%0d/%0d",
        pair_cnt[PairLa][0], pair_cnt[PairLa][1], pair_cnt[PairLa][2], pair_cnt[PairAl][0],
        pair_cnt[PairAl][1], pair_cnt[PairAl][2], pair_cnt[PairAa][0], pair_cnt[PairAa][1],
        pair_cnt[PairAa][2], pair_cnt[PairRs][0], pair_cnt[PairRs][1], pair_cnt[PairRs][2],
        pair_cnt[PairSr][0], pair_cnt[PairSr][1], pair_cnt[PairSr][2]);
    for (int k = 0; k < 2048; k++) begin
      if (tokf[k].size() != 0 || dmaf[k].size() != 0 || kick_out[k] != 0)
        fail("items without completion");
      if (exp_tok[k].size() != 0 || exp_dma[k].size() != 0) fail("steps launched, never issued");
    end
  endtask

  // architecture.rst, Commands, on receive channel 0 with its DMA held: a stop that waits blocks
  // no other channel; a kick of the same channel is not held; the next command is held
  // and a third refused at once; a reset ends the stop and the held command (RESULT 1
  // each). Then an abort ends a waiting transmit stop and its held command the same way.
  task automatic wait_posted(int id, int limit, string what);
    int t;
    t = 0;
    while (!c_posted[id] && t < limit) begin
      @(posedge clk);
      t++;
    end
    if (!c_posted[id]) fail($sformatf("%s: no CMD_DONE within %0d cycles", what, limit));
  endtask

  task automatic expect_res(int id, int res, string what);
    if (!c_posted[id]) fail($sformatf("%s: no CMD_DONE", what));
    else if (c_res[id] != res)
      fail($sformatf("%s: RESULT %0d, expected %0d", what, c_res[id], res));
  endtask

  typedef struct {
    cmd_op_e op;
    bit dir;
    int chan;
  } cmd_req_t;

  // Back-to-back CMD writes, all answered ACK; first: the id the first one gets.
  task automatic post_cmds(cmd_req_t reqs[$], output int first);
    bit exp_err[$];
    int base;
    u_wb.wait_idle();
    base  = u_wb.rspq.size();
    first = n_cmd;
    foreach (reqs[i]) post_cmd(reqs[i].op, reqs[i].dir, reqs[i].chan, exp_err);
    check_cmd_rsp(base, exp_err);
  endtask

  task automatic test_cmd_nonblocking();
    int id_stop, id_kick, id_held, id_reset, id_tstop, id_abort;
    wait_cmds_done(10000);
    u_dma.hold_key   = ckey(0, 0);
    u_dma.hold_until = u_dma.now + 3000;
    post_cmds('{'{CmdStop, 0, 0}, '{CmdKick, 0, 1}, '{CmdStart, 1, 1}}, id_stop);
    repeat (300) @(posedge clk);
    if (!c_posted[id_stop+1]) fail("no CMD_DONE for a kick of another channel within 300 cycles");
    if (!c_posted[id_stop+2]) fail("no CMD_DONE for a start of another channel within 300 cycles");
    if (c_posted[id_stop]) fail("stop done while the DMA still holds it");
    // Its own kick is not held; the next command is held, a third refused at once.
    post_cmds('{'{CmdKick, 0, 0}, '{CmdStart, 0, 0}, '{CmdStop, 0, 0}}, id_kick);
    id_held = id_kick + 1;
    wait_posted(id_kick, 300, "kick behind a running stop of its channel");
    wait_posted(id_kick + 2, 300, "third command while one is held");
    expect_res(id_kick + 2, ResRefused, "third command while one is held");
    if (c_posted[id_stop] || c_posted[id_held]) fail("stop or held start done while the DMA holds");
    post_cmds('{'{CmdReset, 0, 0}}, id_reset);
    wait_cmds_done(10000);
    expect_res(id_stop, ResEnded, "stop ended by a reset");
    expect_res(id_held, ResEnded, "held start ended by a reset");
    expect_res(id_reset, ResDone, "reset");
    if (c_post_t[id_reset] < c_post_t[id_held] || c_post_t[id_held] < c_post_t[id_stop])
      fail("CMD_DONE of stop, held start and reset out of order");
    u_dma.hold_key = -1;
    $display("cmd_nonblocking: kick of another channel done after %0d cycles, refusal after %0d",
             c_post_t[id_stop+1] - c_take_t[id_stop+1], c_post_t[id_kick+2] - c_take_t[id_kick+2]);
    // Transmit: the stop waits on its first DMA step; an abort ends it and the held one.
    u_dma.hold_key   = ckey(1, 1);
    u_dma.hold_until = u_dma.now + 2000;
    post_cmds('{'{CmdStop, 1, 1}, '{CmdStart, 1, 1}}, id_tstop);
    repeat (200) @(posedge clk);
    post_cmds('{'{CmdAbort, 1, 1}}, id_abort);
    wait_posted(id_tstop + 1, 300, "held start ended by an abort");
    expect_res(id_tstop, ResEnded, "transmit stop ended by an abort");
    expect_res(id_tstop + 1, ResEnded, "held start ended by an abort");
    wait_cmds_done(10000);
    expect_res(id_abort, ResDone, "abort");
    u_dma.hold_key = -1;
  endtask

  // architecture.rst, Commands, answers counted: a channel whose DMA answers late while
  // resets supersede each other, so three DMA steps are out, a launch waits for the
  // full unit and the ended commands' answers come after newer commands started; kicks
  // and starts of another channel go on meanwhile. Then random bursts on channels whose
  // DMA answers late.
  task automatic test_cmd_counts(int rounds);
    int first, held0, stale0, id;
    cmd_req_t burst[$];
    wait_cmds_done(10000);
    held0 = n_held;
    stale0 = n_stale;
    u_dma.hold_key = ckey(0, 1);
    u_dma.hold_until = u_dma.now + 2000;
    // Each reset's quiesce reaches the DMA before the next reset comes.
    for (int i = 0; i < 5; i++) begin
      int one;
      post_cmds('{'{CmdReset, 0, 1}}, one);
      if (i == 0) first = one;
      repeat (40) @(posedge clk);
    end
    wait_cmds_done(20000);
    for (int i = 0; i < 4; i++) expect_res(first + i, ResEnded, "reset superseded by a reset");
    expect_res(first + 4, ResDone, "last of five resets");
    if (n_held == held0) fail("five resets on a late DMA: no step waited for the full count");
    if (max_dma_out < 3) fail("five resets on a late DMA: fewer than three DMA steps out");
    // Another channel's quiesce is slow: start, kick, reset, start, kick of this one
    // finish meanwhile.
    u_dma.hold_key   = ckey(1, C - 1);
    u_dma.hold_until = u_dma.now + 3000;
    post_cmds('{'{CmdReset, 1, C - 1}}, first);
    post_cmds(
        '{
            '{CmdStart, 1, 0},
            '{CmdKick, 1, 0},
            '{CmdReset, 1, 0},
            '{CmdStart, 1, 0},
            '{CmdKick, 1, 0}
        },
        id);
    for (int i = 0; i < 5; i++)
      wait_posted(id + i, 1500, "command behind another channel's slow quiesce");
    if (c_posted[first]) fail("reset done while its DMA is held");
    wait_cmds_done(20000);
    u_dma.hold_key = -1;
    $display(
        "cmd_counts: %0d steps waited for a full unit, %0d answers of ended commands, up to %0d DMA steps out",
        n_held - held0, n_stale - stale0, max_dma_out);
    for (int r = 0; r < rounds; r++) begin
      int chan, dir;
      dir = $urandom_range(1);
      chan = (r % 3 == 0) ? 0 : (r % 3 == 1) ? 1 : C - 1;
      u_dma.hold_key = ckey(1'(dir), chan);
      u_dma.hold_until = u_dma.now + 100 + $urandom_range(1500);
      // Some back to back, some after their predecessor's steps reached the units.
      repeat (2 + $urandom_range(
          5
      )) begin
        int x;
        cmd_op_e op;
        x = $urandom_range(99);
        op = (x < 45) ? CmdReset : (x < 60) ? CmdAbort : (x < 75) ? CmdStop : (x < 90) ? CmdStart
            : CmdKick;
        burst.delete();
        burst.push_back('{op, 1'(dir), chan});
        post_cmds(burst, first);
        repeat ($urandom_range(1) * $urandom_range(60)) @(posedge clk);
      end
      repeat ($urandom_range(400)) @(posedge clk);
    end
    wait_cmds_done(50000);
    u_dma.hold_key = -1;
    $display(
        "cmd_counts: %0d rounds; in all %0d steps waited for a full unit, %0d answers of ended commands",
        rounds, n_held - held0, n_stale - stale0);
  endtask

  ////// Tests: event queue //////
  task automatic test_evq_full();
    bit [31:0] d, base;
    int k0;
    base = 32'h0002_0000;
    u_fence.err_pct = 0;
    eq_config(base, 4);
    wait_evq_quiet();
    expect_rd(20'h00038, 0, '1, "EQ_PROD after EQ_BASE");
    rd(20'h00040, d);
    if (int'(d) != lost_expect()) fail("EQ_LOST before the full test");
    k0 = int'(d);
    for (int i = 0; i < 20; i++) send_ev(0, mk_ev(0));
    wait_evq_quiet();
    expect_rd(20'h00038, 16, '1, "EQ_PROD with a full queue");
    expect_rd(20'h00040, 32'(k0 + 4), '1, "EQ_LOST after 4 drops");
    expect_rd(20'h00044, 32'h2, 32'h2, "IRQ_STATUS.OVERFLOW");
    for (int i = 0; i < 16; i++) begin
      d = u_fence.mem[base+4*i];
      if (d[31] != 1 || d[15:0] != 16'(ev_seq[0] - 20 + i))
        fail($sformatf("entry %0d = 0x%08x", i, d));
    end
    wr(20'h0003C, 16);
    wait_evq_quiet();
    d = u_fence.mem[base];
    if (d[31] != 0 || d[30:27] != 4'(EvOverflow) || d[15:0] != 16'(k0 + 4))
      fail($sformatf("OVERFLOW entry 0x%08x, expected N = %0d", d, k0 + 4));
    expect_rd(20'h00040, 0, '1, "EQ_LOST after the OVERFLOW event");
    send_ev(0, mk_ev(0));
    send_ev(0, mk_ev(0));
    wait_evq_quiet();
    expect_rd(20'h00038, 19, '1, "EQ_PROD after space returned");
    d = u_fence.mem[base+8];
    if (d[31] != 0 || d[15:0] != 16'(ev_seq[0] - 1)) fail($sformatf("entry 18 = 0x%08x", d));
    wr(20'h00044, 32'h2);
    expect_rd(20'h00044, 32'h0, 32'h2, "OVERFLOW after W1C");
    wr(20'h0003C, 19);
    $display("evq_full: 16 written, 4 dropped, OVERFLOW N = %0d", k0 + 4);
  endtask

  // Software frees one slot at a time while answers are slow: drops happen while an
  // OVERFLOW report is still unanswered, and the next report must still come first.
  task automatic test_evq_trickle();
    bit [31:0] d;
    int cons, ovf0;
    eq_config(32'h0007_0000, 4);
    wait_evq_quiet();
    ovf0 = ovf_events;
    u_fence.lat_min = 30;
    u_fence.lat_max = 40;
    for (int i = 0; i < 60; i++) send_ev(4, mk_ev(4));
    cons = 0;
    for (int i = 0; i < 40; i++) begin
      repeat (12) @(posedge clk);
      rd(20'h00038, d);
      if (int'(d[15:0]) > cons) cons++;
      wr(20'h0003C, 32'(cons));
    end
    u_fence.lat_min = 1;
    u_fence.lat_max = 12;
    for (int r = 0; r < 4; r++) begin
      wait_evq_quiet();
      rd(20'h00038, d);
      wr(20'h0003C, d);
    end
    wait_evq_quiet();
    rd(20'h00040, d);
    if (int'(d) != lost_expect())
      fail($sformatf("trickle: EQ_LOST %0d, expected %0d", d, lost_expect()));
    $display("evq_trickle: %0d OVERFLOW reports", ovf_events - ovf0);
  endtask

  task automatic test_evq_err();
    bit [31:0] d, base, stale;
    int lost0;
    base = 32'h0003_0000;
    eq_config(base, 5);
    wait_evq_quiet();
    u_fence.mem[base+8] = 32'h1234_5678;  // what the host had in slot 2
    rd(20'h00040, d);
    lost0 = int'(d);
    u_fence.force_err[u_fence.n_acc+2] = 1;
    for (int i = 0; i < 4; i++) send_ev(1, mk_ev(1));
    wait_evq_quiet();
    expect_rd(20'h00038, 4, '1, "EQ_PROD passes a failed write");
    expect_rd(20'h00040, 32'(lost0 + 1), '1, "EQ_LOST counts the hole");
    expect_rd(20'h00044, 32'h4, 32'h4, "IRQ_STATUS.BUS_ERR");
    stale = u_fence.mem[base+8];
    if (stale != 32'h1234_5678) fail("the failed slot was written");
    d = u_fence.mem[base+12];
    if (d[31] != 1) fail("entry after the hole");
    wr(20'h00044, 32'h4);
    wr(20'h0003C, 4);
    $display("evq_err: hole at slot 2 keeps 0x%08x", stale);
  endtask

  // registers.rst, CTRL.EQ_EN: while EQ_EN = 0 the writer takes every event and writes none; each counts
  // in EQ_LOST, and one OVERFLOW event carrying the count is written once it is 1 again.
  task automatic test_evq_en();
    bit [31:0] d, base;
    int lost0;
    base = 32'h000A_0000;
    eq_config(base, 5);
    wait_evq_quiet();
    rd(20'h00040, d);
    lost0 = int'(d);
    set_eq_en(0);
    for (int i = 0; i < 6; i++) send_ev(1, mk_ev(1));
    wait_evq_quiet();
    expect_rd(20'h00038, 0, '1, "EQ_PROD while EQ_EN = 0");
    expect_rd(20'h00040, 32'(lost0 + 6), '1, "EQ_LOST counts the events while EQ_EN = 0");
    if (src_backlog() != 0) fail("a source waits while EQ_EN = 0");
    set_eq_en(1);
    wait_evq_quiet();
    expect_rd(20'h00038, 1, '1, "EQ_PROD after EQ_EN = 1: the OVERFLOW report");
    d = u_fence.mem[base];
    if (d[30:27] != 4'(EvOverflow) || d[15:0] != 16'(lost0 + 6) || d[31] != 1)
      fail($sformatf("entry 0 = 0x%08x, expected OVERFLOW with N = %0d", d, lost0 + 6));
    expect_rd(20'h00040, 0, '1, "EQ_LOST after the OVERFLOW event");
    send_ev(1, mk_ev(1));
    wait_evq_quiet();
    expect_rd(20'h00038, 2, '1, "EQ_PROD after an event with EQ_EN = 1");
    d = u_fence.mem[base+4];
    if (d[15:0] != 16'(ev_seq[1] - 1)) fail($sformatf("entry 1 = 0x%08x", d));
    wr(20'h00044, 32'h2);
    wr(20'h0003C, 2);
    $display("evq_en: 6 events while EQ_EN = 0, OVERFLOW N = %0d", lost0 + 6);
  endtask

  // EQ_BASE and EQ_SIZE writes that must answer ERR and leave the queue at base, size 4.
  task automatic eq_config_refused(bit [31:0] base, string when);
    bit e;
    u_wb.write(20'h00030, 32'h000C_0000, e);
    if (!e) fail({"EQ_BASE write answered ACK ", when});
    u_wb.write(20'h00034, 32'd6, e);
    if (!e) fail({"EQ_SIZE write answered ACK ", when});
    expect_rd(20'h00030, base, '1, {"EQ_BASE after a write refused ", when});
    expect_rd(20'h00034, 32'd4, 32'hF, {"EQ_SIZE after a write refused ", when});
  endtask

  // registers.rst, EQ_BASE: EQ_BASE and EQ_SIZE writes answer ERR while EQ_EN = 1 or an event write is
  // outstanding (STATUS.EQ_BUSY) and change nothing; with both 0 they move the queue.
  task automatic test_evq_busy();
    bit [31:0] base;
    int acc0;
    base = 32'h000B_0000;
    eq_config(base, 4);
    wait_evq_quiet();
    expect_rd(20'h00010, 32'h0, 32'h4, "STATUS.EQ_BUSY with nothing outstanding");
    eq_config_refused(base, "with EQ_EN = 1");
    u_fence.lat_min = 400;
    u_fence.lat_max = 400;
    acc0 = u_fence.n_acc;
    send_ev(2, mk_ev(2));
    while (u_fence.n_acc == acc0) @(posedge clk);
    set_eq_en(0);
    expect_rd(20'h00010, 32'h4, 32'h4, "STATUS.EQ_BUSY with an event write outstanding");
    eq_config_refused(base, "with an event write outstanding");
    if (u_fence.n_done != acc0) fail("busy test: the answer came too early");
    u_fence.lat_min = 1;
    u_fence.lat_max = 12;
    wait_evq_quiet();
    expect_rd(20'h00010, 32'h0, 32'h4, "STATUS.EQ_BUSY after the answer");
    expect_rd(20'h00038, 1, '1, "EQ_PROD counts the answered write");
    wr(20'h00030, 32'h000C_0000);
    expect_rd(20'h00038, 0, '1, "EQ_PROD after EQ_BASE moved the queue");
    set_eq_en(1);
    send_ev(2, mk_ev(2));
    wait_evq_quiet();
    if (last_push_addr != 32'h000C_0000) fail("entry of the moved queue");
    expect_rd(20'h00038, 1, '1, "EQ_PROD in the moved queue");
    wr(20'h0003C, 1);
    $display("evq_busy: EQ_BASE and EQ_SIZE refused while enabled and while busy");
  endtask

  task automatic test_coal();
    longint t0, t1;
    eq_config(32'h0006_0000, 5);
    wr(20'h0004C, 4);
    wr(20'h00050, 0);
    wr(20'h00048, 32'h1);
    wait_evq_quiet();
    if (irq) fail("irq with an empty queue");
    for (int i = 0; i < 3; i++) send_ev(3, mk_ev(3));
    wait_evq_quiet();
    expect_rd(20'h00038, 3, '1, "EQ_PROD");
    if (irq) fail("irq below COAL_COUNT");
    send_ev(3, mk_ev(3));
    wait_evq_quiet();
    if (!irq) fail("no irq at COAL_COUNT");
    expect_rd(20'h00044, 32'h1, 32'h1, "IRQ_STATUS.EV");
    wr(20'h0003C, 4);
    repeat (3) @(posedge clk);
    if (irq) fail("irq after EQ_CONS caught up");
    wr(20'h0004C, 0);  // acts as 1
    send_ev(3, mk_ev(3));
    wait_evq_quiet();
    if (!irq) fail("no irq with COAL_COUNT = 0");
    wr(20'h0003C, 5);
    // By time: 3 us = 240 cycles from the first unacknowledged event.
    wr(20'h0004C, 100);
    wr(20'h00050, 3);
    repeat (5) @(posedge clk);
    if (irq) fail("irq with nothing pending");
    send_ev(3, mk_ev(3));
    while (!ev_wr.done_valid) @(posedge clk);
    t0 = cycle;
    while (!irq) @(posedge clk);
    t1 = cycle;
    if (t1 - t0 < 240 || t1 - t0 > 244) fail($sformatf("COAL_TIME irq after %0d cycles", t1 - t0));
    // Writing EQ_CONS (even unchanged) restarts the timer.
    wr(20'h0003C, 5);
    t0 = cycle;
    repeat (3) @(posedge clk);
    if (irq) fail("irq right after EQ_CONS was written");
    while (!irq) @(posedge clk);
    t1 = cycle;
    if (t1 - t0 < 238 || t1 - t0 > 246) fail($sformatf("restarted timer fired after %0d", t1 - t0));
    wr(20'h0003C, 6);
    repeat (3) @(posedge clk);
    if (irq) fail("irq after the last acknowledge");
    wr(20'h00048, 32'h0);
    $display("coalescing: count and time (%0d cycles) checked", t1 - t0);
  endtask

  // All sources offer events at once: the round robin takes them in turn.
  task automatic test_evq_rr();
    bit [31:0] d;
    int spread, worst;
    eq_config(32'h0009_0000, 8);
    wait_evq_quiet();
    u_fence.ready_pct = 20;  // the staging FIFO fills and back-pressures
    for (int i = 0; i < 6; i++) src_acc[i] = 0;
    u_src0.idle_pct = 0;
    u_src1.idle_pct = 0;
    u_src2.idle_pct = 0;
    u_src3.idle_pct = 0;
    u_src4.idle_pct = 0;
    u_src5.idle_pct = 0;
    for (int n = 0; n < 40; n++) for (int i = 0; i < 6; i++) send_ev(i, mk_ev(i));
    worst = 0;
    while (u_src0.q.size() > 0 && u_src1.q.size() > 0 && u_src2.q.size() > 0
           && u_src3.q.size() > 0 && u_src4.q.size() > 0 && u_src5.q.size() > 0) begin
      int lo, hi;
      @(posedge clk);
      lo = src_acc[0];
      hi = src_acc[0];
      for (int i = 1; i < 6; i++) begin
        if (src_acc[i] < lo) lo = src_acc[i];
        if (src_acc[i] > hi) hi = src_acc[i];
      end
      if (hi - lo > worst) worst = hi - lo;
    end
    if (worst > 2) fail($sformatf("round robin: sources %0d events apart", worst));
    u_fence.ready_pct = 70;
    u_src0.idle_pct   = 50;
    u_src1.idle_pct   = 50;
    u_src2.idle_pct   = 50;
    u_src3.idle_pct   = 50;
    u_src4.idle_pct   = 50;
    u_src5.idle_pct   = 50;
    wait_evq_quiet();
    rd(20'h00038, d);
    wr(20'h0003C, d);
    $display("evq_rr: sources at most %0d events apart", worst);
  endtask

  // LOA is set by the highway bank's loss pulse only, not by LOA events (the event of
  // a loss may be collapsed at its source); a loss wins over a clear in the same cycle.
  task automatic loa_pulse();
    @(negedge clk) align_loss = 1'b1;
    @(negedge clk) align_loss = 1'b0;
  endtask

  task automatic test_loa();
    event_t e;
    wr(20'h00044, 32'h8);
    loa_expect = 0;
    expect_rd(20'h00044, 32'h0, 32'h8, "LOA after W1C");
    e = mk_ev(5);
    e.ev_type = EvLoa;
    e.info = 16'h0000;  // recovered
    send_ev(5, e);
    e = mk_ev(5);
    e.ev_type = EvLoa;
    e.info = 16'h0001;  // declared, with no loss pulse
    send_ev(5, e);
    wait_evq_quiet();
    expect_rd(20'h00044, 32'h0, 32'h8, "LOA after LOA events without a loss");
    loa_pulse();
    loa_expect = 1;
    expect_rd(20'h00044, 32'h8, 32'h8, "LOA after a loss pulse");
    wr(20'h00044, 32'h8);
    expect_rd(20'h00044, 32'h0, 32'h8, "LOA after W1C");
    // A loss in the cycle of the clear (its W1C pulse).
    fork
      wr(20'h00044, 32'h8);
      begin
        @(negedge clk iff evq_regs.irq_w1c[3]) align_loss = 1'b1;
        @(negedge clk) align_loss = 1'b0;
      end
    join
    expect_rd(20'h00044, 32'h8, 32'h8, "LOA after a loss in the cycle of its clear");
    wr(20'h0003C, {16'b0, evq_regs.eq_prod});
  endtask

  // Random events from every source against a slow, random consumer: the queue fills
  // and drains, writes fail at random.
  task automatic test_evq_random(int n);
    bit [31:0] base, d;
    int size, cons, prod, acc0, drop0, hole0;
    bit sending;
    base = 32'h0008_0000;
    size = 4;
    eq_config(base, size);
    wait_evq_quiet();
    acc0 = ev_acc;
    drop0 = ev_dropped;
    hole0 = ev_holes;
    u_fence.err_pct = 5;
    cons = 0;
    sending = 1;
    fork
      begin
        for (int i = 0; i < n; i++) begin
          int s;
          s = $urandom_range(5);
          send_ev(s, mk_ev(s));
          // Bursts (several sources at once) between quiet stretches.
          if ($urandom_range(99) < 20) repeat ($urandom_range(60)) @(posedge clk);
        end
        sending = 0;
      end
      begin
        while (sending) begin
          // Mostly prompt, sometimes away long enough for the queue to fill.
          repeat (($urandom_range(
              99
          ) < 15) ? $urandom_range(
              400
          ) : $urandom_range(
              30
          ))
          @(posedge clk);
          rd(20'h00038, d);
          prod = int'(d[15:0]);
          // Software reads entries up to EQ_PROD: PHASE tells a fresh entry from a hole.
          for (int k = cons; k != prod; k = (k + 1) & 32'hFFFF) begin
            bit [31:0] a, e;
            a = base + 32'(4 * (k % (1 << size)));
            e = u_fence.mem.exists(a) ? u_fence.mem[a] : 0;
            if (!hole_addr.exists(a) && e[31] != (((k >> size) & 1) == 0))
              fail($sformatf("consumer: entry %0d stale", k));
          end
          cons = ($urandom_range(1) == 1) ? prod : cons + (((prod - cons) & 32'hFFFF) / 2);
          cons &= 32'hFFFF;
          wr(20'h0003C, 32'(cons));
        end
      end
    join
    u_fence.err_pct = 0;
    // Drain: consume until nothing more is written (the OVERFLOW report comes last).
    for (int r = 0; r < 20; r++) begin
      wait_evq_quiet();
      rd(20'h00038, d);
      wr(20'h0003C, d);
    end
    wait_evq_quiet();
    rd(20'h00040, d);
    if (int'(d) != lost_expect())
      fail($sformatf(
           "EQ_LOST %0d, expected %0d (dropped %0d, holes %0d, reported %0d)",
           d,
           lost_expect(),
           ev_dropped,
           ev_holes,
           ovf_sub
           ));
    rd(20'h00044, d);
    if (d[1] != (ev_dropped > drop0) || d[2] != (ev_holes > hole0) || d[3] != loa_expect)
      fail($sformatf("IRQ_STATUS 0x%x", d));
    $display("evq_random: %0d events, %0d dropped, %0d holes; in all %0d written, %0d OVERFLOW",
             ev_acc - acc0, ev_dropped - drop0, ev_holes - hole0, ev_written, ovf_events);
  endtask

  ////// Sequence //////
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mdh_regs: %0d highways x %0d slots, %0d channels, seed %0d", H, S, C, seed);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    test_init_stall();
    test_regs_random(4000);
    test_cyc_abort();
    test_status();
    eq_config(32'h0010_0000, 12);  // room for every CMD_DONE of the command tests
    test_cmd_random(500);
    test_cmd_nonblocking();
    test_cmd_counts(60);
    wait_evq_quiet();
    wr(20'h0003C, {16'b0, evq_regs.eq_prod});
    test_evq_full();
    test_evq_err();
    test_evq_trickle();
    test_evq_en();
    test_evq_busy();
    test_coal();
    test_loa();
    test_evq_rr();
    test_evq_random(3000);
    u_wb.wait_idle();
    if (u_wb.n_posted != u_wb.n_rsp + u_wb.n_aborted || u_wb.n_acc != u_wb.n_posted
        || u_wb.n_stray != 0)
      fail("Wishbone requests lost or answered twice");
    if (u_rx_eng.n_in != u_rx_eng.n_out || u_tx_eng.n_in != u_tx_eng.n_out
        || u_dma.n_in != u_dma.n_out)
      fail("model items not completed");
    for (int k = 0; k < 2048; k++) begin
      if (exp_tok[k].size() != 0 || exp_dma[k].size() != 0 || tokf[k].size() != 0
          || dmaf[k].size() != 0 || kick_out[k] != 0)
        fail($sformatf("command steps outstanding at the end on dir %0d chan %0d", k >> 10, k & 1023
             ));
    end
    $display("Wishbone: %0d requests, %0d responses, %0d abandoned; commands %0d; events in %0d",
             u_wb.n_posted, u_wb.n_rsp, u_wb.n_aborted, n_cmd, ev_acc);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  initial begin
    #50ms;
    $display("FAIL: timeout");
    $fatal(1);
  end
endmodule
