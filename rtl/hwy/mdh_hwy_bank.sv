// Highway interface: one mdh_hwy_lane per highway, and in the core clock the
// CLK_LOSS watchdogs, the streams of lanes that are down (mdh_hwy_fill), status
// levels and pulses, and the highway events (an event that finds its flag still
// pending is dropped and reported to the event unit's count).
module mdh_hwy_bank
  import mdh_pkg::*;
#(
  parameter bit TxEnable = 1'b1  // 0: all ones on every line, no transmit requests
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              rst_async_ni,
  input  logic                                              enable_i,
  input  logic             [  mdh_cfg_pkg::NumHighways-1:0] hw_clk_i,
  input  logic             [  mdh_cfg_pkg::NumHighways-1:0] hw_fp_i,
  input  logic             [  mdh_cfg_pkg::NumHighways-1:0] hw_rxd_i,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] hw_txd_o,
         mdh_hwy_rx_if.hwy                                  rx,
         mdh_hwy_tx_if.hwy                                  tx,
         mdh_stream_if.src                                  ev,
  output logic             [3*mdh_cfg_pkg::NumHighways-1:0] ev_lost_o,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] aligned_o,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] clk_ok_o,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] fp_err_o,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] txf_ufl_o,
  output logic             [  mdh_cfg_pkg::NumHighways-1:0] align_loss_o   // pulse: ALIGNED fell
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned WdW = $clog2(mdh_cfg_pkg::ClkLossCycles);
  localparam logic [WdW-1:0] WdLast = WdW'(mdh_cfg_pkg::ClkLossCycles - 1);
  localparam int unsigned RateW = $clog2(FrameCycles);
  localparam logic [RateW-1:0] RateSlots = RateW'(mdh_cfg_pkg::NumSlots);
  localparam logic [RateW-1:0] RateWrap = RateW'(FrameCycles - mdh_cfg_pkg::NumSlots);

  logic [H-1:0] lane_aligned, clk_loss_q, aligned_q, lane_up;
  logic [H-1:0] lane_rx_valid, lane_rx_ready, lane_req_valid, lane_req_ready;
  rx_word_t [H-1:0] lane_rx_data;
  tx_req_t [H-1:0] lane_req_data;

  ////// Nominal timeslot rate: NumSlots ticks per FrameCycles core cycles //////
  logic [RateW-1:0] rate_q;
  logic slot_tick;

  assign slot_tick = (rate_q >= RateWrap);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rate_q <= '0;
    end else if (slot_tick) begin
      rate_q <= rate_q - RateWrap;
    end else begin
      rate_q <= rate_q + RateSlots;
    end
  end

  ////// Lanes, and their streams while down //////
  for (genvar h = 0; h < H; h++) begin : gen_lane
    mdh_hwy_lane #(
      .TxEnable(TxEnable)
    ) u_lane (
      .clk_i,
      .rst_ni,
      .enable_i,
      .force_hunt_i(clk_loss_q[h]),
      .rx_valid_o  (lane_rx_valid[h]),
      .rx_ready_i  (lane_rx_ready[h]),
      .rx_data_o   (lane_rx_data[h]),
      .req_valid_o (lane_req_valid[h]),
      .req_ready_i (lane_req_ready[h]),
      .req_data_o  (lane_req_data[h]),
      .byte_valid_i(tx.byte_valid[h]),
      .byte_ready_o(tx.byte_ready[h]),
      .byte_data_i (tx.byte_data[h]),
      .aligned_o   (lane_aligned[h]),
      .fp_err_o    (fp_err_o[h]),
      .txf_ufl_o   (txf_ufl_o[h]),
      .lane_up_o   (lane_up[h]),
      .rst_async_ni,
      .hw_clk_i    (hw_clk_i[h]),
      .hw_fp_i     (hw_fp_i[h]),
      .hw_rxd_i    (hw_rxd_i[h]),
      .hw_txd_o    (hw_txd_o[h])
    );

    mdh_hwy_fill #(
      .TxEnable(TxEnable)
    ) u_fill (
      .clk_i,
      .rst_ni,
      .tick_i          (slot_tick),
      .lane_up_i       (lane_up[h]),
      .clk_loss_i      (clk_loss_q[h]),
      .lane_rx_valid_i (lane_rx_valid[h]),
      .lane_rx_ready_o (lane_rx_ready[h]),
      .lane_rx_data_i  (lane_rx_data[h]),
      .lane_req_valid_i(lane_req_valid[h]),
      .lane_req_ready_o(lane_req_ready[h]),
      .lane_req_data_i (lane_req_data[h]),
      .rx_valid_o      (rx.valid[h]),
      .rx_ready_i      (rx.ready[h]),
      .rx_data_o       (rx.data[h]),
      .req_valid_o     (tx.req_valid[h]),
      .req_ready_i     (tx.req_ready[h]),
      .req_data_o      (tx.req_data[h])
    );
  end

  ////// CLK_LOSS watchdogs //////
  // A stopped bit clock delivers no words; CLK_LOSS forces HUNT and ends only with
  // a word sent while not ALIGNED, so the lane has seen the force-hunt by then.
  // The watchdog is armed when the lane comes up (its bit clock has run): a clock
  // that never starts leaves the lane down, one that runs a few edges and stops
  // raises CLK_LOSS, and a late framer's first word comes within two word times
  // of lane_up, well inside ClkLossCycles. It sees the lane's own words only,
  // never the injected ones. CLK_OK needs a word since reset.
  logic [H-1:0][WdW-1:0] wd_q;
  logic [H-1:0] loss_set, loss_clr, aligned_d, seen_q;

  for (genvar h = 0; h < H; h++) begin : gen_wd
    assign loss_set[h] = lane_up[h] && !clk_loss_q[h] && !lane_rx_valid[h] && (wd_q[h] == WdLast);
    assign loss_clr[h] = clk_loss_q[h] && lane_rx_valid[h] && !lane_rx_data[h].aligned;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wd_q[h]       <= '0;
        clk_loss_q[h] <= 1'b0;
        seen_q[h]     <= 1'b0;
      end else begin
        if (lane_rx_valid[h]) seen_q[h] <= 1'b1;
        if (lane_rx_valid[h] || !lane_up[h]) begin
          wd_q[h] <= '0;
        end else if (wd_q[h] != WdLast) begin
          wd_q[h] <= wd_q[h] + WdW'(1);
        end
        if (loss_set[h]) begin
          clk_loss_q[h] <= 1'b1;
        end else if (loss_clr[h]) begin
          clk_loss_q[h] <= 1'b0;
        end
      end
    end
  end

  // A highway without a clock is not aligned, although its lane cannot say so.
  assign aligned_d = lane_aligned & ~clk_loss_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aligned_q <= '0;
    end else begin
      aligned_q <= aligned_d;
    end
  end

  // CLK_LOSS on a highway not ALIGNED (HUNT, CONFIRM, never aligned) is no loss of
  // alignment: no LOA event, no IRQ_STATUS.LOA.
  assign aligned_o    = aligned_q;
  assign clk_ok_o     = seen_q & ~clk_loss_q;
  // To IRQ_STATUS.LOA directly, since the loss's event may be collapsed in its flag.
  assign align_loss_o = aligned_q & ~aligned_d;

  ////// Events: one pending flag per highway and type, drained one per cycle //////
  logic [H-1:0] loa_new, clk_new, ufl_new;
  logic [H-1:0] loa_pend_q, loa_info_q, clk_pend_q, clk_info_q, ufl_pend_q;
  logic [H-1:0] loa_take, clk_take, ufl_take, any_pend;
  logic [HwyW-1:0] sel;
  logic sel_valid, ev_load;
  logic ev_valid_q;
  event_t ev_q, ev_d;

  assign loa_new  = aligned_d ^ aligned_q;
  assign clk_new  = loss_set | loss_clr;
  assign ufl_new  = txf_ufl_o;
  assign any_pend = loa_pend_q | clk_pend_q | ufl_pend_q;
  assign ev_load  = sel_valid && (!ev_valid_q || ev.ready);

  // Round robin over highways with an event pending.
  mdh_rr_arb #(
    .N(H)
  ) u_ev_arb (
    .clk_i,
    .rst_ni,
    .req_i      (any_pend),
    .advance_i  (ev_load),
    .gnt_valid_o(sel_valid),
    .gnt_idx_o  (sel)
  );

  // Within a highway: LOA, then CLK_LOSS, then TXF_UFL.
  always_comb begin
    loa_take = '0;
    clk_take = '0;
    ufl_take = '0;
    ev_d = '{
        ev_type: EvTxfUfl,
        dir: 1'b0,
        chan: RegChanW'(sel),
        info: '0,
        fenced: 1'b0,
        fence_tag: '0
    };
    if (loa_pend_q[sel]) begin
      loa_take[sel] = ev_load;
      ev_d.ev_type  = EvLoa;
      ev_d.info[0]  = loa_info_q[sel];
    end else if (clk_pend_q[sel]) begin
      clk_take[sel] = ev_load;
      ev_d.ev_type  = EvClkLoss;
      ev_d.info[0]  = clk_info_q[sel];
    end else begin
      ufl_take[sel] = ev_load;
    end
  end

  // A new event on a flag still pending is dropped (the flag keeps the newest state)
  // and counted in EQ_LOST: holding it would need a queue per highway. A loss of
  // alignment collapsed so still sets IRQ_STATUS.LOA (align_loss_o). One bit per
  // highway: LOA, then CLK_LOSS, then TXF_UFL.
  assign ev_lost_o = {
    ufl_new & ufl_pend_q & ~ufl_take,
    clk_new & clk_pend_q & ~clk_take,
    loa_new & loa_pend_q & ~loa_take
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loa_pend_q <= '0;
      loa_info_q <= '0;
      clk_pend_q <= '0;
      clk_info_q <= '0;
      ufl_pend_q <= '0;
      ev_valid_q <= 1'b0;
    end else begin
      loa_pend_q <= (loa_pend_q & ~loa_take) | loa_new;
      loa_info_q <= (loa_info_q & ~loa_new) | (~aligned_d & loa_new);  // 1 declared
      clk_pend_q <= (clk_pend_q & ~clk_take) | clk_new;
      clk_info_q <= (clk_info_q & ~clk_new) | loss_set;  // 1 lost
      ufl_pend_q <= (ufl_pend_q & ~ufl_take) | ufl_new;
      if (ev_load) begin
        ev_valid_q <= 1'b1;
      end else if (ev.ready) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_load) begin
      ev_q <= ev_d;
    end
  end

  assign ev.valid = ev_valid_q;
  assign ev.data  = ev_q;
endmodule
