// Receive stage R4b: pushes entered bits through the 7-bit hold-back, commits
// the bits it pushes out (at most 8 per byte), applies flags, aborts and tokens
// to the line state (group L). Only the first event of a byte can end a frame
// with committed bits; later events in the byte end empty frames.
module mdh_rx_hold
  import mdh_pkg::*;
(
  input  logic          tok_i,       // command token, not a byte
  input  cmd_op_e       tok_op_i,
  input  logic    [7:0] bits_i,
  input  logic    [3:0] n_i,
  input  logic    [7:0] enter_i,
  input  logic    [7:0] flag_i,
  input  logic    [7:0] abort_i,
  input  rx_l_t         l_i,
  output rx_l_t         l_o,
  output logic    [7:0] commit_o,    // committed bits, bit 0 first
  output logic    [3:0] commit_n_o,
  output logic          was_open_o,  // the byte started in an open frame
  output logic          ev_flag_o,   // first event of the byte is a flag (or none: both 0)
  output logic          ev_abort_o,  // first event is an abort (line or token)
  output logic          any_ev_o     // any flag or abort in the byte (frame state restarts)
);
  always_comb begin
    rx_l_t l;
    logic [3:0] m;
    logic first_done;
    l = l_i;
    m = '0;
    commit_o = '0;
    first_done = 1'b0;
    ev_flag_o = 1'b0;
    ev_abort_o = 1'b0;
    any_ev_o = 1'b0;
    was_open_o = (l_i.state == RxOpen);
    if (tok_i) begin
      case (tok_op_i)
        CmdReset: l = '{state: RxStopped, hold: '0, hold_n: '0, stop_req: 1'b0};
        CmdStart: begin
          if (l.state == RxStopped) l = '{state: RxHunt, hold: '0, hold_n: '0, stop_req: 1'b0};
        end
        CmdStop: begin
          if (l.state == RxOpen) l.stop_req = 1'b1;
          else l = '{state: RxStopped, hold: '0, hold_n: '0, stop_req: 1'b0};
        end
        CmdAbort: begin
          ev_abort_o = (l.state == RxOpen);
          any_ev_o = ev_abort_o;
          l = '{state: RxStopped, hold: '0, hold_n: '0, stop_req: 1'b0};
        end
        default:  ;
      endcase
    end else if (l.state != RxStopped) begin
      for (int i = 0; i < 8; i++) begin
        if (i < int'(n_i) && l.state != RxStopped) begin
          if (enter_i[i]) begin
            // A full hold-back pushes its oldest bit out: that bit is frame data.
            if (l.hold_n == 3'd7) begin
              if (l.state == RxOpen) begin
                commit_o[m[2:0]] = l.hold[6];
                m = m + 4'd1;
              end
            end else begin
              l.hold_n = l.hold_n + 3'd1;
            end
            l.hold = {l.hold[5:0], bits_i[i]};
          end
          if (flag_i[i] || abort_i[i]) begin
            if (!first_done) begin
              first_done = 1'b1;
              ev_flag_o  = flag_i[i];
              ev_abort_o = abort_i[i];
            end
            any_ev_o = 1'b1;
            l.hold_n = '0;
            if (l.stop_req && l.state == RxOpen) begin
              // A stop takes effect at the end of the frame in flight.
              l = '{state: RxStopped, hold: '0, hold_n: '0, stop_req: 1'b0};
            end else begin
              l.state = flag_i[i] ? RxOpen : RxHunt;
            end
          end
        end
      end
    end
    commit_n_o = m;
    l_o = l;
  end
endmodule
