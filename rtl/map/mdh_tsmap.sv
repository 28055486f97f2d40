// Timeslot map of one direction: one single-port RAM with a shadow and an active
// copy per highway, swapped at frame start, then re-copied in the engine's free cycles.
module mdh_tsmap
  import mdh_pkg::*;
#(
  parameter logic Dir = 1'b0  // 0 receive, 1 transmit (events only)
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
         mdh_map_if.map                                   eng,
         mdh_regbus_if.dev                                sw,
  input  logic             [mdh_cfg_pkg::NumHighways-1:0] swap_req_i,
  output logic             [mdh_cfg_pkg::NumHighways-1:0] busy_o,
         mdh_stream_if.src                                ev,
  output logic                                            ev_lost_o,   // a MAP_SWAPPED dropped
  output logic                                            init_done_o
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam int unsigned S = mdh_cfg_pkg::NumSlots;
  localparam int unsigned Entries = 2 * H * S;
  localparam int unsigned EntryW = $bits(map_entry_t);
  localparam int unsigned SelBit = HwyW + SlotW;  // word-address bit of the active half
  localparam int unsigned BufDepth = 4;  // copy reads in flight or buffered
  localparam int unsigned BufW = $clog2(BufDepth);

  typedef struct packed {
    logic             bank;
    logic [HwyW-1:0]  hwy;
    logic [SlotW-1:0] slot;
  } map_addr_t;

  logic [H-1:0] active_bank_q, swap_pend_q, copy_todo_q, copy_busy;

  ////// Reset sweep //////
  logic sweep_q;  // clearing the RAM, one entry per cycle
  logic [MapAddrW-1:0] sweep_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + MapAddrW'(1);
      if (sweep_addr_q == MapAddrW'(Entries - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_q;

  ////// Engine request and swap //////
  logic eng_go, flip;
  map_addr_t eng_addr;

  assign eng_go = eng.req_valid && !sweep_q;
  // A pending swap flips the bank before this read; it waits while the previous
  // copy of the highway still runs.
  assign flip = eng.req_valid && eng.req_frame_start && swap_pend_q[eng.req_hwy]
      && !copy_busy[eng.req_hwy];
  assign eng_addr = '{
          bank: active_bank_q[eng.req_hwy] ^ flip,
          hwy: eng.req_hwy,
          slot: eng.req_slot
      };

  ////// Software access: {active_sel, hwy, slot} //////
  logic sw_go, sw_active, sw_range_err, sw_refuse, sw_ram;
  logic [HwyW-1:0] sw_hwy;
  logic [SlotW-1:0] sw_slot;
  map_addr_t sw_addr;
  map_entry_t sw_entry;

  assign sw.gnt       = !sweep_q && !eng.req_valid;
  assign sw_go        = sw.req && sw.gnt;
  assign sw_active    = sw.addr[SelBit];
  assign sw_hwy       = sw.addr[SelBit-1:SlotW];
  assign sw_slot      = sw.addr[SlotW-1:0];
  assign sw_range_err = (sw.addr[15:SelBit+1] != '0);
  assign sw_refuse    = sw_range_err || (sw.we && (sw_active || busy_o[sw_hwy]));
  assign sw_ram       = sw_go && !sw_refuse;
  assign sw_addr      = '{bank: active_bank_q[sw_hwy] ^ !sw_active, hwy: sw_hwy, slot: sw_slot};
  assign sw_entry     = '{en: sw.wdata[31], mask: sw.wdata[23:16], chan: sw.wdata[ChanW-1:0]};
  /* verilator lint_off UNUSEDSIGNAL */
  logic sw_wdata_unused;  // reserved bits of the map-entry layout
  assign sw_wdata_unused = ^{sw.wdata[30:24], sw.wdata[15:ChanW]};
  /* verilator lint_on UNUSEDSIGNAL */

  ////// Copy engine: new active entries into the shadow, one highway at a time //////
  logic copy_q;
  logic [HwyW-1:0] copy_hwy_q, next_hwy;
  logic next_valid;
  logic [SlotW:0] rd_slot_q, wr_slot_q;  // next slot to read / to write back
  map_entry_t [BufDepth-1:0] buf_q;
  logic [BufW-1:0] buf_rd_q, buf_wr_q;
  logic [BufW:0] buf_cnt_q;
  logic s1_sw_q, s1_copy_q, s1_eng_q, s2_sw_q, s2_copy_q, s2_eng_q;
  logic copy_free, copy_wr, copy_rd, copy_done;
  map_addr_t copy_rd_addr, copy_wr_addr;

  always_comb begin
    next_valid = 1'b0;
    next_hwy   = '0;
    for (int i = H - 1; i >= 0; i--) begin
      if (copy_todo_q[i]) begin
        next_valid = 1'b1;
        next_hwy   = HwyW'(i);
      end
    end
  end

  for (genvar h = 0; h < H; h++) begin : gen_busy
    assign copy_busy[h] = copy_todo_q[h] || (copy_q && copy_hwy_q == HwyW'(h));
  end
  assign busy_o = swap_pend_q | copy_busy;

  // Copy cycles are the ones neither the engine nor software takes.
  assign copy_free = !sweep_q && !eng.req_valid && !sw_ram && copy_q;
  assign copy_wr = copy_free && (buf_cnt_q != '0);
  assign copy_rd = copy_free && !copy_wr && !rd_slot_q[SlotW]
      && ((buf_cnt_q + (BufW + 1)'(s1_copy_q) + (BufW + 1)'(s2_copy_q)) < (BufW + 1)'(BufDepth));
  assign copy_done = copy_wr && (wr_slot_q == (SlotW + 1)'(S - 1));
  assign copy_rd_addr = '{
          bank: active_bank_q[copy_hwy_q],
          hwy: copy_hwy_q,
          slot: rd_slot_q[SlotW-1:0]
      };
  assign copy_wr_addr = '{
          bank: !active_bank_q[copy_hwy_q],
          hwy: copy_hwy_q,
          slot: wr_slot_q[SlotW-1:0]
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_q     <= 1'b0;
      copy_hwy_q <= '0;
      rd_slot_q  <= '0;
      wr_slot_q  <= '0;
      buf_rd_q   <= '0;
      buf_wr_q   <= '0;
      buf_cnt_q  <= '0;
    end else begin
      if (!copy_q && next_valid) begin
        copy_q     <= 1'b1;
        copy_hwy_q <= next_hwy;
        rd_slot_q  <= '0;
        wr_slot_q  <= '0;
      end else if (copy_done) begin
        copy_q <= 1'b0;
      end
      if (copy_rd) begin
        rd_slot_q <= rd_slot_q + (SlotW + 1)'(1);
      end
      if (copy_wr) begin
        wr_slot_q <= wr_slot_q + (SlotW + 1)'(1);
        buf_rd_q  <= buf_rd_q + BufW'(1);
      end
      if (s2_copy_q) begin
        buf_wr_q <= buf_wr_q + BufW'(1);
      end
      buf_cnt_q <= buf_cnt_q + (BufW + 1)'(s2_copy_q) - (BufW + 1)'(copy_wr);
    end
  end

  ////// Swap flags //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_bank_q <= '0;
      swap_pend_q   <= '0;
      copy_todo_q   <= '0;
    end else begin
      for (int h = 0; h < H; h++) begin
        if (flip && eng.req_hwy == HwyW'(h)) begin
          active_bank_q[h] <= !active_bank_q[h];
          swap_pend_q[h]   <= swap_req_i[h];  // a request in the flip cycle is for the next frame
          copy_todo_q[h]   <= 1'b1;
        end else begin
          swap_pend_q[h] <= swap_pend_q[h] || swap_req_i[h];
          if (!copy_q && next_valid && next_hwy == HwyW'(h)) begin
            copy_todo_q[h] <= 1'b0;
          end
        end
      end
    end
  end

  ////// RAM port: engine, then software, then copy; the sweep owns it after reset //////
  logic ram_req_q, ram_we_q;
  logic [MapAddrW-1:0] ram_addr_q;
  map_entry_t ram_wdata_q, ram_rdata;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      ram_req_q <= sweep_q || eng_go || sw_ram || copy_wr || copy_rd;
      ram_we_q  <= sweep_q || (!eng_go && ((sw_ram && sw.we) || (!sw_ram && copy_wr)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_q) begin
      ram_addr_q  <= sweep_addr_q;
      ram_wdata_q <= '0;
    end else if (eng_go) begin
      ram_addr_q <= eng_addr;
    end else if (sw_ram) begin
      ram_addr_q  <= sw_addr;
      ram_wdata_q <= sw_entry;
    end else if (copy_wr) begin
      ram_addr_q  <= copy_wr_addr;
      ram_wdata_q <= buf_q[buf_rd_q];
    end else if (copy_rd) begin
      ram_addr_q <= copy_rd_addr;
    end
  end

  mdh_ram_1p #(
    .Depth(Entries),
    .Width(EntryW)
  ) u_ram (
    .clk_i,
    .req_i  (ram_req_q),
    .we_i   (ram_we_q),
    .addr_i (ram_addr_q),
    .wdata_i(ram_wdata_q),
    .wmask_i('1),
    .rdata_o(ram_rdata)
  );

  ////// Read pipeline: request, RAM, data //////
  logic s1_sw_err_q, s1_sw_we_q, s2_sw_err_q, s2_sw_we_q;
  logic sw_rvalid_q, sw_err_q;
  logic [31:0] sw_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_eng_q    <= 1'b0;
      s1_sw_q     <= 1'b0;
      s1_copy_q   <= 1'b0;
      s2_eng_q    <= 1'b0;
      s2_sw_q     <= 1'b0;
      s2_copy_q   <= 1'b0;
      sw_rvalid_q <= 1'b0;
    end else begin
      s1_eng_q    <= eng_go;
      s1_sw_q     <= sw_go;
      s1_copy_q   <= copy_rd;
      s2_eng_q    <= s1_eng_q;
      s2_sw_q     <= s1_sw_q;
      s2_copy_q   <= s1_copy_q;
      sw_rvalid_q <= s2_sw_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sw_go) begin
      s1_sw_err_q <= sw_refuse;
      s1_sw_we_q  <= sw.we;
    end
    if (s1_sw_q) begin
      s2_sw_err_q <= s1_sw_err_q;
      s2_sw_we_q  <= s1_sw_we_q;
    end
    if (s2_sw_q) begin
      sw_err_q   <= s2_sw_err_q;
      sw_rdata_q <= '0;
      if (!s2_sw_err_q && !s2_sw_we_q) begin
        sw_rdata_q <= {ram_rdata.en, 7'b0, ram_rdata.mask, 16'(ram_rdata.chan)};
      end
    end
    if (s2_copy_q) begin
      buf_q[buf_wr_q] <= ram_rdata;
    end
  end

  assign sw.rvalid = sw_rvalid_q;
  assign sw.rdata  = sw_rdata_q;
  assign sw.err    = sw_err_q;

  // Entries read before the sweep ended come back disabled.
  assign eng.rsp_entry = s2_eng_q ? ram_rdata : '0;

  ////// MAP_SWAPPED events //////
  logic [H-1:0] ev_pend_q, ev_take, ev_new;
  logic [HwyW-1:0] ev_hwy;
  logic ev_sel_valid, ev_load, ev_valid_q;
  event_t ev_q;

  always_comb begin
    ev_new = '0;
    ev_new[copy_hwy_q] = copy_done;
    ev_sel_valid = 1'b0;
    ev_hwy = '0;
    for (int i = H - 1; i >= 0; i--) begin
      if (ev_pend_q[i]) begin
        ev_sel_valid = 1'b1;
        ev_hwy       = HwyW'(i);
      end
    end
  end

  assign ev_load = ev_sel_valid && (!ev_valid_q || ev.ready);
  always_comb begin
    ev_take = '0;
    ev_take[ev_hwy] = ev_load;
  end
  // A swap done while its highway's event is still pending: dropped and counted in EQ_LOST.
  assign ev_lost_o = |(ev_new & ev_pend_q & ~ev_take);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_pend_q  <= '0;
      ev_valid_q <= 1'b0;
    end else begin
      ev_pend_q <= (ev_pend_q & ~ev_take) | ev_new;
      if (ev_load) begin
        ev_valid_q <= 1'b1;
      end else if (ev.ready) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_load) begin
      ev_q <= '{
          ev_type: EvMapSwapped,
          dir: Dir,
          chan: RegChanW'(ev_hwy),
          info: '0,
          fenced: 1'b0,
          fence_tag: '0
      };
    end
  end

  assign ev.valid = ev_valid_q;
  assign ev.data  = ev_q;
endmodule
