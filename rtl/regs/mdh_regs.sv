// Wishbone B4 pipelined register slave: address decode, global registers, window
// forwarding to the units' register buses, and an in-order response queue.
module mdh_regs
  import mdh_pkg::*;
(
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // Wishbone B4 pipelined slave.
  input  logic                                               wbs_cyc_i,
  input  logic                                               wbs_stb_i,
  input  logic                                               wbs_we_i,
  input  logic                [                        19:0] wbs_adr_i,
  input  logic                [                        31:0] wbs_dat_i,
  input  logic                [                         3:0] wbs_sel_i,
  output logic                [                        31:0] wbs_dat_o,
  output logic                                               wbs_ack_o,
  output logic                                               wbs_err_o,
  output logic                                               wbs_stall_o,
  // Windows.
         mdh_regbus_if.host                                  rx_map_bus,
         mdh_regbus_if.host                                  tx_map_bus,
         mdh_regbus_if.host                                  rx_cfg_bus,
         mdh_regbus_if.host                                  tx_cfg_bus,
         mdh_regbus_if.host                                  dma_bus,
  // Commands and event queue.
         mdh_stream_if.src                                   cmd,
         mdh_evq_regs_if.regs                                evq,
  // Status and control.
  output logic                                               enable_o,
  output logic                [mdh_cfg_pkg::NumHighways-1:0] rx_swap_req_o,
  output logic                [mdh_cfg_pkg::NumHighways-1:0] tx_swap_req_o,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] rx_map_busy_i,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] tx_map_busy_i,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] aligned_i,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] clk_ok_i,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] fp_err_i,
  input  logic                [mdh_cfg_pkg::NumHighways-1:0] txf_ufl_i,
  input  logic                                               init_done_i,
  output logic                [                        15:0] bus_timeout_o
);
  // Window buses, in this order in every bus vector below.
  localparam int unsigned BusRxMap = 0;
  localparam int unsigned BusTxMap = 1;
  localparam int unsigned BusRxCfg = 2;
  localparam int unsigned BusTxCfg = 3;
  localparam int unsigned BusDma = 4;
  localparam int unsigned NumBus = 5;
  // Map word offset = {active, hwy, slot}.
  localparam int unsigned MapIdxW = HwyW + SlotW;
  // Responses in flight (queued behind the output flops).
  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspPtrW = $clog2(RspDepth);
  localparam logic [5:0] RegCmdWord = 6'h05;

  typedef logic [NumBus-1:0] bus_mask_t;

  typedef struct packed {
    logic        glob;      // global register
    bus_mask_t   buses;     // window buses the access goes to
    logic        err;       // answered ERR here, no side effect
    logic [15:0] addr_eng;  // word address on a map or engine configuration bus
    logic [15:0] addr_dma;  // word address on the DMA bus
  } dec_t;

  function automatic logic chan_in_range(logic [RegChanW-1:0] c);
    return int'(c) < int'(mdh_cfg_pkg::NumChannels);
  endfunction

  function automatic logic hwy_in_range(logic [HwyW-1:0] h);
    return int'(h) < int'(mdh_cfg_pkg::NumHighways);
  endfunction

  ////// Address decode //////
  dec_t dec;
  always_comb begin
    logic [11:0] map_off;
    logic [12:0] cfg_off;
    logic [11:0] st_off;
    logic [ 2:0] cfg_word;
    logic [ 1:0] st_word;
    logic [RegChanW-1:0] cfg_chan, st_chan;
    bus_mask_t cfg_eng;

    map_off                                  = wbs_adr_i[13:2];
    cfg_off                                  = wbs_adr_i[14:2];
    st_off                                   = wbs_adr_i[13:2];
    cfg_word                                 = cfg_off[2:0];
    cfg_chan                                 = cfg_off[12:3];
    st_word                                  = st_off[1:0];
    st_chan                                  = st_off[11:2];
    cfg_eng                                  = '0;
    cfg_eng[cfg_word[2]?BusTxCfg : BusRxCfg] = 1'b1;
    dec                                      = '0;

    casez (wbs_adr_i[19:14])
      // 0x00000 - 0x000FF: global registers.
      6'b00_0000: begin
        dec.glob = (wbs_adr_i[13:8] == '0);
        dec.err  = !dec.glob;
      end
      // 0x10000 - 0x17FFF: maps, {active, hwy, slot}; the active copy is read-only.
      6'b00_010?: begin
        dec.buses[wbs_adr_i[14]?BusTxMap : BusRxMap] = 1'b1;
        dec.addr_eng = 16'(map_off[MapIdxW:0]);
        dec.err = ((32'(map_off) >> (MapIdxW + 1)) != '0) || !hwy_in_range(map_off[SlotW+:HwyW]) ||
            (wbs_we_i && map_off[MapIdxW]);
      end
      // 0x40000 - 0x47FFF: channel configuration, 8 words per channel. Pool words go to
      // the engine and the DMA (both keep a copy); reads come from the engine.
      6'b01_000?: begin
        if (!cfg_word[1]) begin
          dec.buses = wbs_we_i ? (cfg_eng | bus_mask_t'(1 << BusDma)) : cfg_eng;
        end else begin
          dec.buses[BusDma] = 1'b1;
        end
        dec.addr_eng = 16'({cfg_chan[ChanW-1:0], cfg_word[0]});
        dec.addr_dma = 16'({1'b0, cfg_word[2], cfg_chan, cfg_word[1:0]});
        dec.err = !chan_in_range(cfg_chan);
      end
      // 0x50000 - 0x53FFF: DMA status, read-only: RX_DSTAT, TX_DSTAT, TX_TAIL.
      6'b01_0100: begin
        dec.buses[BusDma] = 1'b1;
        case (st_word)
          2'd0: dec.addr_dma = 16'({2'b10, st_chan, 2'd0});
          2'd1: dec.addr_dma = 16'({2'b11, st_chan, 2'd0});
          default: dec.addr_dma = 16'({2'b11, st_chan, 2'd2});
        endcase
        dec.err = wbs_we_i || (st_word == 2'd3) || !chan_in_range(st_chan);
      end
      default: dec.err = 1'b1;
    endcase
    if (wbs_sel_i != 4'hF) begin
      dec.err = 1'b1;
    end
    if (dec.err) begin
      dec.glob  = 1'b0;
      dec.buses = '0;
    end
  end

  ////// Accept //////
  logic [RspPtrW:0] rq_count_q;
  bus_mask_t ir_mask_q;  // issue register: buses not yet granted
  logic dec_win, dec_cmd_wr, cmd_full, can_accept, accept;
  logic [31:0] glob_rdata;
  logic glob_err;

  assign dec_win = (dec.buses != '0);
  assign dec_cmd_wr = dec.glob && wbs_we_i && (wbs_adr_i[7:2] == RegCmdWord);
  // RAM-backed windows wait for the reset sweep; every access waits while a window
  // access is still to be granted, so writes take effect in bus order.
  // Nothing is accepted while the block is still in (synchronised) reset.
  logic run_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end
  assign can_accept = run_q && (rq_count_q != (RspPtrW + 1)'(RspDepth))
      && (ir_mask_q == '0) && !(dec_win && !init_done_i) && !(dec_cmd_wr && cmd_full);
  assign accept = wbs_cyc_i && wbs_stb_i && can_accept;
  assign wbs_stall_o = !can_accept;

  ////// Window issue register //////
  logic ir_we_q;
  logic [15:0] ir_addr_eng_q, ir_addr_dma_q;
  logic [31:0] ir_wdata_q;
  bus_mask_t bus_gnt, bus_rvalid, bus_err;
  logic [31:0] bus_rdata[NumBus];

  assign bus_gnt = {dma_bus.gnt, tx_cfg_bus.gnt, rx_cfg_bus.gnt, tx_map_bus.gnt, rx_map_bus.gnt};
  assign bus_rvalid = {
    dma_bus.rvalid, tx_cfg_bus.rvalid, rx_cfg_bus.rvalid, tx_map_bus.rvalid, rx_map_bus.rvalid
  };
  assign bus_err = {dma_bus.err, tx_cfg_bus.err, rx_cfg_bus.err, tx_map_bus.err, rx_map_bus.err};
  assign bus_rdata[BusRxMap] = rx_map_bus.rdata;
  assign bus_rdata[BusTxMap] = tx_map_bus.rdata;
  assign bus_rdata[BusRxCfg] = rx_cfg_bus.rdata;
  assign bus_rdata[BusTxCfg] = tx_cfg_bus.rdata;
  assign bus_rdata[BusDma] = dma_bus.rdata;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ir_mask_q <= '0;
    end else if (accept && dec_win) begin
      ir_mask_q <= dec.buses;
    end else begin
      ir_mask_q <= ir_mask_q & ~bus_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && dec_win) begin
      ir_we_q       <= wbs_we_i;
      ir_addr_eng_q <= dec.addr_eng;
      ir_addr_dma_q <= dec.addr_dma;
      ir_wdata_q    <= wbs_dat_i;
    end
  end

  assign rx_map_bus.req   = ir_mask_q[BusRxMap];
  assign rx_map_bus.we    = ir_we_q;
  assign rx_map_bus.addr  = ir_addr_eng_q;
  assign rx_map_bus.wdata = ir_wdata_q;
  assign tx_map_bus.req   = ir_mask_q[BusTxMap];
  assign tx_map_bus.we    = ir_we_q;
  assign tx_map_bus.addr  = ir_addr_eng_q;
  assign tx_map_bus.wdata = ir_wdata_q;
  assign rx_cfg_bus.req   = ir_mask_q[BusRxCfg];
  assign rx_cfg_bus.we    = ir_we_q;
  assign rx_cfg_bus.addr  = ir_addr_eng_q;
  assign rx_cfg_bus.wdata = ir_wdata_q;
  assign tx_cfg_bus.req   = ir_mask_q[BusTxCfg];
  assign tx_cfg_bus.we    = ir_we_q;
  assign tx_cfg_bus.addr  = ir_addr_eng_q;
  assign tx_cfg_bus.wdata = ir_wdata_q;
  assign dma_bus.req      = ir_mask_q[BusDma];
  assign dma_bus.we       = ir_we_q;
  assign dma_bus.addr     = ir_addr_dma_q;
  assign dma_bus.wdata    = ir_wdata_q;

  ////// Response queue //////
  // Every accepted access takes an entry in order; a window entry waits for the answers
  // of its buses (each bus answers in order, so an answer belongs to the oldest entry
  // still waiting for that bus). A local access with nothing queued goes straight to
  // the output flops: one cycle of latency.
  bus_mask_t rq_pend_q[RspDepth];
  logic rq_drop_q[RspDepth];  // CYC dropped: answer nobody
  logic rq_we_q[RspDepth];
  logic rq_err_q[RspDepth];
  logic [31:0] rq_data_q[RspDepth];
  logic [RspPtrW-1:0] rq_head_q, rq_tail_q;
  logic [RspPtrW-1:0] ans_idx[NumBus];
  logic [RspDepth-1:0] ans_err, ans_rd;
  logic [31:0] ans_data[RspDepth];
  logic rq_pop, rq_push, bypass, loc_err, head_drop;
  logic [31:0] loc_rdata;
  logic [ 1:0] map_wr_err;

  function automatic logic [RspPtrW-1:0] oldest(logic [RspDepth-1:0] waiting,
                                                logic [RspPtrW-1:0] head);
    logic [RspPtrW-1:0] idx, e;
    logic found;
    idx   = head;
    found = 1'b0;
    for (int k = 0; k < int'(RspDepth); k++) begin
      e = head + RspPtrW'(k);
      if (!found && waiting[e]) begin
        idx   = e;
        found = 1'b1;
      end
    end
    return idx;
  endfunction

  always_comb begin
    logic [RspDepth-1:0] waiting;
    for (int b = 0; b < int'(NumBus); b++) begin
      for (int e = 0; e < int'(RspDepth); e++) begin
        waiting[e] = rq_pend_q[e][b];
      end
      ans_idx[b] = oldest(waiting, rq_head_q);
    end
  end

  always_comb begin
    ans_err    = '0;
    ans_rd     = '0;
    map_wr_err = '0;
    for (int e = 0; e < int'(RspDepth); e++) begin
      ans_data[e] = '0;
    end
    for (int b = 0; b < int'(NumBus); b++) begin
      if (bus_rvalid[b]) begin
        ans_err[ans_idx[b]] = ans_err[ans_idx[b]] | bus_err[b];
        if (!rq_we_q[ans_idx[b]]) begin
          ans_rd[ans_idx[b]]   = 1'b1;  // a read goes to one bus only
          ans_data[ans_idx[b]] = bus_rdata[b];
        end
      end
    end
    // Shadow-map writes refused by the map (swap pending or copying).
    for (int b = BusRxMap; b <= BusTxMap; b++) begin
      if (bus_rvalid[b] && bus_err[b] && rq_we_q[ans_idx[b]]) begin
        map_wr_err = map_wr_err + 2'd1;
      end
    end
  end

  assign loc_err   = dec.err || (dec.glob && glob_err);
  assign loc_rdata = (dec.glob && !wbs_we_i && !glob_err) ? glob_rdata : '0;
  assign rq_pop    = (rq_count_q != '0) && (rq_pend_q[rq_head_q] == '0);
  assign bypass    = accept && !dec_win && (rq_count_q == '0);
  assign rq_push   = accept && !bypass;
  assign head_drop = rq_drop_q[rq_head_q] || !wbs_cyc_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rq_head_q  <= '0;
      rq_tail_q  <= '0;
      rq_count_q <= '0;
      for (int e = 0; e < int'(RspDepth); e++) begin
        rq_pend_q[e] <= '0;
        rq_drop_q[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < int'(RspDepth); e++) begin
        for (int b = 0; b < int'(NumBus); b++) begin
          if (bus_rvalid[b] && (ans_idx[b] == RspPtrW'(e))) begin
            rq_pend_q[e][b] <= 1'b0;
          end
        end
        if (!wbs_cyc_i) begin
          rq_drop_q[e] <= 1'b1;
        end
      end
      if (rq_push) begin
        rq_pend_q[rq_tail_q] <= dec.buses;
        rq_drop_q[rq_tail_q] <= 1'b0;
        rq_tail_q <= rq_tail_q + 1'b1;
      end
      if (rq_pop) begin
        rq_head_q <= rq_head_q + 1'b1;
      end
      rq_count_q <= rq_count_q + (RspPtrW + 1)'(rq_push) - (RspPtrW + 1)'(rq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < int'(RspDepth); e++) begin
      if (ans_err[e]) begin
        rq_err_q[e] <= 1'b1;
      end
      if (ans_rd[e]) begin
        rq_data_q[e] <= ans_data[e];
      end
    end
    if (rq_push) begin
      rq_we_q[rq_tail_q]   <= wbs_we_i;
      rq_err_q[rq_tail_q]  <= loc_err;
      rq_data_q[rq_tail_q] <= loc_rdata;
    end
  end

  ////// Output flops //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wbs_ack_o <= 1'b0;
      wbs_err_o <= 1'b0;
      wbs_dat_o <= '0;
    end else if (rq_pop) begin
      wbs_ack_o <= !rq_err_q[rq_head_q] && !head_drop;
      wbs_err_o <= rq_err_q[rq_head_q] && !head_drop;
      wbs_dat_o <= rq_err_q[rq_head_q] ? '0 : rq_data_q[rq_head_q];
    end else if (bypass) begin
      wbs_ack_o <= !loc_err;
      wbs_err_o <= loc_err;
      wbs_dat_o <= loc_rdata;
    end else begin
      wbs_ack_o <= 1'b0;
      wbs_err_o <= 1'b0;
      wbs_dat_o <= '0;
    end
  end

  ////// Global registers //////
  mdh_regs_glob u_glob (
    .clk_i,
    .rst_ni,
    .acc_i       (accept && dec.glob),
    .we_i        (wbs_we_i),
    .word_i      (wbs_adr_i[7:2]),
    .wdata_i     (wbs_dat_i),
    .rdata_o     (glob_rdata),
    .err_o       (glob_err),
    .cmd_full_o  (cmd_full),
    .map_wr_err_i(map_wr_err),
    .cmd         (cmd),
    .evq         (evq),
    .enable_o,
    .rx_swap_req_o,
    .tx_swap_req_o,
    .rx_map_busy_i,
    .tx_map_busy_i,
    .aligned_i,
    .clk_ok_i,
    .fp_err_i,
    .txf_ufl_i,
    .init_done_i,
    .bus_timeout_o
  );

  wire unused_adr = &{1'b0, wbs_adr_i[1:0]};  // byte lanes: SEL must be 4'hF
endmodule
