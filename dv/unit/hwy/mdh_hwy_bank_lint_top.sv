// Flat-port shell around mdh_hwy_bank for lint and elaboration: gives its interfaces
// concrete types, as mdh_top does.
module mdh_hwy_bank_lint_top
  import mdh_pkg::*;
#(
  parameter  bit          TxEnable = 1'b1,
  localparam int unsigned H        = mdh_cfg_pkg::NumHighways
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    rst_async_ni,
  input  logic                    enable_i,
  input  logic     [  H-1:0]      hw_clk_i,
  input  logic     [  H-1:0]      hw_fp_i,
  input  logic     [  H-1:0]      hw_rxd_i,
  output logic     [  H-1:0]      hw_txd_o,
  output logic     [  H-1:0]      rx_valid_o,
  input  logic     [  H-1:0]      rx_ready_i,
  output rx_word_t [  H-1:0]      rx_data_o,
  output logic     [  H-1:0]      req_valid_o,
  input  logic     [  H-1:0]      req_ready_i,
  output tx_req_t  [  H-1:0]      req_data_o,
  input  logic     [  H-1:0]      byte_valid_i,
  output logic     [  H-1:0]      byte_ready_o,
  input  logic     [  H-1:0][7:0] byte_data_i,
  output logic                    ev_valid_o,
  input  logic                    ev_ready_i,
  output event_t                  ev_data_o,
  output logic     [3*H-1:0]      ev_lost_o,
  output logic     [  H-1:0]      aligned_o,
  output logic     [  H-1:0]      clk_ok_o,
  output logic     [  H-1:0]      fp_err_o,
  output logic     [  H-1:0]      txf_ufl_o,
  output logic     [  H-1:0]      align_loss_o
);
  mdh_hwy_rx_if rx ();
  mdh_hwy_tx_if tx ();
  mdh_stream_if #(.data_t(event_t)) ev ();

  assign rx_valid_o    = rx.valid;
  assign rx.ready      = rx_ready_i;
  assign rx_data_o     = rx.data;
  assign req_valid_o   = tx.req_valid;
  assign tx.req_ready  = req_ready_i;
  assign req_data_o    = tx.req_data;
  assign tx.byte_valid = byte_valid_i;
  assign byte_ready_o  = tx.byte_ready;
  assign tx.byte_data  = byte_data_i;
  assign ev_valid_o    = ev.valid;
  assign ev.ready      = ev_ready_i;
  assign ev_data_o     = ev.data;

  mdh_hwy_bank #(
    .TxEnable(TxEnable)
  ) u_hwy (
    .clk_i,
    .rst_ni,
    .rst_async_ni,
    .enable_i,
    .hw_clk_i,
    .hw_fp_i,
    .hw_rxd_i,
    .hw_txd_o,
    .rx(rx),
    .tx(tx),
    .ev(ev),
    .ev_lost_o,
    .aligned_o,
    .clk_ok_o,
    .fp_err_o,
    .txf_ufl_o,
    .align_loss_o
  );
endmodule
