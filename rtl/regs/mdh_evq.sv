// Event unit: round robin over the units' events into a 16-deep staging FIFO, the
// host event queue writer (fenced writes, several outstanding, EQ_PROD in order;
// none while CTRL.EQ_EN = 0), EQ_LOST and OVERFLOW accounting, IRQ_STATUS and
// interrupt coalescing.
module mdh_evq
  import mdh_pkg::*;
#(
  parameter int unsigned NumLost = 1  // lost-event strobes from the sources that cannot wait
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic               [NumLost-1:0] lost_i,        // a strobe per event a source dropped
  input  logic                             align_loss_i,  // pulse: a highway lost alignment
         mdh_stream_if.snk                 ev_hwy,
         mdh_stream_if.snk                 ev_rx_map,
         mdh_stream_if.snk                 ev_tx_map,
         mdh_stream_if.snk                 ev_rx,
         mdh_stream_if.snk                 ev_tx,
         mdh_stream_if.snk                 ev_dma,
         mdh_stream_if.snk                 ev_cmd,
         mdh_fence_if.src                  ev_wr,
         mdh_evq_regs_if.evq               regs,
  output logic                             irq_o
);
  localparam int unsigned NumSrc = 7;
  localparam int unsigned StageDepth = 16;
  localparam int unsigned PrescCycles = 80;  // 1 us at 80 MHz
  localparam int unsigned PrescW = $clog2(PrescCycles);

  typedef logic [NumSrc-1:0] src_vec_t;

  ////// Round robin into the staging FIFO //////
  // A full staging FIFO back-pressures the sources. The DMA and the command executor
  // wait; the engines, the highway bank and the maps drop what they cannot keep and
  // report it on lost_i, which counts as a drop here.
  src_vec_t src_valid, src_grant, rr_mask_q;
  event_t [NumSrc-1:0] src_data;
  event_t st_in, st_head;
  logic st_push, st_pop, st_empty, st_full;

  assign src_valid = {
    ev_cmd.valid,
    ev_dma.valid,
    ev_tx.valid,
    ev_rx.valid,
    ev_tx_map.valid,
    ev_rx_map.valid,
    ev_hwy.valid
  };
  assign src_data[0] = ev_hwy.data;
  assign src_data[1] = ev_rx_map.data;
  assign src_data[2] = ev_tx_map.data;
  assign src_data[3] = ev_rx.data;
  assign src_data[4] = ev_tx.data;
  assign src_data[5] = ev_dma.data;
  assign src_data[6] = ev_cmd.data;

  always_comb begin
    src_vec_t req;
    req       = ((src_valid & rr_mask_q) != '0) ? (src_valid & rr_mask_q) : src_valid;
    src_grant = req & (~req + 1'b1);  // lowest set bit
    st_in     = '0;
    for (int i = 0; i < int'(NumSrc); i++) begin
      if (src_grant[i]) begin
        st_in = src_data[i];
      end
    end
  end

  assign st_push         = (src_valid != '0) && !st_full;
  assign ev_hwy.ready    = src_grant[0] && !st_full;
  assign ev_rx_map.ready = src_grant[1] && !st_full;
  assign ev_tx_map.ready = src_grant[2] && !st_full;
  assign ev_rx.ready     = src_grant[3] && !st_full;
  assign ev_tx.ready     = src_grant[4] && !st_full;
  assign ev_dma.ready    = src_grant[5] && !st_full;
  assign ev_cmd.ready    = src_grant[6] && !st_full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_mask_q <= '0;
    end else if (st_push) begin
      rr_mask_q <= ~((src_grant << 1) - 1'b1);  // sources after the one granted first
    end
  end

  logic u_stage_valid;
  logic [$clog2(StageDepth + 1)-1:0] u_stage_count;
  logic unused_u_stage_count;
  assign unused_u_stage_count = &{1'b0, u_stage_count};  // full_o suffices here
  mdh_fifo #(
    .Width($bits(event_t)),
    .Depth(StageDepth)
  ) u_stage (
    .clk_i,
    .rst_ni,
    .push_i (st_push),
    .data_i (st_in),
    .full_o (st_full),
    .pop_i  (st_pop),
    .valid_o(u_stage_valid),
    .data_o (st_head),
    .count_o(u_stage_count)
  );
  assign st_empty = !u_stage_valid;

  ////// Events lost at the sources //////
  localparam int unsigned SrcLostW = $clog2(NumLost + 1);
  logic [SrcLostW-1:0] src_lost_q;
  logic src_lost;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_lost_q <= '0;
    end else begin
      src_lost_q <= SrcLostW'($countones(lost_i));
    end
  end
  assign src_lost = (src_lost_q != '0);

  ////// Queue writer //////
  logic [15:0] alloc_q, prod_q, lost_q, ovf_idx_q, ovf_n_q;
  logic lost_pend_q, ovf_out_q;
  logic wr_valid_q;
  logic [31:0] wr_addr_q, wr_data_q;
  logic wr_dep_valid_q;
  logic [TagW-1:0] wr_dep_tag_q;
  logic [16:0] qsize;
  logic [15:0] idx_mask, used;
  logic cfg_wr, load, space, hold, ovf_push, st_take, ev_write, ev_drop;
  logic done, hole, ovf_done, ovf_fail;

  assign cfg_wr   = regs.eq_cfg_wr;
  assign qsize    = 17'd1 << regs.eq_size;
  assign idx_mask = 16'(qsize - 17'd1);
  assign used     = alloc_q - regs.eq_cons;
  assign space    = ({1'b0, used} < qsize);
  assign load     = !wr_valid_q || ev_wr.ready;
  // After drops, the next entry written is the OVERFLOW event; wait while the
  // previous one is still unanswered, since its ERR would need a new report.
  assign hold     = lost_pend_q && ovf_out_q;
  assign ovf_push = load && !cfg_wr && regs.eq_en && lost_pend_q && !ovf_out_q && space;
  assign st_take  = load && !cfg_wr && !ovf_push && !hold && !st_empty;
  // While EQ_EN = 0 events are taken and counted, never written: no source waits.
  assign ev_write = st_take && space && regs.eq_en;
  assign ev_drop  = st_take && !(space && regs.eq_en);
  assign st_pop   = st_take;

  // Answers come one per accepted write, in order. EQ_BASE and EQ_SIZE are written
  // only with no write outstanding (EQ_BUSY = 0), so every answer is of this queue.
  assign done     = ev_wr.done_valid;
  assign hole     = done && ev_wr.done_err;
  assign ovf_done = done && ovf_out_q && (prod_q == ovf_idx_q);
  assign ovf_fail = ovf_done && ev_wr.done_err;

  // Host entry: [31] PHASE, [30:27] TYPE, [26] DIR, [25:16] CHAN, [15:0] INFO.
  function automatic logic [31:0] entry(ev_type_e ev_type, logic dir, logic [RegChanW-1:0] chan,
                                        logic [15:0] info, logic phase);
    return {phase, ev_type, dir, chan, info};
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      prod_q      <= '0;
      lost_q      <= '0;
      lost_pend_q <= 1'b0;
      ovf_out_q   <= 1'b0;
      ovf_idx_q   <= '0;
      ovf_n_q     <= '0;
      wr_valid_q  <= 1'b0;
    end else begin
      logic [17:0] lost_sum;
      if (cfg_wr) begin
        alloc_q   <= '0;
        prod_q    <= '0;
        ovf_out_q <= 1'b0;
      end else begin
        alloc_q <= alloc_q + 16'(ovf_push || ev_write);
        prod_q  <= prod_q + 16'(done);
        if (ovf_push) begin
          ovf_out_q <= 1'b1;
          ovf_idx_q <= alloc_q;
          ovf_n_q   <= lost_q;
        end else if (ovf_done) begin
          ovf_out_q <= 1'b0;
        end
      end
      // EQ_LOST: drops here and at the sources and holes count; an OVERFLOW written
      // takes its N off; a failed OVERFLOW gives its N back.
      lost_sum = 18'(ovf_push ? 16'd0 : lost_q) + 18'(ev_drop) + 18'(hole)
          + 18'(ovf_fail ? ovf_n_q : 16'd0) + 18'(src_lost_q);
      lost_q <= (lost_sum > 18'h0FFFF) ? 16'hFFFF : lost_sum[15:0];
      // A drop in the cycle of an OVERFLOW write is left for the next one.
      if (ev_drop || src_lost || ovf_fail) begin
        lost_pend_q <= 1'b1;
      end else if (ovf_push) begin
        lost_pend_q <= 1'b0;
      end
      if (load) begin
        wr_valid_q <= ovf_push || ev_write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      wr_addr_q <= {regs.eq_base + 30'(alloc_q & idx_mask), 2'b00};
      if (ovf_push) begin
        wr_data_q <= entry(EvOverflow, 1'b0, '0, lost_q, !alloc_q[regs.eq_size]);
        wr_dep_valid_q <= 1'b0;
        wr_dep_tag_q <= '0;
      end else begin
        wr_data_q <= entry(
            st_head.ev_type, st_head.dir, st_head.chan, st_head.info, !alloc_q[regs.eq_size]
        );
        wr_dep_valid_q <= st_head.fenced;
        wr_dep_tag_q <= st_head.fence_tag;
      end
    end
  end

  assign ev_wr.valid     = wr_valid_q;
  assign ev_wr.addr      = wr_addr_q;
  assign ev_wr.data      = wr_data_q;
  assign ev_wr.dep_valid = wr_dep_valid_q;
  assign ev_wr.dep_tag   = wr_dep_tag_q;

  ////// IRQ_STATUS and coalescing //////
  logic ovf_q, bus_err_q, loa_q, ev_level, irq_q;
  logic [PrescW-1:0] presc_q;
  logic [15:0] timer_q, pending, count_thr;

  assign pending = prod_q - regs.eq_cons;
  assign count_thr = (regs.coal_count == '0) ? 16'd1 : regs.coal_count;
  assign ev_level = (pending >= count_thr)
      || ((pending != '0) && (regs.coal_time != '0) && (timer_q >= regs.coal_time));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_q     <= 1'b0;
      bus_err_q <= 1'b0;
      loa_q     <= 1'b0;
      presc_q   <= '0;
      timer_q   <= '0;
      irq_q     <= 1'b0;
    end else begin
      // Sticky: a new cause wins over a clear in the same cycle.
      ovf_q     <= (ovf_q && !regs.irq_w1c[1]) || ev_drop || src_lost;
      bus_err_q <= (bus_err_q && !regs.irq_w1c[2]) || (done && ev_wr.done_err);
      // LOA from the highway bank's loss pulse, not the event: its event may be dropped.
      loa_q     <= (loa_q && !regs.irq_w1c[3]) || align_loss_i;
      // The timer measures from the first unacknowledged event; writing EQ_CONS restarts it.
      if (cfg_wr || regs.eq_cons_wr || (pending == '0)) begin
        presc_q <= '0;
        timer_q <= '0;
      end else if (presc_q == PrescW'(PrescCycles - 1)) begin
        presc_q <= '0;
        if (timer_q != '1) begin
          timer_q <= timer_q + 16'd1;
        end
      end else begin
        presc_q <= presc_q + 1'b1;
      end
      irq_q <= ({loa_q, bus_err_q, ovf_q, ev_level} & regs.irq_enable) != '0;
    end
  end

  assign regs.eq_prod    = prod_q;
  assign regs.eq_busy    = wr_valid_q || (alloc_q != prod_q);
  assign regs.eq_lost    = lost_q;
  assign regs.irq_status = {loa_q, bus_err_q, ovf_q, ev_level};
  assign irq_o           = irq_q;

  wire unused_irq_w1c = &{1'b0, regs.irq_w1c[0]};
endmodule
