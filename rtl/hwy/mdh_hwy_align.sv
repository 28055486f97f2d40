// Frame-pulse check of one highway, bit-clock domain: flywheel bit counter and
// HUNT/CONFIRM/ALIGNED, one bad flag per frame judged at count 0 (doc/architecture.rst).
module mdh_hwy_align
  import mdh_pkg::*;
#(
  localparam int unsigned PosW = SlotW + 3
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            fp_i,            // frame pulse sampled with the current bit
  input  logic            force_hunt_i,
  input  logic            tx_busy_i,       // stale transmit bytes still in flight
  output logic [PosW-1:0] pos_o,           // frame position of the current bit
  output logic [PosW-1:0] pos_next_o,      // position of the bit sampled at the coming edge
  output logic            jump_o,          // the counter moves to a new phase
  output logic            aligned_o,       // ALIGNED for the current bit (a flop)
  output logic            aligned_next_o,  // ALIGNED from the coming edge on
  output logic            fp_err_o         // a bad frame or misplaced pulse judged now
);
  typedef enum logic [1:0] {
    StHunt    = 2'd0,
    StConfirm = 2'd1,
    StAligned = 2'd2
  } align_state_e;

  localparam int unsigned BadW = 2;
  localparam logic [BadW-1:0] BadLimit = BadW'(3);  // bad frames in a row that declare LOA

  align_state_e state_q, state_d;
  logic [PosW-1:0] cnt_q, cnt_d;
  logic [BadW-1:0] bad_q, bad_d;
  logic pulse_at0_q, pulse_at0_d;  // this frame had its pulse at count 0
  logic misplaced_q, misplaced_d;  // this frame had a pulse elsewhere
  logic aligned_q;
  logic at_zero, accept, frame_bad;

  assign at_zero = (cnt_q == '0);
  // A pulse restarts the counter in HUNT, and in CONFIRM when it is not where expected.
  assign accept = fp_i && !force_hunt_i && ((state_q == StHunt)
      || (state_q == StConfirm && !at_zero));
  assign pos_o = accept ? '0 : cnt_q;
  assign cnt_d = pos_o + PosW'(1);
  assign jump_o = accept && !at_zero;
  assign frame_bad = !pulse_at0_q || misplaced_q;

  always_comb begin
    state_d     = state_q;
    bad_d       = bad_q;
    pulse_at0_d = pulse_at0_q;
    misplaced_d = misplaced_q;
    fp_err_o    = 1'b0;
    if (force_hunt_i) begin
      state_d = StHunt;
      bad_d   = '0;
    end else begin
      case (state_q)
        // HUNT: the first pulse gives the candidate phase.
        StHunt: begin
          if (fp_i) begin
            state_d = StConfirm;
          end
        end
        // CONFIRM: the pulse must recur exactly one frame later.
        StConfirm: begin
          if (at_zero && fp_i) begin
            // Enter ALIGNED only when no byte of an old transmit phase is in flight.
            if (!tx_busy_i) begin
              state_d     = StAligned;
              bad_d       = '0;
              pulse_at0_d = 1'b1;
              misplaced_d = 1'b0;
            end
          end else if (at_zero) begin
            state_d  = StHunt;
            fp_err_o = 1'b1;
          end else if (fp_i) begin
            fp_err_o = 1'b1;  // pulse elsewhere: restarted above, stay in CONFIRM
          end
        end
        // ALIGNED: flywheel; misplaced pulses only mark the frame bad.
        StAligned: begin
          if (at_zero) begin
            pulse_at0_d = fp_i;
            misplaced_d = 1'b0;
            if (frame_bad) begin
              fp_err_o = 1'b1;
              bad_d    = bad_q + BadW'(1);
              if (bad_q + BadW'(1) == BadLimit) begin
                state_d = StHunt;
              end
            end else begin
              bad_d = '0;
            end
          end else if (fp_i) begin
            misplaced_d = 1'b1;
          end
        end
        default: state_d = StHunt;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StHunt;
      cnt_q       <= '0;
      bad_q       <= '0;
      pulse_at0_q <= 1'b0;
      misplaced_q <= 1'b0;
      aligned_q   <= 1'b0;
    end else begin
      state_q     <= state_d;
      cnt_q       <= cnt_d;
      bad_q       <= bad_d;
      pulse_at0_q <= pulse_at0_d;
      misplaced_q <= misplaced_d;
      aligned_q   <= (state_d == StAligned);
    end
  end

  assign pos_next_o     = cnt_d;
  assign aligned_o      = aligned_q;
  assign aligned_next_o = (state_d == StAligned);
endmodule
