// DMA service pipeline (doc/architecture.rst, DMA engine): D1 reads the state and
// configuration RAMs and the peer mirror (a completion writes its state); D2
// registers; D3 computes the plan's terms and answers register accesses; D4 chooses
// the plan; D5 hands it to the master and the service table, which it holds.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_svc
  import mdh_pkg::*, mdh_cfg_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               sweep_i,         // RAMs being cleared after reset
  input  logic               [    ChanW-1:0] sweep_chan_i,
         mdh_dma_item_if.svc                 it,
         mdh_dma_tbl_if.svc                  tbl,
         mdh_wbm_if.dma_svc                  wbi,
         mdh_mirror_if.peer                  rx_wp_mirror,
         mdh_mirror_if.peer                  tx_rp_mirror,
         mdh_regbus_if.dev                   cfg,             // answer side
  input  logic               [TxCreditW-1:0] txb_credit_i,
  output logic                               txb_reserve_o,
  output logic               [    BeatW-1:0] txb_reserve_n_o
);
  localparam int unsigned RxStW = $bits(dma_rx_state_t);
  localparam int unsigned TxStW = $bits(dma_tx_state_t);
  localparam int unsigned CfgW = $bits(dma_cfg_t);

  dma_item_t s1_q;
  logic s1_svc, s1_sw, s1_status;

  assign s1_q = it.item;
  assign s1_svc = it.valid && (s1_q.kind == ItSvc);
  assign s1_sw = it.valid && (s1_q.kind == ItSw);
  assign s1_status = s1_q.sw_addr[13];

  ////// D1: mirrors, state and configuration RAMs //////
  // The peer's mirror is read for a new service.
  assign rx_wp_mirror.rd_en = s1_svc && !s1_q.dir;
  assign rx_wp_mirror.rd_chan = s1_q.chan;
  assign tx_rp_mirror.rd_en = s1_svc && s1_q.dir;
  assign tx_rp_mirror.rd_chan = s1_q.chan;

  logic rx_st_req, rx_st_we, tx_st_req, tx_st_we;
  logic [ChanW-1:0] ram_addr;
  logic [RxStW-1:0] rx_st_wdata, rx_st_rdata;
  logic [TxStW-1:0] tx_st_wdata, tx_st_rdata;
  logic rx_cfg_req, tx_cfg_req, cfg_we;
  dma_cfg_t cfg_wdata, cfg_wmask, rx_cfg_rdata, tx_cfg_rdata;
  logic st_access;

  assign ram_addr = sweep_i ? sweep_chan_i : s1_q.chan;
  // Completions write, services and status reads read, a reset rewrites.
  assign st_access = it.st_we || s1_svc || (s1_sw && !s1_q.sw_we);
  assign rx_st_req = sweep_i || (st_access && !s1_q.dir);
  assign tx_st_req = sweep_i || (st_access && s1_q.dir);
  assign rx_st_we = sweep_i || it.st_we;
  assign tx_st_we = rx_st_we;
  assign rx_st_wdata = sweep_i ? '0 : it.rx_st_new;
  assign tx_st_wdata = sweep_i ? '0 : it.tx_st_new;

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(RxStW)
  ) u_rx_state (
    .clk_i,
    .req_i  (rx_st_req),
    .we_i   (rx_st_we),
    .addr_i (ram_addr),
    .wdata_i(rx_st_wdata),
    .wmask_i({RxStW{1'b1}}),
    .rdata_o(rx_st_rdata)
  );

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(TxStW)
  ) u_tx_state (
    .clk_i,
    .req_i  (tx_st_req),
    .we_i   (tx_st_we),
    .addr_i (ram_addr),
    .wdata_i(tx_st_wdata),
    .wmask_i({TxStW{1'b1}}),
    .rdata_o(tx_st_rdata)
  );

  // Software writes one register's fields of the entry (bit-mask write).
  always_comb begin
    cfg_wdata = '0;
    cfg_wmask = '0;
    if (!sweep_i) begin
      case (s1_q.sw_addr[1:0])
        2'd0: begin
          cfg_wdata.frame_ev = s1_q.sw_wdata[1];
          cfg_wmask.frame_ev = 1'b1;
        end
        2'd1: begin
          cfg_wdata.pool_base  = s1_q.sw_wdata[UnitW-1:0];
          cfg_wdata.pool_units = s1_q.sw_wdata[10+:UnitW+1];
          cfg_wdata.thresh     = s1_q.sw_wdata[26:22];
          cfg_wmask.pool_base  = '1;
          cfg_wmask.pool_units = '1;
          cfg_wmask.thresh     = '1;
        end
        2'd2: begin
          cfg_wdata.ring_base = s1_q.sw_wdata[31:3];
          cfg_wmask.ring_base = '1;
        end
        default: begin
          cfg_wdata.ring_log2 = s1_q.sw_wdata[3:0];
          cfg_wmask.ring_log2 = '1;
        end
      endcase
    end else begin
      cfg_wmask = '1;
    end
  end

  assign cfg_we = sweep_i || (s1_sw && s1_q.sw_we && !s1_status);
  assign rx_cfg_req = sweep_i || ((s1_svc || s1_sw) && !s1_q.dir);
  assign tx_cfg_req = sweep_i || ((s1_svc || s1_sw) && s1_q.dir);

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(CfgW)
  ) u_rx_cfg (
    .clk_i,
    .req_i  (rx_cfg_req),
    .we_i   (cfg_we),
    .addr_i (ram_addr),
    .wdata_i(cfg_wdata),
    .wmask_i(cfg_wmask),
    .rdata_o(rx_cfg_rdata)
  );

  mdh_ram_1p #(
    .Depth(NumChannels),
    .Width(CfgW)
  ) u_tx_cfg (
    .clk_i,
    .req_i  (tx_cfg_req),
    .we_i   (cfg_we),
    .addr_i (ram_addr),
    .wdata_i(cfg_wdata),
    .wmask_i(cfg_wmask),
    .rdata_o(tx_cfg_rdata)
  );

  ////// D2: register the RAM outputs //////
  logic s2_valid_q, s2_halt_q, s2_kick_q, s2_abort_q, s2_err_q, s2_berr_q;
  dma_item_t s2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (s1_svc && !it.drop) || s1_sw;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q       <= s1_q;
    s2_halt_q  <= it.halt;
    s2_kick_q  <= it.kick;
    s2_abort_q <= it.abort_pend;
    s2_err_q   <= it.err;
    s2_berr_q  <= it.berr;
  end

  logic s3_valid_q, s3_halt_q, s3_kick_q, s3_abort_q, s3_err_q, s3_berr_q;
  // D3 uses the item's channel, table index and address only.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_item_t s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DmaStateW-1:0] s3_state_q;
  dma_cfg_t s3_cfg_q;
  logic [DmaMirW-1:0] s3_mir_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q       <= s2_q;
    s3_halt_q  <= s2_halt_q;
    s3_kick_q  <= s2_kick_q;
    s3_abort_q <= s2_abort_q;
    s3_err_q   <= s2_err_q;
    s3_berr_q  <= s2_berr_q;
    s3_state_q <= s2_q.dir ? DmaStateW'(tx_st_rdata) : DmaStateW'(rx_st_rdata);
    s3_cfg_q   <= s2_q.dir ? tx_cfg_rdata : rx_cfg_rdata;
    s3_mir_q   <= s2_q.dir ? DmaMirW'(tx_rp_mirror.rd_data) : DmaMirW'(rx_wp_mirror.rd_data);
  end

  ////// D3: plan terms; register answers //////
  dma_rx_terms_t rx_terms;
  dma_tx_terms_t tx_terms;
  dma_rx_state_t s3_rx_st;
  dma_tx_state_t s3_tx_st;
  logic s3_svc;

  assign s3_svc   = s3_valid_q && (s3_q.kind == ItSvc);
  assign s3_rx_st = dma_rx_state_t'(s3_state_q[RxStW-1:0]);
  assign s3_tx_st = dma_tx_state_t'(s3_state_q[TxStW-1:0]);

  mdh_dma_rx_calc u_rx_calc (
    .st_i   (s3_rx_st),
    .cfg_i  (s3_cfg_q),
    .wp_i   (rx_wp_mirror_t'(s3_mir_q[$bits(rx_wp_mirror_t)-1:0])),
    .kick_i (s3_kick_q),
    .terms_o(rx_terms)
  );

  mdh_dma_tx_calc u_tx_calc (
    .st_i   (s3_tx_st),
    .cfg_i  (s3_cfg_q),
    .rp_i   (tx_rp_mirror_t'(s3_mir_q[$bits(tx_rp_mirror_t)-1:0])),
    .halt_i (s3_halt_q),
    .kick_i (s3_kick_q),
    .abort_i(s3_abort_q),
    .terms_o(tx_terms)
  );

  // Register window: configuration words, or DMA status (RX_DSTAT, TX_DSTAT, TX_TAIL).
  logic [RingIdxW-1:0] s3_mask;
  logic [31:0] sw_rdata;

  assign s3_mask = RingIdxW'((1 << s3_cfg_q.ring_log2) - 1);

  always_comb begin
    sw_rdata = '0;
    if (!s3_q.sw_we) begin
      if (!s3_q.sw_addr[13]) begin
        case (s3_q.sw_addr[1:0])
          2'd0: sw_rdata[1] = s3_cfg_q.frame_ev;
          2'd1: begin
            sw_rdata[9:0]   = 10'(s3_cfg_q.pool_base);
            sw_rdata[20:10] = 11'(s3_cfg_q.pool_units);
            sw_rdata[26:22] = s3_cfg_q.thresh;
          end
          2'd2: sw_rdata[31:3] = s3_cfg_q.ring_base;
          default: sw_rdata[3:0] = s3_cfg_q.ring_log2;
        endcase
      end else if (s3_q.sw_addr[1:0] == 2'd0) begin
        sw_rdata[11:0] = s3_q.dir ? (s3_tx_st.fetched & s3_mask) : s3_rx_st.head;
        sw_rdata[16]   = s3_q.dir ? s3_tx_st.parked : s3_rx_st.parked;
        // The bus-error flag, not the error bit that a quiesce also sets.
        sw_rdata[17]   = s3_berr_q;
      end else if (s3_q.dir && (s3_q.sw_addr[1:0] == 2'd2)) begin
        sw_rdata[11:0] = s3_tx_st.returned & s3_mask;
      end
    end
  end

  assign cfg.rvalid = s3_valid_q && (s3_q.kind == ItSw);
  assign cfg.rdata = sw_rdata;
  assign cfg.err = 1'b0;

  ////// D4: choose the plan and its work entry; take response buffer places //////
  logic s4_valid_q, s4_dir_q, s4_halt_q, s4_err_q;
  logic [ChanW-1:0] s4_chan_q;
  logic [SvcIdxW-1:0] s4_svc_q;
  logic [DmaTermsW-1:0] s4_terms_q;
  dma_plan_t rx_plan, tx_plan, s4_plan;
  wk_entry_t rx_wk, tx_wk, s4_wk;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_svc;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_dir_q   <= s3_q.dir;
    s4_chan_q  <= s3_q.chan;
    s4_svc_q   <= s3_q.svc;
    s4_halt_q  <= s3_halt_q;
    s4_err_q   <= s3_err_q;
    s4_terms_q <= s3_q.dir ? DmaTermsW'(tx_terms) : DmaTermsW'(rx_terms);
  end

  mdh_dma_rx_plan u_rx_plan (
    .terms_i(dma_rx_terms_t'(s4_terms_q[$bits(dma_rx_terms_t)-1:0])),
    .halt_i (s4_halt_q),
    .chan_i (s4_chan_q),
    .svc_i  (s4_svc_q),
    .plan_o (rx_plan),
    .wk_o   (rx_wk)
  );

  mdh_dma_tx_plan u_tx_plan (
    .terms_i (dma_tx_terms_t'(s4_terms_q[$bits(dma_tx_terms_t)-1:0])),
    .halt_i  (s4_halt_q),
    .credit_i(txb_credit_i),
    .chan_i  (s4_chan_q),
    .svc_i   (s4_svc_q),
    .plan_o  (tx_plan),
    .wk_o    (tx_wk)
  );

  // A channel in error (served only to check a pending step) moves nothing.
  assign s4_plan = s4_err_q ? '0 : (s4_dir_q ? tx_plan : rx_plan);
  assign s4_wk = s4_dir_q ? tx_wk : rx_wk;
  // Response buffer places are taken when the read is planned, in the credit's cycle.
  assign txb_reserve_o = s4_valid_q && s4_dir_q && !s4_err_q && (tx_plan.kind == PlData);
  assign txb_reserve_n_o = tx_plan.n + BeatW'(tx_plan.hdr);

  ////// D5: into the master and the service table //////
  logic s5_valid_q, s5_txn;
  logic [SvcIdxW-1:0] s5_svc_q;
  dma_plan_t s5_plan_q;
  wk_entry_t s5_wk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_svc_q  <= s4_svc_q;
    s5_plan_q <= s4_plan;
    s5_wk_q   <= s4_wk;
  end

  assign s5_txn = (s5_plan_q.kind == PlFetch) || (s5_plan_q.kind == PlData) ||
      (s5_plan_q.kind == PlWb);
  assign wbi.wk_valid = s5_valid_q && s5_txn;
  assign wbi.wk = s5_wk_q;

  ////// Service table //////
  logic [SvcEntries-1:0] tb_valid_q, tb_done_q;
  logic tb_dir_q[SvcEntries];
  logic [ChanW-1:0] tb_chan_q[SvcEntries];
  dma_svc_ent_t tb_q[SvcEntries];

  assign tbl.valid = tb_valid_q;
  assign tbl.done  = tb_done_q;
  assign tbl.dir   = tb_dir_q;
  assign tbl.chan  = tb_chan_q;
  assign tbl.ent   = tb_q[tbl.pick_idx];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tb_valid_q <= '0;
      tb_done_q  <= '0;
    end else begin
      if (tbl.alloc) begin
        tb_valid_q[tbl.alloc_idx] <= 1'b1;
      end
      if (tbl.pick) begin
        tb_done_q[tbl.pick_idx] <= 1'b0;
      end
      if (tbl.retire) begin
        tb_valid_q[tbl.retire_idx] <= 1'b0;
      end
      // A service without a transaction completes at once.
      if (s5_valid_q && !s5_txn) begin
        tb_done_q[s5_svc_q] <= 1'b1;
      end
      if (wbi.done_valid) begin
        tb_done_q[wbi.done.svc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl.alloc) begin
      tb_dir_q[tbl.alloc_idx]  <= tbl.alloc_dir;
      tb_chan_q[tbl.alloc_idx] <= tbl.alloc_chan;
    end
    // The service's state, configuration and mirror at D3 (a register access has no
    // entry), its plan at D5.
    if (s3_svc) begin
      tb_q[s3_q.svc].state <= s3_state_q;
      tb_q[s3_q.svc].cfg   <= s3_cfg_q;
      tb_q[s3_q.svc].mir   <= s3_mir_q;
    end
    if (s5_valid_q) begin
      tb_q[s5_svc_q].plan <= s5_plan_q;
      tb_q[s5_svc_q].res  <= '0;
      tb_q[s5_svc_q].wtag <= wbi.wk_tag;
    end
    if (wbi.done_valid) begin
      tb_q[wbi.done.svc].res <= wbi.done;
    end
    if (wbi.desc_valid) begin
      if (wbi.desc_idx) begin
        tb_q[wbi.desc_svc].desc1 <= wbi.desc_data;
      end else begin
        tb_q[wbi.desc_svc].desc0 <= wbi.desc_data;
      end
    end
  end
endmodule
