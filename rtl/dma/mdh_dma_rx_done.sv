// Receive service completion: new state from the service's state word, plan and
// results; status write (with truncation patch) and FRAME_DONE at a status word,
// rp mirror, request-bit op, and the check of the pending stop.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_rx_done
  import mdh_pkg::*;
(
  // Whole state, configuration and result words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                      chan_valid_i,
  input  logic          [ChanW-1:0] chan_i,
  input  dma_rx_state_t             st_i,
  input  dma_cfg_t                  cfg_i,
  input  rx_wp_mirror_t             wp_i,
  input  dma_plan_t                 plan_i,
  input  wk_done_t                  res_i,
  input  logic          [     31:0] desc0_i,
  input  logic          [     31:0] desc1_i,
  input  logic          [ TagW-1:0] wtag_i,        // the service's transaction
  input  logic          [ TagW-1:0] ftag_i,        // tag the status write gets
  input  logic                      err_i,         // channel error bit (bus error or reset)
  input  logic                      halt_i,
  input  dma_pend_e                 pend_i,        // step pending (a stop)
  /* verilator lint_on UNUSEDSIGNAL */
  output dma_rx_state_t             st_o,
  output logic                      mir_wr_o,
  output rx_rp_mirror_t             mir_o,
  output svc_op_e                   ctl_op_o,
  output logic                      fen_valid_o,
  output fen_entry_t                fen_o,
  output logic                      ev_valid_o,
  output event_t                    ev_o,
  output logic                      pend_done_o,
  output logic                      cont_o         // served again at once, not re-queued
);
  logic [RegionW-1:0] size;
  logic [RingIdxW-1:0] mask, cur_idx;
  logic [RegionW-1:0] rp_sum;
  logic [RegionWordW-1:0] rp_new, avail_left;
  logic lap_new;
  logic [31:0] status;
  logic [LenW-1:0] size_b;
  logic own, more, errany, stop_done, halt;
  svc_op_e ctl_base;

  assign size = RegionW'({cfg_i.pool_units, 2'b00});
  assign mask = RingIdxW'((1 << cfg_i.ring_log2) - 1);
  assign cur_idx = (st_i.head - RingIdxW'(1) - RingIdxW'(st_i.nxt_valid)) & mask;
  assign own = desc1_i[StOwn];
  assign rp_sum = RegionW'(st_i.rp) + RegionW'(res_i.words);
  assign rp_new = (rp_sum >= size) ? RegionWordW'(rp_sum - size) : RegionWordW'(rp_sum);
  assign lap_new = (rp_sum >= size) ? ~st_i.rp_lap : st_i.rp_lap;
  assign avail_left = plan_i.avail - RegionWordW'(res_i.words);
  assign size_b = {st_i.cur_size_w, 2'b00};
  assign errany = res_i.failed || res_i.cancelled || err_i;

  // A stop completes once the engine stopped and every word is moved; in error
  // (BUS_ERR) nothing more is moved, so once the engine stopped.
  assign stop_done = (pend_i == PendStop) && wp_i.stopped &&
      (errany || ((st_o.rp == wp_i.wp) && (st_o.rp_lap == wp_i.lap)));
  assign pend_done_o = chan_valid_i && stop_done;
  // A completed stop halts the channel: no prefetch, no fetch until the next start.
  assign halt = halt_i || stop_done;
  // In error with a step pending, the channel is served again when its engine asks.
  assign ctl_op_o = (errany && (pend_i != PendNone) && !pend_done_o) ? SvcDone : ctl_base;
  // A pass cut short of a full burst by the buffer's room or the region's wrap, with words
  // left in the pool (a frame's status after its last data word): served again at once, so
  // the status does not wait in the request FIFO a second time.
  assign cont_o = chan_valid_i && !errany && (plan_i.kind == PlData) && !res_i.st_found &&
      (avail_left != '0) && (plan_i.n != BeatW'(MaxBurst)) && (ctl_op_o == SvcDoneMore);

  // A frame longer than the buffer: LENGTH := SIZE, LEN_VIOL, ERR.
  always_comb begin
    status = res_i.st_word;
    status[StOwn] = 1'b0;
    if (status[LenW-1:0] > size_b) begin
      status[LenW-1:0] = size_b;
      status[StLenViol] = 1'b1;
      status[StErr] = 1'b1;
    end
  end

  always_comb begin
    st_o        = st_i;
    mir_wr_o    = 1'b0;
    mir_o       = '{lap: st_i.rp_lap, rp: st_i.rp};
    fen_valid_o = 1'b0;
    fen_o       = '0;
    ev_valid_o  = 1'b0;
    ev_o        = '0;
    ev_o.dir    = 1'b0;
    ev_o.chan   = RegChanW'(chan_i);
    if (errany) begin
      // The channel stops until a reset; a failed transaction reports its kind.
      if (res_i.failed) begin
        ev_valid_o   = 1'b1;
        ev_o.ev_type = EvBusErr;
        ev_o.info    = (plan_i.kind == PlFetch) ? 16'd1 : 16'd0;
      end
    end else begin
      case (plan_i.kind)
        PlFetch: begin
          if (own) begin
            if (!st_i.cur_valid) begin
              st_o.cur_valid   = 1'b1;
              st_o.cur_addr    = desc0_i[31:2];
              st_o.cur_size_w  = desc1_i[LenW-1:2];
              st_o.cur_written = '0;
            end else begin
              st_o.nxt_valid  = 1'b1;
              st_o.nxt_addr   = desc0_i[31:2];
              st_o.nxt_size_w = desc1_i[LenW-1:2];
            end
            st_o.head   = (st_i.head + RingIdxW'(1)) & mask;
            st_o.failed = 1'b0;
            st_o.parked = 1'b0;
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
          st_o.rp = rp_new;
          st_o.rp_lap = lap_new;
          mir_wr_o = 1'b1;
          mir_o = '{lap: lap_new, rp: rp_new};
          if (!plan_i.skip) begin
            st_o.cur_written = st_i.cur_written + RegionWordW'(res_i.beats);
          end
          if (res_i.st_found) begin
            fen_valid_o = 1'b1;
            fen_o = '{
                from_ev: 1'b0,
                dir: 1'b0,
                chan: chan_i,
                addr: {cfg_i.ring_base + 29'(cur_idx), 1'b1},
                sel: 4'hF,
                data: status,
                dep_valid: 1'b1,
                dep_tag: wtag_i
            };
            ev_valid_o = cfg_i.frame_ev;
            ev_o.ev_type = EvFrameDone;
            ev_o.info = {status[StErr], 3'b000, cur_idx};
            ev_o.fenced = 1'b1;
            ev_o.fence_tag = ftag_i;
            st_o.cur_valid = st_i.nxt_valid;
            st_o.cur_addr = st_i.nxt_addr;
            st_o.cur_size_w = st_i.nxt_size_w;
            st_o.cur_written = '0;
            st_o.nxt_valid = 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // Work left: words, a prefetch or a fetch that is due.
  assign more = (st_o.cur_valid && (avail_left != '0)) ||
      (!halt && st_o.cur_valid && !st_o.nxt_valid && !st_o.failed) ||
      (!halt && !st_o.cur_valid && !st_o.parked);

  always_comb begin
    if (errany) begin
      ctl_base = SvcError;
    end else if ((st_o.parked && !st_o.cur_valid) || (plan_i.kind == PlPark)) begin
      ctl_base = SvcPark;
    end else if ((plan_i.kind != PlDone) && more) begin
      ctl_base = SvcDoneMore;
    end else begin
      ctl_base = SvcDone;
    end
  end
endmodule
