// Receive service plan (D3): the one transaction a service does, first that
// applies: fetch the head if there is no current descriptor (or park), move
// words below the wp mirror, prefetch the next descriptor, or nothing.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_rx_plan
  import mdh_pkg::*;
(
  // Whole state, configuration and result words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_rx_state_t               st_i,
  input  dma_cfg_t                    cfg_i,
  input  rx_wp_mirror_t               wp_i,
  input  logic                        halt_i,  // not started: no descriptor fetch
  input  logic                        kick_i,  // descriptors given since the last service
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          [  ChanW-1:0] chan_i,
  input  logic          [SvcIdxW-1:0] svc_i,
  output dma_plan_t                   plan_o,
  output wk_entry_t                   wk_o
);
  logic [RegionW-1:0] size, to_wrap;
  logic [RegionWordW-1:0] avail, room;
  logic [RegionW-1:0] n16, n_room;
  logic failed, parked;

  assign size   = RegionW'({cfg_i.pool_units, 2'b00});
  assign failed = st_i.failed && !kick_i;
  assign parked = st_i.parked && !kick_i;

  // Words below the wp mirror, and up to the region's end (compare, no modulo).
  always_comb begin
    if (size == '0) begin
      avail = '0;
    end else if (wp_i.lap == st_i.rp_lap) begin
      avail = wp_i.wp - st_i.rp;
    end else if (wp_i.wp == st_i.rp && size == RegionW'(1 << RegionWordW)) begin
      avail = '1;  // a full region of the largest size: the rest follows
    end else begin
      // Laps differ: the engine has wrapped (equal indices mean a full region).
      avail = RegionWordW'(RegionW'(wp_i.wp) + size - RegionW'(st_i.rp));
    end
  end
  assign to_wrap = size - RegionW'(st_i.rp);
  assign room = st_i.cur_size_w - st_i.cur_written;

  always_comb begin
    n16 = RegionW'(MaxBurst);
    if (RegionW'(avail) < n16) begin
      n16 = RegionW'(avail);
    end
    if (to_wrap < n16) begin
      n16 = to_wrap;
    end
    n_room = n16;
    if (RegionW'(room) < n_room) begin
      n_room = RegionW'(room);
    end
  end

  always_comb begin
    plan_o       = '0;
    plan_o.avail = avail;
    wk_o         = '0;
    wk_o.dir     = 1'b0;
    wk_o.chan    = chan_i;
    wk_o.svc     = svc_i;
    wk_o.sel     = 4'hF;
    if (!st_i.cur_valid) begin
      if (halt_i) begin
        plan_o.kind = PlDone;
      end else if (parked) begin
        plan_o.kind = PlPark;
      end else begin
        plan_o.kind = PlFetch;
      end
    end else if (avail != '0) begin
      // Words beyond the buffer's SIZE are read out without bus writes.
      plan_o.kind = PlData;
      plan_o.skip = room == '0;
      plan_o.n    = BeatW'((room == '0) ? n16 : n_room);
    end else if (!st_i.nxt_valid && !failed && !halt_i) begin
      plan_o.kind = PlFetch;
    end else begin
      plan_o.kind = PlDone;
    end

    case (plan_o.kind)
      PlFetch: begin
        wk_o.kind = WkDesc;
        wk_o.addr = {cfg_i.ring_base + 29'(st_i.head), 1'b1};  // word 1 (OWN) first
        wk_o.n    = BeatW'(2);
      end
      PlData: begin
        wk_o.kind      = plan_o.skip ? WkRxSkip : WkRxData;
        wk_o.addr      = st_i.cur_addr + 30'(st_i.cur_written);
        wk_o.n         = plan_o.n;
        wk_o.pool_addr = PoolAddrW'({cfg_i.pool_base, 2'b00} + PoolAddrW'(st_i.rp));
      end
      default: ;
    endcase
  end
endmodule
