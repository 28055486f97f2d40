// Buffer manager (doc/architecture.rst, Buffer manager): receive and transmit
// pools with tags, the four pointer mirrors and the service request bits and
// FIFOs of both directions. Mirrors are swept to 0 after reset.
module mdh_bufmgr
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
         mdh_poolwr_if.snk   rx_eng_wr,
         mdh_poolrd_if.snk   rx_dma_rd,
         mdh_poolrd_if.snk   tx_eng_rd,
         mdh_poolwr_if.snk   tx_dma_wr,
         mdh_mirror_if.store rx_wp_mirror,
         mdh_mirror_if.store rx_rp_mirror,
         mdh_mirror_if.store tx_wp_mirror,
         mdh_mirror_if.store tx_rp_mirror,
         mdh_svc_if.mgr      rx_svc,
         mdh_svc_if.mgr      tx_svc,
  output logic               init_done_o
);
  localparam int unsigned RxWpW = $bits(rx_wp_mirror_t);
  localparam int unsigned RxRpW = $bits(rx_rp_mirror_t);
  localparam int unsigned TxWpW = $bits(tx_wp_mirror_t);
  localparam int unsigned TxRpW = $bits(tx_rp_mirror_t);

  ////// Reset sweep of the mirrors //////
  typedef enum logic {
    StSweep,
    StRun
  } sweep_state_e;

  sweep_state_e state_q;
  logic [ChanW-1:0] sweep_chan_q;
  logic sweep;

  assign sweep = state_q == StSweep;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= StSweep;
      sweep_chan_q <= '0;
    end else if (sweep) begin
      sweep_chan_q <= sweep_chan_q + ChanW'(1);
      if (sweep_chan_q == ChanW'(NumChannels - 1)) begin
        state_q <= StRun;
      end
    end
  end

  assign init_done_o = !sweep;

  ////// Pools //////
  mdh_buf_pool #(
    .WrFirst(1'b1)
  ) u_rx_pool (
    .clk_i,
    .rst_ni,
    .wr(rx_eng_wr),
    .rd(rx_dma_rd)
  );

  mdh_buf_pool #(
    .WrFirst(1'b0)
  ) u_tx_pool (
    .clk_i,
    .rst_ni,
    .wr(tx_dma_wr),
    .rd(tx_eng_rd)
  );

  ////// Pointer mirrors //////
  mdh_buf_mirror #(
    .Width(RxWpW)
  ) u_rx_wp (
    .clk_i,
    .rst_ni,
    .sweep_i     (sweep),
    .sweep_chan_i(sweep_chan_q),
    .wr_en_i     (rx_wp_mirror.wr_en),
    .wr_chan_i   (rx_wp_mirror.wr_chan),
    .wr_data_i   (rx_wp_mirror.wr_data),
    .rd_en_i     (rx_wp_mirror.rd_en),
    .rd_chan_i   (rx_wp_mirror.rd_chan),
    .rd_data_o   (rx_wp_mirror.rd_data)
  );

  mdh_buf_mirror #(
    .Width(RxRpW)
  ) u_rx_rp (
    .clk_i,
    .rst_ni,
    .sweep_i     (sweep),
    .sweep_chan_i(sweep_chan_q),
    .wr_en_i     (rx_rp_mirror.wr_en),
    .wr_chan_i   (rx_rp_mirror.wr_chan),
    .wr_data_i   (rx_rp_mirror.wr_data),
    .rd_en_i     (rx_rp_mirror.rd_en),
    .rd_chan_i   (rx_rp_mirror.rd_chan),
    .rd_data_o   (rx_rp_mirror.rd_data)
  );

  mdh_buf_mirror #(
    .Width(TxWpW)
  ) u_tx_wp (
    .clk_i,
    .rst_ni,
    .sweep_i     (sweep),
    .sweep_chan_i(sweep_chan_q),
    .wr_en_i     (tx_wp_mirror.wr_en),
    .wr_chan_i   (tx_wp_mirror.wr_chan),
    .wr_data_i   (tx_wp_mirror.wr_data),
    .rd_en_i     (tx_wp_mirror.rd_en),
    .rd_chan_i   (tx_wp_mirror.rd_chan),
    .rd_data_o   (tx_wp_mirror.rd_data)
  );

  mdh_buf_mirror #(
    .Width(TxRpW)
  ) u_tx_rp (
    .clk_i,
    .rst_ni,
    .sweep_i     (sweep),
    .sweep_chan_i(sweep_chan_q),
    .wr_en_i     (tx_rp_mirror.wr_en),
    .wr_chan_i   (tx_rp_mirror.wr_chan),
    .wr_data_i   (tx_rp_mirror.wr_data),
    .rd_en_i     (tx_rp_mirror.rd_en),
    .rd_chan_i   (tx_rp_mirror.rd_chan),
    .rd_data_o   (tx_rp_mirror.rd_data)
  );

  ////// Service requests //////
  mdh_buf_svc u_rx_svc (
    .clk_i,
    .rst_ni,
    .svc(rx_svc)
  );

  mdh_buf_svc #(
    .ReqUnparks(1'b1)
  ) u_tx_svc (
    .clk_i,
    .rst_ni,
    .svc(tx_svc)
  );
endmodule
