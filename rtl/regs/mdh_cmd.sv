// Command executor (doc/architecture.rst, Commands): orders start, stop, abort and
// reset per channel and direction through a state RAM entry each, one event per
// cycle through a read-modify-write pipeline with forwarding, and posts CMD_DONE.
module mdh_cmd
  import mdh_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
        mdh_stream_if.snk cmd,
        mdh_stream_if.src rx_tok,
        mdh_stream_if.src tx_tok,
        mdh_stream_if.snk rx_tok_done,
        mdh_stream_if.snk tx_tok_done,
        mdh_stream_if.src dma_cmd,
        mdh_stream_if.snk dma_done,
        mdh_stream_if.src ev
);
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;
  localparam int unsigned EntW = $bits(cmd_ent_t);
  localparam int unsigned OutDepth = 8;  // token and DMA queues
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned PostDepth = 16;  // CMD_DONE queue: two per event in flight
  localparam int unsigned PostCntW = $clog2(PostDepth + 1);

  // Events, in priority order: completions never wait for a launch, so the engines
  // and the DMA always drain; launches wait for their queues; commands come last.
  typedef enum logic [2:0] {
    EvTokDone = 3'd0,
    EvDmaDone = 3'd1,
    EvLaunch  = 3'd2,
    EvCmd     = 3'd3
  } ev_kind_e;

  typedef struct packed {
    ev_kind_e         kind;
    cmd_op_e          op;
    dma_op_e          dma_op;
    logic             dir;
    logic [ChanW-1:0] chan;
  } item_t;

  typedef struct packed {
    cmd_op_e          op;
    cmd_result_e      res;
    logic             dir;
    logic [ChanW-1:0] chan;
  } post_t;

  // An entry result on its way into the RAM, for forwarding.
  typedef struct packed {
    logic             valid;
    logic             dir;
    logic [ChanW-1:0] chan;
    cmd_ent_t         ent;
  } fwd_t;

  ////// Reset sweep of the state RAM //////
  logic init_q;
  logic [ChanW-1:0] sweep_addr;

  mdh_sweep #(
    .Depth(C)
  ) u_sweep (
    .clk_i,
    .rst_ni,
    .addr_o(sweep_addr),
    .done_o(init_q)
  );

  ////// E0: take one event //////
  logic s0_valid_q, s1_valid_q, s2_valid_q;
  item_t s0_q, s1_q, s2_q;
  logic [OutCntW-1:0] rx_tok_cnt, tx_tok_cnt, dma_cnt;
  logic [PostCntW-1:0] post_cnt;
  logic [OutCntW:0] n_flight;
  logic post_ok, dma_ok, rx_tok_ok, tx_tok_ok, kick_done;
  logic lq_rx_valid, lq_tx_valid, lq_rx_ready, lq_tx_ready;
  logic [ChanW-1:0] lq_rx_chan, lq_tx_chan;
  logic take_rx, take_tx, take_dma, take_lq_rx, take_lq_tx, take_cmd, take;
  fwd_t w0_q, w1_q, w2_q;
  item_t e0_item;

  // Every event in E1..E3 may still push two CMD_DONE events and one launch.
  assign n_flight = (OutCntW + 1)'(s0_valid_q) + (OutCntW + 1)'(s1_valid_q)
      + (OutCntW + 1)'(s2_valid_q) + (OutCntW + 1)'(1);
  assign post_ok = init_q && ((PostCntW + 1)'(post_cnt) + (PostCntW + 1)'({n_flight, 1'b0})
      <= (PostCntW + 1)'(PostDepth));
  assign dma_ok = ((OutCntW + 1)'(dma_cnt) + n_flight) <= (OutCntW + 1)'(OutDepth);
  assign rx_tok_ok = ((OutCntW + 1)'(rx_tok_cnt) + n_flight) <= (OutCntW + 1)'(OutDepth);
  assign tx_tok_ok = ((OutCntW + 1)'(tx_tok_cnt) + n_flight) <= (OutCntW + 1)'(OutDepth);

  // A kick's answer is not waited for or counted: dropped here.
  assign kick_done = dma_done.valid && (dma_done.data.op == DmaKick);

  // The first event that is valid and has room, in priority order; a launch that
  // finds its queue full waits without holding up the others.
  logic lq_tx_first_q, lq_rx_ok, lq_tx_ok;

  assign lq_rx_ok = lq_rx_valid && rx_tok_ok && dma_ok;
  assign lq_tx_ok = lq_tx_valid && tx_tok_ok && dma_ok;

  always_comb begin
    take_rx = post_ok && rx_tok_done.valid;
    take_tx = post_ok && !rx_tok_done.valid && tx_tok_done.valid;
    take_dma = post_ok && !rx_tok_done.valid && !tx_tok_done.valid && dma_done.valid && !kick_done;
    take_lq_rx = 1'b0;
    take_lq_tx = 1'b0;
    take_cmd = 1'b0;
    if (post_ok && !rx_tok_done.valid && !tx_tok_done.valid && !(dma_done.valid && !kick_done))
    begin
      // The two launch FIFOs take turns.
      if (lq_rx_ok && (!lq_tx_ok || !lq_tx_first_q)) begin
        take_lq_rx = 1'b1;
      end else if (lq_tx_ok) begin
        take_lq_tx = 1'b1;
      end else begin
        take_cmd = cmd.valid && dma_ok;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lq_tx_first_q <= 1'b0;
    end else if (take_lq_rx || take_lq_tx) begin
      lq_tx_first_q <= take_lq_rx;
    end
  end

  assign take = take_rx || take_tx || take_dma || take_lq_rx || take_lq_tx || take_cmd;
  assign rx_tok_done.ready = take_rx;
  assign tx_tok_done.ready = take_tx;
  assign dma_done.ready = take_dma || kick_done;
  assign lq_rx_ready = take_lq_rx;
  assign lq_tx_ready = take_lq_tx;
  assign cmd.ready = take_cmd;

  always_comb begin
    e0_item = '{
        kind: EvCmd,
        op: cmd.data.op,
        dma_op: DmaKick,
        dir: cmd.data.dir,
        chan: cmd.data.chan
    };
    if (take_rx || take_tx) begin
      e0_item.kind = EvTokDone;
      e0_item.op   = take_rx ? rx_tok_done.data.op : tx_tok_done.data.op;
      e0_item.dir  = take_tx;
      e0_item.chan = take_rx ? rx_tok_done.data.chan : tx_tok_done.data.chan;
    end else if (take_dma) begin
      e0_item.kind   = EvDmaDone;
      e0_item.dma_op = dma_done.data.op;
      e0_item.dir    = dma_done.data.dir;
      e0_item.chan   = dma_done.data.chan;
    end else if (take_lq_rx || take_lq_tx) begin
      e0_item.kind = EvLaunch;
      e0_item.dir  = take_lq_tx;
      e0_item.chan = take_lq_tx ? lq_tx_chan : lq_rx_chan;
    end
  end

  ////// E1: state RAM read; E2: RAM word into a flop //////
  // One RAM per direction, so a write of one direction never meets a read of the
  // other (the macro gives no defined read of an address written in the same cycle).
  logic [1:0][EntW-1:0] ram_rdata;
  cmd_ent_t s2_ram_ent;
  logic [ChanW-1:0] ram_wr_addr;
  cmd_ent_t ram_wr_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= take;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_q <= e0_item;
    s1_q <= s0_q;
    s2_q <= s1_q;
    s2_ram_ent <= cmd_ent_t'(ram_rdata[s1_q.dir]);
  end

  assign ram_wr_addr = init_q ? w0_q.chan : sweep_addr;
  assign ram_wr_data = init_q ? w0_q.ent : '0;  // swept: nothing running, nothing held

  for (genvar d = 0; d < 2; d++) begin : gen_state
    mdh_ram_2p #(
      .Depth(C),
      .Width(EntW)
    ) u_state (
      .clk_i,
      .rd_en_i  (s0_valid_q && (s0_q.dir == 1'(d))),
      .rd_addr_i(s0_q.chan),
      .rd_data_o(ram_rdata[d]),
      .wr_en_i  (!init_q || (w0_q.valid && (w0_q.dir == 1'(d)))),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .wr_mask_i({EntW{1'b1}})
    );
  end

  ////// E3: forwarding, update, launches and posts //////
  // The RAM is read in E1 and written two cycles after E3, so an event misses the
  // results of up to three older events of its entry: the write register W0 and the
  // two words written before (W1, W2); the one in W2 was written in its read cycle.
  cmd_ent_t s2_ent, s2_ent_new;
  logic s2_wr, s2_lq, s2_tok, s2_dma;
  dma_op_e s2_dma_op;
  logic [1:0] s2_post_n;
  cmd_op_e s2_post0_op, s2_post1_op;
  cmd_result_e s2_post0_res;

  function automatic logic fwd_hit(logic valid, logic wdir, logic [ChanW-1:0] wchan, logic dir,
                                   logic [ChanW-1:0] chan);
    return valid && (wdir == dir) && (wchan == chan);
  endfunction

  // Nearest older result first.
  assign s2_ent = fwd_hit(
      w0_q.valid, w0_q.dir, w0_q.chan, s2_q.dir, s2_q.chan
  ) ? w0_q.ent : fwd_hit(
      w1_q.valid, w1_q.dir, w1_q.chan, s2_q.dir, s2_q.chan
  ) ? w1_q.ent : fwd_hit(
      w2_q.valid, w2_q.dir, w2_q.chan, s2_q.dir, s2_q.chan
  ) ? w2_q.ent : s2_ram_ent;

  mdh_cmd_step u_step (
    .is_cmd_i   (s2_valid_q && (s2_q.kind == EvCmd)),
    .is_tok_i   (s2_valid_q && (s2_q.kind == EvTokDone)),
    .is_dma_i   (s2_valid_q && (s2_q.kind == EvDmaDone)),
    .is_launch_i(s2_valid_q && (s2_q.kind == EvLaunch)),
    .op_i       (s2_q.op),
    .dma_op_i   (s2_q.dma_op),
    .dir_i      (s2_q.dir),
    .ent_i      (s2_ent),
    .ent_o      (s2_ent_new),
    .wr_o       (s2_wr),
    .lq_o       (s2_lq),
    .tok_o      (s2_tok),
    .dma_o      (s2_dma),
    .dma_op_o   (s2_dma_op),
    .post_n_o   (s2_post_n),
    .post0_op_o (s2_post0_op),
    .post0_res_o(s2_post0_res),
    .post1_op_o (s2_post1_op)
  );

  ////// W0: RAM write and launch FIFO push, from flops //////
  logic w0_lq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w0_q.valid <= 1'b0;
      w1_q.valid <= 1'b0;
      w2_q.valid <= 1'b0;
      w0_lq_q    <= 1'b0;
    end else begin
      w0_q.valid <= s2_valid_q && s2_wr;
      w1_q.valid <= w0_q.valid;
      w2_q.valid <= w1_q.valid;
      w0_lq_q    <= s2_valid_q && s2_lq;
    end
  end

  always_ff @(posedge clk_i) begin
    w0_q.dir  <= s2_q.dir;
    w0_q.chan <= s2_q.chan;
    w0_q.ent  <= s2_ent_new;
    w1_q.dir  <= w0_q.dir;
    w1_q.chan <= w0_q.chan;
    w1_q.ent  <= w0_q.ent;
    w2_q.dir  <= w1_q.dir;
    w2_q.chan <= w1_q.chan;
    w2_q.ent  <= w1_q.ent;
  end

  // Each entry is in the launch FIFO of its direction at most once (queued), so a
  // FIFO of NumChannels never overflows.
  mdh_buf_svc_fifo u_lq_rx (
    .clk_i,
    .rst_ni,
    .push_i     (w0_lq_q && !w0_q.dir),
    .push_chan_i(w0_q.chan),
    .pop_valid_o(lq_rx_valid),
    .pop_chan_o (lq_rx_chan),
    .pop_ready_i(lq_rx_ready)
  );

  mdh_buf_svc_fifo u_lq_tx (
    .clk_i,
    .rst_ni,
    .push_i     (w0_lq_q && w0_q.dir),
    .push_chan_i(w0_q.chan),
    .pop_valid_o(lq_tx_valid),
    .pop_chan_o (lq_tx_chan),
    .pop_ready_i(lq_tx_ready)
  );

  ////// Output queues //////
  cmd_t tok_data;
  dma_cmd_t dma_data;
  post_t post0, post1, post_head;
  logic post_valid, unused_full;
  logic rx_tok_full, tx_tok_full, dma_full;

  assign tok_data = '{op: s2_ent.run_op, dir: s2_q.dir, chan: s2_q.chan};
  assign dma_data = '{op: s2_dma_op, dir: s2_q.dir, chan: s2_q.chan};
  assign post0 = '{op: s2_post0_op, res: s2_post0_res, dir: s2_q.dir, chan: s2_q.chan};
  assign post1 = '{op: s2_post1_op, res: CmdDoneEnded, dir: s2_q.dir, chan: s2_q.chan};
  assign unused_full = &{1'b0, rx_tok_full, tx_tok_full, dma_full};  // room checked at E0

  mdh_fifo #(
    .Width($bits(cmd_t)),
    .Depth(OutDepth)
  ) u_rx_tok_q (
    .clk_i,
    .rst_ni,
    .push_i (s2_valid_q && s2_tok && !s2_q.dir),
    .data_i (tok_data),
    .full_o (rx_tok_full),
    .pop_i  (rx_tok.ready),
    .valid_o(rx_tok.valid),
    .data_o (rx_tok.data),
    .count_o(rx_tok_cnt)
  );

  mdh_fifo #(
    .Width($bits(cmd_t)),
    .Depth(OutDepth)
  ) u_tx_tok_q (
    .clk_i,
    .rst_ni,
    .push_i (s2_valid_q && s2_tok && s2_q.dir),
    .data_i (tok_data),
    .full_o (tx_tok_full),
    .pop_i  (tx_tok.ready),
    .valid_o(tx_tok.valid),
    .data_o (tx_tok.data),
    .count_o(tx_tok_cnt)
  );

  mdh_fifo #(
    .Width($bits(dma_cmd_t)),
    .Depth(OutDepth)
  ) u_dma_q (
    .clk_i,
    .rst_ni,
    .push_i (s2_valid_q && s2_dma),
    .data_i (dma_data),
    .full_o (dma_full),
    .pop_i  (dma_cmd.ready),
    .valid_o(dma_cmd.valid),
    .data_o (dma_cmd.data),
    .count_o(dma_cnt)
  );

  mdh_fifo_w2 #(
    .Width($bits(post_t)),
    .Depth(PostDepth)
  ) u_post_q (
    .clk_i,
    .rst_ni,
    .push0_i(s2_valid_q && (s2_post_n != 2'd0)),
    .data0_i(post0),
    .push1_i(s2_valid_q && (s2_post_n == 2'd2)),
    .data1_i(post1),
    .pop_i  (ev.ready),
    .valid_o(post_valid),
    .data_o (post_head),
    .count_o(post_cnt)
  );

  // CMD_DONE INFO: [2:0] OP, [5:4] RESULT.
  assign ev.valid = post_valid;
  assign ev.data = '{
          ev_type: EvCmdDone,
          dir: post_head.dir,
          chan: RegChanW'(post_head.chan),
          info: {10'b0, post_head.res, 1'b0, post_head.op},
          fenced: 1'b0,
          fence_tag: '0
      };

  // Token answers come on the stream of their direction.
  wire unused_in = &{1'b0, rx_tok_done.data.dir, tx_tok_done.data.dir};
endmodule
