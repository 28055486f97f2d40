// Lint and elaboration top of the buffer manager and the DMA: both units joined
// as in mdh_top, every other unit's side as flat ports.
module mdh_bufdma_wrap
  import mdh_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Receive engine side.
  input  logic                          rx_wr_valid_i,
  output logic                          rx_wr_ready_o,
  input  logic          [PoolAddrW-1:0] rx_wr_addr_i,
  input  logic          [         31:0] rx_wr_data_i,
  input  logic          [          3:0] rx_wr_be_i,
  input  logic                          rx_wr_tag_i,
  input  logic                          rx_wp_wr_en_i,
  input  logic          [    ChanW-1:0] rx_wp_wr_chan_i,
  input  rx_wp_mirror_t                 rx_wp_wr_data_i,
  input  logic                          rx_rp_rd_en_i,
  input  logic          [    ChanW-1:0] rx_rp_rd_chan_i,
  output rx_rp_mirror_t                 rx_rp_rd_data_o,
  input  logic                          rx_req_valid_i,
  input  logic          [    ChanW-1:0] rx_req_chan_i,
  // Transmit engine side.
  input  logic                          tx_rd_valid_i,
  output logic                          tx_rd_ready_o,
  input  logic          [PoolAddrW-1:0] tx_rd_addr_i,
  output logic                          tx_rd_rvalid_o,
  output logic          [         31:0] tx_rd_rdata_o,
  output logic                          tx_rd_rtag_o,
  input  logic                          tx_rp_wr_en_i,
  input  logic          [    ChanW-1:0] tx_rp_wr_chan_i,
  input  tx_rp_mirror_t                 tx_rp_wr_data_i,
  input  logic                          tx_wp_rd_en_i,
  input  logic          [    ChanW-1:0] tx_wp_rd_chan_i,
  output tx_wp_mirror_t                 tx_wp_rd_data_o,
  input  logic                          tx_req_valid_i,
  input  logic          [    ChanW-1:0] tx_req_chan_i,
  // Register window.
  input  logic                          cfg_req_i,
  input  logic                          cfg_we_i,
  input  logic          [         15:0] cfg_addr_i,
  input  logic          [         31:0] cfg_wdata_i,
  output logic                          cfg_gnt_o,
  output logic                          cfg_rvalid_o,
  output logic          [         31:0] cfg_rdata_o,
  output logic                          cfg_err_o,
  // Commands, events, event writes.
  input  logic                          cmd_valid_i,
  output logic                          cmd_ready_o,
  input  dma_cmd_t                      cmd_data_i,
  output logic                          cmd_done_valid_o,
  input  logic                          cmd_done_ready_i,
  output dma_cmd_t                      cmd_done_data_o,
  output logic                          ev_valid_o,
  input  logic                          ev_ready_i,
  output event_t                        ev_data_o,
  input  logic                          evw_valid_i,
  output logic                          evw_ready_o,
  input  logic          [         31:0] evw_addr_i,
  input  logic          [         31:0] evw_data_i,
  input  logic                          evw_dep_valid_i,
  input  logic          [     TagW-1:0] evw_dep_tag_i,
  output logic                          evw_done_valid_o,
  output logic                          evw_done_err_o,
  // Wishbone master.
  output logic                          wbm_cyc_o,
  output logic                          wbm_stb_o,
  output logic                          wbm_we_o,
  output logic          [         31:0] wbm_adr_o,
  output logic          [         31:0] wbm_dat_o,
  output logic          [          3:0] wbm_sel_o,
  input  logic          [         31:0] wbm_dat_i,
  input  logic                          wbm_ack_i,
  input  logic                          wbm_err_i,
  input  logic                          wbm_stall_i,
  input  logic          [         15:0] bus_timeout_i,
  output logic                          init_done_o
);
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
  mdh_regbus_if dma_bus ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd_done ();
  mdh_stream_if #(.data_t(event_t)) ev_dma ();
  mdh_fence_if ev_wr ();
  logic init_done_buf, init_done_dma;

  assign rx_pool_wr.valid = rx_wr_valid_i;
  assign rx_pool_wr.addr = rx_wr_addr_i;
  assign rx_pool_wr.data = rx_wr_data_i;
  assign rx_pool_wr.be = rx_wr_be_i;
  assign rx_pool_wr.tag = rx_wr_tag_i;
  assign rx_wr_ready_o = rx_pool_wr.ready;
  assign rx_wp_mirror.wr_en = rx_wp_wr_en_i;
  assign rx_wp_mirror.wr_chan = rx_wp_wr_chan_i;
  assign rx_wp_mirror.wr_data = rx_wp_wr_data_i;
  assign rx_rp_mirror.rd_en = rx_rp_rd_en_i;
  assign rx_rp_mirror.rd_chan = rx_rp_rd_chan_i;
  assign rx_rp_rd_data_o = rx_rp_mirror.rd_data;
  assign rx_svc.req_valid = rx_req_valid_i;
  assign rx_svc.req_chan = rx_req_chan_i;

  assign tx_pool_rd.valid = tx_rd_valid_i;
  assign tx_pool_rd.addr = tx_rd_addr_i;
  assign tx_rd_ready_o = tx_pool_rd.ready;
  assign tx_rd_rvalid_o = tx_pool_rd.rvalid;
  assign tx_rd_rdata_o = tx_pool_rd.rdata;
  assign tx_rd_rtag_o = tx_pool_rd.rtag;
  assign tx_rp_mirror.wr_en = tx_rp_wr_en_i;
  assign tx_rp_mirror.wr_chan = tx_rp_wr_chan_i;
  assign tx_rp_mirror.wr_data = tx_rp_wr_data_i;
  assign tx_wp_mirror.rd_en = tx_wp_rd_en_i;
  assign tx_wp_mirror.rd_chan = tx_wp_rd_chan_i;
  assign tx_wp_rd_data_o = tx_wp_mirror.rd_data;
  assign tx_svc.req_valid = tx_req_valid_i;
  assign tx_svc.req_chan = tx_req_chan_i;

  assign dma_bus.req = cfg_req_i;
  assign dma_bus.we = cfg_we_i;
  assign dma_bus.addr = cfg_addr_i;
  assign dma_bus.wdata = cfg_wdata_i;
  assign cfg_gnt_o = dma_bus.gnt;
  assign cfg_rvalid_o = dma_bus.rvalid;
  assign cfg_rdata_o = dma_bus.rdata;
  assign cfg_err_o = dma_bus.err;

  assign dma_cmd.valid = cmd_valid_i;
  assign dma_cmd.data = cmd_data_i;
  assign cmd_ready_o = dma_cmd.ready;
  assign cmd_done_valid_o = dma_cmd_done.valid;
  assign cmd_done_data_o = dma_cmd_done.data;
  assign dma_cmd_done.ready = cmd_done_ready_i;
  assign ev_valid_o = ev_dma.valid;
  assign ev_data_o = ev_dma.data;
  assign ev_dma.ready = ev_ready_i;
  assign ev_wr.valid = evw_valid_i;
  assign ev_wr.addr = evw_addr_i;
  assign ev_wr.data = evw_data_i;
  assign ev_wr.dep_valid = evw_dep_valid_i;
  assign ev_wr.dep_tag = evw_dep_tag_i;
  assign evw_ready_o = ev_wr.ready;
  assign evw_done_valid_o = ev_wr.done_valid;
  assign evw_done_err_o = ev_wr.done_err;
  assign init_done_o = init_done_buf && init_done_dma;

  mdh_bufmgr u_buf (
    .clk_i,
    .rst_ni,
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

  mdh_dma u_dma (
    .clk_i,
    .rst_ni,
    .rx_svc      (rx_svc),
    .tx_svc      (tx_svc),
    .rx_pool     (rx_pool_rd),
    .tx_pool     (tx_pool_wr),
    .rx_wp_mirror(rx_wp_mirror),
    .rx_rp_mirror(rx_rp_mirror),
    .tx_wp_mirror(tx_wp_mirror),
    .tx_rp_mirror(tx_rp_mirror),
    .cfg         (dma_bus),
    .cmd         (dma_cmd),
    .cmd_done    (dma_cmd_done),
    .ev          (ev_dma),
    .ev_wr       (ev_wr),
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
    .bus_timeout_i,
    .init_done_o (init_done_dma)
  );
endmodule
