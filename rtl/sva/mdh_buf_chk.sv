// Checker bound to mdh_buf_svc: a channel is in the request FIFO at most once,
// the FIFO head holds while not popped, a held push waits. Simulation only.
module mdh_buf_chk
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             push,
  input logic [ChanW-1:0] push_chan,
  input logic             pop_valid,
  input logic             pop_ready,
  input logic [ChanW-1:0] pop_chan,
  input logic             ctl_valid,
  input logic             ctl_ready,
  input logic             hold_valid
);
  logic [NumChannels-1:0] in_fifo_q;
  logic pop_fire;

  assign pop_fire = pop_valid && pop_ready;

  // Reference copy of the FIFO's membership.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_fifo_q <= '0;
    end else begin
      if (pop_fire) begin
        in_fifo_q[pop_chan] <= 1'b0;
      end
      if (push) begin
        in_fifo_q[push_chan] <= 1'b1;
      end
    end
  end

  a_push_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> !in_fifo_q[push_chan] || (pop_fire && (pop_chan == push_chan)));
  a_pop_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> in_fifo_q[pop_chan]);
  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_chan
  ));
  a_ctl_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid |-> !ctl_ready);
  a_ctl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_valid && !ctl_ready |=> ctl_valid);
endmodule
