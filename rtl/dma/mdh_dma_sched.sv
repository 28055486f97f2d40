// DMA scheduler (doc/architecture.rst, DMA engine), D0: takes a continuation, a
// completion, then error reports, commands, register accesses and the request FIFOs
// (round robin); holds the D1 item and the registers D0 takes first.
module mdh_dma_sched
  import mdh_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       sweep_i,     // RAMs being cleared after reset
        mdh_svc_if.dma              rx_svc,      // pop side
        mdh_svc_if.dma              tx_svc,
        mdh_regbus_if.dev           cfg,         // request side
        mdh_stream_if.snk           cmd,
        mdh_wbm_if.dma_sched        wbi,
        mdh_dma_item_if.sched       it,
        mdh_dma_tbl_if.sched        tbl,
  input logic                 [1:0] ctl_cnt_i,
  input logic                 [1:0] ev_cnt_i,
  input logic                 [2:0] cd_cnt_i,
  input logic                       txb_empty_i
);
  logic s1_valid_q;
  dma_item_t s1_q;
  dma_svc_ent_t s1_ent_q;

  ////// Continuation, quiesce and abort registers //////
  // Continuation: a receive channel served again at once after a pass that the buffer's
  // room or the region's wrap cut short with words left (doc/architecture.rst, Scheduling).
  logic cont_valid_q;
  logic [ChanW-1:0] cont_chan_q;
  logic q_active_q, q_dir_q, poke_valid_q, poke_dir_q;
  logic [ChanW-1:0] q_chan_q, poke_chan_q;
  logic q_match_tb, q_ready;

  assign wbi.q_dir  = q_dir_q;
  assign wbi.q_chan = q_chan_q;

  always_comb begin
    q_match_tb = 1'b0;
    for (int i = 0; i < SvcEntries; i++) begin
      if (tbl.valid[i] && (tbl.dir[i] == q_dir_q) && (tbl.chan[i] == q_chan_q)) begin
        q_match_tb = 1'b1;
      end
    end
  end

  // Quiet: no service in flight, nothing queued in the master, no transmit word
  // waiting for the pool.
  assign q_ready = q_active_q && !q_match_tb && !wbi.q_busy && (!q_dir_q || txb_empty_i) &&
      !(cont_valid_q && !q_dir_q && (cont_chan_q == q_chan_q));

  ////// D0: choose one item per cycle //////
  logic out_ok, cpl_any, free_any, pop_any, pop_dir, rr_q, sel_cont;
  logic [SvcIdxW-1:0] cpl_idx, free_idx;
  logic sel_cpl, sel_ferr, sel_qdone, sel_poke, sel_cmd, sel_sw, sel_pop, sel_any;
  dma_item_t d0_item;
  dma_cmd_t  cmd_data;

  assign cmd_data = cmd.data;

  // Every item but a register access may push one op, one event, one step answer
  // and one fenced write in S1: keep a place for it and for the item now in S1. A
  // command may push two answers (a replaced pending step's, then its own).
  logic [2:0] s1_cd;
  logic cmd_cd_ok;

  assign s1_cd = !s1_valid_q ? 3'd0 : (s1_q.kind == ItCmd) ? 3'd2 : 3'd1;
  assign out_ok = ({1'b0, ctl_cnt_i} + 3'(s1_valid_q) < 3'd2) &&
      ({1'b0, ev_cnt_i} + 3'(s1_valid_q) < 3'd2) && ({1'b0, cd_cnt_i} + {1'b0, s1_cd} < 4'd4) &&
      (wbi.fen_free >= 4'd2);
  assign cmd_cd_ok = ({1'b0, cd_cnt_i} + {1'b0, s1_cd} + 4'd2) <= 4'd4;

  always_comb begin
    cpl_any  = 1'b0;
    cpl_idx  = '0;
    free_any = 1'b0;
    free_idx = '0;
    for (int i = SvcEntries - 1; i >= 0; i--) begin
      if (tbl.done[i]) begin
        cpl_any = 1'b1;
        cpl_idx = SvcIdxW'(i);
      end
      if (!tbl.valid[i]) begin
        free_any = 1'b1;
        free_idx = SvcIdxW'(i);
      end
    end
  end

  assign pop_any = rx_svc.pop_valid || tx_svc.pop_valid;
  assign pop_dir = (rx_svc.pop_valid && tx_svc.pop_valid) ? rr_q : tx_svc.pop_valid;

  always_comb begin
    sel_cpl   = 1'b0;
    sel_ferr  = 1'b0;
    sel_qdone = 1'b0;
    sel_poke  = 1'b0;
    sel_cmd   = 1'b0;
    sel_sw    = 1'b0;
    sel_pop   = 1'b0;
    sel_cont  = 1'b0;
    // A register access pushes nothing, so it never waits for the master port.
    if (!sweep_i) begin
      if (out_ok && cont_valid_q && free_any) begin
        sel_cont = 1'b1;
      end else if (out_ok && cpl_any) begin
        sel_cpl = 1'b1;
      end else if (out_ok && wbi.ferr_valid) begin
        sel_ferr = 1'b1;
      end else if (out_ok && q_ready) begin
        sel_qdone = 1'b1;
      end else if (out_ok && poke_valid_q) begin
        sel_poke = 1'b1;
      end else if (out_ok && cmd_cd_ok && cmd.valid &&
                   !(q_active_q && (cmd_data.op == DmaQuiesce)) &&
                   !(s1_valid_q && (s1_q.kind == ItCmd))) begin
        sel_cmd = 1'b1;
      end else if (cfg.req) begin
        sel_sw = 1'b1;
      end else if (out_ok && pop_any && free_any) begin
        sel_pop = 1'b1;
      end
    end
  end

  assign sel_any = sel_cont || sel_cpl || sel_ferr || sel_qdone || sel_poke || sel_cmd || sel_sw ||
      sel_pop;
  assign wbi.ferr_ready = sel_ferr;
  assign cmd.ready = sel_cmd;
  assign cfg.gnt = sel_sw;
  assign rx_svc.pop_ready = sel_pop && !pop_dir;
  assign tx_svc.pop_ready = sel_pop && pop_dir;

  always_comb begin
    d0_item          = '0;
    d0_item.op       = DmaStart;
    d0_item.sw_we    = cfg.we;
    d0_item.sw_addr  = cfg.addr;
    d0_item.sw_wdata = cfg.wdata;
    if (sel_cont) begin
      d0_item.kind = ItSvc;
      d0_item.dir  = 1'b0;
      d0_item.chan = cont_chan_q;
      d0_item.svc  = free_idx;
    end else if (sel_cpl) begin
      d0_item.kind = ItCpl;
      d0_item.dir  = tbl.dir[cpl_idx];
      d0_item.chan = tbl.chan[cpl_idx];
      d0_item.svc  = cpl_idx;
    end else if (sel_ferr) begin
      d0_item.kind = ItFerr;
      d0_item.dir  = wbi.ferr_dir;
      d0_item.chan = wbi.ferr_chan;
    end else if (sel_qdone) begin
      d0_item.kind = ItQdone;
      d0_item.dir  = q_dir_q;
      d0_item.chan = q_chan_q;
      d0_item.op   = DmaQuiesce;
    end else if (sel_poke) begin
      d0_item.kind = ItPoke;
      d0_item.dir  = poke_dir_q;
      d0_item.chan = poke_chan_q;
    end else if (sel_cmd) begin
      d0_item.kind = ItCmd;
      d0_item.dir  = cmd_data.dir;
      d0_item.chan = cmd_data.chan;
      d0_item.op   = cmd_data.op;
    end else if (sel_sw) begin
      d0_item.kind = ItSw;
      d0_item.dir  = cfg.addr[12];
      d0_item.chan = cfg.addr[2+:ChanW];
    end else begin
      d0_item.kind = ItSvc;
      d0_item.dir  = pop_dir;
      d0_item.chan = pop_dir ? tx_svc.pop_chan : rx_svc.pop_chan;
      d0_item.svc  = free_idx;
      d0_item.drop = pop_dir ? tx_svc.pop_drop : rx_svc.pop_drop;
    end
  end

  // Service table: a new service takes the free entry; a completion reads its entry.
  assign tbl.alloc      = sel_pop || sel_cont;
  assign tbl.alloc_idx  = free_idx;
  assign tbl.alloc_dir  = d0_item.dir;
  assign tbl.alloc_chan = d0_item.chan;
  assign tbl.pick       = sel_cpl;
  assign tbl.pick_idx   = cpl_idx;

  ////// D1 item //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      rr_q       <= 1'b0;
    end else begin
      s1_valid_q <= sel_any;
      if (sel_pop) begin
        rr_q <= !pop_dir;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_any) begin
      s1_q <= d0_item;
    end
    if (sel_cpl) begin
      s1_ent_q <= tbl.ent;
    end
  end

  assign it.valid = s1_valid_q;
  assign it.item = s1_q;
  assign it.ent = s1_ent_q;
  // One continuation waits at a time; while one waits, the next such pass is re-queued.
  assign it.cont_free = !cont_valid_q || sel_cont;

  ////// Registers set in D1 //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cont_valid_q <= 1'b0;
    end else if (it.cont_set) begin
      cont_valid_q <= 1'b1;
    end else if (sel_cont) begin
      cont_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (it.cont_set) begin
      cont_chan_q <= s1_q.chan;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_active_q   <= 1'b0;
      poke_valid_q <= 1'b0;
    end else begin
      if (it.q_set) begin
        q_active_q <= 1'b1;
      end else if (sel_qdone) begin
        q_active_q <= 1'b0;
      end
      if (it.poke_set) begin
        poke_valid_q <= 1'b1;
      end else if (sel_poke) begin
        poke_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (it.q_set) begin
      q_dir_q  <= s1_q.dir;
      q_chan_q <= s1_q.chan;
    end
    if (it.poke_chan_set) begin
      poke_dir_q  <= s1_q.dir;
      poke_chan_q <= s1_q.chan;
    end
  end
endmodule
