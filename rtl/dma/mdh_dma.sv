// DMA engine (doc/architecture.rst, DMA engine): the scheduler (D0), the D1 of
// completions and commands, and the service pipeline (D1 to D5) with its table;
// here the reset sweep, the output FIFOs, the master and the response buffer.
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

  ////// Master and transmit buffer //////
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
  logic [ChanW-1:0] txb_mir_chan, tx_reset_chan;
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

  ////// Output FIFOs: request-bit ops, events, command completions //////
  logic ctl_push, ev_push, cd0_push, cd1_push;
  dma_ctl_t ctl_in, ctl_head;
  event_t ev_in;
  dma_cmd_t cd0_in, cd1_in;
  logic ctl_valid, ctl_ready;
  logic [1:0] ctl_cnt, ev_cnt;
  logic [2:0] cd_cnt;
  logic ctl_full, ev_full;  // places are reserved before a push (counts)
  logic unused_full;
  assign unused_full = &{1'b0, ctl_full, ev_full};

  mdh_fifo #(
    .Width($bits(dma_ctl_t)),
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

  // Step answers: a command item may push two (a replaced step's, then its own).
  mdh_fifo_w2 #(
    .Width($bits(dma_cmd_t)),
    .Depth(4)
  ) u_cd_fifo (
    .clk_i,
    .rst_ni,
    .push0_i(cd0_push),
    .data0_i(cd0_in),
    .push1_i(cd1_push),
    .data1_i(cd1_in),
    .pop_i  (cmd_done.ready),
    .valid_o(cmd_done.valid),
    .data_o (cmd_done.data),
    .count_o(cd_cnt)
  );

  ////// Scheduler, completions and commands, service pipeline //////
  mdh_dma_item_if it ();
  mdh_dma_tbl_if tbl ();

  mdh_dma_sched u_sched (
    .clk_i,
    .rst_ni,
    .sweep_i    (sweep_q),
    .rx_svc     (rx_svc),
    .tx_svc     (tx_svc),
    .cfg        (cfg),
    .cmd        (cmd),
    .wbi        (wbi),
    .it         (it),
    .tbl        (tbl),
    .ctl_cnt_i  (ctl_cnt),
    .ev_cnt_i   (ev_cnt),
    .cd_cnt_i   (cd_cnt),
    .txb_empty_i(txb_empty)
  );

  mdh_dma_cpl u_cpl (
    .clk_i,
    .rst_ni,
    .it             (it),
    .tbl            (tbl),
    .wbi            (wbi),
    .rx_rp_mirror   (rx_rp_mirror),
    .ctl_push_o     (ctl_push),
    .ctl_o          (ctl_in),
    .ev_push_o      (ev_push),
    .ev_o           (ev_in),
    .cd0_push_o     (cd0_push),
    .cd0_o          (cd0_in),
    .cd1_push_o     (cd1_push),
    .cd1_o          (cd1_in),
    .tx_reset_o     (txb_block),
    .tx_reset_chan_o(tx_reset_chan)
  );

  mdh_dma_svc u_svc (
    .clk_i,
    .rst_ni,
    .sweep_i        (sweep_q),
    .sweep_chan_i   (sweep_chan_q),
    .it             (it),
    .tbl            (tbl),
    .wbi            (wbi),
    .rx_wp_mirror   (rx_wp_mirror),
    .tx_rp_mirror   (tx_rp_mirror),
    .cfg            (cfg),
    .txb_credit_i   (txb_credit),
    .txb_reserve_o  (txb_reserve),
    .txb_reserve_n_o(txb_reserve_n)
  );

  // The transmit wp mirror: per landed word, cleared by a channel reset.
  assign tx_wp_mirror.wr_en   = txb_block || txb_mir_wr;
  assign tx_wp_mirror.wr_chan = txb_block ? tx_reset_chan : txb_mir_chan;
  assign tx_wp_mirror.wr_data = txb_block ? '0 : tx_wp_mirror_t'(txb_mir_wp);
endmodule
