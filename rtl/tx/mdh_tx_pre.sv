// Transmit stage T6: the parts of the next symbol that depend on the context, the
// configuration and the landed-words mirror only, not on the pool word; computed a
// stage ahead so that T7 holds only the word-dependent logic (doc: Transmit engine).
module mdh_tx_pre
  import mdh_pkg::*;
(
  input  tx_cfg_t                   cfg_i,
  input  logic                      line_ok_i,
  input  tx_ctx_t                   ctx_i,
  input  logic    [RegionWordW-1:0] wp_i,       // words landed (tx wp mirror)
  output tx_pre_t                   pre_o
);
  localparam int unsigned SizeW = RegionWordW + 1;

  logic [SizeW-1:0] size_w, avail;
  logic [RegionWordW-1:0] word, skip_word;
  logic [1:0] lane, skip_lane;
  logic [3:0] min_flags;
  logic [SizeW+1:0] avail_bytes, skip;
  logic [LenW-1:0] skip_remain;

  assign size_w = SizeW'({cfg_i.pool_units, 2'b00});
  assign min_flags = (cfg_i.min_flags == '0) ? 4'd1 : cfg_i.min_flags;
  assign word = ctx_i.rp[RegionWordW+1:2];
  assign lane = ctx_i.rp[1:0];
  assign avail = region_fill(wp_i, word, size_w);

  // SKIP: move past every byte of the frame already in the pool: no loop. The step
  // ends on a word boundary when it ends the frame (frames are word aligned).
  logic [SizeW+1:0] skip_end_byte;  // lane + skip
  logic [SizeW-1:0] skip_adv;  // words rp moves
  logic skip_ends;  // the rest of the frame is in the pool
  always_comb begin
    avail_bytes = (SizeW + 2)'({avail, 2'b00}) - (SizeW + 2)'(lane);
    skip = ((SizeW + 2)'(ctx_i.remain) < avail_bytes) ? (SizeW + 2)'(ctx_i.remain) : avail_bytes;
    skip_remain = ctx_i.remain - LenW'(skip);
    skip_ends = (SizeW + 2)'(ctx_i.remain) <= avail_bytes;  // skip_remain == 0, early
    skip_end_byte = skip + (SizeW + 2)'(lane);
    skip_adv = skip_ends ? SizeW'((skip_end_byte + (SizeW + 2)'(3)) >> 2)
                                   : SizeW'(skip_end_byte >> 2);
    skip_word = region_add(word, skip_adv, size_w);
    skip_lane = skip_ends ? 2'd0 : skip_end_byte[1:0];
  end

  always_comb begin
    pre_o = '0;
    pre_o.avail = avail;
    // A frame starts with enough of it in the pool and enough flags before it.
    pre_o.start = (ctx_i.state == TxIdle) && line_ok_i && ctx_i.hdr_ok
        && (ctx_i.flags >= min_flags) && (ctx_i.remain != '0)
        && (avail >= SizeW'((ctx_i.remain + LenW'(3)) >> 2)
            || avail >= SizeW'({cfg_i.pool_units, 1'b0}));
    pre_o.skip_remain = skip_remain;
    pre_o.skip_rp = {skip_word, skip_lane};
    pre_o.skip_freed = (skip != '0);
    pre_o.skip_empty = skip_ends && (skip_adv == avail);  // rp reaches wp
  end

  logic unused;
  assign unused = &{1'b0, cfg_i, ctx_i};  // the other fields are used at T4, T7 and T9
endmodule
