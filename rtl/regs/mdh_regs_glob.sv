// Global registers of the slave (doc/registers.rst, Global registers) and the 8-deep
// command FIFO. Read data and ERR are combinational for the access being accepted.
module mdh_regs_glob
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // Access accepted on the slave this cycle (SEL already checked).
  input logic acc_i,
  input logic we_i,
  input logic [5:0] word_i,  // byte offset [7:2]
  input logic [31:0] wdata_i,
  output logic [31:0] rdata_o,
  output logic err_o,
  output logic cmd_full_o,
  input logic [1:0] map_wr_err_i,  // map writes answered err now
  // Units.
  mdh_stream_if.src cmd,
  mdh_evq_regs_if.regs evq,
  output logic enable_o,
  output logic [mdh_cfg_pkg::NumHighways-1:0] rx_swap_req_o,
  output logic [mdh_cfg_pkg::NumHighways-1:0] tx_swap_req_o,
  input logic [mdh_cfg_pkg::NumHighways-1:0] rx_map_busy_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] tx_map_busy_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] aligned_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] clk_ok_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] fp_err_i,
  input logic [mdh_cfg_pkg::NumHighways-1:0] txf_ufl_i,
  input logic init_done_i,
  output logic [15:0] bus_timeout_o
);
  localparam int unsigned H = mdh_cfg_pkg::NumHighways;
  localparam logic [31:0] IdValue = 32'h4D44_4843;  // "MDHC"
  localparam logic [31:0] VersionValue = 32'h0000_0100;  // 0.256: pre-release
  localparam logic [31:0] CapsValue = {
    16'(mdh_cfg_pkg::NumChannels), 8'(mdh_cfg_pkg::NumSlots / 4), 8'(mdh_cfg_pkg::NumHighways)
  };
  localparam int unsigned CmdDepth = 8;

  // Word offsets of the global registers.
  typedef enum logic [5:0] {
    RegId         = 6'h00,
    RegVersion    = 6'h01,
    RegCaps       = 6'h02,
    RegCtrl       = 6'h03,
    RegStatus     = 6'h04,
    RegCmd        = 6'h05,
    RegMapSwap    = 6'h06,
    RegMapBusy    = 6'h07,
    RegHwyStatus  = 6'h08,
    RegHwyErr     = 6'h09,
    RegMapWrErr   = 6'h0A,
    RegEqBase     = 6'h0C,
    RegEqSize     = 6'h0D,
    RegEqProd     = 6'h0E,
    RegEqCons     = 6'h0F,
    RegEqLost     = 6'h10,
    RegIrqStatus  = 6'h11,
    RegIrqEnable  = 6'h12,
    RegCoalCount  = 6'h13,
    RegCoalTime   = 6'h14,
    RegBusTimeout = 6'h15
  } reg_word_e;

  logic enable_q, eq_en_q;
  logic eq_locked;
  logic [H-1:0] rx_swap_q, tx_swap_q;
  logic [H-1:0] fp_err_q, txf_ufl_q;
  logic [15:0] map_wr_err_q;
  logic [31:2] eq_base_q;
  logic [ 3:0] eq_size_q;
  logic [15:0] eq_cons_q;
  logic [ 3:0] irq_enable_q;
  logic [15:0] coal_count_q;
  logic [15:0] coal_time_q;
  logic [15:0] bus_timeout_q;

  // Write strobes, one per writable register.
  logic wr_ctrl, wr_cmd, wr_swap, wr_hwy_err, wr_eq_base, wr_eq_size, wr_eq_cons, wr_irq_status;
  logic wr_irq_enable, wr_coal_count, wr_coal_time, wr_bus_timeout;
  logic cmd_ok, cmd_push, cmd_empty;
  cmd_t cmd_wr;

  // CMD fields: OP [2:0], DIR [8], CHAN [25:16].
  function automatic logic chan_in_range(logic [RegChanW-1:0] c);
    return int'(c) < int'(mdh_cfg_pkg::NumChannels);
  endfunction

  function automatic logic [15:0] sat_add16(logic [15:0] a, logic [1:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + 17'(b);
    return sum[16] ? 16'hFFFF : sum[15:0];
  endfunction

  assign cmd_wr.op = cmd_op_e'(wdata_i[2:0]);
  assign cmd_wr.dir = wdata_i[8];
  assign cmd_wr.chan = wdata_i[16+:ChanW];
  assign cmd_ok = (wdata_i[2:0] >= 3'd1) && (wdata_i[2:0] <= 3'd5) && chan_in_range(wdata_i[25:16]);

  // The event queue moves only while the writer is off and idle.
  assign eq_locked = eq_en_q || evq.eq_busy;

  ////// Decode: read data and ERR for the offered access //////
  always_comb begin
    rdata_o = '0;
    err_o   = 1'b0;
    case (word_i)
      RegId: begin
        rdata_o = IdValue;
        err_o   = we_i;
      end
      RegVersion: begin
        rdata_o = VersionValue;
        err_o   = we_i;
      end
      RegCaps: begin
        rdata_o = CapsValue;
        err_o   = we_i;
      end
      RegCtrl: rdata_o = {30'b0, eq_en_q, enable_q};
      RegStatus: begin
        rdata_o = {29'b0, evq.eq_busy, cmd_full_o, !init_done_i};
        err_o   = we_i;
      end
      RegCmd: err_o = we_i && !cmd_ok;  // write-only: reads return 0
      RegMapSwap: rdata_o = '0;  // write-only
      RegMapBusy: begin
        rdata_o = {16'(tx_map_busy_i), 16'(rx_map_busy_i)};
        err_o   = we_i;
      end
      RegHwyStatus: begin
        rdata_o = {16'(clk_ok_i), 16'(aligned_i)};
        err_o   = we_i;
      end
      RegHwyErr: rdata_o = {16'(txf_ufl_q), 16'(fp_err_q)};
      RegMapWrErr: begin
        rdata_o = {16'b0, map_wr_err_q};
        err_o   = we_i;
      end
      RegEqBase: begin
        rdata_o = {eq_base_q, 2'b00};
        err_o   = we_i && eq_locked;
      end
      RegEqSize: begin
        rdata_o = {28'b0, eq_size_q};
        err_o   = we_i && eq_locked;
      end
      RegEqProd: begin
        rdata_o = {16'b0, evq.eq_prod};
        err_o   = we_i;
      end
      RegEqCons: rdata_o = {16'b0, eq_cons_q};
      RegEqLost: begin
        rdata_o = {16'b0, evq.eq_lost};
        err_o   = we_i;
      end
      RegIrqStatus: rdata_o = {28'b0, evq.irq_status};
      RegIrqEnable: rdata_o = {28'b0, irq_enable_q};
      RegCoalCount: rdata_o = {16'b0, coal_count_q};
      RegCoalTime: rdata_o = {16'b0, coal_time_q};
      RegBusTimeout: rdata_o = {16'b0, bus_timeout_q};
      default: err_o = 1'b1;  // unmapped
    endcase
  end

  always_comb begin
    logic wr;
    wr             = acc_i && we_i;
    wr_ctrl        = wr && (word_i == RegCtrl);
    wr_cmd         = wr && (word_i == RegCmd);
    wr_swap        = wr && (word_i == RegMapSwap);
    wr_hwy_err     = wr && (word_i == RegHwyErr);
    wr_eq_base     = wr && (word_i == RegEqBase) && !eq_locked;
    wr_eq_size     = wr && (word_i == RegEqSize) && !eq_locked;
    wr_eq_cons     = wr && (word_i == RegEqCons);
    wr_irq_status  = wr && (word_i == RegIrqStatus);
    wr_irq_enable  = wr && (word_i == RegIrqEnable);
    wr_coal_count  = wr && (word_i == RegCoalCount);
    wr_coal_time   = wr && (word_i == RegCoalTime);
    wr_bus_timeout = wr && (word_i == RegBusTimeout);
  end

  ////// Registers //////
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      eq_en_q       <= 1'b0;
      rx_swap_q     <= '0;
      tx_swap_q     <= '0;
      fp_err_q      <= '0;
      txf_ufl_q     <= '0;
      map_wr_err_q  <= '0;
      eq_base_q     <= '0;
      eq_size_q     <= 4'd4;  // smallest supported queue
      eq_cons_q     <= '0;
      irq_enable_q  <= '0;
      coal_count_q  <= '0;
      coal_time_q   <= '0;
      bus_timeout_q <= 16'd64;
    end else begin
      if (wr_ctrl) begin
        enable_q <= wdata_i[0];
        eq_en_q  <= wdata_i[1];
      end
      rx_swap_q <= wr_swap ? wdata_i[0+:H] : '0;
      tx_swap_q <= wr_swap ? wdata_i[16+:H] : '0;
      // Sticky: a new pulse wins over a clear in the same cycle.
      fp_err_q <= (fp_err_q & ~(wr_hwy_err ? wdata_i[0+:H] : '0)) | fp_err_i;
      txf_ufl_q <= (txf_ufl_q & ~(wr_hwy_err ? wdata_i[16+:H] : '0)) | txf_ufl_i;
      map_wr_err_q <= sat_add16(map_wr_err_q, map_wr_err_i);
      if (wr_eq_base) begin
        eq_base_q <= wdata_i[31:2];
      end
      if (wr_eq_size) begin
        eq_size_q <= wdata_i[3:0];
      end
      if (wr_eq_base || wr_eq_size) begin
        eq_cons_q <= '0;  // new queue: indices restart
      end else if (wr_eq_cons) begin
        eq_cons_q <= wdata_i[15:0];
      end
      if (wr_irq_enable) begin
        irq_enable_q <= wdata_i[3:0];
      end
      if (wr_coal_count) begin
        coal_count_q <= wdata_i[15:0];
      end
      if (wr_coal_time) begin
        coal_time_q <= wdata_i[15:0];
      end
      if (wr_bus_timeout) begin
        bus_timeout_q <= wdata_i[15:0];
      end
    end
  end

  assign enable_o       = enable_q;
  assign rx_swap_req_o  = rx_swap_q;
  assign tx_swap_req_o  = tx_swap_q;
  assign bus_timeout_o  = bus_timeout_q;

  ////// Event-queue registers (evq keeps the indices and status) //////
  // Strobes are combinational so the event unit updates on the same edge as these flops.
  assign evq.eq_base    = eq_base_q;
  assign evq.eq_size    = eq_size_q;
  assign evq.eq_cons    = eq_cons_q;
  assign evq.eq_en      = eq_en_q;
  assign evq.eq_cfg_wr  = wr_eq_base || wr_eq_size;
  assign evq.eq_cons_wr = wr_eq_cons;
  assign evq.coal_count = coal_count_q;
  assign evq.coal_time  = coal_time_q;
  assign evq.irq_enable = irq_enable_q;
  assign evq.irq_w1c    = wr_irq_status ? {wdata_i[3:1], 1'b0} : '0;  // EV is a level

  ////// Command FIFO //////
  assign cmd_push       = wr_cmd && cmd_ok;

  logic u_cmd_fifo_valid;
  logic [$clog2(CmdDepth + 1)-1:0] u_cmd_fifo_count;
  logic unused_u_cmd_fifo_count;
  assign unused_u_cmd_fifo_count = &{1'b0, u_cmd_fifo_count};  // full_o suffices here
  mdh_fifo #(
    .Width($bits(cmd_t)),
    .Depth(CmdDepth)
  ) u_cmd_fifo (
    .clk_i,
    .rst_ni,
    .push_i (cmd_push),
    .data_i (cmd_wr),
    .full_o (cmd_full_o),
    .pop_i  (cmd.ready),
    .valid_o(u_cmd_fifo_valid),
    .data_o (cmd.data),
    .count_o(u_cmd_fifo_count)
  );
  assign cmd_empty = !u_cmd_fifo_valid;

  assign cmd.valid = !cmd_empty;
endmodule
