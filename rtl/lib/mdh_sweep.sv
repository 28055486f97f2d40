// Reset sweep: after reset, visits addresses 0..Depth-1, one per cycle, so a unit
// can initialise its RAMs (nothing relies on initial values); then done_o stays 1.
module mdh_sweep #(
  parameter  int unsigned Depth = 1024,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  output logic [AddrW-1:0] addr_o,
  output logic             done_o
);
  logic done_q;
  logic [AddrW-1:0] addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      addr_q <= '0;
    end else if (!done_q) begin
      addr_q <= addr_q + AddrW'(1);
      if (addr_q == AddrW'(Depth - 1)) done_q <= 1'b1;
    end
  end

  assign addr_o = addr_q;
  assign done_o = done_q;
endmodule
