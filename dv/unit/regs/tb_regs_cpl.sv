// Model of an engine's token port or the DMA's command port: random ready, each
// item completed after a random delay, in order per {dir, chan}; a channel can be held.
// The DMA (Replace) keeps one pending stop, drain or abort per {dir, chan}: a newer step,
// any but a kick, replaces it unanswered (architecture.rst, Commands).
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
  data_t replaced[$];  // dropped steps, for the checker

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
        key = int'({in.data.dir, 10'(in.data.chan)});
        if (Replace && int'(in.data.op) != int'(mdh_pkg::DmaKick)) begin
          for (int i = pend.size() - 1; i >= 0; i--) begin
            if (int'({pend[i].d.dir, 10'(pend[i].d.chan)}) == key && pending_op(
                    int'(pend[i].d.op)
                )) begin
              replaced.push_back(pend[i].d);
              pend.delete(i);
              n_replaced++;
            end
          end
        end
        it.d   = in.data;
        it.due = now + 1 + longint'($urandom_range(lat_max));
        if (key == hold_key && it.due < hold_until) it.due = hold_until;
        if (last_due.exists(key) && it.due <= last_due[key]) it.due = last_due[key] + 1;
        last_due[key] = it.due;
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
