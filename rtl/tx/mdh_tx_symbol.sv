// Transmit stage T7: chooses the next symbol of a channel (data or FCS octet
// stuffed to 8..10 bits, flag, ones, abort), takes frame headers from the pool,
// and applies command tokens (doc: Transmit engine).
module mdh_tx_symbol
  import mdh_pkg::*;
(
  input logic tok_i,
  input cmd_op_e tok_op_i,
  input tx_cfg_t cfg_i,
  input logic [3:0] need_i,  // line bits this request takes (popcount of mask)
  input logic line_ok_i,  // the slot reaches the line
  input tx_ctx_t ctx_i,
  input logic [31:0] word_i,  // pool word at rp
  input logic tag_i,
  input logic [RegionWordW-1:0] wp_i,  // words landed (tx wp mirror)
  output tx_ctx_t ctx_o,
  output logic [9:0] sym_o,  // bit 0 first on the line
  output logic [3:0] sym_n_o,
  output logic underrun_o,
  output logic sent_o,  // a frame ended (closing flag or abort)
  output logic freed_o,  // rp left a word
  output logic done_o,  // a command has completed
  output cmd_op_e done_op_o
);
  localparam int unsigned SizeW = RegionWordW + 1;
  localparam logic [7:0] Flag = 8'h7E;
  localparam logic [7:0] Abort = 8'hFE;  // a zero then seven ones, bit 0 first

  logic [SizeW-1:0] size_w;
  logic [3:0] min_flags;

  assign size_w = SizeW'({cfg_i.pool_units, 2'b00});
  assign min_flags = (cfg_i.min_flags == '0) ? 4'd1 : cfg_i.min_flags;

  function automatic logic [SizeW-1:0] fill(logic [RegionWordW-1:0] wp, logic [RegionWordW-1:0] rp,
                                            logic [SizeW-1:0] size);
    logic [SizeW-1:0] diff;
    diff = SizeW'(wp) - SizeW'(rp);
    return (wp >= rp) ? diff : diff + size;
  endfunction

  // Word pointer advanced by k words, modulo the region.
  function automatic logic [RegionWordW-1:0] add_words(logic [RegionWordW-1:0] w,
                                                       logic [SizeW-1:0] k, logic [SizeW-1:0] size);
    logic [SizeW:0] sum;
    sum = (SizeW + 1)'(w) + (SizeW + 1)'(k);
    return (sum >= (SizeW + 1)'(size)) ? RegionWordW'(sum - (SizeW + 1)'(size)) : RegionWordW'(sum);
  endfunction

  // Zero insertion after five ones, carried across octets.
  function automatic void stuff(input logic [7:0] b, input logic [2:0] ones_in,
                                output logic [9:0] bits, output logic [3:0] n,
                                output logic [2:0] ones_out);
    logic [2:0] ones;
    ones = ones_in;
    bits = '0;
    n = '0;
    for (int i = 0; i < 8; i++) begin
      bits[n] = b[i];
      n = n + 4'd1;
      if (b[i]) begin
        ones = ones + 3'd1;
        if (ones == 3'd5) begin
          bits[n] = 1'b0;
          n = n + 4'd1;
          ones = '0;
        end
      end else begin
        ones = '0;
      end
    end
    ones_out = ones;
  endfunction

  always_comb begin
    tx_ctx_t c;
    logic [RegionWordW-1:0] word;
    logic [1:0] lane;
    logic [SizeW-1:0] avail;  // landed words not yet consumed, from rp's word
    logic need, start, idle_sym, hdr_now;
    logic [ 7:0] octet;
    logic [31:0] fcs;
    logic [SizeW+1:0] avail_bytes, skip;

    c = ctx_i;
    sym_o = '0;
    sym_n_o = '0;
    underrun_o = 1'b0;
    sent_o = 1'b0;
    freed_o = 1'b0;
    done_o = 1'b0;
    done_op_o = tok_i ? tok_op_i : CmdStop;
    word = c.rp[RegionWordW+1:2];
    lane = c.rp[1:0];
    avail = fill(wp_i, word, size_w);
    need = !tok_i && (5'(need_i) > c.acc_n);
    idle_sym = 1'b0;
    hdr_now = 1'b0;
    start = 1'b0;
    avail_bytes = '0;
    skip = '0;
    octet = '0;
    fcs = ~c.crc;

    if (tok_i) begin
      case (tok_op_i)
        CmdReset: begin  // Bits already in the accumulator finish their symbol on the line; a
          // frame cut in DATA or FCS is followed by an abort so no flag closes it.
          c = '0;
          c.acc = ctx_i.acc;
          c.acc_n = ctx_i.acc_n;
          if (ctx_i.state == TxData || ctx_i.state == TxFcs || ctx_i.abort_req) begin
            c.acc   = ctx_i.acc | (17'(Abort) << ctx_i.acc_n);
            c.acc_n = ctx_i.acc_n + 5'd8;
          end
          c.state = TxStopped;
          c.crc   = '1;
          done_o  = 1'b1;
        end
        CmdStart: begin
          if (c.state == TxStopped) c.state = TxIdle;
          done_o = 1'b1;
        end
        CmdStop: begin
          if (c.state == TxStopped) done_o = 1'b1;
          else c.stop_req = 1'b1;
        end
        CmdAbort: begin
          // In a frame the abort goes out with the next request; otherwise drop now.
          if (c.state == TxData || c.state == TxFcs) begin
            c.abort_req = 1'b1;
          end else begin
            c.rp = {wp_i, 2'b00};
            c.hdr_ok = 1'b0;
            c.remain = '0;
            c.state = TxStopped;
            c.stop_req = 1'b0;
            done_o = 1'b1;
          end
        end
        default: ;
      endcase
    end else begin
      // Flags that never reach the line do not count.
      if (!line_ok_i) c.flags = '0;
      // The next frame's header is taken while flags or FCS octets go out.
      if (!c.hdr_ok && lane == 2'd0 && avail != '0 && tag_i
          && (c.state == TxIdle || c.state == TxFcs || c.state == TxClose)) begin
        c.remain = word_i[LenW-1:0];
        c.hdr_ok = 1'b1;
        hdr_now = 1'b1;
        word = add_words(word, SizeW'(1), size_w);
        c.rp = {word, 2'b00};
        freed_o = 1'b1;
        avail = avail - SizeW'(1);
      end

      if (need) begin
        if (c.abort_req) begin
          sym_o = 10'(Abort);
          sym_n_o = 4'd8;
          sent_o = 1'b1;
          c.rp = {wp_i, 2'b00};  // the rest of the pool is dropped
          c.hdr_ok = 1'b0;
          c.remain = '0;
          c.state = TxStopped;
          c.abort_req = 1'b0;
          c.stop_req = 1'b0;
          c.flags = '0;
          done_o = 1'b1;
          done_op_o = CmdAbort;
        end else begin
          // A frame starts with enough of it in the pool and enough flags before it.
          // The word read with a header is the header: data start with the next request.
          start = (c.state == TxIdle) && line_ok_i && c.hdr_ok && !hdr_now && (c.flags >= min_flags) && (c.remain != '0)
              && (avail >= SizeW'((c.remain + LenW'(3)) >> 2)
                  || avail >= SizeW'({cfg_i.pool_units, 1'b0}));
          if (start) begin
            c.state = TxData;
            c.hdr_ok = 1'b0;
            c.crc = '1;
          end
          case (c.state)
            TxData: begin
              // A frame whose line went down (alignment lost) ends like an underrun.
              if (avail == '0 || !line_ok_i) begin
                // Underrun: abort on the line, drop the rest of the frame as it comes.
                sym_o = 10'(Abort);
                sym_n_o = 4'd8;
                underrun_o = 1'b1;
                sent_o = 1'b1;
                c.state = TxSkip;
                c.flags = '0;
              end else begin
                octet = word_i[8*lane+:8];
                stuff(octet, c.ones, sym_o, sym_n_o, c.ones);
                c.crc = crc_update(c.crc, octet, 4'd8, cfg_i.fcs32);
                c.remain = c.remain - LenW'(1);
                if (lane == 2'd3 || c.remain == '0) begin
                  // Frames are word aligned: the last octet frees its word.
                  word = add_words(word, SizeW'(1), size_w);
                  c.rp = {word, 2'b00};
                  freed_o = 1'b1;
                end else begin
                  c.rp = {word, lane + 2'd1};
                end
                if (c.remain == '0) begin
                  c.state = TxFcs;
                  c.fcs_n = cfg_i.fcs32 ? 3'd4 : 3'd2;
                end
              end
            end
            TxFcs, TxClose: begin
              if (!line_ok_i) begin
                // The line went down before the closing flag: reported as an underrun.
                sym_o = 10'(Abort);
                sym_n_o = 4'd8;
                underrun_o = 1'b1;
                sent_o = 1'b1;
                c.state = TxIdle;
                c.flags = '0;
              end else if (c.state == TxFcs) begin
                octet = fcs[8*(cfg_i.fcs32?(3'd4-c.fcs_n) : (3'd2-c.fcs_n))+:8];
                stuff(octet, c.ones, sym_o, sym_n_o, c.ones);
                c.fcs_n = c.fcs_n - 3'd1;
                if (c.fcs_n == '0) c.state = TxClose;
              end else begin
                sym_o   = 10'(Flag);
                sym_n_o = 4'd8;
                c.ones  = '0;
                c.flags = 4'd1;
                sent_o  = 1'b1;
                c.state = TxIdle;
              end
            end
            TxSkip: begin
              // Move past every byte of the frame already in the pool: no loop.
              avail_bytes = (SizeW + 2)'({avail, 2'b00}) - (SizeW + 2)'(lane);
              skip = ((SizeW + 2)'(c.remain) < avail_bytes) ? (SizeW + 2)'(c.remain) : avail_bytes;
              c.remain = c.remain - LenW'(skip);
              if (skip != '0) begin
                word = add_words(word, SizeW'((skip + (SizeW + 2)'(lane)) >> 2), size_w);
                lane = lane + skip[1:0];
                freed_o = 1'b1;
              end
              if (c.remain == '0) begin
                if (lane != 2'd0) word = add_words(word, SizeW'(1), size_w);
                c.rp = {word, 2'b00};
                c.state = TxIdle;
              end else begin
                c.rp = {word, lane};
              end
              idle_sym = 1'b1;
            end
            default: idle_sym = 1'b1;  // idle or stopped
          endcase
          if (idle_sym) begin
            // All-ones idle turns to flags once the next frame is in hand.
            if (cfg_i.idle_ones && !(c.state == TxIdle && c.hdr_ok)) begin
              sym_o   = 10'h0FF;
              c.flags = '0;
            end else begin
              sym_o = 10'(Flag);
              // Flags that never reach the line do not count.
              if (!line_ok_i) c.flags = '0;
              else if (c.flags != 4'hF) c.flags = c.flags + 4'd1;
            end
            sym_n_o = 4'd8;
            c.ones  = '0;
          end
        end
      end

    end  // A stop completes once the pool is empty (the DMA already stopped fetching),
    // or at once while the line is down: frames still in the pool go out after
    // the next start.
    if (c.stop_req && c.state == TxIdle && ((!tok_i && !line_ok_i) || (!c.hdr_ok && fill(
            wp_i, c.rp[RegionWordW+1:2], size_w
        ) == '0))) begin
      c.state = TxStopped;
      c.stop_req = 1'b0;
      done_o = 1'b1;
    end
    if (sent_o) c.sent = c.sent + 8'd1;
    ctx_o = c;
  end
  logic unused;
  assign unused = &{1'b0, cfg_i.pool_base, cfg_i.thresh};  // used at T4 and T9
endmodule
