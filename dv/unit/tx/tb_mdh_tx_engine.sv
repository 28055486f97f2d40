// Unit test of mdh_tx_engine: a pool model feeds frames per channel (header word
// then data), requests come one slot ahead per highway, and a bit-serial decoder
// recovers each channel's frames from the bytes sent. Run by make test; +seed=N.
module tb_mdh_tx_engine;
  import mdh_pkg::*;
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned S = mdh_cfg_pkg::NumSlots;
  localparam int unsigned C = mdh_cfg_pkg::NumChannels;
  localparam int unsigned TestChans = (C < 10) ? C : 10;
  localparam int unsigned Frames = 24;

  logic clk = 0, rst_n = 0;
  always #6.25 clk = ~clk;

  mdh_hwy_tx_if hwy ();
  mdh_map_if map ();
  mdh_regbus_if cfg ();
  mdh_stream_if #(.data_t(cmd_t)) tok ();
  mdh_stream_if #(.data_t(cmd_t)) tok_done ();
  mdh_poolrd_if pool ();
  mdh_mirror_if #(.data_t(tx_wp_mirror_t)) wp_mirror ();
  mdh_mirror_if #(.data_t(tx_rp_mirror_t)) rp_mirror ();
  mdh_svc_if svc ();
  mdh_stream_if #(.data_t(event_t)) ev ();
  logic init_done;

  mdh_tx_engine u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .enable_i   (1'b1),
    .hwy,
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

  ////// Channels //////
  map_entry_t map_tab[H][S];
  bit chan_fcs32[TestChans];
  int chan_units[TestChans];
  int chan_base[TestChans];
  int chan_min_flags[TestChans];
  bit chan_ones[TestChans];
  bit [7:0] frames_q[TestChans][$];  // payload octets of every frame, in order
  int lens_q[TestChans][$];
  int errors = 0;
  int frames_want[TestChans];

  ////// Map model //////
  map_entry_t map_p1, map_p2;
  always_ff @(posedge clk) begin
    map_p1 <= map.req_valid ? map_tab[map.req_hwy][map.req_slot] : '0;
    map_p2 <= map_p1;
  end
  assign map.rsp_entry = map_p2;

  ////// Pool model and DMA model //////
  logic [31:0] pool_mem[PoolWords];
  bit pool_tag[PoolWords];
  logic [31:0] rd_p1, rd_p2;
  bit tag_p1, tag_p2;
  logic [RegionWordW-1:0] wp_tab[C];
  tx_rp_mirror_t rp_tab[C];
  tx_wp_mirror_t wp_rd_q;

  assign pool.ready = 1'b1;
  always_ff @(posedge clk) begin
    rd_p1  <= pool_mem[pool.addr];
    tag_p1 <= pool_tag[pool.addr];
    rd_p2  <= rd_p1;
    tag_p2 <= tag_p1;
    if (rp_mirror.wr_en) rp_tab[rp_mirror.wr_chan] <= rp_mirror.wr_data;
    if (wp_mirror.rd_en) wp_rd_q <= '{wp: wp_tab[wp_mirror.rd_chan]};
  end
  assign pool.rdata = rd_p2;
  assign pool.rtag = tag_p2;
  assign pool.rvalid = 1'b1;
  assign wp_mirror.rd_data = wp_rd_q;

  // The DMA model copies the next words of the channel's frames into its region.
  int feed_frame[TestChans], feed_pos[TestChans];
  bit [7:0] feed_q[TestChans][$];
  int feed_len_q[TestChans][$];

  // Underrun: the DMA model withholds channel 0's data in the middle of its frame
  // UrFrame (longer than the region) long enough for the pool to run dry.
  localparam int UrFrame = 3;
  int cycle = 0;
  int fed_frames[TestChans];
  int got[TestChans];
  int withhold_until = 0;
  int underruns = 0;

  task automatic refill(int c);
    int size, used, rp_word;
    if (c == 0 && got[0] == UrFrame && fed_frames[0] == UrFrame && withhold_until == 0) begin
      withhold_until = cycle + 200000;
      $display("tb: channel 0 data withheld from cycle %0d in frame %0d", cycle, UrFrame);
    end
    if (c == 0 && cycle < withhold_until) return;
    size = chan_units[c] * 4;
    rp_word = int'(rp_tab[c].rp[RegionWordW+1:2]);
    used = (int'(wp_tab[c]) - rp_word + size) % size;
    while (used < size - 1 && (feed_len_q[c].size() != 0)) begin
      logic [31:0] w;
      int addr;
      addr = chan_base[c] * 4 + int'(wp_tab[c]);
      if (feed_pos[c] == 0) begin
        w = 32'(feed_len_q[c][0]);
        pool_tag[addr] = 1'b1;
        feed_pos[c] = 1;
      end else begin
        w = '0;
        for (int b = 0; b < 4; b++) begin
          if (feed_q[c].size() != 0 && (feed_pos[c] - 1) * 4 + b < feed_len_q[c][0])
            w[8*b+:8] = feed_q[c].pop_front();
        end
        pool_tag[addr] = 1'b0;
        feed_pos[c]++;
        if ((feed_pos[c] - 1) * 4 >= feed_len_q[c][0]) begin
          void'(feed_len_q[c].pop_front());
          feed_pos[c] = 0;
          fed_frames[c]++;
        end
      end
      pool_mem[addr] = w;
      wp_tab[c] = RegionWordW'((int'(wp_tab[c]) + 1) % size);
      used++;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if ($urandom_range(0, 15) == 0) for (int c = 0; c < TestChans; c++) refill(c);
    end
  end

  ////// Requests: each highway asks for slot s+1 every few cycles //////
  int next_slot[H];
  logic [H-1:0] req_want;
  bit go = 0;
  always @(posedge clk) begin
    for (int h = 0; h < H; h++) if (hwy.req_valid[h] && hwy.req_ready[h]) req_want[h] <= 1'b0;
  end
  initial begin
    hwy.req_valid = '0;
    req_want = '0;
    forever begin
      @(posedge clk);
      #1;
      for (int h = 0; h < H; h++) begin
        // At most two requests per highway in flight, as the real prefetch has.
        if (!req_want[h] && go && outstanding[h] < 2 && $urandom_range(0, 5) == 0) begin
          hwy.req_data[h] = '{
              slot: SlotW'(next_slot[h]),
              frame_start: (next_slot[h] == 0),
              line_ok: 1'b1,
              fill: 1'b0
          };
          next_slot[h] = (next_slot[h] + 1) % int'(S);
          req_want[h] = 1'b1;
          outstanding[h]++;
        end
      end
      hwy.req_valid = req_want;
    end
  end

  ////// Decoder: bytes per highway, in request order, back to line bits per channel //////
  int outstanding[H];
  int byte_slot[H][$];
  int ones_run[TestChans];
  bit [7:0] cur_oct[TestChans];
  int cur_bits[TestChans];
  bit [7:0] cur_frame[TestChans][$];
  bit in_frame[TestChans];
  int flags_between[TestChans];

  assign hwy.byte_ready = '1;
  always @(posedge clk) begin
    for (int h = 0; h < H; h++) begin
      if (hwy.req_valid[h] && hwy.req_ready[h]) byte_slot[h].push_back(int'(hwy.req_data[h].slot));
      if (hwy.byte_valid[h]) begin
        int s;
        map_entry_t e;
        s = byte_slot[h].pop_front();
        outstanding[h]--;
        e = map_tab[h][s];
        if (e.en && e.mask != 0) begin
          for (int b = 0; b < 8; b++) if (e.mask[b]) rx_bit(int'(e.chan), hwy.byte_data[h][b]);
        end else if (hwy.byte_data[h] != 8'hFF) begin
          $display("FAIL highway %0d slot %0d: unmapped slot sent %02h", h, s, hwy.byte_data[h]);
          errors++;
        end
      end
    end
  end

  function automatic void rx_bit(int c, bit b);
    if (c >= int'(TestChans)) return;
    if (b) begin
      ones_run[c]++;
      if (ones_run[c] == 7) in_frame[c] = 0;  // abort or ones idle
      if (ones_run[c] < 7) push_bit(c, 1'b1);
      return;
    end
    if (ones_run[c] == 5) begin
      ones_run[c] = 0;  // stuffed zero
      return;
    end
    if (ones_run[c] == 6) begin
      // Flag: drop its first seven bits from the octet assembly, close the frame.
      ones_run[c] = 0;
      flag(c);
      return;
    end
    ones_run[c] = 0;
    push_bit(c, 1'b0);
  endfunction

  bit [6:0] hist[TestChans];
  int hist_n[TestChans];
  function automatic void push_bit(int c, bit b);
    // Seven-bit delay so a flag's leading bits never reach the octets.
    if (hist_n[c] == 7) begin
      bit o;
      o = hist[c][6];
      if (in_frame[c]) begin
        cur_oct[c][cur_bits[c]] = o;
        cur_bits[c]++;
        if (cur_bits[c] == 8) begin
          cur_frame[c].push_back(cur_oct[c]);
          cur_bits[c] = 0;
        end
      end
    end else begin
      hist_n[c]++;
    end
    hist[c] = {hist[c][5:0], b};
  endfunction

  function automatic void flag(int c);
    if (in_frame[c] && (cur_frame[c].size() != 0 || cur_bits[c] != 0)) close_frame(c);
    else flags_between[c]++;
    in_frame[c] = 1;
    hist_n[c]   = 0;
    cur_bits[c] = 0;
    cur_frame[c].delete();
  endfunction

  function automatic void close_frame(int c);
    int n, exp_len, fcs_n;
    logic [31:0] crc;
    fcs_n = chan_fcs32[c] ? 4 : 2;
    n = cur_frame[c].size();
    if (lens_q[c].size() == 0) begin
      $display("FAIL chan %0d: unexpected frame of %0d octets", c, n);
      errors++;
      return;
    end
    exp_len = lens_q[c].pop_front();
    crc = '1;
    foreach (cur_frame[c][k]) begin
      for (int i = 0; i < 8; i++) begin
        if (chan_fcs32[c])
          crc = (crc[0] ^ cur_frame[c][k][i]) ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
        else
          crc[15:0] = (crc[0] ^ cur_frame[c][k][i]) ? ((crc[15:0] >> 1) ^ 16'h8408) : (crc[15:0] >> 1);
      end
    end
    if (cur_bits[c] != 0 || n != exp_len + fcs_n
        || (chan_fcs32[c] ? crc != Fcs32Good : crc[15:0] != Fcs16Good)) begin
      $display("FAIL chan %0d frame %0d: %0d octets + %0d bits, expected %0d, crc %08h", c, got[c],
               n, cur_bits[c], exp_len + fcs_n, crc);
      errors++;
    end
    for (int k = 0; k < exp_len; k++) begin
      bit [7:0] e;
      e = frames_q[c].pop_front();
      if (k < n && cur_frame[c][k] != e && errors < 20) begin
        $display("FAIL chan %0d frame %0d octet %0d: expected %02h got %02h", c, got[c], k, e,
                 cur_frame[c][k]);
        errors++;
      end
    end
    if (got[c] != 0 && flags_between[c] + 1 < chan_min_flags[c] && !chan_ones[c]) begin
      $display("FAIL chan %0d frame %0d: %0d flags before it, minimum %0d", c, got[c],
               flags_between[c] + 1, chan_min_flags[c]);
      errors++;
    end
    flags_between[c] = 0;
    got[c]++;
  endfunction

  ////// Set-up //////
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
    tok.data  = '{op: op, dir: 1'b1, chan: ChanW'(chan)};
    do @(posedge clk); while (!tok.ready);
    #1;
    tok.valid = 1'b0;
  endtask

  assign tok_done.ready = 1'b1;
  assign ev.ready = 1'b1;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ev.valid && ev.data.ev_type == EvUnderrun) begin
      if (ev.data.chan != 0) begin
        $display("FAIL: underrun on channel %0d", ev.data.chan);
        errors++;
      end
      underruns++;
    end
  end

  initial begin
    int slot_of[H];
    int unit;
    cfg.req   = 0;
    tok.valid = 0;
    for (int h = 0; h < H; h++) begin
      slot_of[h] = 0;
      next_slot[h] = 0;
      outstanding[h] = 0;
      for (int s = 0; s < S; s++) map_tab[h][s] = '0;
    end
    for (int c = 0; c < int'(C); c++) begin
      wp_tab[c] = '0;
      rp_tab[c] = '0;
    end
    unit = 0;
    for (int c = 0; c < TestChans; c++) begin
      int n, h;
      bit [7:0] mask;
      h = c % ((H > 1) ? 2 : 1);
      n = (c == 0) ? ((S >= 64) ? 32 : 8) : 1 + $urandom_range(0, 3);
      mask = (c % 3 == 1) ? 8'h7F : ((c % 3 == 2) ? (8'($urandom_range(1, 255)) | 8'h11) : 8'hFF);
      chan_fcs32[c] = c[0];
      chan_units[c] = (n + 1) / 2 + 1;
      chan_base[c] = unit;
      chan_min_flags[c] = 1 + (c % 3);
      chan_ones[c] = (c % 4 == 3);
      unit += chan_units[c];
      for (int k = 0; k < n && slot_of[h] < int'(S); k++) begin
        map_tab[h][slot_of[h]] = '{en: 1'b1, mask: mask, chan: ChanW'(c)};
        slot_of[h]++;
      end
      ones_run[c] = 0;
      hist_n[c] = 0;
      in_frame[c] = 0;
      cur_bits[c] = 0;
      got[c] = 0;
      flags_between[c] = 0;
      feed_pos[c] = 0;
      fed_frames[c] = 0;
      // Narrow channels carry fewer frames so every channel ends at about the same time.
      frames_want[c] = (Frames * n * $countones(mask)) / 32;
      if (frames_want[c] < 6) frames_want[c] = 6;
      if (frames_want[c] > Frames) frames_want[c] = Frames;
      for (int f = 0; f < frames_want[c]; f++) begin
        int len, style;
        len   = 1 + $urandom_range(0, 30);
        style = $urandom_range(0, 3);
        // Channel 0's frame UrFrame is longer than its region and underruns: it is
        // aborted on the line, so the decoder must not see it.
        if (c == 0 && f == UrFrame) len = 600;
        if (!(c == 0 && f == UrFrame)) lens_q[c].push_back(len);
        feed_len_q[c].push_back(len);
        for (int i = 0; i < len; i++) begin
          bit [7:0] o;
          o = (style == 0) ? 8'h7E : ((style == 1) ? 8'hFF : 8'($urandom()));
          if (!(c == 0 && f == UrFrame)) frames_q[c].push_back(o);
          feed_q[c].push_back(o);
        end
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1;
    wait (init_done);
    for (int c = 0; c < TestChans; c++) begin
      cfg_write(c, 0, {24'b0, 4'(chan_min_flags[c]), 1'b0, chan_ones[c], 1'b0, chan_fcs32[c]});
      cfg_write(c, 1, {5'b0, 5'd0, 1'b0, 11'(chan_units[c]), 10'(chan_base[c])});
      send_tok(CmdStart, c);
    end
    go = 1;
    fork
      begin
        bit done;
        do begin
          repeat (1000) @(posedge clk);
          done = 1;
          for (int c = 0; c < TestChans; c++)
          if (got[c] < frames_want[c] - ((c == 0) ? 1 : 0)) done = 0;
        end while (!done);
      end
      begin
        repeat (3000000) @(posedge clk);
        $display("FAIL: timeout");
        errors++;
      end
    join_any
    begin
      int sent = 0, rcvd = 0;
      for (int c = 0; c < TestChans; c++) begin
        sent += frames_want[c] - ((c == 0) ? 1 : 0);
        rcvd += got[c];
        if (got[c] != frames_want[c] - ((c == 0) ? 1 : 0)) begin
          $display("FAIL chan %0d: %0d frames in, %0d out", c, frames_want[c], got[c]);
          errors++;
        end
      end
      if (underruns != 1) begin
        $display("FAIL: %0d underrun events, expected 1 (channel 0, frame %0d)", underruns,
                 UrFrame);
        errors++;
      end
      if (errors == 0) $display("PASS tb_mdh_tx_engine: %0d frames in, %0d out", sent, rcvd);
      else
        $display("FAIL tb_mdh_tx_engine: %0d errors, %0d frames in, %0d out", errors, sent, rcvd);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
