// Core side of one highway's streams: passes the lane's receive words and transmit
// requests, and stands in for them at the nominal rate while the lane is down.
module mdh_hwy_fill
  import mdh_pkg::*;
#(
  parameter bit TxEnable = 1'b1  // 0: the lane issues no transmit requests, nor does this
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     tick_i,            // one timeslot of the nominal line rate
  input  logic     lane_up_i,
  input  logic     clk_loss_i,
  // From the lane's FIFOs.
  input  logic     lane_rx_valid_i,
  output logic     lane_rx_ready_o,
  input  rx_word_t lane_rx_data_i,
  input  logic     lane_req_valid_i,
  output logic     lane_req_ready_o,
  input  tx_req_t  lane_req_data_i,
  // To the engines.
  output logic     rx_valid_o,
  input  logic     rx_ready_i,
  output rx_word_t rx_data_o,
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output tx_req_t  req_data_o
);
  localparam int unsigned IdleW = 3;
  // Timeslots without a real request before a lane in CLK_LOSS gets fill requests again
  // (its clock came back and stopped once more); a running lane requests every timeslot.
  localparam logic [IdleW-1:0] IdleTicks = '1;

  logic down, step;
  logic [SlotW-1:0] slot_q;
  logic rx_inj_q, rx_inj_d, rx_pend_q, rx_pend_d, rx_drop, rx_real, rx_gen;
  logic tx_inj_q, tx_inj_d, tx_pend_q, tx_pend_d, tx_real, tx_gen;
  logic [IdleW-1:0] idle_q, idle_d;
  rx_word_t fill_word;
  tx_req_t  fill_req;

  assign down = !lane_up_i || clk_loss_i;
  // The slot counter moves only with no injected item waiting, so a waiting item holds.
  assign step = tick_i && !rx_pend_q && !tx_pend_q;

  ////// Receive //////
  // After a clock stop the lane may send one word of its old phase before force-hunt
  // reaches it; only a word sent while not ALIGNED (all ones) ends CLK_LOSS.
  assign rx_drop = lane_rx_valid_i && clk_loss_i && lane_rx_data_i.aligned;
  assign rx_real = lane_rx_valid_i && !rx_drop;
  // Injection ends at the first real word that passes; it waits behind an injected one.
  assign rx_inj_d = !rx_real && (down || rx_inj_q);
  assign rx_gen = step && rx_inj_q && !rx_real && (slot_q[1:0] == 2'd2);  // next slot ends a group
  assign rx_pend_d = rx_gen || (rx_pend_q && !rx_ready_i);

  assign fill_word = '{
          group: slot_q[SlotW-1:2],
          frame_start: (slot_q[SlotW-1:2] == '0),
          aligned: 1'b0,
          bytes: '1
      };

  assign rx_valid_o = rx_pend_q || rx_real;
  assign rx_data_o = rx_pend_q ? fill_word : lane_rx_data_i;
  assign lane_rx_ready_o = rx_drop || (rx_real && !rx_pend_q && rx_ready_i);

  ////// Transmit //////
  // A real request ends injection at once and replaces a fill request still waiting, so
  // the engine never sees both streams of one lane interleaved.
  assign tx_real = lane_req_valid_i;
  assign idle_d = tx_real ? '0 : (idle_q + IdleW'(tick_i && (idle_q != IdleTicks)));
  assign tx_inj_d = TxEnable && !tx_real && (tx_inj_q || (down && (idle_q == IdleTicks)));
  assign tx_gen = step && tx_inj_q && !tx_real;
  assign tx_pend_d = tx_gen || (tx_pend_q && !tx_real && !req_ready_i);

  assign fill_req = '{slot: slot_q, frame_start: (slot_q == '0), line_ok: 1'b0, fill: 1'b1};

  assign req_valid_o = tx_real || tx_pend_q;
  assign req_data_o = tx_real ? lane_req_data_i : fill_req;
  assign lane_req_ready_o = req_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      rx_inj_q  <= 1'b0;
      rx_pend_q <= 1'b0;
      tx_inj_q  <= 1'b0;
      tx_pend_q <= 1'b0;
      idle_q    <= IdleTicks;
    end else begin
      if (step) slot_q <= slot_q + SlotW'(1);
      rx_inj_q  <= rx_inj_d;
      rx_pend_q <= rx_pend_d;
      tx_inj_q  <= tx_inj_d;
      tx_pend_q <= tx_pend_d;
      idle_q    <= idle_d;
    end
  end
endmodule
