// Two-port RAM, behavioural body: port A reads, port B writes (bit mask), read
// data one cycle after the request, no reset. A read of the address written in
// the same cycle returns inverted data, as the macro gives no defined value.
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
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
    if (rd_en_i) begin
      rd_data_q <= (wr_en_i && wr_addr_i == rd_addr_i) ? ~mem_q[rd_addr_i] : mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;
endmodule
