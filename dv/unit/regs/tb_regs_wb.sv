// Wishbone B4 pipelined host for the register-unit test: requests queued by post(),
// driven by one process with random STB gaps; responses collected in order.
module tb_regs_wb (
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        cyc_o,
  output logic        stb_o,
  output logic        we_o,
  output logic [19:0] adr_o,
  output logic [31:0] dat_o,
  output logic [ 3:0] sel_o,
  input  logic [31:0] dat_i,
  input  logic        ack_i,
  input  logic        err_i,
  input  logic        stall_i
);
  typedef struct packed {
    logic        we;
    logic [19:0] adr;
    logic [31:0] dat;
    logic [3:0]  sel;
  } req_t;
  typedef struct packed {
    logic        err;
    logic [31:0] dat;
  } rsp_t;

  req_t reqq[$];
  rsp_t rspq[$];
  int gap_pct = 30;
  int n_posted = 0;
  int n_acc = 0;
  int n_rsp = 0;
  int outstanding = 0;
  int stall_cycles = 0;
  bit abort_req = 0;  // drop CYC once with requests outstanding (B4: abandons them)
  int n_aborted = 0;
  int n_stray = 0;
  int low_hold = 0;

  function automatic void post(bit we, bit [19:0] adr, bit [31:0] dat, bit [3:0] sel);
    reqq.push_back('{we: we, adr: adr, dat: dat, sel: sel});
    n_posted++;
  endfunction

  task automatic wait_idle();
    while (n_rsp + n_aborted < n_posted) @(posedge clk_i);
  endtask

  task automatic read(bit [19:0] adr, output bit [31:0] dat, output bit err);
    rsp_t r;
    wait_idle();
    post(1'b0, adr, '0, 4'hF);
    wait_idle();
    r   = rspq.pop_back();
    dat = r.dat;
    err = r.err;
  endtask

  task automatic write(bit [19:0] adr, bit [31:0] dat, output bit err);
    rsp_t r;
    wait_idle();
    post(1'b1, adr, dat, 4'hF);
    wait_idle();
    r   = rspq.pop_back();
    err = r.err;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cyc_o <= 1'b0;
      stb_o <= 1'b0;
      we_o  <= 1'b0;
      adr_o <= '0;
      dat_o <= '0;
      sel_o <= '0;
    end else begin
      bit acc, rsp, next_stb;
      req_t r;
      acc = stb_o && !stall_i;
      rsp = ack_i || err_i;
      if (stb_o && stall_i) stall_cycles++;
      if (acc) n_acc++;
      if (rsp && !cyc_o) begin
        // CYC was low: the cycle is abandoned and the answer ignored.
      end else if (rsp && outstanding == 0) begin
        n_stray++;  // nothing outstanding: abandoned or never requested
      end else if (rsp) begin
        rspq.push_back('{err: err_i, dat: dat_i});
        n_rsp++;
        outstanding--;
      end
      outstanding += int'(acc);
      next_stb = stb_o && stall_i;  // a stalled request stays unchanged
      if (abort_req && !next_stb && outstanding > 0) begin
        n_aborted += outstanding;
        outstanding = 0;
        abort_req = 0;
        low_hold = 2;
      end
      if (low_hold > 0) begin
        low_hold--;
        stb_o <= 1'b0;
        cyc_o <= 1'b0;
      end else if (!next_stb && reqq.size() > 0 && $urandom_range(99) >= gap_pct) begin
        r = reqq.pop_front();
        we_o  <= r.we;
        adr_o <= r.adr;
        dat_o <= r.dat;
        sel_o <= r.sel;
        next_stb = 1'b1;
      end
      if (low_hold == 0) begin
        stb_o <= next_stb;
        cyc_o <= next_stb || (outstanding > 0);
      end
    end
  end
endmodule
