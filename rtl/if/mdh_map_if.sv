// Engine read port of one direction's timeslot map. A request in cycle t (from
// flops) returns its entry in cycle t+2; frame_start on a request applies a
// pending swap of that highway before the read. No back-pressure.
interface mdh_map_if;
  import mdh_pkg::*;
  logic                   req_valid;
  logic       [ HwyW-1:0] req_hwy;
  logic       [SlotW-1:0] req_slot;
  logic                   req_frame_start;
  map_entry_t             rsp_entry;
  modport eng(
      output req_valid,
      output req_hwy,
      output req_slot,
      output req_frame_start,
      input rsp_entry
  );
  modport map(
      input req_valid,
      input req_hwy,
      input req_slot,
      input req_frame_start,
      output rsp_entry
  );
endinterface
