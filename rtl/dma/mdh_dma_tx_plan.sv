// Transmit service plan (D4, from the D3 terms), first that applies: write back a
// sent frame's descriptor, rewind after an abort, fetch the head (or park), read
// frame words into the pool (header first), prefetch the next descriptor, or nothing.
// Widths differ by configuration: a cast needed in one is an identity in the other.
// verilog_format: off
`pragma diagnostic ignore="-Wuseless-cast"
// verilog_format: on
module mdh_dma_tx_plan
  import mdh_pkg::*;
(
  input  dma_tx_terms_t                 terms_i,
  input  logic                          halt_i,    // stopped: no new frame, no fetch
  input  logic          [TxCreditW-1:0] credit_i,  // response buffer places
  input  logic          [    ChanW-1:0] chan_i,
  input  logic          [  SvcIdxW-1:0] svc_i,
  output dma_plan_t                     plan_o,
  output wk_entry_t                     wk_o
);
  logic [TxCreditW-1:0] hdr_c, n_c, n;

  // The read's length fits the response buffer's places (6-bit clamp).
  assign hdr_c = TxCreditW'(terms_i.hdr);
  assign n_c   = TxCreditW'(terms_i.n);
  always_comb begin
    n = n_c;
    if (credit_i < hdr_c + n_c) begin
      n = (credit_i > hdr_c) ? credit_i - hdr_c : '0;
    end
  end

  always_comb begin
    plan_o    = '0;
    wk_o      = '0;
    wk_o.dir  = 1'b1;
    wk_o.chan = chan_i;
    wk_o.svc  = svc_i;
    wk_o.sel  = 4'hF;
    if (terms_i.wb_due) begin
      plan_o.kind = PlWb;
    end else if (terms_i.abort_pend) begin
      // The head rewinds once the engine has sent the abort and dropped its pool;
      // until then nothing is read into the pool.
      plan_o.kind = terms_i.stopped ? PlRewind : PlDone;
    end else if (!terms_i.cur_valid) begin
      if (halt_i) begin
        plan_o.kind = PlDone;
      end else if (terms_i.parked) begin
        plan_o.kind = PlPark;
      end else if (!terms_i.ring_room) begin
        plan_o.kind = PlDone;  // the sent frames' write-backs come first
      end else begin
        plan_o.kind = PlFetch;
      end
    end else if (terms_i.start_ok && (n != '0)) begin
      plan_o.kind = PlData;
      plan_o.hdr  = terms_i.hdr;
      plan_o.n    = BeatW'(n);
    end else if (!terms_i.nxt_valid && !terms_i.failed && !halt_i && terms_i.ring_room) begin
      plan_o.kind = PlFetch;
    end else begin
      plan_o.kind  = PlDone;
      // Held back only by response buffer places: come back soon.
      plan_o.retry = terms_i.retry_ok;
    end

    case (plan_o.kind)
      PlWb: begin
        wk_o.kind  = WkWrite;
        wk_o.addr  = terms_i.wb_addr;
        wk_o.n     = BeatW'(1);
        wk_o.sel   = 4'b1000;  // OWN := 0, bits [30:24] := 0
        wk_o.wdata = '0;
      end
      PlFetch: begin
        wk_o.kind = WkDesc;
        wk_o.addr = terms_i.fetch_addr;
        wk_o.n    = BeatW'(2);
      end
      PlData: begin
        wk_o.kind      = WkTxData;
        wk_o.addr      = terms_i.cur_addr;
        wk_o.n         = plan_o.n;
        wk_o.pool_addr = terms_i.pool_addr;
        wk_o.pool_idx  = terms_i.pwp;
        wk_o.pool_size = terms_i.size;
        wk_o.hdr       = terms_i.hdr;
        wk_o.hdr_len   = terms_i.cur_cnt;
      end
      default: ;
    endcase
  end
endmodule
