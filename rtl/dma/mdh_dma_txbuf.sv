// Transmit response buffer: read data and header words wait here, in arrival
// order, until their burst is committed, then go into the transmit pool after
// the engine's reads; the tx wp mirror is written as each word lands.
module mdh_dma_txbuf
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic hdr_valid_i,
  input txb_word_t hdr_i,
  input logic dat_valid_i,
  input txb_word_t dat_i,
  input logic commit_i,
  input logic discard_i,
  input logic [BeatW-1:0] unres_i,
  input logic reserve_i,  // a planned read burst takes places
  input logic [BeatW-1:0] reserve_n_i,
  output logic [TxCreditW-1:0] credit_o,
  output logic empty_o,
  input logic block_i,  // the tx wp mirror port is taken this cycle
  mdh_poolwr_if.src pool,
  output logic mir_wr_o,
  output logic [ChanW-1:0] mir_chan_o,
  output logic [RegionWordW-1:0] mir_wp_o
);
  localparam int unsigned PtrW = $clog2(TxBufDepth) + 1;
  localparam int unsigned AddrW = PtrW - 1;

  txb_word_t mem_q[TxBufDepth];
  logic [PtrW-1:0] rd_q, cm_q, wr_q, base, wr_d, cm_d;
  logic [TxCreditW-1:0] resv_q;
  logic [1:0] npush;
  logic drain;
  txb_word_t head;

  assign npush = 2'(hdr_valid_i) + 2'(dat_valid_i);
  // An ERR drops the open words (the failing burst's); pushes in that cycle
  // belong to a later burst and follow the committed ones.
  assign base = discard_i ? cm_q : wr_q;
  assign wr_d = base + PtrW'(npush);
  assign cm_d = commit_i ? wr_d : cm_q;

  assign head = mem_q[rd_q[AddrW-1:0]];
  assign pool.valid = (rd_q != cm_q) && !block_i;
  assign pool.addr = head.addr;
  assign pool.data = head.data;
  assign pool.be = 4'hF;
  assign pool.tag = head.tag;
  assign drain = pool.valid && pool.ready;

  assign mir_wr_o = drain;
  assign mir_chan_o = head.chan;
  assign mir_wp_o = head.next_idx;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q   <= '0;
      cm_q   <= '0;
      wr_q   <= '0;
      resv_q <= '0;
    end else begin
      wr_q <= wr_d;
      cm_q <= cm_d;
      rd_q <= rd_q + PtrW'(drain);
      resv_q <= resv_q + (reserve_i ? TxCreditW'(reserve_n_i) : '0) - TxCreditW'(npush) -
          TxCreditW'(unres_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      mem_q[base[AddrW-1:0]] <= hdr_i;
    end
    if (dat_valid_i) begin
      mem_q[base[AddrW-1:0]+AddrW'(hdr_valid_i)] <= dat_i;
    end
  end

  assign credit_o = TxCreditW'(TxBufDepth) - (wr_q - rd_q) - resv_q;
  assign empty_o  = (rd_q == wr_q) && (resv_q == '0);
endmodule
