// Receive words of every highway, core side of the asynchronous FIFOs.
interface mdh_hwy_rx_if;
  import mdh_pkg::*;
  logic     [mdh_cfg_pkg::NumHighways-1:0] valid;
  logic     [mdh_cfg_pkg::NumHighways-1:0] ready;
  rx_word_t [mdh_cfg_pkg::NumHighways-1:0] data;
  modport hwy(output valid, output data, input ready);
  modport eng(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
