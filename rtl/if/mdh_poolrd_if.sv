// Reads from a pool: a request taken when valid && ready returns data and tag
// two cycles later (rvalid), in order.
interface mdh_poolrd_if;
  import mdh_pkg::*;
  logic                 valid;
  logic                 ready;
  logic [PoolAddrW-1:0] addr;
  logic                 rvalid;
  logic [         31:0] rdata;
  logic                 rtag;
  modport src(output valid, output addr, input ready, input rvalid, input rdata, input rtag);
  modport snk(input valid, input addr, output ready, output rvalid, output rdata, output rtag);
endinterface
