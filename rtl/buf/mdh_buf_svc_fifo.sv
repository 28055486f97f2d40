// Service request FIFO of one direction: NumChannels channel numbers in a
// two-port RAM behind a two-entry output buffer. Each channel is in it at most
// once, so a push never finds it full (asserted by the checker).
module mdh_buf_svc_fifo
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [ChanW-1:0] push_chan_i,
  output logic             pop_valid_o,
  output logic [ChanW-1:0] pop_chan_o,
  input  logic             pop_ready_i
);
  localparam int unsigned CntW = ChanW + 1;

  logic [ChanW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CntW-1:0] ram_cnt_q;
  logic rd_infl_q;
  logic [1:0] ob_cnt_q;
  logic [ChanW-1:0] ob_q[2];
  logic [ChanW-1:0] ram_rd_data;
  logic pop_fire, bypass, ram_push, ram_rd;
  logic [1:0] ob_after_pop;

  assign pop_fire = pop_valid_o && pop_ready_i;
  assign ob_after_pop = ob_cnt_q - {1'b0, pop_fire};
  // A push goes straight to the output buffer only when nothing older is in
  // the RAM or on its way out of it.
  assign bypass = push_i && (ram_cnt_q == '0) && !rd_infl_q && (ob_after_pop != 2'd2);
  assign ram_push = push_i && !bypass;
  // Read ahead while the output buffer has room for the word in flight.
  assign ram_rd = (ram_cnt_q != '0) && ({1'b0, ob_cnt_q} + {2'b0, rd_infl_q} < 3'd2);

  mdh_ram_2p #(
    .Depth(NumChannels),
    .Width(ChanW)
  ) u_ram (
    .clk_i,
    .rd_en_i  (ram_rd),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (ram_push),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(push_chan_i),
    .wr_mask_i({ChanW{1'b1}})
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      ram_cnt_q <= '0;
      rd_infl_q <= 1'b0;
      ob_cnt_q  <= '0;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= wr_ptr_q + ChanW'(1);
      end
      if (ram_rd) begin
        rd_ptr_q <= rd_ptr_q + ChanW'(1);
      end
      ram_cnt_q <= ram_cnt_q + CntW'(ram_push) - CntW'(ram_rd);
      rd_infl_q <= ram_rd;
      ob_cnt_q  <= ob_after_pop + 2'(rd_infl_q) + 2'(bypass);
    end
  end

  // Output buffer: shift on pop, then append the RAM word or the bypassed push.
  always_ff @(posedge clk_i) begin
    if (pop_fire) begin
      ob_q[0] <= ob_q[1];
    end
    if (rd_infl_q || bypass) begin
      if (ob_after_pop == 2'd0) begin
        ob_q[0] <= rd_infl_q ? ram_rd_data : push_chan_i;
      end else begin
        ob_q[1] <= rd_infl_q ? ram_rd_data : push_chan_i;
      end
    end
  end

  assign pop_valid_o = ob_cnt_q != 2'd0;
  assign pop_chan_o  = ob_q[0];
endmodule
