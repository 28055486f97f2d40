// Two-port RAM, SG13G2 body: port A reads, port B writes, the same timing as the
// behavioural body. Up to 4,096 bits it is a flop array; larger ones tile kit
// macros as mdh_ram_1p does. The macro gives no defined read of an address
// written in the same cycle; the design never uses one.
module mdh_ram_2p #(
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i,
  input  logic [Width-1:0] wr_mask_i
);
  function automatic int unsigned max_w(int unsigned d);
    case (d)
      1024, 512, 256: return 32;
      default: return 0;
    endcase
  endfunction
  function automatic int unsigned fit_w(int unsigned d, int unsigned w);
    if (w <= 8 && d != 1024) return 8;
    if (w <= 16) return 16;
    return 32;
  endfunction

  localparam int unsigned Bits = Depth * Width;
  localparam int unsigned ColW = max_w(Depth);
  localparam int unsigned Full = (ColW == 0) ? 0 : Width / ColW;
  localparam int unsigned Rem = (ColW == 0) ? 0 : Width % ColW;
  localparam int unsigned RemW = (Rem == 0) ? 0 : fit_w(Depth, Rem);

  if (Bits <= 4096) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;
    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      if (rd_en_i) rd_data_q <= mem_q[rd_addr_i];
    end
    assign rd_data_o = rd_data_q;
  end else begin : gen_macros
    if (ColW == 0) begin : gen_none
      $fatal(1, "mdh_ram_2p: no SG13G2 two-port macro of depth %0d", Depth);
    end
    for (genvar i = 0; i < Full; i++) begin : gen_col
      mdh_sg13g2_2p #(
        .Depth(Depth),
        .Width(ColW)
      ) u_col (
        .clk_i,
        .rd_en_i,
        .rd_addr_i,
        .rd_data_o(rd_data_o[i*ColW+:ColW]),
        .wr_en_i,
        .wr_addr_i,
        .wr_data_i(wr_data_i[i*ColW+:ColW]),
        .wr_mask_i(wr_mask_i[i*ColW+:ColW])
      );
    end
    if (Rem != 0) begin : gen_rem
      logic [RemW-1:0] dout;
      mdh_sg13g2_2p #(
        .Depth(Depth),
        .Width(RemW)
      ) u_col (
        .clk_i,
        .rd_en_i,
        .rd_addr_i,
        .rd_data_o(dout),
        .wr_en_i,
        .wr_addr_i,
        .wr_data_i(RemW'(wr_data_i[Width-1:Full*ColW])),
        .wr_mask_i(RemW'(wr_mask_i[Width-1:Full*ColW]))
      );
      assign rd_data_o[Width-1:Full*ColW] = dout[Rem-1:0];
    end
  end
endmodule
