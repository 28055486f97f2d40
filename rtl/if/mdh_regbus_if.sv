// Register-window access from the slave to a unit that owns a RAM or registers.
// A request is taken when req && gnt; its answer (rvalid, rdata, err) follows
// one or more cycles later, in order, one per request (writes answer too).
interface mdh_regbus_if;
  logic        req;
  logic        we;
  logic [15:0] addr;  // word address inside the window
  logic [31:0] wdata;
  logic        gnt;
  logic        rvalid;
  logic [31:0] rdata;
  logic        err;
  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      input gnt,
      input rvalid,
      input rdata,
      input err
  );
  modport dev(
      input req,
      input we,
      input addr,
      input wdata,
      output gnt,
      output rvalid,
      output rdata,
      output err
  );
endinterface
