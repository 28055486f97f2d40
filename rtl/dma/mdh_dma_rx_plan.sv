// Receive service plan (D4, from the D3 terms): the one transaction a service
// does, first that applies: fetch the head if there is no current descriptor (or
// park), move words below the wp mirror, prefetch the next descriptor, or nothing.
module mdh_dma_rx_plan
  import mdh_pkg::*;
(
  input  dma_rx_terms_t               terms_i,
  input  logic                        halt_i,   // not started: no descriptor fetch
  input  logic          [  ChanW-1:0] chan_i,
  input  logic          [SvcIdxW-1:0] svc_i,
  output dma_plan_t                   plan_o,
  output wk_entry_t                   wk_o
);
  always_comb begin
    plan_o       = '0;
    plan_o.avail = terms_i.avail;
    wk_o         = '0;
    wk_o.dir     = 1'b0;
    wk_o.chan    = chan_i;
    wk_o.svc     = svc_i;
    wk_o.sel     = 4'hF;
    if (!terms_i.cur_valid) begin
      if (halt_i) begin
        plan_o.kind = PlDone;
      end else if (terms_i.parked) begin
        plan_o.kind = PlPark;
      end else begin
        plan_o.kind = PlFetch;
      end
    end else if (terms_i.has_words) begin
      plan_o.kind = PlData;
      plan_o.skip = terms_i.skip;
      plan_o.n    = terms_i.n;
    end else if (!terms_i.nxt_valid && !terms_i.failed && !halt_i) begin
      plan_o.kind = PlFetch;
    end else begin
      plan_o.kind = PlDone;
    end

    case (plan_o.kind)
      PlFetch: begin
        wk_o.kind = WkDesc;
        wk_o.addr = terms_i.fetch_addr;
        wk_o.n    = BeatW'(2);
      end
      PlData: begin
        wk_o.kind      = terms_i.skip ? WkRxSkip : WkRxData;
        wk_o.addr      = terms_i.data_addr;
        wk_o.n         = terms_i.n;
        wk_o.pool_addr = terms_i.pool_addr;
      end
      default: ;
    endcase
  end
endmodule
