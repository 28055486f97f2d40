// tb_bfm_selftest.sv: self-test of the bus-functional models, no DUT: framer bit period, frame
// pulses, faults, loopback and files; memory stall ratio, latency (from 0), order, ERR rules and
// modes, stall windows, memory taken back; both bus checkers and the host's latency bound.
`timescale 1ns / 1ps
module tb_bfm_selftest;
  import mdh_dv_pkg::*;

  localparam int unsigned SlotsA = 128;  // line-card highway with a clock stop
  localparam int unsigned SlotsB = 32;  // minimal highway with pulse faults and loopback
  localparam int unsigned BitsA = 8 * SlotsA;
  localparam int unsigned BitsB = 8 * SlotsB;
  localparam real PpmA = 100.0;
  localparam real PpmB = -250.0;
  localparam real PhaseA = 40.0;
  localparam real PhaseB = 3.5;
  localparam real BitNsA = 125000.0 / BitsA / (1.0 + PpmA * 1.0e-6);
  localparam real BitNsB = 125000.0 / BitsB / (1.0 + PpmB * 1.0e-6);
  localparam int unsigned StimFramesA = 8;
  localparam int unsigned StopFrameA = 6;
  localparam real StopUsA = 20.0;
  localparam int unsigned StopFrameA2 = 2;  // a second stop, inside a frame
  localparam int unsigned StopBitA2 = 24;
  localparam real StopUsA2 = 10.0;
  localparam real EdgeTolNs = 0.002;  // two precision steps
  localparam int unsigned RunFrames = 10;
  localparam int unsigned Beats = 20000;
  localparam real StallP = 0.5;
  localparam int unsigned AckMin = 1;
  localparam int unsigned AckMax = 3;
  localparam logic [19:0] ErrAddr = 20'hFFF00;
  localparam logic [19:0] RuleAddr = 20'hFFE00;  // writes get ERR twice, reads never
  localparam logic [19:0] OwnAddr = 20'hFFD00;  // taken back, then given again

  string       dir = "build/bfm_selftest";
  int unsigned errors = 0;
  logic        clk;
  logic        rst_n;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("%t ERROR selftest: %s", $realtime, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  ////// Framers //////

  logic        clk_a;
  logic        fp_a;
  logic        rxd_a;
  logic        txd_a;
  logic [31:0] frames_a;
  logic        clk_b;
  logic        fp_b;
  logic        rxd_b;
  logic        txd_b;
  logic [31:0] frames_b;

  mdh_framer_bfm #(
    .NumSlots(SlotsA),
    .HwyIndex(0)
  ) u_framer_a (
    .hw_clk_o   (clk_a),
    .hw_fp_o    (fp_a),
    .hw_rxd_o   (rxd_a),
    .hw_txd_i   (txd_a),
    .frame_cnt_o(frames_a)
  );

  mdh_framer_bfm #(
    .NumSlots(SlotsB),
    .HwyIndex(1)
  ) u_framer_b (
    .hw_clk_o   (clk_b),
    .hw_fp_o    (fp_b),
    .hw_rxd_o   (rxd_b),
    .hw_txd_i   (txd_b),
    .frame_cnt_o(frames_b)
  );

  byte unsigned    stim_a                 [$];
  bit              tx_bits_a              [$];  // launched on A, by bit index
  bit              tx_bits_b              [$];
  int unsigned     edges_a = 0;
  int unsigned     edges_b = 0;
  real             first_a;
  real             last_a;
  real             first_b;
  real             last_b;
  longint unsigned pulses_a = 0;
  longint unsigned pulses_b = 0;
  int unsigned     prbs_a = 32'hACE1;
  int unsigned     prbs_b = 32'h1234_5678;

  // Stand-in for the block on highway A: samples rxd and fp, launches txd, on the rising edge.
  always @(posedge clk_a) begin : block_a
    int unsigned k;
    int unsigned idx;
    real         dt;
    real         expect_dt;
    bit          exp_rx;
    k = edges_a;
    if (k == 0) begin
      first_a = $realtime;
    end else begin
      dt        = $realtime - last_a;
      expect_dt = BitNsA;
      if (k == StopFrameA * BitsA) expect_dt = BitNsA + StopUsA * 1000.0;
      if (k == StopFrameA2 * BitsA + StopBitA2) expect_dt = BitNsA + StopUsA2 * 1000.0;
      if (dt - expect_dt > EdgeTolNs || expect_dt - dt > EdgeTolNs) begin
        fail($sformatf("A: bit %0d period %0.4f ns, expected %0.4f", k, dt, expect_dt));
      end
    end
    last_a = $realtime;
    if (fp_a != (k % BitsA == 0)) fail($sformatf("A: frame pulse %0d at bit %0d", fp_a, k));
    if (fp_a) pulses_a++;
    if (frames_a != k / BitsA + 1) begin
      fail($sformatf("A: frame count %0d at bit %0d", frames_a, k));
    end
    idx    = (k / BitsA) * SlotsA + (k % BitsA) / 8;
    exp_rx = (idx < stim_a.size()) ? stim_a[idx][3'(k%8)] : 1'b1;
    if (rxd_a != exp_rx) fail($sformatf("A: rxd %0d at bit %0d, file says %0d", rxd_a, k, exp_rx));
    txd_a <= prbs_a[0];
    tx_bits_a.push_back(prbs_a[0]);
    void'(xorshift32(prbs_a));
    edges_a++;
  end

  // Highway B in loopback: rxd must repeat the transmit bit of one frame earlier.
  always @(posedge clk_b) begin : block_b
    int unsigned k;
    real         dt;
    bit          exp_fp;
    bit          exp_rx;
    int unsigned pos;
    int unsigned frame;
    k     = edges_b;
    frame = k / BitsB;
    pos   = k % BitsB;
    if (k == 0) begin
      first_b = $realtime;
    end else begin
      dt = $realtime - last_b;
      if (dt - BitNsB > EdgeTolNs || BitNsB - dt > EdgeTolNs) begin
        fail($sformatf("B: bit %0d period %0.4f ns, expected %0.4f", k, dt, BitNsB));
      end
    end
    last_b = $realtime;
    // Faults: frame 3 missing, frame 5 one bit early, frame 7 one bit late.
    exp_fp = (pos == 0 && frame != 3 && frame != 5 && frame != 7) ||
        (frame == 4 && pos == BitsB - 1) || (frame == 7 && pos == 1);
    if (fp_b != exp_fp)
      fail($sformatf("B: frame pulse %0d at frame %0d bit %0d", fp_b, frame, pos));
    if (fp_b) pulses_b++;
    exp_rx = (k >= BitsB) ? tx_bits_b[k-BitsB] : 1'b1;
    if (rxd_b != exp_rx)
      fail($sformatf("B: looped rxd %0d at bit %0d, expected %0d", rxd_b, k, exp_rx));
    txd_b <= prbs_b[0];
    tx_bits_b.push_back(prbs_b[0]);
    void'(xorshift32(prbs_b));
    edges_b++;
  end

  task automatic write_stim_a(string path);
    int          fd;
    int unsigned rnd;
    rnd = 32'h600D_5EED;
    fd  = $fopen(path, "w");
    if (fd == 0) $fatal(1, "selftest: cannot write %s", path);
    $fdisplay(fd, "# highway A, %0d frames", StimFramesA);
    for (int i = 0; i < StimFramesA * SlotsA; i++) begin
      stim_a.push_back(8'(xorshift32(rnd)));
      // Mixed layout: 16 bytes per line, blank-separated, a comment on some lines.
      $fwrite(fd, "%02x%s", stim_a[i],
              (i % 16 == 15) ? ((i % 64 == 63) ? "  # row\n" : "\n") : " ");
    end
    $fclose(fd);
  endtask

  task automatic check_framers();
    int                 fd;
    int                 c;
    int unsigned        nbytes;
    int unsigned        bad;
    real                mean;
    logic         [7:0] expect_byte;
    byte unsigned       got         [$];
    // Mean bit period over the whole run: the ppm setting, to a small fraction of a ppm.
    mean = (last_a - first_a - (StopUsA + StopUsA2) * 1000.0) / real'(edges_a - 1);
    if ((mean - BitNsA) / BitNsA > 1.0e-8 || (BitNsA - mean) / BitNsA > 1.0e-8) begin
      fail($sformatf("A: mean bit period %0.6f ns, expected %0.6f", mean, BitNsA));
    end
    $display("selftest: A mean bit %0.6f ns (%0.3f ppm vs nominal), %0d bits, %0d pulses", mean,
             (125000.0 / BitsA / mean - 1.0) * 1.0e6, edges_a, pulses_a);
    mean = (last_b - first_b) / real'(edges_b - 1);
    if ((mean - BitNsB) / BitNsB > 1.0e-8 || (BitNsB - mean) / BitNsB > 1.0e-8) begin
      fail($sformatf("B: mean bit period %0.6f ns, expected %0.6f", mean, BitNsB));
    end
    $display("selftest: B mean bit %0.6f ns (%0.3f ppm vs nominal), %0d bits, %0d pulses", mean,
             (125000.0 / BitsB / mean - 1.0) * 1.0e6, edges_b, pulses_b);
    if (edges_a < RunFrames * BitsA || edges_b < RunFrames * BitsB) fail("framers ran short");
    // Frame-pulse log: spacing is one frame of the set ppm, plus the clock stops.
    fd = $fopen({dir, "/out/fp_hwy0.txt"}, "r");
    begin
      string line;
      string toks[$];
      real   prev;
      real   t;
      int    frame;
      bit    ok;
      frame = -1;
      while ($fgets(
          line, fd
      ) > 0) begin
        split_line(line, toks);
        if (toks.size() != 2) continue;
        if (dec_value(toks[0], ok) != frame + 1) fail($sformatf("fp log: frame %s", toks[0]));
        frame++;
        t = real_value(toks[1], ok);
        if (frame > 0) begin
          real expect_dt;
          expect_dt = BitsA * BitNsA + ((frame == StopFrameA) ? StopUsA * 1000.0 : 0.0) +
              ((frame == StopFrameA2 + 1) ? StopUsA2 * 1000.0 : 0.0);
          if (t - prev - expect_dt > EdgeTolNs || expect_dt - (t - prev) > EdgeTolNs) begin
            fail($sformatf(
                 "fp log: frame %0d spacing %0.3f ns, expected %0.3f", frame, t - prev, expect_dt));
          end
        end
        prev = t;
      end
      $fclose(fd);
      if (frame + 1 < RunFrames) fail($sformatf("fp log has %0d frames", frame + 1));
    end
    // Captured transmit line: bit k is the bit launched at rising edge k.
    fd = $fopen({dir, "/out/txline_hwy0.hex"}, "r");
    if (fd == 0) begin
      fail("no txline_hwy0.hex");
      return;
    end
    begin
      string line;
      string toks[$];
      bit    ok;
      while ($fgets(
          line, fd
      ) > 0) begin
        split_line(line, toks);
        foreach (toks[i]) got.push_back(8'(hex_value(toks[i], ok)));
      end
    end
    $fclose(fd);
    nbytes = got.size();
    bad    = 0;
    for (int i = 0; i < nbytes; i++) begin
      for (int b = 0; b < 8; b++) expect_byte[b] = tx_bits_a[8*i+b];
      if (got[i] != expect_byte) bad++;
    end
    if (bad != 0 || nbytes < (RunFrames - 1) * SlotsA) begin
      fail($sformatf("txline: %0d bytes, %0d differ from the launched bits", nbytes, bad));
    end
    $display("selftest: txline %0d bytes match the launched bits", nbytes);
  endtask

  ////// Host master into a memory: stall ratio, latency, order, ERR //////

  logic        h_cyc;
  logic        h_stb;
  logic        h_we;
  logic [19:0] h_adr;
  logic [31:0] h_dat_w;
  logic [ 3:0] h_sel;
  logic [31:0] h_dat_r;
  logic        h_ack;
  logic        h_err;
  logic        h_stall;

  mdh_wb_host_bfm u_host (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .wb_cyc_o  (h_cyc),
    .wb_stb_o  (h_stb),
    .wb_we_o   (h_we),
    .wb_adr_o  (h_adr),
    .wb_dat_o  (h_dat_w),
    .wb_sel_o  (h_sel),
    .wb_dat_i  (h_dat_r),
    .wb_ack_i  (h_ack),
    .wb_err_i  (h_err),
    .wb_stall_i(h_stall)
  );

  mdh_wb_mem_bfm #(
    .AddrW(20)
  ) u_mem (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .wb_cyc_i   (h_cyc),
    .wb_stb_i   (h_stb),
    .wb_we_i    (h_we),
    .wb_adr_i   (h_adr),
    .wb_dat_i   (h_dat_w),
    .wb_sel_i   (h_sel),
    .wb_dat_o   (h_dat_r),
    .wb_ack_o   (h_ack),
    .wb_err_o   (h_err),
    .wb_stall_o (h_stall),
    .mon_valid_o(),
    .mon_we_o   (),
    .mon_adr_o  (),
    .mon_dat_o  (),
    .mon_sel_o  (),
    .mon_err_o  ()
  );

  // Latency from the accepting edge to the edge that samples the answer.
  longint unsigned cyc_no = 0;
  longint unsigned accept_at    [$];
  int unsigned     lat_hist     [8];
  longint unsigned lat_last = 0;
  always @(posedge clk) begin : latency_mon
    cyc_no++;
    if (rst_n && h_stb && !h_stall) accept_at.push_back(cyc_no);
    if (rst_n && (h_ack || h_err)) begin
      longint unsigned lat;
      lat = cyc_no - accept_at.pop_front();
      lat_hist[(lat>7)?3'd7 : 3'(lat)]++;
      lat_last = lat;
    end
  end

  function automatic logic [31:0] pattern(int unsigned i);
    return (i * 32'h0101_0101) ^ 32'hA5C3_0000 ^ (i << 20);
  endfunction

  // One pass of writes then reads with latencies in [lat_min, lat_max]; counters are compared as
  // differences, so passes may follow each other.
  task automatic check_memory(int unsigned lat_min, int unsigned lat_max, int unsigned seed);
    int unsigned            ids   [$];
    int unsigned            id;
    logic            [31:0] dat;
    bit                     err;
    int unsigned            bad;
    real                    ratio;
    longint unsigned        acc0;
    longint unsigned        rsp0;
    longint unsigned        err0;
    longint unsigned        off0;
    longint unsigned        stl0;
    u_mem.configure(StallP, lat_min, lat_max, seed);
    foreach (lat_hist[i]) lat_hist[i] = 0;
    acc0 = u_mem.accepted;
    rsp0 = u_mem.responses;
    err0 = u_mem.err_responses;
    off0 = u_mem.offered;
    stl0 = u_mem.stalled;
    for (int unsigned i = 0; i < Beats; i++) begin
      u_host.post(1'b1, 20'(4 * i), pattern(i), 1'b0, "write", id);
    end
    u_host.wait_idle();  // the memory's master rule: WE constant while answers are due
    for (int unsigned i = 0; i < Beats; i++) begin
      u_host.post(1'b0, 20'(4 * i), 32'h0, 1'b0, "read", id);
      ids.push_back(id);
    end
    u_host.wait_idle();
    bad = 0;
    for (int unsigned i = 0; i < Beats; i++) begin
      u_host.take(ids[i], dat, err);
      if (dat != pattern(i) || err) bad++;
    end
    if (bad != 0)
      fail($sformatf("memory: %0d of %0d reads returned another beat's data", bad, Beats));
    u_host.write_expect_err(ErrAddr, 32'h1234_5678, "err write");
    u_host.read_expect_err(ErrAddr, "err read");
    u_host.read(20'h0, dat, "read after ERR");
    if (dat != pattern(0)) fail("memory: read after ERR returned the wrong word");
    if (u_mem.peek(ErrAddr) != 32'h0) fail("memory: a write answered ERR changed the word");
    ratio = real'(u_mem.stalled - stl0) / real'(u_mem.offered - off0);
    $display("selftest: memory %0d offered, %0d stalled, ratio %0.4f, busy %0d of %0d cycles",
             u_mem.offered - off0, u_mem.stalled - stl0, ratio, u_mem.busy_cycles, u_mem.cycles);
    $display("selftest: latency histogram 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7+:%0d",
             lat_hist[0], lat_hist[1], lat_hist[2], lat_hist[3], lat_hist[4], lat_hist[5],
             lat_hist[6], lat_hist[7]);
    if (ratio < StallP - 0.02 || ratio > StallP + 0.02) begin
      fail($sformatf("memory: stall ratio %0.4f outside %0.2f +/- 0.02", ratio, StallP));
    end
    if (u_mem.offered - u_mem.stalled != u_mem.accepted || u_mem.accepted - acc0 != 2 * Beats + 3 ||
        u_mem.responses - rsp0 != u_mem.accepted - acc0 || u_mem.err_responses - err0 != 2) begin
      fail($sformatf(
           "memory: %0d accepted, %0d answered, %0d ERR for %0d requests",
           u_mem.accepted - acc0,
           u_mem.responses - rsp0,
           u_mem.err_responses - err0,
           2 * Beats + 3
           ));
    end
    for (int unsigned l = 0; l < 8; l++) begin
      if ((l < lat_min || l > lat_max) && lat_hist[l] != 0 ||
          (l == lat_min || l == lat_max) && lat_hist[l] == 0) begin
        fail($sformatf(
             "memory: latency %0d drawn %0d times in [%0d, %0d]", l, lat_hist[l], lat_min, lat_max
             ));
      end
    end
    if (lat_min == 0 && u_mem.same_clock == 0) fail("memory: no answer in the accepting clock");
    if (u_host.errors != 0 || u_mem.errors != 0) begin
      fail($sformatf(
           "memory: checkers reported %0d host and %0d memory errors", u_host.errors, u_mem.errors
           ));
    end
  endtask

  // A count rule on writes: the first two writes get ERR and change nothing, reads never.
  task automatic check_err_rule();
    logic [31:0] dat;
    u_mem.add_err_rule(RuleAddr, RuleAddr + 20'd4, 1'b0, 1'b1, 2, 0.0);
    u_host.write_expect_err(RuleAddr, 32'h1111_1111, "rule write 1");
    u_host.read(RuleAddr, dat, "rule read");
    u_host.write_expect_err(RuleAddr, 32'h2222_2222, "rule write 2");
    u_host.write(RuleAddr, 32'h3333_3333, "rule write 3");
    u_host.read(RuleAddr, dat, "rule read after");
    if (dat != 32'h3333_3333 || u_mem.rules_fired() != 2) begin
      fail($sformatf("memory: rule gave %0d ERRs, word 0x%08x", u_mem.rules_fired(), dat));
    end
  endtask

  // Stall windows: one with stall 1 holds a read until it ends; one with stall 0 and latency 20
  // answers 20 clocks after acceptance, as the latency monitor and the host's own measure agree,
  // and the host's bound of 10 flags it. Memory taken back: a read of it is flagged, a read after
  // it is given again is not.
  task automatic check_windows_and_owner();
    logic        [31:0] dat;
    realtime            t0;
    int unsigned        host_errors;
    int unsigned        mem_errors;
    u_mem.configure(0.0, 1, 1, 13);
    t0 = $realtime;
    u_mem.add_stall_window(t0 + 100.0, t0 + 2100.0, 1.0, 1, 1);
    u_mem.add_stall_window(t0 + 3000.0, t0 + 5000.0, 0.0, 20, 20);
    #200;
    u_host.read(OwnAddr, dat, "read in a stall window");
    if ($realtime < t0 + 2100.0) fail("memory: a read answered inside a window that stalls all");
    #(t0 + 3100.0 - $realtime);
    $display("selftest: planted, the host flags an answer past its bound:");
    host_errors = u_host.errors;
    u_host.set_latency_bound(10, 0.0, 1'b0, '0);
    u_host.read(OwnAddr, dat, "planted read");
    u_host.set_latency_bound(0, 0.0, 1'b0, '0);
    #(t0 + 5100.0 - $realtime);
    // two windows of 2 us: 160 clocks each
    if (u_host.errors - host_errors != 1 || u_host.lat_max != 20 || lat_last != 20 ||
        u_mem.windows_fired != 2 || u_mem.win_cycles < 318 || u_mem.win_cycles > 322) begin
      fail($sformatf(
           "windows: %0d host errors of 1, latency %0d/%0d of 20, %0d windows, %0d cycles",
           u_host.errors - host_errors,
           u_host.lat_max,
           lat_last,
           u_mem.windows_fired,
           u_mem.win_cycles
           ));
    end
    $display("selftest: planted, the memory flags a read of a word taken back:");
    mem_errors = u_mem.errors;
    u_mem.take_back(OwnAddr, OwnAddr + 20'd8, "planted");
    u_host.read(OwnAddr + 20'd4, dat, "read of a word taken back");
    u_mem.give_back(OwnAddr, OwnAddr + 20'd8);
    u_host.read(OwnAddr + 20'd4, dat, "read of a word given again");
    if (u_mem.errors - mem_errors != 1 || u_mem.own_violations != 1) begin
      fail($sformatf("owner: %0d memory errors of 1", u_mem.errors - mem_errors));
    end
  endtask

  ////// The memory's checker of the master, fed with violations //////

  logic        v_cyc;
  logic        v_stb;
  logic        v_we;
  logic [31:0] v_adr;
  logic [31:0] v_dat;
  logic        v_ack;
  logic        v_err;
  logic        v_stall;

  mdh_wb_mem_bfm #(
    .MaxMessages(0)
  ) u_mem_chk (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .wb_cyc_i   (v_cyc),
    .wb_stb_i   (v_stb),
    .wb_we_i    (v_we),
    .wb_adr_i   (v_adr),
    .wb_dat_i   (v_dat),
    .wb_sel_i   (4'hF),
    .wb_dat_o   (),
    .wb_ack_o   (v_ack),
    .wb_err_o   (v_err),
    .wb_stall_o (v_stall),
    .mon_valid_o(),
    .mon_we_o   (),
    .mon_adr_o  (),
    .mon_dat_o  (),
    .mon_sel_o  (),
    .mon_err_o  ()
  );

  // Drives the raw bus between edges; each step is one cycle.
  task automatic raw(bit cyc, bit stb, bit we, logic [31:0] adr);
    @(negedge clk);
    v_cyc = cyc;
    v_stb = stb;
    v_we  = we;
    v_adr = adr;
    v_dat = adr;
  endtask

  task automatic check_master_checker();
    int unsigned base_errors;
    u_mem_chk.configure(1.0, 3, 3, 5);  // stall everything first
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    base_errors = u_mem_chk.errors;
    raw(0, 1, 1, 32'h10);  // STB without CYC
    raw(1, 1, 1, 32'h10);  // stalled ...
    raw(1, 1, 1, 32'h14);  // ... then changed
    raw(1, 0, 1, 32'h14);  // ... then withdrawn
    raw(0, 0, 0, 0);
    u_mem_chk.configure(0.0, 3, 3, 5);
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);  // the last drawn stall is 1: one more cycle
    raw(1, 1, 1, 32'h20);  // accepted
    raw(1, 1, 0, 32'h24);  // read while the write is outstanding
    raw(0, 0, 0, 0);  // CYC dropped with responses outstanding
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    if (u_mem_chk.errors - base_errors != 5) begin
      fail($sformatf(
           "master checker flagged %0d of 5 planted violations", u_mem_chk.errors - base_errors));
    end else begin
      $display("selftest: master checker flagged all 5 planted violations");
    end
  endtask

  // Bus aborts at ERR (latency 1, architecture.rst, Bus abort). Answer-all: CYC dropped the clock after an ERR with
  // an answer due is legal once BUS_TIMEOUT clocks passed without an answer (1 here), flagged at
  // the default 64; CYC must then stay low two clocks; a stalled beat may be withdrawn after an
  // ERR. Drop: the beat accepted in the ERR clock is performed but not answered, CYC kept high
  // after the ERR is legal, a beat offered after it (another transaction's) is legal and
  // neither performed nor answered, and the next cycle is answered again.
  task automatic check_err_modes();
    int unsigned     base_errors;
    int unsigned     abort_errors;
    longint unsigned aborted0;
    longint unsigned dropped0;
    longint unsigned rsp0;
    u_mem_chk.configure(0.0, 1, 1, 7);
    u_mem_chk.add_err_addr(32'h40);
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    base_errors = u_mem_chk.errors;
    aborted0 = u_mem_chk.aborted;
    u_mem_chk.set_bus_timeout(1);
    raw(1, 1, 1, 32'h40);  // answered ERR at the next edge
    raw(1, 1, 1, 32'h44);  // accepted in the ERR clock
    raw(0, 0, 0, 0);  // CYC low the clock after the ERR: its answer is abandoned
    raw(0, 0, 0, 0);
    if (u_mem_chk.errors != base_errors || u_mem_chk.aborted - aborted0 != 1) begin
      fail($sformatf(
           "answer-all: abort after ERR gave %0d errors, %0d abandoned",
           u_mem_chk.errors - base_errors,
           u_mem_chk.aborted - aborted0
           ));
    end
    // the same abort before BUS_TIMEOUT, and one with CYC low for one clock only
    u_mem_chk.set_bus_timeout(64);
    raw(1, 1, 1, 32'h40);
    raw(1, 1, 1, 32'h44);
    raw(0, 0, 0, 0);  // flagged: 1 clock after the ERR, BUS_TIMEOUT 64
    raw(0, 0, 0, 0);
    u_mem_chk.set_bus_timeout(1);
    raw(1, 1, 1, 32'h40);
    raw(1, 1, 1, 32'h44);
    raw(0, 0, 0, 0);
    raw(1, 0, 0, 0);  // flagged: CYC high again after one low clock
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    u_mem_chk.set_bus_timeout(64);
    // a beat stalled at the ERR edge, then withdrawn: legal
    raw(1, 1, 1, 32'h40);
    u_mem_chk.configure(1.0, 1, 1, 7);  // the next edges stall
    raw(1, 1, 1, 32'h44);  // stalled at the ERR edge
    raw(0, 0, 0, 0);  // withdrawn, nothing due: the cycle ends
    u_mem_chk.configure(0.0, 1, 1, 7);
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    abort_errors = u_mem_chk.errors - base_errors;
    if (abort_errors != 2) begin
      fail($sformatf("answer-all: %0d of 2 planted abort violations flagged", abort_errors));
    end
    base_errors = u_mem_chk.errors;
    u_mem_chk.set_err_drop(1'b1);
    dropped0 = u_mem_chk.dropped;
    raw(1, 1, 1, 32'h40);  // ERR at the next edge
    raw(1, 1, 1, 32'h48);  // accepted in the ERR clock: performed, not answered
    raw(1, 1, 1, 32'h4C);  // offered after the ERR: not performed, not answered
    raw(1, 0, 0, 0);  // CYC kept high after the ERR, as the master waits for BUS_TIMEOUT
    raw(1, 0, 0, 0);
    raw(0, 0, 0, 0);  // the cycle ends: CYC low two clocks
    raw(0, 0, 0, 0);
    rsp0 = u_mem_chk.responses;
    raw(1, 1, 1, 32'h50);  // a new cycle is answered
    raw(1, 0, 1, 32'h50);
    raw(0, 0, 0, 0);
    u_mem_chk.set_err_drop(1'b0);
    if (u_mem_chk.errors - base_errors != 0 || u_mem_chk.dropped - dropped0 != 2 || u_mem_chk.peek(
            32'h48
        ) != 32'h48 || u_mem_chk.written(
            32'h4C
        ) || u_mem_chk.responses - rsp0 != 1) begin
      fail($sformatf(
           "drop: %0d errors of 0, %0d dropped of 2, words 0x%08x 0x%08x, %0d answers of 1",
           u_mem_chk.errors - base_errors,
           u_mem_chk.dropped - dropped0,
           u_mem_chk.peek(
               32'h48
           ),
           u_mem_chk.peek(
               32'h4C
           ),
           u_mem_chk.responses - rsp0
           ));
    end else if (abort_errors == 2) begin
      $display("selftest: abort after ERR in both modes as specified");
    end
  endtask

  // Software's writes (host_write): a master write over one before the master read the word is
  // flagged, one after a read is not; a write whose answer was lost at an ERR (drop mode) and a
  // software write to its word count in rearm_window, and the write issued again is flagged.
  task automatic check_host_writes();
    int unsigned     base_errors;
    longint unsigned window0;
    u_mem_chk.configure(0.0, 1, 1, 9);
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    base_errors = u_mem_chk.errors;
    window0 = u_mem_chk.rearm_window;
    u_mem_chk.host_write(32'h60, 32'h1);
    u_mem_chk.host_write(32'h64, 32'h1);
    raw(1, 1, 1, 32'h60);  // flagged: software's write not read since
    raw(1, 0, 1, 0);
    raw(0, 0, 0, 0);
    raw(1, 1, 0, 32'h64);  // the master reads the word ...
    raw(1, 0, 0, 0);
    raw(0, 0, 0, 0);
    raw(1, 1, 1, 32'h64);  // ... then writes it: legal
    raw(1, 0, 1, 0);
    raw(0, 0, 0, 0);
    u_mem_chk.set_err_drop(1'b1);
    raw(1, 1, 1, 32'h40);  // ERR at the next edge
    raw(1, 1, 1, 32'h68);  // performed in the ERR clock, its answer lost
    raw(1, 0, 0, 0);
    raw(0, 0, 0, 0);
    raw(0, 0, 0, 0);
    u_mem_chk.host_write(32'h68, 32'h1);  // software in the window
    raw(1, 1, 1, 32'h68);  // issued again: flagged
    raw(1, 0, 1, 0);
    raw(0, 0, 0, 0);
    u_mem_chk.set_err_drop(1'b0);
    if (u_mem_chk.errors - base_errors != 2 || u_mem_chk.rearm_window - window0 != 1) begin
      fail($sformatf(
           "software writes: %0d of 2 planted overwrites flagged, window met %0d times of 1",
           u_mem_chk.errors - base_errors,
           u_mem_chk.rearm_window - window0
           ));
    end else begin
      $display("selftest: master writes over software's flagged, the window counted");
    end
  endtask

  ////// Sequence //////

  initial begin : main
    void'($value$plusargs("dir=%s", dir));
    $timeformat(-6, 3, " us", 0);
    void'($system({"mkdir -p ", dir, "/stim ", dir, "/out"}));
    rst_n = 1'b0;
    txd_a = 1'b1;
    txd_b = 1'b1;
    v_cyc = 1'b0;
    v_stb = 1'b0;
    v_we  = 1'b0;
    v_adr = '0;
    v_dat = '0;
    write_stim_a({dir, "/stim/hwy0.hex"});
    u_framer_a.load_rx({dir, "/stim/hwy0.hex"});
    if (u_framer_a.stim_frames != StimFramesA) fail("framer read a different frame count");
    u_framer_a.add_clk_stop(StopFrameA, StopUsA);
    u_framer_a.add_clk_stop(StopFrameA2, StopUsA2, StopBitA2);
    u_framer_a.start(PpmA, PhaseA, 1'b0, {dir, "/out/txline_hwy0.hex"}, {dir, "/out/fp_hwy0.txt"});
    u_framer_b.add_fp_fault(3, "missing");
    u_framer_b.add_fp_fault(5, "early");
    u_framer_b.add_fp_fault(7, "late");
    u_framer_b.start(PpmB, PhaseB, 1'b1, "", "");
    #1000;
    @(negedge clk);
    rst_n = 1'b1;
    check_master_checker();
    check_err_modes();
    check_host_writes();
    u_mem.add_err_addr(ErrAddr);
    check_memory(AckMin, AckMax, 11);
    check_memory(0, AckMax, 12);
    check_err_rule();
    check_windows_and_owner();
    wait (frames_a > RunFrames && frames_b > RunFrames);
    check_framers();
    if (errors != 0) $fatal(1, "FAIL tb_bfm_selftest: %0d errors", errors);
    $display("PASS tb_bfm_selftest");
    $finish;
  end

endmodule
