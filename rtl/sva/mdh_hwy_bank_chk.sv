// Checker bound to mdh_hwy_bank: event stream rules, no event dropped, status
// pulses one cycle wide.
module mdh_hwy_bank_chk
  import mdh_pkg::*;
#(
  localparam int unsigned H = mdh_cfg_pkg::NumHighways
) (
  input logic           clk_i,
  input logic           rst_ni,
  input logic           ev_valid_i,
  input logic           ev_ready_i,
  input event_t         ev_data_i,
  input logic           ev_drop_i,
  input logic   [H-1:0] fp_err_i,
  input logic   [H-1:0] txf_ufl_i
);
  a_ev_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i && !ev_ready_i |=> ev_valid_i && $stable(
      ev_data_i
  ))
  else $error("highway event not held while stalled");
  a_ev_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i |-> (ev_data_i.chan < RegChanW'(H)) && !ev_data_i.fenced && !ev_data_i.dir
      && (ev_data_i.ev_type inside {EvLoa, EvClkLoss, EvTxfUfl}))
  else $error("malformed highway event");
  a_no_ev_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ev_drop_i)
  else $error("highway event dropped");

  for (genvar h = 0; h < H; h++) begin : gen_pulse
    a_fp_err_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fp_err_i[h] |=> !fp_err_i[h])
    else $error("fp_err pulse longer than one cycle");
    a_ufl_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) txf_ufl_i[h] |=> !txf_ufl_i[h])
    else $error("txf_ufl pulse longer than one cycle");
  end
endmodule
