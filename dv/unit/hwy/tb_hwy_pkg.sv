// Line data and fault schedule shared by the highway unit testbench and its framer model.
package tb_hwy_pkg;
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned S = mdh_cfg_pkg::NumSlots;
  localparam int unsigned FrameBits = 8 * S;
  localparam real BitNs = 125000.0 / real'(FrameBits);  // 125 us frames in both configurations

  // Schedule in framer frame numbers (doc/architecture.rst, Frame-pulse check).
  localparam int FrMissing = 9;  // no pulse
  localparam int FrLate = 11;  // pulse one bit late
  localparam int FrEarly = 14;  // pulse one bit early (last bit of the frame before)
  localparam int FrLoa = 16;  // three frames without a pulse
  localparam int FrSlip = 24;  // frame FrSlip-1 ends SlipBits early: a new phase
  localparam int FrConfirmMiss = FrSlip + 4;  // no pulse in CONFIRM after the slip: HUNT again
  localparam int SlipBits = 13;
  localparam int FrStop = 33;  // odd highways: bit clock stopped in the middle of the frame
  localparam int FrEnd = 38;
  localparam real StopNs = (S == 128) ? 40000.0 : 150000.0;  // beyond ClkLossCycles + a word
  localparam real EnableOffNs = 620000.0;  // CTRL.ENABLE = 0 in this window
  localparam real EnableOnNs = 920000.0;
  localparam real ResponderOnNs = 30000.0;  // transmit responder silent before: one TXF_UFL
  localparam int FpErrTotal = 11;  // 1 + 1 + 2 single faults, 3 at LOA, 3 + 1 after the slip

  // Receive byte of slot s in frame f: slot 0 carries the frame number.
  function automatic logic [7:0] rx_byte(logic [7:0] f, int h, int s);
    return (s == 0) ? f : 8'(int'(f) * 7 + s * 13 + h * 5 + 1);
  endfunction

  // Transmit byte the responder returns for slot s: never 0xFF, neighbours differ.
  function automatic logic [7:0] tx_byte(int h, int s);
    return 8'(((s * 3 + h * 11) % 250) + 1);
  endfunction

  // ALIGNED expected at a quarter of frame f.
  function automatic logic aligned_at(int h, int f);
    if (f <= 0) return 1'b0;
    if (f >= FrLoa + 3 && f <= FrLoa + 4) return 1'b0;
    if (f >= FrSlip + 2 && f <= FrConfirmMiss + 1) return 1'b0;
    if (h % 2 == 1 && f == FrStop + 1) return 1'b0;
    return 1'b1;
  endfunction

  typedef enum {
    TxData,   // every slot carries the responder's byte
    TxOnes,   // every slot 0xFF
    TxLoose,  // each slot one of the two
    TxAny     // not checked (old phase after a slip)
  } tx_class_e;

  function automatic tx_class_e tx_class(int h, int f);
    if (f <= 0) return TxOnes;
    if (f == 1 || f == FrLoa + 3 || f == FrLoa + 5 || f == FrConfirmMiss + 2) return TxLoose;
    if (f == FrLoa + 4 || (f >= FrSlip + 3 && f <= FrConfirmMiss + 1)) return TxOnes;
    if (f >= FrSlip && f <= FrSlip + 2) return TxAny;
    if (h % 2 == 1 && (f == FrStop || f == FrStop + 2)) return TxLoose;
    if (h % 2 == 1 && f == FrStop + 1) return TxOnes;
    return TxData;
  endfunction
endpackage
