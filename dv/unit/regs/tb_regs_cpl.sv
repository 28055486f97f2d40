// Model of an engine's token port or the DMA's command port: random ready, each
// item answered once after a random delay, in order per {dir, chan}; a channel can be
// held. The DMA (Replace) answers a kick at once, outside that order, and keeps one
// pending stop, drain or abort per {dir, chan}: a newer step, any but a kick, makes it
// answered before its own answer (architecture.rst, DMA engine, Commands).
module tb_regs_cpl #(
  parameter type data_t  = logic,
  parameter bit  Replace = 1'b0
) (
  input logic             clk_i,
  input logic             rst_ni,
        mdh_stream_if.snk in,
        mdh_stream_if.src out
);
  typedef struct packed {
    data_t  d;
    longint due;
    logic   ended;  // a pending step replaced or ended: answered as soon as order allows
  } item_t;

  item_t pend[$];
  longint last_due[int];
  int ready_pct = 70;
  int lat_max = 30;
  int hold_key = -1;  // {dir, chan} whose items complete no earlier than hold_until
  longint hold_until = 0;
  longint now = 0;
  int n_in = 0;
  int n_out = 0;
  int n_replaced = 0;

  function automatic bit pending_op(int op);
    return op == int'(mdh_pkg::DmaStop) || op == int'(mdh_pkg::DmaDrain)
        || op == int'(mdh_pkg::DmaAbort);
  endfunction

  always @(posedge clk_i) begin
    now++;
    if (!rst_ni) begin
      in.ready  <= 1'b0;
      out.valid <= 1'b0;
      out.data  <= '0;
    end else begin
      if (in.valid && in.ready) begin
        item_t it;
        int key;
        bit kick;
        key  = int'({in.data.dir, 10'(in.data.chan)});
        kick = Replace && int'(in.data.op) == int'(mdh_pkg::DmaKick);
        if (Replace && !kick) begin
          // The pending step is answered now, still after every older step of its key.
          longint after;
          after = now;
          for (int i = 0; i < pend.size(); i++) begin
            if (int'({pend[i].d.dir, 10'(pend[i].d.chan)}) == key) begin
              if (pending_op(int'(pend[i].d.op)) && !pend[i].ended) begin
                pend[i].ended = 1'b1;
                if (pend[i].due > after + 1) pend[i].due = after + 1;
                n_replaced++;
              end
              after = pend[i].due;
            end
          end
        end
        it.d     = in.data;
        it.ended = 1'b0;
        it.due   = now + 1 + longint'($urandom_range(lat_max));
        if (!kick) begin
          if (key == hold_key && it.due < hold_until) it.due = hold_until;
          if (last_due.exists(key) && it.due <= last_due[key]) it.due = last_due[key] + 1;
          last_due[key] = it.due;
        end
        pend.push_back(it);
        n_in++;
      end
      in.ready <= ($urandom_range(99) < ready_pct);
      if (!out.valid || out.ready) begin
        int best;
        best = -1;
        for (int i = 0; i < pend.size(); i++) begin
          if (pend[i].due <= now && (best < 0 || pend[i].due < pend[best].due)) best = i;
        end
        if (out.valid) n_out++;
        out.valid <= 1'b0;
        if (best >= 0) begin
          out.valid <= 1'b1;
          out.data  <= pend[best].d;
          pend.delete(best);
        end
      end
    end
  end
endmodule
