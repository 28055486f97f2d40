// Writes into a pool: word address, data, byte enables and the word's tag.
// The owner of the port grants by ready (the receive engine's port is always ready).
interface mdh_poolwr_if;
  import mdh_pkg::*;
  logic                 valid;
  logic                 ready;
  logic [PoolAddrW-1:0] addr;
  logic [         31:0] data;
  logic [          3:0] be;
  logic                 tag;
  modport src(output valid, output addr, output data, output be, output tag, input ready);
  modport snk(input valid, input addr, input data, input be, input tag, output ready);
endinterface
