// Service requests of one direction: engine requests, DMA pops and control.
interface mdh_svc_if;
  import mdh_pkg::*;
  // Engine: "channel needs service" (never refused; repeats are absorbed).
  logic                req_valid;
  logic    [ChanW-1:0] req_chan;
  // DMA: next channel to serve.
  logic                pop_valid;
  logic                pop_ready;
  logic    [ChanW-1:0] pop_chan;
  logic                pop_drop;  // popped channel is parked or in error: end it at once
  // DMA (and commands through the DMA): request-bit updates.
  logic                ctl_valid;
  logic                ctl_ready;
  svc_op_e             ctl_op;
  logic    [ChanW-1:0] ctl_chan;
  modport eng(output req_valid, output req_chan);
  modport dma(
      input pop_valid,
      input pop_chan,
      input pop_drop,
      output pop_ready,
      output ctl_valid,
      output ctl_op,
      output ctl_chan,
      input ctl_ready
  );
  modport mgr(
      input req_valid,
      input req_chan,
      output pop_valid,
      output pop_chan,
      output pop_drop,
      input pop_ready,
      input ctl_valid,
      input ctl_op,
      input ctl_chan,
      output ctl_ready
  );
endinterface
