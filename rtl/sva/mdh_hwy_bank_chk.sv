// Checker bound to mdh_hwy_bank: event stream rules, every event sent, pending or
// reported lost (ev_* per type LOA, CLK_LOSS, TXF_UFL and highway), status pulses
// one cycle wide, the alignment-loss pulse at each fall of ALIGNED, CLK_LOSS exactly
// after ClkLossCycles of a lane up without words; per highway, the streams to the
// engines hold, fill and real requests never mix, and bytes go out for real
// requests only.
module mdh_hwy_bank_chk
  import mdh_pkg::*;
#(
  localparam int unsigned H = mdh_cfg_pkg::NumHighways
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    ev_valid_i,
  input logic                    ev_ready_i,
  input event_t                  ev_data_i,
  input logic     [  2:0][H-1:0] ev_new_i,
  input logic     [  2:0][H-1:0] ev_pend_i,
  input logic     [  2:0][H-1:0] ev_take_i,
  input logic     [  2:0][H-1:0] ev_lost_i,
  input logic     [H-1:0]        fp_err_i,
  input logic     [H-1:0]        txf_ufl_i,
  input logic     [H-1:0]        aligned_i,
  input logic     [H-1:0]        align_loss_i,
  input logic                    tick_i,
  input logic     [H-1:0]        lane_up_i,
  input logic     [H-1:0]        clk_loss_i,
  input logic     [H-1:0]        lane_rx_valid_i,
  input logic     [H-1:0]        lane_req_valid_i,
  input logic     [H-1:0]        rx_valid_i,
  input logic     [H-1:0]        rx_ready_i,
  input rx_word_t [H-1:0]        rx_data_i,
  input logic     [H-1:0]        req_valid_i,
  input logic     [H-1:0]        req_ready_i,
  input tx_req_t  [H-1:0]        req_data_i,
  input logic     [H-1:0]        byte_valid_i
);
  // Core cycles per timeslot at the nominal rate, rounded up.
  localparam int unsigned SlotCycles = (FrameCycles + mdh_cfg_pkg::NumSlots - 1)
      / mdh_cfg_pkg::NumSlots;
  localparam int unsigned GapCycles = 2 * SlotCycles;
  localparam int unsigned GapW = $clog2(GapCycles + 1);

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
  // An event is sent, kept pending or reported to EQ_LOST: never gone unseen.
  for (genvar t = 0; t < 3; t++) begin : gen_ev_type
    for (genvar h = 0; h < H; h++) begin : gen_ev_hwy
      a_ev_counted :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> 2'(ev_pend_i[t][h]) == $past(
          2'(ev_pend_i[t][h]) + 2'(ev_new_i[t][h]) - 2'(ev_take_i[t][h]) - 2'(ev_lost_i[t][h])
      ))
      else $error("highway %0d event type %0d dropped without being counted", h, t);
    end
  end

  for (genvar h = 0; h < H; h++) begin : gen_pulse
    a_fp_err_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fp_err_i[h] |=> !fp_err_i[h])
    else $error("fp_err pulse longer than one cycle");
    a_ufl_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) txf_ufl_i[h] |=> !txf_ufl_i[h])
    else $error("txf_ufl pulse longer than one cycle");
    // IRQ_STATUS.LOA hangs on this pulse, not on the LOA event that may collapse.
    a_align_loss_fell :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        align_loss_i[h] |-> aligned_i[h] ##1 !aligned_i[h])
    else $error("hwy %0d: alignment-loss pulse without ALIGNED falling", h);
    a_align_fell_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        aligned_i[h]
    ) |-> $past(
        align_loss_i[h]
    ))
    else $error("hwy %0d: ALIGNED fell without the alignment-loss pulse", h);
  end

  ////// CLK_LOSS watchdog: armed from lane_up, each lane word restarts it //////
  localparam int unsigned QuietW = $clog2(mdh_cfg_pkg::ClkLossCycles + 1);
  localparam logic [QuietW-1:0] QuietMax = QuietW'(mdh_cfg_pkg::ClkLossCycles);
  logic [H-1:0][QuietW-1:0] quiet_q;  // cycles of a lane up without a word, saturating

  for (genvar h = 0; h < H; h++) begin : gen_wd
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !lane_up_i[h] || lane_rx_valid_i[h]) begin
        quiet_q[h] <= '0;
      end else if (quiet_q[h] != QuietMax) begin
        quiet_q[h] <= quiet_q[h] + QuietW'(1);
      end
    end

    a_clk_loss_due :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (quiet_q[h] == QuietMax) |-> clk_loss_i[h])
    else $error("hwy %0d: lane up without a word for ClkLossCycles and no CLK_LOSS", h);
    a_clk_loss_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        clk_loss_i[h]
    ) |-> quiet_q[h] == QuietMax)
    else $error("hwy %0d: CLK_LOSS raised before ClkLossCycles without a word", h);
    a_clk_loss_lane_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_up_i[h] |-> !clk_loss_i[h])
    else $error("hwy %0d: CLK_LOSS on a lane that never came up", h);
  end

  a_tick_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i |=> !tick_i)
  else $error("timeslot ticks in consecutive cycles");

  ////// Streams of each highway to the engines //////
  logic [H-1:0][GapW-1:0] since_real_q;  // cycles since the lane offered a request, saturating
  logic [H-1:0] real_seen_q;  // a real request was taken since reset
  logic [H-1:0][2:0] owed_q;  // real requests taken minus bytes pushed
  logic [H-1:0] fill_take, real_take;

  for (genvar h = 0; h < H; h++) begin : gen_stream
    assign fill_take[h] = req_valid_i[h] && req_ready_i[h] && req_data_i[h].fill;
    assign real_take[h] = req_valid_i[h] && req_ready_i[h] && !req_data_i[h].fill;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        since_real_q[h] <= GapW'(GapCycles);
        real_seen_q[h]  <= 1'b0;
        owed_q[h]       <= '0;
      end else begin
        if (lane_req_valid_i[h]) begin
          since_real_q[h] <= '0;
        end else if (since_real_q[h] != GapW'(GapCycles)) begin
          since_real_q[h] <= since_real_q[h] + GapW'(1);
        end
        if (real_take[h]) real_seen_q[h] <= 1'b1;
        owed_q[h] <= owed_q[h] + 3'(real_take[h]) - 3'(byte_valid_i[h]);
      end
    end

    a_rx_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[h] && !rx_ready_i[h] |=> rx_valid_i[h] && $stable(
        rx_data_i[h]
    ))
    else $error("hwy %0d: receive word to the engine not held while stalled", h);
    // A fill request waiting may only be replaced by a real one.
    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[h] && !req_ready_i[h] |=> req_valid_i[h] && ($stable(
        req_data_i[h]
    ) || ($past(
        req_data_i[h].fill
    ) && !req_data_i[h].fill)))
    else $error("hwy %0d: transmit request to the engine not held while stalled", h);
    a_one_req_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[h] && req_data_i[h].fill |-> !lane_req_valid_i[h])
    else $error("hwy %0d: a fill request offered while the lane has a request", h);
    a_fill_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_take[h] |-> since_real_q[h] == GapW'(GapCycles))
    else $error("hwy %0d: a fill request within two timeslots of a real one", h);
    a_fill_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_take[h] |-> !lane_up_i[h] || clk_loss_i[h] || !real_seen_q[h])
    else $error("hwy %0d: a fill request while the lane is up", h);
    a_fill_no_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[h] && req_data_i[h].fill |-> !req_data_i[h].line_ok)
    else $error("hwy %0d: a fill request with line_ok", h);
    a_byte_real :
    assert property (@(posedge clk_i) disable iff (!rst_ni) byte_valid_i[h] |-> owed_q[h] != '0)
    else $error("hwy %0d: a byte pushed with no real request owed", h);
    a_rx_loss_unaligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[h] && clk_loss_i[h] |-> !rx_data_i[h].aligned)
    else $error("hwy %0d: an aligned word passed during CLK_LOSS", h);
    a_lane_quiet_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lane_up_i[h] |-> !lane_rx_valid_i[h] && !lane_req_valid_i[h])
    else $error("hwy %0d: lane FIFO output while the lane is down", h);
  end
endmodule
