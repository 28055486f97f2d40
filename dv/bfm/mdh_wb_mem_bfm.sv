// mdh_wb_mem_bfm.sv: host memory as a Wishbone B4 pipelined slave: STALL with probability p per
// cycle, in-order ACK after a random latency, ERR at chosen words, a checker of the master, and
// occupancy counters, and held reads (the first read of a word in a window is answered late).
// The mon_* outputs repeat each response in the cycle it is on the bus.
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
  output logic             wb_ack_o,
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
    longint unsigned  due;  // cycle whose edge drives the response
  } rsp_t;

  // Settings; change them only while the master is idle.
  real stall_p = 0.0;
  int unsigned ack_min = 1;
  int unsigned ack_max = 1;
  int unsigned rng = 32'h1;
  bit err_word[word_addr_t];
  // Held reads: the first read of a word in [lo, hi) is answered hold_cycles later than drawn
  // (answers stay in order, so every later answer waits too); each window fires once.
  logic [AddrW-1:0] hold_lo[$];
  logic [AddrW-1:0] hold_hi[$];
  int unsigned hold_cycles[$];
  bit hold_done[$];
  int unsigned holds_fired = 0;
  logic [31:0] mem[word_addr_t];

  // Counters since reset release.
  longint unsigned cycles = 0;
  longint unsigned busy_cycles = 0;  // cycles with CYC high
  longint unsigned offered = 0;  // cycles with CYC and STB high
  longint unsigned stalled = 0;  // of those, cycles with STALL high
  longint unsigned accepted = 0;
  longint unsigned responses = 0;
  longint unsigned err_responses = 0;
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
    if (lat_min == 0 || lat_max < lat_min) begin
      $fatal(1, "wb_mem: acknowledge latency range [%0d, %0d] invalid", lat_min, lat_max);
    end
    stall_p = stall_prob;
    ack_min = lat_min;
    ack_max = lat_max;
    rng     = seed_state(seed, 32'h6d656d);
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

  function automatic void preload(logic [AddrW-1:0] adr, logic [31:0] dat);
    mem[adr[AddrW-1:2]] = dat;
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
      logic [31:0] buf_adr;
      logic [31:0] status;
      int unsigned len;
      buf_adr = peek(base + AddrW'(8 * i)) & 32'hFFFF_FFFC;
      status  = peek(base + AddrW'(8 * i + 4));
      if (status[31] || !written(base + AddrW'(8 * i + 4))) begin
        break;
      end
      len = 32'(status[13:0]);
      $fwrite(fd, "%0d %08x%s", i, status, (len == 0) ? "" : " ");
      for (int unsigned n = 0; n < len; n++) begin
        $fwrite(fd, "%02x", peek_byte(AddrW'(buf_adr + n)));
      end
      $fwrite(fd, "\n");
    end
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

  // The one driving process.
  initial begin : drive
    rsp_t                        rsp_q                                                         [$];
    longint unsigned             outstanding;  // accepted, response not yet seen by the master
    longint unsigned             last_due;
    bit                          out_we;
    bit                          held_valid;  // the request of the cycle before was stalled
    bit                          held_we;
    logic            [AddrW-1:0] held_adr;
    logic            [     31:0] held_dat;
    logic            [      3:0] held_sel;
    wb_dat_o    = '0;
    wb_ack_o    = 1'b0;
    wb_err_o    = 1'b0;
    wb_stall_o  = 1'b0;
    mon_valid_o = 1'b0;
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
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        rsp_q.delete();
        outstanding = 0;
        last_due    = 0;  // answers dropped at a reset hold up no later one
        held_valid  = 1'b0;
        wb_ack_o    <= 1'b0;
        wb_err_o    <= 1'b0;
        wb_stall_o  <= 1'b0;
        mon_valid_o <= 1'b0;
        continue;
      end
      cycles++;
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
      // A master that drops CYC abandons its responses; the bus rules forbid it here.
      if (!wb_cyc_i && outstanding != 0) begin
        fail($sformatf("CYC dropped with %0d responses outstanding", outstanding));
        rsp_q.delete();
        outstanding = 0;
      end
      // The response of the cycle that ends here has been seen by the master.
      if (outstanding != 0 && (wb_ack_o || wb_err_o)) begin
        outstanding--;
      end
      if (held_valid) begin
        if (!(wb_cyc_i && wb_stb_i)) begin
          fail("stalled request withdrawn");
        end else if (wb_we_i != held_we || wb_adr_i != held_adr || wb_sel_i != held_sel ||
                     (held_we && wb_dat_i != held_dat)) begin
          fail($sformatf("stalled request changed: adr 0x%08x -> 0x%08x", held_adr, wb_adr_i));
        end
      end
      held_valid = 1'b0;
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
          rsp_t               r;
          word_addr_t         w;
          logic        [31:0] old;
          int unsigned        lat;
          w     = wb_adr_i[AddrW-1:2];
          r.we  = wb_we_i;
          r.adr = wb_adr_i;
          r.sel = wb_sel_i;
          r.err = err_word.exists(w);
          r.dat = wb_dat_i;
          if (!r.err && wb_we_i) begin
            old = mem.exists(w) ? mem[w] : 32'h0;
            for (int b = 0; b < 4; b++) begin
              if (wb_sel_i[b]) old[8*b+:8] = wb_dat_i[8*b+:8];
            end
            mem[w] = old;
          end else if (!r.err) begin
            if (!mem.exists(w)) uninit_reads++;
            r.dat = mem.exists(w) ? mem[w] : 32'h0;
          end
          lat   = ack_min + xorshift32(rng) % (ack_max - ack_min + 1);
          // Latency counts edges from acceptance to the edge that samples the response.
          r.due = cycles + longint'(lat) - 1;
          if (!wb_we_i) begin
            foreach (hold_lo[i]) begin
              if (!hold_done[i] && wb_adr_i >= hold_lo[i] && wb_adr_i < hold_hi[i]) begin
                hold_done[i] = 1'b1;
                holds_fired++;
                r.due += longint'(hold_cycles[i]);
              end
            end
          end
          if (r.due <= last_due) r.due = last_due + 1;  // in order
          last_due = r.due;
          rsp_q.push_back(r);
          outstanding++;
          accepted++;
          out_we = wb_we_i;
        end
      end
      if (rsp_q.size() != 0 && rsp_q[0].due <= cycles) begin
        rsp_t r;
        r = rsp_q.pop_front();
        wb_ack_o    <= !r.err;
        wb_err_o    <= r.err;
        wb_dat_o    <= (r.we || r.err) ? xorshift32(rng) : r.dat;
        mon_valid_o <= 1'b1;
        mon_we_o    <= r.we;
        mon_adr_o   <= r.adr;
        mon_dat_o   <= r.dat;
        mon_sel_o   <= r.sel;
        mon_err_o   <= r.err;
        responses++;
        if (r.err) err_responses++;
      end else begin
        wb_ack_o    <= 1'b0;
        wb_err_o    <= 1'b0;
        wb_dat_o    <= xorshift32(rng);  // junk: data are valid only with ACK
        mon_valid_o <= 1'b0;
      end
      wb_stall_o <= real'(xorshift32(rng)) < stall_p * 4294967296.0;
    end
  end

endmodule
