// Flat-port wrapper of mdh_regs, mdh_cmd and mdh_evq, wired as in mdh_top: lint and
// elaboration top for the register unit (interface ports need concrete types).
module mdh_regs_lint_top
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic wbs_cyc_i,
  input logic wbs_stb_i,
  input logic wbs_we_i,
  input logic [19:0] wbs_adr_i,
  input logic [31:0] wbs_dat_i,
  input logic [3:0] wbs_sel_i,
  output logic [31:0] wbs_dat_o,
  output logic wbs_ack_o,
  output logic wbs_err_o,
  output logic wbs_stall_o,
  output logic rx_map_bus_req,
  output logic rx_map_bus_we,
  output logic [15:0] rx_map_bus_addr,
  output logic [31:0] rx_map_bus_wdata,
  input logic rx_map_bus_gnt,
  input logic rx_map_bus_rvalid,
  input logic [31:0] rx_map_bus_rdata,
  input logic rx_map_bus_err,
  output logic tx_map_bus_req,
  output logic tx_map_bus_we,
  output logic [15:0] tx_map_bus_addr,
  output logic [31:0] tx_map_bus_wdata,
  input logic tx_map_bus_gnt,
  input logic tx_map_bus_rvalid,
  input logic [31:0] tx_map_bus_rdata,
  input logic tx_map_bus_err,
  output logic rx_cfg_bus_req,
  output logic rx_cfg_bus_we,
  output logic [15:0] rx_cfg_bus_addr,
  output logic [31:0] rx_cfg_bus_wdata,
  input logic rx_cfg_bus_gnt,
  input logic rx_cfg_bus_rvalid,
  input logic [31:0] rx_cfg_bus_rdata,
  input logic rx_cfg_bus_err,
  output logic tx_cfg_bus_req,
  output logic tx_cfg_bus_we,
  output logic [15:0] tx_cfg_bus_addr,
  output logic [31:0] tx_cfg_bus_wdata,
  input logic tx_cfg_bus_gnt,
  input logic tx_cfg_bus_rvalid,
  input logic [31:0] tx_cfg_bus_rdata,
  input logic tx_cfg_bus_err,
  output logic dma_bus_req,
  output logic dma_bus_we,
  output logic [15:0] dma_bus_addr,
  output logic [31:0] dma_bus_wdata,
  input logic dma_bus_gnt,
  input logic dma_bus_rvalid,
  input logic [31:0] dma_bus_rdata,
  input logic dma_bus_err,
  output logic rx_tok_valid,
  output cmd_t rx_tok_data,
  input logic rx_tok_ready,
  output logic tx_tok_valid,
  output cmd_t tx_tok_data,
  input logic tx_tok_ready,
  input logic rx_tok_done_valid,
  input cmd_t rx_tok_done_data,
  output logic rx_tok_done_ready,
  input logic tx_tok_done_valid,
  input cmd_t tx_tok_done_data,
  output logic tx_tok_done_ready,
  output logic dma_cmd_valid,
  output dma_cmd_t dma_cmd_data,
  input logic dma_cmd_ready,
  input logic dma_done_valid,
  input dma_cmd_t dma_done_data,
  output logic dma_done_ready,
  input logic ev_hwy_valid,
  input event_t ev_hwy_data,
  output logic ev_hwy_ready,
  input logic ev_rx_map_valid,
  input event_t ev_rx_map_data,
  output logic ev_rx_map_ready,
  input logic ev_tx_map_valid,
  input event_t ev_tx_map_data,
  output logic ev_tx_map_ready,
  input logic ev_rx_valid,
  input event_t ev_rx_data,
  output logic ev_rx_ready,
  input logic ev_tx_valid,
  input event_t ev_tx_data,
  output logic ev_tx_ready,
  input logic ev_dma_valid,
  input event_t ev_dma_data,
  output logic ev_dma_ready,
  output logic ev_wr_valid,
  output logic [31:0] ev_wr_addr,
  output logic [31:0] ev_wr_data,
  output logic ev_wr_dep_valid,
  output logic [TagW-1:0] ev_wr_dep_tag,
  input logic ev_wr_ready,
  input logic ev_wr_done_valid,
  input logic ev_wr_done_err,
  output logic irq_o,
  output logic enable_o,
  output logic [mdh_cfg_pkg::NumHighways-1:0] rx_swap_req_o,
  output logic [mdh_cfg_pkg::NumHighways-1:0] tx_swap_req_o,
  input logic [mdh_cfg_pkg::NumHighways-1:0] rx_map_busy_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] tx_map_busy_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] aligned_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] clk_ok_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] fp_err_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] txf_ufl_i,
  input logic align_loss_i,
  input logic init_done_i,
  output logic [15:0] bus_timeout_o
);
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
  mdh_stream_if #(.data_t(event_t)) ev_hwy ();
  mdh_stream_if #(.data_t(event_t)) ev_rx_map ();
  mdh_stream_if #(.data_t(event_t)) ev_tx_map ();
  mdh_stream_if #(.data_t(event_t)) ev_rx ();
  mdh_stream_if #(.data_t(event_t)) ev_tx ();
  mdh_stream_if #(.data_t(event_t)) ev_dma ();
  mdh_stream_if #(.data_t(event_t)) ev_cmd ();
  mdh_fence_if ev_wr ();
  mdh_evq_regs_if evq_regs ();
  assign rx_map_bus_req = rx_map_bus.req;
  assign rx_map_bus_we = rx_map_bus.we;
  assign rx_map_bus_addr = rx_map_bus.addr;
  assign rx_map_bus_wdata = rx_map_bus.wdata;
  assign rx_map_bus.gnt = rx_map_bus_gnt;
  assign rx_map_bus.rvalid = rx_map_bus_rvalid;
  assign rx_map_bus.rdata = rx_map_bus_rdata;
  assign rx_map_bus.err = rx_map_bus_err;
  assign tx_map_bus_req = tx_map_bus.req;
  assign tx_map_bus_we = tx_map_bus.we;
  assign tx_map_bus_addr = tx_map_bus.addr;
  assign tx_map_bus_wdata = tx_map_bus.wdata;
  assign tx_map_bus.gnt = tx_map_bus_gnt;
  assign tx_map_bus.rvalid = tx_map_bus_rvalid;
  assign tx_map_bus.rdata = tx_map_bus_rdata;
  assign tx_map_bus.err = tx_map_bus_err;
  assign rx_cfg_bus_req = rx_cfg_bus.req;
  assign rx_cfg_bus_we = rx_cfg_bus.we;
  assign rx_cfg_bus_addr = rx_cfg_bus.addr;
  assign rx_cfg_bus_wdata = rx_cfg_bus.wdata;
  assign rx_cfg_bus.gnt = rx_cfg_bus_gnt;
  assign rx_cfg_bus.rvalid = rx_cfg_bus_rvalid;
  assign rx_cfg_bus.rdata = rx_cfg_bus_rdata;
  assign rx_cfg_bus.err = rx_cfg_bus_err;
  assign tx_cfg_bus_req = tx_cfg_bus.req;
  assign tx_cfg_bus_we = tx_cfg_bus.we;
  assign tx_cfg_bus_addr = tx_cfg_bus.addr;
  assign tx_cfg_bus_wdata = tx_cfg_bus.wdata;
  assign tx_cfg_bus.gnt = tx_cfg_bus_gnt;
  assign tx_cfg_bus.rvalid = tx_cfg_bus_rvalid;
  assign tx_cfg_bus.rdata = tx_cfg_bus_rdata;
  assign tx_cfg_bus.err = tx_cfg_bus_err;
  assign dma_bus_req = dma_bus.req;
  assign dma_bus_we = dma_bus.we;
  assign dma_bus_addr = dma_bus.addr;
  assign dma_bus_wdata = dma_bus.wdata;
  assign dma_bus.gnt = dma_bus_gnt;
  assign dma_bus.rvalid = dma_bus_rvalid;
  assign dma_bus.rdata = dma_bus_rdata;
  assign dma_bus.err = dma_bus_err;
  assign rx_tok_valid = rx_tok.valid;
  assign rx_tok_data = rx_tok.data;
  assign rx_tok.ready = rx_tok_ready;
  assign tx_tok_valid = tx_tok.valid;
  assign tx_tok_data = tx_tok.data;
  assign tx_tok.ready = tx_tok_ready;
  assign dma_cmd_valid = dma_cmd.valid;
  assign dma_cmd_data = dma_cmd.data;
  assign dma_cmd.ready = dma_cmd_ready;
  assign rx_tok_done.valid = rx_tok_done_valid;
  assign rx_tok_done.data = rx_tok_done_data;
  assign rx_tok_done_ready = rx_tok_done.ready;
  assign tx_tok_done.valid = tx_tok_done_valid;
  assign tx_tok_done.data = tx_tok_done_data;
  assign tx_tok_done_ready = tx_tok_done.ready;
  assign dma_done.valid = dma_done_valid;
  assign dma_done.data = dma_done_data;
  assign dma_done_ready = dma_done.ready;
  assign ev_hwy.valid = ev_hwy_valid;
  assign ev_hwy.data = ev_hwy_data;
  assign ev_hwy_ready = ev_hwy.ready;
  assign ev_rx_map.valid = ev_rx_map_valid;
  assign ev_rx_map.data = ev_rx_map_data;
  assign ev_rx_map_ready = ev_rx_map.ready;
  assign ev_tx_map.valid = ev_tx_map_valid;
  assign ev_tx_map.data = ev_tx_map_data;
  assign ev_tx_map_ready = ev_tx_map.ready;
  assign ev_rx.valid = ev_rx_valid;
  assign ev_rx.data = ev_rx_data;
  assign ev_rx_ready = ev_rx.ready;
  assign ev_tx.valid = ev_tx_valid;
  assign ev_tx.data = ev_tx_data;
  assign ev_tx_ready = ev_tx.ready;
  assign ev_dma.valid = ev_dma_valid;
  assign ev_dma.data = ev_dma_data;
  assign ev_dma_ready = ev_dma.ready;
  assign ev_wr_valid = ev_wr.valid;
  assign ev_wr_addr = ev_wr.addr;
  assign ev_wr_data = ev_wr.data;
  assign ev_wr_dep_valid = ev_wr.dep_valid;
  assign ev_wr_dep_tag = ev_wr.dep_tag;
  assign ev_wr.ready = ev_wr_ready;
  assign ev_wr.done_valid = ev_wr_done_valid;
  assign ev_wr.done_err = ev_wr_done_err;
  mdh_regs u_regs (
    .clk_i,
    .rst_ni,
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
    .rx_map_bus(rx_map_bus),
    .tx_map_bus(tx_map_bus),
    .rx_cfg_bus(rx_cfg_bus),
    .tx_cfg_bus(tx_cfg_bus),
    .dma_bus(dma_bus),
    .cmd(cmd_in),
    .evq(evq_regs),
    .enable_o,
    .rx_swap_req_o,
    .tx_swap_req_o,
    .rx_map_busy_i,
    .tx_map_busy_i,
    .aligned_i,
    .clk_ok_i,
    .fp_err_i,
    .txf_ufl_i,
    .init_done_i,
    .bus_timeout_o
  );
  mdh_cmd u_cmd (
    .clk_i,
    .rst_ni,
    .cmd(cmd_in),
    .rx_tok(rx_tok),
    .tx_tok(tx_tok),
    .rx_tok_done(rx_tok_done),
    .tx_tok_done(tx_tok_done),
    .dma_cmd(dma_cmd),
    .dma_done(dma_done),
    .ev(ev_cmd)
  );
  mdh_evq u_evq (
    .clk_i,
    .rst_ni,
    .lost_i(1'b0),
    .align_loss_i,
    .ev_hwy(ev_hwy),
    .ev_rx_map(ev_rx_map),
    .ev_tx_map(ev_tx_map),
    .ev_rx(ev_rx),
    .ev_tx(ev_tx),
    .ev_dma(ev_dma),
    .ev_cmd(ev_cmd),
    .ev_wr(ev_wr),
    .regs(evq_regs),
    .irq_o
  );
endmodule
