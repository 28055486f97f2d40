// mdh_wb_mem_bfm.sv: host memory as a Wishbone B4 pipelined slave: STALL with probability p per
// cycle or in set windows, in-order answers 0..N clocks after acceptance, ERR by word or rule
// (answer-all or drop), held reads, memory taken back by software, software writes that no master
// write may undo, checks of the master and its bus abort, counters; mon_* repeat answers.
`timescale 1ns / 1ps
module mdh_wb_mem_bfm #(
  parameter int unsigned AddrW = 32,
  parameter int MaxMessages = 50
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             wb_cyc_i,
  input  logic             wb_stb_i,
  input  logic             wb_we_i,
  input  logic [AddrW-1:0] wb_adr_i,
  input  logic [     31:0] wb_dat_i,
  input  logic [      3:0] wb_sel_i,
  output logic [     31:0] wb_dat_o,
  output logic             wb_ack_o,     // gated by CYC: no answer while CYC is low
  output logic             wb_err_o,
  output logic             wb_stall_o,
  output logic             mon_valid_o,
  output logic             mon_we_o,
  output logic [AddrW-1:0] mon_adr_o,
  output logic [     31:0] mon_dat_o,    // write data, or the read data returned
  output logic [      3:0] mon_sel_o,
  output logic             mon_err_o
);
  import mdh_dv_pkg::*;

  typedef logic [AddrW-3:0] word_addr_t;

  typedef struct {
    bit               we;
    logic [AddrW-1:0] adr;
    logic [31:0]      dat;
    logic [3:0]       sel;
    bit               err;
    int               rule;  // index of the ERR rule that gave err, or -1
    longint unsigned  due;   // cycle whose edge drives the response
  } rsp_t;

  // Settings; change them only while the master is idle.
  real stall_p = 0.0;
  int unsigned ack_min = 1;
  int unsigned ack_max = 1;
  int unsigned rng = 32'h1;
  bit err_word[word_addr_t];
  // Drop mode: after an ERR nothing more of that cycle is performed or answered, as behind a
  // crossbar that ends the slave-side cycle at ERR; the master may keep CYC high (it waits for
  // BUS_TIMEOUT) and end the cycle at any time; beats of other transactions it offers after
  // the ERR are neither performed nor answered (architecture.rst, DMA engine, Bus abort).
  // Answer-all mode (0): every accepted beat is answered while CYC stays high.
  bit err_drop = 1'b0;
  // The master's BUS_TIMEOUT (register 0x054, reset 64, 0 = never): in answer-all mode CYC may fall
  // with answers due only after an ERR in the cycle and this many clocks without an answer.
  int unsigned bus_timeout = 64;
  int unsigned lat_next = 1;  // latency of the next beat accepted, drawn in advance
  // ERR rules: an access in [lo, hi) of the kind (reads, writes) gets ERR; the first count of them
  // (count != 0; an ERR the master never saw is given again), or each with probability p.
  logic [AddrW-1:0] rule_lo[$];
  logic [AddrW-1:0] rule_hi[$];
  bit rule_rd[$];
  bit rule_wr[$];
  int unsigned rule_count[$];
  int unsigned rule_left[$];
  real rule_p[$];
  int unsigned rule_fired[$];  // ERRs the master has seen
  int rule_next[$];  // one-word rules chained per word, so a beat looks at its own word only
  int rule_head[word_addr_t];
  int rule_wide[$];  // rules over more than one word
  // Held reads: the first read of a word in [lo, hi) is answered hold_cycles later than drawn
  // (answers stay in order, so every later answer waits too); each window fires once.
  logic [AddrW-1:0] hold_lo[$];
  logic [AddrW-1:0] hold_hi[$];
  int unsigned hold_cycles[$];
  bit hold_done[$];
  int unsigned holds_fired = 0;
  // Stall windows: from t0 to t1 STALL is drawn with probability p and a beat accepted is
  // answered lat_min..lat_max clocks later, in place of the run's settings.
  realtime win_t0[$];
  realtime win_t1[$];
  real win_p[$];
  int unsigned win_lat_min[$];
  int unsigned win_lat_max[$];
  bit win_seen[$];
  int unsigned windows_fired = 0;  // windows that have begun
  longint unsigned win_cycles = 0;  // cycles inside a window
  // Memory that software has taken back (a buffer after its descriptor's write-back, a ring
  // after its stop): an access accepted after the edge that took it back fails.
  realtime taken_at[word_addr_t];
  int taken_why[word_addr_t];
  string why_text[$];
  longint unsigned own_takes = 0;  // take-backs
  longint unsigned own_violations = 0;  // accesses to memory taken back
  logic [31:0] mem[word_addr_t];
  // Software's own writes (host_write): the cycle of each, until the master reads the word; a
  // master write before that undoes what software wrote, and is flagged.
  longint unsigned host_written[word_addr_t];
  // Writes performed whose answer was lost (dropped after an ERR, or at a bus abort), until the
  // master writes the word again: a re-issue may still come.
  bit lost_write[word_addr_t];
  // Software writes and lost answers of the master's writes meeting on one word before the
  // master read it: the window in which a re-issued write would undo software's.
  longint unsigned rearm_window = 0;

  // Counters since reset release.
  longint unsigned cycles = 0;
  longint unsigned busy_cycles = 0;  // cycles with CYC high
  longint unsigned offered = 0;  // cycles with CYC and STB high
  longint unsigned stalled = 0;  // of those, cycles with STALL high
  longint unsigned accepted = 0;
  longint unsigned responses = 0;  // answers the master has seen
  longint unsigned err_responses = 0;
  longint unsigned same_clock = 0;  // answers in the clock that accepted the beat
  longint unsigned aborted = 0;  // answers due when CYC fell (after an ERR)
  longint unsigned dropped = 0;  // drop mode: answers and beats dropped after an ERR
  longint unsigned uninit_reads = 0;
  longint unsigned first_cyc_cycle = 0;  // cycles before the first one with CYC high
  bit cyc_seen = 1'b0;
  int unsigned errors = 0;
  int unsigned messages = 0;

  function automatic void fail(string msg);
    errors++;
    if (int'(messages) < MaxMessages) begin
      $display("%0t ERROR wb_mem: %s", $realtime, msg);
    end
    messages++;
  endfunction

  function automatic void configure(real stall_prob, int unsigned lat_min, int unsigned lat_max,
                                    int unsigned seed);
    if (lat_max < lat_min) begin
      $fatal(1, "wb_mem: acknowledge latency range [%0d, %0d] invalid", lat_min, lat_max);
    end
    stall_p  = stall_prob;
    ack_min  = lat_min;
    ack_max  = lat_max;
    rng      = seed_state(seed, 32'h6d656d);
    lat_next = draw_latency();
  endfunction

  function automatic void set_err_drop(bit drop);
    err_drop = drop;
  endfunction

  function automatic void set_bus_timeout(int unsigned clocks);
    bus_timeout = clocks;
  endfunction

  // Accesses in [lo, hi): reads (rd), writes (wr); the first count get ERR, or with count 0 each
  // with probability p.
  function automatic void add_err_rule(logic [AddrW-1:0] lo, logic [AddrW-1:0] hi, bit rd, bit wr,
                                       int unsigned count, real p);
    rule_lo.push_back(lo);
    rule_hi.push_back(hi);
    rule_rd.push_back(rd);
    rule_wr.push_back(wr);
    rule_count.push_back(count);
    rule_left.push_back(count);
    rule_p.push_back(p);
    rule_fired.push_back(0);
    if (hi == lo + 4) begin
      rule_next.push_back(rule_head.exists(lo[AddrW-1:2]) ? rule_head[lo[AddrW-1:2]] : -1);
      rule_head[lo[AddrW-1:2]] = rule_lo.size() - 1;
    end else begin
      rule_next.push_back(-1);
      rule_wide.push_back(rule_lo.size() - 1);
    end
  endfunction

  function automatic int unsigned rules_fired();
    int unsigned n = 0;
    foreach (rule_fired[i]) n += rule_fired[i];
    return n;
  endfunction

  // Every access to this word is answered with ERR and changes nothing.
  function automatic void add_err_addr(logic [AddrW-1:0] adr);
    err_word[adr[AddrW-1:2]] = 1'b1;
  endfunction

  // The first read of a word in [lo, hi) gets its answer cycles later.
  function automatic void add_hold(logic [AddrW-1:0] lo, logic [AddrW-1:0] hi, int unsigned cycles);
    hold_lo.push_back(lo);
    hold_hi.push_back(hi);
    hold_cycles.push_back(cycles);
    hold_done.push_back(1'b0);
  endfunction

  function automatic void add_stall_window(realtime t0, realtime t1, real p, int unsigned lat_min,
                                           int unsigned lat_max);
    if (lat_max < lat_min || t1 <= t0) begin
      $fatal(1, "wb_mem: stall window %0t..%0t, latency [%0d, %0d] invalid", t0, t1, lat_min,
             lat_max);
    end
    win_t0.push_back(t0);
    win_t1.push_back(t1);
    win_p.push_back(p);
    win_lat_min.push_back(lat_min);
    win_lat_max.push_back(lat_max);
    win_seen.push_back(1'b0);
  endfunction

  // Index of the stall window holding the present time, or -1.
  function automatic int window_now();
    foreach (win_t0[i]) begin
      if ($realtime >= win_t0[i] && $realtime < win_t1[i]) return i;
    end
    return -1;
  endfunction

  // Software takes [lo, hi) back from the block now; why names it in the failure message.
  function automatic void take_back(logic [AddrW-1:0] lo, logic [AddrW-1:0] hi, string why);
    why_text.push_back(why);
    own_takes++;
    for (logic [AddrW-1:0] a = {lo[AddrW-1:2], 2'b00}; a < hi; a += 4) begin
      if (!taken_at.exists(a[AddrW-1:2])) begin
        taken_at[a[AddrW-1:2]]  = $realtime;
        taken_why[a[AddrW-1:2]] = why_text.size() - 1;
      end
    end
  endfunction

  // Software gives [lo, hi) to the block again.
  function automatic void give_back(logic [AddrW-1:0] lo, logic [AddrW-1:0] hi);
    for (logic [AddrW-1:0] a = {lo[AddrW-1:2], 2'b00}; a < hi; a += 4) begin
      taken_at.delete(a[AddrW-1:2]);
      taken_why.delete(a[AddrW-1:2]);
    end
  endfunction

  function automatic void preload(logic [AddrW-1:0] adr, logic [31:0] dat);
    mem[adr[AddrW-1:2]] = dat;
  endfunction

  // Software writes a word (a descriptor it gives again).
  function automatic void host_write(logic [AddrW-1:0] adr, logic [31:0] dat);
    mem[adr[AddrW-1:2]] = dat;
    host_written[adr[AddrW-1:2]] = cycles;
    if (lost_write.exists(adr[AddrW-1:2])) rearm_window++;
  endfunction

  function automatic logic [31:0] peek(logic [AddrW-1:0] adr);
    return mem.exists(adr[AddrW-1:2]) ? mem[adr[AddrW-1:2]] : 32'h0;
  endfunction

  function automatic bit written(logic [AddrW-1:0] adr);
    return mem.exists(adr[AddrW-1:2]);
  endfunction

  function automatic byte unsigned peek_byte(logic [AddrW-1:0] adr);
    logic [31:0] w;
    w = peek(adr);
    return w[8*adr[1:0]+:8];
  endfunction

  function automatic real stall_ratio();
    return (offered == 0) ? 0.0 : real'(stalled) / real'(offered);
  endfunction

  // Receive ring: one line per returned descriptor (OWN = 0) from index 0 until the first owned
  // one, or one never written: "<index> <status hex> <data hex>", data = LENGTH octets.
  task automatic dump_rx_ring(input int fd, input logic [AddrW-1:0] base, input int unsigned log2);
    for (int unsigned i = 0; i < (1 << log2); i++) begin
      logic [31:0] status;
      status = peek(base + AddrW'(8 * i + 4));
      if (status[31] || !written(base + AddrW'(8 * i + 4))) begin
        break;
      end
      dump_rx_entry(fd, i, status, peek(base + AddrW'(8 * i)));
    end
  endtask

  // One returned receive descriptor: "<index> <status hex> <data hex>".
  task automatic dump_rx_entry(input int fd, input int unsigned index, input logic [31:0] status,
                               input logic [AddrW-1:0] buf_adr);
    int unsigned len;
    len = 32'(status[13:0]);
    $fwrite(fd, "%0d %08x%s", index, status, (len == 0) ? "" : " ");
    for (int unsigned n = 0; n < len; n++) begin
      $fwrite(fd, "%02x", peek_byte(AddrW'({buf_adr[AddrW-1:2], 2'b00} + n)));
    end
    $fwrite(fd, "\n");
  endtask

  // Event queue entries first .. first+count-1: "<type> <dir> <chan> <info hex>"; an entry
  // whose PHASE is not that of its pass was never written (ERR), and is listed as a comment.
  task automatic dump_events(input int fd, input logic [AddrW-1:0] base, input int unsigned log2,
                             input longint unsigned first, input longint unsigned count);
    for (longint unsigned k = first; k < first + count; k++) begin
      logic [31:0] ev;
      bit          phase;
      ev    = peek(base + AddrW'(4 * (k % (64'd1 << log2))));
      phase = ((k >> log2) & 64'd1) == 64'd0;
      if (ev[31] != phase) begin
        $fdisplay(fd, "# entry %0d not written", k);
      end else begin
        $fdisplay(fd, "%0d %0d %0d %04x", ev[30:27], ev[26], ev[25:16], ev[15:0]);
      end
    end
  endtask

  function automatic int unsigned draw_latency();
    return ack_min + xorshift32(rng) % (ack_max - ack_min + 1);
  endfunction

  // Does rule i give this access ERR? Takes one from its count.
  function automatic bit rule_hits(int i, bit we, logic [AddrW-1:0] adr);
    if (adr < rule_lo[i] || adr >= rule_hi[i] || !(we ? rule_wr[i] : rule_rd[i])) return 1'b0;
    if (rule_count[i] == 0) return real'(xorshift32(rng)) < rule_p[i] * 4294967296.0;
    if (rule_left[i] == 0) return 1'b0;
    rule_left[i]--;
    return 1'b1;
  endfunction

  // The rule that gives this access ERR (-2: an ERR word), or -1.
  function automatic int err_of(bit we, logic [AddrW-1:0] adr);
    int i;
    if (err_word.exists(adr[AddrW-1:2])) return -2;
    i = rule_head.exists(adr[AddrW-1:2]) ? rule_head[adr[AddrW-1:2]] : -1;
    while (i >= 0) begin
      if (rule_hits(i, we, adr)) return i;
      i = rule_next[i];
    end
    foreach (rule_wide[k]) begin
      if (rule_hits(rule_wide[k], we, adr)) return rule_wide[k];
    end
    return -1;
  endfunction

  // An ERR the master never saw is given again to the next matching access.
  function automatic void unsee(rsp_t r);
    if (r.err && r.rule >= 0 && rule_count[r.rule] != 0) rule_left[r.rule]++;
  endfunction

  // An answer the master will never see: its ERR is given again, its write stays performed.
  function automatic void lose(rsp_t r);
    unsee(r);
    if (r.we && !r.err) begin
      if (host_written.exists(r.adr[AddrW-1:2])) rearm_window++;
      lost_write[r.adr[AddrW-1:2]] = 1'b1;
    end
  endfunction

  // Index of an unfired hold window holding this read, or -1.
  function automatic int hold_of(bit we, logic [AddrW-1:0] adr);
    if (we) return -1;
    foreach (hold_lo[i]) begin
      if (!hold_done[i] && adr >= hold_lo[i] && adr < hold_hi[i]) return i;
    end
    return -1;
  endfunction

  // Performs an accepted beat: the write (unless ERR), or the read data.
  function automatic rsp_t perform(bit we, logic [AddrW-1:0] adr, logic [31:0] dat,
                                   logic [3:0] sel);
    rsp_t              r;
    word_addr_t        w;
    logic       [31:0] old;
    w = adr[AddrW-1:2];
    if (taken_at.exists(w) && $realtime > taken_at[w]) begin
      string kind;
      kind = we ? "write" : "read";
      own_violations++;
      fail($sformatf(
           "%s 0x%08x, taken back at %0t: %s", kind, adr, taken_at[w], why_text[taken_why[w]]));
    end
    r.we   = we;
    r.adr  = adr;
    r.sel  = sel;
    r.rule = err_of(we, adr);
    r.err  = r.rule != -1;
    r.dat  = dat;
    r.due  = 0;
    if (!r.err && we) begin
      if (host_written.exists(w)) begin
        fail($sformatf(
             "write to 0x%08x undoes software's write of cycle %0d (not read since)",
             adr,
             host_written[w]
             ));
        host_written.delete(w);
      end
      lost_write.delete(w);
      old = mem.exists(w) ? mem[w] : 32'h0;
      for (int b = 0; b < 4; b++) begin
        if (sel[b]) old[8*b+:8] = dat[8*b+:8];
      end
      mem[w] = old;
    end else if (!r.err) begin
      host_written.delete(w);
      if (!mem.exists(w)) uninit_reads++;
      r.dat = mem.exists(w) ? mem[w] : 32'h0;
    end
    accepted++;
    return r;
  endfunction

  // The one driving process. At the rising edge: what the master saw and offered in the clock
  // that ends, then the answer of the next clock (latency >= 1). At the falling edge: a beat
  // offered now with latency 0 is answered in its own clock.
  logic ack_q = 1'b0;
  logic err_q = 1'b0;
  logic mon_q = 1'b0;
  assign wb_ack_o    = wb_cyc_i && ack_q;
  assign wb_err_o    = wb_cyc_i && err_q;
  assign mon_valid_o = wb_cyc_i && mon_q;

  task automatic put_answer(input rsp_t r);
    ack_q     <= !r.err;
    err_q     <= r.err;
    wb_dat_o  <= (r.we || r.err) ? xorshift32(rng) : r.dat;
    mon_q     <= 1'b1;
    mon_we_o  <= r.we;
    mon_adr_o <= r.adr;
    mon_dat_o <= r.dat;
    mon_sel_o <= r.sel;
    mon_err_o <= r.err;
  endtask

  initial begin : drive
    rsp_t rsp_q[$];
    rsp_t cur;  // the answer on the bus in this clock
    bit cur_valid;
    bit now_valid;  // cur answers the beat offered in this clock
    longint unsigned outstanding;  // accepted, answer not yet seen by the master
    longint unsigned last_due;
    bit out_we;
    bit held_valid;  // the request of the cycle before was stalled
    bit held_we;
    logic [AddrW-1:0] held_adr;
    logic [31:0] held_dat;
    logic [3:0] held_sel;
    bit seen;  // the master took cur at this edge
    bit err_cycle;  // the master has taken an ERR in this cycle
    bit err_before;  // err_cycle as of the edges before this one
    longint unsigned quiet;  // edges since the master took an answer
    longint unsigned owed;  // drop mode: beats accepted in this cycle, never answered
    bit abort_low;  // CYC fell at the edge before with beats abandoned
    bit dropping;  // drop mode: the cycle has ended for the slave
    int win;  // stall window of this clock, or -1
    wb_dat_o    = '0;
    wb_stall_o  = 1'b0;
    mon_we_o    = 1'b0;
    mon_adr_o   = '0;
    mon_dat_o   = '0;
    mon_sel_o   = '0;
    mon_err_o   = 1'b0;
    outstanding = 0;
    last_due    = 0;
    held_we     = 1'b0;
    held_adr    = '0;
    held_dat    = '0;
    held_sel    = '0;
    out_we      = 1'b0;
    held_valid  = 1'b0;
    cur_valid   = 1'b0;
    now_valid   = 1'b0;
    dropping    = 1'b0;
    // err_cycle, quiet, owed, abort_low: 2-state, 0 at start; cleared at reset
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        rsp_q.delete();
        outstanding = 0;
        last_due    = 0;  // answers dropped at a reset hold up no later one
        held_valid  = 1'b0;
        cur_valid   = 1'b0;
        now_valid   = 1'b0;
        err_cycle   = 1'b0;
        quiet       = 0;
        owed        = 0;
        abort_low   = 1'b0;
        dropping    = 1'b0;
        ack_q      <= 1'b0;
        err_q      <= 1'b0;
        mon_q      <= 1'b0;
        wb_stall_o <= 1'b0;
        continue;
      end
      cycles++;
      win = window_now();
      if (win >= 0) begin
        win_cycles++;
        if (!win_seen[win]) begin
          win_seen[win] = 1'b1;
          windows_fired++;
        end
      end
      seen = cur_valid && wb_cyc_i;
      quiet = seen ? 0 : quiet + 1;
      err_before = err_cycle;
      if (wb_cyc_i) begin
        busy_cycles++;
        if (!cyc_seen) begin
          cyc_seen        = 1'b1;
          first_cyc_cycle = cycles - 1;
        end
      end
      if (wb_stb_i && !wb_cyc_i) begin
        fail("STB without CYC");
      end
      // Bus abort (architecture.rst, DMA engine, Bus abort): CYC and STB stay low for two clocks.
      if (abort_low && wb_cyc_i) begin
        fail("CYC high again one clock after a bus abort (two clocks low)");
      end
      abort_low = 1'b0;
      // CYC low ends the cycle: answers still due are abandoned (B4). The master may do so only
      // after an ERR in the cycle (architecture.rst, Bus abort): in answer-all mode once no answer
      // has come for BUS_TIMEOUT clocks, in drop mode at any time.
      if (!wb_cyc_i) begin
        if (outstanding != 0 && !(err_before && bus_timeout != 0 && quiet >= bus_timeout)) begin
          fail($sformatf(
               "CYC dropped with %0d responses outstanding%s",
               outstanding,
               err_before ? $sformatf(
                   " %0d clocks after the last answer (BUS_TIMEOUT %0d)", quiet, bus_timeout
               ) : ""
               ));
        end
        abort_low = err_before && (outstanding != 0 || owed != 0);
        if (cur_valid) lose(cur);
        foreach (rsp_q[i]) lose(rsp_q[i]);
        aborted += outstanding;
        rsp_q.delete();
        outstanding = 0;
        dropping    = 1'b0;
        err_cycle   = 1'b0;
        owed        = 0;
      end
      if (seen) begin
        responses++;
        if (cur.err) begin
          err_responses++;
          if (cur.rule >= 0) rule_fired[cur.rule]++;
        end
        if (!now_valid) outstanding--;
      end
      if (held_valid) begin
        if (!(wb_cyc_i && wb_stb_i)) begin
          // after an ERR a stalled beat may be withdrawn (the master ends the cycle; its
          // own checker allows withdrawal at that abort only)
          if (!err_before) fail("stalled request withdrawn");
        end else if (wb_we_i != held_we || wb_adr_i != held_adr || wb_sel_i != held_sel ||
                     (held_we && wb_dat_i != held_dat)) begin
          fail($sformatf("stalled request changed: adr 0x%08x -> 0x%08x", held_adr, wb_adr_i));
        end
      end
      held_valid = 1'b0;
      if (now_valid && !(wb_cyc_i && wb_stb_i && wb_we_i == cur.we && wb_adr_i == cur.adr &&
                         wb_sel_i == cur.sel && (!cur.we || wb_dat_i == cur.dat))) begin
        fail($sformatf("request 0x%08x changed in the clock that answered it", cur.adr));
      end
      if (wb_cyc_i && wb_stb_i) begin
        offered++;
        if (wb_adr_i[1:0] != 2'b00) begin
          fail($sformatf("address 0x%08x not word aligned", wb_adr_i));
        end
        if (outstanding != 0 && wb_we_i != out_we) begin
          fail($sformatf("WE changed to %0d with %0d responses outstanding", wb_we_i, outstanding));
        end
        if (wb_stall_o) begin
          stalled++;
          held_valid = 1'b1;
          held_we    = wb_we_i;
          held_adr   = wb_adr_i;
          held_dat   = wb_dat_i;
          held_sel   = wb_sel_i;
        end else begin
          if (now_valid) begin
            if (seen) same_clock++;
          end else if (dropping) begin
            dropped++;  // not performed: the slave side of this cycle has ended
            owed++;
          end else begin
            rsp_t r;
            int   h;
            r = perform(wb_we_i, wb_adr_i, wb_dat_i, wb_sel_i);
            h = hold_of(wb_we_i, wb_adr_i);
            // Latency counts edges from acceptance to the edge that samples the response.
            if (win >= 0) begin
              r.due = cycles + longint'(win_lat_min[win] + xorshift32(rng) %
                                        (win_lat_max[win] - win_lat_min[win] + 1)) - 1;
            end else begin
              r.due = cycles + longint'(lat_next) - 1;
            end
            if (h >= 0) begin
              hold_done[h] = 1'b1;
              holds_fired++;
              r.due += longint'(hold_cycles[h]);
            end
            if (r.due <= last_due) r.due = last_due + 1;  // in order
            last_due = r.due;
            rsp_q.push_back(r);
            outstanding++;
          end
          out_we   = wb_we_i;
          lat_next = draw_latency();
        end
      end
      // Drop mode: an ERR ends the slave side of the cycle; nothing due is answered.
      if (seen && cur.err && err_drop && wb_cyc_i) begin
        foreach (rsp_q[i]) lose(rsp_q[i]);
        dropped += outstanding;
        owed += outstanding;
        rsp_q.delete();
        outstanding = 0;
        dropping    = 1'b1;
      end
      if (seen && cur.err) err_cycle = 1'b1;
      cur_valid = 1'b0;
      now_valid = 1'b0;
      if (!dropping && rsp_q.size() != 0 && rsp_q[0].due <= cycles) begin
        cur       = rsp_q.pop_front();
        cur_valid = 1'b1;
      end
      if (cur_valid) begin
        put_answer(cur);
      end else begin
        ack_q    <= 1'b0;
        err_q    <= 1'b0;
        wb_dat_o <= xorshift32(rng);  // junk: data are valid only with ACK
        mon_q    <= 1'b0;
      end
      wb_stall_o <= real'(xorshift32(rng)) < ((win >= 0) ? win_p[win] : stall_p) * 4294967296.0;
      // Latency 0: ACK or ERR on the clock of STB & !STALL, if nothing older is due.
      @(negedge clk_i);
      now_valid = rst_ni && lat_next == 0 && !cur_valid && rsp_q.size() == 0 && !dropping;
      now_valid = now_valid && wb_cyc_i && wb_stb_i && !wb_stall_o && win < 0;
      if (now_valid && hold_of(wb_we_i, wb_adr_i) < 0) begin
        cur       = perform(wb_we_i, wb_adr_i, wb_dat_i, wb_sel_i);
        cur_valid = 1'b1;
        last_due  = cycles;
        put_answer(cur);
      end else begin
        now_valid = 1'b0;
      end
    end
  end

endmodule
