// Transmit stage T7: chooses the next symbol of a channel (data or FCS octet
// stuffed to 8..10 bits, flag, ones, abort), takes frame headers from the pool,
// and applies command tokens; what the context alone decides came from T6
// (mdh_tx_pre) (doc: Transmit engine).
module mdh_tx_symbol
  import mdh_pkg::*;
(
  input logic tok_i,
  input cmd_op_e tok_op_i,
  input tx_cfg_t cfg_i,
  input logic [3:0] need_i,  // line bits this request takes (popcount of mask)
  input logic line_ok_i,  // the slot reaches the line
  input tx_ctx_t ctx_i,
  input tx_pre_t pre_i,  // T6's decisions for this context
  input logic [31:0] word_i,  // pool word at rp
  input logic tag_i,
  input logic [RegionWordW-1:0] wp_i,  // words landed (tx wp mirror)
  output tx_ctx_t ctx_o,
  output logic [9:0] sym_o,  // bit 0 first on the line
  output logic [3:0] sym_n_o,
  output logic underrun_o,
  output logic sent_o,  // a frame ended (closing flag or abort)
  output logic freed_o,  // rp left a word
  output logic done_o  // a command has taken effect (the channel asks the DMA)
);
  localparam int unsigned SizeW = RegionWordW + 1;
  localparam logic [7:0] Flag = 8'h7E;
  localparam logic [7:0] Abort = 8'hFE;  // a zero then seven ones, bit 0 first

  logic [SizeW-1:0] size_w;

  assign size_w = SizeW'({cfg_i.pool_units, 2'b00});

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
    logic need, idle_sym, skip_end, in_frame;
    logic [ 7:0] octet;
    logic [31:0] fcs;

    c = ctx_i;
    sym_o = '0;
    sym_n_o = '0;
    underrun_o = 1'b0;
    sent_o = 1'b0;
    freed_o = 1'b0;
    done_o = 1'b0;
    word = c.rp[RegionWordW+1:2];
    lane = c.rp[1:0];
    need = !tok_i && (5'(need_i) > c.acc_n);
    idle_sym = 1'b0;
    skip_end = 1'b0;
    octet = '0;
    fcs = ~c.crc;
    // From the opening flag until the closing flag is appended, a command ends
    // the frame with the abort: no frame goes out whole unless counted as sent.
    in_frame = (c.state == TxData || c.state == TxFcs || c.state == TxClose);

    if (tok_i) begin
      case (tok_op_i)
        CmdReset: begin  // Bits already in the accumulator finish their symbol on the line; a
          // frame cut in DATA, FCS or CLOSE is followed by an abort so no flag closes it.
          c = '0;
          c.acc = ctx_i.acc;
          c.acc_n = ctx_i.acc_n;
          if (in_frame || ctx_i.abort_req) begin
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
          if (in_frame) begin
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
      // A closing flag counts once its last bit has gone out; if the line goes down
      // first, the frame was cut after it was counted as sent: report the underrun.
      if (c.flag_tail) begin
        if (!line_ok_i) begin
          underrun_o  = 1'b1;
          c.flag_tail = 1'b0;
        end else if (5'(need_i) >= c.acc_n) begin
          c.flag_tail = 1'b0;
        end
      end
      // The next frame's header is taken while flags or FCS octets go out.
      if (!c.hdr_ok && lane == 2'd0 && pre_i.avail != '0 && tag_i
          && (c.state == TxIdle || c.state == TxFcs || c.state == TxClose)) begin
        c.remain = word_i[LenW-1:0];
        c.hdr_ok = 1'b1;
        word = region_add(word, SizeW'(1), size_w);
        c.rp = {word, 2'b00};
        freed_o = 1'b1;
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
        end else begin
          // T6 found the frame startable from the context, so its header was taken
          // by an earlier request: the word read with a header never starts data.
          if (pre_i.start) begin
            c.state = TxData;
            c.hdr_ok = 1'b0;
            c.crc = '1;
          end
          case (c.state)
            TxData: begin
              // A frame whose line went down (alignment lost) ends like an underrun.
              if (pre_i.avail == '0 || !line_ok_i) begin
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
                  word = region_add(word, SizeW'(1), size_w);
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
                sym_o       = 10'(Flag);
                sym_n_o     = 4'd8;
                c.ones      = '0;
                c.flags     = 4'd1;
                sent_o      = 1'b1;
                c.state     = TxIdle;
                c.flag_tail = (c.acc_n + 5'd8) > 5'(need_i);
              end
            end
            TxSkip: begin
              // Past every byte of the frame already in the pool (stepped at T6).
              c.remain = pre_i.skip_remain;
              c.rp = pre_i.skip_rp;
              freed_o = pre_i.skip_freed;
              if (pre_i.skip_remain == '0) begin
                c.state  = TxIdle;
                skip_end = 1'b1;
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
    // the next start. In IDLE without a header, rp moved this request only if a
    // skip ended. A start token leaves a running channel as it is.
    if (c.stop_req && c.state == TxIdle && !(tok_i && tok_op_i == CmdStart)
        && ((!tok_i && !line_ok_i) || (!c.hdr_ok
        && (skip_end ? pre_i.skip_empty : (pre_i.avail == '0))))) begin
      c.state = TxStopped;
      c.stop_req = 1'b0;
      done_o = 1'b1;
    end
    if (sent_o) c.sent = c.sent + 8'd1;
    ctx_o = c;
  end
  logic unused;
  assign unused = &{1'b0, cfg_i.pool_base, cfg_i.thresh, cfg_i.min_flags};  // used at T4, T6, T9
endmodule
