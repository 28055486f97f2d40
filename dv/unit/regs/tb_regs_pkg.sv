// Testbench helpers for the register-unit test: the register map as the testbench
// reads doc/registers.rst, window-model data and error patterns.
package tb_regs_pkg;
  import mdh_pkg::*;

  localparam int H = mdh_cfg_pkg::NumHighways;
  localparam int S = mdh_cfg_pkg::NumSlots;
  localparam int C = mdh_cfg_pkg::NumChannels;

  // Window buses as the testbench numbers them.
  localparam int BRxMap = 0;
  localparam int BTxMap = 1;
  localparam int BRxCfg = 2;
  localparam int BTxCfg = 3;
  localparam int BDma = 4;

  // What one access should do, from the byte address alone.
  typedef struct {
    bit local_err;  // answered ERR by the slave itself
    bit glob;
    int word;       // global register word offset
    int nbus;       // window buses written (0..2); reads use bus0
    int bus0;
    int addr0;
    int bus1;
    int addr1;
  } acc_t;

  function automatic int log2i(int v);
    int r = 0;
    while ((1 << r) < v) r++;
    return r;
  endfunction

  // Map window: entry index h*S + s; the active copy follows the shadow entries, at
  // word offset 2^(log2 H + log2 S) (byte +0x2000 in line-card).
  function automatic acc_t decode(bit [19:0] adr, bit we, bit [3:0] sel);
    acc_t a;
    int off, hw, sl, act, ch, w, idxw;
    a = '{default: 0};
    if (sel != 4'hF) begin
      a.local_err = 1;
      return a;
    end
    if (adr < 20'h100) begin
      a.glob = 1;
      a.word = int'(adr[7:2]);
      return a;
    end
    idxw = log2i(H) + log2i(S);
    if (adr >= 20'h10000 && adr < 20'h18000) begin
      off = int'(adr[13:2]);
      act = (off >> idxw) & 1;
      hw  = (off >> log2i(S)) & ((1 << log2i(H)) - 1);
      sl  = off & (S - 1);
      if ((off >> (idxw + 1)) != 0 || hw >= H || (we && act == 1)) begin
        a.local_err = 1;
        return a;
      end
      a.nbus  = 1;
      a.bus0  = adr[14] ? BTxMap : BRxMap;
      a.addr0 = (act << idxw) | (hw << log2i(S)) | sl;
      return a;
    end
    if (adr >= 20'h40000 && adr < 20'h48000) begin
      ch = int'(adr[14:5]);
      w  = int'(adr[4:2]);
      if (ch >= C) begin
        a.local_err = 1;
        return a;
      end
      if (w == 0 || w == 1 || w == 4 || w == 5) begin
        // Pool words: engine copy and DMA copy; reads from the engine.
        a.bus0  = (w >= 4) ? BTxCfg : BRxCfg;
        a.addr0 = (ch << 1) | (w & 1);
        a.bus1  = BDma;
        a.addr1 = ((w >= 4 ? 1 : 0) << 12) | (ch << 2) | (w & 3);
        a.nbus  = we ? 2 : 1;
      end else begin
        a.nbus  = 1;
        a.bus0  = BDma;
        a.addr0 = ((w >= 4 ? 1 : 0) << 12) | (ch << 2) | (w & 3);
      end
      return a;
    end
    if (adr >= 20'h50000 && adr < 20'h54000) begin
      ch = int'(adr[13:4]);
      w  = int'(adr[3:2]);
      if (ch >= C || we || w == 3) begin
        a.local_err = 1;
        return a;
      end
      a.nbus  = 1;
      a.bus0  = BDma;
      // RX_DSTAT: dir 0 word 0; TX_DSTAT: dir 1 word 0; TX_TAIL: dir 1 word 2.
      a.addr0 = (1 << 13) | ((w == 0 ? 0 : 1) << 12) | (ch << 2) | (w == 2 ? 2 : 0);
      return a;
    end
    a.local_err = 1;
    return a;
  endfunction

  // Window models: errors at a fixed pattern of addresses, data of unwritten words.
  function automatic bit win_err(int bus, int addr);
    return ((addr * 37 + bus * 11) % 17) == 5;
  endfunction

  function automatic bit [31:0] win_default(int bus, int addr);
    return {4'(bus), 12'hA5C, 16'(addr)};
  endfunction

  // Command sequences as the plan states them: per step, a token and/or a DMA op.
  typedef struct {
    int n;
    bit [2:0] tok;
    int dma[3];  // 0 = none, else dma_op_e value
  } plan_t;

  function automatic plan_t cmd_plan(cmd_op_e op, bit dir);
    plan_t p;
    p.n   = 1;
    p.tok = '0;
    p.dma = '{0, 0, 0};
    case (op)
      CmdStart: begin
        p.tok[0] = 1;
        p.dma[0] = int'(DmaStart);
      end
      CmdStop:
      if (!dir) begin
        p.tok[0] = 1;
        p.dma[0] = int'(DmaStop);
      end else begin
        // Transmit: stop fetching, let the engine drain, then wait for the write-backs.
        p.n = 3;
        p.dma[0] = int'(DmaStop);
        p.tok[1] = 1;
        p.dma[2] = int'(DmaDrain);
      end
      CmdAbort:
      if (!dir) begin
        p.tok[0] = 1;
        p.dma[0] = int'(DmaStop);
      end else begin
        p.n = 3;
        p.dma[0] = int'(DmaQuiesce);
        p.tok[1] = 1;
        p.dma[2] = int'(DmaAbort);
      end
      CmdReset: begin
        p.n = 3;
        p.dma[0] = int'(DmaQuiesce);
        p.tok[1] = 1;
        p.dma[2] = int'(DmaClear);
      end
      CmdKick: p.dma[0] = int'(DmaKick);
      default: p.n = 0;
    endcase
    return p;
  endfunction
endpackage
