// Receive stage R5: CRC over the committed bits, octet assembly, limits, pool
// writes (data byte, status word) and the frame status (doc: Frame rules).
module mdh_rx_frame
  import mdh_pkg::*;
(
  input logic tok_i,
  input cmd_op_e tok_op_i,
  input rx_cfg_t cfg_i,
  input rx_rp_mirror_t rp_i,  // rp mirror: oldest word the DMA has not freed
  input rx_p_t p_i,
  input logic [7:0] commit_i,
  input logic [3:0] commit_n_i,
  input logic was_open_i,
  input logic ev_flag_i,
  input logic ev_abort_i,
  input logic any_ev_i,
  output rx_p_t p_o,
  // Pool writes of this byte: a data octet and/or a status word.
  output logic data_wr_o,
  output logic [PoolAddrW-1:0] data_addr_o,
  output logic [31:0] data_o,
  output logic [3:0] data_be_o,
  output logic stat_wr_o,
  output logic [PoolAddrW-1:0] stat_addr_o,
  output logic [31:0] stat_o,
  output logic lost_o,  // a frame ended with no room for its status
  output logic svc_o  // ask the DMA for service
);
  localparam int unsigned SizeW = RegionWordW + 1;

  logic [SizeW-1:0] size_w;  // region size in words
  logic [4:0] thresh_w;
  logic [LenW-1:0] max_len;
  logic [LenW-1:0] fcs_min;

  assign size_w = SizeW'({cfg_i.pool_units, 2'b00});
  assign thresh_w = svc_thresh(cfg_i.thresh, cfg_i.pool_units, 1'b1);
  assign max_len = (cfg_i.max_len != '0) ? cfg_i.max_len : '1;
  assign fcs_min = cfg_i.fcs32 ? LenW'(5) : LenW'(3);  // Words in use between the DMA's rp and a word pointer; the laps tell a full
  // region (equal indices, laps differ) from an empty one, so every word is usable.
  function automatic logic [SizeW-1:0] fill(logic wlap, logic [RegionWordW-1:0] wp,
                                            rx_rp_mirror_t rp, logic [SizeW-1:0] size);
    logic [SizeW-1:0] diff;
    diff = SizeW'(wp) - SizeW'(rp.rp);
    return (wlap == rp.lap) ? diff : diff + size;
  endfunction

  // The next word of the region, {lap, index}: the lap toggles at the wrap.
  function automatic logic [RegionWordW:0] next_word(logic lap, logic [RegionWordW-1:0] w,
                                                     logic [SizeW-1:0] size);
    return (SizeW'(w) + SizeW'(1) >= size) ? {~lap, RegionWordW'(0)} : {lap, w + RegionWordW'(1)};
  endfunction

  function automatic logic [PoolAddrW-1:0] pool_addr(logic [UnitW-1:0] base,
                                                     logic [RegionWordW-1:0] w);
    return PoolAddrW'(RegionWordW'({base, 2'b00}) + w);  // the sum wraps in the pool
  endfunction

  always_comb begin
    rx_p_t p;
    logic [14:0] merged;
    logic [3:0] total;
    logic [7:0] octet;
    logic octet_done;
    logic [RegionWordW-1:0] word;
    logic lap;
    logic [1:0] lane;
    logic exists, non_octet, fcs_bad, len_short;
    logic [RegionWordW-1:0] stat_word;
    logic stat_lap;
    logic [31:0] status;

    p = p_i;
    non_octet = 1'b0;
    fcs_bad = 1'b0;
    len_short = 1'b0;
    stat_word = '0;
    stat_lap = 1'b0;
    status = '0;
    data_wr_o = 1'b0;
    data_addr_o = '0;
    data_o = '0;
    data_be_o = '0;
    stat_wr_o = 1'b0;
    stat_addr_o = '0;
    stat_o = '0;
    lost_o = 1'b0;
    svc_o = 1'b0;
    word = p.wp[RegionWordW+1:2];
    lap = p.wp_lap;
    lane = p.wp[1:0];

    // Committed bits belong to the frame open at the start of the byte.
    merged = 15'(p.octet) | (15'(commit_i) << p.octet_n);
    total = 4'(p.octet_n) + commit_n_i;
    octet = merged[7:0];
    octet_done = was_open_i && (total >= 4'd8);
    if (was_open_i && !tok_i) begin
      p.crc = crc_update(p.crc, commit_i, commit_n_i, cfg_i.fcs32);
      if (octet_done) begin
        p.octet   = merged[14:8];
        p.octet_n = 3'(total - 4'd8);
      end else begin
        p.octet   = merged[6:0];
        p.octet_n = total[2:0];
      end
    end
    if (octet_done && !tok_i) begin
      if (p.len >= max_len) begin
        p.lv = 1'b1;  // past MAX_LEN: counted as a violation, not stored
      end else if (!p.ovr) begin  // A new word needs itself and one word kept for the status.
        if (lane != 2'd0 || (size_w - fill(lap, word, rp_i, size_w)) >= SizeW'(2)) begin
          data_wr_o = 1'b1;
          data_addr_o = pool_addr(cfg_i.pool_base, word);
          data_o = 32'(octet) << (8 * lane);
          data_be_o = (lane == 2'd0) ? 4'hF : (4'b0001 << lane);  // lane 0 zeroes the pad
          p.len = p.len + LenW'(1);
          if (lane == 2'd3) begin
            {lap, word} = next_word(lap, word, size_w);
            // A completed word: ask for service while at or above the threshold.
            svc_o = (fill(lap, word, rp_i, size_w) >= SizeW'(thresh_w));
          end
          lane = lane + 2'd1;
          p.wp = {word, lane};
          p.wp_lap = lap;
        end else begin
          p.ovr = 1'b1;
        end
      end
    end

    // End of the frame open at the start of the byte.
    exists = (p.len != '0) || (p.octet_n != '0) || p.ovr || p.lv;
    if (was_open_i && (ev_flag_i || ev_abort_i) && exists) begin
      non_octet = (p.octet_n != '0);
      fcs_bad = cfg_i.fcs32 ? (p.crc != Fcs32Good) : (p.crc[15:0] != Fcs16Good);
      len_short = (p.len < fcs_min);
      status = '0;
      status[LenW-1:0] = p.len;
      if (ev_flag_i) begin
        status[StFcsErr]   = fcs_bad || non_octet;
        status[StNonOctet] = non_octet;
        status[StLenViol]  = p.lv || len_short;
      end else begin
        status[StAbort]   = 1'b1;
        status[StLenViol] = p.lv;
      end
      status[StOverrun] = p.ovr;
      status[StErr] = |status[StOverrun:StFcsErr];
      {stat_lap, stat_word} = (lane == 2'd0) ? {lap, word} : next_word(lap, word, size_w);
      if (lane != 2'd0 || fill(lap, word, rp_i, size_w) < size_w) begin
        stat_wr_o = 1'b1;
        stat_addr_o = pool_addr(cfg_i.pool_base, stat_word);
        stat_o = status;
        {p.wp_lap, p.wp[RegionWordW+1:2]} = next_word(stat_lap, stat_word, size_w);
        p.wp[1:0] = 2'b00;
        svc_o = 1'b1;
      end else begin
        lost_o = 1'b1;
        p.wp   = {word, 2'b00};
      end
    end

    // Any flag or abort restarts the frame state; a reset also rewinds the region.
    if (any_ev_i || (tok_i && tok_op_i == CmdReset)) begin
      p.octet = '0;
      p.octet_n = '0;
      p.crc = '1;
      p.len = '0;
      p.ovr = 1'b0;
      p.lv = 1'b0;
      if (tok_i && tok_op_i == CmdReset) begin
        p.wp = '0;
        p.wp_lap = 1'b0;
      end
    end
    p_o = p;
  end
  logic unused;
  assign unused = &{1'b0, cfg_i.frame_ev};  // read back by software only
endmodule
