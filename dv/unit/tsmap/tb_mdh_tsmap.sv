// Build: verilator --binary --timing --timescale 1ns/1ps --top-module tb_mdh_tsmap --Mdir build/tsmap -o tb -f rtl/mdh_minimal.f -f rtl/mdh_sva.f -f dv/unit/tsmap/tb.f
// Run:   build/tsmap/tb +seed=1   (from the repository root; rtl/mdh_linecard.f for line-card)
// mdh_tsmap against a shadow/active model: engine reads up to one per cycle, software
// reads and writes with refusals, swaps at frame starts, copy coherence, reset sweep.
module tb_mdh_tsmap;
  import mdh_pkg::*;

  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned S = mdh_cfg_pkg::NumSlots;
  localparam int unsigned SelBit = HwyW + SlotW;
  localparam int unsigned Cycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = !clk;

  mdh_map_if map ();
  mdh_regbus_if bus ();
  mdh_stream_if #(.data_t(event_t)) ev ();
  logic [H-1:0] swap_req, busy;
  logic init_done, ev_lost;

  mdh_tsmap #(
    .Dir(1'b1)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .eng        (map),
    .sw         (bus),
    .swap_req_i (swap_req),
    .busy_o     (busy),
    .ev         (ev),
    .ev_lost_o  (ev_lost),
    .init_done_o(init_done)
  );

  ////// Model //////
  map_entry_t model[2][H][S];
  logic [H-1:0] m_active, m_pend, m_copying;
  logic [H-1:0] swap_drv;  // swap requests driven in the cycle that just ended
  int unsigned flip_cycle[H];  // a copy takes at least 2*S cycles after its flip

  typedef struct {
    logic       valid;
    map_entry_t entry;
  } eng_exp_t;
  eng_exp_t eng_pipe[3];

  typedef struct {
    logic        err;
    logic        check;
    logic [31:0] rdata;
  } sw_exp_t;
  sw_exp_t sw_q[$];
  logic [15:0] rd_list[$];  // directed read-backs after a swap

  int unsigned seed, errors, eng_checked, sw_issued, sw_answered, sw_refused, swaps, events;
  int unsigned eng_pct, cycle, sweep_cycles, blocked;
  logic traffic;

  function automatic logic [31:0] fmt(map_entry_t e);
    return {e.en, 7'b0, e.mask, 16'(e.chan)};
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("%0t ERROR %s", $time, msg);
  endtask

  // A reset drops the answers and events still owed; they are not counted.
  task automatic model_reset();
    sw_issued -= sw_q.size();
    swaps -= $countones(m_copying);
    for (int b = 0; b < 2; b++)
      for (int h = 0; h < H; h++) for (int s = 0; s < S; s++) model[b][h][s] = '0;
    m_active  = '0;
    m_pend    = '0;
    m_copying = '0;
    swap_drv  = '0;
    for (int i = 0; i < 3; i++) eng_pipe[i].valid = 1'b0;
    sw_q.delete();
    rd_list.delete();
  endtask

  // Random software access: mostly inside the window, some to the active half, a few
  // beyond the configuration.
  function automatic logic [15:0] rand_addr();
    logic [15:0] a;
    a = 16'($urandom_range(0, H * S - 1));
    if ($urandom_range(0, 99) < 15) a[SelBit] = 1'b1;
    if ($urandom_range(0, 99) < 3) a = a | 16'(1 << (SelBit + 1 + $urandom_range(0, 14 - SelBit)));
    return a;
  endfunction

  ////// One process drives and checks everything, on the rising edge //////
  always @(posedge clk) begin
    if (!rst_n) begin
      map.req_valid <= 1'b0;
      bus.req       <= 1'b0;
      swap_req      <= '0;
      ev.ready      <= 1'b0;
    end else begin
      logic [ HwyW-1:0] h;
      logic [SlotW-1:0] s;
      logic fs, act, range_err, refuse, b;
      cycle++;
      if (!init_done) sweep_cycles++;
      if (!init_done && bus.gnt) fail("software granted during the reset sweep");
      if (map.req_valid && bus.gnt) fail("software granted in an engine cycle");

      // Engine response for the request of three edges ago.
      if (eng_pipe[2].valid) begin
        eng_checked++;
        if (map.rsp_entry !== eng_pipe[2].entry)
          fail($sformatf("engine read: got %h expected %h", map.rsp_entry, eng_pipe[2].entry));
      end
      eng_pipe[2] = eng_pipe[1];
      eng_pipe[1] = eng_pipe[0];
      eng_pipe[0].valid = 1'b0;

      // Busy flags against the model.
      for (int i = 0; i < H; i++) begin
        if (m_pend[i] && !swap_drv[i] && !busy[i])
          fail($sformatf("hwy %0d swap pending but not busy", i));
        if (!m_pend[i] && !m_copying[i] && busy[i]) fail($sformatf("hwy %0d busy while idle", i));
      end

      // Software request taken in the cycle that just ended.
      if (bus.req && bus.gnt) begin
        h = bus.addr[SelBit-1:SlotW];
        s = bus.addr[SlotW-1:0];
        act = bus.addr[SelBit];
        range_err = (bus.addr >> (SelBit + 1)) != 0;
        b = act ? m_active[h] : !m_active[h];
        if (bus.we) begin
          refuse = range_err || act || busy[h];
          if (!refuse) begin
            model[b][h][s] = '{
                en: bus.wdata[31],
                mask: bus.wdata[23:16],
                chan: bus.wdata[ChanW-1:0]
            };
          end else begin
            sw_refused++;
          end
          sw_q.push_back('{err: refuse, check: 1'b1, rdata: '0});
        end else if (range_err) begin
          sw_q.push_back('{err: 1'b1, check: 1'b1, rdata: '0});
        end else begin
          // A shadow read during the copy of its highway sees a partial copy.
          sw_q.push_back('{err: 1'b0, check: act || !(m_copying[h] && busy[h]),
                         rdata: fmt(model[b][h][s])});
        end
        sw_issued++;
        bus.req <= 1'b0;
      end

      // Software answers, in order.
      if (bus.rvalid) begin
        sw_answered++;
        if (sw_q.size() == 0) begin
          fail("software answer without a request");
        end else begin
          sw_exp_t e;
          e = sw_q.pop_front();
          if (bus.err !== e.err) fail($sformatf("software err %b expected %b", bus.err, e.err));
          else if (e.check && bus.rdata !== e.rdata)
            fail($sformatf("software read %h expected %h", bus.rdata, e.rdata));
        end
      end

      // MAP_SWAPPED events.
      if (ev.valid && ev.ready) begin
        events++;
        h = HwyW'(ev.data.chan);
        if (ev.data.ev_type != EvMapSwapped || ev.data.dir != 1'b1 || ev.data.fenced
            || ev.data.info != 0 || int'(ev.data.chan) >= H)
          fail($sformatf("bad event %p", ev.data));
        else if (!m_copying[h]) fail($sformatf("MAP_SWAPPED for hwy %0d without a swap", h));
        m_copying[h] = 1'b0;
        for (int i = 0; i < S; i++) begin
          rd_list.push_back(16'((int'(h) * S) + i));  // shadow must now equal active
        end
      end
      // At this ready rate an event leaves long before its highway can swap again.
      if (ev_lost) fail("MAP_SWAPPED dropped");
      ev.ready <= ($urandom_range(0, 99) < 60);

      // Next engine request; a pending swap flips before its read.
      map.req_valid <= 1'b0;
      if ($urandom_range(0, 99) < eng_pct) begin
        h  = HwyW'($urandom_range(0, H - 1));
        s  = ($urandom_range(0, 7) == 0) ? '0 : SlotW'($urandom_range(0, S - 1));
        fs = (s == 0) && ($urandom_range(0, 1) == 1);
        // A swap requested during the copy waits for it: a frame start while the copy
        // surely runs must not flip; later ones are held back until MAP_SWAPPED.
        if (fs && m_pend[h] && m_copying[h] && cycle - flip_cycle[h] >= 2 * S) fs = 1'b0;
        if (fs && m_pend[h] && m_copying[h]) begin
          blocked++;
        end else if (fs && m_pend[h]) begin
          flip_cycle[h] = cycle;
          m_active[h]  = !m_active[h];
          m_pend[h]    = 1'b0;
          m_copying[h] = 1'b1;
          swaps++;
          for (int i = 0; i < S; i++) model[!m_active[h]][h][i] = model[m_active[h]][h][i];
        end
        map.req_valid       <= 1'b1;
        map.req_hwy         <= h;
        map.req_slot        <= s;
        map.req_frame_start <= fs;
        eng_pipe[0] = '{valid: 1'b1, entry: model[m_active[h]][h][s]};
      end

      // Swap requests on idle highways.
      swap_req <= '0;
      swap_drv = '0;
      if (traffic && $urandom_range(0, 999) < 20) begin
        h = HwyW'($urandom_range(0, H - 1));
        if (!m_pend[h]) begin
          swap_req[h] <= 1'b1;
          swap_drv[h] = 1'b1;
          m_pend[h]   = 1'b1;
        end
      end

      // Software: directed read-backs first, then random accesses; held until granted.
      if (!(bus.req && !bus.gnt) && $urandom_range(0, 99) < 40) begin
        if (rd_list.size() != 0) begin
          bus.req  <= 1'b1;
          bus.we   <= 1'b0;
          bus.addr <= rd_list.pop_front();
        end else if (traffic) begin
          bus.req   <= 1'b1;
          bus.we    <= ($urandom_range(0, 1) == 1);
          bus.addr  <= rand_addr();
          bus.wdata <= $urandom();
        end
      end
    end
  end

  ////// Sequence //////
  task automatic run_traffic(int unsigned n);
    for (int i = 0; i < n; i++) begin
      if (i % 5000 == 0) eng_pct = $urandom_range(0, 100);  // phases of engine load
      @(posedge clk);
    end
  endtask

  // No new swaps or random accesses; the engine keeps reading so pending swaps land.
  task automatic drain();
    traffic = 1'b0;
    eng_pct = 50;
    repeat (20000) begin
      @(posedge clk);
      if (busy == '0 && m_copying == '0 && rd_list.size() == 0 && sw_q.size() == 0 && !bus.req)
        break;
    end
  endtask

  // Read back every entry of both copies.
  task automatic read_all();
    for (int a = 0; a < 2 * H * S; a++) begin
      @(posedge clk);
      rd_list.push_back(16'(a));
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Power-up garbage in the map RAM: only the reset sweep may clear it.
    for (int a = 0; a < 2 * H * S; a++) u_dut.u_ram.mem_q[a] = $bits(map_entry_t)'($urandom());
    errors  = 0;
    traffic = 1'b0;
    eng_pct = 50;
    model_reset();
    {eng_checked, sw_issued, sw_answered, sw_refused, swaps, events, cycle, sweep_cycles, blocked} = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    traffic = 1'b1;
    run_traffic(Cycles / 2);
    drain();
    read_all();
    if (sweep_cycles < 2 * H * S) fail($sformatf("sweep took only %0d cycles", sweep_cycles));

    // Reset under traffic, then traffic again from the swept state.
    traffic = 1'b1;
    run_traffic(1000);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    sweep_cycles = 0;
    rst_n <= 1'b1;
    run_traffic(Cycles / 2);
    drain();
    // Engine at full rate: software must wait.
    eng_pct = 100;
    traffic = 1'b1;
    run_traffic(2000);
    drain();
    read_all();
    if (busy != '0 || m_copying != '0 || sw_q.size() != 0) fail("not drained at the end");
    if (sw_issued != sw_answered)
      fail($sformatf("software %0d issued, %0d answered", sw_issued, sw_answered));
    if (swaps != events) fail($sformatf("%0d swaps, %0d events", swaps, events));
    if (swaps < 50 || sw_refused < 50 || eng_checked < 10000 || blocked < 5)
      fail("too little traffic");
    $display(
        "tsmap: %0d engine reads, %0d software accesses (%0d refused), %0d swaps (%0d held by a copy)",
        eng_checked, sw_issued, sw_refused, swaps, blocked);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end
endmodule
