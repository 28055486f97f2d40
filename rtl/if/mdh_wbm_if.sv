// Between the DMA service pipeline and its Wishbone master (mdh_wbm): work and
// fenced pushes with their tags, results, read data, error bits, transmit buffer.
interface mdh_wbm_if;
  import mdh_pkg::*;
  // Work queue push; wk_tag is the tag the entry gets. Never refused (the DMA
  // has at most SvcEntries transactions in flight).
  logic                                                   wk_valid;
  wk_entry_t                                              wk;
  logic       [   TagW-1:0]                               wk_tag;
  // Fenced push from the DMA (status writes); fen_free counts free entries.
  logic                                                   fen_valid;
  fen_entry_t                                             fen;
  logic       [   TagW-1:0]                               fen_tag;
  logic       [        3:0]                               fen_free;
  // Work entry retired (last response in, or cancelled).
  logic                                                   done_valid;
  wk_done_t                                               done;
  // Descriptor read data, word idx of the entry of service svc.
  logic                                                   desc_valid;
  logic       [SvcIdxW-1:0]                               desc_svc;
  logic                                                   desc_idx;
  logic       [       31:0]                               desc_data;
  // A DMA fenced write got ERR (BUS_ERR kind 2 is posted by the DMA).
  logic                                                   ferr_valid;
  logic                                                   ferr_ready;
  logic                                                   ferr_dir;
  logic       [  ChanW-1:0]                               ferr_chan;
  // ERR on a channel's write or read: set its error bit now.
  logic                                                   err_set;
  logic                                                   err_set_dir;
  logic       [  ChanW-1:0]                               err_set_chan;
  // Per-channel error bits, [0] receive, [1] transmit: entries are cancelled at issue.
  logic       [        1:0][mdh_cfg_pkg::NumChannels-1:0] err_bits;
  // Quiesce: is any entry of {q_dir, q_chan} queued or outstanding?
  logic                                                   q_dir;
  logic       [  ChanW-1:0]                               q_chan;
  logic                                                   q_busy;
  // Transmit read data into the response buffer: header word then data word,
  // both in one cycle when present; commit closes the open words (this
  // cycle's included), discard drops them; txb_unres returns unused reservations.
  logic                                                   txb_hdr_valid;
  txb_word_t                                              txb_hdr;
  logic                                                   txb_dat_valid;
  txb_word_t                                              txb_dat;
  logic                                                   txb_commit;
  logic                                                   txb_discard;
  logic       [  BeatW-1:0]                               txb_unres;
  // BUS_TIMEOUT register: clocks of silence after an ERR before the cycle is
  // abandoned (0 = never).
  logic       [       15:0]                               bus_timeout;

  // The DMA's units: scheduler, completion stage, service pipeline; the DMA's top
  // drives the transmit buffer and bus_timeout.
  modport dma_sched(
      input fen_free,
      input ferr_valid,
      output ferr_ready,
      input ferr_dir,
      input ferr_chan,
      output q_dir,
      output q_chan,
      input q_busy
  );
  modport dma_cpl(
      output fen_valid,
      output fen,
      input fen_tag,
      input err_set,
      input err_set_dir,
      input err_set_chan,
      output err_bits
  );
  modport dma_svc(
      output wk_valid,
      output wk,
      input wk_tag,
      input done_valid,
      input done,
      input desc_valid,
      input desc_svc,
      input desc_idx,
      input desc_data
  );
  modport wbm(
      input wk_valid,
      input wk,
      output wk_tag,
      input fen_valid,
      input fen,
      output fen_tag,
      output fen_free,
      output done_valid,
      output done,
      output desc_valid,
      output desc_svc,
      output desc_idx,
      output desc_data,
      output ferr_valid,
      input ferr_ready,
      output ferr_dir,
      output ferr_chan,
      output err_set,
      output err_set_dir,
      output err_set_chan,
      input err_bits,
      input q_dir,
      input q_chan,
      output q_busy,
      output txb_hdr_valid,
      output txb_hdr,
      output txb_dat_valid,
      output txb_dat,
      output txb_commit,
      output txb_discard,
      output txb_unres,
      input bus_timeout
  );
endinterface
