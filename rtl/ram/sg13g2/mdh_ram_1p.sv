// Single-port RAM, SG13G2 body: the same ports and timing as the behavioural
// body. Up to 4,096 bits it is a flop array; larger ones tile kit macros: full
// columns of the widest macro for the depth plus one narrower remainder column.
module mdh_ram_1p #(
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] wmask_i,
  output logic [Width-1:0] rdata_o
);
  // Widths of the kit's single-port macros for a depth (0: none).
  function automatic int unsigned max_w(int unsigned d);
    case (d)
      4096: return 16;
      2048: return 64;
      1024, 512, 256: return 64;
      default: return 0;
    endcase
  endfunction
  function automatic int unsigned fit_w(int unsigned d, int unsigned w);
    if (d == 2048) return 64;
    if (w <= 8) return 8;
    if (w <= 16) return 16;
    if (d == 4096) return 0;
    if (w <= 32) return 32;
    return 64;
  endfunction

  localparam int unsigned Bits = Depth * Width;
  localparam int unsigned ColW = max_w(Depth);
  localparam int unsigned Full = (ColW == 0) ? 0 : Width / ColW;
  localparam int unsigned Rem = (ColW == 0) ? 0 : Width % ColW;
  localparam int unsigned RemW = (Rem == 0) ? 0 : fit_w(Depth, Rem);

  if (Bits <= 4096) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end
    assign rdata_o = rdata_q;
  end else begin : gen_macros
    if (ColW == 0) begin : gen_none
      $fatal(1, "mdh_ram_1p: no SG13G2 macro of depth %0d", Depth);
    end
    for (genvar i = 0; i < Full; i++) begin : gen_col
      mdh_sg13g2_1p #(
        .Depth(Depth),
        .Width(ColW)
      ) u_col (
        .clk_i,
        .men_i (req_i),
        .wen_i (req_i && we_i),
        .ren_i (req_i && !we_i),
        .addr_i,
        .din_i (wdata_i[i*ColW+:ColW]),
        .bm_i  (wmask_i[i*ColW+:ColW]),
        .dout_o(rdata_o[i*ColW+:ColW])
      );
    end
    if (Rem != 0) begin : gen_rem
      logic [RemW-1:0] dout;
      mdh_sg13g2_1p #(
        .Depth(Depth),
        .Width(RemW)
      ) u_col (
        .clk_i,
        .men_i (req_i),
        .wen_i (req_i && we_i),
        .ren_i (req_i && !we_i),
        .addr_i,
        .din_i (RemW'(wdata_i[Width-1:Full*ColW])),
        .bm_i  (RemW'(wmask_i[Width-1:Full*ColW])),
        .dout_o(dout)
      );
      assign rdata_o[Width-1:Full*ColW] = dout[Rem-1:0];
    end
  end
endmodule
