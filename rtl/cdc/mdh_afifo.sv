// Asynchronous FIFO with Gray-coded pointers; Depth is a power of two >= 4.
// Storage is a flop array written in the write domain and read in the read domain.
module mdh_afifo #(
  parameter  int unsigned Width = 8,
  parameter  int unsigned Depth = 4,
  localparam int unsigned PtrW  = $clog2(Depth) + 1
) (
  input  logic             wr_clk_i,
  input  logic             wr_rst_ni,
  input  logic             wr_valid_i,
  output logic             wr_ready_o,
  input  logic [Width-1:0] wr_data_i,
  input  logic             rd_clk_i,
  input  logic             rd_rst_ni,
  output logic             rd_valid_o,
  input  logic             rd_ready_i,
  output logic [Width-1:0] rd_data_o
);
  localparam int unsigned AddrW = PtrW - 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_bin_q, wr_gray_q, wr_gray_in_rd;
  logic [PtrW-1:0] rd_bin_q, rd_gray_q, rd_gray_in_wr;
  logic [PtrW-1:0] wr_bin_d, rd_bin_d;
  logic wr_fire, rd_fire;

  function automatic logic [PtrW-1:0] bin2gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Write domain.
  // Full when the Gray pointers differ only in their two top bits.
  assign wr_ready_o = (wr_gray_q != {~rd_gray_in_wr[PtrW-1-:2], rd_gray_in_wr[PtrW-3:0]});
  assign wr_fire = wr_valid_i && wr_ready_o;
  assign wr_bin_d = wr_bin_q + PtrW'(wr_fire);

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin2gray(wr_bin_d);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_fire) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= wr_data_i;
    end
  end

  mdh_sync_2ff #(
    .Width(PtrW)
  ) u_sync_rd2wr (
    .clk_i  (wr_clk_i),
    .rst_ni (wr_rst_ni),
    .async_i(rd_gray_q),
    .sync_o (rd_gray_in_wr)
  );

  // Read domain.
  assign rd_valid_o = (rd_gray_q != wr_gray_in_rd);
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign rd_bin_d = rd_bin_q + PtrW'(rd_fire);
  assign rd_data_o = mem_q[rd_bin_q[AddrW-1:0]];

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin2gray(rd_bin_d);
    end
  end

  mdh_sync_2ff #(
    .Width(PtrW)
  ) u_sync_wr2rd (
    .clk_i  (rd_clk_i),
    .rst_ni (rd_rst_ni),
    .async_i(wr_gray_q),
    .sync_o (wr_gray_in_rd)
  );
endmodule
