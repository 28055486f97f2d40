// Service request bits (queued, dirty, parked, error per channel) and the
// request FIFO of one direction (doc/architecture.rst, Buffer manager, Request
// bits). Engine requests push first; a DMA control op that pushes waits in a
// one-entry holding register, and ctl_ready is low while it is full.
module mdh_buf_svc
  import mdh_pkg::*, mdh_cfg_pkg::*;
#(
  // Transmit: an engine request (a frame sent) wakes a parked channel, whose
  // write-backs are still due; the DMA itself does not fetch again until a kick.
  parameter bit ReqUnparks = 1'b0
) (
  input logic          clk_i,
  input logic          rst_ni,
        mdh_svc_if.mgr svc
);
  typedef struct packed {
    logic queued;
    logic dirty;
    logic parked;
    logic error;
  } req_bits_t;

  // Packed, so synthesis keeps it as flops: the reset clears every entry at once.
  req_bits_t [NumChannels-1:0] bits_q;
  logic hold_valid_q;
  logic [ChanW-1:0] hold_chan_q;
  logic ctl_fire, req_solo;
  req_bits_t ctl_cur, ctl_nxt, req_cur, req_nxt;
  logic ctl_push, req_push, fifo_push;
  logic [ChanW-1:0] fifo_chan;

  // Resolve one control op together with an engine request of the same channel.
  function automatic req_bits_t ctl_update(req_bits_t b, svc_op_e op, logic req, output logic push);
    req_bits_t n;
    n    = b;
    push = 1'b0;
    case (op)
      SvcDone: begin  // service ended: again if asked meanwhile (also in error: the
        // DMA checks a pending stop of a channel in error when its engine asks)
        if ((b.dirty || req) && !b.parked) begin
          push = 1'b1;
        end else begin
          n.queued = 1'b0;
        end
        n.dirty = 1'b0;
      end
      SvcDoneMore: begin  // work remains: push again, stays queued
        if (!b.parked && !b.error) begin
          push = 1'b1;
        end else begin
          n.queued = 1'b0;
        end
        n.dirty = 1'b0;
      end
      SvcPark: begin  // ring empty; a kick while queued turns it into more
        if ((b.dirty || req) && !b.error) begin
          push = 1'b1;
        end else begin
          n.parked = 1'b1;
          n.queued = 1'b0;
        end
        n.dirty = 1'b0;
      end
      SvcError: begin  // service ended on a bus error: wait for reset
        n.error  = 1'b1;
        n.dirty  = 1'b0;
        n.queued = 1'b0;
      end
      SvcUnpark: begin  // kick, start or a step (a channel in error is dropped or checked)
        if (b.queued) begin
          n.dirty = 1'b1;
        end else begin
          n.parked = 1'b0;
          n.queued = 1'b1;
          push     = 1'b1;
        end
      end
      SvcClear: begin  // channel reset once quiet; queued stays as it is
        n.parked = 1'b0;
        n.error  = 1'b0;
        n.dirty  = 1'b0;
        if (req && !b.queued) begin
          n.queued = 1'b1;
          push     = 1'b1;
        end
      end
      default: ;
    endcase
    return n;
  endfunction

  function automatic req_bits_t req_update(req_bits_t b, output logic push);
    req_bits_t n;
    n    = b;
    push = 1'b0;
    // A channel in error is pushed too: the DMA drops it, or checks its pending stop.
    if (!b.queued && (!b.parked || ReqUnparks)) begin
      n.queued = 1'b1;
      n.parked = 1'b0;
      push     = 1'b1;
    end else if (b.queued) begin
      n.dirty = 1'b1;
    end
    return n;
  endfunction

  assign svc.ctl_ready = !hold_valid_q;
  assign ctl_fire = svc.ctl_valid && svc.ctl_ready;
  assign req_solo = svc.req_valid && !(ctl_fire && (svc.ctl_chan == svc.req_chan));

  assign ctl_cur = bits_q[svc.ctl_chan];
  assign req_cur = bits_q[svc.req_chan];

  always_comb begin
    ctl_nxt =
        ctl_update(ctl_cur, svc.ctl_op, svc.req_valid && (svc.ctl_chan == svc.req_chan), ctl_push);
    req_nxt = req_update(req_cur, req_push);
  end

  // Engine pushes first; the holding register drains in a cycle without one.
  assign fifo_push = (req_solo && req_push) || hold_valid_q;
  assign fifo_chan = (req_solo && req_push) ? svc.req_chan : hold_chan_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (ctl_fire) begin
      hold_valid_q <= ctl_push;
    end else if (hold_valid_q && !(req_solo && req_push)) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_fire) begin
      hold_chan_q <= svc.ctl_chan;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else begin
      if (req_solo) begin
        bits_q[svc.req_chan] <= req_nxt;
      end
      if (ctl_fire) begin
        bits_q[svc.ctl_chan] <= ctl_nxt;
      end
    end
  end

  mdh_buf_svc_fifo u_fifo (
    .clk_i,
    .rst_ni,
    .push_i     (fifo_push),
    .push_chan_i(fifo_chan),
    .pop_valid_o(svc.pop_valid),
    .pop_chan_o (svc.pop_chan),
    .pop_ready_i(svc.pop_ready)
  );

  // A popped channel that is parked or in error is ended at once by the DMA.
  assign svc.pop_drop = bits_q[svc.pop_chan].parked || bits_q[svc.pop_chan].error;
endmodule
