// Meander-HDLC top level: flat ports, units joined by interfaces
// (doc/architecture.rst, Top level).
module mdh_top
  import mdh_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Highways, each on its own bit clock.
  input  logic [mdh_cfg_pkg::NumHighways-1:0] hw_clk_i,
  input  logic [mdh_cfg_pkg::NumHighways-1:0] hw_fp_i,
  input  logic [mdh_cfg_pkg::NumHighways-1:0] hw_rxd_i,
  output logic [mdh_cfg_pkg::NumHighways-1:0] hw_txd_o,
  // Wishbone B4 pipelined slave: registers.
  input  logic                                wbs_cyc_i,
  input  logic                                wbs_stb_i,
  input  logic                                wbs_we_i,
  input  logic [                        19:0] wbs_adr_i,
  input  logic [                        31:0] wbs_dat_i,
  input  logic [                         3:0] wbs_sel_i,
  output logic [                        31:0] wbs_dat_o,
  output logic                                wbs_ack_o,
  output logic                                wbs_err_o,
  output logic                                wbs_stall_o,
  // Wishbone B4 pipelined master: host memory.
  output logic                                wbm_cyc_o,
  output logic                                wbm_stb_o,
  output logic                                wbm_we_o,
  output logic [                        31:0] wbm_adr_o,
  output logic [                        31:0] wbm_dat_o,
  output logic [                         3:0] wbm_sel_o,
  input  logic [                        31:0] wbm_dat_i,
  input  logic                                wbm_ack_i,
  input  logic                                wbm_err_i,
  input  logic                                wbm_stall_i,
  // Interrupt.
  output logic                                irq_o
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;

  logic rst_n;
  mdh_rst_sync u_rst_sync (
    .clk_i,
    .rst_ni,
    .rst_no(rst_n)
  );

  ////// Interfaces //////
  mdh_hwy_rx_if hwy_rx ();
  mdh_hwy_tx_if hwy_tx ();
  mdh_map_if rx_map ();
  mdh_map_if tx_map ();
  mdh_regbus_if rx_map_bus ();
  mdh_regbus_if tx_map_bus ();
  mdh_regbus_if rx_cfg_bus ();
  mdh_regbus_if tx_cfg_bus ();
  mdh_regbus_if dma_bus ();
  mdh_poolwr_if rx_pool_wr ();
  mdh_poolrd_if rx_pool_rd ();
  mdh_poolrd_if tx_pool_rd ();
  mdh_poolwr_if tx_pool_wr ();
  mdh_mirror_if #(.data_t(rx_wp_mirror_t)) rx_wp_mirror ();
  mdh_mirror_if #(.data_t(rx_rp_mirror_t)) rx_rp_mirror ();
  mdh_mirror_if #(.data_t(tx_wp_mirror_t)) tx_wp_mirror ();
  mdh_mirror_if #(.data_t(tx_rp_mirror_t)) tx_rp_mirror ();
  mdh_svc_if rx_svc ();
  mdh_svc_if tx_svc ();
  mdh_stream_if #(.data_t(cmd_t)) cmd_in ();
  mdh_stream_if #(.data_t(cmd_t)) rx_tok ();
  mdh_stream_if #(.data_t(cmd_t)) tx_tok ();
  mdh_stream_if #(.data_t(cmd_t)) rx_tok_done ();
  mdh_stream_if #(.data_t(cmd_t)) tx_tok_done ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd_done ();
  mdh_stream_if #(.data_t(event_t)) ev_hwy ();
  mdh_stream_if #(.data_t(event_t)) ev_rx_map ();
  mdh_stream_if #(.data_t(event_t)) ev_tx_map ();
  mdh_stream_if #(.data_t(event_t)) ev_rx ();
  mdh_stream_if #(.data_t(event_t)) ev_tx ();
  mdh_stream_if #(.data_t(event_t)) ev_dma ();
  mdh_stream_if #(.data_t(event_t)) ev_cmd ();
  mdh_fence_if ev_wr ();
  mdh_evq_regs_if evq_regs ();
  // Events dropped by sources that cannot wait, counted by the event unit.
  logic [3*H-1:0] ev_lost_hwy;
  logic ev_lost_rx_map, ev_lost_tx_map, ev_lost_rx, ev_lost_tx;
  logic [$bits(ev_lost_hwy)+3:0] ev_lost;
  assign ev_lost = {ev_lost_tx, ev_lost_rx, ev_lost_tx_map, ev_lost_rx_map, ev_lost_hwy};

  ////// Status between units //////
  logic enable;
  logic [H-1:0] rx_swap_req, tx_swap_req;
  logic [H-1:0] rx_map_busy, tx_map_busy;
  logic [H-1:0] hwy_aligned, hwy_clk_ok, hwy_fp_err, hwy_txf_ufl, hwy_align_loss;
  logic align_loss;
  logic init_done_rx_map, init_done_tx_map, init_done_rx, init_done_tx;
  logic init_done_buf, init_done_dma;
  logic init_done;
  logic [15:0] bus_timeout;

  assign init_done = init_done_rx_map && init_done_tx_map && init_done_rx && init_done_tx
      && init_done_buf && init_done_dma;

  ////// Highway interface //////
  mdh_hwy_bank u_hwy (
    .clk_i,
    .rst_ni      (rst_n),
    .rst_async_ni(rst_ni),
    .enable_i    (enable),
    .hw_clk_i,
    .hw_fp_i,
    .hw_rxd_i,
    .hw_txd_o,
    .rx          (hwy_rx),
    .tx          (hwy_tx),
    .ev          (ev_hwy),
    .ev_lost_o   (ev_lost_hwy),
    .aligned_o   (hwy_aligned),
    .clk_ok_o    (hwy_clk_ok),
    .fp_err_o    (hwy_fp_err),
    .txf_ufl_o   (hwy_txf_ufl),
    .align_loss_o(hwy_align_loss)
  );

  assign align_loss = |hwy_align_loss;

  ////// Timeslot maps //////
  mdh_tsmap #(
    .Dir(1'b0)
  ) u_rx_map (
    .clk_i,
    .rst_ni     (rst_n),
    .eng        (rx_map),
    .sw         (rx_map_bus),
    .swap_req_i (rx_swap_req),
    .busy_o     (rx_map_busy),
    .ev         (ev_rx_map),
    .ev_lost_o  (ev_lost_rx_map),
    .init_done_o(init_done_rx_map)
  );

  mdh_tsmap #(
    .Dir(1'b1)
  ) u_tx_map (
    .clk_i,
    .rst_ni     (rst_n),
    .eng        (tx_map),
    .sw         (tx_map_bus),
    .swap_req_i (tx_swap_req),
    .busy_o     (tx_map_busy),
    .ev         (ev_tx_map),
    .ev_lost_o  (ev_lost_tx_map),
    .init_done_o(init_done_tx_map)
  );

  ////// Engines //////
  mdh_rx_engine u_rx (
    .clk_i,
    .rst_ni     (rst_n),
    .enable_i   (enable),
    .words      (hwy_rx),
    .map        (rx_map),
    .cfg        (rx_cfg_bus),
    .tok        (rx_tok),
    .tok_done   (rx_tok_done),
    .pool       (rx_pool_wr),
    .wp_mirror  (rx_wp_mirror),
    .rp_mirror  (rx_rp_mirror),
    .svc        (rx_svc),
    .ev         (ev_rx),
    .ev_lost_o  (ev_lost_rx),
    .init_done_o(init_done_rx)
  );

  mdh_tx_engine u_tx (
    .clk_i,
    .rst_ni     (rst_n),
    .enable_i   (enable),
    .hwy        (hwy_tx),
    .map        (tx_map),
    .cfg        (tx_cfg_bus),
    .tok        (tx_tok),
    .tok_done   (tx_tok_done),
    .pool       (tx_pool_rd),
    .wp_mirror  (tx_wp_mirror),
    .rp_mirror  (tx_rp_mirror),
    .svc        (tx_svc),
    .ev         (ev_tx),
    .ev_lost_o  (ev_lost_tx),
    .init_done_o(init_done_tx)
  );

  ////// Buffer manager //////
  mdh_bufmgr u_buf (
    .clk_i,
    .rst_ni      (rst_n),
    .rx_eng_wr   (rx_pool_wr),
    .rx_dma_rd   (rx_pool_rd),
    .tx_eng_rd   (tx_pool_rd),
    .tx_dma_wr   (tx_pool_wr),
    .rx_wp_mirror(rx_wp_mirror),
    .rx_rp_mirror(rx_rp_mirror),
    .tx_wp_mirror(tx_wp_mirror),
    .tx_rp_mirror(tx_rp_mirror),
    .rx_svc      (rx_svc),
    .tx_svc      (tx_svc),
    .init_done_o (init_done_buf)
  );

  ////// DMA and Wishbone master //////
  mdh_dma u_dma (
    .clk_i,
    .rst_ni       (rst_n),
    .rx_svc       (rx_svc),
    .tx_svc       (tx_svc),
    .rx_pool      (rx_pool_rd),
    .tx_pool      (tx_pool_wr),
    .rx_wp_mirror (rx_wp_mirror),
    .rx_rp_mirror (rx_rp_mirror),
    .tx_wp_mirror (tx_wp_mirror),
    .tx_rp_mirror (tx_rp_mirror),
    .cfg          (dma_bus),
    .cmd          (dma_cmd),
    .cmd_done     (dma_cmd_done),
    .ev           (ev_dma),
    .ev_wr        (ev_wr),
    .wbm_cyc_o,
    .wbm_stb_o,
    .wbm_we_o,
    .wbm_adr_o,
    .wbm_dat_o,
    .wbm_sel_o,
    .wbm_dat_i,
    .wbm_ack_i,
    .wbm_err_i,
    .wbm_stall_i,
    .bus_timeout_i(bus_timeout),
    .init_done_o  (init_done_dma)
  );

  ////// Registers, commands, events //////
  mdh_regs u_regs (
    .clk_i,
    .rst_ni       (rst_n),
    .wbs_cyc_i,
    .wbs_stb_i,
    .wbs_we_i,
    .wbs_adr_i,
    .wbs_dat_i,
    .wbs_sel_i,
    .wbs_dat_o,
    .wbs_ack_o,
    .wbs_err_o,
    .wbs_stall_o,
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
    .aligned_i    (hwy_aligned),
    .clk_ok_i     (hwy_clk_ok),
    .fp_err_i     (hwy_fp_err),
    .txf_ufl_i    (hwy_txf_ufl),
    .init_done_i  (init_done),
    .bus_timeout_o(bus_timeout)
  );

  mdh_cmd u_cmd (
    .clk_i,
    .rst_ni     (rst_n),
    .cmd        (cmd_in),
    .rx_tok     (rx_tok),
    .tx_tok     (tx_tok),
    .rx_tok_done(rx_tok_done),
    .tx_tok_done(tx_tok_done),
    .dma_cmd    (dma_cmd),
    .dma_done   (dma_cmd_done),
    .ev         (ev_cmd)
  );

  mdh_evq #(
    .NumLost($bits(ev_lost))
  ) u_evq (
    .clk_i,
    .rst_ni      (rst_n),
    .lost_i      (ev_lost),
    .align_loss_i(align_loss),
    .ev_hwy      (ev_hwy),
    .ev_rx_map   (ev_rx_map),
    .ev_tx_map   (ev_tx_map),
    .ev_rx       (ev_rx),
    .ev_tx       (ev_tx),
    .ev_dma      (ev_dma),
    .ev_cmd      (ev_cmd),
    .ev_wr       (ev_wr),
    .regs        (evq_regs),
    .irq_o
  );
endmodule
