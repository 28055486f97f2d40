// mdh_wb_host_bfm.sv: Wishbone B4 pipelined master for the register slave. Requests queue and
// go out back to back; the slave is checked: one ACK or ERR per accepted request, none without,
// and each answer's latency is measured (with an optional bound).
`timescale 1ns / 1ps
module mdh_wb_host_bfm #(
  parameter int unsigned AddrW = 20,
  parameter int unsigned RspTimeoutCycles = 1000,
  parameter int unsigned StallTimeoutCycles = 200000,
  parameter int MaxMessages = 50
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  output logic             wb_cyc_o,
  output logic             wb_stb_o,
  output logic             wb_we_o,
  output logic [AddrW-1:0] wb_adr_o,
  output logic [     31:0] wb_dat_o,
  output logic [      3:0] wb_sel_o,
  input  logic [     31:0] wb_dat_i,
  input  logic             wb_ack_i,
  input  logic             wb_err_i,
  input  logic             wb_stall_i
);
  typedef struct {
    bit               we;
    logic [AddrW-1:0] adr;
    logic [31:0]      dat;
    bit               expect_err;
  } req_t;

  req_t req_q[$];  // posted, not yet accepted; the head is on the bus
  req_t issued[int unsigned];  // by id, until answered
  string req_tag[int unsigned];
  logic [31:0] rsp_dat[int unsigned];  // read data by id, until taken
  bit rsp_err[int unsigned];
  int unsigned posted_cnt = 0;
  int unsigned accepted_cnt = 0;
  int unsigned done_cnt = 0;  // responses are in order, so response k answers id k
  int unsigned errors = 0;
  int unsigned messages = 0;
  // Slave latency in clocks: from acceptance to the answer, and from the clock the request is
  // first on the bus to the answer (the wait, which includes STALL). A non-zero bound fails every
  // access past it; the wait is bounded for requests driven from wait_from on, except writes to
  // wait_exempt (a register that may stall by design).
  longint unsigned cycle = 0;
  longint unsigned drive_cycle[int unsigned];  // by id: edge that put it on the bus
  longint unsigned accept_cycle[int unsigned];
  int unsigned driven_id = 0;  // requests driven so far (ids are in order)
  int unsigned lat_bound = 0;
  realtime wait_from = 0.0;
  bit wait_exempt_on = 1'b0;
  logic [AddrW-1:0] wait_exempt = '0;
  realtime drive_time[int unsigned];
  longint unsigned lat_max = 0;  // over every access
  longint unsigned wait_max = 0;  // over the accesses the wait bound covers
  longint unsigned lat_count = 0;
  longint unsigned wait_count = 0;

  function automatic void fail(string msg);
    errors++;
    if (int'(messages) < MaxMessages) begin
      $display("%0t ERROR wb_host: %s", $realtime, msg);
    end
    messages++;
  endfunction

  // Queues one request and returns at once with its id.
  task automatic post(input bit we, input logic [AddrW-1:0] adr, input logic [31:0] dat,
                      input bit expect_err, input string tag, output int unsigned id);
    req_t r;
    r.we         = we;
    r.adr        = adr;
    r.dat        = dat;
    r.expect_err = expect_err;
    id           = posted_cnt;
    issued[id]   = r;
    req_tag[id]  = tag;
    req_q.push_back(r);
    posted_cnt++;
  endtask

  function automatic void set_latency_bound(int unsigned clocks, realtime from, bit exempt_on,
                                            logic [AddrW-1:0] exempt_adr);
    lat_bound      = clocks;
    wait_from      = from;
    wait_exempt_on = exempt_on;
    wait_exempt    = exempt_adr;
  endfunction

  task automatic wait_done(input int unsigned id);
    wait (done_cnt > id);
  endtask

  task automatic wait_idle();
    wait (done_cnt == posted_cnt);
  endtask

  // Result of a posted read; call after wait_done(id).
  function automatic void take(input int unsigned id, output logic [31:0] dat, output bit err);
    dat = rsp_dat.exists(id) ? rsp_dat[id] : 32'h0;
    err = rsp_err.exists(id) ? rsp_err[id] : 1'b0;
    rsp_dat.delete(id);
    rsp_err.delete(id);
  endfunction

  task automatic write(input logic [AddrW-1:0] adr, input logic [31:0] dat, input string tag = "");
    int unsigned id;
    post(1'b1, adr, dat, 1'b0, tag, id);
    wait_done(id);
  endtask

  task automatic write_expect_err(input logic [AddrW-1:0] adr, input logic [31:0] dat,
                                  input string tag = "");
    int unsigned id;
    post(1'b1, adr, dat, 1'b1, tag, id);
    wait_done(id);
  endtask

  task automatic read(input logic [AddrW-1:0] adr, output logic [31:0] dat, input string tag = "");
    int unsigned id;
    bit          err;
    post(1'b0, adr, 32'h0, 1'b0, tag, id);
    wait_done(id);
    take(id, dat, err);
  endtask

  task automatic read_expect_err(input logic [AddrW-1:0] adr, input string tag = "");
    int unsigned        id;
    logic        [31:0] dat;
    bit                 err;
    post(1'b0, adr, 32'h0, 1'b1, tag, id);
    wait_done(id);
    take(id, dat, err);
  endtask

  // Latency and wait of the access answered at this edge.
  function automatic void measure(int unsigned id, req_t r);
    longint unsigned lat;
    longint unsigned wait_clocks;
    bit              bounded;
    string           kind;
    lat = cycle - accept_cycle[id];
    wait_clocks = cycle - drive_cycle[id];
    bounded = drive_time[id] >= wait_from && !(wait_exempt_on && r.we && r.adr == wait_exempt);
    lat_count++;
    if (lat > lat_max) lat_max = lat;
    if (bounded) begin
      wait_count++;
      if (wait_clocks > wait_max) wait_max = wait_clocks;
    end
    if (lat_bound != 0 && (lat > lat_bound || bounded && wait_clocks > lat_bound)) begin
      kind = r.we ? "write" : "read";
      fail($sformatf(
           "%s: %s 0x%05x answered %0d clocks after acceptance, %0d after it was driven (bound %0d)",
           req_tag[id],
           kind,
           r.adr,
           lat,
           wait_clocks,
           lat_bound
           ));
    end
    accept_cycle.delete(id);
    drive_cycle.delete(id);
    drive_time.delete(id);
  endfunction

  // The one driving process.
  initial begin : drive
    int unsigned rsp_wait;
    int unsigned stall_wait;
    wb_cyc_o = 1'b0;
    wb_stb_o = 1'b0;
    wb_we_o = 1'b0;
    wb_adr_o = '0;
    wb_dat_o = '0;
    wb_sel_o = 4'hF;
    rsp_wait = 0;
    stall_wait = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        wb_cyc_o <= 1'b0;
        wb_stb_o <= 1'b0;
        continue;
      end
      cycle++;
      // The request on the bus in the cycle that ends here is taken unless stalled.
      if (wb_stb_o && !wb_stall_i) begin
        void'(req_q.pop_front());
        accept_cycle[accepted_cnt] = cycle;
        accepted_cnt++;
        stall_wait = 0;
      end else if (wb_stb_o) begin
        stall_wait++;
        if (stall_wait == StallTimeoutCycles) begin
          fail($sformatf("%s: slave stalled %0d cycles", req_tag[accepted_cnt], stall_wait));
        end
      end
      // Checked after acceptance, so a same-cycle answer is legal.
      if (wb_ack_i || wb_err_i) begin
        if (wb_ack_i && wb_err_i) begin
          fail("ACK and ERR in the same cycle");
        end
        if (done_cnt == accepted_cnt) begin
          fail("ACK or ERR without an outstanding request");
        end else begin
          int unsigned id;
          req_t        r;
          id = done_cnt;
          r  = issued[id];
          if (r.expect_err && !wb_err_i) begin
            fail($sformatf(
                 "%s: %s 0x%05x answered ACK, expected ERR",
                 req_tag[id],
                 r.we ? "write" : "read",
                 r.adr
                 ));
          end else if (!r.expect_err && wb_err_i) begin
            fail($sformatf("%s: %s 0x%05x answered ERR", req_tag[id], r.we ? "write" : "read", r.adr
                 ));
          end
          if (!r.we) begin
            rsp_dat[id] = wb_dat_i;
            rsp_err[id] = wb_err_i;
          end
          measure(id, r);
          issued.delete(id);
          req_tag.delete(id);
          done_cnt++;
        end
        rsp_wait = 0;
      end else if (done_cnt != accepted_cnt) begin
        rsp_wait++;
        if (rsp_wait == RspTimeoutCycles) begin
          fail($sformatf("%s: no answer %0d cycles after acceptance", req_tag[done_cnt], rsp_wait));
        end
      end
      if (req_q.size() != 0) begin
        if (driven_id == accepted_cnt) begin
          drive_cycle[driven_id] = cycle;
          drive_time[driven_id]  = $realtime;
          driven_id++;
        end
        wb_cyc_o <= 1'b1;
        wb_stb_o <= 1'b1;
        wb_we_o  <= req_q[0].we;
        wb_adr_o <= req_q[0].adr;
        wb_dat_o <= req_q[0].we ? req_q[0].dat : 32'h0;
      end else begin
        wb_stb_o <= 1'b0;
        wb_cyc_o <= done_cnt != accepted_cnt;
      end
    end
  end

endmodule
