// Transmit requests (highway -> core) and bytes (core -> highway) of every highway.
interface mdh_hwy_tx_if;
  import mdh_pkg::*;
  logic    [mdh_cfg_pkg::NumHighways-1:0]      req_valid;
  logic    [mdh_cfg_pkg::NumHighways-1:0]      req_ready;
  tx_req_t [mdh_cfg_pkg::NumHighways-1:0]      req_data;
  logic    [mdh_cfg_pkg::NumHighways-1:0]      byte_valid;
  logic    [mdh_cfg_pkg::NumHighways-1:0]      byte_ready;
  logic    [mdh_cfg_pkg::NumHighways-1:0][7:0] byte_data;
  modport hwy(
      output req_valid,
      output req_data,
      input req_ready,
      input byte_valid,
      input byte_data,
      output byte_ready
  );
  modport eng(
      input req_valid,
      input req_data,
      output req_ready,
      output byte_valid,
      output byte_data,
      input byte_ready
  );
  modport mon(input req_valid, req_data, req_ready, byte_valid, byte_data, byte_ready);
endinterface
