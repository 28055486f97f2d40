// Model of the master's fenced queue for event writes: random ready, one answer per
// write in order after a random latency, ERR injected at random or on chosen writes.
module tb_regs_fence (
  input logic            clk_i,
  input logic            rst_ni,
        mdh_fence_if.snk wr
);
  typedef struct packed {
    logic [31:0] addr;
    logic [31:0] data;
    logic        err;
    longint      due;
  } wr_t;

  bit [31:0] mem[bit [31:0]];
  wr_t pend[$];
  int ready_pct = 70;
  int lat_min = 1;
  int lat_max = 12;
  int err_pct = 0;
  int force_err[int];  // write numbers (since reset) that get ERR
  longint now = 0;
  longint last_due = 0;
  int n_acc = 0;
  int n_done = 0;

  always @(posedge clk_i) begin
    now++;
    if (!rst_ni) begin
      wr.ready      <= 1'b0;
      wr.done_valid <= 1'b0;
      wr.done_err   <= 1'b0;
    end else begin
      if (wr.valid && wr.ready) begin
        wr_t w;
        w.addr = wr.addr;
        w.data = wr.data;
        w.err  = ($urandom_range(99) < err_pct) || force_err.exists(n_acc);
        w.due  = now + longint'(lat_min) + longint'($urandom_range(lat_max - lat_min));
        if (w.due <= last_due) w.due = last_due + 1;
        last_due = w.due;
        pend.push_back(w);
        n_acc++;
      end
      wr.ready <= ($urandom_range(99) < ready_pct);
      wr.done_valid <= 1'b0;
      wr.done_err <= 1'b0;
      if (pend.size() > 0 && pend[0].due <= now) begin
        wr_t w;
        w = pend.pop_front();
        if (!w.err) mem[w.addr] = w.data;
        wr.done_valid <= 1'b1;
        wr.done_err   <= w.err;
        n_done++;
      end
    end
  end
endmodule
