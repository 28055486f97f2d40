// Framer model of one highway: bit clock (own period and phase, can stop), frame pulse
// with the faults of tb_hwy_pkg, receive data, and a checker of the transmit line.
module tb_hwy_framer
  import tb_hwy_pkg::*;
#(
  parameter int  Hwy       = 0,
  parameter real PeriodNs  = 122.0,
  parameter int  IdleBits  = 100,    // bits before frame 0: the phase against the block
  parameter bit  StopClock = 1'b0,
  parameter bit  AllOnes   = 1'b0    // the block's transmit side is off
) (
  output logic hw_clk_o,
  output logic hw_fp_o,
  output logic hw_rxd_o,
  input logic hw_txd_i,
  input logic aligned_i,  // the block's ALIGNED level (core clock), sampled mid-frame
  output logic rx_dont_care_o,  // receive words carry an old phase: not checked
  output logic done_o
);
  int frame, cur, errors, data_bytes, ones_bytes;
  logic [7:0] tx_sr, rx_cur;
  logic stop_req;
  realtime frame_t0;

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("%0t ERROR hwy %0d frame %0d: %s", $time, Hwy, frame, msg);
  endtask

  // The frame pulse of position p in frame f, with the scheduled faults.
  function automatic logic pulse(int f, int p);
    if (f < 0) return 1'b0;
    if (f == FrMissing || (f >= FrLoa && f < FrLoa + 3) || f == FrConfirmMiss) return 1'b0;
    if (f == FrLate) return p == 1;
    if (f == FrEarly - 1 && p == FrameBits - 1) return 1'b1;
    if (f == FrEarly) return 1'b0;
    return p == 0;
  endfunction

  // Class of the transmit bytes of the current frame; the CTRL.ENABLE window overrides.
  function automatic tx_class_e frame_class();
    realtime t1;
    t1 = frame_t0 + FrameBits * PeriodNs;
    if (AllOnes) return TxOnes;
    if (frame_t0 > EnableOffNs + 2000.0 && t1 < EnableOnNs) return TxOnes;
    if (t1 > EnableOffNs && frame_t0 < EnableOnNs + 2000.0) return TxLoose;
    return tx_class(Hwy, frame);
  endfunction

  initial begin
    hw_clk_o = 1'b0;
    stop_req = 1'b0;
    #(PeriodNs * (1.0 + 0.1 * Hwy + 0.001 * $urandom_range(0, 1000)));  // phase per seed
    forever begin
      #(PeriodNs / 2.0);
      if (stop_req) begin
        #(StopNs);
        stop_req = 1'b0;
      end
      hw_clk_o = 1'b1;
      #(PeriodNs / 2.0);
      hw_clk_o = 1'b0;
    end
  end

  initial begin
    frame = -1;
    cur = FrameBits - 1 - IdleBits - $urandom_range(0, 7);
    errors = 0;
    data_bytes = 0;
    ones_bytes = 0;
    hw_fp_o = 1'b0;
    hw_rxd_o = 1'b1;
    rx_dont_care_o = 1'b0;
    done_o = 1'b0;
    frame_t0 = 0;
    tx_sr = '1;
    rx_cur = '1;
  end

  // The line changes on the falling edge; the block samples and launches on the rising one.
  always @(negedge hw_clk_o) begin
    int next;
    tx_class_e cls;
    // Transmit bit launched at the last rising edge, at position cur.
    tx_sr[cur%8] = hw_txd_i;
    if (frame >= 0 && cur % 8 == 7) begin
      cls = frame_class();
      if (cls == TxData && tx_sr != tx_byte(Hwy, cur / 8))
        fail($sformatf("slot %0d sent %h, expected %h", cur / 8, tx_sr, tx_byte(Hwy, cur / 8)));
      if (cls == TxOnes && tx_sr != 8'hFF)
        fail($sformatf("slot %0d sent %h, expected all ones", cur / 8, tx_sr));
      if (cls == TxLoose && tx_sr != 8'hFF && tx_sr != tx_byte(Hwy, cur / 8))
        fail($sformatf(
             "slot %0d sent %h, expected %h or all ones", cur / 8, tx_sr, tx_byte(Hwy, cur / 8)));
      if (cls == TxData) data_bytes++;
      if (cls == TxOnes) ones_bytes++;
    end
    if (frame >= 0 && cur == FrameBits / 4 && aligned_i !== aligned_at(Hwy, frame))
      fail($sformatf("ALIGNED is %b at a quarter of the frame", aligned_i));
    if (StopClock && frame == FrStop && cur == FrameBits / 2) stop_req = 1'b1;

    // Next position; the frame before FrSlip is cut short.
    next = cur + 1;
    if (frame == FrSlip - 1 && next == FrameBits - SlipBits) begin
      next = FrameBits;
      rx_dont_care_o = 1'b1;
    end
    if (next == FrameBits) begin
      next = 0;
      frame++;
      frame_t0 = $realtime;
      if (frame == FrSlip + 3) rx_dont_care_o = 1'b0;
      if (frame == FrEnd) done_o = 1'b1;
    end
    cur = next;
    if (cur % 8 == 0) rx_cur = (frame < 0) ? 8'hFF : rx_byte(8'(frame), Hwy, cur / 8);
    hw_rxd_o = rx_cur[cur%8];
    hw_fp_o  = pulse(frame, cur);
  end
endmodule
