// Receive plan terms (D3), registered for the choice in D4: words below the wp
// mirror, the length of a data pass, and the descriptor, buffer and pool addresses.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_rx_calc
  import mdh_pkg::*;
(
  // Whole state, configuration and mirror words come in; each module uses its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dma_rx_state_t st_i,
  input  dma_cfg_t      cfg_i,
  input  rx_wp_mirror_t wp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          kick_i,  // descriptors given since the last service
  output dma_rx_terms_t terms_o
);
  logic [RegionW-1:0] size, to_wrap;
  logic [RegionWordW-1:0] avail, room;
  logic [RegionW-1:0] n16, n_room;

  assign size = RegionW'({cfg_i.pool_units, 2'b00});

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
    terms_o            = '0;
    terms_o.cur_valid  = st_i.cur_valid;
    terms_o.nxt_valid  = st_i.nxt_valid;
    terms_o.failed     = st_i.failed && !kick_i;
    terms_o.parked     = st_i.parked && !kick_i;
    terms_o.has_words  = avail != '0;
    terms_o.avail      = avail;
    // Words beyond the buffer's SIZE are read out without bus writes.
    terms_o.skip       = room == '0;
    terms_o.n          = BeatW'((room == '0) ? n16 : n_room);
    terms_o.fetch_addr = {cfg_i.ring_base + 29'(st_i.head), 1'b1};  // word 1 (OWN) first
    terms_o.data_addr  = st_i.cur_addr + 30'(st_i.cur_written);
    terms_o.pool_addr  = PoolAddrW'({cfg_i.pool_base, 2'b00} + PoolAddrW'(st_i.rp));
  end
endmodule
