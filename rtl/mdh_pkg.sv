// Meander-HDLC shared types and constants; sizes come from mdh_cfg_pkg.
// Field positions follow doc/registers.rst.
package mdh_pkg;
  import mdh_cfg_pkg::*;

  ////// Sizes //////
  localparam int unsigned ChanW = $clog2(NumChannels);
  localparam int unsigned HwyW = (NumHighways > 1) ? $clog2(NumHighways) : 1;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned GroupW = SlotW - 2;  // four slots per receive word
  localparam int unsigned MapAddrW = 1 + HwyW + SlotW;  // {bank, highway, slot}
  localparam int unsigned PoolWords = PoolBytes / 4;
  localparam int unsigned PoolAddrW = $clog2(PoolWords);
  localparam int unsigned PoolUnits = PoolBytes / 16;
  localparam int unsigned UnitW = $clog2(PoolUnits);
  localparam int unsigned RegionWordW = 12;  // word index inside a region (<= 4,096 words)
  localparam int unsigned LenW = 14;  // octet counts and lengths
  localparam int unsigned RingIdxW = 12;  // up to 4,096 descriptors
  localparam int unsigned TagW = 6;  // wbm sequence tags (wrap-safe for 4 outstanding + queues)
  localparam int unsigned RegChanW = 10;  // CHAN fields in registers and events
  localparam int unsigned FrameCycles = 10000;  // core cycles per 125 us line frame at 80 MHz

  ////// Highway interface //////
  typedef struct packed {
    logic [GroupW-1:0] group;
    logic              frame_start;  // group 0 of a frame
    logic              aligned;
    logic [3:0][7:0]   bytes;        // bytes[i] = slot 4*group+i, bit 0 first on the line
  } rx_word_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic             frame_start;
    logic             line_ok;      // the slot will reach the line (aligned and enabled)
    logic             fill;         // made in the core for a lane that is down: no byte
  } tx_req_t;

  ////// Timeslot map //////
  typedef struct packed {
    logic             en;
    logic [7:0]       mask;
    logic [ChanW-1:0] chan;
  } map_entry_t;

  ////// Commands //////
  typedef enum logic [2:0] {
    CmdNone  = 3'd0,
    CmdStart = 3'd1,
    CmdStop  = 3'd2,
    CmdAbort = 3'd3,
    CmdReset = 3'd4,
    CmdKick  = 3'd5
  } cmd_op_e;

  // A command, an engine token or its answer.
  typedef struct packed {
    cmd_op_e          op;
    logic             dir;   // 0 receive, 1 transmit
    logic [ChanW-1:0] chan;
  } cmd_t;

  // CMD_DONE INFO [5:4].
  typedef enum logic [1:0] {
    CmdDoneOk      = 2'd0,  // done
    CmdDoneEnded   = 2'd1,  // ended by a later abort or reset
    CmdDoneRefused = 2'd2   // a command was already held
  } cmd_result_e;

  // DMA steps of one channel and direction launched and not answered, kicks aside: a
  // launch waits while the count is full.
  localparam int unsigned CmdDmaOutW = 2;
  localparam logic [CmdDmaOutW-1:0] CmdDmaOutFull = '1;

  // Command executor state of one channel and direction (a RAM entry).
  typedef struct packed {
    cmd_op_e               run_op;    // running command, CmdNone: none
    logic [1:0]            step;      // its step
    logic                  wait_tok;  // the step waits for the engine
    logic                  wait_dma;  // ... and for the DMA
    cmd_op_e               held_op;   // held command, CmdNone: none
    logic                  tok_todo;  // the step's token is still to be launched
    logic                  dma_todo;  // ... its DMA step
    logic                  queued;    // the entry is in the launch FIFO of its direction
    logic                  tok_out;   // a token launched and not answered
    logic [CmdDmaOutW-1:0] dma_out;   // DMA steps launched and not answered
  } cmd_ent_t;

  ////// DMA commands (from the command executor) //////
  typedef enum logic [2:0] {
    DmaStart   = 3'd1,  // unpark and push
    DmaStop    = 3'd2,  // receive: report when the engine stopped and all is delivered;
                        // transmit: stop fetching new descriptors
    DmaQuiesce = 3'd3,  // park, cancel queued work, wait for the service in flight
    DmaClear   = 3'd4,  // rewrite the channel's state and its mirror, clear request bits
    DmaKick    = 3'd5,  // descriptors were given
    DmaAbort   = 3'd6,  // transmit: once the engine dropped its pool, rewind head to tail
    DmaDrain   = 3'd7   // transmit: report once the engine has stopped and every sent
                        // frame is written back
  } dma_op_e;

  typedef struct packed {
    dma_op_e          op;
    logic             dir;
    logic [ChanW-1:0] chan;
  } dma_cmd_t;

  // The one DMA step a channel and direction may have pending; a newer step (not a kick)
  // answers it, then replaces or ends it.
  typedef enum logic [1:0] {
    PendNone  = 2'd0,
    PendStop  = 2'd1,  // DmaStop
    PendDrain = 2'd2,  // DmaDrain
    PendAbort = 2'd3   // DmaAbort (transmit)
  } dma_pend_e;

  ////// Events //////
  typedef enum logic [3:0] {
    EvFrameDone  = 4'd1,
    EvRingEmpty  = 4'd2,
    EvUnderrun   = 4'd3,
    EvLost       = 4'd4,
    EvBusErr     = 4'd5,
    EvCmdDone    = 4'd6,
    EvMapSwapped = 4'd7,
    EvLoa        = 4'd8,
    EvClkLoss    = 4'd9,
    EvTxfUfl     = 4'd10,
    EvOverflow   = 4'd11
  } ev_type_e;

  typedef struct packed {
    ev_type_e            ev_type;
    logic                dir;
    logic [RegChanW-1:0] chan;       // channel, or highway for highway events
    logic [15:0]         info;
    logic                fenced;     // write only after tag fence_tag has completed
    logic [TagW-1:0]     fence_tag;
  } event_t;

  ////// Receive status word (descriptor word 1 and pool status word) //////
  localparam int unsigned StFcsErr = 16;
  localparam int unsigned StAbort = 17;
  localparam int unsigned StNonOctet = 18;
  localparam int unsigned StLenViol = 19;
  localparam int unsigned StOverrun = 20;
  localparam int unsigned StErr = 30;
  localparam int unsigned StOwn = 31;

  ////// Per-channel configuration //////
  typedef struct packed {
    logic             fcs32;
    logic             frame_ev;    // kept for read-back; the DMA acts on its own copy
    logic [LenW-1:0]  max_len;     // 0 = 16,383
    logic [UnitW-1:0] pool_base;
    logic [UnitW:0]   pool_units;  // 0 = no region
    logic [4:0]       thresh;      // words; 0 = min(16, units)
  } rx_cfg_t;

  typedef struct packed {
    logic             fcs32;
    logic             idle_ones;
    logic [3:0]       min_flags;   // 0 acts as 1
    logic [UnitW-1:0] pool_base;
    logic [UnitW:0]   pool_units;
    logic [4:0]       thresh;
  } tx_cfg_t;

  typedef struct packed {
    logic [31:3]      ring_base;
    logic [3:0]       ring_log2;
    logic             frame_ev;
    logic [UnitW-1:0] pool_base;
    logic [UnitW:0]   pool_units;
    logic [4:0]       thresh;
  } dma_cfg_t;

  ////// Receive context, by field group (doc/architecture.rst, Receive engine) //////
  typedef enum logic [1:0] {
    RxStopped = 2'd0,
    RxHunt    = 2'd1,
    RxOpen    = 2'd2
  } rx_state_e;

  typedef struct packed {logic [2:0] ones;} rx_k_t;

  typedef struct packed {
    rx_state_e  state;
    logic [6:0] hold;      // newest bit in bit 0
    logic [2:0] hold_n;
    logic       stop_req;
  } rx_l_t;

  typedef struct packed {
    logic [6:0]             octet;
    logic [2:0]             octet_n;
    logic [31:0]            crc;
    logic [LenW-1:0]        len;
    logic                   ovr;
    logic                   lv;
    logic                   wp_lap;   // toggles at each wrap of wp
    logic [RegionWordW+1:0] wp;       // word [13:2], byte [1:0]
  } rx_p_t;

  typedef struct packed {
    rx_k_t k;
    rx_l_t l;
    rx_p_t p;
  } rx_ctx_t;

  ////// Pointer mirrors //////
  typedef struct packed {
    logic stopped;
    logic lap;  // toggles at each wrap, so a full region differs from an empty one
    logic [RegionWordW-1:0] wp;  // next word to be completed
  } rx_wp_mirror_t;

  typedef struct packed {
    logic lap;
    logic [RegionWordW-1:0] rp;
  } rx_rp_mirror_t;

  typedef struct packed {logic [RegionWordW-1:0] wp;} tx_wp_mirror_t;  // words landed, in order

  typedef struct packed {
    logic                   stopped;
    logic [7:0]             sent;
    logic [RegionWordW+1:0] rp;       // byte pointer
  } tx_rp_mirror_t;

  // Transmit stage T6: what a request's context alone decides, one stage before the
  // symbol (the same-channel interlock keeps the context final from T4 on).
  typedef struct packed {
    logic [RegionWordW:0]   avail;        // words landed and not consumed, from rp's word
    logic                   start;        // a frame may start with this request
    logic [LenW-1:0]        skip_remain;  // SKIP: octets of the frame left after this step
    logic [RegionWordW+1:0] skip_rp;      // SKIP: rp after this step
    logic                   skip_freed;   // SKIP: rp leaves a word
    logic                   skip_empty;   // SKIP: the step ends the frame and empties the pool
  } tx_pre_t;

  // Words from rp to wp in a ring region of size words (wp == rp: empty).
  function automatic logic [RegionWordW:0] region_fill(
      logic [RegionWordW-1:0] wp, logic [RegionWordW-1:0] rp, logic [RegionWordW:0] size);
    logic [RegionWordW:0] diff;
    diff = (RegionWordW + 1)'(wp) - (RegionWordW + 1)'(rp);
    return (wp >= rp) ? diff : diff + size;
  endfunction

  // Service threshold in words: THRESH (0 = min(16, UNITS)), capped at half the region so a
  // request always leaves the DMA room to answer (registers.rst, THRESH). Receive also keeps
  // three words: at a close the region holds THRESH - 1 words, the partial word and the
  // status, and the next frame's first word needs two more; so 1 word in a one-unit region.
  function automatic logic [4:0] svc_thresh(logic [4:0] thresh, logic [UnitW:0] region_units,
                                            logic rx);
    logic [4:0] t;
    t = (thresh != '0) ? thresh : ((region_units >= (UnitW + 1)'(16)) ? 5'd16 : 5'(region_units));
    if (region_units != '0 && region_units < (UnitW + 1)'(8) && t > {region_units[3:0], 1'b0})
      t = {region_units[3:0], 1'b0};
    if (rx && region_units == (UnitW + 1)'(1)) t = 5'd1;
    return t;
  endfunction

  // Word pointer advanced by k words, modulo the region.
  function automatic logic [RegionWordW-1:0] region_add(
      logic [RegionWordW-1:0] w, logic [RegionWordW:0] k, logic [RegionWordW:0] size);
    logic [RegionWordW+1:0] sum;
    sum = (RegionWordW + 2)'(w) + (RegionWordW + 2)'(k);
    return (sum >= (RegionWordW + 2)'(size)) ? RegionWordW'(sum - (RegionWordW + 2)'(size))
                                             : RegionWordW'(sum);
  endfunction

  ////// Service requests //////
  typedef enum logic [2:0] {
    SvcDone     = 3'd0,  // service ended, nothing left
    SvcDoneMore = 3'd1,  // service ended, work remains: push again
    SvcPark     = 3'd2,  // ring empty: wait for a kick
    SvcError    = 3'd3,  // bus error: wait for reset
    SvcUnpark   = 3'd4,  // kick or start
    SvcClear    = 3'd5   // reset, once the channel is quiet
  } svc_op_e;

  ////// FCS //////
  localparam logic [15:0] Fcs16Good = 16'hF0B8;
  localparam logic [31:0] Fcs32Good = 32'hDEBB20E3;

  // Reflected CRC over the low n bits of data (bit 0 first), 0 <= n <= 8.
  function automatic logic [31:0] crc_update(logic [31:0] crc, logic [7:0] data, logic [3:0] n,
                                             logic fcs32);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 8; i++) begin
      if (i < int'(n)) begin
        if (fcs32) begin
          c = (c[0] ^ data[i]) ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
        end else begin
          c[15:0]  = (c[0] ^ data[i]) ? ((c[15:0] >> 1) ^ 16'h8408) : (c[15:0] >> 1);
          c[31:16] = '0;
        end
      end
    end
    return c;
  endfunction
  ////// Buffer manager and DMA internals (doc/architecture.rst, DMA engine) //////
  localparam int unsigned SvcIdxW = 2;  // 4-entry service table
  localparam int unsigned SvcEntries = 4;
  localparam int unsigned BeatW = 5;  // 0..16 words per transaction
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned SeqW = TagW - 1;  // tag = {fenced space, sequence}
  localparam int unsigned RegionW = RegionWordW + 1;  // region size in words, 0..4,096
  localparam int unsigned TxBufDepth = 32;  // transmit response buffer
  localparam int unsigned TxCreditW = $clog2(TxBufDepth) + 1;

  // Receive DMA state per channel (state RAM word; all zero = no descriptor).
  typedef struct packed {
    logic                   cur_valid;
    logic [31:2]            cur_addr;     // buffer start
    logic [RegionWordW-1:0] cur_size_w;   // SIZE in words
    logic [RegionWordW-1:0] cur_written;  // words written to the buffer
    logic                   nxt_valid;
    logic [31:2]            nxt_addr;
    logic [RegionWordW-1:0] nxt_size_w;
    logic [RingIdxW-1:0]    head;         // next descriptor index to fetch
    logic                   failed;       // the last fetch found OWN = 0
    logic                   parked;       // ... with no current descriptor: wait for a kick
    logic [RegionWordW-1:0] rp;           // next pool word to move
    logic                   rp_lap;       // toggles at each wrap of rp
  } dma_rx_state_t;

  // Transmit DMA state per channel.
  typedef struct packed {
    logic                   cur_valid;
    logic                   cur_hdr;    // header word written into the pool
    logic [31:2]            cur_addr;   // next frame word to read
    logic [LenW-1:0]        cur_cnt;    // octets before the header, words left after it
    logic                   nxt_valid;
    logic [31:2]            nxt_addr;
    logic [LenW-1:0]        nxt_len;
    logic [RingIdxW-1:0]    fetched;    // descriptors fetched (head = fetched mod ring)
    logic [RingIdxW-1:0]    returned;   // descriptors written back (tail; wb = [7:0])
    logic                   failed;
    logic                   parked;
    logic [RegionWordW-1:0] pwp;        // next pool word to fill (planned write pointer)
  } dma_tx_state_t;

  localparam int unsigned DmaStateW = ($bits(
      dma_rx_state_t
  ) > $bits(
      dma_tx_state_t
  )) ? $bits(
      dma_rx_state_t
  ) : $bits(
      dma_tx_state_t
  );
  localparam int unsigned DmaMirW = ($bits(
      rx_wp_mirror_t
  ) > $bits(
      tx_rp_mirror_t
  )) ? $bits(
      rx_wp_mirror_t
  ) : $bits(
      tx_rp_mirror_t
  );

  // What one service does (the plan chosen in D4).
  typedef enum logic [2:0] {
    PlDone   = 3'd0,  // nothing to do
    PlPark   = 3'd1,  // ring empty and no kick since
    PlFetch  = 3'd2,  // 2-beat descriptor read at the head
    PlData   = 3'd3,  // receive: pool words to the buffer; transmit: frame words to the pool
    PlWb     = 3'd4,  // transmit: write back the descriptor at the tail
    PlRewind = 3'd5   // transmit abort: head := tail
  } plan_kind_e;

  typedef struct packed {
    plan_kind_e             kind;
    logic                   skip;   // receive: read words out without bus writes
    logic                   hdr;    // transmit: header word first
    logic                   retry;  // transmit: done, but only for lack of buffer places
    logic [BeatW-1:0]       n;      // words planned
    logic [RegionWordW-1:0] avail;  // receive: words below the wp mirror at plan time
  } dma_plan_t;

  // Master work queue entry: one bus transaction (or pool-only pass).
  typedef enum logic [2:0] {
    WkRxData = 3'd0,  // pool words to the bus, ending early at a tagged word
    WkRxSkip = 3'd1,  // pool words read out, no bus beat
    WkDesc   = 3'd2,  // 2-beat descriptor read
    WkTxData = 3'd3,  // read burst into the transmit response buffer
    WkWrite  = 3'd4   // single-beat write of wdata (descriptor write-back)
  } wk_kind_e;

  typedef struct packed {
    wk_kind_e               kind;
    logic                   dir;
    logic [ChanW-1:0]       chan;
    logic [SvcIdxW-1:0]     svc;
    logic [31:2]            addr;
    logic [BeatW-1:0]       n;          // beats (pool words for receive)
    logic [3:0]             sel;
    logic [31:0]            wdata;
    logic [PoolAddrW-1:0]   pool_addr;  // receive: first word; transmit: region base
    logic [RegionWordW-1:0] pool_idx;   // transmit: region index of the first word
    logic [RegionW-1:0]     pool_size;  // transmit: region words
    logic                   hdr;        // transmit: header word before the data
    logic [LenW-1:0]        hdr_len;
  } wk_entry_t;

  // Fenced single-beat write (status write or event write).
  typedef struct packed {
    logic             from_ev;    // event unit's write: result on ev_wr, never cancelled
    logic             dir;
    logic [ChanW-1:0] chan;
    logic [31:2]      addr;
    logic [3:0]       sel;
    logic [31:0]      data;
    logic             dep_valid;
    logic [TagW-1:0]  dep_tag;
  } fen_entry_t;

  // Result of one work entry, reported when its last response is in.
  typedef struct packed {
    logic [SvcIdxW-1:0] svc;
    logic               failed;     // a beat got ERR
    logic               cancelled;  // channel in error at issue
    logic [BeatW-1:0]   beats;      // bus beats acknowledged
    logic [BeatW-1:0]   words;      // receive: pool words consumed, status word included
    logic               st_found;
    logic [31:0]        st_word;
  } wk_done_t;

  // DMA plan terms: computed in D3 from the state, configuration and mirror, and
  // registered for the choice of rule in D4 (no arithmetic on the address path there).
  typedef struct packed {
    logic                   cur_valid;
    logic                   nxt_valid;
    logic                   failed;      // the last fetch found OWN = 0, no kick since
    logic                   parked;      // ... with no current descriptor
    logic                   has_words;   // words below the wp mirror
    logic                   skip;        // no room in the buffer: read out, no bus writes
    logic [RegionWordW-1:0] avail;
    logic [BeatW-1:0]       n;           // min(16, avail, to the wrap[, room])
    logic [31:2]            fetch_addr;  // head descriptor, word 1
    logic [31:2]            data_addr;   // next buffer word
    logic [PoolAddrW-1:0]   pool_addr;   // next pool word
  } dma_rx_terms_t;

  typedef struct packed {
    logic                   wb_due;      // a sent frame's descriptor to write back
    logic                   abort_pend;  // abort pending
    logic                   stopped;     // the engine has stopped (tx rp mirror)
    logic                   cur_valid;
    logic                   nxt_valid;
    logic                   failed;
    logic                   parked;
    logic                   ring_room;   // the head may be fetched again
    logic                   start_ok;    // a frame may be read (not stopped before its header)
    logic                   hdr;         // header word first
    logic                   retry_ok;    // words to read and room for them: only credit lacks
    logic [BeatW-1:0]       n;           // min(16, left, free - hdr, to the wrap), before credit
    logic [31:2]            wb_addr;     // tail descriptor, word 1
    logic [31:2]            fetch_addr;  // head descriptor, word 1
    logic [31:2]            cur_addr;
    logic [PoolAddrW-1:0]   pool_addr;   // region base
    logic [RegionWordW-1:0] pwp;
    logic [RegionW-1:0]     size;
    logic [LenW-1:0]        cur_cnt;
  } dma_tx_terms_t;

  localparam int unsigned DmaTermsW = ($bits(
      dma_rx_terms_t
  ) > $bits(
      dma_tx_terms_t
  )) ? $bits(
      dma_rx_terms_t
  ) : $bits(
      dma_tx_terms_t
  );

  // DMA service table entry: the state word and plan of one service, then its results.
  typedef struct packed {
    logic [DmaStateW-1:0] state;
    dma_cfg_t             cfg;
    logic [DmaMirW-1:0]   mir;
    dma_plan_t            plan;
    wk_done_t             res;
    logic [31:0]          desc0;
    logic [31:0]          desc1;
    logic [TagW-1:0]      wtag;
  } dma_svc_ent_t;

  // DMA pipeline item (D0 chooses one a cycle).
  typedef enum logic [2:0] {
    ItCpl   = 3'd0,  // a service's completion
    ItSvc   = 3'd1,  // a popped channel: new service
    ItCmd   = 3'd2,  // command from the executor
    ItSw    = 3'd3,  // register access
    ItFerr  = 3'd4,  // status write got ERR: post BUS_ERR
    ItQdone = 3'd5,  // quiesce complete
    ItPoke  = 3'd6   // second step of a transmit abort: push the channel
  } dma_item_e;

  typedef struct packed {
    dma_item_e          kind;
    logic               dir;
    logic [ChanW-1:0]   chan;
    logic [SvcIdxW-1:0] svc;
    logic               drop;      // popped channel parked or in error
    dma_op_e            op;        // command, or the quiesce answered
    logic               sw_we;
    logic [15:0]        sw_addr;
    logic [31:0]        sw_wdata;
  } dma_item_t;

  // DMA request-bit op for the buffer manager.
  typedef struct packed {
    logic             dir;
    svc_op_e          op;
    logic [ChanW-1:0] chan;
  } dma_ctl_t;

  // Outstanding table slot of the master: one transaction from its start until its
  // last response; it keeps the queued entry so that it can be issued again.
  typedef struct packed {
    logic                   fenced;
    logic                   from_ev;
    wk_kind_e               kind;
    logic                   dir;
    logic [ChanW-1:0]       chan;
    logic [SvcIdxW-1:0]     svc;
    logic [31:2]            adr;         // first beat
    logic [BeatW-1:0]       n;           // beats (receive: pool words)
    logic [3:0]             sel;
    logic [31:0]            wdata;
    logic [PoolAddrW-1:0]   pool_base;   // receive: first pool word; transmit: region base
    logic                   reiss;       // to be issued again from its first beat
    logic [BeatW-1:0]       acc;         // beats accepted by the slave
    logic [BeatW-1:0]       ack;         // responses received
    logic                   issue_done;  // no further beat will be offered
    logic                   failed;
    logic                   cancelled;
    logic [BeatW-1:0]       words;       // receive: pool words consumed
    logic                   st_found;
    logic [31:0]            st_word;
    logic                   hdr_pend;    // transmit: header not yet pushed
    logic [LenW-1:0]        hdr_len;
    logic [RegionWordW-1:0] pool_idx;    // transmit: next region index to fill
    logic [RegionW-1:0]     pool_size;
    logic [BeatW-1:0]       planned;     // transmit: buffer words reserved
    logic [BeatW-1:0]       pushed;
  } wbm_slot_t;

  // Transmit response buffer word.
  typedef struct packed {
    logic [ChanW-1:0]       chan;
    logic [PoolAddrW-1:0]   addr;
    logic [RegionWordW-1:0] next_idx;  // tx wp mirror value once this word has landed
    logic                   tag;
    logic [31:0]            data;
  } txb_word_t;

  ////// Transmit context (doc/architecture.rst, Transmit engine) //////
  typedef enum logic [2:0] {
    TxStopped = 3'd0,
    TxIdle    = 3'd1,
    TxData    = 3'd2,
    TxFcs     = 3'd3,
    TxClose   = 3'd4,
    TxSkip    = 3'd5
  } tx_state_e;

  typedef struct packed {
    tx_state_e              state;
    logic [16:0]            acc;        // line bits not yet sent, oldest in bit 0
    logic [4:0]             acc_n;
    logic [2:0]             ones;       // ones run of the stuffed stream
    logic [31:0]            crc;
    logic [3:0]             flags;      // flags sent since the last frame's data
    logic [LenW-1:0]        remain;     // octets left, or the next frame's length
    logic                   hdr_ok;     // remain holds the next frame's length
    logic [2:0]             fcs_n;      // FCS octets left to send
    logic [RegionWordW+1:0] rp;         // word [13:2], byte [1:0] in the region
    logic [7:0]             sent;       // frames sent (or aborted), mirrored for the DMA
    logic                   stop_req;
    logic                   abort_req;
    logic                   flag_tail;  // the accumulator holds the rest of a closing flag
  } tx_ctx_t;

  ////// Configuration words (registers.rst) decoded for the engines //////
  localparam logic [31:0] RxCfgMask = 32'h3FFF_0003;  // FCS32, FRAME_EV, MAX_LEN
  localparam logic [31:0] TxCfgMask = 32'h0000_00F7;  // FCS32, FRAME_EV, IDLE_ONES, MIN_FLAGS
  localparam logic [31:0] PoolMask = 32'h07DF_FFFF;  // BASE, UNITS, THRESH

  function automatic rx_cfg_t rx_cfg_decode(logic [63:0] raw);
    rx_cfg_t c;
    c.fcs32 = raw[0];
    c.frame_ev = raw[1];
    c.max_len = raw[29:16];
    c.pool_base = raw[32+:UnitW];
    c.pool_units = raw[32+10+:UnitW+1];
    c.thresh = raw[32+22+:5];
    return c;
  endfunction

  function automatic tx_cfg_t tx_cfg_decode(logic [63:0] raw);
    tx_cfg_t c;
    c.fcs32 = raw[0];
    c.idle_ones = raw[2];
    c.min_flags = raw[7:4];
    c.pool_base = raw[32+:UnitW];
    c.pool_units = raw[32+10+:UnitW+1];
    c.thresh = raw[32+22+:5];
    return c;
  endfunction
endpackage
