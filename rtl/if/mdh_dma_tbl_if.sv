// DMA service table (held in mdh_dma_svc): entries allocated at D0, picked for
// completion at D0, retired at D1.
interface mdh_dma_tbl_if;
  import mdh_pkg::*;
  logic         [SvcEntries-1:0] valid;
  logic         [SvcEntries-1:0] done;  // transaction over: completion due
  logic                          dir                                       [SvcEntries];
  logic         [     ChanW-1:0] chan                                      [SvcEntries];
  dma_svc_ent_t                  ent;  // entry at pick_idx
  logic                          alloc;
  logic         [   SvcIdxW-1:0] alloc_idx;
  logic                          alloc_dir;
  logic         [     ChanW-1:0] alloc_chan;
  logic                          pick;
  logic         [   SvcIdxW-1:0] pick_idx;
  logic                          retire;
  logic         [   SvcIdxW-1:0] retire_idx;
  modport sched(
      input valid,
      input done,
      input dir,
      input chan,
      input ent,
      output alloc,
      output alloc_idx,
      output alloc_dir,
      output alloc_chan,
      output pick,
      output pick_idx
  );
  modport cpl(output retire, output retire_idx);
  modport svc(
      output valid,
      output done,
      output dir,
      output chan,
      output ent,
      input alloc,
      input alloc_idx,
      input alloc_dir,
      input alloc_chan,
      input pick,
      input pick_idx,
      input retire,
      input retire_idx
  );
endinterface
