// Receive channel configuration RAM (RX_CFG, RX_POOL per channel): read by the
// engine at R2; software gets the port in cycles the engine leaves free.
module mdh_rx_cfg
  import mdh_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         init_i,       // reset sweep: clear entry init_addr_i
  input  logic             [ChanW-1:0] init_addr_i,
  input  logic                         rd_en_i,
  input  logic             [ChanW-1:0] rd_addr_i,
  output rx_cfg_t                      rd_data_o,    // cycle after rd_en_i
         mdh_regbus_if.dev             bus
);
  localparam int unsigned W = $bits(rx_cfg_t);

  logic sw_go, sw_word;
  logic [ChanW-1:0] sw_chan;
  rx_cfg_t sw_wdata, sw_wmask, ram_rdata;
  logic ram_req, ram_we;
  logic [ChanW-1:0] ram_addr;
  logic [W-1:0] ram_wdata, ram_wmask;

  assign sw_word = bus.addr[0];
  assign sw_chan = bus.addr[ChanW:1];
  // The engine's read wins; the sweep holds the port until it ends.
  assign bus.gnt = bus.req && !rd_en_i && !init_i;
  assign sw_go   = bus.req && bus.gnt;

  // RX_CFG: [0] FCS32, [1] FRAME_EV, [29:16] MAX_LEN. RX_POOL: [9:0] BASE,
  // [20:10] UNITS, [26:22] THRESH. Each word writes only its own fields.
  always_comb begin
    sw_wdata = '0;
    sw_wmask = '0;
    if (!sw_word) begin
      sw_wdata.fcs32 = bus.wdata[0];
      sw_wdata.frame_ev = bus.wdata[1];
      sw_wdata.max_len = bus.wdata[29:16];
      sw_wmask.fcs32 = 1'b1;
      sw_wmask.frame_ev = 1'b1;
      sw_wmask.max_len = '1;
    end else begin
      sw_wdata.pool_base = bus.wdata[UnitW-1:0];
      sw_wdata.pool_units = bus.wdata[10+:UnitW+1];
      sw_wdata.thresh = bus.wdata[26:22];
      sw_wmask.pool_base = '1;
      sw_wmask.pool_units = '1;
      sw_wmask.thresh = '1;
    end
  end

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
      ram_wdata = sw_wdata;
      ram_wmask = sw_wmask;
    end
  end

  mdh_ram_1p #(
    .Depth(mdh_cfg_pkg::NumChannels),
    .Width(W)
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

  // Answer the cycle after the access; reads format the RAM word directly.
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

  always_comb begin
    bus.rdata = '0;
    if (ans_rd_q) begin
      if (!ans_word_q) begin
        bus.rdata[0] = ram_rdata.fcs32;
        bus.rdata[1] = ram_rdata.frame_ev;
        bus.rdata[29:16] = ram_rdata.max_len;
      end else begin
        bus.rdata[UnitW-1:0] = ram_rdata.pool_base;
        bus.rdata[10+:UnitW+1] = ram_rdata.pool_units;
        bus.rdata[26:22] = ram_rdata.thresh;
      end
    end
  end
  assign bus.rvalid = ans_q;
  assign bus.err = 1'b0;
endmodule
