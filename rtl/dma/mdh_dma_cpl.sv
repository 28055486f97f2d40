// DMA D1 of completions, commands and drops (doc/architecture.rst, DMA engine): the
// channel's flags, the completion stages, the op, event, completion and fenced
// pushes, and the DMA's own mirror writes.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_cpl
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  mdh_dma_item_if.cpl it,
  mdh_dma_tbl_if.cpl tbl,
  mdh_wbm_if.dma_cpl wbi,
  mdh_mirror_if.owner rx_rp_mirror,
  output logic ctl_push_o,
  output dma_ctl_t ctl_o,
  output logic ev_push_o,
  output event_t ev_o,
  output logic cd0_push_o,  // step answers, cd0 first
  output dma_cmd_t cd0_o,
  output logic cd1_push_o,
  output dma_cmd_t cd1_o,
  output logic tx_reset_o,  // transmit channel reset: clear its wp mirror,
  output logic [ChanW-1:0] tx_reset_chan_o  // hold the buffer's pool port
);
  localparam int unsigned RxStW = $bits(dma_rx_state_t);
  localparam int unsigned TxStW = $bits(dma_tx_state_t);

  // Completions and commands use the item's kind, channel, table index and op.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_item_t s1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dma_svc_ent_t s1_ent_q;
  logic lk_err, lk_halt, lk_kick, lk_berr;
  dma_pend_e lk_pend, f_pend;
  logic f_set_err, f_clr_err, f_set_halt, f_clr_halt, f_set_kick, f_clr_kick;
  logic f_clr_berr, f_pend_wr;

  assign s1_q = it.item;
  assign s1_ent_q = it.ent;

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
    .set_err_i     (f_set_err),
    .clr_err_i     (f_clr_err),
    .set_halt_i    (f_set_halt),
    .clr_halt_i    (f_clr_halt),
    .set_kick_i    (f_set_kick),
    .clr_kick_i    (f_clr_kick),
    .clr_berr_i    (f_clr_berr),
    .pend_wr_i     (f_pend_wr),
    .pend_i        (f_pend),
    .bus_err_i     (wbi.err_set),
    .bus_err_dir_i (wbi.err_set_dir),
    .bus_err_chan_i(wbi.err_set_chan),
    .err_bits_o    (wbi.err_bits)
  );

  assign it.halt = lk_halt;
  assign it.kick = lk_kick;
  assign it.abort_pend = (lk_pend == PendAbort);
  assign it.err = lk_err;
  assign it.berr = lk_berr;

  ////// Decode //////
  logic s1_cpl, s1_svc, s1_cmd, s1_drop, s1_check, s1_clear, s1_stop;
  logic s1_drain, s1_abort_tx, s1_quiesce, s1_start, s1_cont;
  logic rx_mir_wr, rx_fen_valid, rx_ev_valid, rx_pend_done, rx_cont;
  rx_rp_mirror_t rx_mir_val;
  svc_op_e rx_ctl_op, tx_ctl_op;
  fen_entry_t rx_fen;
  event_t rx_ev, tx_ev;
  logic tx_ev_valid, tx_pend_done, pend_done, pend_repl, own_done;
  dma_op_e pend_op;
  dma_rx_state_t rx_st_done;
  dma_tx_state_t tx_st_done;

  assign s1_cpl = it.valid && (s1_q.kind == ItCpl);
  assign s1_svc = it.valid && (s1_q.kind == ItSvc);
  assign s1_cmd = it.valid && (s1_q.kind == ItCmd);
  // A channel in error with a step pending is served without a transaction, to see
  // whether its engine has stopped; any other popped channel in error is dropped.
  assign s1_check = s1_svc && lk_err && (lk_pend != PendNone);
  assign s1_drop = s1_svc && (s1_q.drop || lk_err) && !s1_check;
  assign s1_clear = s1_cmd && (s1_q.op == DmaClear);
  assign s1_quiesce = s1_cmd && (s1_q.op == DmaQuiesce);
  assign s1_start = s1_cmd && (s1_q.op == DmaStart);
  // A receive abort is a stop: the engine closed the frame already.
  assign s1_stop = s1_cmd && ((s1_q.op == DmaStop) || ((s1_q.op == DmaAbort) && !s1_q.dir));
  assign s1_drain = s1_cmd && (s1_q.op == DmaDrain);
  assign s1_abort_tx = s1_cmd && (s1_q.op == DmaAbort) && s1_q.dir;

  assign it.drop = s1_drop;
  assign tbl.retire = s1_cpl || s1_drop;
  assign tbl.retire_idx = s1_q.svc;

  ////// Completion stages //////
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
    .st_o        (rx_st_done),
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
    .st_o        (tx_st_done),
    .ctl_op_o    (tx_ctl_op),
    .ev_valid_o  (tx_ev_valid),
    .ev_o        (tx_ev),
    .pend_done_o (tx_pend_done)
  );

  // Whoever clears the pending step answers it, with its op: the completion whose D1
  // finds its condition met, or a newer step other than a kick, which answers it before
  // its own answer (start and clear never find one: a reset's quiesce comes first).
  assign pend_done = s1_cpl && (s1_q.dir ? tx_pend_done : rx_pend_done);
  assign pend_repl = s1_cmd && (s1_q.op != DmaKick) && (lk_pend != PendNone);
  always_comb begin
    case (lk_pend)
      PendDrain: pend_op = DmaDrain;
      PendAbort: pend_op = DmaAbort;
      default:   pend_op = DmaStop;
    endcase
  end

  // Request-bit op, event and completion of the S1 item.
  always_comb begin
    ctl_push_o = 1'b0;
    ctl_o      = '{dir: s1_q.dir, op: SvcUnpark, chan: s1_q.chan};
    ev_push_o  = 1'b0;
    ev_o       = s1_q.dir ? tx_ev : rx_ev;
    cd0_push_o = 1'b0;
    cd0_o      = '{op: s1_q.op, dir: s1_q.dir, chan: s1_q.chan};
    cd1_push_o = 1'b0;
    cd1_o      = '{op: s1_q.op, dir: s1_q.dir, chan: s1_q.chan};
    own_done   = 1'b0;
    if (s1_cpl) begin
      ctl_push_o = !s1_cont;  // a continuation stays queued and is served at once
      ctl_o.op   = s1_q.dir ? tx_ctl_op : rx_ctl_op;
      ev_push_o  = s1_q.dir ? tx_ev_valid : rx_ev_valid;
      cd0_push_o = pend_done;
      cd0_o.op   = pend_op;
    end else if (s1_drop) begin
      ctl_push_o = 1'b1;
      ctl_o.op   = lk_err ? SvcError : SvcDone;
    end else if (it.valid && (s1_q.kind == ItPoke)) begin
      ctl_push_o = 1'b1;
    end else if (it.valid && (s1_q.kind == ItFerr)) begin
      ev_push_o = 1'b1;
      ev_o = '{
          ev_type: EvBusErr,
          dir: s1_q.dir,
          chan: RegChanW'(s1_q.chan),
          info: 16'd2,
          fenced: 1'b0,
          fence_tag: '0
      };
    end else if (it.valid && (s1_q.kind == ItQdone)) begin
      cd0_push_o = 1'b1;
    end else if (s1_cmd) begin
      case (s1_q.op)
        DmaStart, DmaKick: begin
          ctl_push_o = 1'b1;
          own_done   = 1'b1;
        end
        DmaStop, DmaDrain: ctl_push_o = 1'b1;
        DmaClear: begin
          ctl_push_o = 1'b1;
          ctl_o.op   = SvcClear;
          own_done   = 1'b1;
        end
        DmaAbort: begin
          // A transmit abort clears the quiesce's error, not a bus error: a channel in
          // BUS_ERR stays parked and is served only to see its engine stop.
          ctl_push_o = 1'b1;
          ctl_o.op   = (s1_q.dir && !lk_berr) ? SvcClear : SvcUnpark;
        end
        default: ;  // DmaQuiesce completes later
      endcase
      // The replaced or ended step's answer goes first.
      if (pend_repl) begin
        cd0_push_o = 1'b1;
        cd0_o.op   = pend_op;
        cd1_push_o = own_done;
      end else begin
        cd0_push_o = own_done;
      end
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
    // At most one pending step: every command but a kick answers and replaces it, and
    // the completion that answers it ends it.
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

  ////// Registers D0 takes //////
  assign s1_cont = s1_cpl && !s1_q.dir && rx_cont && it.cont_free;
  assign it.cont_set = s1_cont;
  assign it.q_set = s1_quiesce;
  assign it.poke_set = s1_abort_tx && !lk_berr;
  assign it.poke_chan_set = s1_abort_tx;

  // Fenced status write of a receive completion.
  assign wbi.fen_valid = s1_cpl && !s1_q.dir && rx_fen_valid;
  assign wbi.fen = rx_fen;

  // The DMA's own mirrors: rp written at a receive completion and cleared by a reset;
  // a transmit reset clears the tx wp mirror (in mdh_dma).
  assign rx_rp_mirror.wr_en = (s1_cpl && !s1_q.dir && rx_mir_wr) || (s1_clear && !s1_q.dir);
  assign rx_rp_mirror.wr_chan = s1_q.chan;
  assign rx_rp_mirror.wr_data = s1_clear ? '0 : rx_mir_val;
  assign tx_reset_o = s1_clear && s1_q.dir;
  assign tx_reset_chan_o = s1_q.chan;

  // State RAM write: a completion's new state; a reset rewrites it.
  assign it.st_we = s1_cpl || s1_clear;
  assign it.rx_st_new = s1_clear ? '0 : rx_st_done;
  assign it.tx_st_new = s1_clear ? '0 : tx_st_done;
endmodule
