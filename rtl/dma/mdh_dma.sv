// DMA engine (doc/architecture.rst, DMA engine): D0 takes a continuation, a completion, then
// error reports, commands, register accesses and the request FIFOs (round
// robin); D1 reads state, configuration and mirror; D2 registers; D3 plans one
// transaction; D4 hands it to the master and the service table.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
         mdh_svc_if.dma             rx_svc,
         mdh_svc_if.dma             tx_svc,
         mdh_poolrd_if.src          rx_pool,
         mdh_poolwr_if.src          tx_pool,
         mdh_mirror_if.peer         rx_wp_mirror,
         mdh_mirror_if.owner        rx_rp_mirror,
         mdh_mirror_if.owner        tx_wp_mirror,
         mdh_mirror_if.peer         tx_rp_mirror,
         mdh_regbus_if.dev          cfg,
         mdh_stream_if.snk          cmd,
         mdh_stream_if.src          cmd_done,
         mdh_stream_if.src          ev,
         mdh_fence_if.snk           ev_wr,
  output logic                      wbm_cyc_o,
  output logic                      wbm_stb_o,
  output logic                      wbm_we_o,
  output logic               [31:0] wbm_adr_o,
  output logic               [31:0] wbm_dat_o,
  output logic               [ 3:0] wbm_sel_o,
  input  logic               [31:0] wbm_dat_i,
  input  logic                      wbm_ack_i,
  input  logic                      wbm_err_i,
  input  logic                      wbm_stall_i,
  input  logic               [15:0] bus_timeout_i,
  output logic                      init_done_o
);
  localparam int unsigned RxStW = $bits(dma_rx_state_t);
  localparam int unsigned TxStW = $bits(dma_tx_state_t);
  localparam int unsigned CfgW = $bits(dma_cfg_t);

  // Service table entry: the state word and plan of one service, then its results.
  typedef struct packed {
    logic [DmaStateW-1:0] state;
    dma_cfg_t             cfg;
    logic [DmaMirW-1:0]   mir;
    dma_plan_t            plan;
    wk_done_t             res;
    logic [31:0]          desc0;
    logic [31:0]          desc1;
    logic [TagW-1:0]      wtag;
  } svc_ent_t;

  typedef enum logic [2:0] {
    ItCpl   = 3'd0,  // a service's completion
    ItSvc   = 3'd1,  // a popped channel: new service
    ItCmd   = 3'd2,  // command from the executor
    ItSw    = 3'd3,  // register access
    ItFerr  = 3'd4,  // status write got ERR: post BUS_ERR
    ItQdone = 3'd5,  // quiesce complete
    ItPoke  = 3'd6   // second step of a transmit abort: push the channel
  } item_e;

  typedef struct packed {
    item_e              kind;
    logic               dir;
    logic [ChanW-1:0]   chan;
    logic [SvcIdxW-1:0] svc;
    logic               drop;      // popped channel parked or in error
    dma_op_e            op;
    cmd_tag_t           tag;       // command, or the quiesce answered
    logic               sw_we;
    logic [15:0]        sw_addr;
    logic [31:0]        sw_wdata;
  } item_t;

  typedef struct packed {
    logic             dir;
    svc_op_e          op;
    logic [ChanW-1:0] chan;
  } ctl_t;

  ////// Reset sweep of the state and configuration RAMs //////
  logic sweep_q;
  logic [ChanW-1:0] sweep_chan_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_chan_q <= '0;
    end else if (sweep_q) begin
      sweep_chan_q <= sweep_chan_q + ChanW'(1);
      if (sweep_chan_q == ChanW'(NumChannels - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_q;

  ////// Master, transmit buffer, flags //////
  mdh_wbm_if wbi ();
  assign wbi.bus_timeout = bus_timeout_i;

  mdh_wbm u_wbm (
    .clk_i,
    .rst_ni,
    .dma    (wbi),
    .ev_wr  (ev_wr),
    .rx_pool(rx_pool),
    .wbm_cyc_o,
    .wbm_stb_o,
    .wbm_we_o,
    .wbm_adr_o,
    .wbm_dat_o,
    .wbm_sel_o,
    .wbm_dat_i,
    .wbm_ack_i,
    .wbm_err_i,
    .wbm_stall_i
  );

  logic [TxCreditW-1:0] txb_credit;
  logic txb_empty, txb_block, txb_reserve, txb_mir_wr;
  logic [BeatW-1:0] txb_reserve_n;
  logic [ChanW-1:0] txb_mir_chan;
  logic [RegionWordW-1:0] txb_mir_wp;

  mdh_dma_txbuf u_txbuf (
    .clk_i,
    .rst_ni,
    .hdr_valid_i(wbi.txb_hdr_valid),
    .hdr_i      (wbi.txb_hdr),
    .dat_valid_i(wbi.txb_dat_valid),
    .dat_i      (wbi.txb_dat),
    .commit_i   (wbi.txb_commit),
    .discard_i  (wbi.txb_discard),
    .unres_i    (wbi.txb_unres),
    .reserve_i  (txb_reserve),
    .reserve_n_i(txb_reserve_n),
    .credit_o   (txb_credit),
    .empty_o    (txb_empty),
    .block_i    (txb_block),
    .pool       (tx_pool),
    .mir_wr_o   (txb_mir_wr),
    .mir_chan_o (txb_mir_chan),
    .mir_wp_o   (txb_mir_wp)
  );

  logic  s1_valid_q;
  item_t s1_q;
  // Continuation: a receive channel served again at once after a pass that the buffer's
  // room or the region's wrap cut short with words left (doc/architecture.rst, Scheduling).
  logic cont_valid_q, s1_cont, rx_cont;
  logic [ChanW-1:0] cont_chan_q;
  logic lk_err, lk_halt, lk_kick, lk_berr;
  dma_pend_e lk_pend, f_pend;
  cmd_tag_t lk_ptag;
  logic f_set_err, f_clr_err, f_set_halt, f_clr_halt, f_set_kick, f_clr_kick;
  logic f_clr_berr, f_pend_wr;

  mdh_dma_flags u_flags (
    .clk_i,
    .rst_ni,
    .dir_i         (s1_q.dir),
    .chan_i        (s1_q.chan),
    .err_o         (lk_err),
    .halt_o        (lk_halt),
    .kick_o        (lk_kick),
    .berr_o        (lk_berr),
    .pend_o        (lk_pend),
    .ptag_o        (lk_ptag),
    .set_err_i     (f_set_err),
    .clr_err_i     (f_clr_err),
    .set_halt_i    (f_set_halt),
    .clr_halt_i    (f_clr_halt),
    .set_kick_i    (f_set_kick),
    .clr_kick_i    (f_clr_kick),
    .clr_berr_i    (f_clr_berr),
    .pend_wr_i     (f_pend_wr),
    .pend_i        (f_pend),
    .ptag_i        (s1_q.tag),
    .bus_err_i     (wbi.err_set),
    .bus_err_dir_i (wbi.err_set_dir),
    .bus_err_chan_i(wbi.err_set_chan),
    .err_bits_o    (wbi.err_bits)
  );

  ////// Output FIFOs: request-bit ops, events, command completions //////
  logic ctl_push, ev_push, cd_push;
  ctl_t ctl_in, ctl_head;
  event_t   ev_in;
  dma_cmd_t cd_in;
  logic ctl_valid, ctl_ready;
  logic [1:0] ctl_cnt, ev_cnt, cd_cnt;
  logic ctl_full, ev_full, cd_full;  // places are reserved before a push (counts)
  logic unused_full;
  assign unused_full = &{1'b0, ctl_full, ev_full, cd_full};

  mdh_fifo #(
    .Width($bits(ctl_t)),
    .Depth(2)
  ) u_ctl_fifo (
    .clk_i,
    .rst_ni,
    .push_i (ctl_push),
    .data_i (ctl_in),
    .valid_o(ctl_valid),
    .data_o (ctl_head),
    .pop_i  (ctl_ready),
    .count_o(ctl_cnt),
    .full_o (ctl_full)
  );

  assign rx_svc.ctl_valid = ctl_valid && !ctl_head.dir;
  assign tx_svc.ctl_valid = ctl_valid && ctl_head.dir;
  assign rx_svc.ctl_op = ctl_head.op;
  assign tx_svc.ctl_op = ctl_head.op;
  assign rx_svc.ctl_chan = ctl_head.chan;
  assign tx_svc.ctl_chan = ctl_head.chan;
  assign ctl_ready = ctl_head.dir ? tx_svc.ctl_ready : rx_svc.ctl_ready;

  mdh_fifo #(
    .Width($bits(event_t)),
    .Depth(2)
  ) u_ev_fifo (
    .clk_i,
    .rst_ni,
    .push_i (ev_push),
    .data_i (ev_in),
    .valid_o(ev.valid),
    .data_o (ev.data),
    .pop_i  (ev.ready),
    .count_o(ev_cnt),
    .full_o (ev_full)
  );

  mdh_fifo #(
    .Width($bits(dma_cmd_t)),
    .Depth(2)
  ) u_cd_fifo (
    .clk_i,
    .rst_ni,
    .push_i (cd_push),
    .data_i (cd_in),
    .valid_o(cmd_done.valid),
    .data_o (cmd_done.data),
    .pop_i  (cmd_done.ready),
    .count_o(cd_cnt),
    .full_o (cd_full)
  );

  ////// Service table //////
  logic [SvcEntries-1:0] tb_valid_q, tb_done_q;
  logic tb_dir_q[SvcEntries];
  logic [ChanW-1:0] tb_chan_q[SvcEntries];
  svc_ent_t tb_q[SvcEntries];

  ////// Quiesce and abort registers //////
  logic q_active_q, q_dir_q, poke_valid_q, poke_dir_q;
  logic [ChanW-1:0] q_chan_q, poke_chan_q;
  cmd_tag_t q_tag_q;
  logic q_match_tb, q_ready;

  assign wbi.q_dir  = q_dir_q;
  assign wbi.q_chan = q_chan_q;

  always_comb begin
    q_match_tb = 1'b0;
    for (int i = 0; i < SvcEntries; i++) begin
      if (tb_valid_q[i] && (tb_dir_q[i] == q_dir_q) && (tb_chan_q[i] == q_chan_q)) begin
        q_match_tb = 1'b1;
      end
    end
  end

  // Quiet: no service in flight, nothing queued in the master, no transmit word
  // waiting for the pool.
  assign q_ready = q_active_q && !q_match_tb && !wbi.q_busy && (!q_dir_q || txb_empty) &&
      !(cont_valid_q && !q_dir_q && (cont_chan_q == q_chan_q));

  ////// D0: choose one item per cycle //////
  logic out_ok, cpl_any, free_any, pop_any, pop_dir, rr_q, sel_cont;
  logic [SvcIdxW-1:0] cpl_idx, free_idx;
  logic sel_cpl, sel_ferr, sel_qdone, sel_poke, sel_cmd, sel_sw, sel_pop, sel_any;
  item_t d0_item;
  dma_cmd_t cmd_data;

  assign cmd_data = cmd.data;

  // Every item but a register access may push one op, one event, one completion
  // and one fenced write in S1: keep a place for it and for the item now in S1.
  assign out_ok = ({1'b0, ctl_cnt} + 3'(s1_valid_q) < 3'd2) &&
      ({1'b0, ev_cnt} + 3'(s1_valid_q) < 3'd2) && ({1'b0, cd_cnt} + 3'(s1_valid_q) < 3'd2) &&
      (wbi.fen_free >= 4'd2);

  always_comb begin
    cpl_any  = 1'b0;
    cpl_idx  = '0;
    free_any = 1'b0;
    free_idx = '0;
    for (int i = SvcEntries - 1; i >= 0; i--) begin
      if (tb_done_q[i]) begin
        cpl_any = 1'b1;
        cpl_idx = SvcIdxW'(i);
      end
      if (!tb_valid_q[i]) begin
        free_any = 1'b1;
        free_idx = SvcIdxW'(i);
      end
    end
  end

  assign pop_any = rx_svc.pop_valid || tx_svc.pop_valid;
  assign pop_dir = (rx_svc.pop_valid && tx_svc.pop_valid) ? rr_q : tx_svc.pop_valid;

  always_comb begin
    sel_cpl   = 1'b0;
    sel_ferr  = 1'b0;
    sel_qdone = 1'b0;
    sel_poke  = 1'b0;
    sel_cmd   = 1'b0;
    sel_sw    = 1'b0;
    sel_pop   = 1'b0;
    sel_cont  = 1'b0;
    // A register access pushes nothing, so it never waits for the master port.
    if (!sweep_q) begin
      if (out_ok && cont_valid_q && free_any) begin
        sel_cont = 1'b1;
      end else if (out_ok && cpl_any) begin
        sel_cpl = 1'b1;
      end else if (out_ok && wbi.ferr_valid) begin
        sel_ferr = 1'b1;
      end else if (out_ok && q_ready) begin
        sel_qdone = 1'b1;
      end else if (out_ok && poke_valid_q) begin
        sel_poke = 1'b1;
      end else if (out_ok && cmd.valid && !(q_active_q && (cmd_data.op == DmaQuiesce)) &&
                   !(s1_valid_q && (s1_q.kind == ItCmd))) begin
        sel_cmd = 1'b1;
      end else if (cfg.req) begin
        sel_sw = 1'b1;
      end else if (out_ok && pop_any && free_any) begin
        sel_pop = 1'b1;
      end
    end
  end

  assign sel_any = sel_cont || sel_cpl || sel_ferr || sel_qdone || sel_poke || sel_cmd || sel_sw ||
      sel_pop;
  assign wbi.ferr_ready = sel_ferr;
  assign cmd.ready = sel_cmd;
  assign cfg.gnt = sel_sw;
  assign rx_svc.pop_ready = sel_pop && !pop_dir;
  assign tx_svc.pop_ready = sel_pop && pop_dir;

  always_comb begin
    d0_item          = '0;
    d0_item.op       = DmaStart;
    d0_item.sw_we    = cfg.we;
    d0_item.sw_addr  = cfg.addr;
    d0_item.sw_wdata = cfg.wdata;
    if (sel_cont) begin
      d0_item.kind = ItSvc;
      d0_item.dir  = 1'b0;
      d0_item.chan = cont_chan_q;
      d0_item.svc  = free_idx;
    end else if (sel_cpl) begin
      d0_item.kind = ItCpl;
      d0_item.dir  = tb_dir_q[cpl_idx];
      d0_item.chan = tb_chan_q[cpl_idx];
      d0_item.svc  = cpl_idx;
    end else if (sel_ferr) begin
      d0_item.kind = ItFerr;
      d0_item.dir  = wbi.ferr_dir;
      d0_item.chan = wbi.ferr_chan;
    end else if (sel_qdone) begin
      d0_item.kind = ItQdone;
      d0_item.dir  = q_dir_q;
      d0_item.chan = q_chan_q;
      d0_item.op   = DmaQuiesce;
      d0_item.tag  = q_tag_q;
    end else if (sel_poke) begin
      d0_item.kind = ItPoke;
      d0_item.dir  = poke_dir_q;
      d0_item.chan = poke_chan_q;
    end else if (sel_cmd) begin
      d0_item.kind = ItCmd;
      d0_item.dir  = cmd_data.dir;
      d0_item.chan = cmd_data.chan;
      d0_item.op   = cmd_data.op;
      d0_item.tag  = cmd_data.tag;
    end else if (sel_sw) begin
      d0_item.kind = ItSw;
      d0_item.dir  = cfg.addr[12];
      d0_item.chan = cfg.addr[2+:ChanW];
    end else begin
      d0_item.kind = ItSvc;
      d0_item.dir  = pop_dir;
      d0_item.chan = pop_dir ? tx_svc.pop_chan : rx_svc.pop_chan;
      d0_item.svc  = free_idx;
      d0_item.drop = pop_dir ? tx_svc.pop_drop : rx_svc.pop_drop;
    end
  end

  svc_ent_t s1_ent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      rr_q       <= 1'b0;
    end else begin
      s1_valid_q <= sel_any;
      if (sel_pop) begin
        rr_q <= !pop_dir;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_any) begin
      s1_q <= d0_item;
    end
    if (sel_cpl) begin
      s1_ent_q <= tb_q[cpl_idx];
    end
  end

  ////// D1: RAM accesses, completions, commands //////
  logic s1_cpl, s1_svc, s1_cmd, s1_sw, s1_drop, s1_check, s1_status, s1_clear, s1_stop;
  logic s1_drain, s1_abort_tx, s1_quiesce, s1_start;
  dma_rx_state_t rx_st_new;
  dma_tx_state_t tx_st_new;
  logic rx_mir_wr, rx_fen_valid, rx_ev_valid, rx_pend_done;
  rx_rp_mirror_t rx_mir_val;
  svc_op_e rx_ctl_op, tx_ctl_op;
  fen_entry_t rx_fen;
  event_t rx_ev, tx_ev;
  logic tx_ev_valid, tx_pend_done, pend_done;
  dma_op_e pend_op;

  assign s1_cpl = s1_valid_q && (s1_q.kind == ItCpl);
  assign s1_svc = s1_valid_q && (s1_q.kind == ItSvc);
  assign s1_cmd = s1_valid_q && (s1_q.kind == ItCmd);
  assign s1_sw = s1_valid_q && (s1_q.kind == ItSw);
  // A channel in error with a step pending is served without a transaction, to see
  // whether its engine has stopped; any other popped channel in error is dropped.
  assign s1_check = s1_svc && lk_err && (lk_pend != PendNone);
  assign s1_drop = s1_svc && (s1_q.drop || lk_err) && !s1_check;
  assign s1_status = s1_q.sw_addr[13];
  assign s1_clear = s1_cmd && (s1_q.op == DmaClear);
  assign s1_quiesce = s1_cmd && (s1_q.op == DmaQuiesce);
  assign s1_start = s1_cmd && (s1_q.op == DmaStart);
  // A receive abort is a stop: the engine closed the frame already.
  assign s1_stop = s1_cmd && ((s1_q.op == DmaStop) || ((s1_q.op == DmaAbort) && !s1_q.dir));
  assign s1_drain = s1_cmd && (s1_q.op == DmaDrain);
  assign s1_abort_tx = s1_cmd && (s1_q.op == DmaAbort) && s1_q.dir;

  mdh_dma_rx_done u_rx_done (
    .chan_valid_i(s1_cpl && !s1_q.dir),
    .chan_i      (s1_q.chan),
    .st_i        (dma_rx_state_t'(s1_ent_q.state[RxStW-1:0])),
    .cfg_i       (s1_ent_q.cfg),
    .wp_i        (rx_wp_mirror_t'(s1_ent_q.mir[$bits(rx_wp_mirror_t)-1:0])),
    .plan_i      (s1_ent_q.plan),
    .res_i       (s1_ent_q.res),
    .desc0_i     (s1_ent_q.desc0),
    .desc1_i     (s1_ent_q.desc1),
    .wtag_i      (s1_ent_q.wtag),
    .ftag_i      (wbi.fen_tag),
    .err_i       (lk_err),
    .halt_i      (lk_halt),
    .pend_i      (lk_pend),
    .st_o        (rx_st_new),
    .mir_wr_o    (rx_mir_wr),
    .mir_o       (rx_mir_val),
    .ctl_op_o    (rx_ctl_op),
    .fen_valid_o (rx_fen_valid),
    .fen_o       (rx_fen),
    .ev_valid_o  (rx_ev_valid),
    .ev_o        (rx_ev),
    .pend_done_o (rx_pend_done),
    .cont_o      (rx_cont)
  );

  mdh_dma_tx_done u_tx_done (
    .chan_valid_i(s1_cpl && s1_q.dir),
    .chan_i      (s1_q.chan),
    .st_i        (dma_tx_state_t'(s1_ent_q.state[TxStW-1:0])),
    .cfg_i       (s1_ent_q.cfg),
    .rp_i        (tx_rp_mirror_t'(s1_ent_q.mir[$bits(tx_rp_mirror_t)-1:0])),
    .plan_i      (s1_ent_q.plan),
    .res_i       (s1_ent_q.res),
    .desc0_i     (s1_ent_q.desc0),
    .desc1_i     (s1_ent_q.desc1),
    .wtag_i      (s1_ent_q.wtag),
    .err_i       (lk_err),
    .halt_i      (lk_halt),
    .pend_i      (lk_pend),
    .st_o        (tx_st_new),
    .ctl_op_o    (tx_ctl_op),
    .ev_valid_o  (tx_ev_valid),
    .ev_o        (tx_ev),
    .pend_done_o (tx_pend_done)
  );

  // The pending step is answered with its own tag.
  assign pend_done = s1_cpl && (s1_q.dir ? tx_pend_done : rx_pend_done);
  always_comb begin
    case (lk_pend)
      PendDrain: pend_op = DmaDrain;
      PendAbort: pend_op = DmaAbort;
      default:   pend_op = DmaStop;
    endcase
  end

  // Request-bit op, event and completion of the S1 item.
  always_comb begin
    ctl_push = 1'b0;
    ctl_in   = '{dir: s1_q.dir, op: SvcUnpark, chan: s1_q.chan};
    ev_push  = 1'b0;
    ev_in    = s1_q.dir ? tx_ev : rx_ev;
    cd_push  = 1'b0;
    cd_in    = '{op: s1_q.op, dir: s1_q.dir, chan: s1_q.chan, tag: s1_q.tag};
    if (s1_cpl) begin
      ctl_push  = !s1_cont;  // a continuation stays queued and is served at once
      ctl_in.op = s1_q.dir ? tx_ctl_op : rx_ctl_op;
      ev_push   = s1_q.dir ? tx_ev_valid : rx_ev_valid;
      cd_push   = pend_done;
      cd_in.op  = pend_op;
      cd_in.tag = lk_ptag;
    end else if (s1_drop) begin
      ctl_push  = 1'b1;
      ctl_in.op = lk_err ? SvcError : SvcDone;
    end else if (s1_valid_q && (s1_q.kind == ItPoke)) begin
      ctl_push = 1'b1;
    end else if (s1_valid_q && (s1_q.kind == ItFerr)) begin
      ev_push = 1'b1;
      ev_in = '{
          ev_type: EvBusErr,
          dir: s1_q.dir,
          chan: RegChanW'(s1_q.chan),
          info: 16'd2,
          fenced: 1'b0,
          fence_tag: '0
      };
    end else if (s1_valid_q && (s1_q.kind == ItQdone)) begin
      cd_push = 1'b1;
    end else if (s1_cmd) begin
      case (s1_q.op)
        DmaStart, DmaKick: begin
          ctl_push = 1'b1;
          cd_push  = 1'b1;
        end
        DmaStop, DmaDrain: ctl_push = 1'b1;
        DmaClear: begin
          ctl_push  = 1'b1;
          ctl_in.op = SvcClear;
          cd_push   = 1'b1;
        end
        DmaAbort: begin
          // A transmit abort clears the quiesce's error, not a bus error: a channel in
          // BUS_ERR stays parked and is served only to see its engine stop.
          ctl_push  = 1'b1;
          ctl_in.op = (s1_q.dir && !lk_berr) ? SvcClear : SvcUnpark;
        end
        default: ;  // DmaQuiesce completes later
      endcase
    end
  end

  // Flags of the S1 channel.
  always_comb begin
    f_set_err  = s1_quiesce;
    f_clr_err  = s1_clear || (s1_abort_tx && !lk_berr);
    f_clr_berr = s1_clear;
    // A transmit stop halts at once (no new frame); a receive stop once it completes,
    // since the frames in the pool still need descriptors.
    f_set_halt = s1_clear || s1_abort_tx || ((s1_stop || s1_drain) && s1_q.dir) || pend_done;
    f_clr_halt = s1_start;
    f_set_kick = s1_start || (s1_cmd && (s1_q.op == DmaKick));
    f_clr_kick = s1_clear || (s1_svc && !s1_drop);
    // At most one pending step: every command but a kick replaces it, and its answer
    // ends it.
    f_pend_wr  = (s1_cmd && (s1_q.op != DmaKick)) || pend_done;
    if (s1_stop) begin
      f_pend = PendStop;
    end else if (s1_drain) begin
      f_pend = PendDrain;
    end else if (s1_abort_tx) begin
      f_pend = PendAbort;
    end else begin
      f_pend = PendNone;
    end
  end

  // One continuation waits at a time; while one waits, the next such pass is re-queued.
  assign s1_cont = s1_cpl && !s1_q.dir && rx_cont && (!cont_valid_q || sel_cont);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cont_valid_q <= 1'b0;
    end else if (s1_cont) begin
      cont_valid_q <= 1'b1;
    end else if (sel_cont) begin
      cont_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_cont) begin
      cont_chan_q <= s1_q.chan;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_active_q   <= 1'b0;
      poke_valid_q <= 1'b0;
    end else begin
      if (s1_quiesce) begin
        q_active_q <= 1'b1;
      end else if (sel_qdone) begin
        q_active_q <= 1'b0;
      end
      if (s1_abort_tx && !lk_berr) begin
        poke_valid_q <= 1'b1;
      end else if (sel_poke) begin
        poke_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_quiesce) begin
      q_dir_q  <= s1_q.dir;
      q_chan_q <= s1_q.chan;
      q_tag_q  <= s1_q.tag;
    end
    if (s1_abort_tx) begin
      poke_dir_q  <= s1_q.dir;
      poke_chan_q <= s1_q.chan;
    end
  end

  // Fenced status write of a receive completion.
  assign wbi.fen_valid = s1_cpl && !s1_q.dir && rx_fen_valid;
  assign wbi.fen = rx_fen;

  // Mirrors: the peer's is read for a new service; the DMA's own is written at
  // a receive completion, per landed transmit word, and cleared by a reset.
  assign rx_wp_mirror.rd_en = s1_svc && !s1_q.dir;
  assign rx_wp_mirror.rd_chan = s1_q.chan;
  assign tx_rp_mirror.rd_en = s1_svc && s1_q.dir;
  assign tx_rp_mirror.rd_chan = s1_q.chan;
  assign rx_rp_mirror.wr_en = (s1_cpl && !s1_q.dir && rx_mir_wr) || (s1_clear && !s1_q.dir);
  assign rx_rp_mirror.wr_chan = s1_q.chan;
  assign rx_rp_mirror.wr_data = s1_clear ? '0 : rx_mir_val;
  assign txb_block = s1_clear && s1_q.dir;
  assign tx_wp_mirror.wr_en = txb_block || txb_mir_wr;
  assign tx_wp_mirror.wr_chan = txb_block ? s1_q.chan : txb_mir_chan;
  assign tx_wp_mirror.wr_data = txb_block ? '0 : tx_wp_mirror_t'(txb_mir_wp);

  ////// State and configuration RAMs //////
  logic rx_st_req, rx_st_we, tx_st_req, tx_st_we;
  logic [ChanW-1:0] ram_addr;
  logic [RxStW-1:0] rx_st_wdata, rx_st_rdata;
  logic [TxStW-1:0] tx_st_wdata, tx_st_rdata;
  logic rx_cfg_req, tx_cfg_req, cfg_we;
  dma_cfg_t cfg_wdata, cfg_wmask, rx_cfg_rdata, tx_cfg_rdata;
  logic st_access;

  assign ram_addr = sweep_q ? sweep_chan_q : s1_q.chan;
  // Completions write, services and status reads read, a reset rewrites.
  assign st_access = s1_cpl || s1_svc || (s1_sw && !s1_q.sw_we) || s1_clear;
  assign rx_st_req = sweep_q || (st_access && !s1_q.dir);
  assign tx_st_req = sweep_q || (st_access && s1_q.dir);
  assign rx_st_we = sweep_q || s1_cpl || s1_clear;
  assign tx_st_we = rx_st_we;
  assign rx_st_wdata = (sweep_q || s1_clear) ? '0 : rx_st_new;
  assign tx_st_wdata = (sweep_q || s1_clear) ? '0 : tx_st_new;

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(RxStW)
  ) u_rx_state (
    .clk_i,
    .req_i  (rx_st_req),
    .we_i   (rx_st_we),
    .addr_i (ram_addr),
    .wdata_i(rx_st_wdata),
    .wmask_i({RxStW{1'b1}}),
    .rdata_o(rx_st_rdata)
  );

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(TxStW)
  ) u_tx_state (
    .clk_i,
    .req_i  (tx_st_req),
    .we_i   (tx_st_we),
    .addr_i (ram_addr),
    .wdata_i(tx_st_wdata),
    .wmask_i({TxStW{1'b1}}),
    .rdata_o(tx_st_rdata)
  );

  // Software writes one register's fields of the entry (bit-mask write).
  always_comb begin
    cfg_wdata = '0;
    cfg_wmask = '0;
    if (!sweep_q) begin
      case (s1_q.sw_addr[1:0])
        2'd0: begin
          cfg_wdata.frame_ev = s1_q.sw_wdata[1];
          cfg_wmask.frame_ev = 1'b1;
        end
        2'd1: begin
          cfg_wdata.pool_base  = s1_q.sw_wdata[UnitW-1:0];
          cfg_wdata.pool_units = s1_q.sw_wdata[10+:UnitW+1];
          cfg_wdata.thresh     = s1_q.sw_wdata[26:22];
          cfg_wmask.pool_base  = '1;
          cfg_wmask.pool_units = '1;
          cfg_wmask.thresh     = '1;
        end
        2'd2: begin
          cfg_wdata.ring_base = s1_q.sw_wdata[31:3];
          cfg_wmask.ring_base = '1;
        end
        default: begin
          cfg_wdata.ring_log2 = s1_q.sw_wdata[3:0];
          cfg_wmask.ring_log2 = '1;
        end
      endcase
    end else begin
      cfg_wmask = '1;
    end
  end

  assign cfg_we = sweep_q || (s1_sw && s1_q.sw_we && !s1_status);
  assign rx_cfg_req = sweep_q || ((s1_svc || s1_sw) && !s1_q.dir);
  assign tx_cfg_req = sweep_q || ((s1_svc || s1_sw) && s1_q.dir);

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(CfgW)
  ) u_rx_cfg (
    .clk_i,
    .req_i  (rx_cfg_req),
    .we_i   (cfg_we),
    .addr_i (ram_addr),
    .wdata_i(cfg_wdata),
    .wmask_i(cfg_wmask),
    .rdata_o(rx_cfg_rdata)
  );

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(CfgW)
  ) u_tx_cfg (
    .clk_i,
    .req_i  (tx_cfg_req),
    .we_i   (cfg_we),
    .addr_i (ram_addr),
    .wdata_i(cfg_wdata),
    .wmask_i(cfg_wmask),
    .rdata_o(tx_cfg_rdata)
  );

  ////// D2: register the RAM outputs //////
  logic s2_valid_q, s2_halt_q, s2_kick_q, s2_abort_q, s2_err_q, s2_berr_q;
  item_t s2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (s1_svc && !s1_drop) || s1_sw;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q       <= s1_q;
    s2_halt_q  <= lk_halt;
    s2_kick_q  <= lk_kick;
    s2_abort_q <= (lk_pend == PendAbort);
    s2_err_q   <= lk_err;
    s2_berr_q  <= lk_berr;
  end

  logic s3_valid_q, s3_halt_q, s3_kick_q, s3_abort_q, s3_err_q, s3_berr_q;
  // D3 uses the item's channel, table index and address only.
  /* verilator lint_off UNUSEDSIGNAL */
  item_t s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DmaStateW-1:0] s3_state_q;
  dma_cfg_t s3_cfg_q;
  logic [DmaMirW-1:0] s3_mir_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q       <= s2_q;
    s3_halt_q  <= s2_halt_q;
    s3_kick_q  <= s2_kick_q;
    s3_abort_q <= s2_abort_q;
    s3_err_q   <= s2_err_q;
    s3_berr_q  <= s2_berr_q;
    s3_state_q <= s2_q.dir ? DmaStateW'(tx_st_rdata) : DmaStateW'(rx_st_rdata);
    s3_cfg_q   <= s2_q.dir ? tx_cfg_rdata : rx_cfg_rdata;
    s3_mir_q   <= s2_q.dir ? DmaMirW'(tx_rp_mirror.rd_data) : DmaMirW'(rx_wp_mirror.rd_data);
  end

  ////// D3: plan; register answers //////
  dma_plan_t rx_plan, tx_plan, s3_plan;
  wk_entry_t rx_wk, tx_wk, s3_wk;
  dma_rx_state_t s3_rx_st;
  dma_tx_state_t s3_tx_st;
  logic s3_svc;

  assign s3_svc   = s3_valid_q && (s3_q.kind == ItSvc);
  assign s3_rx_st = dma_rx_state_t'(s3_state_q[RxStW-1:0]);
  assign s3_tx_st = dma_tx_state_t'(s3_state_q[TxStW-1:0]);

  mdh_dma_rx_plan u_rx_plan (
    .st_i  (s3_rx_st),
    .cfg_i (s3_cfg_q),
    .wp_i  (rx_wp_mirror_t'(s3_mir_q[$bits(rx_wp_mirror_t)-1:0])),
    .halt_i(s3_halt_q),
    .kick_i(s3_kick_q),
    .chan_i(s3_q.chan),
    .svc_i (s3_q.svc),
    .plan_o(rx_plan),
    .wk_o  (rx_wk)
  );

  mdh_dma_tx_plan u_tx_plan (
    .st_i    (s3_tx_st),
    .cfg_i   (s3_cfg_q),
    .rp_i    (tx_rp_mirror_t'(s3_mir_q[$bits(tx_rp_mirror_t)-1:0])),
    .halt_i  (s3_halt_q),
    .kick_i  (s3_kick_q),
    .abort_i (s3_abort_q),
    .credit_i(txb_credit),
    .chan_i  (s3_q.chan),
    .svc_i   (s3_q.svc),
    .plan_o  (tx_plan),
    .wk_o    (tx_wk)
  );

  // A channel in error (served only to check a pending step) moves nothing.
  assign s3_plan = s3_err_q ? '0 : (s3_q.dir ? tx_plan : rx_plan);
  assign s3_wk = s3_q.dir ? tx_wk : rx_wk;
  // Response buffer places are taken when the read is planned.
  assign txb_reserve = s3_svc && s3_q.dir && !s3_err_q && (tx_plan.kind == PlData);
  assign txb_reserve_n = tx_plan.n + BeatW'(tx_plan.hdr);

  // Register window: configuration words, or DMA status (RX_DSTAT, TX_DSTAT, TX_TAIL).
  logic [RingIdxW-1:0] s3_mask;
  logic [31:0] sw_rdata;

  assign s3_mask = RingIdxW'((1 << s3_cfg_q.ring_log2) - 1);

  always_comb begin
    sw_rdata = '0;
    if (!s3_q.sw_we) begin
      if (!s3_q.sw_addr[13]) begin
        case (s3_q.sw_addr[1:0])
          2'd0: sw_rdata[1] = s3_cfg_q.frame_ev;
          2'd1: begin
            sw_rdata[9:0]   = 10'(s3_cfg_q.pool_base);
            sw_rdata[20:10] = 11'(s3_cfg_q.pool_units);
            sw_rdata[26:22] = s3_cfg_q.thresh;
          end
          2'd2: sw_rdata[31:3] = s3_cfg_q.ring_base;
          default: sw_rdata[3:0] = s3_cfg_q.ring_log2;
        endcase
      end else if (s3_q.sw_addr[1:0] == 2'd0) begin
        sw_rdata[11:0] = s3_q.dir ? (s3_tx_st.fetched & s3_mask) : s3_rx_st.head;
        sw_rdata[16]   = s3_q.dir ? s3_tx_st.parked : s3_rx_st.parked;
        // The bus-error flag, not the error bit that a quiesce also sets.
        sw_rdata[17]   = s3_berr_q;
      end else if (s3_q.dir && (s3_q.sw_addr[1:0] == 2'd2)) begin
        sw_rdata[11:0] = s3_tx_st.returned & s3_mask;
      end
    end
  end

  assign cfg.rvalid = s3_valid_q && (s3_q.kind == ItSw);
  assign cfg.rdata = sw_rdata;
  assign cfg.err = 1'b0;

  ////// D4: into the master and the service table //////
  logic s4_valid_q, s4_txn;
  logic [SvcIdxW-1:0] s4_svc_q;
  logic [DmaStateW-1:0] s4_state_q;
  dma_cfg_t s4_cfg_q;
  logic [DmaMirW-1:0] s4_mir_q;
  dma_plan_t s4_plan_q;
  wk_entry_t s4_wk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_svc;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_svc_q   <= s3_q.svc;
    s4_state_q <= s3_state_q;
    s4_cfg_q   <= s3_cfg_q;
    s4_mir_q   <= s3_mir_q;
    s4_plan_q  <= s3_plan;
    s4_wk_q    <= s3_wk;
  end

  assign s4_txn = (s4_plan_q.kind == PlFetch) || (s4_plan_q.kind == PlData) ||
      (s4_plan_q.kind == PlWb);
  assign wbi.wk_valid = s4_valid_q && s4_txn;
  assign wbi.wk = s4_wk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tb_valid_q <= '0;
      tb_done_q  <= '0;
    end else begin
      if (sel_pop || sel_cont) begin
        tb_valid_q[free_idx] <= 1'b1;
      end
      if (sel_cpl) begin
        tb_done_q[cpl_idx] <= 1'b0;
      end
      if (s1_cpl || s1_drop) begin
        tb_valid_q[s1_q.svc] <= 1'b0;
      end
      // A service without a transaction completes at once.
      if (s4_valid_q && !s4_txn) begin
        tb_done_q[s4_svc_q] <= 1'b1;
      end
      if (wbi.done_valid) begin
        tb_done_q[wbi.done.svc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_pop || sel_cont) begin
      tb_dir_q[free_idx]  <= d0_item.dir;
      tb_chan_q[free_idx] <= d0_item.chan;
    end
    if (s4_valid_q) begin
      tb_q[s4_svc_q].state <= s4_state_q;
      tb_q[s4_svc_q].cfg   <= s4_cfg_q;
      tb_q[s4_svc_q].mir   <= s4_mir_q;
      tb_q[s4_svc_q].plan  <= s4_plan_q;
      tb_q[s4_svc_q].res   <= '0;
      tb_q[s4_svc_q].wtag  <= wbi.wk_tag;
    end
    if (wbi.done_valid) begin
      tb_q[wbi.done.svc].res <= wbi.done;
    end
    if (wbi.desc_valid) begin
      if (wbi.desc_idx) begin
        tb_q[wbi.desc_svc].desc1 <= wbi.desc_data;
      end else begin
        tb_q[wbi.desc_svc].desc0 <= wbi.desc_data;
      end
    end
  end
endmodule
