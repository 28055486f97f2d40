// Transmit service completion: new state from the service's state word, plan
// and results; FRAME_DONE after a write-back, promotion of the next frame,
// request-bit op, and the check of the pending step (stop, drain, abort).
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_tx_done
  import mdh_pkg::*;
(
  // Whole state, configuration and result words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                      chan_valid_i,
  input  logic          [ChanW-1:0] chan_i,
  input  dma_tx_state_t             st_i,
  input  dma_cfg_t                  cfg_i,
  input  tx_rp_mirror_t             rp_i,
  input  dma_plan_t                 plan_i,
  input  wk_done_t                  res_i,
  input  logic          [     31:0] desc0_i,
  input  logic          [     31:0] desc1_i,
  input  logic          [ TagW-1:0] wtag_i,
  input  logic                      err_i,
  input  logic                      halt_i,
  input  dma_pend_e                 pend_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output dma_tx_state_t             st_o,
  output svc_op_e                   ctl_op_o,
  output logic                      ev_valid_o,
  output event_t                    ev_o,
  output logic                      pend_done_o
);
  logic [RegionW-1:0] size, pwp_sum;
  logic [RingIdxW-1:0] mask;
  logic [LenW-1:0] len, words, cnt_left;
  logic own, more, errany, part_read, pend_done, abort_wb;
  svc_op_e ctl_base;

  assign size = RegionW'({cfg_i.pool_units, 2'b00});
  assign mask = RingIdxW'((1 << cfg_i.ring_log2) - 1);
  assign own = desc1_i[StOwn];
  // LENGTH 0 is not a frame; it is sent as one octet so the ring keeps moving.
  assign len = (desc1_i[LenW-1:0] == '0) ? LenW'(1) : desc1_i[LenW-1:0];
  assign words = (st_i.cur_cnt + LenW'(3)) >> 2;
  assign cnt_left = (st_i.cur_hdr ? st_i.cur_cnt : words) - LenW'(plan_i.n);
  assign pwp_sum = RegionW'(st_i.pwp) + RegionW'(plan_i.n) + RegionW'(plan_i.hdr);
  assign errany = res_i.failed || res_i.cancelled || err_i;
  assign part_read = st_o.cur_valid && st_o.cur_hdr;
  assign abort_wb = (pend_i == PendAbort) && (plan_i.kind == PlWb);

  // Stop: done once no frame is part read. Drain: once the engine has stopped and every
  // sent frame is written back. Abort: once the head was rewound. In error (BUS_ERR)
  // nothing more is moved: a stop is done at once, a drain or an abort once the engine
  // has stopped.
  always_comb begin
    case (pend_i)
      PendStop: pend_done = errany || !part_read;
      PendDrain:
      pend_done = rp_i.stopped && (errany || (!part_read && (rp_i.sent == st_o.returned[7:0])));
      PendAbort: pend_done = errany ? rp_i.stopped : (plan_i.kind == PlRewind);
      default: pend_done = 1'b0;
    endcase
  end
  assign pend_done_o = chan_valid_i && pend_done;
  // In error with a step pending, the channel is served again when its engine asks.
  assign ctl_op_o = (errany && (pend_i != PendNone) && !pend_done) ? SvcDone : ctl_base;

  always_comb begin
    st_o       = st_i;
    ctl_base   = SvcDone;
    ev_valid_o = 1'b0;
    ev_o       = '0;
    ev_o.dir   = 1'b1;
    ev_o.chan  = RegChanW'(chan_i);
    more       = 1'b0;
    if (errany) begin
      ctl_base = SvcError;
      if (res_i.failed) begin
        ev_valid_o   = 1'b1;
        ev_o.ev_type = EvBusErr;
        ev_o.info    = (plan_i.kind == PlFetch) ? 16'd1 : ((plan_i.kind == PlWb) ? 16'd2 : 16'd0);
      end
    end else begin
      case (plan_i.kind)
        PlWb: begin
          st_o.returned = st_i.returned + RingIdxW'(1);
          ev_valid_o = cfg_i.frame_ev;
          ev_o.ev_type = EvFrameDone;
          ev_o.info = {4'b0000, st_i.returned & mask};
          ev_o.fenced = 1'b1;
          ev_o.fence_tag = wtag_i;
        end
        PlRewind: begin
          st_o.fetched   = st_i.returned;
          st_o.cur_valid = 1'b0;
          st_o.cur_hdr   = 1'b0;
          st_o.nxt_valid = 1'b0;
          st_o.failed    = 1'b0;
          st_o.parked    = 1'b0;
        end
        PlFetch: begin
          if (own) begin
            if (!st_i.cur_valid) begin
              st_o.cur_valid = 1'b1;
              st_o.cur_hdr   = 1'b0;
              st_o.cur_addr  = desc0_i[31:2];
              st_o.cur_cnt   = len;
            end else begin
              st_o.nxt_valid = 1'b1;
              st_o.nxt_addr  = desc0_i[31:2];
              st_o.nxt_len   = len;
            end
            st_o.fetched = st_i.fetched + RingIdxW'(1);
            st_o.failed  = 1'b0;
            st_o.parked  = 1'b0;
          end else begin
            st_o.failed = 1'b1;
            if (!st_i.cur_valid) begin
              st_o.parked  = 1'b1;
              ev_valid_o   = 1'b1;
              ev_o.ev_type = EvRingEmpty;
            end
          end
        end
        PlData: begin
          st_o.pwp = (pwp_sum >= size) ? RegionWordW'(pwp_sum - size) : RegionWordW'(pwp_sum);
          st_o.cur_addr = st_i.cur_addr + 30'(plan_i.n);
          st_o.cur_hdr = 1'b1;
          st_o.cur_cnt = cnt_left;
          if (cnt_left == '0) begin  // frame fully read: the next one becomes current
            st_o.cur_valid = st_i.nxt_valid;
            st_o.cur_hdr   = 1'b0;
            st_o.cur_addr  = st_i.nxt_addr;
            st_o.cur_cnt   = st_i.nxt_len;
            st_o.nxt_valid = 1'b0;
          end
        end
        default: ;
      endcase
      more = (rp_i.sent != st_o.returned[7:0]) || (st_o.cur_valid && (st_o.cur_hdr || !halt_i)) ||
          (!halt_i && st_o.cur_valid && !st_o.nxt_valid && !st_o.failed) ||
          (!halt_i && !st_o.cur_valid && !st_o.parked && ((RingIdxW + 1)'(st_o.fetched - st_o.returned)
          < (RingIdxW + 1)'(1 << cfg_i.ring_log2)));
      // Sent frames to write back keep the channel going, even with an empty ring; after a
      // write-back a pending abort brings it back for the rewind: the engine may ask no more.
      if ((rp_i.sent != st_o.returned[7:0]) || abort_wb) begin
        ctl_base = SvcDoneMore;
      end else if ((st_o.parked && !st_o.cur_valid) || (plan_i.kind == PlPark)) begin
        ctl_base = SvcPark;
      end else if (plan_i.kind == PlDone) begin
        ctl_base = plan_i.retry ? SvcDoneMore : SvcDone;
      end else if (more) begin
        ctl_base = SvcDoneMore;
      end
    end
  end
endmodule
