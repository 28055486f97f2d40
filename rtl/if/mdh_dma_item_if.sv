// DMA D1 item: what D0 chose (with a completion's table entry), the channel's flags
// looked up for it, and what its completion or command sets for D0.
interface mdh_dma_item_if;
  import mdh_pkg::*;
  // D0 to D1.
  logic          valid;
  dma_item_t     item;
  dma_svc_ent_t  ent;  // completing service's table entry
  logic          cont_free;  // the continuation register takes one
  // Flags of the item's channel.
  logic          halt;
  logic          kick;
  logic          abort_pend;  // transmit abort pending
  logic          err;
  logic          berr;
  // A popped channel ended at once: no service.
  logic          drop;
  // State word write: a completion's new state, or zero for a reset.
  logic          st_we;
  dma_rx_state_t rx_st_new;
  dma_tx_state_t tx_st_new;
  // Registers that D0 takes: continuation, quiesce, abort push.
  logic          cont_set;
  logic          q_set;
  logic          poke_set;
  logic          poke_chan_set;
  modport sched(
      output valid,
      output item,
      output ent,
      output cont_free,
      input cont_set,
      input q_set,
      input poke_set,
      input poke_chan_set
  );
  modport cpl(
      input valid,
      input item,
      input ent,
      input cont_free,
      output halt,
      output kick,
      output abort_pend,
      output err,
      output berr,
      output drop,
      output st_we,
      output rx_st_new,
      output tx_st_new,
      output cont_set,
      output q_set,
      output poke_set,
      output poke_chan_set
  );
  modport svc(
      input valid,
      input item,
      input halt,
      input kick,
      input abort_pend,
      input err,
      input berr,
      input drop,
      input st_we,
      input rx_st_new,
      input tx_st_new
  );
endinterface
