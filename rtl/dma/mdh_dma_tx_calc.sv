// Transmit plan terms (D3), registered for the choice in D4: pool fill and free
// words, the length of a read before the response buffer's credit, the rules'
// flags, and the descriptor addresses.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_tx_calc
  import mdh_pkg::*;
(
  // Whole state, configuration and mirror words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_tx_state_t st_i,
  input  dma_cfg_t      cfg_i,
  input  tx_rp_mirror_t rp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          halt_i,   // stopped: no new frame, no fetch
  input  logic          kick_i,
  input  logic          abort_i,  // abort pending: rewind once written back
  output dma_tx_terms_t terms_o
);
  logic [RegionW-1:0] size, fill, free, to_wrap, left, n;
  logic [RegionWordW-1:0] rp_w, ds;
  logic [RingIdxW-1:0] mask;
  logic hdr, start_ok, tail_read;

  assign size = RegionW'({cfg_i.pool_units, 2'b00});
  assign mask = RingIdxW'((1 << cfg_i.ring_log2) - 1);
  assign hdr = !st_i.cur_hdr;
  // A stop finishes the frame being read but starts no other.
  assign start_ok = !hdr || !halt_i;
  assign rp_w = rp_i.rp[RegionWordW+1:2];
  // The tail frame is still being read (an underrun frame is read on for SKIP): its
  // write-back waits for the last read. An abort's quiesce has ended every read.
  assign tail_read = st_i.cur_valid && st_i.cur_hdr &&
      (st_i.returned + (st_i.nxt_valid ? RingIdxW'(2) : RingIdxW'(1)) == st_i.fetched);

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

  // The credit clamp follows in D4.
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
  end

  always_comb begin
    terms_o = '0;
    terms_o.wb_due = (rp_i.sent != st_i.returned[7:0]) && (abort_i || !tail_read);
    terms_o.abort_pend = abort_i;
    terms_o.stopped = rp_i.stopped;
    terms_o.cur_valid = st_i.cur_valid;
    terms_o.nxt_valid = st_i.nxt_valid;
    terms_o.failed = st_i.failed && !kick_i;
    terms_o.parked = st_i.parked && !kick_i;
    // A descriptor is fetched again only after its previous lap was written back:
    // frames in the pool may hold up to a whole ring.
    terms_o.ring_room  = (RingIdxW + 1)'(st_i.fetched - st_i.returned)
        < (RingIdxW + 1)'(1 << cfg_i.ring_log2);
    terms_o.start_ok = start_ok;
    terms_o.hdr = hdr;
    // Held back only by response buffer places (the plan's retry).
    terms_o.retry_ok = start_ok && (left != '0) && (free > RegionW'(hdr)) && (to_wrap != '0);
    terms_o.n = BeatW'(n);
    terms_o.wb_addr = {cfg_i.ring_base + 29'(st_i.returned & mask), 1'b1};
    terms_o.fetch_addr = {cfg_i.ring_base + 29'(st_i.fetched & mask), 1'b1};  // word 1 (OWN) first
    terms_o.cur_addr = st_i.cur_addr;
    terms_o.pool_addr = PoolAddrW'({cfg_i.pool_base, 2'b00});
    terms_o.pwp = st_i.pwp;
    terms_o.size = size;
    terms_o.cur_cnt = st_i.cur_cnt;
  end
endmodule
