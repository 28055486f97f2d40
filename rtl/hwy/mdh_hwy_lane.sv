// One highway: receive and transmit shifters on the bit clock, frame-pulse check,
// the three asynchronous FIFOs and status crossings to the core clock, and the
// reset handshake that releases their core halves after the highway half.
module mdh_hwy_lane
  import mdh_pkg::*;
#(
  parameter bit TxEnable = 1'b1  // 0: send all ones and issue no transmit requests
) (
  // Core domain.
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           enable_i,
  input  logic           force_hunt_i,
  output logic           rx_valid_o,
  input  logic           rx_ready_i,
  output rx_word_t       rx_data_o,
  output logic           req_valid_o,
  input  logic           req_ready_i,
  output tx_req_t        req_data_o,
  input  logic           byte_valid_i,
  output logic           byte_ready_o,
  input  logic     [7:0] byte_data_i,
  output logic           aligned_o,
  output logic           fp_err_o,      // pulse: a bad frame was judged
  output logic           txf_ufl_o,     // pulse: a byte was missing at its load edge
  output logic           lane_up_o,     // the highway half has been reset
  // Bit-clock domain.
  input  logic           rst_async_ni,
  input  logic           hw_clk_i,
  input  logic           hw_fp_i,
  input  logic           hw_rxd_i,
  output logic           hw_txd_o
);
  localparam int unsigned PosW = SlotW + 3;
  localparam int unsigned PendW = 2;
  localparam int unsigned ReqW = SlotW + 2;  // tx_req_t without fill: slot, frame_start, line_ok

  logic hw_rst_n;
  logic lane_up, lane_rst_n_q;
  logic fp_s, rxd_s;  // line inputs sampled on the rising edge
  logic enable_s, force_hunt_s;
  logic [PosW-1:0] pos, pos_next;
  logic jump, aligned, aligned_next, fp_err;
  logic tx_busy;

  mdh_rst_sync u_rst_sync (
    .clk_i (hw_clk_i),
    .rst_ni(rst_async_ni),
    .rst_no(hw_rst_n)
  );

  // The core halves leave reset only after the highway half has been reset, so
  // they never synchronise pointers of a highway half whose clock has not run yet.
  // hw_rst_n falls only with rst_async_ni, which resets the core as well.
  mdh_sync_2ff u_sync_up (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .async_i(hw_rst_n),
    .sync_o (lane_up)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lane_rst_n_q <= 1'b0;
    end else begin
      lane_rst_n_q <= lane_up;
    end
  end

  assign lane_up_o = lane_up;

  always_ff @(posedge hw_clk_i) begin
    if (!hw_rst_n) begin
      fp_s  <= 1'b0;
      rxd_s <= 1'b1;
    end else begin
      fp_s  <= hw_fp_i;
      rxd_s <= hw_rxd_i;
    end
  end

  mdh_sync_2ff #(
    .Width(2)
  ) u_sync_ctl (
    .clk_i  (hw_clk_i),
    .rst_ni (hw_rst_n),
    .async_i({enable_i, force_hunt_i}),
    .sync_o ({enable_s, force_hunt_s})
  );

  mdh_hwy_align u_align (
    .clk_i         (hw_clk_i),
    .rst_ni        (hw_rst_n),
    .fp_i          (fp_s),
    .force_hunt_i  (force_hunt_s),
    .tx_busy_i     (tx_busy),
    .pos_o         (pos),
    .pos_next_o    (pos_next),
    .jump_o        (jump),
    .aligned_o     (aligned),
    .aligned_next_o(aligned_next),
    .fp_err_o      (fp_err)
  );

  ////// Receive: bytes (line bit 0 in bit 0), four slots per word //////
  logic [6:0] rx_sr_q;  // the last seven bits, oldest in bit 0
  logic [7:0] rx_byte;
  logic [3:0][7:0] word_bytes_q;
  logic [GroupW-1:0] word_group_q;
  logic word_aligned_q, word_push_q;
  logic byte_last, word_last;
  logic [1:0] byte_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_wr_ready;  // never low at a push (the core drains in 0.8 us): asserted by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  rx_word_t rx_wr_data;

  assign rx_byte   = {rxd_s, rx_sr_q};
  assign byte_last = (pos[2:0] == 3'd7);
  assign byte_idx  = pos[4:3];
  assign word_last = byte_last && (byte_idx == 2'd3);

  always_ff @(posedge hw_clk_i) begin
    if (!hw_rst_n) begin
      rx_sr_q        <= '1;
      word_bytes_q   <= '1;
      word_group_q   <= '0;
      word_aligned_q <= 1'b0;
      word_push_q    <= 1'b0;
    end else begin
      rx_sr_q     <= rx_byte[7:1];
      word_push_q <= word_last;
      if (byte_last) begin
        word_bytes_q[byte_idx] <= rx_byte;
      end
      if (word_last) begin
        word_group_q   <= pos[PosW-1:5];
        word_aligned_q <= aligned;  // ALIGNED is entered only at a word boundary
      end
    end
  end

  assign rx_wr_data.group       = word_group_q;
  assign rx_wr_data.frame_start = (word_group_q == '0);
  assign rx_wr_data.aligned     = word_aligned_q;
  // A word not received wholly while ALIGNED is all ones (alignment lost mid-word).
  assign rx_wr_data.bytes       = word_aligned_q ? word_bytes_q : '1;

  mdh_afifo #(
    .Width($bits(rx_word_t)),
    .Depth(4)
  ) u_rx_fifo (
    .wr_clk_i  (hw_clk_i),
    .wr_rst_ni (hw_rst_n),
    .wr_valid_i(word_push_q),
    .wr_ready_o(rx_wr_ready),
    .wr_data_i (rx_wr_data),
    .rd_clk_i  (clk_i),
    .rd_rst_ni (lane_rst_n_q),
    .rd_valid_o(rx_valid_o),
    .rd_ready_i(rx_ready_i),
    .rd_data_o (rx_data_o)
  );

  ////// Transmit: request slot s+1 at bit 0 of slot s, load at bit 0 of s+1 //////
  logic [7:0] tx_sr_q, tx_sr_d, tx_byte;
  logic txd_q, txd_d;
  logic expect_q, expect_d;  // a byte was requested for the slot launched next
  logic resync_q, resync_d;  // after a jump or underflow: discard until balanced
  logic [PendW-1:0] pend_q, pend_d;  // requests pushed minus bytes popped
  logic load, ufl, resume, pop, push, push_fire;
  logic ufl_tgl_q, fp_err_tgl_q;
  logic req_wr_ready, byte_rd_valid;
  logic [7:0] byte_rd_data;
  logic [SlotW-1:0] req_slot;
  logic req_frame_start, req_line_ok;
  logic [ ReqW-1:0] req_rd_line;
  logic [SlotW-1:0] load_slot;

  assign load      = (pos_next[2:0] == 3'd0);
  assign load_slot = pos_next[PosW-1:3];
  assign ufl       = load && expect_q && !byte_rd_valid;
  // Requests resume at a slot boundary once every stale byte has been discarded.
  assign resume    = resync_q && load && (pend_q == '0);
  assign resync_d  = jump || ufl || (resync_q && !resume);
  assign pop       = resync_q ? byte_rd_valid : (load && expect_q && byte_rd_valid);
  assign push      = TxEnable && load && !resync_d;
  assign push_fire = push && req_wr_ready;
  assign pend_d    = pend_q + PendW'(push_fire) - PendW'(pop);
  assign tx_busy   = resync_q && (pend_q != '0);

  always_comb begin
    expect_d = expect_q;
    if (jump) begin
      expect_d = 1'b0;  // the byte requested for the old phase is stale
    end else if (load) begin
      expect_d = push_fire;
    end
  end

  assign req_slot = load_slot + SlotW'(1);
  assign req_frame_start = (load_slot == SlotW'(mdh_cfg_pkg::NumSlots - 1));
  // The engine starts no frame into a slot that will not reach the line.
  assign req_line_ok = aligned_next && enable_s;

  // Substitute all ones while not ALIGNED, disabled, or with no byte for the slot.
  assign tx_byte = (TxEnable && expect_q && byte_rd_valid && aligned_next && enable_s)
      ? byte_rd_data : 8'hFF;

  always_comb begin
    if (load) begin
      txd_d   = tx_byte[0];
      tx_sr_d = {1'b1, tx_byte[7:1]};
    end else begin
      txd_d   = tx_sr_q[0];
      tx_sr_d = {1'b1, tx_sr_q[7:1]};
    end
  end

  always_ff @(posedge hw_clk_i) begin
    if (!hw_rst_n) begin
      txd_q        <= 1'b1;
      tx_sr_q      <= '1;
      expect_q     <= 1'b0;
      resync_q     <= 1'b0;
      pend_q       <= '0;
      ufl_tgl_q    <= 1'b0;
      fp_err_tgl_q <= 1'b0;
    end else begin
      txd_q        <= txd_d;
      tx_sr_q      <= tx_sr_d;
      expect_q     <= expect_d;
      resync_q     <= resync_d;
      pend_q       <= pend_d;
      ufl_tgl_q    <= ufl_tgl_q ^ ufl;
      fp_err_tgl_q <= fp_err_tgl_q ^ fp_err;
    end
  end

  assign hw_txd_o = txd_q;

  // Requests from the line are never fill requests: the FIFO carries the line fields only.
  mdh_afifo #(
    .Width(ReqW),
    .Depth(4)
  ) u_req_fifo (
    .wr_clk_i  (hw_clk_i),
    .wr_rst_ni (hw_rst_n),
    .wr_valid_i(push),
    .wr_ready_o(req_wr_ready),
    .wr_data_i ({req_slot, req_frame_start, req_line_ok}),
    .rd_clk_i  (clk_i),
    .rd_rst_ni (lane_rst_n_q),
    .rd_valid_o(req_valid_o),
    .rd_ready_i(req_ready_i),
    .rd_data_o (req_rd_line)
  );

  assign req_data_o = '{
          slot: req_rd_line[ReqW-1:2],
          frame_start: req_rd_line[1],
          line_ok: req_rd_line[0],
          fill: 1'b0
      };

  mdh_afifo #(
    .Width(8),
    .Depth(4)
  ) u_byte_fifo (
    .wr_clk_i  (clk_i),
    .wr_rst_ni (lane_rst_n_q),
    .wr_valid_i(byte_valid_i),
    .wr_ready_o(byte_ready_o),
    .wr_data_i (byte_data_i),
    .rd_clk_i  (hw_clk_i),
    .rd_rst_ni (hw_rst_n),
    .rd_valid_o(byte_rd_valid),
    .rd_ready_i(pop),
    .rd_data_o (byte_rd_data)
  );

  ////// Status to the core //////
  logic [2:0] status_sync;
  logic ufl_tgl_prev_q, fp_err_tgl_prev_q;

  mdh_sync_2ff #(
    .Width(3)
  ) u_sync_status (
    .clk_i  (clk_i),
    .rst_ni (lane_rst_n_q),
    .async_i({aligned, ufl_tgl_q, fp_err_tgl_q}),
    .sync_o (status_sync)
  );

  always_ff @(posedge clk_i) begin
    if (!lane_rst_n_q) begin
      ufl_tgl_prev_q    <= 1'b0;
      fp_err_tgl_prev_q <= 1'b0;
    end else begin
      ufl_tgl_prev_q    <= status_sync[1];
      fp_err_tgl_prev_q <= status_sync[0];
    end
  end

  assign aligned_o = status_sync[2];
  assign txf_ufl_o = status_sync[1] ^ ufl_tgl_prev_q;
  assign fp_err_o  = status_sync[0] ^ fp_err_tgl_prev_q;
endmodule
