// Per-channel configuration RAM of two register words (e.g. RX_CFG, RX_POOL):
// read by an engine every byte; software gets the port in cycles it leaves free.
module mdh_chan_cfg
  import mdh_pkg::*;
#(
  parameter logic [31:0] Word0Mask = '1,  // writable bits of word 0 (others read 0)
  parameter logic [31:0] Word1Mask = '1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         init_i,       // reset sweep: clear entry init_addr_i
  input  logic             [ChanW-1:0] init_addr_i,
  input  logic                         rd_en_i,
  input  logic             [ChanW-1:0] rd_addr_i,
  output logic             [     63:0] rd_data_o,    // {word 1, word 0}, the cycle after rd_en_i
         mdh_regbus_if.dev             bus           // word address {chan, word}
);
  logic sw_go, sw_word;
  logic [ChanW-1:0] sw_chan;
  logic ram_req, ram_we;
  logic [ChanW-1:0] ram_addr;
  logic [63:0] ram_wdata, ram_wmask, ram_rdata;

  assign sw_word = bus.addr[0];
  assign sw_chan = bus.addr[ChanW:1];
  // The engine's read wins; the sweep holds the port until it ends.
  assign bus.gnt = bus.req && !rd_en_i && !init_i;
  assign sw_go   = bus.req && bus.gnt;

  always_comb begin
    ram_req = rd_en_i;
    ram_we = 1'b0;
    ram_addr = rd_addr_i;
    ram_wdata = '0;
    ram_wmask = '1;
    if (init_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr_i;
    end else if (sw_go) begin
      ram_req = 1'b1;
      ram_we = bus.we;
      ram_addr = sw_chan;
      // Each word writes only its own half.
      ram_wdata = {bus.wdata & Word1Mask, bus.wdata & Word0Mask};
      ram_wmask = sw_word ? {Word1Mask, 32'h0} : {32'h0, Word0Mask};
    end
  end

  mdh_ram_1p #(
    .Depth(mdh_cfg_pkg::NumChannels),
    .Width(64)
  ) u_ram (
    .clk_i,
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .wmask_i(ram_wmask),
    .rdata_o(ram_rdata)
  );
  assign rd_data_o = ram_rdata;

  // Answer the cycle after the access.
  logic ans_q, ans_rd_q, ans_word_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ans_q <= 1'b0;
    end else begin
      ans_q <= sw_go;
    end
  end
  always_ff @(posedge clk_i) begin
    if (sw_go) begin
      ans_rd_q   <= !bus.we;
      ans_word_q <= sw_word;
    end
  end

  assign bus.rvalid = ans_q;
  assign bus.rdata = !ans_rd_q ? '0 : (ans_word_q ? (ram_rdata[63:32] & Word1Mask)
                                                  : (ram_rdata[31:0] & Word0Mask));
  assign bus.err = 1'b0;
endmodule
