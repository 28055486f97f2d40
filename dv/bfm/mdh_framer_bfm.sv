// mdh_framer_bfm.sv: TDM framer of one highway: own bit clock, frame pulse, receive line from a
// file, transmit line captured to a file; frame-pulse faults, clock stops and loopback on command.
`timescale 1ns / 1ps
module mdh_framer_bfm #(
  parameter int unsigned NumSlots = 128,
  parameter int unsigned HwyIndex = 0
) (
  output logic        hw_clk_o,
  output logic        hw_fp_o,
  output logic        hw_rxd_o,
  input  logic        hw_txd_i,
  output logic [31:0] frame_cnt_o  // n+1 once the bit-0 edge of frame n has passed
);
  import mdh_dv_pkg::*;

  localparam int unsigned BitsPerFrame = 8 * NumSlots;
  // 8,000 frames per second whatever the slot count: 8.192 MHz at 128 slots, 2.048 MHz at 32.
  localparam real NominalBitNs = 125000.0 / BitsPerFrame;

  typedef enum int {
    FpMissing,
    FpEarly,
    FpLate
  } fp_fault_e;

  // Set through the tasks before start(), read by the driving process.
  real ppm = 0.0;
  real phase_ns = 0.0;
  real bit_ns = NominalBitNs;
  bit loopback = 1'b0;
  bit started = 1'b0;
  fp_fault_e fp_fault[int unsigned];
  real clk_stop_ns[longint unsigned];  // by bit index since frame 0 bit 0
  byte unsigned rx_bytes[$];
  int tx_fd = 0;
  int fp_fd = 0;
  // Counters for the harness and the self-test.
  longint unsigned tx_bytes_captured = 0;
  int unsigned stim_frames = 0;  // whole or partial frames in the receive file
  bit loop_bits[BitsPerFrame];  // last frame's transmit bits, by position

  // Receive file: two hex digits per byte, any blanks, '#' comments.
  task automatic load_rx(input string path);
    int fd;
    int c;
    int digits;
    int value;
    bit comment;
    rx_bytes.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("WARNING framer %0d: no receive file %s, sending 0xFF", HwyIndex, path);
      return;
    end
    digits  = 0;
    value   = 0;
    comment = 1'b0;
    while (1) begin
      c = $fgetc(fd);
      if (c == -1) begin
        break;
      end
      if (c == "\n") begin
        comment = 1'b0;
      end else if (c == "#") begin
        comment = 1'b1;
      end
      if (!comment && is_hex_digit(8'(c))) begin
        value  = (value << 4) | ((c <= "9") ? c - "0" : ((c | 32) - "a" + 10));
        digits = digits + 1;
        if (digits == 2) begin
          rx_bytes.push_back(8'(value));
          digits = 0;
          value  = 0;
        end
      end else if (digits != 0) begin
        $fatal(1, "framer %0d: %s: odd hex digit count near byte %0d", HwyIndex, path,
               rx_bytes.size());
      end
    end
    $fclose(fd);
    stim_frames = (rx_bytes.size() + NumSlots - 1) / NumSlots;
  endtask

  // Pulse fault at a frame: missing (no pulse), early (one bit before bit 0), late (one bit after).
  function automatic void add_fp_fault(int unsigned frame, string kind);
    if (kind == "missing") fp_fault[frame] = FpMissing;
    else if (kind == "early") fp_fault[frame] = FpEarly;
    else if (kind == "late") fp_fault[frame] = FpLate;
    else $fatal(1, "framer %0d: unknown frame-pulse fault %s", HwyIndex, kind);
  endfunction

  // The clock stays high for us microseconds before bit bit_pos of frame (after the last bit of
  // frame-1 for bit_pos 0), then that bit follows. No bit is lost or added.
  function automatic void add_clk_stop(int unsigned frame, real us, int unsigned bit_pos = 0);
    clk_stop_ns[longint'(frame)*BitsPerFrame+bit_pos] = us * 1000.0;
  endfunction

  // Starts the clock. phase: time of the falling edge that raises frame 0's pulse.
  function automatic void start(real ppm_set, real phase_set, bit loopback_set, string tx_path,
                                string fp_path);
    ppm      = ppm_set;
    phase_ns = (phase_set > 0.0) ? phase_set : 0.0;
    bit_ns   = NominalBitNs / (1.0 + ppm_set * 1.0e-6);
    loopback = loopback_set;
    if (tx_path != "") begin
      tx_fd = $fopen(tx_path, "w");
      if (tx_fd == 0) $fatal(1, "framer %0d: cannot write %s", HwyIndex, tx_path);
    end
    if (fp_path != "") begin
      fp_fd = $fopen(fp_path, "w");
      if (fp_fd == 0) $fatal(1, "framer %0d: cannot write %s", HwyIndex, fp_path);
      $fdisplay(fp_fd, "# frame, time (ns) of the rising edge at bit 0 of slot 0; bit %0.6f ns",
                bit_ns);
    end
    started = 1'b1;
  endfunction

  function automatic logic fp_value(int unsigned frame, int unsigned pos);
    if (pos == 0) begin
      return !fp_fault.exists(frame);
    end
    if (pos == 1 && fp_fault.exists(frame)) begin
      return fp_fault[frame] == FpLate;
    end
    if (pos == BitsPerFrame - 1 && fp_fault.exists(frame + 1)) begin
      return fp_fault[frame+1] == FpEarly;
    end
    return 1'b0;
  endfunction

  function automatic logic rx_bit(int unsigned frame, int unsigned pos);
    longint unsigned idx;
    if (loopback) begin
      return loop_bits[pos];
    end
    idx = longint'(frame) * NumSlots + longint'(pos) / 8;
    return (idx < longint'(rx_bytes.size())) ? rx_bytes[idx][pos%8] : 1'b1;
  endfunction

  task automatic wait_until(real t);
    if (t > $realtime) begin
      /* verilator lint_off ZERODLY */
      #(t - $realtime);
      /* verilator lint_on ZERODLY */
    end
  endtask

  // The one driving process: edges are scheduled on absolute times, so rounding to the time
  // precision never accumulates into the frequency.
  initial begin : drive
    longint unsigned       k;  // bit index since frame 0 bit 0
    int unsigned           frame;
    int unsigned           pos;
    int unsigned           prev_pos;
    real                   t0;
    logic            [7:0] tx_byte;
    hw_clk_o    = 1'b0;
    hw_fp_o     = 1'b0;
    hw_rxd_o    = 1'b1;
    frame_cnt_o = '0;
    foreach (loop_bits[i]) loop_bits[i] = 1'b1;
    tx_byte = '0;
    wait (started);
    t0 = phase_ns;
    k  = 0;
    forever begin
      frame = int'(k / longint'(BitsPerFrame));
      pos   = int'(k % longint'(BitsPerFrame));
      if (clk_stop_ns.exists(k)) begin
        t0 = t0 + clk_stop_ns[k];
      end
      // Falling edge: sample the bit the block launched half a bit ago, then drive the next.
      wait_until(t0 + real'(k) * bit_ns);
      hw_clk_o = 1'b0;
      if (k > 0) begin
        prev_pos = (pos == 0) ? BitsPerFrame - 1 : pos - 1;
        tx_byte[prev_pos%8] = hw_txd_i;
        loop_bits[prev_pos] = hw_txd_i;
        if (prev_pos % 8 == 7) begin
          if (tx_fd != 0) $fdisplay(tx_fd, "%02x", tx_byte);
          tx_bytes_captured++;
        end
      end
      hw_fp_o  = fp_value(frame, pos);
      hw_rxd_o = rx_bit(frame, pos);
      // Rising edge: the block samples rxd and fp here.
      wait_until(t0 + (real'(k) + 0.5) * bit_ns);
      hw_clk_o = 1'b1;
      if (pos == 0) begin
        frame_cnt_o = frame + 1;
        if (fp_fd != 0) begin
          $fdisplay(fp_fd, "%0d %0.3f", frame, $realtime);
          $fflush(fp_fd);
        end
        if (tx_fd != 0) $fflush(tx_fd);
      end
      k++;
    end
  end

  final begin
    if (tx_fd != 0) $fclose(tx_fd);
    if (fp_fd != 0) $fclose(fp_fd);
  end

endmodule
