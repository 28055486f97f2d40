Meander-HDLC architecture
=========================

Meander-HDLC terminates HDLC on the timeslots of TDM highways: it maps
timeslots (Nx64 or Nx56) to channels, frames and checks HDLC per channel, and
moves frames between per-channel descriptor rings in host memory and the
lines. This document is the map the RTL and the testbench are built from.
Register and host-memory formats are in ``registers.rst``; the test plan is in
``verification.rst``.

.. contents::
   :local:
   :depth: 2

Top level
---------

Block diagram
~~~~~~~~~~~~~

::

   hw_clk_i[h] hw_fp_i[h] hw_rxd_i[h] hw_txd_o[h]       (one set per highway, own clock)
        |         |          |           ^
   +----v---------v----------v-----------+-----------+
   | mdh_hwy  x NumHighways              (hw_clk[h])  |  shifters, frame-pulse check
   |   rx shifter -> 4-slot word         tx shifter   |
   +------|------------------------------^----|-------+
   =======|== mdh_afifo (Gray) ==========|====|============ clock boundary
          | rx word                 tx byte  | tx request
   +------v------------+       +------------+-v-----------+
   | mdh_rx_engine     |       | mdh_tx_engine            |   core clk_i, 80 MHz
   |  R0 arb/unpack    |<-map->|  T0 arb                  |
   |  R1..R6 pipeline  |  rx   |  T1..T9 pipeline         |
   |  ctx RAM 1024     | mdh_  |  ctx RAM 1024            |
   +---|-----------|---+ tsmap +--^------------|----------+
       | pool wr   | req/ev      | pool rd    | ev
   +---v-----------v-------------+------------v-----------+
   | mdh_bufmgr: rx pool 16 KB, tx pool 16 KB, tags,      |
   |   pointer mirrors, service-request queues (rx, tx)   |
   +---|-----------------------------^--------------------+
       | service req, pool rd        | pool wr, service req
   +---v-----------------------------+--------------------+
   | mdh_dma: rx and tx services, descriptor state RAMs   |
   |   mdh_wbm: work queue + fenced queue, 4 outstanding  |---> wbm_* (WB B4 pipelined master)
   +---|-------------------------------------------------+
       | event requests (with fence tags)
   +---v------------------------------------------------+
   | mdh_regs: WB slave, config RAMs, commands          |<--- wbs_* (WB B4 pipelined slave)
   | mdh_evq: event staging, host event queue, irq      |---> irq_o
   +----------------------------------------------------+

``mdh_tsmap`` holds two map RAMs, one per direction; each has its own read
port user (receive or transmit engine) and its own swap logic.

Configurations
~~~~~~~~~~~~~~

Two configurations ship. Sizes live in one package, ``mdh_cfg_pkg``, with one
source file per configuration; the file list picks the file, so every module
sees the same constants and no module has a parameter that can disagree with
another. This replaces conditional compilation: the selection is made once, by
the file list, as the directives of *A simple VHDL preprocessor* (section
"Usage") do for VHDL.

=====================  ======================  =====================
Constant               line-card               minimal
=====================  ======================  =====================
``NumHighways``        16                      2
``NumSlots``           128                     32
``NumChannels``        1,024                   8
Bit clock              8.192 MHz               2.048 MHz
Map entries per copy   2,048                   64
``PoolBytes`` (each)   16,384                  2,048
Pool units (16 B)      1,024                   128
File list              ``rtl/mdh_linecard.f``  ``rtl/mdh_minimal.f``
=====================  ======================  =====================

Each ``.f`` list names the configuration package, the common RTL and one RAM
body directory: ``rtl/ram/behav`` for simulation and lint, ``rtl/ram/sg13g2``
(IHP macros, flop arrays for small RAMs) for synthesis. Checker modules and
their bind file are in ``rtl/mdh_sva.f``, never in synthesis.

Flat ports of ``mdh_top``
~~~~~~~~~~~~~~~~~~~~~~~~~

H = ``NumHighways``. All Wishbone signals are in the core clock domain.

==================  ======  ===  ============  =========================================
Port                Width   Dir  Domain        Meaning
==================  ======  ===  ============  =========================================
``clk_i``           1       in   core          80 MHz core and Wishbone clock
``rst_ni``          1       in   async         active-low reset, synchronised inside
``hw_clk_i``        H       in   hw[h]         bit clock of highway h
``hw_fp_i``         H       in   hw[h]         frame pulse, active high, one bit wide
``hw_rxd_i``        H       in   hw[h]         receive data, sampled on rising edge
``hw_txd_o``        H       out  hw[h]         transmit data, launched on rising edge
``wbs_cyc_i``       1       in   core          slave: bus cycle
``wbs_stb_i``       1       in   core          slave: request strobe
``wbs_we_i``        1       in   core          slave: write
``wbs_adr_i``       20      in   core          slave: byte address, [1:0] ignored
``wbs_dat_i``       32      in   core          slave: write data
``wbs_sel_i``       4       in   core          slave: byte lanes (must be 4'hF)
``wbs_dat_o``       32      out  core          slave: read data
``wbs_ack_o``       1       out  core          slave: acknowledge
``wbs_err_o``       1       out  core          slave: error (see registers.rst)
``wbs_stall_o``     1       out  core          slave: stall
``wbm_cyc_o``       1       out  core          master: bus cycle
``wbm_stb_o``       1       out  core          master: request strobe
``wbm_we_o``        1       out  core          master: write
``wbm_adr_o``       32      out  core          master: byte address, [1:0] = 0
``wbm_dat_o``       32      out  core          master: write data
``wbm_sel_o``       4       out  core          master: byte lanes
``wbm_dat_i``       32      in   core          master: read data
``wbm_ack_i``       1       in   core          master: acknowledge
``wbm_err_i``       1       in   core          master: error
``wbm_stall_i``     1       in   core          master: stall
``irq_o``           1       out  core          interrupt, level, active high
==================  ======  ===  ============  =========================================

Host memory is little-endian: byte n of a frame is in lane ``n mod 4`` of the
word at ``buffer + 4*floor(n/4)``.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

Every unit boundary is a SystemVerilog interface with modports; interfaces hold
no logic and no clock. ``src`` drives, ``snk`` receives, ``mon`` observes (for
checkers).

=======================  ==========================  ===========================================
Interface                From -> to                  What crosses
=======================  ==========================  ===========================================
``mdh_stream_if``        generic valid/ready         typed payload (used by the rows below)
``rx_word``              afifo -> rx_engine          {slot group, frame start, aligned, 4 bytes}
``tx_req``/``tx_byte``   afifo <-> tx_engine         {slot, frame start, line_ok} / {byte}
``mdh_map_if``           tsmap <-> engine            read {hwy, slot} -> {chan, mask, en}; swap
``mdh_poolwr_if``        engine/dma -> bufmgr        {addr, data, byte enable, tag}
``mdh_poolrd_if``        engine/dma <-> bufmgr       {addr} -> {data, tag}, 2-cycle latency
``mdh_ptr_if``           owner -> bufmgr mirror      {chan, pointer} writes; reads by the peer
``mdh_svcreq_if``        engine/dma -> bufmgr        {chan, kind}: data, frame end, done, park
``mdh_svc_if``           bufmgr -> dma               {dir, chan} popped service request
``mdh_wbm_if``           dma/evq -> wbm              work entry / fenced entry / response
``mdh_dma_item_if``      dma_sched -> cpl, svc       D1 item and its table entry; flags; D0 sets
``mdh_dma_tbl_if``       dma_sched/cpl <-> svc       service table: allocate, pick, release, entry
``mdh_ev_if``            any unit -> evq             {type, dir, chan, info, fence tag}
``mdh_cmd_if``           regs -> engines, dma        {op, dir, chan}; completion back
``mdh_cfgrd_if``         engine/dma <-> regs         per-channel configuration RAM read
=======================  ==========================  ===========================================

Clocks, resets and crossings
----------------------------

Domains: ``clk_i`` (core, both Wishbone ports) and one ``hw_clk_i[h]`` per
highway, all mutually asynchronous. ``rst_ni`` is asserted asynchronously and
released through ``mdh_rst_sync`` in each domain (two flops, synchronous
release); every flop then uses a synchronous reset. Control flops are reset;
RAM contents are initialised by a sweep (below), never by initial values.

================================  ===================  ===============================
Crossing                          Wrapper              Notes
================================  ===================  ===============================
rst_ni -> core, -> each hw[h]     ``mdh_rst_sync``     async assert, sync release
highway reset hw[h] -> core       ``mdh_sync_2ff``     ``lane_up``: core halves wait
rx word hw[h] -> core             ``mdh_afifo``        depth 4, Gray pointers
tx request hw[h] -> core          ``mdh_afifo``        depth 4
tx byte core -> hw[h]             ``mdh_afifo``        depth 4
aligned status hw[h] -> core      ``mdh_sync_2ff``     level, also carried in rx words
force-hunt core -> hw[h]          ``mdh_sync_2ff``     level, set while CLK_LOSS
================================  ===================  ===============================

The FIFO pointers are the only multi-bit crossings; each is Gray coded and goes
through ``mdh_sync_2ff``. Constraints (``syn/mdh_top.sdc``): one clock per
highway, asynchronous to the other highways; every path between ``clk`` and a
highway clock, each way, has ``set_max_delay`` of one core period with clock
latency ignored (Gray bits cannot skew past one sample, FIFO storage settles
before the pointer that announces it) and no hold check; ``set_false_path``
only into the first flop of the level synchronizers (``lane_up``, status,
enable and force-hunt) and from ``rst_ni``.

Reset of the crossings. A highway half is reset by its lane's ``hw_rst_n``
(the ``mdh_rst_sync`` output: an asynchronously reset flop, so it is 0 from the
moment ``rst_ni`` falls, with or without a bit clock, and rises two bit-clock
edges after ``rst_ni`` is high; those two edges reset the lane's flops). The
core side sees ``lane_up`` = ``hw_rst_n`` through an ``mdh_sync_2ff`` and holds
its halves of the three FIFOs, the status synchronizer and the pulse
detectors in reset until ``lane_up`` = 1. So both halves of every crossing
start from the empty state whatever order the clocks start in, and no half is
read before the other was reset.

Rules for integrators: assert ``rst_ni`` at power-up for at least two core
clocks with ``clk_i`` running. Highway clocks may start before, during or
after reset, and may stop and return at any time. A highway whose clock never
starts reads ``CLK_OK`` = 0, raises no CLK_LOSS, and its channels behave as on
a highway that is not aligned (the down-lane stream below). One whose clock
runs long enough to bring the lane up and stops before its first word raises
CLK_LOSS after ``ClkLossCycles`` like any stopped clock (Highway interface,
Receive). After a stopped clock returns, one transmit byte prefetched before
the stop may go out in the first two bit times; the highway is in HUNT then.

Down-lane stream. While a lane is down (``lane_up`` = 0) or in CLK_LOSS, the
core side of the lane generates its stream itself at the configuration's
nominal rate (``mdh_hwy_fill``, one per highway): a receive word of four 0xFF
bytes with ``aligned`` = 0 every 32 bit times and a transmit request with
``line_ok`` = 0 and ``fill`` = 1 every 8 bit times. One counter in the bank
adds ``NumSlots`` per core clock and ticks each time it passes 10,000 (one
125 us frame at 80 MHz), so requests come every 78 or 79 cycles in line-card
(312 or 313 in minimal) and words every 312 or 313 (1,250); a waiting item
holds its lane's counter, so the rate never exceeds the nominal one. All down
lanes tick in the same cycle: the in-phase case of the prefetch budget. The transmit engine handles a fill request as any request whose
slot misses the line and pushes no byte for it. So on a highway without a
clock, open receive frames close with ABORT, transmit frames end by the
line-down rules, stops and aborts complete, and map swaps complete at the
generated frame starts. Real words that arrive during CLK_LOSS are dropped,
except the first with ``aligned`` = 0, which ends CLK_LOSS (the lane has seen
force-hunt by then); the watchdog counts real words only; the generated stream
of a direction ends at its first real item, and a real request replaces a
generated one still waiting, so it is never delayed. During CLK_LOSS
generated requests start again only after seven timeslots without a real one
(a clock that returns briefly and stops again). With ``TxEnable`` = 0 no
requests are generated.

Reset sweep: after reset the core clears, one address per cycle and all RAMs
in parallel, the receive and transmit map RAMs (every entry disabled), the
context RAMs (STOPPED), the pointer mirrors (0), the DMA state RAMs (no
descriptor) and the configuration RAMs (``UNITS`` = 0, which means no region).
It takes ``2*NumHighways*NumSlots`` = 4,096 cycles (51 us) in line-card. Until
it ends the engines drop input, ``STATUS.INIT_BUSY`` = 1 and the slave stalls
accesses to RAM-backed windows. Every channel leaves reset STOPPED in both
directions, so software configures it before its first start.

Highway interface (``mdh_hwy``)
-------------------------------

Job. One instance per highway in its bit-clock domain: receive shifter,
transmit shifter, frame-pulse check, and the three FIFOs to the core.

Line conventions. The frame pulse is high for one bit clock and is sampled on
the rising edge at which the first bit of timeslot 0 is sampled. Receive data is
sampled on the rising edge; transmit data is launched on the rising edge and
held for one bit (the framer samples it on the falling edge). Bit 0 of
timeslot 0 goes out on the rising edge at which the frame pulse is sampled, so
receive and transmit frames are aligned bit for bit at the block's pins.

Bit rates. A frame is ``8*NumSlots`` bit clocks from pulse to pulse; the block
needs no fixed rate. Line-card runs 128 slots at 8.192 MHz (8 kHz frames).
Minimal runs 32 slots at 2.048 MHz for 8 kHz frames, and its two highways also
run at up to 8.192 MHz (32 kHz frames): four times the byte rate of 64 slots is
256 bytes per 125 us, an eighth of line-card's load, and the transmit prefetch
budget below is that of two highways instead of sixteen. The tests run minimal
at 2.048 MHz only. Bit 0 of a
timeslot byte inside the block is the first bit on the line (the telecom
"bit 1"). Mask bit i selects line bit i, so Nx56 (the first seven bits, bit 8 is
robbed) is mask ``0x7F``.

Frame-pulse check. A bit counter 0..8*NumSlots-1 flywheels. A frame (count 0
to the next count 0) is *bad* if it had no pulse at count 0 or any pulse
elsewhere; one flag per frame, judged at count 0, so a slip of one bit is one
bad frame, not two.

==========  ==========================================  ===========================
State       At count 0 (end of a frame), or on a pulse  Next
==========  ==========================================  ===========================
HUNT        pulse                                       CONFIRM, counter := 0
CONFIRM     frame good                                  ALIGNED (ALIGN event)
CONFIRM     pulse elsewhere                             CONFIRM, counter := 0
CONFIRM     no pulse at count 0                         HUNT
ALIGNED     frame good                                  ALIGNED, bad := 0
ALIGNED     frame bad (misplaced pulses are ignored)    bad += 1
ALIGNED     bad reaches 3                               HUNT (LOA event)
any         force-hunt from the core                    HUNT
==========  ==========================================  ===========================

A single early, late or missing pulse costs nothing (flywheel); three bad
frames in a row declare loss of alignment, as line framers do for frame
alignment signals. The state crosses to the core in the receive words (field
``aligned``) and through a synchronised level.

Receive. The shifter assembles each timeslot byte (line bit 0 in bit 0) and
packs four timeslots into one word ``{group, frame_start, aligned, byte[4]}``
(``group`` = slot/4) written to the receive FIFO once per four timeslots
(3.9 us). Packing cuts FIFO writes and pointer toggles by four; the core
unpacks a word into four bytes on consecutive cycles, which is why a channel
on adjacent timeslots meets itself on consecutive cycles and the receive
pipeline forwards at every distance. While not ALIGNED the shifter keeps the
flywheel running and substitutes 0xFF for every byte: each channel on the
highway then sees seven ones, aborts its frame in flight (reported with ABORT)
and hunts; words keep flowing, so receive swaps still happen. If the bit clock
stops, nothing arrives; the core's per-highway watchdog (armed when ``lane_up``
rises, that is once the bit clock has run: a highway left unclocked stays down;
a framer that starts late sends its first word within two word times of
``lane_up``, well inside the limit) counts core cycles without a word, and
after ``ClkLossCycles`` (2,048 cycles = 25.6 us in line-card, 8,192 = 102 us in
minimal, more than four word times in each) raises CLK_LOSS once and drives
force-hunt, so when the clock returns the highway starts in HUNT and its first
words are 0xFF, which aborts the frames left open; the first word clears
CLK_LOSS. The highway counts as not aligned during CLK_LOSS: if it was ALIGNED,
LOA with ``INFO`` = 1 is posted too; CLK_LOSS on a highway in HUNT or CONFIRM
(also one never aligned since reset) is no loss of alignment, so it posts
CLK_LOSS only and leaves ``IRQ_STATUS.LOA`` alone. ``CLK_OK`` is 1 once a word
has arrived since reset, outside CLK_LOSS. Meanwhile the down-lane stream
(Clocks, resets and crossings) feeds the engines, so frames open on that
highway close and swaps complete.

Transmit. At bit 0 of timeslot s the highway pushes a request ``{slot = s+1
mod NumSlots, frame_start = (s+1 == 0)}`` into the request FIFO and, at the
edge that launches bit 0 of slot s+1, loads the head of the byte FIFO into the
output shifter (a mux at 8 MHz, no extra flop stage). Requests follow the flywheel whether or not the highway is ALIGNED, so
the engine and transmit swaps keep running; while not ALIGNED the popped bytes
are discarded and the line sends all ones. A missing byte is a transmit FIFO
underflow: the slot is sent as 0xFF and TXF_UFL is reported (an internal timing
fault; an assertion forbids it while ALIGNED). When the counter jumps (a new
alignment in CONFIRM), the highway stops requesting and discards arriving bytes
until requests minus bytes is zero (at most two bytes, 2 us), then resumes
requests at the current slot + 1, so a byte fetched for the old phase never
lands in a slot of the new one. ALIGNED is entered only with that count at
zero.

Transmit prefetch budget (line-card, worst case, all 16 highways request in the
same cycle):

==========================================================  =========
Step                                                        Time
==========================================================  =========
request written at bit 0 of slot s                          0
write pointer through 2 core flops + 1 edge uncertainty     37.5 ns
T0 round-robin among 16 highways (registered grant, +1)     212.5 ns
T2 interlock behind an older request of the same channel    87.5 ns
T0..T9 pipeline, 10 cycles                                  125 ns
byte FIFO write pointer through 2 bit-clock flops + 1 edge  366 ns
**sum**                                                     **829 ns**
needed at the edge launching slot s+1 (8 bit periods)       976 ns
margin                                                      147 ns
==========================================================  =========

The core budget inside this is 36 cycles (450 ns); one interlock wait gives
17 + 7 + 10 = 34. Command tokens enter T0 only in a cycle with no highway
request pending, but they can sit in the 4-deep hold buffer between requests:
three channels whose tokens each meet their own channel's request chain three
waits, and the core part becomes 44 cycles (550 ns): 954 ns against 976 ns,
a margin of 23 ns, the worst case of this budget (it needs three commands
written within a few cycles of three requests of their channels). Minimal runs
at a quarter of the bit rate and has four times the margin. An assertion (no TXF underflow while ALIGNED)
checks it in every test, including tests with all 16 highways in phase.

Timeslot map (``mdh_tsmap``)
----------------------------

Job. For each direction, one RAM of ``2 * NumHighways * NumSlots`` entries
``{en, mask[7:0], chan}`` (19 bits in line-card): bank b, highway h, slot s at
address ``{b, h, s}``. A per-highway flop ``active_bank[h]`` selects the
active copy; the other bank is the shadow.

Software writes and reads the shadow through the map window (registers.rst);
the active copy is readable for debug. A write to ``MAP_SWAP`` sets
``swap_pending[h]`` for the chosen highways and direction.

Swap. Receive: when the receive engine unpacks the first byte of a word with
``frame_start`` from highway h and ``swap_pending[h]`` is set, it flips
``active_bank[h]`` before that byte's map read. Transmit: the same on the
request with ``frame_start``. The swap therefore lands exactly between the last
slot of one frame and slot 0 of the next in each direction's own byte stream,
although the two directions see the pulse at different core times.

Coherence. After the flip the new shadow holds the old map. A copy engine then
copies the new active 128 entries into the shadow (read active, write shadow)
using RAM cycles the engine does not use, and clears ``map_busy[h]`` when done
(128 reads + 128 writes on the single port: 3.2 us, about 4 us behind the
engine's reads). Then it posts MAP_SWAPPED(h,
dir). While ``swap_pending[h]`` or ``map_busy[h]`` is set, writes to that
highway's shadow are answered with ERR and counted, so software never edits a
copy that is about to change; it waits for the event (or polls ``MAP_BUSY``).

Why a swap disturbs no other channel. The flip changes only which bank is read
for highway h and only from a frame boundary on; an entry that is equal in both
banks yields the same channel, mask and byte order before and after, and
contexts are indexed by channel, not by slot, so nothing about a channel that
keeps its entries changes. A channel whose entries change starts using its new
slot set at slot 0 of the next frame, in line order.

Channels across highways. Not supported: all timeslots of one channel must be
on one highway. Highways have independent clocks, so there is no line order
between their bytes. The hardware does not search the map to enforce this; a
violation corrupts only that channel's frames (each context is per channel),
never another channel.

RAM port use. The map RAM is single-port: the engine read has priority (at
most one per cycle, 20.5 % of cycles on average); software accesses and the
copy engine take free cycles (the slave holds the answer meanwhile, at most 64
cycles behind a burst of unpacked words; it does not stall).

Receive engine (``mdh_rx_engine``)
----------------------------------

Job. One time-shared pipeline, one byte per cycle, for all channels.

Input. R0 round-robins over the highways' receive FIFOs, pops a word and issues
its four bytes on four consecutive cycles (``{hwy, slot, byte, frame_start}``);
command tokens ``{op, chan}`` take a cycle with no byte to issue. While
``CTRL.ENABLE`` = 0 R0 still takes words and tokens and issues every byte as
0xFF (map lookup and swaps unchanged), so open frames abort and stops
complete; nothing is taken before the reset sweep ends. R0 issues
only while the pool write queue has credit (below). Every enable that reaches a
RAM comes from a flop.

Stages. Every RAM output goes straight into a flop: at the slow corner the
1,024-deep two-port macros need 7.7 ns and the 4,096-deep single-port ones
9.2 ns from clock to data, with about 1 ns of setup on enables, which leaves no
room for logic in a 12.5 ns cycle.

=====  =================================  ===============================================  ====================
Stage  Reads                              Computes                                         Writes
=====  =================================  ===============================================  ====================
R0     rx FIFOs, cmd token                arbitration, unpack, swap at frame start         map address
R1     map RAM                            (RAM access)                                     map entry flops
R2     map entry                          compact masked bits -> ``bits[7:0]``, ``n``      ctx, cfg, rp-mirror
                                                                                           read addresses
R3     ctx, cfg, rp-mirror RAMs           merge with in-flight results (forwarding)        Q3
R4     Q3, K bypass                       scan: destuff, flag, abort over ``n`` bits       Q4: enter mask,
                                                                                           events, ones run
R4b    Q4, L bypass                       merge entered bits into the 7-bit hold-back,     Q4b
                                          committed bits ``c[7:0]``, ``m`` (0..8)
R5     Q4b, P bypass                      CRC over ``m`` bits, octet, length, limits,      Q5
                                          frame close/abort status, pool writes
R6     Q5                                 write back                                       ctx RAM, wp mirror,
                                                                                           pool write queue,
                                                                                           service request
=====  =================================  ===============================================  ====================

Context entry (per channel, 89 bits, three 32-bit RAM columns). Each field
belongs to one group, and each group to the stage that computes it:

============  =====  =======  ==========================================================
Field         Bits   Group    Meaning
============  =====  =======  ==========================================================
``ones``      3      K, R4    run of ones so far, saturating at 7
``state``     2      L, R4b   STOPPED, HUNT (no flag yet), OPEN (a flag seen)
``hold``      7      L        hold-back line: the last unstuffed bits, newest in bit 0
``hold_n``    3      L        bits in ``hold``, 0..7
``stop_req``  1      L        stop command: finish this frame, then STOPPED
``octet``     7      P, R5    partial octet
``octet_n``   3      P        bits in ``octet``
``crc``       32     P        running FCS register (16-bit mode uses [15:0])
``len``       14     P        octets committed so far, saturating at 16,383
``ovr``       1      P        frame ran out of pool space (overrun)
``lv``        1      P        frame exceeded ``MAX_LEN`` (length violation)
``wp``        14     P        pool write pointer: word [13:2] and byte [1:0] in the region
``wp_lap``    1      P        toggles at each wrap of ``wp`` (full versus empty)
============  =====  =======  ==========================================================

Bit processing. A transmitter stuffs a 0 after five ones, so six ones can only
be a flag or an abort. R4 walks the ``n`` masked bits in line order with the
ones run: a 0 when ``ones`` == 5 is a stuffed zero and is dropped; a 0 when
``ones`` == 6 completes a flag; a 0 when ``ones`` == 7 (after an abort or idle)
only ends the run; the one that makes ``ones`` reach 7 is an abort; every other
bit is entered. Up to two stuffed zeros fall in one byte. R4b appends entered
bits to the hold-back and commits the bits pushed out of its seven places. At a
flag the hold-back holds the flag's first bits (``0111111``, or ``111111`` when
the flag shares its zero with the previous one) and is discarded, so the
committed bits are exactly the frame and its FCS, and at most 8 bits commit per
byte. The CRC therefore runs over 0 to 8 bits per cycle.

Cases inside one byte (all handled in R4/R4b):

- a flag that started in earlier bytes completes (frame boundary across bytes
  and across timeslots of a superchannel);
- flag completions at bit 0 and bit 7 of the same byte (shared zero:
  ``0111111 0 111111 0``): the frame between has no committed bit and is
  dropped silently;
- a byte that closes one frame and opens the next: commits before the flag go to
  the old frame, bits after it start the new hold-back (they cannot commit in
  the same byte, since at most seven bits follow the flag);
- a flag then seven ones: abort of a frame with no committed bit, silent;
- an abort of a frame with at least one committed bit: status ABORT.

Frame rules. A frame exists from its first committed bit; it is the committed
bits between two flags. The model and the RTL both follow this table:

=====================================  ======================================================
Case                                   Result
=====================================  ======================================================
no committed bit, then flag or abort   dropped silently (idle flags, shared flags, all ones)
closing flag                           status: ``LENGTH`` = whole octets stored (the trailing
                                       bits of a non-octet frame are not stored);
                                       ``NON_OCTET`` if committed bits mod 8 != 0;
                                       ``FCS_ERR`` if the CRC
                                       register is not 0xF0B8 (FCS-16) / 0xDEBB20E3 (FCS-32)
                                       or the frame is non-octet; ``LEN_VIOL`` if fewer than
                                       FCS + 1 octets or more than ``MAX_LEN``
abort (seven ones)                     status ``ABORT``; ``LENGTH`` = octets stored before the
                                       abort; ``FCS_ERR`` and ``NON_OCTET`` read 0;
                                       ``LEN_VIOL`` only for ``MAX_LEN``; ``OVERRUN`` as far
                                       as already seen
abort command on an open frame         as abort, if the frame exists; otherwise silent
pool full for data                     data dropped from then on, ``OVERRUN`` at close; the
                                       other bits as for any close (the CRC also runs over
                                       the dropped octets); ``LENGTH`` counts the octets
                                       stored
pool full even for the status word     frame LOST: one ``LOST`` event, no status
=====================================  ======================================================

Octets beyond ``MAX_LEN`` are not stored (the CRC still runs). The FCS octets
are stored and counted in ``LENGTH``. Truncation at the descriptor's ``SIZE``
is the DMA's (below).

CRC in one cycle. R5 evaluates the reflected CRC for 0..8 input bits as nine
XOR matrices and selects by ``m`` (a 9:1 mux after a 6-level XOR tree); FCS-16
and FCS-32 are two such blocks selected per channel.

Forwarding. The context RAM is read in R2 and written in R6, so a byte misses
the writes of up to five older bytes in flight (the one in R6 writes in the same
cycle as the read, and the macro does not resolve that collision). A byte takes
each group from the nearest older byte of the same channel that has completed
it, otherwise from the RAM. Qx is the register after stage x, W the word
written in the previous cycle:

========  ===============================  ==================================
Where     Group(s)                         Sources, nearest first
========  ===============================  ==================================
R3        all                              Q5 (byte 4 ahead), W (5 ahead), RAM
R4        K                                Q4, Q4b, Q5, Q3
R4 -> Q4  L                                Q4b, Q5, Q3
R4 -> Q4  P                                Q5, Q3
R4b       L                                Q4b (1 ahead), Q4
R4b ->    P                                Q5, Q4
R5        P                                Q5 (1 ahead), Q4b
========  ===============================  ==================================

A match is ``valid && chan ==`` in that register, so bubbles do not change the
rule. Every distance from 1 to 5 is covered, and 6 and more read the RAM after
the write. A bound checker keeps a reference copy of each channel's context
(updated at R6) and asserts that each group entering its owner stage equals it.

Commands. Start, stop, abort and reset are tokens that travel the pipeline like
bytes, so forwarding covers them; a token writes each group in that group's
owner stage, so a byte right behind it sees the new value:

=======  ===========================  ==========================  ============================
Token    K (R4)                       L (R4b)                     P (R5)
=======  ===========================  ==========================  ============================
reset    ``ones`` := 0                STOPPED, hold empty         fresh: ``wp`` := 0, CRC init
start    unchanged                    STOPPED -> HUNT, and        unchanged
                                      ``ones`` := 0 if STOPPED
stop     unchanged                    ``stop_req`` := 1; HUNT ->  unchanged
                                      STOPPED at once
abort    ``ones`` := 0                STOPPED                     close with ABORT if the frame
                                                                  exists
=======  ===========================  ==========================  ============================

A start on a running channel changes nothing: its ones run may be five ones
whose stuffed zero is still to come. Only R4b knows whether the channel is
STOPPED, so a start clears ``ones`` there, and R4 takes K from Q4 after that
clear. ``stop_req`` takes effect at the next closing flag or abort; the status is
written first. STOPPED ignores bytes. Each token reports completion to the
command executor at R6.

Pool writes. The first octet of a word is written as a whole word with zeros
in the other lanes and later octets as single bytes, so pad bytes are zero. At
a frame close the engine writes the status word (tag = 1) in the next word and
moves ``wp`` to the word after it. Receive pointers carry a lap bit that
toggles at each wrap of the region, so equal indices with different laps mean
full and every word of the region is usable. A new data word is started only if,
with it, one word is still free for the status word (a region of W words holds
at most W - 1 data words of a frame and its status word); a frame that runs out of space stops
storing and closes with OVERRUN; a frame that finds no room even for its status
word is LOST. A byte causes zero, one or two writes (octet; octet and status
word), queued in the 16-deep pool write queue, which drains one write per
cycle; R0 issues a byte only if the free entries minus two per byte in R1..R6
are at least two, so the queue never overflows.

Service requests. R6 sends ``{chan, data}`` after every word it completes while
the fill is at or above the channel's threshold, and ``{chan, frame_end}`` with
every status word; repeats are absorbed by the request bits (buffer manager).

Transmit engine (``mdh_tx_engine``)
-----------------------------------

Job. The mirror pipeline: one request per transmit timeslot, one output byte
per request.

=====  =================================  ==============================================
Stage  Reads                              Computes / writes
=====  =================================  ==============================================
T0     tx request FIFOs, cmd tokens       arbitration, swap at frame start, map address
T1     map RAM                            (RAM access)
T2     map entry                          same-channel interlock (below); unmapped -> 0xFF;
                                          ctx, cfg, wp-mirror read addresses
T3     ctx, cfg, wp-mirror RAMs           registered
T4     Q3                                 pool word address ``base + rp/4``; pool read
T5     pool RAM                           (RAM access)
T6     pool word, tag; Q5                 registered; from the context alone: region fill,
                                          frame start test, skip step (``mdh_tx_pre``)
T7     Q6                                 next symbol: data byte, FCS byte, flag, ones,
                                          abort; CRC; stuff -> 8..10 bits; header take
T8     Q7                                 append to the bit accumulator, take ``n`` bits,
                                          spread into mask positions (unused bits = 1)
T9     Q8                                 write ctx, rp mirror; byte to highway FIFO;
                                          events; service request
=====  =================================  ==============================================

Context entry (104 bits, four 32-bit RAM columns):

=============  =====  ==================================================================
Field          Bits   Meaning
=============  =====  ==================================================================
``state``      3      STOPPED, IDLE, DATA, FCS, CLOSE, SKIP
``acc``        17     bit accumulator, oldest bit in bit 0
``acc_n``      5      bits in ``acc``
``ones``       3      ones run of the stuffed stream
``crc``        32     running FCS register
``flags``      4      flags sent since the last frame's data, saturating at 15
``remain``     14     octets left in the frame (or length of the next frame, below)
``hdr_ok``     1      ``remain`` holds the next frame's length
``fcs_n``      3      FCS octets left
``rp``         14     pool read pointer: word [13:2] and byte [1:0] in the region
``sent``       8      frames sent (or aborted); mirrored for the DMA
``stop_req``   1      stop command pending
``abort_req``  1      abort command: the abort goes out with the next request
=============  =====  ==================================================================

The map entry of a request arrives two cycles after T0 and goes into a 4-entry
hold buffer; T0 issues only while the buffer has room for everything in T0..T2.

Symbols. Each request needs ``n`` = popcount(mask) bits. If ``acc_n < n`` the
engine appends one symbol: a data byte stuffed to 8..10 bits (the ones run
carries across bytes and timeslots), an FCS byte (complemented CRC, least
significant byte first, stuffed), a flag (8 bits, not stuffed), 0xFF in all-ones
idle, or the abort 0xFE (a zero and seven ones). A symbol has at least 8 >= n
bits, so one symbol per request keeps ``acc_n >= 0``, and ``acc`` never holds
more than 7 + 10 = 17 bits.

Header. The pool word read by every request is the word at ``rp``. While the
engine sends FCS octets or flags, ``rp`` already points at the next frame's
header word (tag 1), so T7 takes its length into ``remain`` (``hdr_ok``) in a
request that also emits a symbol; no request emits nothing.

Between frames. After a closing flag ``flags`` = 1; a 0xFF symbol sets it to 0.
A frame starts when ``hdr_ok``, the pool holds the whole frame or at least half
the region, and ``flags >= MIN_FLAGS``; otherwise the engine sends idle: flags
(flag idle) or 0xFF (all-ones idle). In all-ones idle the engine turns to flags
once the next frame's header is in hand, so a frame after ones is preceded by
at least ``MIN_FLAGS`` >= 1 flags. With ``MIN_FLAGS`` = 1 and the next frame
ready, the closing flag is also the opening flag.

Underrun. In DATA, a byte that is not yet in the pool is an underrun: the engine
sends the abort, posts UNDERRUN (``INFO`` = the frame's ``sent`` number), and
enters SKIP, in which every request moves ``rp`` past all the frame's bytes
already present (one add and one compare, no loop) until the frame's remaining
octets are consumed; then IDLE. The frame counts as sent.

Line down. Each request carries ``line_ok`` (the slot will reach the line:
highway ALIGNED and ``CTRL.ENABLE`` set). The engine starts no frame on a
request without it, flags sent then do not count toward ``MIN_FLAGS``, and a
frame in DATA whose line goes down ends like an underrun (abort, UNDERRUN), as
does a frame whose FCS, closing flag, or the last bits of its closing flag
still in the bit accumulator, meet a request without ``line_ok`` (the frame
has been counted as sent by then; only the UNDERRUN is added). A ``fill``
request (down-lane stream) is handled as one without ``line_ok`` and gets no
byte.

Sent frames. At each closing flag or underrun abort the engine increments
``sent`` and writes it with ``rp`` into the rp mirror; the DMA returns one
descriptor per sent frame, in ring order (below), so ``OWN`` = 0 on a transmit
descriptor means the frame has left the block.

Unmapped or disabled. A slot whose map entry has ``en`` = 0 is sent as 0xFF
without touching any context. A mapped channel that is STOPPED sends its idle
fill (flags or ones per configuration).

Same channel close together. A context is read again only after its
write-back, so the head of the T2 hold buffer that uses a context looks for its
channel in T3..T9 (an item that uses no context never waits); the first row
that applies decides:

=============================================  ===============================================
Same channel in T3..T9                         Head
=============================================  ===============================================
none                                           goes on
a request of another highway, head a request   goes on as unmapped: 0xFF, context untouched
any other (a token, or head a token, or a      waits until those items have left T9 (at
request of the head's highway)                 most seven cycles: nothing enters T3 meanwhile)
=============================================  ===============================================

With a legal map a channel's requests come from one highway, one timeslot (78
cycles) apart, so the head waits only behind a token or, after a backlog,
behind the channel's previous request; each is counted by a cover point, and
the prefetch budget counts up to three. A channel on several highways (a map
violation) sends 0xFF on each request that meets the channel in flight from
another highway; it stalls no other highway. Waiting is a correct stall, not
forwarding, because the pool read sits between context read and write.

Commands (tokens, as in receive; the sequences with the DMA are under
Registers and events). A frame is open from its first data octet until its
closing flag is appended (DATA, FCS, CLOSE); a command never lets an open
frame go out whole unless it counts as sent:

=====  ===================  ==========================  ===================================
Token  STOPPED              IDLE, SKIP                  DATA, FCS, CLOSE (frame open)
=====  ===================  ==========================  ===================================
start  IDLE                 unchanged                   unchanged
stop   done                 ``stop_req``; STOPPED once  ``stop_req``; the frame closes,
                            the pool is empty           then as IDLE
abort  ``rp`` := wp mirror  ``rp`` := wp mirror,        ``abort_req``: the abort 0xFE is the
                            STOPPED                     next symbol (the frame counts as
                                                        sent), then ``rp`` := wp mirror,
                                                        STOPPED
reset  fresh context        fresh context               fresh context, the abort 0xFE
                                                        appended
=====  ===================  ==========================  ===================================

Stop: the command executor sends the token only after the DMA has reported
that it fetches no more frames, so every frame in the pool is sent; SKIP
finishes its frame first; while the line is down the stop completes at once
and the frames left in the pool go out after the next start. Abort: ``rp`` :=
the wp mirror drops the rest of the pool; frames not started are not counted
and are fetched again after the next start, and a frame already counted
(SKIP, or a closing flag still in the accumulator) keeps its count. Reset:
fresh context (``rp`` := 0, ``sent`` := 0, STOPPED); bits already in the
accumulator still go out, so the symbol on the line is finished, and an open
frame is followed by the abort so no flag can close it. A reset returns no
descriptor, so the abort also cuts a frame in CLOSE, whose FCS is complete:
software that sends the frame again after the reset does not double it.

Buffer manager (``mdh_bufmgr``)
-------------------------------

Job. Two pools (receive, transmit) of 32-bit words with a one-bit tag per word,
split among channels in 16-byte units; the pointer mirrors; the service request
bits and queues.

Regions. Each channel has, per direction, ``BASE`` (unit index) and ``UNITS``
(1..1,024; 0 = no region) in its configuration. The region is a circular buffer
of ``4*UNITS`` words; pointers wrap by compare-and-reset, never by a divide.
Regions are changed only while the channel is stopped in that direction and
then reset (software rule; overlapping regions are a software error that the
hardware does not search for).

Sizing rule. The targets hold when every channel has at least one unit per two
timeslots (``UNITS >= max(1, ceil(N/2))`` for N slots): 8 bytes per slot, i.e.
1 ms of line time. With 2,048 slots that uses all 1,024 units; a map with more
channels than ``2,048 / N`` cannot give wide channels their share, and the
driver must then narrow or drop channels. The full-load tests use two maps that
obey it: 464 channels of mixed width (256 x 2, 128 x 4, 64 x 8, 16 x 32 slots)
and 1,024 channels of 2 slots.

Frame boundaries. Receive: frames start word-aligned; the tagged word after a
frame's data is its status. Transmit: the DMA writes a tagged header word
``{length}`` and then the frame's words; the engine knows the last octet from
the length.

Pointers and mirrors. Each pointer has one owner and a mirror that only the
owner writes, read by the peer (receive pointers with their lap bit):

================  ================================  ===================================
Mirror            Written by, when                  Holds
================  ================================  ===================================
``rx_wp_mirror``  rx engine R6, every write-back    word pointer, lap, ``stopped``
``rx_rp_mirror``  DMA, when a service's words have  word pointer, lap
                  left the pool (completion)
``tx_wp_mirror``  DMA pool writer, per word landed  word pointer (committed, in order)
``tx_rp_mirror``  tx engine T9                      byte pointer, ``sent`` (8), ``stopped``
================  ================================  ===================================

A mirror is written only after the data it describes are in place (or gone), so
a stale read is always conservative (less data, less space). The mirror RAMs
forward the write data to a read of the same address in the same cycle (the
wrapper's bypass), because the macro returns no defined value then. The reset
sweep clears them.

Thresholds. ``THRESH`` (words, default ``min(16, UNITS)``), in effect capped at
half the region (2 * ``UNITS`` words), so that a request leaves the DMA room to
answer whatever ``THRESH`` is set to. Receive keeps three words more: at a close
the region holds up to ``THRESH`` - 1 words, the partial word and the status
word, and the next frame's first word needs two (itself and one kept for its
status), so the receive threshold in effect is at most the region's words minus
three, 1 word when ``UNITS`` is 1 (half the region already meets it from 2
units). Transmit needs no such margin: in a one-unit region the request at 2
free words leaves 2 words to send, 500 us of a two-slot channel. Receive: the engine
requests after every word it completes while the fill is at least ``THRESH``,
and with every status word. Transmit: the engine requests after every word it
consumes while the free space is at least ``THRESH``, and on every sent frame.
The DMA re-requests a channel itself while work remains (``more``, below), so a
level that stays above the threshold is never stranded.

Request bits. Per direction and channel, four flop bits: ``queued`` (in the
FIFO or in service), ``dirty`` (asked again while queued), ``parked`` (ring
empty: wait for a kick), ``error`` (bus error: wait for reset). All updates for
one channel in one cycle are resolved in one update.

==============================================  ====================================================
Event                                           Action
==============================================  ====================================================
engine request, not queued, not parked/error    push, ``queued``
tx engine request, parked (ring empty)          unpark, push: a sent frame's write-back is due (the
                                                DMA still fetches nothing until a kick)
engine request or kick, queued                  ``dirty``
DMA done(more or dirty)                         ``dirty`` := 0, push again (stays ``queued``)
DMA done(neither)                               ``queued`` := 0
DMA park (ring empty), dirty clear              ``parked``; ``queued`` := 0
DMA park, dirty set                             treated as done(more): the kick raced the fetch
bus error                                       ``error``; the channel stays ``queued`` until its
                                                service ends, then ``queued`` := 0
kick or start, parked, not queued               ``parked`` := 0, push, ``queued``
reset (DMA part)                                ``parked``, ``error``, ``dirty`` := 0 once quiet
==============================================  ====================================================

A popped channel that is ``parked`` or ``error`` is dropped at D1 and its
``queued`` cleared there, so a channel is in the FIFO at most once and the
1,024-deep FIFO never overflows. The FIFO has one push port: the engine has
priority; the DMA's re-push and the command executor's push each wait in a
one-entry register, and the DMA's completion stage and the executor stall while
their register is full.

Pool port. Each pool is single-port: receive, the engine's write queue first,
then the DMA's reads; transmit, the engine's reads first, then the DMA's writes
(from its response buffer). Neither side ever loses an access; the DMA side
waits.

DMA engine (``mdh_dma``, ``mdh_wbm``)
-------------------------------------

Job. Serve the request queues: move data between pools and host buffers, fetch
descriptors, write status and descriptor write-back, through one Wishbone B4
pipelined master.

Scheduling. D0 takes, in this order: a continuation and a completion (below), a
failed fenced write's BUS_ERR report, a finished quiesce, a transmit abort's
push, a command, a register-window access, then the receive and transmit
request FIFOs alternately (round robin, skipping an empty one). Every item but
a register access waits while the op, event or completion FIFO or the fenced
queue might not take what it pushes; a register access pushes nothing, so it is
answered three cycles after its grant whatever the master port does. No RAM is
searched: the FIFOs hold exactly the channels that need work. A channel has at
most one service in flight, from its pop until its completion, because it
stays ``queued`` until ``done``.

Service pipeline. D0 pop; D1 read DMA state (single-port RAM: a completion's
write has priority over a new service's read, one access per cycle), DMA
configuration and the peer mirror; D2 registered; D3 compute the plan's terms
(table below) into flops, and write the state word, configuration and mirror
into the service's entry of a 4-entry service table (a service only: a register
access passes D3 without an entry); D4 choose the plan and its
work entry; D5 put the entry into ``mdh_wbm`` and the plan into the table. A
register access ends at D3 with its answer. The entry is the service's from its
pop; only its completion reads it, after D5. A service does one bus
transaction; the channel is re-pushed (``more``) if work remains, so channels
take turns. A receive pass that the buffer's room or the region's wrap cut
short of 16 words with words still below the wp mirror (typically a frame's
status word behind its last data word) is continued instead: the channel stays
``queued`` and waits in a one-entry register that D0 takes first, so a frame's
status does not wait in the FIFO twice. While the register is taken, such a
pass is re-pushed.

=====  ==================================================  ==================================================
Stage  Receive                                             Transmit
=====  ==================================================  ==================================================
D3     words below the wp mirror, to the region wrap,      pool fill and free words, to the region wrap,
       room in the buffer; length ``min(16, available,     words left; length ``min(16, left, free -
       to the wrap, room)`` (no room: truncating); head    header, to the wrap)`` (0 if free <= header),
       descriptor (``ring_base`` + head, the next index    without the credit; ring room, tail frame being
       to fetch, for rules 1 and 3 alike), buffer and      read, write-back due, retry; head and tail
       pool addresses                                      descriptor addresses
D4     first rule that applies (below); work entry         length ``min(D3 length, credit - header)`` (0
                                                           if credit <= header), so a header goes only
                                                           with a data word; first rule that applies; work
                                                           entry; credit taken
=====  ==================================================  ==================================================

D4 has no wide arithmetic (a 6-bit credit clamp, the rules' flags, the entry
select): no address sum follows the choice of rule. The transmit credit is read
and taken in the same stage, one plan per cycle, so each plan sees every
earlier plan's reservation; a read that the master cancels or that fails gives
back its whole reservation, header included, when it retires.

The flags of a channel (error, bus error, halt, kick, pending step) are flops,
read at D1; a service clears kick at its D1, so a kick given while it is in
flight stays for the next service. A channel's reset (quiesce, then clear)
finds no service of the channel in flight and no continuation: the quiesce
waits on both the table and the continuation register, and a receive channel
between its completion and its continuation is always in one of them (the
completion's D1 frees the entry in the cycle that sets the register, D0 takes
the register in the cycle that allocates an entry). The reset sweep clears the
DMA's state and configuration RAMs; the flags reset as flops, and the mirrors'
store sweeps them.

Units. ``mdh_dma`` holds the reset sweep, the output FIFOs (op, event,
completion), ``mdh_wbm`` and the response buffer; ``mdh_dma_sched`` is D0 with
the registers it takes first (continuation, finished quiesce, abort push);
``mdh_dma_cpl`` is D1 of completions, commands and drops (flags, completion
stages, output pushes, mirror writes); ``mdh_dma_svc`` holds the state and
configuration RAMs, D1 to D5 of services and register accesses, and the
service table. The terms are ``mdh_dma_rx_calc`` and ``mdh_dma_tx_calc``
(D3), the choices ``mdh_dma_rx_plan`` and ``mdh_dma_tx_plan`` (D4). The
completion side drives the state RAM's write (a completion's state, or zero for
a reset) and, by port, a transmit reset's clear of the tx wp mirror.

Completion. When the transaction's last response is in (or it was cancelled),
its table entry returns through D0 with the results (words moved, status word
found, descriptor words read, failed). The completion stage computes the new
state from the table entry and writes it, updates the mirror it owns, enqueues
fenced writes (status, event), and reports ``done(chan, more)`` or ``park``.

DMA state per channel: receive 128 bits: head index (12), current descriptor
{buffer address 30, size in words 12, words written 12, valid}, next descriptor
{address 30, size 12, valid}, prefetch failed (1), rp (12), truncating (1);
transmit: head and tail indices (12 + 12), ``wb`` count (8), current {address,
words to read, header written}, next {address, length, valid}, planned wp.

Receive plan (D4, from the D3 terms), first that applies:

1. no current descriptor: promote next if valid; else fetch the head (a
   2-beat read of word 1, ``OWN``, then word 0; not an incrementing burst)
   unless the last fetch found ``OWN`` = 0 and no kick came: then park
   (RING_EMPTY once per ring-empty park, whether or not data are waiting: software learns
   that the ring ran dry; a kick that finds the ring still empty parks again and
   posts it again);
2. words below the wp mirror: write up to ``min(16, available, to the region
   wrap)`` words to the buffer, ending early at a status word. Words beyond the
   buffer's ``SIZE`` are read out of the pool without a bus write (truncating);
3. next descriptor empty and not failed: fetch ``head + 1`` (prefetch, so the
   fetch is not on the closing path);
4. nothing: done.

A halted channel (not started, or its stop complete) fetches no descriptor
(rules 1 and 3).

At a status word the completion rewrites it if the frame was truncated
(``LENGTH`` := ``SIZE``, ``LEN_VIOL``, ``ERR``), enqueues the status write to
word 1 of the current descriptor (fenced on this transaction) and, if
``FRAME_EV``, the FRAME_DONE event (fenced on the status write); advances the
head; current := next. ``more`` = words remain, or a prefetch is due.

Transmit plan (D4, from the D3 terms), first that applies:

1. ``sent`` (tx rp mirror) differs from ``wb`` and the tail frame is not still
   being read (an underrun frame is read on for SKIP; an abort's quiesce has
   ended every read): write back the descriptor at the tail (one beat, ``SEL`` =
   4'b1000, ``OWN`` = 0) and, if ``FRAME_EV``, post FRAME_DONE fenced on it;
   tail and ``wb`` advance;
2. abort pending: once ``stopped`` (tx rp mirror), rewind head to tail; until
   then nothing. A write-back's completion re-pushes the channel for this (an
   engine that has stopped asks no more);
3. no current descriptor: promote next or fetch the head (as receive). A
   descriptor is fetched only while fetched minus returned is below the ring
   size, because frames in the pool may hold a whole ring and a descriptor must
   not be read again before its previous lap has been written back;
4. header not written and a word free: write the header word into the pool;
5. frame words left and pool space: read up to ``min(16, words left, free,
   to the region wrap)`` words, when the response buffer has credit;
6. current fully read: head advances, current := next; prefetch ``head + 1``;
7. nothing: done.

A halted channel (not started, or a stop, abort or reset begun) fetches no
descriptor and starts reading no frame (rules 3, 4 and 6).

So ``OWN`` = 0 on a transmit descriptor means its frame has been sent (or
aborted, by underrun or an abort command); a descriptor write-back never
precedes its frame's last data read.

Pool side. Receive: the DMA streams pool words through a 3-word prefetch
buffer into the write beats, dropping STB while it waits for a word; the burst
ends early at a tagged word, which becomes the status. All data beats are whole
words (``SEL`` = 4'hF); the engine zeroed the pad bytes. Only words below the
wp mirror are moved, and a frame's last data word is completed by the same
close that writes its status word. Transmit: read data land in a 32-word
response buffer and then in the pool (after the engine's reads); a read burst is
issued only when the buffer has room for its beats and all read beats
outstanding, so a response is never refused.

``mdh_wbm``. Two queues feed the master port; every entry carries a sequence
tag, ``{dir, chan}`` and a cancel flag:

- the work queue (4 deep): one transaction per entry, a burst of 1..16 beats
  (read or write, incrementing addresses; a descriptor fetch reads word 1,
  ``OWN``, then word 0), issued in order;
- the fenced queue (8 deep): single-beat writes (status, event), each naming
  the tag it must wait for; the head is issued when that tag has completed,
  with priority over the work queue. Tags complete in order, so the head is
  always the next to become eligible.

Up to four transactions (a single beat counts as one) are outstanding. CYC is
high while a beat is being offered or any response is outstanding, and low
otherwise (a fenced entry waiting for an acknowledge keeps CYC high only
because that acknowledge is outstanding). A stalled request holds STB, WE, ADR,
SEL and DAT; WE does not change while responses are outstanding, since reads
and writes of different transactions may follow each other only after the
previous one has drained. Responses are matched to requests in order through a
4-entry outstanding table.

Answers. An ACK or ERR may come in the clock that accepts its beat; that beat
counts as accepted for the match. Answers are taken only while CYC is high.
The beat issuer (candidate choice, context, STB/ADR/WE/SEL/DAT, receive
prefetch) is ``mdh_wbm_issue``; each table slot keeps what it needs to issue
its transaction again (first address, beats, select, write word, pool
address). An event fenced on a write that failed or was cancelled is not
written: its slot is a hole, as an event write that got ERR. A receive
FRAME_DONE is queued fenced on its status write before that write's result is
known, so a status write that fails leaves such a hole; a transmit FRAME_DONE
is posted only after its write-back has been acknowledged, so a write-back that
fails posts BUS_ERR (kind 2) and no FRAME_DONE.

Bus errors. ERR ends its beat. The master offers no more beats of that
transaction and keeps CYC high while it collects the other outstanding
answers, so behind a slave that answers every beat other channels'
transactions complete with nothing repeated. The failing channel's ``error``
bit is set at once; every queued entry (work or fenced) of that channel and
direction is cancelled when it reaches the head (checked against the
``error`` bit, not by tag order, so no other channel's fence is affected);
event writes are never cancelled by a channel's ``error`` bit. Its completion
posts BUS_ERR(dir, chan, kind) and parks the channel until a reset. Read data
of a failed transaction are discarded before the pool. One more beat of the
failing transaction may already have been accepted in the ERR clock.

Bus abort. Interconnects that end the slave-side cycle at ERR send no more
answers. A timer starts at an ERR and stays armed until CYC falls; it counts
clocks with beats outstanding and no answer, and any answer restarts it. After
``BUS_TIMEOUT`` silent clocks the master ends the cycle (``BUS_TIMEOUT`` must
be at least the slave's longest answer latency): CYC and STB low for two
clocks, every outstanding beat abandoned (the interconnect must send no
answer of an abandoned cycle once CYC has been low for a clock). Slots older
than the oldest unanswered one are complete and retire; that slot retires
failed if it got the ERR or only part of its answers (the slave went silent
inside it: its channel's ``error`` bit is set too);
every younger slot has no answer yet (answers are in order) and is issued
again from its first beat, in table order, before any new transaction, or
cancelled if its channel now has ``error`` set (never an event write; cancelled slots retire in
table order, so tags complete in order). A receive write is re-issued from the
pool (``rp`` advances only at its completion): the prefetch is emptied, pool
reads in flight are discarded and the stream restarts at that slot's pool
address. A transmit read keeps its response-buffer reservation; a failed read
returns what it did not push at retire. A re-issued data write goes to a
buffer that hardware still owns (its status waits for it); a hand-back write is
never re-issued (below).

Hand-back writes. A receive status write and a transmit write-back give a
descriptor to software, which may re-arm it at once, so neither may be
performed twice. Such a write is offered only with nothing older outstanding:
no transaction with beats left to offer and every accepted beat answered,
with no ERR so far in the cycle. It may load in the clock of the last ACK; after a read (WE changes only
once drained) or an ERR it waits for CYC low. It is then the oldest unanswered
beat of a cycle that has taken no ERR: an ERR of a younger transaction comes
after its own answer (answers are in order), so no abort leaves it unanswered,
and an ERR of its own means it was not performed. Candidates keep their order
(re-issue, fenced head, work head); when the first is a hand-back write that
waits for the port to drain, nothing starts in its place, so work never
overtakes it. Younger writes follow it at once; the four-outstanding limit is
unchanged. Event writes are not held: software never writes an event entry,
and a re-issued event write rewrites the same word before any later write to
that entry (so a hole's slot may hold its entry; software trusts
``EQ_PROD``).

Cost: each hand-back write waits for the answer of the beat before it, up to
3 cycles (L on average) with CYC high that overlapped before, and a clock more with CYC low
after a read (Budgets: Wishbone master occupancy; Closing flag to status
write).

Reset of a channel (DMA part). Set ``error`` (which cancels every queued entry
of the channel, as above), wait until its service has completed (the service
table holds four entries: four comparators), then rewrite the state (indices 0,
no descriptors, pointer 0 with its mirror) and clear ``parked``, ``error``,
``dirty``. Steps with the engine are under Registers and events, Commands.

Commands. Steps come from the executor's 8-deep DMA queue in launch order; D0
takes the head (a quiesce waits there while a quiesce is active: one quiesce
register) and D1 applies it. Each step is answered once,
with its op, through the 4-deep completion FIFO in D1 order:

==================  ===================================================================
Step                Answered
==================  ===================================================================
start, clear, kick  at its D1; start and clear never find a pending step
quiesce             when the channel is quiet (the finished-quiesce item, taken first)
stop, drain, abort  becomes the pending step of the channel and direction; answered by
                    the completion (or, in error, the check service) whose D1 finds the
                    flag still holding that op with its condition met, which clears it
any step but kick   finding a pending step: answers it first (with the pending op),
                    then replaces it (stop, drain, abort) or clears it (quiesce)
==================  ===================================================================

Whoever clears the pending flag answers it, so a receive abort's stop that
replaces a stop is answered by the completion that makes ``rp`` = ``wp``, and
the replaced one at its arrival. A command item keeps two completion places
(the replaced answer, then its own), every other item one.

Registers and events (``mdh_regs``, ``mdh_evq``)
------------------------------------------------

Slave. Wishbone B4 pipelined, one request accepted per cycle when not stalled,
responses in order. Latency from acceptance to ACK with the RAMs free: flop
registers 1 clock, map windows 6, channel configuration writes 6 and reads 4
(``RX_CFG``, ``RX_POOL``, ``TX_CFG``, ``TX_POOL``) or 6 (the ring words), DMA
windows 6 (three clocks after the DMA's grant). While an engine or the
copy engine uses a RAM port the slave accepts the access and holds its answer
(a refused shadow write was answered 33 clocks after acceptance under
traffic); it does not stall for it. No window waits for the master port;
``slave_lat_stall`` bounds every access at 80 clocks during long master
stalls. ``wbs_stall_o`` is combinational from ``wbs_adr_i``,
``wbs_we_i`` and ``wbs_sel_i`` (address decode of the window and of ``CMD``,
then an AND with registered busy flags), an input-to-output path that an
interconnect which registers nothing between its master and this slave must
close in its own timing; the block's SDC constrains it with the Wishbone input
and output delays. ERR answers: an unmapped address, any access with ``SEL`` not
4'hF, a write to a read-only register, a shadow-map write to a highway whose
swap is pending or copying. A command write while the command FIFO is full
stalls; it is not an error.

Commands. ``CMD`` = ``{op, dir, chan}`` goes into an 8-deep FIFO. Start,
stop, abort and reset are ordered per channel and direction; kick acts at
once, is never held, and posts its CMD_DONE at once, outside that order. Per
direction a RAM of C 16-bit entries (``mdh_cmd``, ``mdh_cmd_step``; 2P_1024x16
in line-card, flops in minimal) holds the running command and at most one held
op:

============  ====  ===========================================================
Field         Bits  Meaning
============  ====  ===========================================================
``run_op``    3     running command, or none
``step``      2     its step
``wait_tok``  1     the step waits for the engine's answer
``wait_dma``  1     ... for the DMA's answer
``held_op``   3     held command, or none
``tok_todo``  1     the step's token is still to be launched
``dma_todo``  1     ... its DMA step
``queued``    1     the entry is in its direction's launch FIFO
``tok_out``   1     tokens launched and not answered (0..1)
``dma_out``   2     DMA steps launched and not answered (0..3; kicks not counted)
============  ====  ===========================================================

The executor takes one event per cycle (E0 pick: engine answers, then DMA
answers, then launches, then a new command; E1 RAM read; E2 RAM output
registered; E3 forward from the three writes in flight and update; W0 write),
so the FIFO head never waits for another channel. Steps leave through one
launch FIFO per direction (C deep), so an answer never waits for room towards
a unit. A new command:

- nothing running: it starts;
- reset: ends the running and the held command (each posts CMD_DONE with
  ``RESULT`` 1), then starts;
- abort while a stop is running: ends the stop and the held command
  (``RESULT`` 1), then starts;
- otherwise, nothing held: it is held and starts when the running command
  posts its CMD_DONE;
- otherwise: refused, CMD_DONE with ``RESULT`` 2 at once.

A start (new, superseding or held) rewrites ``run_op``, ``step``, the waits
and the todo bits, never the counts; only the reset sweep zeroes them. The
executor alone launches steps (engine tokens, DMA steps) and posts CMD_DONE,
in command order per channel and direction (a refusal is posted at once,
before earlier commands of its channel still running). Steps carry no tag:
answers are counted.

- Every launched step is answered exactly once, and per channel and direction
  each unit answers in launch order (kicks aside). The engines answer a token
  once it has passed. The DMA answers start, clear and kick at once, a quiesce
  when the channel is quiet, and keeps one pending step (stop, drain, abort)
  per channel and direction, answered when done or, with its own op, when a
  newer step other than a kick reaches it (DMA engine, Commands).
- An answer decrements its unit's count; a kick's answer is discarded before
  the counts. An answer completes the running step only if the step's launch
  to that unit is done (todo clear), the step still waits for that unit, the
  count was 1 (every older answer is back, so this one is the step's own) and
  its op is the step's; any other answer is an ended command's and changes
  nothing else.
- A launch is held while its unit is full (``tok_out`` = 1, ``dma_out`` = 3):
  the todo bit stays set. An entry is pushed into the launch FIFO whenever an
  update leaves it with ``queued`` = 0 and a launch its count allows (a start,
  the answer that frees the unit); ``queued`` is cleared by the pop's update.
  A step with two launches sends what it can; a popped entry that can send
  nothing (a start rewrote its step meanwhile) is a no-op.

Order and liveness. The launch FIFO and the executor's DMA queue keep launch
order; a stop, drain or abort pending in the DMA is
answered before the step that replaces or ends it. A quiesce is answered
later, but while one of an entry is unanswered the executor launches only
further quiesces of that entry (kicks aside: a reset's next steps wait for its
answer, and only a reset supersedes a reset or a transmit abort), and those
wait at the DMA queue's head until the active quiesce is answered (D0 takes
the finished quiesce before any command). A held launch always frees:
a token passes the engine in bounded time (one token in flight per engine; it
enters R0 or T0 in a cycle with no byte or request to issue, Receive engine,
Input, and Transmit engine, and waits for no bit clock or map entry), and of three DMA steps out only the newest can wait
without bound (a stop on an empty ring); each older one is answered at once
(start, clear), once its channel's service in flight has completed (quiesce)
or when the newer step reaches the DMA (stop, drain, abort). A reset that
supersedes a reset waits for the earlier quiesce's answer only through the
count; its own quiesce is queued behind it in the DMA anyway. The transmit
stop's last step is ``DmaDrain`` (the engine stopped and every sent frame
written back); the transmit abort rewinds once the engine has stopped.

The steps of each op:

=======  =================================================  =================================================
Op       Receive                                            Transmit
=======  =================================================  =================================================
start    engine token (STOPPED -> HUNT); DMA unparks;       engine token (STOPPED -> IDLE; a running channel
         done at once                                       is left as it is); DMA unparks; done at once
stop     engine token (``stop_req``); the engine goes       DMA stops fetching new descriptors (finishes the
         STOPPED after the frame in flight; CMD_DONE when   frame it is reading); the engine sends what is in
         the DMA has written its status (``stopped`` in     the pool, then STOPPED; then the DMA writes back
         the wp mirror and ``rp`` = ``wp``), and halts:     every sent frame; CMD_DONE then. Frames not
         no fetch until a start; waits while the ring is    fetched keep ``OWN`` = 1
         empty
abort    engine token: the frame in flight is closed with   DMA parks and quiesces; engine token: abort on the
         ABORT now; then as stop                            line if a frame is open (it counts as sent), drop
                                                            the rest of the pool, STOPPED; the DMA writes back
                                                            the sent frames, rewinds head to tail; CMD_DONE
reset    DMA quiesces; engine token reset (STOPPED, fresh   DMA quiesces; engine token reset (STOPPED,
         context, ``wp`` := 0 with mirror); DMA state       ``rp`` := 0, ``sent`` := 0 with mirror); DMA
         cleared; CMD_DONE. The frame in flight and the     state cleared; CMD_DONE. Nothing is written back:
         pool's data are dropped without status             software re-initialises the ring; an open frame
                                                            is cut by the abort
kick     unpark if parked for an empty ring (not for a      same
         bus error); if queued, ``dirty``
=======  =================================================  =================================================

A transmit stop token that finds the channel skipping a frame (SKIP) finishes
the skip and stops at the next header; a transmit stop that cannot finish (the
DMA cannot fit the frame it is reading, the line down) is ended by an abort or
a reset. A stop or abort of a channel in BUS_ERR completes once the engine has
stopped. From a stop's, abort's or reset's CMD_DONE until the next start the DMA
reads and writes nothing of that direction's ring or buffers.

Events. Sources post ``{type, dir, chan, info, fence}`` into a 16-deep staging
FIFO (round robin over sources); a full FIFO back-pressures them. The DMA and
the command executor reserve room in their output FIFOs before they take an
item, so they wait (the DMA's scheduler then waits for every channel).
Sources that could wait only by stalling every channel or highway drop
instead, and the drop is counted (below): the receive engine's 4-deep LOST
FIFO (R6) and the transmit engine's 4-deep UNDERRUN FIFO (T9) when full, and
the highway bank's pending flags (one per highway and type) and the maps'
(one per highway and direction; one swap completes per cycle in each
direction's map), keeping the newest state, when a new event finds its flag
still set. The writer
allocates the next slot (``alloc``) and puts the entry into the fenced queue
(fenced on the write it reports, if any); several event writes can be
outstanding. ``EQ_PROD`` advances, in order, as their acknowledges
arrive, and only then does the coalescing logic count them. Drops: an event
that finds the queue full (``alloc - EQ_CONS == size``) is not written, and
one that a source could not keep never reaches staging; ``EQ_LOST`` counts
both; ``IRQ_STATUS.OVERFLOW`` is set at every drop; when space
returns, the next entry written is an OVERFLOW event carrying the count N,
and ``EQ_LOST`` is reduced by N (drops after N was taken stay counted). An event
write that gets ERR leaves a hole: ``EQ_PROD`` passes it, ``EQ_LOST`` counts
it and ``IRQ_STATUS.BUS_ERR`` is set; its slot keeps the stale ``PHASE``.
While ``CTRL.EQ_EN`` = 0 the writer takes events from staging and writes
none: each counts in ``EQ_LOST`` (and is reported by the OVERFLOW event once
the queue is enabled), so no source waits for software to set the queue up.
Writing ``EQ_BASE`` or ``EQ_SIZE`` clears ``alloc``, ``EQ_PROD`` and
``EQ_CONS``; it answers ERR while ``EQ_EN`` = 1 or an event write is
outstanding (``STATUS.EQ_BUSY``). Rings stay the truth: software that sees OVERFLOW rescans them.

Interrupt coalescing. ``irq_o`` = OR of ``IRQ_STATUS & IRQ_ENABLE``.
``IRQ_STATUS.EV`` is a level, not a latch: it is 1 while ``EQ_PROD -
EQ_CONS >= COAL_COUNT``, or while the queue is not empty and the coalescing
timer has reached ``COAL_TIME`` microseconds (a 1 us tick from a prescaler of
80). The timer runs while ``EQ_PROD != EQ_CONS`` and restarts when software
writes ``EQ_CONS``. So no event is left unsignalled by an acknowledge race.
``OVERFLOW``, ``BUS_ERR`` and ``LOA`` are sticky (W1C) and immediate. ``LOA``
is set the cycle after ALIGNED falls on any highway (a loss pulse from the
highway bank), not by the LOA event, so a loss whose event is dropped in its
pending flag (a regain before the event is sent leaves the flag at INFO 0,
the loss counted in ``EQ_LOST``) still sets it.

Budgets
-------

Assumptions of every figure below, and of the target tests: host memory stalls
each offered beat with probability 0.5 (2 cycles per beat on average) and
acknowledges each accepted beat after 1 to 3 cycles (uniform, mean L = 2), in
order; one descriptor per frame; per-frame events on in both directions;
random payload (1.6 % stuffing); FCS-16 unless stated.

Cycles per byte
~~~~~~~~~~~~~~~

80 MHz against 2,048 timeslots x 8,000 bytes/s = 16.384 M bytes/s per
direction: 80 / 16.384 = **4.88 cycles per timeslot byte**. Each engine handles
one byte per cycle, so each pipeline is 20.5 % occupied by line bytes (the
receive side in bursts of four bytes per word), plus command tokens. The DMA
starts one service per transaction: at most 8 M/s (10 % of cycles) in the
32-octet case below. A service holds its table entry 8 cycles without a bus
transaction (D0 to D5, then its completion's D0 and D1) and about 21 with one
(the transaction's time in the master added); four entries allow about one
service every five cycles (16 M/s).

RAM inventory
~~~~~~~~~~~~~

Accesses are per cycle at peak; "P" = ports. Slow-corner clock-to-data from the
kit's Liberty files: 7.2 to 7.7 ns for the 1,024-deep macros, 9.2 ns for the
4,096-deep ones, about 1 ns setup on enables; every output goes into a flop and
every enable comes from one.

==================  ======================  ====  =========================  ======================================
RAM                 line-card (minimal)     Pts   Peak use                   SG13G2 mapping (minimal: flops unless
                                                                             named)
==================  ======================  ====  =========================  ======================================
rx map              4,096 x 19 (128 x 19)   1P    1 rd/cyc engine; sw, copy  3 x 1P_4096x8
tx map              4,096 x 19 (128 x 19)   1P    same                       3 x 1P_4096x8
rx context          1,024 x 89 (8 x 89)     2P    1 rd + 1 wr / cyc          3 x 2P_1024x32
tx context          1,024 x 104 (8 x 104)   2P    1 rd + 1 wr / cyc          4 x 2P_1024x32
rx config           1,024 x 41 (8 x 41)     1P    1 rd/cyc; sw               1P_1024x64
tx config           1,024 x 32 (8 x 32)     1P    1 rd/cyc; sw               1P_1024x32
rx, tx dma config   1,024 x 60 (8 x 60)     1P    1 rd/cyc; sw               1P_1024x64 each
rx, tx pool         4,096 x 32 (512 x 32)   1P    1/cyc engine + DMA         2 x 1P_4096x16 each (1P_512x32)
pool tags           512 x 8 (64 x 8)        1P    with its pool (bit write)  1P_512x8 each
rx wp, rx rp,       1,024 x 14/13/12/23     2P    1 wr + 1 rd / cyc, bypass  2P_1024x16 x 3, 2P_1024x32
tx wp, tx rp mirr.  (8 x ...)
rx, tx dma state    1,024 x 128 (8 x 128)   1P    1 rd or 1 wr / cyc         2 x 1P_1024x64 each
rx, tx req FIFO     1,024 x 10 (8 x 3)       2P    1 push + 1 pop / cyc       2P_1024x16 each
rx, tx cmd state    1,024 x 16 (8 x 16)      2P    1 rd + 1 wr / cyc          2P_1024x16 each
rx, tx launch FIFO  1,024 x 10 (8 x 3)       2P    1 push + 1 pop / cyc       2P_1024x16 each
==================  ======================  ====  =========================  ======================================

Line-card macro area from the Liberty files: about 7.4 mm2 (maps 0.9,
contexts 1.8, configuration 0.9, pools and tags 1.1, mirrors 0.7, DMA state
1.1, request FIFOs 0.3, command state and launch FIFOs 0.6). Software writes to a channel's pool registers go to
both the engine's and the DMA's configuration RAM, so each RAM has one hardware
reader. Minimal needs one macro per pool (2 KB) and flops elsewhere.

Wishbone master occupancy
~~~~~~~~~~~~~~~~~~~~~~~~~

Busy = cycles with ``wbm_cyc_o`` high = 2 cycles per beat, plus up to L cycles
per transaction that finds the port otherwise idle (its last acknowledge). A
data transaction moves about ``THRESH`` + 0.5 words, so small regions cost more
transactions. Per frame and direction: receive = descriptor prefetch (2 beats,
1 transaction) + data + status (1) + event (1); transmit = descriptor (2, 1)
+ data + write-back (1) + event (1).

==============================  ==========  ===============  ============  ==============
Case                            beats/s     transactions/s   busy, L = 2   busy, half of
                                                             no overlap    L hidden
==============================  ==========  ===============  ============  ==============
32..1,500 octets (mean 766,     8.2 M       2.9 M            **27.7 %**    24.1 %
21.0 k frames/s/dir), 464 ch.
same, 1,024 x 2-slot map        8.2 M       5.5 M            **34.3 %**    27.5 %
32 octets only (460 k/s), 464   11.5 M      5.4 M            42.3 %        35.5 %
32 octets only, 1,024 x 2       11.5 M      8.0 M            48.7 %        38.7 %
==============================  ==========  ===============  ============  ==============

The requirement's load (32..1,500 octets) meets the 40 % limit with either map,
even with no overlap of acknowledge tails (at L = 3 without overlap: 31.3 % and
41.2 %, so the 1,024-channel map is the edge case and is measured). Measured
over the window in which both directions are loaded (``make fullload``,
``busy_pct_window``): 31.1 % (464 channels) and 38.9 % (1,024 x 2), above the
table's figures. A load of only 32-octet frames is not a target and exceeds
40 %: 51.6 % over the loaded window with 1,024 x 2 channels, both directions at
full line rate (``fullload_bunch32``, ``make fullload``; its start under Closing
flag to status write), beyond the table's no-overlap 48.7 %. Status writes and write-backs wait
for the answer of the beat before them (DMA engine, Hand-back writes): 2 per
frame pair, 920 k/s in the 32-octet rows, at most +2.3 % there, +1.2 % where
the right-hand column assumed half of L hidden (the no-overlap column already
counts it); the requirement's load has 42 k/s, +0.1 %. FCS-32 adds two line octets per frame
(fewer frames/s, the same number of receive words for 32 octets): no worse.

Closing flag to status write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Path: flag in the last bit of a timeslot (<= 1 us to finish the byte), word
packing (<= 3 more slots, 2.9 us), FIFO crossing (0.05 us), R0..R6 (0.1 us),
service queue wait, tail data transaction and its acknowledge, status write.

Worst case: 1,024 two-slot channels (one unit, ``THRESH`` = 1 word) close a
receive frame and end a transmit frame in the same 125 us. Two bounds apply,
and the bunch takes the larger of them (each service's time includes its own
transaction's beats, so they overlap rather than add):

- The port: each receive close costs at most 2 tail words + status + event =
  4 beats, each transmit end a write-back and an event = 2 beats; the next
  descriptors were prefetched during the frame. 1,024 x 6 beats x 2 cycles =
  154 us. The hand-back writes' wait for the beat before them (2,048 x L =
  51 us, up to 26 us more after reads) and the events' wait for their status
  acknowledge (up to 26 us) add to that only where no other channel's beat
  fills the wait (four transactions are outstanding); if none were filled, the
  port bound would be near 260 us, past the limit.
- The service rate: four table entries at about 21 cycles a service give about
  0.19 services per cycle, taken by the receive and transmit request FIFOs in
  turn. A close needs one receive service, since the tail words and the status
  word land together at the flag and a pass that the buffer's ``SIZE`` or the
  region's wrap cuts short is served again at once (a continuation, DMA
  engine) instead of queueing again: 1,024 services at about 0.095 per cycle,
  135 us.

Measured (a measurement, not a bound): **148.1 us** worst over 9,216 frames of
20 ms with both directions at full line rate (``fullload_bunch32``, ``make
fullload``), against 250 us, with this start: each channel's first receive
frame opens in line frame 40 of its highway and its transmit start and kick are
written at that frame's pulse, the 16 highways' pulses at random phases over
120 us. The worst is at the first closes; stuffing then moves the channels
apart. Other starts give more, and no ``make fullload`` run makes them: up to
about 196 us with the highways' pulses in phase, and up to 213 us (busy up to
about 54 %) reported for every channel started in the same frame over 5 ms;
still within 250 us.
Receive headroom of such a channel after its request: 2 words = 500 us, so
nothing overruns meanwhile. Wider
channels have larger tails, but the sum of all tails is bounded by the
thresholds, at most 2,048 words in total, which the figure already covers.

FIFO and queue depths
~~~~~~~~~~~~~~~~~~~~~

==========================  =====  ==============================================================
Queue                       Depth  Reason
==========================  =====  ==============================================================
rx afifo per highway        4      one word per 3.9 us; core drains within 64 cycles (0.8 us)
tx request afifo            4      at most 2 requests outstanding per highway
tx byte afifo               4      at most 2 bytes (current + prefetched)
rx pool write queue         16     R0 issues only with credit for 2 writes per byte in flight
dma rx prefetch             3      pool read latency 2 plus one word in hand
dma tx response buffer      32     read bursts issued only with credit for every beat
request FIFOs (rx, tx)      1,024  each channel at most once (``queued``)
dma service table           4      one entry per transaction in flight
wbm work queue              4      four transactions outstanding
wbm fenced queue            8      status + event per frame end; completions wait when full
event staging FIFO          16     bursts of 16 highways or frame ends; its sources' drops counted
command FIFO                8      slave stalls when full; only reset makes the executor wait
executor token, DMA queues  8      E0 keeps a place for every event in E1..E3 and its own
executor CMD_DONE queue     16     two per event in E1..E3 and its own
executor launch FIFOs       1,024  each entry at most once (``queued``)
dma completion FIFO         4      a command item keeps two places, any other item one
==========================  =====  ==============================================================

Longest combinational paths at 80 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================================  ==========================================================
Path                                   How it is kept short
=====================================  ==========================================================
RAM clock-to-data (7.7 / 9.2 ns)       every RAM output lands in a flop, at most one forwarding
                                       or bypass mux before it (R3, mirrors)
RAM enables and addresses              driven from flops (R0 grant, credit decision registered)
R4 scan over 8 bits                    ones run is 3 bits; each step is a compare and an
                                       increment (~3 levels), 8 steps ~ 24 levels
R4b hold-back merge                    compaction of entered bits then a 15-bit shift by
                                       ``hold_n``: ~12 levels
R5 CRC over 0..8 bits                  parallel XOR matrices (6 levels) + 9:1 select
T7 stuffing                            8-step ones-run chain, then a 10-bit result
T8 accumulator                         17-bit shift by ``acc_n`` (5 levels) + mask spread
DMA plan (D3, D4)                      D3 registers the subtractions, compares and address
                                       sums; D4 clamps to the credit, picks the rule, selects
                                       (slack +5.29 ns in D3, +6.78 ns in D4)
wbm response routing                   outstanding table head registered
arbiters over 16 FIFOs                 round robin with a registered grant
=====================================  ==========================================================

Slack figures are from the minimal ``make synth`` netlist at the slow corner,
after buffering and before wires (WNS +2.27 ns). In line-card (``make synth
SYN_CFGS=linecard``) the worst path is the receive map macro's read data into
R3, +0.43 ns (``doc/known_issues.rst``, 80 MHz at the slow corner).
