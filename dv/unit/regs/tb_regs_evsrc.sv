// Event source for the register-unit test: events queued by send(), driven by one
// process with random idle cycles, payload held while not ready.
module tb_regs_evsrc (
  input logic             clk_i,
  input logic             rst_ni,
        mdh_stream_if.src ev
);
  import mdh_pkg::*;
  event_t q[$];
  int idle_pct = 50;
  int n_sent = 0;

  function automatic void send(event_t e);
    q.push_back(e);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ev.valid <= 1'b0;
      ev.data  <= '0;
    end else if (!ev.valid || ev.ready) begin
      if (ev.valid) n_sent++;
      ev.valid <= 1'b0;
      if (q.size() > 0 && $urandom_range(99) >= idle_pct) begin
        ev.valid <= 1'b1;
        ev.data  <= q.pop_front();
      end
    end
  end
endmodule
