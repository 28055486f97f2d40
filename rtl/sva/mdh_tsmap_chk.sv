// Checker bound to mdh_tsmap: after the sweep every RAM write goes to a shadow
// copy, refused writes never reach the RAM, swaps only when pending, events held
// and each one sent, pending or reported lost.
module mdh_tsmap_chk
  import mdh_pkg::*;
#(
  localparam int unsigned H = mdh_cfg_pkg::NumHighways
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  sweep_i,
  input logic                  ram_req_i,
  input logic                  ram_we_i,
  input logic   [MapAddrW-1:0] ram_addr_i,
  input logic   [       H-1:0] active_bank_i,
  input logic   [       H-1:0] swap_pend_i,
  input logic   [       H-1:0] busy_i,
  input logic                  flip_i,
  input logic   [    HwyW-1:0] eng_hwy_i,
  input logic                  sw_ram_i,
  input logic                  sw_we_i,
  input logic                  sw_active_i,
  input logic   [    HwyW-1:0] sw_hwy_i,
  input logic   [         2:0] buf_cnt_i,
  input logic                  ev_valid_i,
  input logic                  ev_ready_i,
  input event_t                ev_data_i,
  input logic   [       H-1:0] ev_new_i,
  input logic   [       H-1:0] ev_pend_i,
  input logic   [       H-1:0] ev_take_i,
  input logic                  ev_lost_i
);
  logic wr_bank;
  logic [HwyW-1:0] wr_hwy;

  assign wr_bank = ram_addr_i[MapAddrW-1];
  assign wr_hwy  = ram_addr_i[MapAddrW-2-:HwyW];

  a_write_shadow_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_i && ram_we_i && !sweep_i && !$past(
      sweep_i
  ) |-> (wr_bank != active_bank_i[wr_hwy]))
  else $error("map RAM write to an active copy");
  a_sw_write_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_ram_i && sw_we_i |-> !sw_active_i && !busy_i[sw_hwy_i])
  else $error("software map write accepted while busy or to the active copy");
  a_flip_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_i |-> swap_pend_i[eng_hwy_i])
  else $error("bank flipped without a pending swap");
  a_busy_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (swap_pend_i & ~busy_i) == '0)
  else $error("swap pending but not busy");
  a_buf_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_cnt_i <= 3'd4)
  else $error("copy buffer overflow");
  a_ev_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i && !ev_ready_i |=> ev_valid_i && $stable(
      ev_data_i
  ))
  else $error("map event not held while stalled");
  a_ev_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid_i |-> (ev_data_i.ev_type == EvMapSwapped) && (ev_data_i.chan < RegChanW'(H))
      && !ev_data_i.fenced)
  else $error("malformed map event");
  // A swap's event is sent, kept pending or reported to EQ_LOST: never gone unseen
  // (at most one swap completes per cycle).
  a_ev_one_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ev_new_i))
  else $error("two map swaps completed in one cycle");
  for (genvar h = 0; h < H; h++) begin : gen_ev_hwy
    a_ev_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> 2'(ev_pend_i[h]) == $past(
        2'(ev_pend_i[h]) + 2'(ev_new_i[h]) - 2'(ev_take_i[h]) - 2'(ev_lost_i && ev_new_i[h])
    ))
    else $error("map event of highway %0d dropped without being counted", h);
  end
endmodule
