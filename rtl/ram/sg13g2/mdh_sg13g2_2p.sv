// One IHP SG13G2 two-port SRAM macro chosen by depth and width: port A reads,
// port B writes; BIST pins tied off. A geometry the kit does not have stops elaboration.
module mdh_sg13g2_2p #(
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
  logic [Width-1:0] unused_b_dout;
  `define MDH_2P(NAME) \
    NAME u_macro ( \
      .A_CLK(clk_i), .A_MEN(rd_en_i), .A_WEN(1'b0), .A_REN(rd_en_i), .A_ADDR(rd_addr_i), \
      .A_DIN('0), .A_DLY(1'b1), .A_DOUT(rd_data_o), .A_BM('0), \
      .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0), \
      .A_BIST_REN(1'b0), .A_BIST_ADDR('0), .A_BIST_DIN('0), .A_BIST_BM('0), \
      .B_CLK(clk_i), .B_MEN(wr_en_i), .B_WEN(wr_en_i), .B_REN(1'b0), .B_ADDR(wr_addr_i), \
      .B_DIN(wr_data_i), .B_DLY(1'b1), .B_DOUT(unused_b_dout), .B_BM(wr_mask_i), \
      .B_BIST_CLK(1'b0), .B_BIST_EN(1'b0), .B_BIST_MEN(1'b0), .B_BIST_WEN(1'b0), \
      .B_BIST_REN(1'b0), .B_BIST_ADDR('0), .B_BIST_DIN('0), .B_BIST_BM('0));
  if (Depth == 1024 && Width == 16) begin : gen_1024x16
    `MDH_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (Depth == 1024 && Width == 32) begin : gen_1024x32
    `MDH_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else if (Depth == 512 && Width == 8) begin : gen_512x8
    `MDH_2P(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (Depth == 512 && Width == 16) begin : gen_512x16
    `MDH_2P(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (Depth == 512 && Width == 32) begin : gen_512x32
    `MDH_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (Depth == 256 && Width == 8) begin : gen_256x8
    `MDH_2P(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else if (Depth == 256 && Width == 16) begin : gen_256x16
    `MDH_2P(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (Depth == 256 && Width == 32) begin : gen_256x32
    `MDH_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else begin : gen_none
    $fatal(1, "mdh_sg13g2_2p: no SG13G2 two-port macro of %0d x %0d", Depth, Width);
  end
  `undef MDH_2P
endmodule
