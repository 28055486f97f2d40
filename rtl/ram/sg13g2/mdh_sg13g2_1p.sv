// One IHP SG13G2 single-port SRAM macro chosen by depth and width; BIST pins tied off.
// A geometry the kit does not have stops elaboration.
module mdh_sg13g2_1p #(
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             men_i,
  input  logic             wen_i,
  input  logic             ren_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] din_i,
  input  logic [Width-1:0] bm_i,
  output logic [Width-1:0] dout_o
);
  `define MDH_1P(NAME) \
    NAME u_macro ( \
      .A_CLK(clk_i), .A_MEN(men_i), .A_WEN(wen_i), .A_REN(ren_i), .A_ADDR(addr_i), \
      .A_DIN(din_i), .A_DLY(1'b1), .A_DOUT(dout_o), .A_BM(bm_i), \
      .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0), \
      .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0));
  if (Depth == 4096 && Width == 8) begin : gen_4096x8
    `MDH_1P(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (Depth == 4096 && Width == 16) begin : gen_4096x16
    `MDH_1P(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (Depth == 2048 && Width == 64) begin : gen_2048x64
    `MDH_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (Depth == 1024 && Width == 8) begin : gen_1024x8
    `MDH_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (Depth == 1024 && Width == 16) begin : gen_1024x16
    `MDH_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (Depth == 1024 && Width == 32) begin : gen_1024x32
    `MDH_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (Depth == 1024 && Width == 64) begin : gen_1024x64
    `MDH_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Depth == 512 && Width == 8) begin : gen_512x8
    `MDH_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (Depth == 512 && Width == 16) begin : gen_512x16
    `MDH_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (Depth == 512 && Width == 32) begin : gen_512x32
    `MDH_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (Depth == 512 && Width == 64) begin : gen_512x64
    `MDH_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Depth == 256 && Width == 8) begin : gen_256x8
    `MDH_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (Depth == 256 && Width == 16) begin : gen_256x16
    `MDH_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (Depth == 256 && Width == 32) begin : gen_256x32
    `MDH_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (Depth == 256 && Width == 64) begin : gen_256x64
    `MDH_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else begin : gen_none
    $fatal(1, "mdh_sg13g2_1p: no SG13G2 single-port macro of %0d x %0d", Depth, Width);
  end
  `undef MDH_1P
endmodule
