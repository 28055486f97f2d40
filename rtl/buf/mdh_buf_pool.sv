// One pool of 32-bit words with a one-bit tag per word, on one single-port RAM
// pair; two ports share it: the engine's never waits, the DMA's takes the rest.
// WrFirst: 1 = receive (writes first), 0 = transmit (reads first). Read data
// and tag arrive two cycles after acceptance.
module mdh_buf_pool
  import mdh_pkg::*, mdh_cfg_pkg::*;
#(
  parameter bit WrFirst = 1'b1
) (
  input logic             clk_i,
  input logic             rst_ni,
        mdh_poolwr_if.snk wr,
        mdh_poolrd_if.snk rd
);
  localparam int unsigned TagDepth = PoolWords / 8;

  logic wr_fire, rd_fire;
  logic req_q, we_q, rd_q;
  logic [PoolAddrW-1:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] be_q;
  logic tag_q;
  logic [2:0] tag_bit_q;
  logic [31:0] ram_rdata, ram_wmask;
  logic [7:0] tag_rdata, tag_wmask;

  // Engine port never waits; the DMA port takes the cycles it leaves free.
  if (WrFirst) begin : gen_wr_first
    assign wr.ready = 1'b1;
    assign rd.ready = !wr.valid;
  end else begin : gen_rd_first
    assign rd.ready = 1'b1;
    assign wr.ready = !rd.valid;
  end

  assign wr_fire = wr.valid && wr.ready;
  assign rd_fire = rd.valid && rd.ready;

  // Register the access so RAM enables and addresses come from flops.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      we_q  <= 1'b0;
      rd_q  <= 1'b0;
    end else begin
      req_q <= wr_fire || rd_fire;
      we_q  <= wr_fire;
      rd_q  <= rd_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire || rd_fire) begin
      addr_q  <= wr_fire ? wr.addr : rd.addr;
      wdata_q <= wr.data;
      be_q    <= wr.be;
      tag_q   <= wr.tag;
    end
    if (rd_q) begin
      tag_bit_q <= addr_q[2:0];
    end
  end

  assign ram_wmask = {{8{be_q[3]}}, {8{be_q[2]}}, {8{be_q[1]}}, {8{be_q[0]}}};
  assign tag_wmask = 8'(1) << addr_q[2:0];

  mdh_ram_1p #(
    .Depth(PoolWords),
    .Width(32)
  ) u_data (
    .clk_i,
    .req_i  (req_q),
    .we_i   (we_q),
    .addr_i (addr_q),
    .wdata_i(wdata_q),
    .wmask_i(ram_wmask),
    .rdata_o(ram_rdata)
  );

  mdh_ram_1p #(
    .Depth(TagDepth),
    .Width(8)
  ) u_tag (
    .clk_i,
    .req_i  (req_q),
    .we_i   (we_q),
    .addr_i (addr_q[PoolAddrW-1:3]),
    .wdata_i({8{tag_q}}),
    .wmask_i(tag_wmask),
    .rdata_o(tag_rdata)
  );

  // Read data straight from the RAMs: the reader registers them.
  logic rvalid_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else begin
      rvalid_q <= rd_q;
    end
  end

  assign rd.rvalid = rvalid_q;
  assign rd.rdata  = ram_rdata;
  assign rd.rtag   = tag_rdata[tag_bit_q];
endmodule
