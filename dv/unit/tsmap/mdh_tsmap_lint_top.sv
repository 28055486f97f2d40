// Flat-port shell around mdh_tsmap for lint and elaboration: gives its interfaces
// concrete types, as mdh_top does.
module mdh_tsmap_lint_top
  import mdh_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      req_valid_i,
  input  logic       [                    HwyW-1:0] req_hwy_i,
  input  logic       [                   SlotW-1:0] req_slot_i,
  input  logic                                      req_frame_start_i,
  output map_entry_t                                rsp_entry_o,
  input  logic                                      sw_req_i,
  input  logic                                      sw_we_i,
  input  logic       [                        15:0] sw_addr_i,
  input  logic       [                        31:0] sw_wdata_i,
  output logic                                      sw_gnt_o,
  output logic                                      sw_rvalid_o,
  output logic       [                        31:0] sw_rdata_o,
  output logic                                      sw_err_o,
  input  logic       [mdh_cfg_pkg::NumHighways-1:0] swap_req_i,
  output logic       [mdh_cfg_pkg::NumHighways-1:0] busy_o,
  output logic                                      ev_valid_o,
  input  logic                                      ev_ready_i,
  output event_t                                    ev_data_o,
  output logic                                      ev_lost_o,
  output logic                                      init_done_o
);
  mdh_map_if map ();
  mdh_regbus_if bus ();
  mdh_stream_if #(.data_t(event_t)) ev ();

  assign map.req_valid       = req_valid_i;
  assign map.req_hwy         = req_hwy_i;
  assign map.req_slot        = req_slot_i;
  assign map.req_frame_start = req_frame_start_i;
  assign rsp_entry_o         = map.rsp_entry;
  assign bus.req             = sw_req_i;
  assign bus.we              = sw_we_i;
  assign bus.addr            = sw_addr_i;
  assign bus.wdata           = sw_wdata_i;
  assign sw_gnt_o            = bus.gnt;
  assign sw_rvalid_o         = bus.rvalid;
  assign sw_rdata_o          = bus.rdata;
  assign sw_err_o            = bus.err;
  assign ev_valid_o          = ev.valid;
  assign ev.ready            = ev_ready_i;
  assign ev_data_o           = ev.data;

  mdh_tsmap #(
    .Dir(1'b1)
  ) u_tsmap (
    .clk_i,
    .rst_ni,
    .eng(map),
    .sw (bus),
    .swap_req_i,
    .busy_o,
    .ev (ev),
    .ev_lost_o,
    .init_done_o
  );
endmodule
