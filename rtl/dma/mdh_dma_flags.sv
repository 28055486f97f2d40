// Per-channel DMA flags of both directions, in flops because commands change
// them while a service of the channel is in flight: error (cancels queued
// work), bus error (error that only a reset clears), halt (no descriptor fetch),
// kick (descriptors given), and the one pending step.
module mdh_dma_flags
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // Lookup and update for the S1 item.
  input logic dir_i,
  input logic [ChanW-1:0] chan_i,
  output logic err_o,
  output logic halt_o,
  output logic kick_o,
  output logic berr_o,
  output dma_pend_e pend_o,
  input logic set_err_i,
  input logic clr_err_i,
  input logic set_halt_i,
  input logic clr_halt_i,
  input logic set_kick_i,
  input logic clr_kick_i,
  input logic clr_berr_i,
  input logic pend_wr_i,  // the pending step is answered or replaced
  input dma_pend_e pend_i,
  // ERR seen by the master.
  input logic bus_err_i,
  input logic bus_err_dir_i,
  input logic [ChanW-1:0] bus_err_chan_i,
  output logic [1:0][NumChannels-1:0] err_bits_o
);
  logic [1:0][NumChannels-1:0] err_q, halt_q, kick_q, berr_q;
  // Packed, so synthesis keeps them as flops: the reset clears every entry at once.
  dma_pend_e [1:0][NumChannels-1:0] pend_q;

  assign err_o      = err_q[dir_i][chan_i];
  assign halt_o     = halt_q[dir_i][chan_i];
  assign kick_o     = kick_q[dir_i][chan_i];
  assign berr_o     = berr_q[dir_i][chan_i];
  assign pend_o     = pend_q[dir_i][chan_i];
  assign err_bits_o = err_q;

  // Channels leave reset halted: nothing is fetched before the first start.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_q  <= '0;
      halt_q <= '1;
      kick_q <= '0;
      berr_q <= '0;
      pend_q <= {2 * NumChannels{PendNone}};
    end else begin
      if (clr_err_i) begin
        err_q[dir_i][chan_i] <= 1'b0;
      end
      if (set_err_i) begin
        err_q[dir_i][chan_i] <= 1'b1;
      end
      if (clr_berr_i) begin
        berr_q[dir_i][chan_i] <= 1'b0;
      end
      if (bus_err_i) begin
        err_q[bus_err_dir_i][bus_err_chan_i]  <= 1'b1;
        berr_q[bus_err_dir_i][bus_err_chan_i] <= 1'b1;
      end
      if (clr_halt_i) begin
        halt_q[dir_i][chan_i] <= 1'b0;
      end
      if (set_halt_i) begin
        halt_q[dir_i][chan_i] <= 1'b1;
      end
      if (clr_kick_i) begin
        kick_q[dir_i][chan_i] <= 1'b0;
      end
      if (set_kick_i) begin
        kick_q[dir_i][chan_i] <= 1'b1;
      end
      if (pend_wr_i) begin
        pend_q[dir_i][chan_i] <= pend_i;
      end
    end
  end
endmodule
