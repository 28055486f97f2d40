// A per-channel pointer mirror: written only by the pointer's owner, read by its
// peer. Read data arrive the cycle after rd_en, with a write to the same channel
// in the read's cycle forwarded.
interface mdh_mirror_if #(
  parameter type data_t = logic
) ();
  import mdh_pkg::*;
  logic              wr_en;
  logic  [ChanW-1:0] wr_chan;
  data_t             wr_data;
  logic              rd_en;
  logic  [ChanW-1:0] rd_chan;
  data_t             rd_data;
  modport owner(output wr_en, output wr_chan, output wr_data);
  modport peer(output rd_en, output rd_chan, input rd_data);
  modport store(
      input wr_en,
      input wr_chan,
      input wr_data,
      input rd_en,
      input rd_chan,
      output rd_data
  );
endinterface
