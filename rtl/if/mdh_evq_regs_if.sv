// Event-queue registers between the slave (mdh_regs) and the event unit (mdh_evq).
interface mdh_evq_regs_if;
  logic [31:2] eq_base;
  logic [ 3:0] eq_size;  // log2 of entries
  logic [15:0] eq_cons;
  logic        eq_en;  // CTRL.EQ_EN: 0 writes no event (each counts in EQ_LOST)
  logic        eq_cfg_wr;  // EQ_BASE or EQ_SIZE written: clear the indices
  logic        eq_cons_wr;  // EQ_CONS written: restart the coalescing timer
  logic [15:0] coal_count;
  logic [15:0] coal_time;
  logic [ 3:0] irq_enable;
  logic [ 3:0] irq_w1c;  // pulse: IRQ_STATUS bits written with 1
  logic [15:0] eq_prod;
  logic [15:0] eq_lost;
  logic [ 3:0] irq_status;
  logic        eq_busy;  // STATUS.EQ_BUSY: an event write is outstanding
  modport regs(
      output eq_base, eq_size, eq_cons, eq_en, eq_cfg_wr, eq_cons_wr, coal_count, coal_time,
               irq_enable, irq_w1c,
      input eq_prod, eq_lost, irq_status, eq_busy
  );
  modport evq(
      input eq_base, eq_size, eq_cons, eq_en, eq_cfg_wr, eq_cons_wr, coal_count, coal_time,
              irq_enable, irq_w1c,
      output eq_prod, eq_lost, irq_status, eq_busy
  );
endinterface
