// Build: verilator --binary --timing --timescale 1ns/1ps --assert -j 8 --top-module tb_mdh_dma -Mdir build/tb_mdh_dma -f dv/unit/dma/tb_mdh_dma.f -f dv/unit/dma/tb_mdh_dma_sva.f -o simv
// Run:   ./build/tb_mdh_dma/simv +seed=1   (minimal configuration; prints PASS or FAIL)
// Unit test of mdh_bufmgr + mdh_dma: behavioural engines fill and drain the pools, a host model
// keeps the rings, and mdh_wb_mem_bfm (STALL, latency +ack_min..+ack_max from 0, ERR by rule in
// answer-all or +err_mode=drop mode) checks the master. +more_errs=1 adds errors on channels 4, 6,
// 7; +rx_frames / +tx_frames set the frames per channel (40, 24).
module tb_mdh_dma;
  import mdh_pkg::*;
  import mdh_cfg_pkg::*;

  localparam int NCh = NumChannels;
  int frames_per_ch = 40;
  localparam logic [31:0] RingBase = 32'h0001_0000;  // ring of channel c at + 0x100*c
  localparam logic [31:0] BufBase = 32'h0010_0000;  // buffers, 2 KB apart
  localparam logic [31:0] EvBase = 32'h0008_0000;  // event entries
  localparam logic [31:0] ErrBase = 32'h00F0_0000;  // every access here gets ERR
  localparam int BufStride = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = !clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("%0t ERROR: %s", $time, msg);
  endtask

  ////// DUT //////
  mdh_poolwr_if rx_pool_wr ();
  mdh_poolrd_if rx_pool_rd ();
  mdh_poolrd_if tx_pool_rd ();
  mdh_poolwr_if tx_pool_wr ();
  mdh_mirror_if #(.data_t(rx_wp_mirror_t)) rx_wp_mirror ();
  mdh_mirror_if #(.data_t(rx_rp_mirror_t)) rx_rp_mirror ();
  mdh_mirror_if #(.data_t(tx_wp_mirror_t)) tx_wp_mirror ();
  mdh_mirror_if #(.data_t(tx_rp_mirror_t)) tx_rp_mirror ();
  mdh_svc_if rx_svc ();
  mdh_svc_if tx_svc ();
  mdh_regbus_if dma_bus ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd ();
  mdh_stream_if #(.data_t(dma_cmd_t)) dma_cmd_done ();
  mdh_stream_if #(.data_t(event_t)) ev_dma ();
  mdh_fence_if ev_wr ();
  logic init_done_buf, init_done_dma;
  logic wbm_cyc, wbm_stb, wbm_we, wbm_ack, wbm_err, wbm_stall;
  logic [31:0] wbm_adr, wbm_dat_o, wbm_dat_i;
  logic [3:0] wbm_sel;

  mdh_bufmgr u_buf (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .rx_eng_wr   (rx_pool_wr),
    .rx_dma_rd   (rx_pool_rd),
    .tx_eng_rd   (tx_pool_rd),
    .tx_dma_wr   (tx_pool_wr),
    .rx_wp_mirror(rx_wp_mirror),
    .rx_rp_mirror(rx_rp_mirror),
    .tx_wp_mirror(tx_wp_mirror),
    .tx_rp_mirror(tx_rp_mirror),
    .rx_svc      (rx_svc),
    .tx_svc      (tx_svc),
    .init_done_o (init_done_buf)
  );

  mdh_dma u_dma (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .rx_svc       (rx_svc),
    .tx_svc       (tx_svc),
    .rx_pool      (rx_pool_rd),
    .tx_pool      (tx_pool_wr),
    .rx_wp_mirror (rx_wp_mirror),
    .rx_rp_mirror (rx_rp_mirror),
    .tx_wp_mirror (tx_wp_mirror),
    .tx_rp_mirror (tx_rp_mirror),
    .cfg          (dma_bus),
    .cmd          (dma_cmd),
    .cmd_done     (dma_cmd_done),
    .ev           (ev_dma),
    .ev_wr        (ev_wr),
    .wbm_cyc_o    (wbm_cyc),
    .wbm_stb_o    (wbm_stb),
    .wbm_we_o     (wbm_we),
    .wbm_adr_o    (wbm_adr),
    .wbm_dat_o    (wbm_dat_o),
    .wbm_sel_o    (wbm_sel),
    .wbm_dat_i    (wbm_dat_i),
    .wbm_ack_i    (wbm_ack),
    .wbm_err_i    (wbm_err),
    .wbm_stall_i  (wbm_stall),
    .bus_timeout_i(16'd64),
    .init_done_o  (init_done_dma)
  );


  ////// Channel set-up //////
  int unit_cnt[NCh], base_unit[NCh], thresh[NCh], ring_log2[NCh];
  bit frame_ev[NCh];

  function automatic int rsize(int c);
    return 4 * unit_cnt[c];
  endfunction

  initial begin
    int u;
    u = 0;
    for (int c = 0; c < NCh; c++) begin
      unit_cnt[c]  = (c % 4 == 0) ? 4 : ((c % 4 == 1) ? 16 : ((c % 4 == 2) ? 8 : 12));
      base_unit[c] = u;
      u += unit_cnt[c];
      thresh[c] = (c == 2) ? 4 : 0;
      ring_log2[c] = (c % 2 == 0) ? 2 : 3;
      frame_ev[c] = (c != 6);
    end
  end

  ////// Host memory: mdh_wb_mem_bfm, with the bench's view of the answers due //////
  typedef struct {
    bit          we;
    logic [31:0] adr;
    logic [31:0] dat;
    logic [3:0]  sel;
  } wb_req_t;
  real stall_p = 0.5;
  int unsigned ack_min = 1;
  int unsigned ack_max = 3;
  bit err_drop = 0;
  bit more_errs = 0;
  logic mon_valid, mon_we, mon_err;
  logic [31:0] mon_adr, mon_dat;
  logic [3:0] mon_sel;
  wb_req_t due_q[$];  // accepted beats whose answers are due, in order
  int busy_cycles = 0;

  mdh_wb_mem_bfm u_mem (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .wb_cyc_i   (wbm_cyc),
    .wb_stb_i   (wbm_stb),
    .wb_we_i    (wbm_we),
    .wb_adr_i   (wbm_adr),
    .wb_dat_i   (wbm_dat_o),
    .wb_sel_i   (wbm_sel),
    .wb_dat_o   (wbm_dat_i),
    .wb_ack_o   (wbm_ack),
    .wb_err_o   (wbm_err),
    .wb_stall_o (wbm_stall),
    .mon_valid_o(mon_valid),
    .mon_we_o   (mon_we),
    .mon_adr_o  (mon_adr),
    .mon_dat_o  (mon_dat),
    .mon_sel_o  (mon_sel),
    .mon_err_o  (mon_err)
  );

  // Ordering rule bookkeeping: per buffer, data words acknowledged / outstanding.
  int buf_acked[int], buf_pend[int];
  int st_acked[string];  // status writes acknowledged per channel and index
  int ev_seen [string];

  function automatic int buf_id(logic [31:0] a);
    return int'((a - BufBase) / BufStride);
  endfunction

  function automatic bit is_buf(logic [31:0] a);
    return (a >= BufBase) && (a < BufBase + 32'h0080_0000);
  endfunction

  function automatic bit is_err(logic [31:0] a);
    return (a >= ErrBase) && (a < ErrBase + 32'h1000);
  endfunction

  function automatic logic [31:0] mem_rd(logic [31:0] a);
    return u_mem.peek(a);
  endfunction

  // Host-side checkers called on memory events (defined below).
  int stat_writes = 0;

  // The memory checks the bus rules; here: CYC only with a beat offered or an answer due
  // (architecture, mdh_wbm), and the host's view of accepted, answered and abandoned beats.
  always @(posedge clk) begin
    if (rst_n) begin
      if (wbm_cyc && !wbm_stb && due_q.size() == 0) fail("CYC high without beat or response");
      if (wbm_cyc) busy_cycles++;
      if (wbm_cyc && wbm_stb && !wbm_stall) begin
        wb_req_t r;
        r = '{we: wbm_we, adr: wbm_adr, dat: wbm_dat_o, sel: wbm_sel};
        due_q.push_back(r);
        if (wbm_we) on_accept_write(r);
      end
      if (mon_valid) begin
        wb_req_t r;
        r = due_q.pop_front();
        if (r.adr != mon_adr) fail($sformatf("answer for %h, expected %h", mon_adr, r.adr));
        if (mon_err) on_error(r);
        else if (r.we) on_ack_write(r);
      end
      // CYC low: the answers still due are abandoned (a bus abort after ERR); they come again.
      if (!wbm_cyc) begin
        foreach (due_q[i])
        if (due_q[i].we && is_buf(due_q[i].adr)) buf_pend[buf_id(due_q[i].adr)]--;
        due_q.delete();
      end
    end
  end

  ////// Behavioural receive engine //////
  typedef struct {
    int          len;
    logic [31:0] status;
    byte         data[$];
  } frame_t;

  frame_t exp_q[NCh][$];  // frames in the pool or on their way, per channel
  int eng_wp[NCh], eng_rp_seen[NCh], frames_made[NCh];
  bit eng_lap[NCh];  // wp lap, as the engine's mirror carries it
  bit eng_active[NCh], eng_pause[NCh];
  logic [31:0] eng_words[NCh][$];
  int rr = 0, rp_rd_chan = 0;
  bit mir_pend = 0, req_pend = 0;
  int mir_chan, mir_wp;
  bit mir_lap;

  function automatic frame_t make_frame(int c);
    frame_t f;
    int kind;
    f.len = $urandom_range(((rsize(c) - 2) * 4 - 4 < 150) ? (rsize(c) - 2) * 4 - 4 : 150, 1);
    for (int i = 0; i < f.len; i++) f.data.push_back(byte'($urandom()));
    f.status = 32'(f.len);
    kind = $urandom_range(9, 0);
    if (kind == 0) f.status[StFcsErr] = 1'b1;
    if (kind == 1) f.status[StAbort] = 1'b1;
    if (kind == 2) f.status[StOverrun] = 1'b1;
    if (f.status[20:16] != 0) f.status[StErr] = 1'b1;
    return f;
  endfunction

  int rd_chan_d1 = -1, rd_chan_d2 = -1, rd_next = 0;
  int clr_req = -1;
  bit clr_stop = 0;
  bit clr_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_pool_wr.valid   <= 1'b0;
      rx_wp_mirror.wr_en <= 1'b0;
      rx_svc.req_valid   <= 1'b0;
      rx_rp_mirror.rd_en <= 1'b0;
      for (int c = 0; c < NCh; c++) begin
        eng_wp[c] = 0;
        eng_lap[c] = 0;
        eng_rp_seen[c] = 0;
        eng_active[c] = 0;
        frames_made[c] = 0;
        eng_pause[c] = 0;
      end
    end else if (init_done_buf) begin
      // rp mirror: one channel per cycle; its data are here two edges later.
      if (rd_chan_d2 >= 0) eng_rp_seen[rd_chan_d2] = int'(rx_rp_mirror.rd_data.rp);
      rd_chan_d2 = rd_chan_d1;
      rd_chan_d1 = rd_next;
      rx_rp_mirror.rd_en   <= 1'b1;
      rx_rp_mirror.rd_chan <= ChanW'(rd_next);
      rd_next = (rd_next + 1) % NCh;
      // Mirror and request follow the pool write by one cycle; a channel reset
      // takes a cycle without one.
      rx_svc.req_valid <= req_pend;
      rx_svc.req_chan  <= ChanW'(mir_chan);
      if (mir_pend) begin
        rx_wp_mirror.wr_en   <= 1'b1;
        rx_wp_mirror.wr_chan <= ChanW'(mir_chan);
        rx_wp_mirror.wr_data <= '{stopped: 1'b0, lap: mir_lap, wp: RegionWordW'(mir_wp)};
      end else if (clr_req >= 0) begin
        rx_wp_mirror.wr_en <= 1'b1;
        rx_wp_mirror.wr_chan <= ChanW'(clr_req);
        // Channel reset (wp := 0), or the engine stopped (same wp, stopped set).
        rx_wp_mirror.wr_data <= clr_stop ?
        '{stopped: 1'b1, lap: eng_lap[clr_req], wp: RegionWordW'(eng_wp[clr_req])}
        : '0;
        clr_req  = -1;
        clr_done = 1;
      end else begin
        rx_wp_mirror.wr_en <= 1'b0;
      end
      mir_pend = 0;
      req_pend = 0;
      rx_pool_wr.valid <= 1'b0;
      if ($urandom_range(9, 0) < 6) begin
        for (int k = 0; k < NCh; k++) begin
          int c;
          c = (rr + k) % NCh;
          if (eng_pause[c]) continue;
          if (!eng_active[c] && frames_made[c] < frames_per_ch) begin
            frame_t f;
            int words, fill;
            f = make_frame(c);
            words = (f.len + 3) / 4;
            fill = (eng_wp[c] - eng_rp_seen[c] + rsize(c)) % rsize(c);
            if (rsize(c) - fill - 1 >= words + 1) begin
              for (int w = 0; w < words; w++) begin
                logic [31:0] x;
                x = '0;
                for (int b = 0; b < 4; b++) if (4 * w + b < f.len) x[8*b+:8] = f.data[4*w+b];
                eng_words[c].push_back(x);
              end
              eng_words[c].push_back(f.status);
              exp_q[c].push_back(f);
              eng_active[c] = 1;
              frames_made[c]++;
            end
          end
          if (eng_active[c]) begin
            logic [31:0] w;
            int fill;
            bit last;
            w = eng_words[c].pop_front();
            last = eng_words[c].size() == 0;
            rx_pool_wr.valid <= 1'b1;
            rx_pool_wr.addr <= PoolAddrW'(4 * base_unit[c] + eng_wp[c]);
            rx_pool_wr.data <= w;
            rx_pool_wr.be <= 4'hF;
            rx_pool_wr.tag <= last;
            if (eng_wp[c] + 1 == rsize(c)) eng_lap[c] = !eng_lap[c];
            eng_wp[c] = (eng_wp[c] + 1 == rsize(c)) ? 0 : eng_wp[c] + 1;
            fill = (eng_wp[c] - eng_rp_seen[c] + rsize(c)) % rsize(c);
            mir_pend = 1;
            mir_chan = c;
            mir_wp = eng_wp[c];
            mir_lap = eng_lap[c];
            req_pend = last || (fill >= ((thresh[c] != 0) ? thresh[c] : ((unit_cnt[c] < 16) ?
                unit_cnt[c] : 16)));
            if (last) eng_active[c] = 0;
            rr = (c + 1) % NCh;
            break;
          end
        end
      end
    end
  end

  ////// Host: rings and status checks //////
  int exp_idx[NCh], delivered[NCh], lost[NCh];
  logic [31:0] d_buf[NCh][8];
  int d_size[NCh][8];
  bit d_armed[NCh][8];
  bit chan_err[NCh], need_kick[NCh];
  int next_buf = 0;
  int rearm_q[$];  // c*8+i, re-armed after a delay
  longint rearm_t[$];
  int ch3_uses = 0;
  longint rearm_last[NCh], rearm_last_prev[NCh];

  function automatic logic [31:0] desc_addr(int c, int i);
    return RingBase + 32'(256 * c + 8 * i);
  endfunction

  task automatic arm(int c, int i);
    int sz;
    logic [31:0] b;
    b = BufBase + 32'(BufStride * next_buf);
    next_buf++;
    // One buffer of channel 3 lies where every access fails.
    if (c == 3) begin
      ch3_uses++;
      if (ch3_uses == 7) b = ErrBase;
    end
    sz = ($urandom_range(6, 0) == 0) ? 4 * $urandom_range(16, 1) : 256;
    d_buf[c][i] = b;
    d_size[c][i] = sz;
    d_armed[c][i] = 1;
    buf_acked[buf_id(b)] = 0;
    buf_pend[buf_id(b)] = 0;
    u_mem.preload(desc_addr(c, i), b);
    u_mem.preload(desc_addr(c, i) + 4, 32'h8000_0000 | 32'(sz));
  endtask

  function automatic int ring_of(logic [31:0] a, output int i, output bit st);
    int c;
    if (a < RingBase || a >= RingBase + 32'(256 * NCh)) return -1;
    c  = int'((a - RingBase) / 256);
    i  = int'(((a - RingBase) % 256) / 8);
    st = a[2];
    return c;
  endfunction

  function automatic logic [31:0] exp_status(frame_t f, int sz);
    logic [31:0] s;
    s = f.status;
    if (f.len > sz) begin
      s[13:0] = 14'(sz);
      s[StLenViol] = 1'b1;
      s[StErr] = 1'b1;
    end
    return s;
  endfunction

  // A status write is accepted: every data word of its frame must be acknowledged.
  task automatic on_accept_write(wb_req_t r);
    int c, i, id, words;
    bit st;
    frame_t f;
    if (is_buf(r.adr)) begin
      buf_pend[buf_id(r.adr)]++;
      return;
    end
    c = ring_of(r.adr, i, st);
    if (c < 0 || !st) return;
    id = buf_id(d_buf[c][i]);
    if (exp_q[c].size() == 0 || chan_err[c]) return;
    f = exp_q[c][0];
    words = (((f.len < d_size[c][i]) ? f.len : d_size[c][i]) + 3) / 4;
    if (d_buf[c][i] != ErrBase && (buf_pend[id] != 0 || buf_acked[id] != words))
      fail($sformatf(
           "ch%0d idx%0d: status write before its data: %0d acked of %0d, %0d open",
           c,
           i,
           buf_acked[id],
           words,
           buf_pend[id]
           ));
  endtask

  task automatic on_ack_write(wb_req_t r);
    int c, i;
    bit st;
    if (is_buf(r.adr)) begin
      buf_pend[buf_id(r.adr)]--;
      buf_acked[buf_id(r.adr)]++;
      return;
    end
    if (r.adr >= EvBase && r.adr < EvBase + 32'h1_0000) begin
      on_event_write(r);
      return;
    end
    c = ring_of(r.adr, i, st);
    if (c >= 0 && st) on_status(c, i, r.dat);
    if (r.adr >= TxRingBase && r.adr < TxRingBase + 32'(256 * NCh) && r.adr[2])
      on_tx_wb(int'((r.adr - TxRingBase) / 256), int'(((r.adr - TxRingBase) % 256) / 8), r);
    fd_fence_result(r, 1'b0);
  endtask

  task automatic on_error(wb_req_t r);
    int c, i;
    bit st;
    if (is_err(r.adr)) chan_err[3] = 1;
    c = ring_of(r.adr, i, st);
    if (c >= 0) chan_err[c] = 1;
    if (r.we && r.adr >= EvBase && r.adr < EvBase + 32'h1_0000) ev_answered[r.adr] = 1;
    fd_fence_result(r, 1'b1);
  endtask

  task automatic on_status(int c, int i, logic [31:0] s);
    frame_t f;
    logic [31:0] e;
    int n;
    stat_writes++;
    st_acked[$sformatf("%0d.%0d", c, i)]++;
    // After an error the channel may skip descriptors whose status was lost.
    while (chan_err[c] && i != exp_idx[c] && exp_q[c].size() != 0) begin
      void'(exp_q[c].pop_front());
      lost[c]++;
      exp_idx[c] = (exp_idx[c] + 1) % (1 << ring_log2[c]);
    end
    if (i != exp_idx[c]) begin
      fail($sformatf("ch%0d: status for index %0d, expected %0d", c, i, exp_idx[c]));
      return;
    end
    if (exp_q[c].size() == 0) begin
      fail($sformatf("ch%0d: status with no frame", c));
      return;
    end
    f = exp_q[c].pop_front();
    e = exp_status(f, d_size[c][i]);
    if (s !== e) fail($sformatf("ch%0d idx%0d: status %h, expected %h", c, i, s, e));
    n = (f.len < d_size[c][i]) ? f.len : d_size[c][i];
    for (int w = 0; w < (n + 3) / 4; w++) begin
      logic [31:0] x, y;
      x = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < f.len) x[8*b+:8] = f.data[4*w+b];
      y = mem_rd(d_buf[c][i] + 32'(4 * w));
      if (x !== y) begin
        fail($sformatf("ch%0d idx%0d word %0d: %h, expected %h", c, i, w, y, x));
        break;
      end
    end
    delivered[c]++;
    d_armed[c][i] = 0;
    exp_idx[c] = (exp_idx[c] + 1) % (1 << ring_log2[c]);
    rearm_q.push_back(8 * c + i);
    // Some channels get their descriptors back late, so their rings run empty.
    // Software gives descriptors back in ring order.
    rearm_last[c] = cycle +
        ((c % 3 == 0) ? longint'($urandom_range(3000, 0)) : longint'($urandom_range(100, 0)));
    if (rearm_last_prev[c] > rearm_last[c]) rearm_last[c] = rearm_last_prev[c];
    rearm_last_prev[c] = rearm_last[c];
    rearm_t.push_back(rearm_last[c]);
  endtask

  ////// Behavioural transmit engine: reads frames out of the pool //////
  localparam logic [31:0] TxRingBase = 32'h0002_0000;  // transmit ring of channel c at + 0x100*c
  int tx_frames_per_ch = 24;
  byte tx_exp[NCh][$][$];  // frames given to the DMA, per channel, in ring order
  int tx_rp[NCh], tx_wp_seen[NCh], tx_sent[NCh], tx_left[NCh], tx_done[NCh], tx_wb[NCh];
  bit tx_in_frame[NCh];
  byte tx_got[NCh][$];
  int txr_d3 = -1, txr_d1 = -1, txr_d2 = -1, txw_next = 0, txw_d1 = -1, txw_d2 = -1;
  int tx_rr = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_pool_rd.valid   <= 1'b0;
      tx_rp_mirror.wr_en <= 1'b0;
      tx_wp_mirror.rd_en <= 1'b0;
      tx_svc.req_valid   <= 1'b0;
      for (int c = 0; c < NCh; c++) begin
        tx_rp[c] = 0;
        tx_wp_seen[c] = 0;
        tx_sent[c] = 0;
        tx_in_frame[c] = 0;
        tx_done[c] = 0;
      end
    end else if (init_done_buf) begin
      // wp mirror polled round robin; data two edges later.
      if (txw_d2 >= 0) tx_wp_seen[txw_d2] = int'(tx_wp_mirror.rd_data.wp);
      txw_d2 = txw_d1;
      txw_d1 = txw_next;
      tx_wp_mirror.rd_en   <= 1'b1;
      tx_wp_mirror.rd_chan <= ChanW'(txw_next);
      txw_next = (txw_next + 1) % NCh;
      tx_rp_mirror.wr_en <= 1'b0;
      tx_svc.req_valid   <= 1'b0;
      // A pool word read two edges ago arrives now.
      if (txr_d3 >= 0) begin
        int c;
        c = txr_d3;
        if (!tx_pool_rd.rvalid) fail("tx pool read data missing");
        if (!tx_in_frame[c]) begin
          if (!tx_pool_rd.rtag) fail($sformatf("tx ch%0d: header word without tag", c));
          tx_left[c] = int'(tx_pool_rd.rdata[13:0]);
          tx_in_frame[c] = 1;
          tx_got[c].delete();
        end else begin
          if (tx_pool_rd.rtag) fail($sformatf("tx ch%0d: data word with tag", c));
          for (int b = 0; b < 4; b++)
          if (tx_left[c] > 0) begin
            tx_got[c].push_back(byte'(tx_pool_rd.rdata[8*b+:8]));
            tx_left[c]--;
          end
        end
        if (tx_in_frame[c] && tx_left[c] == 0) begin
          byte e[$];
          tx_in_frame[c] = 0;
          if (tx_exp[c].size() == 0) fail($sformatf("tx ch%0d: frame not given", c));
          else begin
            e = tx_exp[c].pop_front();
            if (e != tx_got[c]) fail($sformatf("tx ch%0d frame %0d differs", c, tx_done[c]));
          end
          tx_sent[c] = (tx_sent[c] + 1) % 256;
          tx_done[c]++;
        end
        tx_rp[c] = (tx_rp[c] + 1 == rsize(c)) ? 0 : tx_rp[c] + 1;
        tx_rp_mirror.wr_en <= 1'b1;
        tx_rp_mirror.wr_chan <= ChanW'(c);
        tx_rp_mirror.wr_data <= '{stopped: 1'b0, sent: 8'(tx_sent[c]), rp: 14'(4 * tx_rp[c])};
        tx_svc.req_valid <= 1'b1;
        tx_svc.req_chan <= ChanW'(c);
      end
      txr_d3 = txr_d2;
      txr_d2 = txr_d1;
      txr_d1 = -1;
      tx_pool_rd.valid <= 1'b0;
      // One read at a time per channel: the next after the previous landed.
      if ($urandom_range(3, 0) != 0) begin
        for (int k = 0; k < NCh; k++) begin
          int c;
          c = (tx_rr + k) % NCh;
          if (tx_wp_seen[c] != tx_rp[c] && txr_d3 != c && txr_d2 != c) begin
            tx_pool_rd.valid <= 1'b1;
            tx_pool_rd.addr  <= PoolAddrW'(4 * base_unit[c] + tx_rp[c]);
            txr_d1 = c;
            tx_rr  = (c + 1) % NCh;
            break;
          end
        end
      end
    end
  end

  // Give a transmit frame at ring index i of channel c.
  int tx_given[NCh];
  task automatic tx_arm(int c, int i);
    int len;
    logic [31:0] b;
    byte f[$];
    b = BufBase + 32'(BufStride * next_buf);
    next_buf++;
    len = $urandom_range(((rsize(c) - 3) * 4 < 120) ? (rsize(c) - 3) * 4 : 120, 1);
    for (int k = 0; k < len; k++) f.push_back(byte'($urandom()));
    for (int w = 0; w < (len + 3) / 4; w++) begin
      logic [31:0] x;
      x = '0;
      for (int k = 0; k < 4; k++) if (4 * w + k < len) x[8*k+:8] = f[4*w+k];
      u_mem.preload(b + 32'(4 * w), x);
    end
    tx_exp[c].push_back(f);
    tx_given[c]++;
    u_mem.preload(TxRingBase + 32'(256 * c + 8 * i), b);
    u_mem.preload(TxRingBase + 32'(256 * c + 8 * i + 4), 32'h8000_0000 | 32'(len));
  endtask

  // A write-back lands: descriptors return in ring order, after their frame left.
  task automatic on_tx_wb(int c, int i, wb_req_t r);
    if (r.sel != 4'b1000 || r.dat[31:24] != 8'h00) fail("tx write-back not OWN := 0");
    if (i != tx_wb[c] % 4)
      fail($sformatf("tx ch%0d: write-back of %0d, expected %0d", c, i, tx_wb[c] % 4));
    tx_wb[c]++;
    if (tx_wb[c] > tx_done[c]) fail($sformatf("tx ch%0d: write-back before the frame was sent", c));
    st_acked[$sformatf("t%0d.%0d", c, i)]++;
    if (tx_given[c] < tx_frames_per_ch) begin
      tx_arm(c, i);
      send_cmd1(DmaKick, 1'b1, c);
    end
  endtask

  ////// Commands //////
  dma_cmd_t cmd_q[$];
  int cmd_sent = 0, cmd_done_n = 0;
  int done_cnt[string];
  dma_cmd_t done_log[$];  // every answer, in order
  int n_repl = 0;  // pending steps answered by a newer step at its D1
  always @(posedge clk) if (rst_n && u_dma.u_cpl.pend_repl) n_repl++;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_cmd.valid <= 1'b0;
    end else begin
      if (dma_cmd.valid && dma_cmd.ready) begin
        void'(cmd_q.pop_front());
        cmd_sent++;
      end
      if (!dma_cmd.valid || dma_cmd.ready) begin
        dma_cmd.valid <= (cmd_q.size() != 0) && ($urandom_range(3, 0) != 0);
        if (cmd_q.size() != 0) dma_cmd.data <= cmd_q[0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_cmd_done.ready <= 1'b0;
    end else begin
      if (dma_cmd_done.valid && dma_cmd_done.ready) begin
        dma_cmd_t d;
        d = dma_cmd_done.data;
        cmd_done_n++;
        done_log.push_back(d);
        done_cnt[$sformatf("%0d.%0d.%0d", d.op, d.dir, d.chan)]++;
      end
      dma_cmd_done.ready <= ($urandom_range(3, 0) != 0);
    end
  end

  task automatic send_cmd(dma_op_e op, int c);
    cmd_q.push_back('{op: op, dir: 1'b0, chan: ChanW'(c)});
  endtask

  task automatic send_cmd1(dma_op_e op, bit dir, int c);
    cmd_q.push_back('{op: op, dir: dir, chan: ChanW'(c)});
  endtask

  task automatic wait_done(dma_op_e op, int c);
    string k;
    k = $sformatf("%0d.%0d.%0d", op, 0, c);
    while (!done_cnt.exists(k) || done_cnt[k] == 0) @(posedge clk);
    done_cnt[k]--;
  endtask

  ////// Events and event writes //////
  int ev_n = 0, ev_frame = 0, ev_empty = 0, ev_buserr[NCh], ev_written = 0, ev_done = 0;
  int ev_err_exp = 0, ev_err_got = 0, ev_holes = 0, ev_cancelled = 0;
  bit ev_exp_err[$];
  int ev_fd_q[$];  // per event write in order: its FRAME_DONE number, or -1
  logic [31:0] ev_adr_q[$];
  bit ev_answered[logic [31:0]];  // event addresses answered on the bus
  logic [31:0] hole_adr[$];
  bit done_d, done_err_d;

  // A FRAME_DONE fenced on a status write or write-back that got ERR or was cancelled is not
  // written: the master reports its event write done with error (architecture.rst, DMA engine,
  // Answers). Each FRAME_DONE is paired with the outcome of its descriptor's write in the same
  // ring (rx_epoch); one that has none when its write is done had its write cancelled.
  int rx_epoch[NCh];
  int fd_wait[string][$];  // FRAME_DONEs without an outcome yet, per descriptor
  int fd_res[int];  // FRAME_DONE -> 0 written, 1 ERR, -1 not known
  int fd_ep[int];
  string fd_desc[int];
  int st_early[string][$];  // outcomes before their FRAME_DONE came: ERR | epoch << 1

  function automatic string desc_key(bit dir, int c, int i);
    return dir ? $sformatf("t%0d.%0d", c, i) : $sformatf("%0d.%0d", c, i);
  endfunction

  task automatic fd_post(int n, bit dir, int c, int i);
    string k;
    int ep;
    k = desc_key(dir, c, i);
    ep = dir ? 0 : rx_epoch[c];
    fd_ep[n] = ep;
    fd_desc[n] = k;
    fd_res[n] = -1;
    if (st_early.exists(k)) begin
      while (st_early[k].size() != 0 && (st_early[k][0] >> 1) < ep) void'(st_early[k].pop_front());
      if (st_early[k].size() != 0 && (st_early[k][0] >> 1) == ep) begin
        fd_res[n] = st_early[k].pop_front() & 1;
        return;
      end
    end
    fd_wait[k].push_back(n);
  endtask

  // A status write or write-back answered: the outcome of the oldest FRAME_DONE of its ring
  // waiting on that descriptor.
  task automatic fd_fence_result(wb_req_t r, bit err);
    int c, i, ep;
    bit st, dir;
    string k;
    if (!r.we) return;
    c   = ring_of(r.adr, i, st);
    dir = 0;
    if (c < 0 && r.adr >= TxRingBase && r.adr < TxRingBase + 32'(256 * NCh)) begin
      c   = int'((r.adr - TxRingBase) / 256);
      i   = int'(((r.adr - TxRingBase) % 256) / 8);
      st  = r.adr[2];
      dir = 1;
    end
    if (c < 0 || !st || !frame_ev[c]) return;
    k  = desc_key(dir, c, i);
    ep = dir ? 0 : rx_epoch[c];
    if (fd_wait.exists(k)) begin
      foreach (fd_wait[k][j]) begin
        if (fd_ep[fd_wait[k][j]] == ep) begin
          fd_res[fd_wait[k][j]] = int'(err);
          fd_wait[k].delete(j);
          return;
        end
      end
    end
    st_early[k].push_back(int'(err) | (ep << 1));
  endtask

  // The event write of FRAME_DONE n is done: is it a hole?
  function automatic bit fd_hole(int n);
    string k;
    if (fd_res[n] >= 0) return fd_res[n] == 1;
    k = fd_desc[n];
    foreach (fd_wait[k][j]) begin
      if (fd_wait[k][j] == n) begin
        fd_wait[k].delete(j);
        break;
      end
    end
    ev_cancelled++;
    return 1'b1;  // its write never answered: cancelled
  endfunction
  typedef struct {
    logic [31:0]     addr;
    logic [31:0]     data;
    bit              dep_valid;
    logic [TagW-1:0] dep_tag;
  } evw_t;
  evw_t evw_q[$];
  int reset_req[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_dma.ready <= 1'b0;
    end else begin
      if (ev_dma.valid && ev_dma.ready) begin
        event_t e;
        evw_t   w;
        e = ev_dma.data;
        ev_n++;

        case (e.ev_type)
          EvFrameDone: begin
            ev_frame++;
            if (!e.fenced) fail("FRAME_DONE not fenced");
            if (!frame_ev[e.chan]) fail("FRAME_DONE with FRAME_EV = 0");
          end
          EvRingEmpty: begin
            bit any;
            ev_empty++;
            // Software kicks at once if it has given descriptors meanwhile.
            any = 0;
            for (int i = 0; i < (1 << ring_log2[e.chan]); i++) any |= d_armed[e.chan][i];
            if (any && !chan_err[e.chan]) send_cmd(DmaKick, int'(e.chan));
            else need_kick[e.chan] = 1;
          end
          EvBusErr: begin
            ev_buserr[e.chan]++;
            chan_err[e.chan] = 1;
            reset_req.push_back(int'(e.chan));
          end
          default: fail($sformatf("unexpected event type %0d", e.ev_type));
        endcase
        w.addr = EvBase + 32'(4 * ev_written);
        w.data = {1'b1, e.ev_type, e.dir, e.chan, e.info};
        w.dep_valid = e.fenced;
        w.dep_tag = e.fence_tag;
        ev_adr_q.push_back(w.addr);
        if (e.ev_type == EvFrameDone) begin
          ev_fd_q.push_back(ev_written);
          fd_post(ev_written, e.dir, int'(e.chan), int'(e.info[11:0]));
        end else begin
          ev_fd_q.push_back(-1);
        end
        // One event write fails, to check done_err.
        if (ev_written == 10) begin
          u_mem.add_err_rule(w.addr, w.addr + 4, 1'b1, 1'b1, 1, 0.0);
          ev_exp_err.push_back(1);
          ev_err_exp++;
        end else begin
          ev_exp_err.push_back(0);
        end
        ev_written++;
        evw_q.push_back(w);
      end
      ev_dma.ready <= ($urandom_range(3, 0) != 0);
    end
  end

  // The event unit's writes: fenced on the status write they report.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_wr.valid <= 1'b0;
      done_d = 1'b0;
    end else begin
      if (ev_wr.valid && ev_wr.ready) void'(evw_q.pop_front());
      if (!ev_wr.valid || ev_wr.ready) begin
        ev_wr.valid <= (evw_q.size() != 0) && ($urandom_range(3, 0) != 0);
        if (evw_q.size() != 0) begin
          ev_wr.addr <= evw_q[0].addr;
          ev_wr.data <= evw_q[0].data;
          ev_wr.dep_valid <= evw_q[0].dep_valid;
          ev_wr.dep_tag <= evw_q[0].dep_tag;
        end
      end
      // Taken a clock late, so the answer of the write it is fenced on is in.
      if (done_d) begin
        bit x;
        int n;
        logic [31:0] a;
        x = ev_exp_err.pop_front();
        n = ev_fd_q.pop_front();
        a = ev_adr_q.pop_front();
        if (n >= 0 && fd_hole(n)) begin
          if (!x) ev_err_exp++;
          x = 1'b1;
          ev_holes++;
          hole_adr.push_back(a);
        end
        ev_done++;
        if (done_err_d) ev_err_got++;
        if (done_err_d != x)
          fail($sformatf(
               "event write result out of order or wrong: event %0d at %h done %0s, expected %0s",
               ev_done - 1,
               a,
               done_err_d ? "with error" : "written",
               x ? "with error" : "written"
               ));
      end
      done_d = ev_wr.done_valid;
      done_err_d = ev_wr.done_err;
    end
  end

  // An event write lands: a FRAME_DONE must follow its status write's acknowledge.
  task automatic on_event_write(wb_req_t r);
    int c, i;
    string k;
    ev_answered[r.adr] = 1;
    if (r.dat[30:27] != 4'(EvFrameDone)) return;
    c = int'(r.dat[25:16]);
    i = int'(r.dat[11:0]);
    k = r.dat[26] ? $sformatf("t%0d.%0d", c, i) : $sformatf("%0d.%0d", c, i);
    if (!ev_seen.exists(k)) ev_seen[k] = 0;
    ev_seen[k]++;
    if (!st_acked.exists(k) || st_acked[k] < ev_seen[k]) begin
      fail($sformatf("FRAME_DONE ch%0d idx%0d written before its status", c, i));
      ev_seen[k] = st_acked.exists(k) ? st_acked[k] : 0;  // report each one once
    end
  endtask

  ////// Register window //////
  logic [31:0] rd_data;
  task automatic reg_access(bit we, logic [15:0] a, logic [31:0] d, output logic [31:0] q);
    @(posedge clk);
    dma_bus.req <= 1'b1;
    dma_bus.we <= we;
    dma_bus.addr <= a;
    dma_bus.wdata <= d;
    do @(posedge clk); while (!dma_bus.gnt);
    dma_bus.req <= 1'b0;
    while (!dma_bus.rvalid) @(posedge clk);
    q = dma_bus.rdata;
  endtask

  function automatic logic [15:0] cfg_addr(bit status, int c, int w);
    return {2'b00, status, 1'b0, 10'(c), 2'(w)};
  endfunction

  task automatic configure(int c);
    logic [31:0] q;
    reg_access(1, cfg_addr(0, c, 0), {30'b0, frame_ev[c], 1'b0}, q);
    reg_access(1, cfg_addr(0, c, 1),
               32'(base_unit[c]) | (32'(unit_cnt[c]) << 10) | (32'(thresh[c]) << 22), q);
    reg_access(1, cfg_addr(0, c, 2), RingBase + 32'(256 * c), q);
    reg_access(1, cfg_addr(0, c, 3), 32'(ring_log2[c]), q);
    reg_access(0, cfg_addr(0, c, 1), 0, q);
    if (q !== (32'(base_unit[c]) | (32'(unit_cnt[c]) << 10) | (32'(thresh[c]) << 22)))
      fail($sformatf("ch%0d RX_POOL read back %h", c, q));
    reg_access(0, cfg_addr(0, c, 2), 0, q);
    if (q !== RingBase + 32'(256 * c)) fail($sformatf("ch%0d RX_RING read back %h", c, q));
  endtask

  task automatic init_ring(int c);
    for (int i = 0; i < (1 << ring_log2[c]); i++) arm(c, i);
    exp_idx[c] = 0;
  endtask

  // Channel reset after a bus error: quiesce, engine reset, clear, new ring, start.
  task automatic reset_channel(int c);
    eng_pause[c] = 1;
    send_cmd(DmaQuiesce, c);
    wait_done(DmaQuiesce, c);
    // Engine part: drop its frame in flight and restart at word 0.
    @(posedge clk);
    lost[c] += exp_q[c].size();
    exp_q[c].delete();
    eng_words[c].delete();
    eng_active[c] = 0;
    eng_wp[c] = 0;
    eng_lap[c] = 0;
    eng_rp_seen[c] = 0;
    clr_done = 0;
    clr_req = c;
    while (!clr_done) @(posedge clk);
    repeat (2) @(posedge clk);
    send_cmd(DmaClear, c);
    wait_done(DmaClear, c);
    rx_epoch[c]++;  // status writes from here on belong to the new ring
    // Remove re-arms of the old ring, then a fresh ring.
    for (int k = rearm_q.size() - 1; k >= 0; k--) begin
      if (rearm_q[k] / 8 == c) begin
        rearm_q.delete(k);
        rearm_t.delete(k);
      end
    end
    chan_err[c] = 0;
    init_ring(c);
    send_cmd(DmaStart, c);
    wait_done(DmaStart, c);
    eng_pause[c] = 0;
  endtask

  // Debug trace of one channel's services: +trace=<chan>.
  int trace_ch = -1;
  always @(posedge clk) begin
    if (trace_ch >= 0 && u_dma.u_svc.s5_valid_q && u_dma.u_svc.s5_wk_q.chan == ChanW'(trace_ch) &&
        !u_dma.u_svc.s5_wk_q.dir)
      $display(
          "%0d plan kind %0d n %0d skip %0d pool %0d addr %h st.rp %0d",
          cycle,
          u_dma.u_svc.s5_plan_q.kind,
          u_dma.u_svc.s5_plan_q.n,
          u_dma.u_svc.s5_plan_q.skip,
          u_dma.u_svc.s5_wk_q.pool_addr,
          {
            u_dma.u_svc.s5_wk_q.addr, 2'b00
          },
          u_dma.u_svc.tb_q[u_dma.u_svc.s5_svc_q].state[11:0]
      );
    if (trace_ch >= 0 && u_dma.wbi.done_valid && u_dma.u_svc.tb_chan_q[u_dma.wbi.done.svc] ==
        ChanW'(trace_ch) && !u_dma.u_svc.tb_dir_q[u_dma.wbi.done.svc])
      $display(
          "%0d done beats %0d words %0d st %0d %h fail %0d",
          cycle,
          u_dma.wbi.done.beats,
          u_dma.wbi.done.words,
          u_dma.wbi.done.st_found,
          u_dma.wbi.done.st_word,
          u_dma.wbi.done.failed
      );
    if (trace_ch >= 0 && rx_pool_wr.valid && rx_pool_wr.addr >= PoolAddrW'(4 * base_unit[trace_ch])
        && rx_pool_wr.addr < PoolAddrW'(4 * base_unit[trace_ch] + rsize(
            trace_ch
        )))
      $display(
          "%0d pool wr %0d %h tag %0d", cycle, rx_pool_wr.addr, rx_pool_wr.data, rx_pool_wr.tag
      );
  end

  always @(posedge clk) begin
    if (trace_ch >= 100 && u_dma.u_svc.s5_valid_q && u_dma.u_svc.s5_wk_q.chan == ChanW'(trace_ch - 100) &&
        u_dma.u_svc.s5_plan_q.kind != PlDone)
      $display(
          "%0d tx plan kind %0d n %0d hdr %0d ret %0d",
          cycle,
          u_dma.u_svc.s5_plan_q.kind,
          u_dma.u_svc.s5_plan_q.n,
          u_dma.u_svc.s5_plan_q.hdr,
          u_dma.u_svc.tb_q[u_dma.u_svc.s5_svc_q].state[25:14]
      );
    if (trace_ch >= 100 && tx_svc.req_valid && tx_svc.req_chan == ChanW'(trace_ch - 100))
      $display("%0d tx req sent %0d", cycle, tx_sent[trace_ch-100]);
    if (trace_ch >= 100 && u_dma.u_sched.s1_valid_q && u_dma.u_sched.s1_q.dir && u_dma.u_sched.s1_q.chan == ChanW'(trace_ch - 100))
      $display(
          "%0d tx s1 kind %0d drop %0d err %0d ctl %0d",
          cycle,
          u_dma.u_sched.s1_q.kind,
          u_dma.u_cpl.s1_drop,
          u_dma.u_cpl.lk_err,
          u_dma.ctl_in.op
      );
  end

  ////// Sequence //////
  int resets = 0;
  initial begin
    int total;
    logic [31:0] q;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace=%d", trace_ch));
    void'($value$plusargs("stall=%f", stall_p));
    void'($value$plusargs("ack_min=%d", ack_min));
    void'($value$plusargs("ack_max=%d", ack_max));
    void'($value$plusargs("more_errs=%d", more_errs));
    void'($value$plusargs("rx_frames=%d", frames_per_ch));
    void'($value$plusargs("tx_frames=%d", tx_frames_per_ch));
    if ($test$plusargs("err_mode=drop")) err_drop = 1;
    void'($urandom(seed));
    u_mem.configure(stall_p, ack_min, ack_max, seed);
    u_mem.set_err_drop(err_drop);
    dma_bus.req = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!(init_done_buf && init_done_dma)) @(posedge clk);
    for (int c = 0; c < NCh; c++) begin
      configure(c);
      init_ring(c);
    end
    // Every access to ErrBase fails (channel 3's seventh buffer); the first access to word 1 of
    // channel 5's descriptor 3 (its fetch) fails once.
    u_mem.add_err_rule(ErrBase, ErrBase + 32'h1000, 1'b1, 1'b1, 0, 1.0);
    u_mem.add_err_rule(desc_addr(5, 3) + 4, desc_addr(5, 3) + 8, 1'b1, 1'b1, 1, 0.0);
    if (more_errs) begin
      // A status write (not the fetch) of channel 4, a descriptor fetch of channel 6, and 5 %
      // of every ring access of channel 7.
      u_mem.add_err_rule(desc_addr(4, 2) + 4, desc_addr(4, 2) + 8, 1'b0, 1'b1, 1, 0.0);
      u_mem.add_err_rule(desc_addr(6, 3), desc_addr(6, 3) + 4, 1'b1, 1'b0, 1, 0.0);
      u_mem.add_err_rule(desc_addr(7, 0), desc_addr(7, 0) + 256, 1'b1, 1'b1, 0, 0.05);
    end
    for (int c = 0; c < NCh; c++) send_cmd(DmaStart, c);
    // Transmit: same regions in the transmit pool, rings of 4 frames.
    for (int c = 0; c < NCh; c++) begin
      reg_access(1, {3'b000, 1'b1, 10'(c), 2'd0}, {30'b0, frame_ev[c], 1'b0}, q);
      reg_access(1, {3'b000, 1'b1, 10'(c), 2'd1}, 32'(base_unit[c]) | (32'(unit_cnt[c]) << 10), q);
      reg_access(1, {3'b000, 1'b1, 10'(c), 2'd2}, TxRingBase + 32'(256 * c), q);
      reg_access(1, {3'b000, 1'b1, 10'(c), 2'd3}, 32'd2, q);
      for (int i = 0; i < 4; i++) tx_arm(c, i);
      send_cmd1(DmaStart, 1'b1, c);
    end
    fork
      begin : rearm
        forever begin
          @(posedge clk);
          for (int k = 0; k < rearm_q.size(); k++) begin
            if (rearm_t[k] <= cycle) begin
              int c, i;
              c = rearm_q[k] / 8;
              i = rearm_q[k] % 8;
              rearm_q.delete(k);
              rearm_t.delete(k);
              arm(c, i);
              if (need_kick[c] || $urandom_range(4, 0) == 0) begin
                need_kick[c] = 0;
                send_cmd(DmaKick, c);
              end
              break;
            end
          end
        end
      end
      begin : resetter
        forever begin
          @(posedge clk);
          if (reset_req.size() != 0) begin
            int c;
            c = reset_req.pop_front();
            repeat ($urandom_range(200, 0)) @(posedge clk);
            reset_channel(c);
            resets++;
          end
        end
      end
      begin : watchdog
        repeat (400000) @(posedge clk);
        fail("timeout");
      end
      begin : finish
        do begin
          repeat (1000) @(posedge clk);
          total = 0;
          for (int c = 0; c < NCh; c++)
          if (frames_made[c] == frames_per_ch && exp_q[c].size() == 0 && !eng_active[c] &&
              tx_wb[c] == tx_frames_per_ch)
            total++;
        end while (total != NCh || reset_req.size() != 0 || cmd_q.size() != 0 ||
                   evw_q.size() != 0 || ev_done != ev_written);
      end
    join_any
    disable fork;
    repeat (200) @(posedge clk);
    // Receive stop: the engine reports STOPPED; done once every word is moved.
    eng_pause[1] = 1;
    clr_stop = 1;
    clr_done = 0;
    clr_req = 1;
    while (!clr_done) @(posedge clk);
    send_cmd(DmaStop, 1);
    fork
      wait_done(DmaStop, 1);
      begin
        repeat (5000) @(posedge clk);
        fail("receive stop not completed");
      end
    join_any
    disable fork;
    // A reset timed into a receive stop's last service (architecture.rst, DMA engine,
    // Commands): the stop is answered once and before the quiesce, by the quiesce when it
    // comes first, else by the stop's completion.
    begin
      int by_quiesce, by_cpl;
      by_quiesce = 0;
      by_cpl = 0;
      for (int k = 0; k < 4; k++) begin
        int c, gap, repl0, at_stop, at_q;
        c = 2 * k;
        gap = (k == 3) ? 200 : 6 * k + $urandom_range(5);
        eng_pause[c] = 1;
        clr_stop = 1;
        clr_done = 0;
        clr_req = c;
        while (!clr_done) @(posedge clk);
        repl0 = n_repl;
        done_log.delete();
        send_cmd(DmaStop, c);
        repeat (gap) @(posedge clk);
        send_cmd(DmaQuiesce, c);
        fork
          begin
            wait_done(DmaStop, c);
            wait_done(DmaQuiesce, c);
          end
          begin
            repeat (5000) @(posedge clk);
            fail($sformatf("ch%0d: stop and quiesce not both answered", c));
          end
        join_any
        disable fork;
        repeat (50) @(posedge clk);
        at_stop = -1;
        at_q = -1;
        foreach (done_log[i]) begin
          if (done_log[i].chan == ChanW'(c) && !done_log[i].dir) begin
            if (done_log[i].op == DmaStop) begin
              if (at_stop >= 0) fail($sformatf("ch%0d: stop answered twice", c));
              at_stop = i;
            end
            if (done_log[i].op == DmaQuiesce) at_q = i;
          end
        end
        if (at_stop < 0 || at_q < 0 || at_stop > at_q)
          fail($sformatf("ch%0d: stop answered after the quiesce that ended it", c));
        if (n_repl != repl0) by_quiesce++;
        else by_cpl++;
        send_cmd(DmaClear, c);
        wait_done(DmaClear, c);
      end
      $display("stop then reset: stop answered %0d times by the quiesce, %0d by its completion",
               by_quiesce, by_cpl);
      if (by_quiesce == 0 || by_cpl == 0) fail("stop then reset: one way of answering never taken");
    end
    // Status registers: HEAD and BUS_ERR of each channel.
    for (int c = 0; c < NCh; c++) begin
      reg_access(0, cfg_addr(1, c, 0), 0, q);
      if (q[17]) fail($sformatf("ch%0d BUS_ERR still set", c));
    end
    for (int c = 0; c < NCh; c++) begin
      $display("ch%0d: frames %0d delivered %0d lost %0d bus_err %0d", c, frames_made[c],
               delivered[c], lost[c], ev_buserr[c]);
      if (delivered[c] + lost[c] != frames_made[c]) fail($sformatf("ch%0d frame count", c));
      $display("ch%0d tx: given %0d sent %0d written back %0d", c, tx_given[c], tx_done[c],
               tx_wb[c]);
      if (tx_given[c] != tx_frames_per_ch || tx_done[c] != tx_frames_per_ch ||
          tx_wb[c] != tx_frames_per_ch)
        fail($sformatf("ch%0d transmit frame count", c));
      if (!(c == 3 || c == 5 || more_errs && (c == 4 || c == 6 || c == 7)) &&
          (lost[c] != 0 || ev_buserr[c] != 0))
        fail($sformatf("ch%0d lost frames without an error of its own", c));
    end
    if (ev_buserr[3] == 0 || ev_buserr[5] == 0) fail("injected bus errors not reported");
    if (more_errs && (ev_buserr[4] == 0 || ev_buserr[6] == 0))
      fail("injected bus errors of channels 4 and 6 not reported");
    // What the run claims to exercise: answers in the accepting clock, answers dropped at ERR.
    $display(
        "memory: %0d beats, %0d answers in the accepting clock, %0d ERR, %0d abandoned at CYC low, %0d dropped after ERR",
        u_mem.accepted, u_mem.same_clock, u_mem.err_responses, u_mem.aborted, u_mem.dropped);
    if (ack_min == 0 && u_mem.same_clock < 1000)
      fail($sformatf("only %0d answers in the accepting clock", u_mem.same_clock));
    if (err_drop && u_mem.dropped == 0) fail("drop mode: no answer dropped after an ERR");
    errors += u_mem.errors;
    if (ev_done != ev_written)
      fail($sformatf("event writes %0d, results %0d", ev_written, ev_done));
    if (ev_err_got != ev_err_exp) fail("event write ERR not reported");
    foreach (hole_adr[i])
    if (ev_answered.exists(hole_adr[i]))
      fail($sformatf("FRAME_DONE hole at %h written", hole_adr[i]));
    if (cmd_sent != cmd_done_n)
      fail($sformatf("commands %0d, completions %0d", cmd_sent, cmd_done_n));
    $display("cycles %0d busy %0d beats %0d status %0d events %0d (frame %0d empty %0d) resets %0d",
             cycle, busy_cycles, u_mem.accepted, stat_writes, ev_n, ev_frame, ev_empty, resets);
    $display("event writes %0d: %0d with error, %0d of them FRAME_DONE holes (%0d cancelled)",
             ev_written, ev_err_got, ev_holes, ev_cancelled);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
