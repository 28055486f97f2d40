// Build: verilator --binary --timing --timescale 1ns/1ps --top-module tb_mdh_hwy --Mdir build/hwy -o tb -f rtl/mdh_minimal.f -f rtl/mdh_sva.f -f dv/unit/hwy/tb.f
// Run:   build/hwy/tb +seed=1   (repository root; rtl/mdh_linecard.f for line-card, -GTxOff=1 for TxEnable = 0)
// mdh_hwy_bank with a framer model per highway: alignment, LOA and recovery, 0xFF while
// unaligned, CLK_LOSS, transmit request/byte timing against a responder, events.
module tb_mdh_hwy
  import mdh_pkg::*;
  import tb_hwy_pkg::*;
#(
  parameter bit TxOff = 1'b0  // -GTxOff=1: the bank with TxEnable = 0
);
  localparam int unsigned G = S / 4;

  logic clk = 1'b0;
  logic rst_async_n = 1'b1;  // falls at 1 ns: the asynchronous clear from power-up
  logic rst_n;
  logic enable;
  always #6.25 clk = !clk;

  logic [H-1:0] hw_clk, hw_fp, hw_rxd, hw_txd, aligned, clk_ok, fp_err, txf_ufl, align_loss;
  logic [H-1:0] rx_dc, framer_done;
  int fr_errors[H], fr_data[H], fr_ones[H];
  mdh_hwy_rx_if rx ();
  mdh_hwy_tx_if tx ();
  mdh_stream_if #(.data_t(event_t)) ev ();
  logic [3*H-1:0] ev_lost;

  mdh_rst_sync u_rst_sync (
    .clk_i (clk),
    .rst_ni(rst_async_n),
    .rst_no(rst_n)
  );

  mdh_hwy_bank #(
    .TxEnable(!TxOff)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .rst_async_ni(rst_async_n),
    .enable_i    (enable),
    .hw_clk_i    (hw_clk),
    .hw_fp_i     (hw_fp),
    .hw_rxd_i    (hw_rxd),
    .hw_txd_o    (hw_txd),
    .rx          (rx),
    .tx          (tx),
    .ev          (ev),
    .ev_lost_o   (ev_lost),
    .aligned_o   (aligned),
    .clk_ok_o    (clk_ok),
    .fp_err_o    (fp_err),
    .txf_ufl_o   (txf_ufl),
    .align_loss_o(align_loss)
  );

  // Framers: nominal rate within +-100 ppm, phases spread over the frame.
  for (genvar h = 0; h < H; h++) begin : gen_framer
    tb_hwy_framer #(
      .Hwy      (h),
      .PeriodNs (BitNs * (1.0 + 1.0e-5 * (real'(h) - real'(H) / 2.0))),
      .IdleBits (int'((20000.0 + 100000.0 * h / H) / BitNs)),
      .StopClock(h % 2 == 1),
      .AllOnes  (TxOff)
    ) u_framer (
      .hw_clk_o      (hw_clk[h]),
      .hw_fp_o       (hw_fp[h]),
      .hw_rxd_o      (hw_rxd[h]),
      .hw_txd_i      (hw_txd[h]),
      .aligned_i     (aligned[h]),
      .rx_dont_care_o(rx_dc[h]),
      .done_o        (framer_done[h])
    );
    assign fr_errors[h] = u_framer.errors;
    assign fr_data[h]   = u_framer.data_bytes;
    assign fr_ones[h]   = u_framer.ones_bytes;
  end

  ////// Core side: receive checker, transmit responder, events //////
  typedef struct {
    logic [SlotW-1:0] slot;
    longint           due;
  } pend_t;
  pend_t resp_q[H][$];

  int unsigned seed, errors;
  longint cycle;
  int words_al[H], words_ff[H], reqs[H], fills[H], fp_errs[H], ufls[H], ufl_evs[H], losses[H];
  int loa_evs[H][$], clk_evs[H][$];
  logic run_ok[H], have_tag[H], clk_ok_prev[H];
  logic [GroupW-1:0] last_group[H];
  logic [7:0] tag[H];

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("%0t ERROR %s", $time, msg);
  endtask

  task automatic check_word(int h, rx_word_t w);
    if (rx_dc[h]) begin
      run_ok[h] = 1'b0;  // an old phase after the slip: no data to expect
      return;
    end
    if (w.frame_start != (w.group == 0)) fail($sformatf("hwy %0d frame_start wrong", h));
    if (!w.aligned) begin
      words_ff[h]++;
      if (w.bytes != '1) fail($sformatf("hwy %0d unaligned word carries %h", h, w.bytes));
      run_ok[h]   = 1'b0;
      have_tag[h] = 1'b0;
      return;
    end
    words_al[h]++;
    if (run_ok[h] && w.group != GroupW'(last_group[h] + 1))
      fail($sformatf("hwy %0d group %0d after %0d", h, w.group, last_group[h]));
    if (w.group == 0) begin
      if (run_ok[h] && have_tag[h] && w.bytes[0] != 8'(tag[h] + 1))
        fail($sformatf("hwy %0d frame %0d after %0d", h, w.bytes[0], tag[h]));
      tag[h] = w.bytes[0];
      have_tag[h] = 1'b1;
    end
    if (have_tag[h]) begin
      for (int i = 0; i < 4; i++) begin
        int s;
        s = 4 * int'(w.group) + i;
        if (s != 0 && w.bytes[i] != rx_byte(tag[h], h, s))
          fail($sformatf(
               "hwy %0d frame %0d slot %0d got %h expected %h",
               h,
               tag[h],
               s,
               w.bytes[i],
               rx_byte(
                   tag[h], h, s
               )
               ));
      end
    end
    run_ok[h] = 1'b1;
    last_group[h] = w.group;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx.ready      <= '0;
      tx.req_ready  <= '0;
      tx.byte_valid <= '0;
      ev.ready      <= 1'b0;
    end else begin
      cycle++;
      for (int h = 0; h < H; h++) begin
        // Receive words with random stalls (short: the FIFO holds four word times).
        if (rx.valid[h] && rx.ready[h]) check_word(h, rx.data[h]);
        rx.ready[h] <= ($urandom_range(0, 99) < 70);

        // Responder: each request answered after 0..6 cycles with a byte from its slot;
        // fill requests (the bank's own while the lane is down) get no byte.
        if (tx.req_valid[h] && tx.req_ready[h] && tx.req_data[h].fill) fills[h]++;
        if (tx.req_valid[h] && tx.req_ready[h] && !tx.req_data[h].fill) begin
          reqs[h]++;
          if (tx.req_data[h].frame_start != (tx.req_data[h].slot == 0))
            fail($sformatf("hwy %0d request frame_start wrong", h));
          resp_q[h].push_back('{slot: tx.req_data[h].slot,
                              due: cycle + longint'($urandom_range(0, 6))});
        end
        tx.req_ready[h] <= ($realtime > ResponderOnNs) && ($urandom_range(0, 99) < 80);
        // One process drives the byte port: a byte is held until taken.
        if (!tx.byte_valid[h] || tx.byte_ready[h]) begin
          if (resp_q[h].size() != 0 && resp_q[h][0].due <= cycle) begin
            tx.byte_valid[h] <= 1'b1;
            tx.byte_data[h]  <= tx_byte(h, int'(resp_q[h].pop_front().slot));
          end else begin
            tx.byte_valid[h] <= 1'b0;
          end
        end

        // A highway without a clock is not aligned (one cycle for the registered level).
        if (!clk_ok[h] && !clk_ok_prev[h] && aligned[h])
          fail($sformatf("hwy %0d aligned without a clock", h));
        clk_ok_prev[h] = clk_ok[h];
        if (fp_err[h]) fp_errs[h]++;
        if (txf_ufl[h]) ufls[h]++;
        if (align_loss[h]) losses[h]++;
      end

      // Events.
      if (ev.valid && ev.ready) begin
        int h;
        h = int'(ev.data.chan);
        if (h >= H || ev.data.dir || ev.data.fenced) fail($sformatf("bad event %p", ev.data));
        else begin
          case (ev.data.ev_type)
            EvLoa:     loa_evs[h].push_back(int'(ev.data.info));
            EvClkLoss: clk_evs[h].push_back(int'(ev.data.info));
            EvTxfUfl:  ufl_evs[h]++;
            default:   fail($sformatf("unexpected event %p", ev.data));
          endcase
        end
      end
      // Ready half the time drains every flag before its next event.
      if (ev_lost != '0) fail($sformatf("events dropped: %b", ev_lost));
      ev.ready <= ($urandom_range(0, 99) < 50);
    end
  end

  // fp_err windows: single faults, the LOA, and the rest.
  int fp_win[H][3];
  for (genvar h = 0; h < H; h++) begin : gen_fp_win
    always @(posedge hw_clk[h]) begin
      if (gen_framer[h].u_framer.cur == FrameBits / 2) begin
        if (gen_framer[h].u_framer.frame == FrMissing - 1) fp_win[h][0] = fp_errs[h];
        if (gen_framer[h].u_framer.frame == FrLoa - 1) fp_win[h][1] = fp_errs[h];
        if (gen_framer[h].u_framer.frame == FrLoa + 4) fp_win[h][2] = fp_errs[h];
      end
    end
  end

  initial begin
    #(real'(FrEnd + 4) * 125000.0 + StopNs);
    $display("FAIL: timeout, framers done %b, hwy 0 frame %0d pos %0d", framer_done,
             gen_framer[0].u_framer.frame, gen_framer[0].u_framer.cur);
    $fatal(1);
  end

  function automatic string seq(int q[$]);
    string s = "";
    foreach (q[i]) s = {s, $sformatf("%0d", q[i])};
    return s;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    enable = 1'b1;
    for (int h = 0; h < H; h++) begin
      {words_al[h], words_ff[h], reqs[h], fills[h], fp_errs[h], ufls[h], ufl_evs[h]} = '0;
      losses[h] = 0;
      run_ok[h] = 1'b0;
      have_tag[h] = 1'b0;
      clk_ok_prev[h] = 1'b1;
    end
    #1ns rst_async_n = 1'b0;
    #199ns rst_async_n = 1'b1;
    #(EnableOffNs - 200.0) enable = 1'b0;
    #(EnableOnNs - EnableOffNs) enable = 1'b1;
    wait (framer_done == '1);
    repeat (100) @(posedge clk);

    for (int h = 0; h < H; h++) begin
      string loa_exp, clk_exp;
      int loss_exp;
      loa_exp = (h % 2 == 1) ? "0101010" : "01010";
      clk_exp = (h % 2 == 1) ? "10" : "";
      errors += fr_errors[h];
      if (seq(loa_evs[h]) != loa_exp)
        fail($sformatf("hwy %0d LOA events %s, expected %s", h, seq(loa_evs[h]), loa_exp));
      if (seq(clk_evs[h]) != clk_exp)
        fail($sformatf("hwy %0d CLK_LOSS events %s, expected %s", h, seq(clk_evs[h]), clk_exp));
      // One alignment-loss pulse (IRQ_STATUS.LOA) per LOA 1 expected.
      loss_exp = 0;
      foreach (loa_exp[i]) loss_exp += int'(loa_exp[i] == "1");
      if (losses[h] != loss_exp)
        fail($sformatf("hwy %0d %0d alignment-loss pulses, expected %0d", h, losses[h], loss_exp));
      if (ufls[h] != int'(!TxOff) || ufl_evs[h] != int'(!TxOff))
        fail($sformatf(
             "hwy %0d %0d TXF_UFL pulses, %0d events, expected %0d", h, ufls[h], ufl_evs[h], !TxOff
             ));
      if (fp_win[h][0] != 0 || fp_win[h][1] != 4 || fp_win[h][2] != 7 || fp_errs[h] != FpErrTotal)
        fail($sformatf(
             "hwy %0d FP_ERR counts %0d %0d %0d %0d, expected 0 4 7 %0d",
             h,
             fp_win[h][0],
             fp_win[h][1],
             fp_win[h][2],
             fp_errs[h],
             FpErrTotal
             ));
      if (clk_ok[h] != 1'b1 || aligned[h] != 1'b1) fail($sformatf("hwy %0d not up at the end", h));
      if (words_al[h] < 20 * G || words_ff[h] < 2 * G || (TxOff ? reqs[h] != 0 : reqs[h] < 25 * S))
        fail($sformatf("hwy %0d too little traffic", h));
      // Odd highways lose their clock: the bank stands in with fill requests meanwhile.
      if (TxOff ? fills[h] != 0 : (h % 2 == 1 && fills[h] == 0))
        fail($sformatf("hwy %0d %0d fill requests", h, fills[h]));
      if ((!TxOff && fr_data[h] < 15 * S) || fr_ones[h] < 3 * S)
        fail($sformatf("hwy %0d too few transmit bytes checked", h));
    end
    $display(
        "hwy: %0d highways, hwy 0: %0d aligned words, %0d all-ones words, %0d requests, %0d/%0d tx bytes checked",
        H, words_al[0], words_ff[0], reqs[0], fr_data[0], fr_ones[0]);
    $display("hwy: hwy 1 (clock stopped): %0d fill requests", fills[1]);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end
endmodule
