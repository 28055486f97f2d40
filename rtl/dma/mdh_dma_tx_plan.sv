// Transmit service plan (D3), first that applies: write back a sent frame's
// descriptor, rewind after an abort, fetch the head (or park), read frame words
// into the pool (header first), prefetch the next descriptor, or nothing.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_tx_plan
  import mdh_pkg::*;
(
  // Whole state, configuration and result words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_tx_state_t                 st_i,
  input  dma_cfg_t                      cfg_i,
  input  tx_rp_mirror_t                 rp_i,
  input  logic                          halt_i,    // stopped: no new frame, no fetch
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          kick_i,
  input  logic                          abort_i,   // abort pending: rewind once written back
  input  logic          [TxCreditW-1:0] credit_i,  // response buffer places
  input  logic          [    ChanW-1:0] chan_i,
  input  logic          [  SvcIdxW-1:0] svc_i,
  output dma_plan_t                     plan_o,
  output wk_entry_t                     wk_o
);
  logic [RegionW-1:0] size, fill, free, to_wrap, left, n;
  logic [RegionWordW-1:0] rp_w, ds;
  logic [RingIdxW-1:0] mask;
  logic failed, parked, hdr, start_ok, ring_room, tail_read, wb_due;

  assign size = RegionW'({cfg_i.pool_units, 2'b00});
  assign mask = RingIdxW'((1 << cfg_i.ring_log2) - 1);
  assign failed = st_i.failed && !kick_i;
  assign parked = st_i.parked && !kick_i;
  assign hdr = !st_i.cur_hdr;
  // A stop finishes the frame being read but starts no other.
  assign start_ok = !hdr || !halt_i;
  assign rp_w = rp_i.rp[RegionWordW+1:2];
  // A descriptor is fetched again only after its previous lap was written back:
  // frames in the pool may hold up to a whole ring.
  assign ring_room = (RingIdxW + 1)'(st_i.fetched - st_i.returned)
      < (RingIdxW + 1)'(1 << cfg_i.ring_log2);
  // The tail frame is still being read (an underrun frame is read on for SKIP): its
  // write-back waits for the last read. An abort's quiesce has ended every read.
  assign tail_read = st_i.cur_valid && st_i.cur_hdr &&
      (st_i.returned + (st_i.nxt_valid ? RingIdxW'(2) : RingIdxW'(1)) == st_i.fetched);
  assign wb_due = (rp_i.sent != st_i.returned[7:0]) && (abort_i || !tail_read);

  always_comb begin
    if (st_i.pwp >= rp_w) begin
      fill = RegionW'(st_i.pwp - rp_w);
    end else begin
      fill = RegionW'(st_i.pwp) + size - RegionW'(rp_w);
    end
  end

  // One word stays free, so a full region is not taken for an empty one.
  assign free = (size > fill) ? size - fill - RegionW'(1) : '0;
  assign ds = (hdr && (RegionW'(st_i.pwp) + RegionW'(1) != size)) ? st_i.pwp + RegionWordW'(1) :
      (hdr ? '0 : st_i.pwp);
  assign to_wrap = size - RegionW'(ds);
  assign left = hdr ? RegionW'((st_i.cur_cnt + LenW'(3)) >> 2) : RegionW'(st_i.cur_cnt);

  always_comb begin
    n = RegionW'(MaxBurst);
    if (left < n) begin
      n = left;
    end
    if (free < RegionW'(hdr) + n) begin
      n = (free > RegionW'(hdr)) ? free - RegionW'(hdr) : '0;
    end
    if (to_wrap < n) begin
      n = to_wrap;
    end
    if (RegionW'(credit_i) < RegionW'(hdr) + n) begin
      n = (RegionW'(credit_i) > RegionW'(hdr)) ? RegionW'(credit_i) - RegionW'(hdr) : '0;
    end
  end

  always_comb begin
    plan_o    = '0;
    wk_o      = '0;
    wk_o.dir  = 1'b1;
    wk_o.chan = chan_i;
    wk_o.svc  = svc_i;
    wk_o.sel  = 4'hF;
    if (wb_due) begin
      plan_o.kind = PlWb;
    end else if (abort_i) begin
      // The head rewinds once the engine has sent the abort and dropped its pool;
      // until then nothing is read into the pool.
      plan_o.kind = rp_i.stopped ? PlRewind : PlDone;
    end else if (!st_i.cur_valid) begin
      if (halt_i) begin
        plan_o.kind = PlDone;
      end else if (parked) begin
        plan_o.kind = PlPark;
      end else if (!ring_room) begin
        plan_o.kind = PlDone;  // the sent frames' write-backs come first
      end else begin
        plan_o.kind = PlFetch;
      end
    end else if (start_ok && (n != '0)) begin
      plan_o.kind = PlData;
      plan_o.hdr  = hdr;
      plan_o.n    = BeatW'(n);
    end else if (!st_i.nxt_valid && !failed && !halt_i && ring_room) begin
      plan_o.kind = PlFetch;
    end else begin
      plan_o.kind  = PlDone;
      // Held back only by response buffer places: come back soon.
      plan_o.retry = start_ok && (left != '0) && (free > RegionW'(hdr)) && (to_wrap != '0);
    end

    case (plan_o.kind)
      PlWb: begin
        wk_o.kind  = WkWrite;
        wk_o.addr  = {cfg_i.ring_base + 29'(st_i.returned & mask), 1'b1};
        wk_o.n     = BeatW'(1);
        wk_o.sel   = 4'b1000;  // OWN := 0, bits [30:24] := 0
        wk_o.wdata = '0;
      end
      PlFetch: begin
        wk_o.kind = WkDesc;
        wk_o.addr = {cfg_i.ring_base + 29'(st_i.fetched & mask), 1'b1};  // word 1 (OWN) first
        wk_o.n    = BeatW'(2);
      end
      PlData: begin
        wk_o.kind      = WkTxData;
        wk_o.addr      = st_i.cur_addr;
        wk_o.n         = plan_o.n;
        wk_o.pool_addr = PoolAddrW'({cfg_i.pool_base, 2'b00});
        wk_o.pool_idx  = st_i.pwp;
        wk_o.pool_size = size;
        wk_o.hdr       = hdr;
        wk_o.hdr_len   = st_i.cur_cnt;
      end
      default: ;
    endcase
  end
endmodule
