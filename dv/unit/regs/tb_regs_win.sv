// Model of a unit behind a register window: random grant, answers in order after a
// random latency, ERR at the pattern of tb_regs_pkg::win_err, a word memory.
module tb_regs_win #(
  parameter int Bus = 0
) (
  input logic             clk_i,
  input logic             rst_ni,
        mdh_regbus_if.dev bus
);
  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
    longint      due;
  } ans_t;

  bit [31:0] mem[int];
  ans_t ansq[$];
  int gnt_pct = 60;
  int lat_max = 6;
  longint now = 0;
  longint last_due = 0;
  int n_req = 0;
  int n_wr_ok = 0;

  always @(posedge clk_i) begin
    now++;
    if (!rst_ni) begin
      bus.gnt    <= 1'b0;
      bus.rvalid <= 1'b0;
      bus.rdata  <= '0;
      bus.err    <= 1'b0;
    end else begin
      if (bus.req && bus.gnt) begin
        ans_t a;
        int   addr;
        addr = int'(bus.addr);
        a.err = tb_regs_pkg::win_err(Bus, addr);
        a.rdata = '0;
        if (!a.err && bus.we) begin
          mem[addr] = bus.wdata;
          n_wr_ok++;
        end
        if (!a.err && !bus.we)
          a.rdata = mem.exists(addr) ? mem[addr] : tb_regs_pkg::win_default(Bus, addr);
        a.due = now + 1 + longint'($urandom_range(lat_max));
        if (a.due <= last_due) a.due = last_due + 1;
        last_due = a.due;
        ansq.push_back(a);
        n_req++;
      end
      bus.gnt <= ($urandom_range(99) < gnt_pct);
      bus.rvalid <= 1'b0;
      bus.err <= 1'b0;
      bus.rdata <= '0;
      if (ansq.size() > 0 && ansq[0].due <= now) begin
        ans_t a;
        a = ansq.pop_front();
        bus.rvalid <= 1'b1;
        bus.rdata  <= a.rdata;
        bus.err    <= a.err;
      end
    end
  end
endmodule
