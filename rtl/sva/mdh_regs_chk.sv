// Checker bound to mdh_regs: Wishbone B4 pipelined slave rules, window register-bus
// handshakes, the command stream and the response-queue bound. Simulation only.
module mdh_regs_chk #(
  parameter int unsigned NumBus   = 5,
  parameter int unsigned RspDepth = 4,
  parameter int unsigned CmdW     = 1
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 wbs_cyc_i,
  input logic                 wbs_stb_i,
  input logic                 wbs_stall_o,
  input logic                 wbs_ack_o,
  input logic                 wbs_err_o,
  input logic [   NumBus-1:0] bus_req,
  input logic [   NumBus-1:0] bus_gnt,
  input logic [   NumBus-1:0] bus_rvalid,
  input logic [   NumBus-1:0] bus_we,
  input logic [NumBus*16-1:0] bus_addr,
  input logic [NumBus*32-1:0] bus_wdata,
  input logic                 cmd_valid,
  input logic                 cmd_ready,
  input logic [     CmdW-1:0] cmd_data,
  input logic [          7:0] rq_count
);
  // Requests accepted and not yet answered; CYC low abandons them.
  logic [7:0] wb_out_q;
  logic [7:0] bus_out_q[NumBus];
  logic wb_acc, wb_rsp;

  assign wb_acc = wbs_cyc_i && wbs_stb_i && !wbs_stall_o;
  assign wb_rsp = wbs_ack_o || wbs_err_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !wbs_cyc_i) begin
      wb_out_q <= '0;
    end else begin
      wb_out_q <= wb_out_q + 8'(wb_acc) - 8'(wb_rsp);
    end
  end

  for (genvar b = 0; b < int'(NumBus); b++) begin : gen_bus
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        bus_out_q[b] <= '0;
      end else begin
        bus_out_q[b] <= bus_out_q[b] + 8'(bus_req[b] && bus_gnt[b]) - 8'(bus_rvalid[b]);
      end
    end
    // A request waits for its grant unchanged.
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bus_req[b] && !bus_gnt[b] |=> bus_req[b] && $stable(
        bus_we[b]
    ) && $stable(
        bus_addr[b*16+:16]
    ) && $stable(
        bus_wdata[b*32+:32]
    ));
    // One answer per granted request.
    a_answer_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bus_rvalid[b] |-> bus_out_q[b] != '0);
  end

  a_ack_xor_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wbs_ack_o && wbs_err_o));
  a_no_rsp_after_cyc_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wbs_cyc_i |=> !wb_rsp);
  a_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rsp |-> wb_out_q != '0);
  a_rsp_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(rq_count) <= int'(RspDepth));
  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));
endmodule
