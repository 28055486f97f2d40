// Fenced single-beat writes into the master's fenced queue (event writes), and
// their results in push order.
interface mdh_fence_if;
  import mdh_pkg::*;
  logic            valid;
  logic            ready;
  logic [    31:0] addr;
  logic [    31:0] data;
  logic            dep_valid;  // wait until tag dep_tag has completed
  logic [TagW-1:0] dep_tag;
  logic            done_valid;  // one per accepted write, in order
  logic            done_err;  // the write got ERR (or was cancelled)
  modport src(
      output valid,
      output addr,
      output data,
      output dep_valid,
      output dep_tag,
      input ready,
      input done_valid,
      input done_err
  );
  modport snk(
      input valid,
      input addr,
      input data,
      input dep_valid,
      input dep_tag,
      output ready,
      output done_valid,
      output done_err
  );
endinterface
