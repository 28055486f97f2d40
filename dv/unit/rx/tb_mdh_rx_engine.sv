// Unit test of mdh_rx_engine: a bit-serial HDLC encoder per channel fills timeslots
// (superchannels, Nx56, random masks), a pool model parses what the engine writes.
// Run by make test (dv/regress.py): tb.f with the configuration file list; +seed=N.
module tb_mdh_rx_engine;
  import mdh_pkg::*;
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned S = mdh_cfg_pkg::NumSlots;
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;
  localparam int unsigned TestChans = (C < 12) ? C : 12;
  localparam int unsigned Frames = 40;  // per channel

  logic clk = 0, rst_n = 0;
  always #6.25 clk = ~clk;

  mdh_hwy_rx_if words ();
  mdh_map_if map ();
  mdh_regbus_if cfg ();
  mdh_stream_if #(.data_t(cmd_t)) tok ();
  mdh_stream_if #(.data_t(cmd_t)) tok_done ();
  mdh_poolwr_if pool ();
  mdh_mirror_if #(.data_t(rx_wp_mirror_t)) wp_mirror ();
  mdh_mirror_if #(.data_t(rx_rp_mirror_t)) rp_mirror ();
  mdh_svc_if svc ();
  mdh_stream_if #(.data_t(event_t)) ev ();
  logic init_done;

  mdh_rx_engine u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .enable_i   (1'b1),
    .words,
    .map,
    .cfg,
    .tok,
    .tok_done,
    .pool,
    .wp_mirror,
    .rp_mirror,
    .svc,
    .ev,
    .init_done_o(init_done)
  );

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  ////// Channel set-up //////
  map_entry_t map_tab[H][S];
  int chan_slots[TestChans];
  int chan_hwy[TestChans];
  bit chan_fcs32[TestChans];
  int chan_units[TestChans];
  int chan_base[TestChans];

  ////// Line encoder: one bit queue per channel //////
  bit line_q[TestChans][$];
  bit [7:0] sent_q[TestChans][$];  // expected frames, octets including FCS, packed
  int sent_len_q[TestChans][$];
  int frames_want[TestChans];
  int ones_run[TestChans];

  function automatic void put_bit(int c, bit b, bit stuff);
    line_q[c].push_back(b);
    if (stuff) begin
      if (b) begin
        ones_run[c]++;
        if (ones_run[c] == 5) begin
          line_q[c].push_back(1'b0);
          ones_run[c] = 0;
        end
      end else begin
        ones_run[c] = 0;
      end
    end
  endfunction

  function automatic void put_flag(int c);
    for (int i = 0; i < 8; i++) put_bit(c, (i != 0 && i != 7), 1'b0);
    ones_run[c] = 0;
  endfunction

  function automatic logic [31:0] crc_bytes(bit fcs32, bit [7:0] data[$]);
    logic [31:0] crc;
    crc = '1;
    foreach (data[k]) begin
      for (int i = 0; i < 8; i++) begin
        if (fcs32) crc = (crc[0] ^ data[k][i]) ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
        else crc[15:0] = (crc[0] ^ data[k][i]) ? ((crc[15:0] >> 1) ^ 16'h8408) : (crc[15:0] >> 1);
      end
    end
    return crc;
  endfunction

  // One frame of random payload, 0x7E/0xFF-heavy on some, with its FCS.
  function automatic void put_frame(int c);
    bit [7:0] data[$];
    int len, style;
    logic [31:0] crc;
    len   = 1 + $urandom_range(0, 40);
    style = $urandom_range(0, 3);
    for (int i = 0; i < len; i++) begin
      case (style)
        0: data.push_back(8'h7E);
        1: data.push_back(8'hFF);
        default: data.push_back(8'($urandom()));
      endcase
    end
    crc = ~crc_bytes(chan_fcs32[c], data);
    data.push_back(crc[7:0]);
    data.push_back(crc[15:8]);
    if (chan_fcs32[c]) begin
      data.push_back(crc[23:16]);
      data.push_back(crc[31:24]);
    end
    foreach (data[k]) for (int i = 0; i < 8; i++) put_bit(c, data[k][i], 1'b1);
    foreach (data[k]) sent_q[c].push_back(data[k]);
    sent_len_q[c].push_back(data.size());
    // One shared flag, sometimes more.
    put_flag(c);
    if ($urandom_range(0, 3) == 0) put_flag(c);
  endfunction

  // All frames are encoded before the run; after them the line idles in flags.
  int idle_pos[TestChans];
  function automatic bit next_bit(int c);
    bit b;
    if (line_q[c].size() != 0) return line_q[c].pop_front();
    b = (idle_pos[c] != 0 && idle_pos[c] != 7);
    idle_pos[c] = (idle_pos[c] + 1) % 8;
    return b;
  endfunction

  ////// Map model: entry two cycles after the request //////
  map_entry_t map_p1, map_p2;
  always_ff @(posedge clk) begin
    map_p1 <= map.req_valid ? map_tab[map.req_hwy][map.req_slot] : '0;
    map_p2 <= map_p1;
  end
  assign map.rsp_entry = map_p2;

  ////// Pool and mirrors model //////
  logic [31:0] pool_mem[PoolWords];
  bit pool_tag[PoolWords];
  logic [RegionWordW-1:0] rp_tab[C];
  bit rp_lap[C], wp_lap[C];
  logic [RegionWordW-1:0] wp_tab[C];
  rx_rp_mirror_t rp_rd_q;

  assign pool.ready = 1'b1;
  always_ff @(posedge clk) begin
    if (pool.valid) begin
      for (int b = 0; b < 4; b++) if (pool.be[b]) pool_mem[pool.addr][8*b+:8] <= pool.data[8*b+:8];
      pool_tag[pool.addr] <= pool.tag;
    end
    if (wp_mirror.wr_en) begin
      wp_tab[wp_mirror.wr_chan] <= wp_mirror.wr_data.wp;
      wp_lap[wp_mirror.wr_chan] <= wp_mirror.wr_data.lap;
    end
    if (rp_mirror.rd_en)
      rp_rd_q <= '{lap: rp_lap[rp_mirror.rd_chan], rp: rp_tab[rp_mirror.rd_chan]};
  end
  assign rp_mirror.rd_data = rp_rd_q;

  // DMA model: drains a channel's complete words some time after a request.
  int got_frames[TestChans];
  int errors = 0;
  bit [7:0] rx_cur[TestChans][$];

  task automatic drain(int c);
    int base, size;
    logic [RegionWordW-1:0] rp;
    bit lap;
    logic [31:0] w;
    base = chan_base[c] * 4;
    size = chan_units[c] * 4;
    rp   = rp_tab[c];
    lap  = rp_lap[c];
    while (rp != wp_tab[c] || lap != wp_lap[c]) begin
      w = pool_mem[base+int'(rp)];
      if (pool_tag[base+int'(rp)]) begin
        check_frame(c, w);
      end else begin
        for (int b = 0; b < 4; b++) rx_cur[c].push_back(w[8*b+:8]);
      end
      if (int'(rp) + 1 == size) lap = !lap;
      rp = (int'(rp) + 1 == size) ? '0 : rp + 1'b1;
    end
    rp_tab[c] = rp;
    rp_lap[c] = lap;
  endtask

  task automatic check_frame(int c, logic [31:0] status);
    int len, exp_len;
    len = int'(status[LenW-1:0]);
    if (sent_len_q[c].size() == 0) begin
      $display("FAIL chan %0d: unexpected frame, status %08h", c, status);
      errors++;
      return;
    end
    exp_len = sent_len_q[c].pop_front();
    if (status[StErr] || len != exp_len) begin
      $display("FAIL chan %0d frame %0d: status %08h, expected length %0d", c, got_frames[c],
               status, exp_len);
      errors++;
    end
    for (int k = 0; k < exp_len; k++) begin
      bit [7:0] e;
      e = sent_q[c].pop_front();
      if (k < len && rx_cur[c][k] !== e) begin
        if (errors < 20)
          $display(
              "FAIL chan %0d frame %0d byte %0d: expected %02h got %02h",
              c,
              got_frames[c],
              k,
              e,
              rx_cur[c][k]
          );
        errors++;
      end
    end
    rx_cur[c].delete();
    got_frames[c]++;
  endtask

  // Requests are served after a random delay, like a busy DMA.
  bit pending[TestChans];
  always @(posedge clk) begin
    if (svc.req_valid && int'(svc.req_chan) < TestChans) pending[svc.req_chan] <= 1'b1;
  end
  initial begin
    forever begin
      @(posedge clk);
      // Like the pool port: the DMA reads only when the engine's write queue is empty.
      if ($urandom_range(0, 7) == 0 && !pool.valid) begin
        for (int c = 0; c < TestChans; c++) begin
          if (pending[c]) begin
            pending[c] = 1'b0;
            drain(c);
          end
        end
      end
    end
  end

  ////// Highway word drivers: one process drives all words //////
  logic [H-1:0] want;
  bit go = 0;
  rx_word_t pend[H];
  int group_ctr[H];
  int frame_ctr[H];
  always @(posedge clk) begin
    for (int h = 0; h < H; h++) begin
      if (words.valid[h] && words.ready[h]) want[h] <= 1'b0;
    end
  end

  task automatic build_word(int h);
    rx_word_t w;
    w.group = GroupW'(group_ctr[h]);
    w.frame_start = (group_ctr[h] == 0);
    w.aligned = 1'b1;
    for (int i = 0; i < 4; i++) begin
      int s;
      map_entry_t e;
      s = group_ctr[h] * 4 + i;
      e = map_tab[h][s];
      w.bytes[i] = 8'hFF;
      if (e.en) begin
        for (int b = 0; b < 8; b++) begin
          if (e.mask[b]) w.bytes[i][b] = next_bit(int'(e.chan));
          else w.bytes[i][b] = 1'($urandom());  // unused bits are ignored
        end
      end
    end
    pend[h] = w;
    group_ctr[h]++;
    if (group_ctr[h] == int'(S / 4)) begin
      group_ctr[h] = 0;
      frame_ctr[h]++;
    end
  endtask

  initial begin
    words.valid = '0;
    want = '0;
    forever begin
      @(posedge clk);
      #1;
      for (int h = 0; h < H; h++) begin
        if (!want[h] && go && $urandom_range(0, 3) == 0) begin
          build_word(h);
          want[h] = 1'b1;
        end
        words.data[h] = pend[h];
      end
      words.valid = want;
    end
  end

  ////// Set-up and run //////
  task automatic cfg_write(int chan, int word, logic [31:0] data);
    @(posedge clk);
    #1;
    cfg.req = 1'b1;
    cfg.we = 1'b1;
    cfg.addr = 16'((chan << 1) | word);
    cfg.wdata = data;
    do @(posedge clk); while (!cfg.gnt);
    #1;
    cfg.req = 1'b0;
  endtask

  task automatic send_tok(cmd_op_e op, int chan);
    @(posedge clk);
    #1;
    tok.valid = 1'b1;
    tok.data  = '{op: op, dir: 1'b0, chan: ChanW'(chan)};
    do @(posedge clk); while (!tok.ready);
    #1;
    tok.valid = 1'b0;
  endtask

  assign tok_done.ready = 1'b1;
  assign ev.ready = 1'b1;

  initial begin
    int next_slot[H];
    int unit;
    cfg.req   = 0;
    tok.valid = 0;
    for (int h = 0; h < H; h++) begin
      next_slot[h] = 0;
      group_ctr[h] = 0;
      frame_ctr[h] = 0;
      for (int s = 0; s < S; s++) map_tab[h][s] = '0;
    end
    for (int c = 0; c < int'(C); c++) begin
      rp_tab[c] = '0;
      rp_lap[c] = 0;
      wp_lap[c] = 0;
      wp_tab[c] = '0;
    end
    // Channel c on highway c % 2: a 32-slot superchannel, Nx56 and random masks.
    unit = 0;
    for (int c = 0; c < TestChans; c++) begin
      int n, h;
      bit [7:0] mask;
      h = c % ((H > 1) ? 2 : 1);
      n = (c == 0) ? ((S >= 64) ? 32 : 8) : 1 + $urandom_range(0, 3);
      mask = (c % 3 == 1) ? 8'h7F : ((c % 3 == 2) ? 8'($urandom_range(1, 255)) : 8'hFF);
      $display("chan %0d: highway %0d, %0d slots, mask %02h, fcs%0d", c, h, n, mask,
               c[0] ? 32 : 16);
      chan_hwy[c]   = h;
      chan_slots[c] = n;
      chan_fcs32[c] = c[0];
      chan_units[c] = (n + 1) / 2 + 1;
      chan_base[c]  = unit;
      unit += chan_units[c];
      // Narrow channels carry fewer frames so every channel ends at about the same time.
      frames_want[c] = (Frames * n * $countones(mask)) / 32;
      if (frames_want[c] < 6) frames_want[c] = 6;
      if (frames_want[c] > Frames) frames_want[c] = Frames;
      ones_run[c]   = 0;
      got_frames[c] = 0;
      for (int k = 0; k < n && next_slot[h] < int'(S); k++) begin
        map_tab[h][next_slot[h]] = '{en: 1'b1, mask: mask, chan: ChanW'(c)};
        next_slot[h]++;
      end
      idle_pos[c] = 0;
      for (int k = 0; k < 8; k++) put_flag(c);
      for (int f = 0; f < frames_want[c]; f++) put_frame(c);
    end
    repeat (5) @(posedge clk);
    rst_n = 1;
    wait (init_done);
    for (int c = 0; c < TestChans; c++) begin
      cfg_write(c, 0, {2'b0, 14'd0, 14'b0, 1'b0, chan_fcs32[c]});
      cfg_write(c, 1, {5'b0, 5'd0, 1'b0, 11'(chan_units[c]), 10'(chan_base[c])});
      send_tok(CmdStart, c);
    end
    repeat (20) @(posedge clk);
    go = 1;
    // Run until every frame has been received, or time out.
    fork
      begin
        bit done;
        do begin
          repeat (1000) @(posedge clk);
          done = 1;
          for (int c = 0; c < TestChans; c++) if (got_frames[c] < frames_want[c]) done = 0;
        end while (!done);
      end
      begin
        repeat (4000000) @(posedge clk);
        $display("FAIL: timeout");
        errors++;
      end
    join_any
    for (int c = 0; c < TestChans; c++) begin
      if (got_frames[c] != frames_want[c]) begin
        $display("FAIL chan %0d: %0d frames in, %0d out, %0d line bits left", c, frames_want[c],
                 got_frames[c], line_q[c].size());
        errors++;
      end
    end
    begin
      int sent = 0, got = 0;
      foreach (got_frames[c]) begin
        got += got_frames[c];
        sent += frames_want[c];
      end
      if (errors == 0) $display("PASS tb_mdh_rx_engine: %0d frames in, %0d out", sent, got);
      else $display("FAIL tb_mdh_rx_engine: %0d errors, %0d frames in, %0d out", errors, sent, got);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
