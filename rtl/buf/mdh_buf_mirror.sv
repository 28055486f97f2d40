// One pointer mirror: a two-port RAM per channel, written by the pointer's owner,
// read by its peer; a read of the channel written in the same cycle returns the
// written value (the macro does not resolve that collision). Swept to 0 at reset.
module mdh_buf_mirror
  import mdh_pkg::*, mdh_cfg_pkg::*;
#(
  parameter int unsigned Width = 16
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             sweep_i,
  input  logic [ChanW-1:0] sweep_chan_i,
  input  logic             wr_en_i,
  input  logic [ChanW-1:0] wr_chan_i,
  input  logic [Width-1:0] wr_data_i,
  input  logic             rd_en_i,
  input  logic [ChanW-1:0] rd_chan_i,
  output logic [Width-1:0] rd_data_o
);
  logic ram_wr_en;
  logic [ChanW-1:0] ram_wr_addr;
  logic [Width-1:0] ram_wr_data, ram_rd_data;
  logic fwd_q;
  logic [Width-1:0] fwd_data_q;

  assign ram_wr_en   = sweep_i || wr_en_i;
  assign ram_wr_addr = sweep_i ? sweep_chan_i : wr_chan_i;
  assign ram_wr_data = sweep_i ? '0 : wr_data_i;

  mdh_ram_2p #(
    .Depth(NumChannels),
    .Width(Width)
  ) u_ram (
    .clk_i,
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_chan_i),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data),
    .wr_mask_i({Width{1'b1}})
  );

  // Same-cycle collision: keep the written word and select it for this read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_q <= 1'b0;
    end else if (rd_en_i) begin
      fwd_q <= ram_wr_en && (ram_wr_addr == rd_chan_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      fwd_data_q <= ram_wr_data;
    end
  end

  assign rd_data_o = fwd_q ? fwd_data_q : ram_rd_data;
endmodule
