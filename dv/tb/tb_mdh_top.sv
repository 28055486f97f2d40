// tb_mdh_top.sv: top-level harness of Meander-HDLC: one framer per highway, the register host and
// the host memory around mdh_top, run from the case directory +dir=<case> (stim/ in, out/ out).
`timescale 1ns / 1ps
module tb_mdh_top;
  import mdh_cfg_pkg::*;
  import mdh_dv_pkg::*;

  localparam real CoreHalfPeriodNs = 6.25;  // 80 MHz
  localparam real ResetNs = 2000.0;  // several bit clocks of the slowest highway (+reset_us)
  localparam real FrameUs = 125.0;

  // Event types (registers and host-memory formats, section Event entry).
  localparam int unsigned EvUnderrun = 3;
  localparam int unsigned EvLost = 4;
  localparam int unsigned EvMapSwapped = 7;
  localparam int unsigned EvTxfUfl = 10;
  localparam logic [19:0] EqBaseAddr = 20'h00030;
  localparam logic [19:0] EqSizeAddr = 20'h00034;
  localparam logic [19:0] EqProdAddr = 20'h00038;
  localparam logic [19:0] EqConsAddr = 20'h0003C;
  localparam logic [19:0] EqLostAddr = 20'h00040;
  localparam logic [19:0] IrqStatusAddr = 20'h00044;
  localparam logic [19:0] BusTimeoutAddr = 20'h00054;
  localparam logic [19:0] CmdAddr = 20'h00014;
  localparam logic [19:0] DmaStatAddr = 20'h50000;  // RX_DSTAT, TX_DSTAT, TX_TAIL at + 16 * c

  ////// Signals //////

  logic clk;
  logic rst_n;
  logic [NumHighways-1:0] hw_clk;
  logic [NumHighways-1:0] hw_fp;
  logic [NumHighways-1:0] hw_rxd;
  logic [NumHighways-1:0] hw_txd;
  logic [31:0] frame_cnt[NumHighways];
  logic wbs_cyc;
  logic wbs_stb;
  logic wbs_we;
  logic [19:0] wbs_adr;
  logic [31:0] wbs_dat_w;
  logic [3:0] wbs_sel;
  logic [31:0] wbs_dat_r;
  logic wbs_ack;
  logic wbs_err;
  logic wbs_stall;
  logic wbm_cyc;
  logic wbm_stb;
  logic wbm_we;
  logic [31:0] wbm_adr;
  logic [31:0] wbm_dat_w;
  logic [3:0] wbm_sel;
  logic [31:0] wbm_dat_r;
  logic wbm_ack;
  logic wbm_err;
  logic wbm_stall;
  logic irq;
  logic mon_valid;
  logic mon_we;
  logic [31:0] mon_adr;
  logic [31:0] mon_dat;
  logic [3:0] mon_sel;
  logic mon_err;

  ////// Run settings (stim/plusargs.txt, then the command line) //////

  string case_dir = "";
  real stall_p = 0.0;
  int unsigned ack_min = 1;
  int unsigned ack_max = 1;
  logic [31:0] err_addrs[$];
  bit err_drop = 1'b0;  // +err_mode=drop
  logic [31:0] hold_los[$];
  logic [31:0] hold_his[$];
  int unsigned hold_cyc[$];
  real win_start_us[$];  // +stall_win
  real win_us[$];
  real win_p[$];
  int unsigned win_ack_min[$];
  int unsigned win_ack_max[$];
  bit own_check = 1'b0;  // +own_check: buffers taken back at their write-back or status
  bit reads_on = 1'b0;  // +reg_reads: DMA-status reads in the background
  real reads_from_us = 0.0;
  real reads_to_us = 0.0;
  int unsigned reads_gap_min = 0;
  int unsigned reads_gap_max = 0;
  int unsigned slave_bound = 0;  // +slave_bound: clocks
  real slave_bound_from_us = 0.0;
  real ppm[NumHighways];
  real phase_ns[NumHighways];
  int unsigned fault_frame[NumHighways][$];
  string fault_kind[NumHighways][$];
  int unsigned stop_frame[NumHighways][$];
  real stop_us[NumHighways][$];
  int unsigned stop_bit[NumHighways][$];  // the bit of stop_frame the stop comes before
  bit loopback = 1'b0;
  real drain_us = 500.0;
  int unsigned seed = 1;
  real timeout_us = 0.0;  // 0: derived from the stimulus length
  bit eq_known = 1'b0;
  logic [31:0] eq_base = '0;
  int unsigned eq_size = 4;
  bit ring_ok[2][NumChannels];  // [0] receive, [1] transmit
  logic [31:0] ring_base[2][NumChannels];
  int unsigned ring_log2[2][NumChannels];
  bit args_ready = 1'b0;
  real reset_ns = ResetNs;
  bit por_done = 1'b0;  // power-on reset released
  int unsigned resets = 0;  // X lines run
  real rst_assert_ns = 0.0;  // the last X line's reset
  real rst_release_ns = 0.0;
  int unsigned framers_ready = 0;
  int unsigned rearm_delay = 8;  // core clocks from seeing OWN = 0 to giving the descriptor again
  int unsigned stim_frames_max = 0;
  int unsigned service_cycles = 0;  // host service period (+service_cycles; 0: none)

  ////// Monitor state //////

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;    // exclusive
    int unsigned dir;
    int unsigned chan;
  } ring_range_t;

  ring_range_t ring_ranges[$];  // sorted by lo
  ring_range_t alt_rings[$];  // +ring_alt: more rings of a channel, monitored but not dumped
  // Host memory ownership (+own_check): the buffer of each descriptor given with OWN = 1, by the
  // address of its word 1, until its write-back or status is acknowledged.
  logic [31:0] desc_buf_lo[logic [31:2]];
  logic [31:0] desc_buf_hi[logic [31:2]];
  // K lines armed on an event: memory taken back when the n-th such event is written.
  typedef struct {
    logic [31:0]     lo;
    logic [31:0]     hi;
    int unsigned     key;
    longint unsigned n;
    string           why;
  } take_rule_t;
  take_rule_t take_rules[$];
  longint unsigned own_rules_fired = 0;
  longint unsigned reg_reads = 0;  // background DMA-status reads answered
  longint unsigned until_reads = 0;  // reads of U lines
  longint unsigned until_lines = 0;
  int status_fd = 0;
  longint unsigned status_writes = 0;
  longint unsigned overrun_cnt = 0;
  longint unsigned ev_written = 0;  // acknowledged event writes since the start
  longint unsigned ev_slots = 0;  // answered event writes since EQ_BASE/EQ_SIZE were set
  longint unsigned ev_err_slots = 0;  // of those, answered ERR (holes)
  realtime last_status[logic [31:2]];  // acknowledge of the last receive status per descriptor
  realtime prev_status[logic [31:2]];  // the one before it
  bit evq_read = 1'b0;  // the event-queue registers below were read after the drain
  logic [31:0] eq_prod_rd = '0;
  logic [31:0] eq_lost_rd = '0;
  logic [31:0] irq_status_rd = '0;
  longint unsigned ev_type_cnt[16];
  longint unsigned swaps_per_hwy[NumHighways];  // MAP_SWAPPED, both directions
  longint unsigned ev_entry_cnt[int unsigned];  // written entries by bits [30:0] (V lines)
  longint unsigned ev_hole_cnt[int unsigned];  // event writes that got ERR, by bits [30:0]
  int unsigned errors = 0;
  int prog_line = 0;
  string prog_text = "";
  bit dumped = 1'b0;
  longint unsigned win_cycles = 0;
  longint unsigned win_busy = 0;
  bit win_closed = 1'b0;
  bit timeout_set = 1'b0;
  bit prog_ended = 1'b0;
  // Loaded window (program lines L 1 and L 0): master cycles and busy cycles inside it.
  bit lw_open = 1'b0;
  bit lw_done = 1'b0;
  realtime lw_open_ns = 0.0;
  realtime lw_close_ns = 0.0;
  longint unsigned lw_cycles0 = 0;
  longint unsigned lw_busy0 = 0;
  longint unsigned lw_cycles = 0;
  longint unsigned lw_busy = 0;

  ////// Host rings the service refills (stim/feed.txt) //////

  typedef struct {
    logic [31:0] word0;
    logic [31:0] word1;
  } desc_t;

  desc_t feed_q[2][NumChannels][$];  // descriptors still to give, in order
  bit fed[2][NumChannels];
  int unsigned fed_next[2][NumChannels];  // number of the next descriptor given
  // Keys {dir, chan, ring entry} and {dir, chan, descriptor number} (feed_key).
  int unsigned fed_at[longint unsigned];  // number of the descriptor in that entry
  bit fed_back[longint unsigned];  // returned
  logic [31:0] fed_status[longint unsigned];  // receive status word as written
  logic [31:0] fed_buf[longint unsigned];  // and its buffer address
  longint unsigned fed_returns[$];  // {dir, chan} returned since the last service
  longint unsigned service_ticks = 0;
  longint unsigned descs_fed = 0;

  ////// Clock, reset, models //////

  initial begin
    clk = 1'b0;
    forever #(CoreHalfPeriodNs) clk = ~clk;
  end

  // Power-on reset, asserted with a falling edge at 1 ns: Verilator applies an asynchronous
  // reset only on its edge, so a level held from time 0 would leave the asynchronously reset
  // flops at their random initial state (+verilator+rand+reset+2).
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    wait (args_ready);
    #(reset_ns - 1.0);
    @(negedge clk);
    rst_n    = 1'b1;
    por_done = 1'b1;
  end

  mdh_top u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .hw_clk_i   (hw_clk),
    .hw_fp_i    (hw_fp),
    .hw_rxd_i   (hw_rxd),
    .hw_txd_o   (hw_txd),
    .wbs_cyc_i  (wbs_cyc),
    .wbs_stb_i  (wbs_stb),
    .wbs_we_i   (wbs_we),
    .wbs_adr_i  (wbs_adr),
    .wbs_dat_i  (wbs_dat_w),
    .wbs_sel_i  (wbs_sel),
    .wbs_dat_o  (wbs_dat_r),
    .wbs_ack_o  (wbs_ack),
    .wbs_err_o  (wbs_err),
    .wbs_stall_o(wbs_stall),
    .wbm_cyc_o  (wbm_cyc),
    .wbm_stb_o  (wbm_stb),
    .wbm_we_o   (wbm_we),
    .wbm_adr_o  (wbm_adr),
    .wbm_dat_o  (wbm_dat_w),
    .wbm_sel_o  (wbm_sel),
    .wbm_dat_i  (wbm_dat_r),
    .wbm_ack_i  (wbm_ack),
    .wbm_err_i  (wbm_err),
    .wbm_stall_i(wbm_stall),
    .irq_o      (irq)
  );

  mdh_wb_host_bfm u_host (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .wb_cyc_o  (wbs_cyc),
    .wb_stb_o  (wbs_stb),
    .wb_we_o   (wbs_we),
    .wb_adr_o  (wbs_adr),
    .wb_dat_o  (wbs_dat_w),
    .wb_sel_o  (wbs_sel),
    .wb_dat_i  (wbs_dat_r),
    .wb_ack_i  (wbs_ack),
    .wb_err_i  (wbs_err),
    .wb_stall_i(wbs_stall)
  );

  mdh_wb_mem_bfm u_mem (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .wb_cyc_i   (wbm_cyc),
    .wb_stb_i   (wbm_stb),
    .wb_we_i    (wbm_we),
    .wb_adr_i   (wbm_adr),
    .wb_dat_i   (wbm_dat_w),
    .wb_sel_i   (wbm_sel),
    .wb_dat_o   (wbm_dat_r),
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

  for (genvar h = 0; h < NumHighways; h++) begin : gen_hwy
    mdh_framer_bfm #(
      .NumSlots(NumSlots),
      .HwyIndex(h)
    ) u_framer (
      .hw_clk_o   (hw_clk[h]),
      .hw_fp_o    (hw_fp[h]),
      .hw_rxd_o   (hw_rxd[h]),
      .hw_txd_i   (hw_txd[h]),
      .frame_cnt_o(frame_cnt[h])
    );

    initial begin : setup
      wait (args_ready);
      if (!loopback) begin
        u_framer.load_rx($sformatf("%s/stim/hwy%0d.hex", case_dir, h));
      end
      if (u_framer.stim_frames > stim_frames_max) stim_frames_max = u_framer.stim_frames;
      foreach (fault_frame[h][i]) u_framer.add_fp_fault(fault_frame[h][i], fault_kind[h][i]);
      foreach (stop_frame[h][i]) begin
        u_framer.add_clk_stop(stop_frame[h][i], stop_us[h][i], stop_bit[h][i]);
      end
      u_framer.start(ppm[h], phase_ns[h], loopback, $sformatf(
                     "%s/out/txline_hwy%0d.hex", case_dir, h), $sformatf(
                     "%s/out/fp_hwy%0d.txt", case_dir, h));
      framers_ready++;
    end
  end

  ////// Settings //////

  function automatic void fail(string msg);
    errors++;
    $display("%0t ERROR tb_mdh_top: %s", $realtime, msg);
  endfunction

  // One "+key=value" setting; repeatable keys add, the others replace.
  function automatic void apply_arg(string tok, string where);
    string       key;
    string       value;
    string       left;
    string       right;
    string       mid;
    string       last;
    bit          ok;
    bit          ok2;
    bit          ok3;
    int unsigned n;
    split_plusarg(tok, key, value, ok);
    if (!ok) begin
      fail($sformatf("%s: not a plusarg: %s", where, tok));
      return;
    end
    ok = 1'b1;
    if (key == "dir") begin
      case_dir = value;
    end else if (key == "stall") begin
      stall_p = real_value(value, ok);
    end else if (key == "ack_min") begin
      ack_min = dec_value(value, ok);
    end else if (key == "ack_max") begin
      ack_max = dec_value(value, ok);
    end else if (key == "err_addr") begin
      err_addrs.push_back(hex_value(value, ok));
    end else if (key == "err_rule") begin
      logic        [31:0] lo;
      logic        [31:0] hi;
      bit                 rd;
      bit                 wr;
      int unsigned        count;
      real                p;
      parse_err_rule(value, lo, hi, rd, wr, count, p, ok);
      if (ok) u_mem.add_err_rule(lo, hi, rd, wr, count, p);
    end else if (key == "err_mode") begin
      ok = value == "drop" || value == "answer-all";
      err_drop = value == "drop";
    end else if (key == "hold") begin
      // <lo hex>:<hi hex>:<cycles>
      split_colon(value, left, right, ok);
      if (ok) begin
        hold_los.push_back(hex_value(left, ok));
        split_colon(right, mid, last, ok2);
        ok = ok && ok2;
        if (ok) begin
          hold_his.push_back(hex_value(mid, ok));
          hold_cyc.push_back(dec_value(last, ok2));
          ok = ok && ok2;
        end
      end
    end else if (key == "loopback") begin
      loopback = dec_value(value, ok) != 0;
    end else if (key == "drain_us") begin
      drain_us = real_value(value, ok);
    end else if (key == "timeout_us") begin
      timeout_us = real_value(value, ok);
    end else if (key == "reset_us") begin
      reset_ns = 1000.0 * real_value(value, ok);
      ok = ok && reset_ns >= 100.0;
    end else if (key == "seed") begin
      seed = dec_value(value, ok);
    end else if (key == "eq_base") begin
      eq_base  = hex_value(value, ok);
      eq_known = 1'b1;
    end else if (key == "eq_size") begin
      eq_size = dec_value(value, ok);
    end else if (key == "rearm_delay") begin
      rearm_delay = dec_value(value, ok);
    end else if (key == "stall_win") begin
      // <start us>:<us>:<stall probability>:<ack min>:<ack max>
      string f[$];
      bit    okf[5];
      split_fields(value, 5, f, ok);
      if (ok) begin
        win_start_us.push_back(real_value(f[0], okf[0]));
        win_us.push_back(real_value(f[1], okf[1]));
        win_p.push_back(real_value(f[2], okf[2]));
        win_ack_min.push_back(dec_value(f[3], okf[3]));
        win_ack_max.push_back(dec_value(f[4], okf[4]));
        ok = okf[0] && okf[1] && okf[2] && okf[3] && okf[4];
      end
    end else if (key == "own_check") begin
      own_check = dec_value(value, ok) != 0;
    end else if (key == "reg_reads") begin
      // <from us>:<to us>:<gap min>:<gap max> (clocks between an answer and the next read)
      string f[$];
      bit    okf[4];
      split_fields(value, 4, f, ok);
      if (ok) begin
        reads_from_us = real_value(f[0], okf[0]);
        reads_to_us = real_value(f[1], okf[1]);
        reads_gap_min = dec_value(f[2], okf[2]);
        reads_gap_max = dec_value(f[3], okf[3]);
        ok = okf[0] && okf[1] && okf[2] && okf[3] && reads_gap_max >= reads_gap_min;
        reads_on = ok;
      end
    end else if (key == "slave_bound") begin
      // <clocks>:<from us>
      split_colon(value, left, right, ok);
      if (ok) begin
        slave_bound = dec_value(left, ok);
        slave_bound_from_us = real_value(right, ok2);
        ok = ok && ok2;
      end
    end else if (key == "service_cycles") begin
      service_cycles = dec_value(value, ok);
    end else begin
      n = indexed_key(key, "ppm", "", ok2);
      if (ok2 && n < NumHighways) begin
        ppm[n] = real_value(value, ok);
        if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
        return;
      end
      n = indexed_key(key, "phase", "", ok2);
      if (ok2 && n < NumHighways) begin
        phase_ns[n] = real_value(value, ok);
        if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
        return;
      end
      n = indexed_key(key, "fp_fault", "", ok2);
      if (ok2 && n < NumHighways) begin
        split_colon(value, left, right, ok);
        if (ok && (right == "missing" || right == "early" || right == "late")) begin
          fault_frame[n].push_back(dec_value(left, ok));
          fault_kind[n].push_back(right);
        end else begin
          ok = 1'b0;
        end
        if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
        return;
      end
      n = indexed_key(key, "clk_stop", "", ok2);
      if (ok2 && n < NumHighways) begin
        // <frame>:<us>, or <frame>:<us>:<bit> for a stop before that bit of the frame
        split_colon(value, left, right, ok);
        if (ok) begin
          stop_frame[n].push_back(dec_value(left, ok));
          split_colon(right, mid, last, ok2);
          if (ok2) begin
            stop_us[n].push_back(real_value(mid, ok2));
            stop_bit[n].push_back(dec_value(last, ok3));
            ok = ok && ok3 && stop_bit[n][$] < 8 * NumSlots;
          end else begin
            stop_us[n].push_back(real_value(right, ok2));
            stop_bit[n].push_back(0);
          end
          ok = ok && ok2;
        end
        if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
        return;
      end
      for (int d = 0; d < 2; d++) begin
        n = indexed_key(key, "ring", (d == 0) ? "r" : "t", ok2);
        if (ok2 && n < NumChannels) begin
          split_colon(value, left, right, ok);
          if (ok) begin
            ring_base[d][n] = hex_value(left, ok);
            ring_log2[d][n] = dec_value(right, ok2);
            ok = ok && ok2 && ring_log2[d][n] >= 1 && ring_log2[d][n] <= 12;
          end
          ring_ok[d][n] = ok;
          if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
          return;
        end
      end
      for (int d = 0; d < 2; d++) begin
        n = indexed_key(key, "ring_alt", (d == 0) ? "r" : "t", ok2);
        if (ok2 && n < NumChannels) begin
          ring_range_t r;
          int unsigned log2;
          split_colon(value, left, right, ok);
          if (ok) begin
            r.lo = hex_value(left, ok);
            log2 = dec_value(right, ok2);
            ok   = ok && ok2 && log2 >= 1 && log2 <= 12;
          end
          r.hi   = r.lo + (32'd8 << log2);
          r.dir  = d;
          r.chan = n;
          if (ok) alt_rings.push_back(r);
          else fail($sformatf("%s: bad value in %s", where, tok));
          return;
        end
      end
      // Plusargs of the simulator itself and unknown keys are left alone.
      if (where != "command line") begin
        fail($sformatf("%s: unknown plusarg %s", where, tok));
      end
      return;
    end
    if (!ok) fail($sformatf("%s: bad value in %s", where, tok));
  endfunction

  // The tokens of the next line of a text file; 0 at its end.
  function automatic bit next_tokens(input int fd, inout int line_no, output string toks[$]);
    string line;
    if ($fgets(line, fd) <= 0) return 1'b0;
    line_no++;
    split_line(line, toks);
    return 1'b1;
  endfunction

  // The command line names the case; its plusargs file sets the run; the command line wins.
  task automatic read_settings();
    string path;
    string toks[$];
    string value;
    int    fd;
    int    line_no;
    foreach (ppm[h]) begin
      ppm[h]      = 0.0;
      phase_ns[h] = 0.0;
    end
    if (!$value$plusargs("dir=%s", case_dir)) begin
      $fatal(1, "tb_mdh_top: give the case directory with +dir=<case>");
    end
    path = {case_dir, "/stim/plusargs.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_mdh_top: no %s, using defaults", path);
    end else begin
      line_no = 0;
      while (next_tokens(
          fd, line_no, toks
      )) begin
        foreach (toks[i]) apply_arg(toks[i], $sformatf("plusargs.txt:%0d", line_no));
      end
      $fclose(fd);
    end
    // Single-valued keys, and the first of each repeatable one, from the command line.
    if ($value$plusargs("stall=%s", value)) apply_arg({"+stall=", value}, "command line");
    if ($value$plusargs("ack_min=%s", value)) apply_arg({"+ack_min=", value}, "command line");
    if ($value$plusargs("ack_max=%s", value)) apply_arg({"+ack_max=", value}, "command line");
    if ($value$plusargs("err_addr=%s", value)) apply_arg({"+err_addr=", value}, "command line");
    if ($value$plusargs("err_rule=%s", value)) apply_arg({"+err_rule=", value}, "command line");
    if ($value$plusargs("err_mode=%s", value)) apply_arg({"+err_mode=", value}, "command line");
    if ($value$plusargs("loopback=%s", value)) apply_arg({"+loopback=", value}, "command line");
    if ($value$plusargs("drain_us=%s", value)) apply_arg({"+drain_us=", value}, "command line");
    if ($value$plusargs("timeout_us=%s", value)) begin
      apply_arg({"+timeout_us=", value}, "command line");
    end
    if ($value$plusargs("seed=%s", value)) apply_arg({"+seed=", value}, "command line");
    if ($value$plusargs("reset_us=%s", value)) apply_arg({"+reset_us=", value}, "command line");
    if ($value$plusargs("eq_base=%s", value)) apply_arg({"+eq_base=", value}, "command line");
    if ($value$plusargs("eq_size=%s", value)) apply_arg({"+eq_size=", value}, "command line");
    if ($value$plusargs("rearm_delay=%s", value)) begin
      apply_arg({"+rearm_delay=", value}, "command line");
    end
    if ($value$plusargs("own_check=%s", value)) apply_arg({"+own_check=", value}, "command line");
    if ($value$plusargs("reg_reads=%s", value)) apply_arg({"+reg_reads=", value}, "command line");
    if ($value$plusargs("slave_bound=%s", value)) begin
      apply_arg({"+slave_bound=", value}, "command line");
    end
    if ($value$plusargs("service_cycles=%s", value)) begin
      apply_arg({"+service_cycles=", value}, "command line");
    end
    for (int h = 0; h < NumHighways; h++) begin
      if ($value$plusargs($sformatf("ppm%0d=%%s", h), value)) begin
        apply_arg($sformatf("+ppm%0d=%s", h, value), "command line");
      end
      if ($value$plusargs($sformatf("phase%0d=%%s", h), value)) begin
        apply_arg($sformatf("+phase%0d=%s", h, value), "command line");
      end
      if ($value$plusargs($sformatf("fp_fault%0d=%%s", h), value)) begin
        apply_arg($sformatf("+fp_fault%0d=%s", h, value), "command line");
      end
      if ($value$plusargs($sformatf("clk_stop%0d=%%s", h), value)) begin
        apply_arg($sformatf("+clk_stop%0d=%s", h, value), "command line");
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      if ($value$plusargs($sformatf("ring%0dr=%%s", c), value)) begin
        apply_arg($sformatf("+ring%0dr=%s", c, value), "command line");
      end
      if ($value$plusargs($sformatf("ring%0dt=%%s", c), value)) begin
        apply_arg($sformatf("+ring%0dt=%s", c, value), "command line");
      end
    end
    if (eq_size < 4 || eq_size > 15) fail($sformatf("eq_size %0d outside 4..15", eq_size));
  endtask

  // Sorted ring ranges for the status monitor.
  function automatic void build_ring_ranges();
    ring_range_t r;
    ring_ranges.delete();
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (ring_ok[d][c]) begin
          r.lo   = ring_base[d][c];
          r.hi   = ring_base[d][c] + (32'd8 << ring_log2[d][c]);
          r.dir  = d;
          r.chan = c;
          ring_ranges.push_back(r);
        end
      end
    end
    foreach (alt_rings[i]) ring_ranges.push_back(alt_rings[i]);
    ring_ranges.sort(x) with (x.lo);
    for (int i = 1; i < ring_ranges.size(); i++) begin
      if (ring_ranges[i].lo < ring_ranges[i-1].hi) begin
        fail($sformatf(
             "rings of channel %0d and %0d overlap", ring_ranges[i-1].chan, ring_ranges[i].chan));
      end
    end
  endfunction

  function automatic int find_ring(logic [31:0] adr);
    int lo;
    int hi;
    lo = 0;
    hi = ring_ranges.size() - 1;
    while (lo <= hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (adr < ring_ranges[mid].lo) begin
        hi = mid - 1;
      end else if (adr >= ring_ranges[mid].hi) begin
        lo = mid + 1;
      end else begin
        return mid;
      end
    end
    return -1;
  endfunction

  ////// Monitor of the master port //////

  // Samples the memory's response copy at the edge the master samples ACK: that is the time of
  // the acknowledge.
  always @(posedge clk) begin : monitor
    if (rst_n && mon_valid && mon_we) begin
      if (!mon_err && mon_sel[3] && !mon_dat[31]) begin
        int i;
        i = find_ring(mon_adr);
        if (i >= 0 && ((mon_adr - ring_ranges[i].lo) & 32'h7) == 32'h4) begin
          // Word 1 with OWN = 0: a receive status or a transmit write-back.
          $fdisplay(status_fd, "%0.3f %s %0d %0d %08x", $realtime,
                    (ring_ranges[i].dir == 0) ? "r" : "t", ring_ranges[i].chan,
                    (mon_adr - ring_ranges[i].lo) >> 3, mon_dat);
          if (own_check && desc_buf_lo.exists(mon_adr[31:2])) begin
            // The descriptor is software's again, and with it its buffer.
            u_mem.take_back(desc_buf_lo[mon_adr[31:2]], desc_buf_hi[mon_adr[31:2]], $sformatf(
                            "buffer 0x%08x of channel %0d %s descriptor %0d, after its %s",
                            desc_buf_lo[mon_adr[31:2]],
                            ring_ranges[i].chan,
                            (ring_ranges[i].dir == 0) ? "receive" : "transmit",
                            (mon_adr - ring_ranges[i].lo) >> 3,
                            (ring_ranges[i].dir == 0) ? "status" : "write-back"
                            ));
            desc_buf_lo.delete(mon_adr[31:2]);
            desc_buf_hi.delete(mon_adr[31:2]);
          end
          if (fed[ring_ranges[i].dir][ring_ranges[i].chan]) begin
            note_return(ring_ranges[i].dir, ring_ranges[i].chan, (mon_adr - ring_ranges[i].lo) >> 3,
                        mon_adr, mon_dat);
          end
          if (ring_ranges[i].dir == 0) begin
            status_writes++;
            if (mon_dat[20]) overrun_cnt++;
            if (last_status.exists(mon_adr[31:2]))
              prev_status[mon_adr[31:2]] = last_status[mon_adr[31:2]];
            last_status[mon_adr[31:2]] = $realtime;
          end
        end
      end
      if (eq_known && mon_adr >= eq_base && mon_adr < eq_base + (32'd4 << eq_size)) begin
        ev_slots++;
        if (mon_err) begin
          ev_err_slots++;
          if (ev_hole_cnt.exists(mon_dat[30:0])) ev_hole_cnt[mon_dat[30:0]]++;
          else ev_hole_cnt[mon_dat[30:0]] = 1;
        end
        if (!mon_err) begin
          ev_written++;
          ev_type_cnt[mon_dat[30:27]]++;
          if (ev_entry_cnt.exists(mon_dat[30:0])) ev_entry_cnt[mon_dat[30:0]]++;
          else ev_entry_cnt[mon_dat[30:0]] = 1;
          if (mon_dat[30:27] == EvMapSwapped && mon_dat[25:16] < NumHighways) begin
            swaps_per_hwy[mon_dat[25:16]]++;
          end
        end
        fire_take_rules();
      end
    end
  end

  // K lines whose event has now been written: software takes that memory back at this edge.
  function automatic void fire_take_rules();
    for (int i = take_rules.size() - 1; i >= 0; i--) begin
      if (entries_posted(take_rules[i].key) >= take_rules[i].n) begin
        u_mem.take_back(take_rules[i].lo, take_rules[i].hi, take_rules[i].why);
        own_rules_fired++;
        take_rules.delete(i);
      end
    end
  endfunction

  // A preloaded word 1 with OWN = 1 gives its descriptor's buffer to the block (+own_check):
  // receive SIZE or transmit LENGTH octets from word 0's address.
  function automatic void give_descriptor(logic [31:0] adr, logic [31:0] dat);
    int          i;
    logic [31:0] lo;
    if (!own_check || !dat[31]) return;
    i = find_ring(adr);
    if (i < 0 || ((adr - ring_ranges[i].lo) & 32'h7) != 32'h4) return;
    lo = u_mem.peek(adr - 32'd4) & 32'hFFFF_FFFC;
    desc_buf_lo[adr[31:2]] = lo;
    desc_buf_hi[adr[31:2]] = lo + ((32'(dat[13:0]) + 32'd3) & 32'hFFFF_FFFC);
    u_mem.give_back(lo, desc_buf_hi[adr[31:2]]);
  endfunction

  ////// Status after data (requirements: a status only after every data write is acked) //////

  // Time of the last acknowledged write of every word, and of the last status write
  // acknowledged for every receive descriptor (a write abandoned by a bus abort is issued
  // again). When a receive status write is accepted, every word of its frame's data must have
  // been acknowledged since that descriptor's previous status.
  realtime ack_time[logic [31:2]];
  longint unsigned order_checks = 0;

  always @(posedge clk) begin : status_order
    if (rst_n && mon_valid && mon_we && !mon_err) ack_time[mon_adr[31:2]] = $realtime;
    if (rst_n && wbm_cyc && wbm_stb && !wbm_stall && wbm_we && wbm_sel[3] && !wbm_dat_w[31]) begin
      int i;
      i = find_ring(wbm_adr);
      if (i >= 0 && ring_ranges[i].dir == 0 && ((wbm_adr - ring_ranges[i].lo) & 32'h7) == 32'h4)
      begin
        logic [31:0] buf_adr;
        int unsigned words;
        realtime since;
        buf_adr = u_mem.peek(wbm_adr - 32'd4);
        words   = (int'(wbm_dat_w[13:0]) + 3) / 4;
        since   = last_status.exists(wbm_adr[31:2]) ? last_status[wbm_adr[31:2]] : 0.0;
        // An answer in the accepting clock is this write's own acknowledge: the
        // descriptor's previous status is the one before it.
        if (since == $realtime)
          since = prev_status.exists(wbm_adr[31:2]) ? prev_status[wbm_adr[31:2]] : 0.0;
        for (int unsigned k = 0; k < words; k++) begin
          logic [31:2] w;
          w = buf_adr[31:2] + 30'(k);
          if (!ack_time.exists(w) || ack_time[w] < since) begin
            fail($sformatf(
                 "channel %0d: status written at %08x before data word %0d of its frame was acknowledged",
                 ring_ranges[i].chan,
                 wbm_adr,
                 k
                 ));
            break;
          end
        end
        order_checks++;
      end
    end
  end

  ////// Software that gives descriptors again (program line A) //////

  // As soon as software sees OWN = 0 in word 1 of a descriptor it gives it again: rearm_delay
  // core clocks later it writes word 0, then word 1, in host memory. The entries of one
  // descriptor are taken in program order, one for each time it is returned. A receive
  // descriptor's status and data go to out/rearm_rx.txt first, as software reads them.
  typedef struct {
    logic [31:0]     adr;
    logic [31:0]     word0;
    logic [31:0]     word1;
    bit              returned;
    longint unsigned seen_at;
  } rearm_t;

  rearm_t rearm_q[$];
  longint unsigned rearms = 0;
  int rearm_fd = 0;

  // "<chan> <index> <status hex> <data hex>", as rx_ch<c>.txt with the channel in front.
  task automatic dump_returned_rx(input int ring, input logic [31:0] adr);
    logic [31:0] buf_adr;
    logic [31:0] status;
    buf_adr = u_mem.peek(adr) & 32'hFFFF_FFFC;
    status  = u_mem.peek(adr + 32'd4);
    $fwrite(rearm_fd, "%0d %0d %08x%s", ring_ranges[ring].chan, (adr - ring_ranges[ring].lo) >> 3,
            status, (status[13:0] == 0) ? "" : " ");
    for (int unsigned n = 0; n < 32'(status[13:0]); n++) begin
      $fwrite(rearm_fd, "%02x", u_mem.peek_byte(buf_adr + n));
    end
    $fwrite(rearm_fd, "\n");
  endtask

  task automatic rearm_step();
    bit first [logic [31:0]];
    int done_q[$];
    foreach (rearm_q[i]) begin
      logic [31:0] word1;
      if (first.exists(rearm_q[i].adr)) continue;
      first[rearm_q[i].adr] = 1'b1;
      word1 = u_mem.peek(rearm_q[i].adr + 32'd4);
      if (!rearm_q[i].returned && !word1[31]) begin
        rearm_q[i].returned = 1'b1;
        rearm_q[i].seen_at  = u_mem.cycles;
      end
      if (rearm_q[i].returned && u_mem.cycles - rearm_q[i].seen_at >= longint'(rearm_delay)) begin
        int ring;
        ring = find_ring(rearm_q[i].adr);
        if (ring >= 0 && ring_ranges[ring].dir == 0) dump_returned_rx(ring, rearm_q[i].adr);
        u_mem.host_write(rearm_q[i].adr, rearm_q[i].word0);
        u_mem.host_write(rearm_q[i].adr + 32'd4, rearm_q[i].word1);
        rearms++;
        done_q.push_front(i);
      end
    end
    foreach (done_q[k]) rearm_q.delete(done_q[k]);
  endtask

  always @(posedge clk) begin : rearm
    if (rst_n && rearm_q.size() != 0) rearm_step();
  end

  ////// Host program (stim/prog.txt) //////

  // Entries written plus holes: an event whose write got ERR was posted all the same
  // (architecture.rst, Registers and events: it leaves a hole), so a V line takes it.
  function automatic longint unsigned entries_posted(int unsigned key);
    return (ev_entry_cnt.exists(key) ? ev_entry_cnt[key] : 0) +
        (ev_hole_cnt.exists(key) ? ev_hole_cnt[key] : 0);
  endfunction

  // "<type> <dir> <chan> <info hex> <n>" from toks[first]: the entry key (bits [30:0] of an
  // event entry) and n.
  function automatic void event_fields(string toks[$], int first, output int unsigned key,
                                       output int unsigned count, output bit ok);
    bit                 okf     [5];
    int unsigned        ev_type;
    int unsigned        ev_dir;
    int unsigned        ev_chan;
    logic        [31:0] ev_info;
    ev_type = dec_value(toks[first], okf[0]);
    ev_dir  = dec_value(toks[first+1], okf[1]);
    ev_chan = dec_value(toks[first+2], okf[2]);
    ev_info = hex_value(toks[first+3], okf[3]);
    count   = dec_value(toks[first+4], okf[4]);
    key     = {ev_type[3:0], ev_dir[0], ev_chan[9:0], ev_info[15:0]};
    ok      = okf[0] && okf[1] && okf[2] && okf[3] && okf[4];
  endfunction

  task automatic wait_event_entry(string toks[$], string tag);
    bit              ok;
    bit              ok2;
    int unsigned     count;
    real             us;
    int unsigned     key;
    realtime         deadline;
    longint unsigned got;
    event_fields(toks, 1, key, count, ok);
    us = real_value(toks[6], ok2);
    if (!ok || !ok2 || us < 0.0) begin
      fail($sformatf("%s: bad event or time", tag));
      return;
    end
    deadline = $realtime + us * 1000.0;
    while (entries_posted(key) < longint'(count) && $realtime < deadline) @(posedge clk);
    got = entries_posted(key);
    if (got < longint'(count)) begin
      fail($sformatf(
           "%s: %0d of %0d events %s %s %s %s within %0.1f us",
           tag,
           got,
           count,
           toks[1],
           toks[2],
           toks[3],
           toks[4],
           us
           ));
    end
  endtask

  task automatic read_until_event(string toks[$], string tag);
    bit                     ok        [5];
    logic            [31:0] adr;
    logic            [31:0] dat;
    logic            [31:0] mask;
    logic            [31:0] rdat;
    logic            [31:0] first_bad;
    int unsigned            count;
    real                    us;
    int unsigned            key;
    realtime                deadline;
    longint unsigned        reads;
    longint unsigned        bad;
    adr  = hex_value(toks[1], ok[0]);
    dat  = hex_value(toks[2], ok[1]);
    mask = hex_value(toks[3], ok[2]);
    event_fields(toks, 4, key, count, ok[3]);
    us = real_value(toks[9], ok[4]);
    if (!(ok[0] && ok[1] && ok[2] && ok[3] && ok[4])) begin
      fail($sformatf("%s: bad number", tag));
      return;
    end
    deadline = $realtime + us * 1000.0;
    reads = 0;
    bad = 0;
    first_bad = '0;
    until_lines++;
    do begin
      u_host.read(adr[19:0], rdat, tag);
      reads++;
      if ((rdat & mask) != (dat & mask)) begin
        if (bad == 0) first_bad = rdat;
        bad++;
      end
    end while (entries_posted(
        key
    ) < longint'(count) && $realtime < deadline);
    until_reads += reads;
    if (bad != 0) begin
      fail($sformatf(
           "%s: %0d of %0d reads of 0x%05x differ from 0x%08x under mask 0x%08x (first 0x%08x)",
           tag,
           bad,
           reads,
           adr[19:0],
           dat,
           mask,
           first_bad
           ));
    end
    if (entries_posted(key) < longint'(count)) begin
      fail($sformatf(
           "%s: event %s %s %s %s not written %0d times within %0.1f us",
           tag,
           toks[4],
           toks[5],
           toks[6],
           toks[7],
           count,
           us
           ));
    end
  endtask

  // X line: rst_ni low for us microseconds, asserted and released at falling core clock edges;
  // the framers keep running. The receive rings as they stand at the reset go to
  // out/pre_rx_ch<c>.txt (the program sets them up again afterwards).
  task automatic pulse_reset(input real us);
    @(negedge clk);
    rst_n = 1'b0;
    rst_assert_ns = $realtime;
    resets++;
    dump_rx_rings("pre_rx_ch");
    /* verilator lint_off ZERODLY */
    #(us * 1000.0);
    /* verilator lint_on ZERODLY */
    @(negedge clk);
    rst_n = 1'b1;
    rst_release_ns = $realtime;
  endtask

  task automatic run_prog();
    string              path;
    string              line;
    string              toks  [$];
    string              cmd;
    string              tag;
    string              where;
    int                 fd;
    bit                 ok;
    bit                 ok2;
    bit                 ok3;
    bit                 ok4;
    bit                 ended;
    logic        [31:0] adr;
    logic        [31:0] dat;
    logic        [31:0] mask;
    logic        [31:0] rdat;
    int unsigned        id;
    int                 n;
    int                 h;
    real                us;
    path = {case_dir, "/stim/prog.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_mdh_top: cannot read %s", path);
    ended = 1'b0;
    while (!ended && $fgets(
        line, fd
    ) > 0) begin
      prog_line++;
      split_line(line, toks);
      if (toks.size() == 0) continue;
      cmd       = toks[0];
      prog_text = toks[0];
      for (int i = 1; i < toks.size(); i++) prog_text = {prog_text, " ", toks[i]};
      tag = $sformatf("prog.txt:%0d", prog_line);
      // Only runs of writes overlap on the bus; anything else waits for them.
      if (cmd != "W" && cmd != "WE") u_host.wait_idle();
      if ((cmd == "W" || cmd == "WE" || cmd == "M") && toks.size() == 3) begin
        adr = hex_value(toks[1], ok);
        dat = hex_value(toks[2], ok2);
        if (!ok || !ok2) begin
          fail($sformatf("%s: bad number", tag));
        end else if (cmd == "M") begin
          u_mem.preload(adr, dat);
          give_descriptor(adr, dat);
        end else begin
          u_host.post(1'b1, adr[19:0], dat, cmd == "WE", tag, id);
          // The memory checks the master's bus abort against BUS_TIMEOUT.
          if (cmd == "W" && adr[19:0] == BusTimeoutAddr) u_mem.set_bus_timeout(dat);
          // The event queue moves when software writes EQ_BASE or EQ_SIZE.
          if (cmd == "W" && (adr[19:0] == EqBaseAddr || adr[19:0] == EqSizeAddr)) begin
            u_host.wait_done(id);
            if (adr[19:0] == EqBaseAddr) eq_base = {dat[31:2], 2'b00};
            else eq_size = 32'(dat[3:0]);
            eq_known = 1'b1;
            ev_slots = 0;
          end
        end
      end else if ((cmd == "R" || cmd == "C") && toks.size() == 4) begin
        // R reads a register; C compares a host memory word as the block has left it.
        adr  = hex_value(toks[1], ok);
        dat  = hex_value(toks[2], ok2);
        mask = hex_value(toks[3], ok3);
        if (!ok || !ok2 || !ok3) begin
          fail($sformatf("%s: bad number", tag));
        end else begin
          if (cmd == "R") begin
            u_host.read(adr[19:0], rdat, tag);
            where = $sformatf("read 0x%05x", adr[19:0]);
          end else begin
            rdat  = u_mem.peek(adr);
            where = $sformatf("memory 0x%08x", adr);
          end
          if ((rdat & mask) != (dat & mask)) begin
            fail($sformatf(
                 "%s: %s = 0x%08x, expected 0x%08x under mask 0x%08x", tag, where, rdat, dat, mask
                 ));
          end
        end
      end else if (cmd == "A" && toks.size() == 4) begin
        // A <descriptor> <word 0> <word 1>: give the descriptor again once it is returned.
        rearm_t r;
        r.adr      = hex_value(toks[1], ok);
        r.word0    = hex_value(toks[2], ok2);
        r.word1    = hex_value(toks[3], ok3);
        r.returned = 1'b0;
        r.seen_at  = 0;
        if (!ok || !ok2 || !ok3 || r.adr[2:0] != 3'b000) fail($sformatf("%s: bad number", tag));
        else rearm_q.push_back(r);
      end else if (cmd == "P" && toks.size() == 5) begin
        // Poll: read every microsecond until the value matches under mask, at most us.
        adr  = hex_value(toks[1], ok);
        dat  = hex_value(toks[2], ok2);
        mask = hex_value(toks[3], ok3);
        us   = real_value(toks[4], ok4);
        if (!ok || !ok2 || !ok3 || !ok4 || us < 0.0) begin
          fail($sformatf("%s: bad number", tag));
        end else begin
          realtime poll_end;
          poll_end = $realtime + us * 1000.0;
          u_host.read(adr[19:0], rdat, tag);
          while ((rdat & mask) != (dat & mask) && $realtime < poll_end) begin
            /* verilator lint_off ZERODLY */
            #(1000.0);
            /* verilator lint_on ZERODLY */
            u_host.read(adr[19:0], rdat, tag);
          end
          if ((rdat & mask) != (dat & mask)) begin
            fail($sformatf(
                 "%s: 0x%05x still 0x%08x after %0.0f us, waiting for 0x%08x under mask 0x%08x",
                 tag,
                 adr[19:0],
                 rdat,
                 us,
                 dat,
                 mask
                 ));
          end
        end
      end else if (cmd == "F" && toks.size() == 3) begin
        h = dec_value(toks[1], ok);
        n = dec_value(toks[2], ok2);
        if (!ok || !ok2 || h < 0 || h >= NumHighways || n < 0) begin
          fail($sformatf("%s: bad highway or frame", tag));
        end else begin
          wait (frame_cnt[h] > n);
        end
      end else if (cmd == "T" && toks.size() == 2) begin
        us = real_value(toks[1], ok);
        if (!ok || us < 0.0) begin
          fail($sformatf("%s: bad time", tag));
        end else begin
          /* verilator lint_off ZERODLY */
          #(us * 1000.0);
          /* verilator lint_on ZERODLY */
        end
      end else if (cmd == "V" && toks.size() == 7) begin
        // V <type> <dir> <chan> <info hex> <n> <us>: at least n such entries written, waiting
        // at most us microseconds for them.
        wait_event_entry(toks, tag);
      end else if (cmd == "X" && toks.size() == 2) begin
        us = real_value(toks[1], ok);
        if (!ok || us < 0.1) begin
          fail($sformatf("%s: bad time", tag));
        end else begin
          pulse_reset(us);
        end
      end else if (cmd == "Q" && toks.size() == 2) begin
        n = dec_value(toks[1], ok);
        if (!ok || n < 0) fail($sformatf("%s: bad count", tag));
        else wait (ev_written >= longint'(n));
      end else if ((cmd == "K" && (toks.size() == 3 || toks.size() == 8)) ||
                   (cmd == "G" && toks.size() == 3)) begin
        // K <lo> <hi> [<type> <dir> <chan> <info> <n>]: software takes [lo, hi) back, now or
        // when the n-th such event has been written; G <lo> <hi>: it gives it again.
        adr = hex_value(toks[1], ok);
        dat = hex_value(toks[2], ok2);
        if (!ok || !ok2 || dat <= adr) begin
          fail($sformatf("%s: bad range", tag));
        end else if (cmd == "G") begin
          u_mem.give_back(adr, dat);
        end else if (toks.size() == 3) begin
          u_mem.take_back(adr, dat, $sformatf("%s: %s", tag, prog_text));
        end else begin
          take_rule_t  rule;
          int unsigned count;
          event_fields(toks, 3, rule.key, count, ok);
          rule.n = count;
          if (!ok) begin
            fail($sformatf("%s: bad event", tag));
          end else begin
            rule.lo  = adr;
            rule.hi  = dat;
            rule.why = $sformatf("%s: %s", tag, prog_text);
            take_rules.push_back(rule);
            fire_take_rules();
          end
        end
      end else if (cmd == "U" && toks.size() == 10) begin
        // U <addr> <data> <mask> <type> <dir> <chan> <info> <n> <us>: read back to back until
        // n such events have been written, every read equal to data under mask.
        read_until_event(toks, tag);
      end else if (cmd == "L" && toks.size() == 2) begin
        n = dec_value(toks[1], ok);
        if (!ok || !((n == 1 && !lw_open && !lw_done) || (n == 0 && lw_open))) begin
          fail($sformatf("%s: L 1 opens the loaded window once, L 0 closes it", tag));
        end else if (n == 1) begin
          lw_open    = 1'b1;
          lw_open_ns = $realtime;
          lw_cycles0 = u_mem.cycles;
          lw_busy0   = u_mem.busy_cycles;
        end else begin
          lw_open     = 1'b0;
          lw_done     = 1'b1;
          lw_close_ns = $realtime;
          lw_cycles   = u_mem.cycles - lw_cycles0;
          lw_busy     = u_mem.busy_cycles - lw_busy0;
        end
      end else if (cmd == "E" && toks.size() == 1) begin
        ended = 1'b1;
      end else begin
        fail($sformatf("%s: cannot parse: %s", tag, prog_text));
      end
    end
    $fclose(fd);
    if (!ended) fail("prog.txt ends without E");
    if (lw_open) fail("prog.txt leaves the loaded window open");
    u_host.wait_idle();
  endtask

  ////// Host service (+service_cycles) //////

  function automatic longint unsigned feed_key(int unsigned d, int unsigned c, int unsigned n);
    return {15'd0, d[0], c[15:0], n};
  endfunction

  // stim/feed.txt: "<r|t> <chan> <n> <word 0> <word 1>", each channel's descriptors in order
  // from the first not in its ring at the start; entries before it hold descriptors 0..n-1.
  task automatic read_feed();
    string       toks    [$];
    int          fd;
    int          line_no;
    int unsigned d;
    int unsigned c;
    int unsigned n;
    bit          ok      [4];
    desc_t       e;
    fd = $fopen({case_dir, "/stim/feed.txt"}, "r");
    if (fd == 0) begin
      fail("+service_cycles without stim/feed.txt");
      return;
    end
    line_no = 0;
    while (next_tokens(
        fd, line_no, toks
    )) begin
      if (toks.size() == 0) continue;
      if (toks.size() != 5 || !(toks[0] == "r" || toks[0] == "t")) begin
        fail($sformatf("feed.txt:%0d: bad line", line_no));
        continue;
      end
      d       = (toks[0] == "t") ? 1 : 0;
      c       = dec_value(toks[1], ok[0]);
      n       = dec_value(toks[2], ok[1]);
      e.word0 = hex_value(toks[3], ok[2]);
      e.word1 = hex_value(toks[4], ok[3]);
      if (!(ok[0] && ok[1] && ok[2] && ok[3]) || c >= NumChannels || !ring_ok[d][c] ||
          (fed[d][c] && n != fed_next[d][c] + feed_q[d][c].size()) ||
          (!fed[d][c] && (n == 0 || n > (1 << ring_log2[d][c])))) begin
        fail($sformatf("feed.txt:%0d: bad line", line_no));
        continue;
      end
      if (!fed[d][c]) begin
        fed[d][c] = 1'b1;
        fed_next[d][c] = n;
        for (int unsigned k = 0; k < n; k++) fed_at[feed_key(d, c, k)] = k;
      end
      feed_q[d][c].push_back(e);
    end
    $fclose(fd);
  endtask

  // A status or write-back acknowledged in a refilled ring: the descriptor returned.
  function automatic void note_return(int unsigned d, int unsigned c, int unsigned entry,
                                      logic [31:0] adr, logic [31:0] word1);
    longint unsigned key;
    if (!fed_at.exists(feed_key(d, c, entry))) begin
      fail($sformatf("channel %0d: ring entry %0d returned, never given", c, entry));
      return;
    end
    key = feed_key(d, c, fed_at[feed_key(d, c, entry)]);
    if (d == 0) begin
      fed_status[key] = word1;
      fed_buf[key] = u_mem.peek(adr - 32'd4);
    end
    if (!fed_back.exists(key)) begin
      fed_back[key] = 1'b1;
      fed_returns.push_back(feed_key(d, c, 0));
    end
  endfunction

  // One descriptor given for each one returned: word 0, then word 1 with OWN.
  function automatic void give_descriptors();
    while (fed_returns.size() != 0) begin
      longint unsigned key;
      int unsigned d;
      int unsigned c;
      int unsigned entry;
      logic [31:0] adr;
      desc_t e;
      key = fed_returns.pop_front();
      d   = int'(key >> 48);
      c   = int'((key >> 32) & 64'hFFFF);
      if (feed_q[d][c].size() == 0) continue;
      e = feed_q[d][c].pop_front();
      entry = fed_next[d][c] & ((1 << ring_log2[d][c]) - 1);
      adr = ring_base[d][c] + 32'(8 * entry);
      u_mem.preload(adr, e.word0);
      u_mem.preload(adr + 32'd4, e.word1);
      fed_at[feed_key(d, c, entry)] = fed_next[d][c];
      fed_next[d][c]++;
      descs_fed++;
    end
  endfunction

  // Every service_cycles the host gives descriptors for those returned, and once the first
  // event is in, consumes the event queue (EQ_CONS := EQ_PROD).
  initial begin : host_service
    logic [31:0] prod;
    wait (args_ready);
    if (service_cycles != 0) begin
      wait (por_done);
      while (!prog_ended) begin
        repeat (service_cycles) @(posedge clk);
        service_ticks++;
        give_descriptors();
        if (ev_written != 0) begin
          u_host.read(EqProdAddr, prod, "host service: EQ_PROD");
          u_host.write(EqConsAddr, {16'h0, prod[15:0]}, "host service: EQ_CONS");
        end
      end
    end
  end

  ////// Results //////

  task automatic close_window();
    if (!win_closed) begin
      win_closed = 1'b1;
      win_cycles = u_mem.cyc_seen ? u_mem.cycles - u_mem.first_cyc_cycle : 0;
      win_busy   = u_mem.busy_cycles;
    end
  endtask

  // out/<name><c>.txt for every receive ring; a refilled ring lists its returned descriptors
  // by number, up to the first not returned.
  task automatic dump_rx_rings(input string name);
    int fd;
    for (int c = 0; c < NumChannels; c++) begin
      if (ring_ok[0][c]) begin
        fd = $fopen($sformatf("%s/out/%s%0d.txt", case_dir, name, c), "w");
        if (fd == 0) $fatal(1, "tb_mdh_top: cannot write %s/out", case_dir);
        if (fed[0][c]) begin
          for (int unsigned n = 0; fed_back.exists(feed_key(0, c, n)); n++) begin
            u_mem.dump_rx_entry(fd, n, fed_status[feed_key(0, c, n)], fed_buf[feed_key(0, c, n)]);
          end
        end else begin
          u_mem.dump_rx_ring(fd, ring_base[0][c], ring_log2[0][c]);
        end
        $fclose(fd);
      end
    end
  endtask

  task automatic dump_results();
    int fd;
    if (dumped) return;
    dumped = 1'b1;
    close_window();
    dump_rx_rings("rx_ch");
    // The last 2^EQ_SIZE slots are still in memory: those answered and, once EQ_PROD was read,
    // the slots it passed with no write (a FRAME_DONE fenced on a failed write).
    fd = $fopen({case_dir, "/out/events.txt"}, "w");
    if (eq_known) begin
      longint unsigned size;
      longint unsigned first;
      longint unsigned slots;
      size  = 64'd1 << eq_size;
      slots = ev_slots + (evq_read ? 64'((eq_prod_rd[15:0] - 16'(ev_slots)) & 16'hFFFF) : 64'd0);
      first = (slots > size) ? slots - size : 0;
      u_mem.dump_events(fd, eq_base, eq_size, first, slots - first);
    end else begin
      $fdisplay(fd, "# no event queue given");
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/out/figures.txt"}, "w");
    $fdisplay(fd, "busy_pct %0.2f",
              (win_cycles == 0) ? 0.0 : 100.0 * real'(win_busy) / real'(win_cycles));
    $fdisplay(fd, "cycles %0d", win_cycles);
    $fdisplay(fd, "busy_cycles %0d", win_busy);
    $fdisplay(fd, "overrun %0d", overrun_cnt);
    $fdisplay(fd, "underrun %0d", ev_type_cnt[EvUnderrun]);
    $fdisplay(fd, "lost %0d", ev_type_cnt[EvLost]);
    $fdisplay(fd, "map_changes %0d", ev_type_cnt[EvMapSwapped]);
    $fdisplay(fd, "stall_ratio %0.4f", u_mem.stall_ratio());
    $fdisplay(fd, "tx_ufl %0d", ev_type_cnt[EvTxfUfl]);
    $fdisplay(fd, "offered_beats %0d", u_mem.offered);
    $fdisplay(fd, "stalled_beats %0d", u_mem.stalled);
    $fdisplay(fd, "status_writes %0d", status_writes);
    $fdisplay(fd, "order_checks %0d", order_checks);
    $fdisplay(fd, "events_written %0d", ev_written);
    $fdisplay(fd, "cycles_total %0d", u_mem.cycles);
    $fdisplay(fd, "bus_errors %0d", u_mem.err_responses);
    $fdisplay(fd, "err_rules_fired %0d", u_mem.rules_fired());
    $fdisplay(fd, "same_clock_answers %0d", u_mem.same_clock);
    $fdisplay(fd, "aborted_answers %0d", u_mem.aborted);
    $fdisplay(fd, "dropped_after_err %0d", u_mem.dropped);
    $fdisplay(fd, "ev_slots %0d", ev_slots);
    $fdisplay(fd, "ev_err_slots %0d", ev_err_slots);
    if (evq_read) begin
      $fdisplay(fd, "eq_prod %0d", eq_prod_rd[15:0]);
      $fdisplay(fd, "eq_prod_gap %0d", (eq_prod_rd[15:0] - 16'(ev_slots)) & 16'hFFFF);
      $fdisplay(fd, "eq_lost %0d", eq_lost_rd[15:0]);
      $fdisplay(fd, "irq_bus_err %0d", irq_status_rd[2]);
    end
    $fdisplay(fd, "holds_fired %0d", u_mem.holds_fired);
    $fdisplay(fd, "rearms %0d", rearms);
    $fdisplay(fd, "rearm_window %0d", u_mem.rearm_window);
    $fdisplay(fd, "slave_lat_max %0d", u_host.lat_max);
    $fdisplay(fd, "slave_wait_max %0d", u_host.wait_max);
    $fdisplay(fd, "slave_accesses %0d", u_host.lat_count);
    $fdisplay(fd, "reg_reads %0d", reg_reads);
    $fdisplay(fd, "until_reads %0d", until_reads);
    $fdisplay(fd, "until_lines %0d", until_lines);
    $fdisplay(fd, "stall_windows %0d", u_mem.windows_fired);
    $fdisplay(fd, "stall_win_cycles %0d", u_mem.win_cycles);
    $fdisplay(fd, "own_takes %0d", u_mem.own_takes);
    $fdisplay(fd, "own_rules_fired %0d", own_rules_fired);
    $fdisplay(fd, "own_rules_armed %0d", take_rules.size());
    $fdisplay(fd, "own_violations %0d", u_mem.own_violations);
    for (int h = 0; h < NumHighways; h++) begin
      $fdisplay(fd, "map_changes_hwy%0d %0d", h, swaps_per_hwy[h]);
    end
    if (lw_done) begin
      $fdisplay(fd, "busy_pct_window %0.2f",
                (lw_cycles == 0) ? 0.0 : 100.0 * real'(lw_busy) / real'(lw_cycles));
      $fdisplay(fd, "window_open_ns %0.3f", lw_open_ns);
      $fdisplay(fd, "window_close_ns %0.3f", lw_close_ns);
      $fdisplay(fd, "window_cycles %0d", lw_cycles);
      $fdisplay(fd, "window_busy_cycles %0d", lw_busy);
    end
    if (service_cycles != 0) begin
      $fdisplay(fd, "service_ticks %0d", service_ticks);
      $fdisplay(fd, "descs_fed %0d", descs_fed);
    end
    $fdisplay(fd, "resets %0d", resets);
    if (resets != 0) begin
      $fdisplay(fd, "rst_assert_ns %0.3f", rst_assert_ns);
      $fdisplay(fd, "rst_release_ns %0.3f", rst_release_ns);
    end
    $fdisplay(fd, "tb_errors %0d", errors + u_host.errors + u_mem.errors);
    $fclose(fd);
    $fflush(status_fd);
    $fflush(rearm_fd);
  endtask

  function automatic int unsigned all_errors();
    return errors + u_host.errors + u_mem.errors;
  endfunction

  ////// Main sequence //////

  initial begin : main
    $timeformat(-6, 3, " us", 0);
    read_settings();
    void'($system({"mkdir -p ", case_dir, "/out"}));
    status_fd = $fopen({case_dir, "/out/status_wr.txt"}, "w");
    if (status_fd == 0) $fatal(1, "tb_mdh_top: cannot write %s/out", case_dir);
    $fdisplay(status_fd, "# ack time (ns), dir, channel, ring index, word 1 written");
    rearm_fd = $fopen({case_dir, "/out/rearm_rx.txt"}, "w");
    if (rearm_fd == 0) $fatal(1, "tb_mdh_top: cannot write %s/out", case_dir);
    build_ring_ranges();
    if (service_cycles != 0) read_feed();
    u_mem.configure(stall_p, ack_min, ack_max, seed);
    u_mem.set_err_drop(err_drop);
    foreach (err_addrs[i]) u_mem.add_err_addr(err_addrs[i]);
    if (hold_los.size() != hold_his.size() || hold_los.size() != hold_cyc.size()) begin
      fail("bad +hold setting");
    end else begin
      foreach (hold_los[i]) u_mem.add_hold(hold_los[i], hold_his[i], hold_cyc[i]);
    end
    foreach (win_start_us[i]) begin
      u_mem.add_stall_window(1000.0 * win_start_us[i], 1000.0 * (win_start_us[i] + win_us[i]),
                             win_p[i], win_ack_min[i], win_ack_max[i]);
    end
    // CMD may stall while the command FIFO is full (architecture.rst, Registers and events).
    if (slave_bound != 0)
      u_host.set_latency_bound(slave_bound, 1000.0 * slave_bound_from_us, 1'b1, CmdAddr);
    args_ready = 1'b1;
    wait (framers_ready == NumHighways);
    if (timeout_us == 0.0) begin
      timeout_us = real'(stim_frames_max) * FrameUs + drain_us + 10000.0;
    end
    timeout_set = 1'b1;
    $display("tb_mdh_top: %0d highways x %0d slots, %0d channels, case %s", NumHighways, NumSlots,
             NumChannels, case_dir);
    wait (por_done);
    run_prog();
    prog_ended = 1'b1;
    @(negedge clk);
    close_window();
    /* verilator lint_off ZERODLY */
    #(drain_us * 1000.0);
    /* verilator lint_on ZERODLY */
    @(negedge clk);
    // The event queue after the drain: EQ_PROD against the entries answered on the bus, and
    // EQ_LOST and IRQ_STATUS.BUS_ERR for the checker.
    u_host.read(EqProdAddr, eq_prod_rd, "EQ_PROD after the drain");
    u_host.read(EqLostAddr, eq_lost_rd, "EQ_LOST after the drain");
    u_host.read(IrqStatusAddr, irq_status_rd, "IRQ_STATUS after the drain");
    evq_read = 1'b1;
    dump_results();
    if (all_errors() != 0) begin
      $fatal(1, "tb_mdh_top: %0d errors, see ERROR lines", all_errors());
    end
    $display("tb_mdh_top: done at %0.1f us, results in %s/out", $realtime / 1000.0, case_dir);
    $finish;
  end

  final begin
    if (status_fd != 0) $fclose(status_fd);
    if (rearm_fd != 0) $fclose(rearm_fd);
  end

  // +reg_reads: one DMA-status read at a time (RX_DSTAT, TX_DSTAT or TX_TAIL of a channel with a
  // ring), a random 10..200 or so clocks after the previous answer; BUS_ERR and reserved bits 0.
  initial begin : background_reads
    int unsigned chans[$];
    int unsigned rng;
    logic [31:0] rdat;
    logic [31:0] adr;
    int unsigned c;
    int unsigned k;
    wait (args_ready);
    if (reads_on) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (ring_ok[0][ch] || ring_ok[1][ch]) chans.push_back(ch);
      end
      if (chans.size() == 0) fail("+reg_reads without rings");
      rng = seed_state(seed, 32'h72656164);
      wait (por_done);
      while ($realtime < 1000.0 * reads_from_us) @(posedge clk);
      while (chans.size() != 0 && $realtime < 1000.0 * reads_to_us) begin
        c   = chans[xorshift32(rng)%chans.size()];
        k   = xorshift32(rng) % 3;
        adr = DmaStatAddr + 32'(16 * c + 4 * k);
        u_host.read(adr[19:0], rdat, $sformatf("background read of 0x%05x", adr[19:0]));
        reg_reads++;
        // RX_DSTAT, TX_DSTAT: HEAD [11:0], PARKED [16]; TX_TAIL [11:0]; no ERR was given
        if ((rdat & ((k == 2) ? 32'hFFFF_F000 : 32'hFFFE_F000)) != 0) begin
          fail($sformatf(
               "background read of 0x%05x = 0x%08x: BUS_ERR or a reserved bit set", adr[19:0], rdat
               ));
        end
        repeat (reads_gap_min + xorshift32(
            rng
        ) % (reads_gap_max - reads_gap_min + 1)) begin
          @(posedge clk);
        end
      end
    end
  end

  initial begin : watchdog
    wait (timeout_set);
    /* verilator lint_off ZERODLY */
    #(timeout_us * 1000.0);
    /* verilator lint_on ZERODLY */
    fail($sformatf("timeout after %0.1f us at prog.txt:%0d: %s", timeout_us, prog_line, prog_text));
    dump_results();
    $fatal(1, "tb_mdh_top: timeout");
  end

endmodule
