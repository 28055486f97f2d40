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
``tx_req``/``tx_byte``   afifo <-> tx_engine         {slot, frame start} / {byte}
``mdh_map_if``           tsmap <-> engine            read {hwy, slot} -> {chan, mask, en}; swap
``mdh_poolwr_if``        engine/dma -> bufmgr        {addr, data, byte enable, tag}
``mdh_poolrd_if``        engine/dma <-> bufmgr       {addr} -> {data, tag}, 2-cycle latency
``mdh_ptr_if``           owner -> bufmgr mirror      {chan, pointer} writes; reads by the peer
``mdh_svcreq_if``        engine/dma -> bufmgr        {chan, kind}: data, frame end, done, park
``mdh_svc_if``           bufmgr -> dma               {dir, chan} popped service request
``mdh_wbm_if``           dma/evq -> wbm              work entry / fenced entry / response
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
rx word hw[h] -> core             ``mdh_afifo``        depth 4, Gray pointers
tx request hw[h] -> core          ``mdh_afifo``        depth 4
tx byte core -> hw[h]             ``mdh_afifo``        depth 4
aligned/LOA status hw[h] -> core  ``mdh_sync_2ff``     level, also carried in rx words
================================  ===================  ===============================

The FIFO pointers are the only multi-bit crossings; each is Gray coded and goes
through ``mdh_sync_2ff``. Constraint: ``set_max_delay`` of one core period on
the Gray pointer paths, ``set_false_path`` into the first synchroniser flop is
not used (the max-delay bounds skew).

Reset sweep: after reset the core clears, one address per cycle, the receive
and transmit map RAMs (every entry disabled), the context RAMs (hunt / idle),
the DMA state RAMs (parked) and the configuration RAMs (disabled). It takes
``2*NumHighways*NumSlots`` = 4,096 cycles (51 us) in line-card. Until it ends
the engines drop input, the slave answers ``STATUS.INIT_BUSY`` = 1 and stalls
accesses to RAM-backed windows.

Highway interface (``mdh_hwy``)
-------------------------------

Job. One instance per highway in its bit-clock domain: receive shifter,
transmit shifter, frame-pulse check, and the three FIFOs to the core.

Line conventions. The frame pulse is high for one bit clock and is sampled on
the rising edge at which the first bit of timeslot 0 is sampled. Receive data is
sampled on the rising edge; transmit data is launched on the rising edge and
held for one bit (the framer samples it on the falling edge). Bit 0 of a
timeslot byte inside the block is the first bit on the line (the telecom
"bit 1"). Mask bit i selects line bit i, so Nx56 (the first seven bits, bit 8 is
robbed) is mask ``0x7F``.

Frame-pulse check. A bit counter 0..8*NumSlots-1 flywheels.

==========  =========================================  ======================
State       Event                                      Next
==========  =========================================  ======================
HUNT        pulse                                      CONFIRM (counter := 0)
CONFIRM     pulse at count 0                           ALIGNED (report ALIGN)
CONFIRM     pulse elsewhere, or none at count 0        CONFIRM, counter := 0 on pulse
ALIGNED     pulse at count 0                           ALIGNED, errors := 0
ALIGNED     pulse elsewhere or none at count 0         errors += 1 (ignore pulse)
ALIGNED     errors reaches 3                           HUNT (report LOA)
==========  =========================================  ======================

A misplaced pulse is ignored while ALIGNED (flywheel), so a single early, late
or missing pulse costs nothing; three bad frames in a row declare loss of
alignment (as line framers do for frame alignment signals). Status and events
cross to the core in the receive words (field ``aligned``) and through a
synchronised level.

Receive. The shifter assembles each timeslot byte (line bit 0 in bit 0) and
packs four timeslots into one word ``{group, frame_start, aligned, byte[4]}``
(``group`` = slot/4) written to the receive FIFO once per four timeslots
(3.9 us). Packing cuts FIFO writes and pointer toggles by four; the core
unpacks a word into four bytes on consecutive cycles, which is why a channel
on adjacent timeslots meets itself on consecutive cycles and the receive
pipeline forwards at every distance. While not ALIGNED the shifter keeps the
flywheel running and substitutes 0xFF for every byte: each channel on the
highway then sees seven ones, aborts its frame in flight (reported with ABORT)
and hunts. If the bit clock stops, nothing arrives; the core's per-highway
watchdog (no word for 1,024 core cycles = 12.8 us, more than three word times)
raises CLK_LOSS once and clears when words return.

Transmit. At bit 0 of timeslot s (ALIGNED), the highway pushes a request
``{slot = s+1 mod NumSlots, frame_start = (s+1 == 0)}`` into the request FIFO
and, at bit 7 of slot s, pops the byte for slot s+1 from the byte FIFO into the
output shifter. A missing byte is a transmit FIFO underflow: the slot is sent as
0xFF and TXF_UNDERFLOW is reported (an internal timing fault; an assertion
forbids it while ALIGNED). The highway counts requests minus bytes received;
while HUNT it sends all ones, issues no requests and discards arriving bytes
until that count is zero, so stale bytes never land in a new alignment.

Transmit prefetch budget (line-card, worst case, all 16 highways request in the
same cycle):

==========================================================  =========
Step                                                        Time
==========================================================  =========
request written at bit 0 of slot s                          0
write pointer through 2 core flops + 1 edge uncertainty     37.5 ns
T0 round-robin among 16 highways (one grant per cycle)      200 ns
T0..T9 pipeline, 10 cycles                                  125 ns
byte FIFO write pointer through 2 bit-clock flops + 1 edge  366 ns
**sum**                                                     **729 ns**
needed by bit 7 of slot s (7 bit periods)                   854 ns
margin                                                      125 ns
==========================================================  =========

The core budget inside this is 36 cycles (450 ns); the transmit engine uses at
most 26 (16 arbitration + 10 pipeline). Minimal runs at a quarter of the bit
rate and has four times the margin.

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
(at most 128 reads + 128 writes, under 2 us). Then it posts MAP_SWAPPED(h,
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
copy engine take free cycles (the slave stalls meanwhile, at most 64 cycles
behind a burst of unpacked words).

Receive engine (``mdh_rx_engine``)
----------------------------------

Job. One time-shared pipeline, one byte per cycle, for all channels.

Input. R0 round-robins over the highways' receive FIFOs and over command
tokens (from ``mdh_cmd_if``), pops a word and issues its four bytes on four
consecutive cycles (``{hwy, slot, byte, frame_start}``). R0 issues only when
the pool write queue has room for two writes for every byte in flight (below).

Stages. Every RAM output goes straight into a flop (the 1,024-deep SG13G2
macros need 7.2 to 7.4 ns from clock to data at the slow corner, which leaves
no room for logic in a 12.5 ns cycle).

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

Context entry (per channel, 87 bits, three 32-bit RAM columns):

============  =====  ==================================================================
Field         Bits   Meaning
============  =====  ==================================================================
``state``     2      HUNT, OPEN (flag seen), DISCARD (drop to next flag), STOPPED
``ones``      3      run of ones so far, saturating at 7 (group K, owned by R4)
``hold``      7      hold-back line: the last 7 unstuffed bits (group L, R4b)
``hold_n``    3      bits in ``hold`` (group L)
``octet``     7      partial octet (group P, owned by R5)
``octet_n``   3      bits in ``octet``
``crc``       32     running FCS register (16-bit mode uses [15:0])
``len``       14     octets committed so far, saturating at 16,383
``ovr``       1      frame lost pool space (overrun)
``lv``        1      frame exceeded its limit (length violation)
``stop_req``  1      stop command: finish this frame, then STOPPED
``wp``        13     pool write pointer, words within the region
============  =====  ==================================================================

Bit processing. A transmitter stuffs a 0 after five ones, so six ones can only
be a flag or an abort. R4 walks the ``n`` masked bits in line order with the
ones run: a 0 after five ones is a stuffed zero and is dropped; a 0 after six
ones completes a flag; a seventh one is an abort; every other bit is entered.
Up to two stuffed zeros fall in one byte. R4b appends entered bits to the 7-bit
hold-back and commits the bits pushed out of it; when a flag completes, the
hold-back holds exactly its first seven bits (0111111) and is discarded, so the
committed bits are precisely the frame plus FCS and at most 8 bits commit per
byte. The CRC thus runs over 0 to 8 bits per cycle.

Cases inside one byte (all handled in R4/R4b):

- a flag that started in earlier bytes completes (frame boundary across bytes
  and across timeslots of a superchannel);
- flag completions at bit 0 and bit 7 of the same byte (shared zero:
  ``0111111 0 111111 0``): the second frame is empty and silently dropped;
- a byte that closes one frame and opens the next: commits before the flag go to
  the old frame, bits after it start the new hold-back (they cannot commit in
  the same byte, since at most seven bits follow the flag);
- a flag then seven ones (flag, then abort of an empty frame: silent);
- an abort of a frame with at least one committed bit: status ABORT.

Frame rules. A frame is the committed bits between two flags. Zero committed
bits: dropped silently (idle flags, shared flags). Not a whole number of octets:
NON_OCTET. Fewer than FCS + 1 octets: LEN_VIOL. More octets than the channel's
``MAX_LEN`` or the descriptor buffer: data beyond is not stored, LEN_VIOL.
FCS good iff the CRC register (initialised to all ones, reflected) equals
0xF0B8 (FCS-16) or 0xDEBB20E3 (FCS-32) at the closing flag. The FCS bytes are
stored and counted in the length. All-ones idle after a flag is an abort of an
empty frame: silent.

CRC in one cycle. R5 evaluates the reflected CRC for 0..8 input bits as nine
XOR matrices and selects by ``m`` (a 9:1 mux after a 6-level XOR tree); FCS-16
and FCS-32 are two such blocks selected per channel.

Forwarding. The context RAM is read in R2 and written in R6, so a byte misses
the writes of up to five older bytes in flight (the one in R6 writes in the same
cycle as the read, and the macro does not resolve that collision). Each field
group is owned by the stage that computes it; a byte takes each group from the
nearest older byte of the same channel that has completed it, otherwise from
the RAM. Concretely (Qx is the register after stage x, W the word written in
the previous cycle):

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
rule. Every distance from 1 to 5 is thus covered, and 6 and more read the RAM
after the write. A bound checker recomputes the expected context per channel
in a reference array and asserts the forwarded value equals it at R5.

Commands. Start, stop, abort and reset enter R0 as tokens ``{op, chan}`` and
travel the pipeline like bytes, so forwarding covers them. Reset writes a fresh
context (HUNT, wp := 0); abort closes an open frame with ABORT status and goes
STOPPED; stop sets ``stop_req``, which takes effect at the next closing flag or
abort (a channel in HUNT stops at once); start leaves STOPPED for HUNT.

Pool writes. An octet is written as a byte (byte enable) at ``wp``; the first
octet of a word is written as a whole word with zeros in the other lanes, so pad
bytes are zero; at frame
close the engine pads to the word boundary and writes the status word with
tag = 1. A byte is stored only if at least two words are free (fill computed
from ``wp`` and the rp mirror), so the status word always fits; a frame that
runs out of space stops storing and closes with OVERRUN. A frame that finds no
room even for its status word is lost: ``LOST`` event (with count) and the
per-channel lost counter. A byte causes zero, one or two writes (octet;
octet and status word), queued in the 16-deep pool write queue, which drains one
write per cycle; R0 issues a byte only if the free entries minus two per byte in
R1..R6 are at least two, so the queue never overflows.

Service requests. R6 sends ``{chan, data}`` when the fill crosses the channel's
threshold and ``{chan, frame_end}`` on every status word.

Transmit engine (``mdh_tx_engine``)
-----------------------------------

Job. The mirror pipeline: one request per transmit timeslot, one output byte
per request.

=====  =================================  ==============================================
Stage  Reads                              Computes / writes
=====  =================================  ==============================================
T0     tx request FIFOs, cmd tokens       arbitration, swap at frame start, map address
T1     map RAM                            (RAM access)
T2     map entry                          same-channel interlock; unmapped -> 0xFF;
                                          ctx, cfg, wp-mirror read addresses
T3     ctx, cfg, wp-mirror RAMs           registered
T4     Q3                                 pool address ``base + rp``; pool read
T5     pool RAM                           (RAM access)
T6     pool word, tag                     registered
T7     Q6                                 next symbol: header, data byte, FCS byte, flag,
                                          ones, abort; CRC; stuff -> 8..10 bits
T8     Q7                                 append to the bit accumulator, take ``n`` bits,
                                          spread into mask positions (unused bits = 1)
T9     Q8                                 write ctx, rp mirror; byte to highway FIFO;
                                          events; service request
=====  =================================  ==============================================

Context entry (96 bits): ``state`` (IDLE, FLAGS, DATA, FCS, CLOSE, SKIP,
STOPPED; 3), ``acc`` (17) and ``acc_n`` (5) bit accumulator, ``ones`` (3),
``crc`` (32), ``flags`` (flags sent since the last frame, saturating; 4),
``remain`` (octets left in the frame; 14), ``rp`` (byte pointer in the region;
15), ``stop_req``/``abort_req`` (2), spare 1.

Symbols. Each request needs ``n`` = popcount(mask) bits. If ``acc_n < n`` the
engine appends one symbol: a data byte stuffed to 8..10 bits (the ones run
carries across bytes and timeslots), an FCS byte (complemented CRC, least
significant byte first, stuffed), a flag (8 bits, not stuffed), 0xFF in all-ones
idle, or the abort 0xFE (a zero and seven ones). Since a symbol has at least
8 >= n bits, one symbol per request keeps ``acc_n >= 0``; ``acc`` never holds
more than 7 + 10 = 17 bits.

Between frames. After a closing flag, ``flags`` = 1. A new frame starts when its
header word is in the pool and either the whole frame or at least half the
region is present, and ``flags >= MIN_FLAGS`` (1 means the closing flag opens
the next frame: single shared flag). In flag idle the engine sends flags until
then; in all-ones idle it sends 0xFF and always sends an opening flag first.

Underrun. In DATA, a byte that is not yet in the pool is an underrun: the engine
sends the abort, posts UNDERRUN, and enters SKIP, in which every request moves
``rp`` past all the frame's bytes already present (one add and one compare, no
loop) until the frame's remaining octets are consumed; then IDLE.

Unmapped or disabled. A slot whose map entry has ``en`` = 0 is sent as 0xFF
without touching any context. A mapped channel that is STOPPED sends its idle
fill (flags or ones per configuration).

Same channel close together. Requests for one channel come from one highway
and are one timeslot (78 cycles) apart, so T2 simply holds a request whose
channel is in T3..T9 until it leaves (never taken in normal operation; counted
by a cover point). This is a correct stall, not forwarding, because the
transmit pool read sits between context read and write.

Commands. Tokens as in receive: stop sets ``stop_req`` (finish the frame, then
STOPPED); abort sends the abort now, SKIPs the rest of the frame and stops;
reset re-initialises the context (``rp`` := region start, IDLE).

Buffer manager (``mdh_bufmgr``)
-------------------------------

Job. Two 16 KB pools (receive, transmit) of 32-bit words with a one-bit tag per
word, split among channels in 16-byte units; the pointer mirrors; the service
request queues.

Regions. Each channel has, per direction, ``POOL_BASE`` (unit index) and
``POOL_UNITS`` (1..1,024) in its configuration. The region is a circular buffer
of ``4*POOL_UNITS`` words; pointers wrap by compare-and-reset, never by a
divide. Regions are changed only while the channel is stopped in that direction
and then reset (software rule; overlap of two regions is a software error that
the hardware does not search for). Sizing guide: 8 bytes per timeslot
(one 125 us frame per timeslot is 1 ms of line time per unit of 16 bytes for a
two-slot channel); 16 KB / 2,048 timeslots gives exactly that.

Frame boundaries. Receive: frames start word-aligned; the tagged word after a
frame's data is its status ``{status bits, length}``. Transmit: the DMA writes a
tagged header word ``{length}`` and then the frame's words; the engine knows the
last octet from the length.

Pointers. Receive ``wp`` is owned by the engine (in its context) and mirrored in
``rx_wp_mirror`` for the DMA; receive ``rp`` is owned by the DMA and mirrored
in ``rx_rp_mirror`` for the engine. Transmit the other way round. Each mirror is
written by its owner only; the reader sees a value at most a few cycles old,
which is always conservative (less data, less space).

Service requests. Per direction and channel, three flop bits: ``queued``,
``dirty``, ``parked``.

==========================================  ==========================================
Event                                       Action
==========================================  ==========================================
engine request, not queued, not parked      push chan into the request FIFO, queued
engine request, queued                      dirty := 1
DMA done(chan), dirty                       dirty := 0, push again (stay queued)
DMA done(chan), not dirty                   queued := 0
DMA park(chan) (ring empty, bus error)      parked := 1, queued := 0, dirty := 0
kick or start command                       parked := 0, push if not queued
==========================================  ==========================================

Engine and DMA events for the same channel in one cycle are resolved in one
update, so no request is lost. The FIFO holds each channel at most once, so a
1,024-deep FIFO (RAM) can never overflow. Re-pushes from the DMA wait in a
one-entry register when the engine pushes in the same cycle.

Thresholds. Receive: request when the fill reaches ``RX_THRESH`` words
(default half the region, at most 16 words) or at any frame end. Transmit:
request when the free space reaches ``TX_THRESH`` words (same default) and the
ring is not parked.

Overrun (receive) and underrun (transmit) are the engines' (above); the buffer
manager never drops a write: the receive pool write queue and the DMA's pool
writes are arbitrated onto the single-port pool, engine first.

DMA engine (``mdh_dma``, ``mdh_wbm``)
-------------------------------------

Job. Serve the request queues: move data between pools and host buffers, fetch
descriptors, write status and descriptor write-back, through one Wishbone B4
pipelined master.

Scheduling. The DMA pops the receive and transmit request FIFOs alternately
(round robin, skipping an empty one). Each pop is one service of one channel;
a channel is never in two services at once (``queued``). No RAM is searched:
the FIFOs hold exactly the channels that need work.

Service pipeline. D0 pop; D1 read DMA state, configuration and the peer pointer
mirror; D2 registered; D3 plan: words available (rx: ``wp - rp``; tx: free
space and the descriptor's remaining bytes), burst length up to 16 beats, not
crossing the region's wrap or the host buffer's end; D4 enqueue the burst into
the work queue (waits while 4 bursts are outstanding) and write the DMA state.
A new service can start every cycle the work queue accepts.

DMA state per channel (receive): ring base, ring size, head index, current
buffer address, buffer size, bytes written, descriptor valid, next-descriptor
fetched, rp, error; (transmit): the same with bytes read, frame length, header
written.

Pool side of a service. Receive: the DMA reads pool words ``rp`` onwards
through a 3-word prefetch buffer (the pool's second user after the engine's
write queue) and issues a beat only for a word it holds, dropping STB while it
waits; the burst ends early at a tagged word. The look-ahead of one word tells
whether the current word is a frame's last data word, whose ``SEL`` then comes
from the status length. Only completed words (below the ``wp`` mirror) are
moved, and a frame's last data word is completed by the same close that writes
its status word, so the look-ahead never waits for a word that may not come.
Transmit: read data land in a 32-word response buffer and then in the pool
(after the engine's reads); a read burst is issued only when the buffer has
room for its beats and all read beats outstanding, so a response is never
refused.

Receive service. If no descriptor is held, enqueue a 2-beat descriptor read of
the ring head (the response returns to the DMA as a service of kind
``desc``); OWN = 0 means the ring is empty: park, post RING_EMPTY once, and
wait for a kick. Otherwise move up to 16 words from the pool to the buffer. When
the words moved reach a status word, the service enqueues in the fenced queue:
the descriptor status write (fence: the last data burst of the frame), then the
FRAME_DONE event (fence: the status write); then it advances the head and
fetches the next descriptor.

Transmit service. If no descriptor is held, fetch the ring head; OWN = 0: park
(RING_EMPTY once). Otherwise write the header word to the pool (once per frame)
and read up to 16 words of the frame into the pool, as far as the region has
space. After the last data read is acknowledged (fence), write back the
descriptor (OWN = 0) and post FRAME_DONE; advance and fetch the next.

``mdh_wbm``. Two queues feed the master port:

- the work queue: bursts of 1..16 beats (read or write, incrementing
  addresses), each with a sequence tag, issued in order;
- the fenced queue (8 deep): single-beat writes, each naming the tag it must
  wait for; issued when that tag and all earlier ones have been acknowledged,
  with priority over the work queue.

Up to four bursts (a single beat counts as one) are outstanding. CYC stays high
while any beat is queued or outstanding and falls when the port is idle. A
stalled request holds STB, WE, ADR, SEL and DAT. Responses are matched to
requests in order through a 4-entry outstanding table ``{tag, client, chan,
beats}``; read data go to the transmit pool or to the descriptor register of
the service that asked.

Fence failure. An entry whose burst got ERR completes as failed; a fenced
write whose dependency failed is not issued and completes as failed itself, so
the event fenced on a cancelled status write is cancelled too.

Reset of a channel. The DMA part of a reset parks the channel, waits until none
of the four outstanding entries belongs to it (four comparators), rewrites its
state (head 0, no descriptor, ``rp`` := 0 with its mirror), and reports to the
command executor, which posts CMD_DONE only when the engine part (fresh
context, ``wp`` := 0 with its mirror) is done as well.

Bus errors. ERR ends its beat only; the master keeps CYC and collects every
other outstanding response normally, so bursts of other channels complete and
are delivered. The channel of the failed beat gets ``error``: its later beats
still in flight are acknowledged and discarded (their pool data stay; the
channel is parked), its fenced writes are cancelled, BUS_ERR(dir, chan, kind)
is posted, and it stays parked until a reset command. No other channel is
touched.

Registers and events (``mdh_regs``, ``mdh_evq``)
------------------------------------------------

Slave. Wishbone B4 pipelined, one request accepted per cycle when not stalled,
responses in order, one cycle of latency for flop registers and three for
RAM-backed windows (the slave stalls while a RAM answer is pending or a RAM
port is busy). ERR answers: an unmapped address, a write with ``SEL`` not
4'hF, a write to a read-only register, a shadow-map write to a highway whose
swap is pending or copying. A command write while the command FIFO is full
stalls; it is not an error.

Commands. ``CMD`` = ``{op, dir, chan}`` goes into an 8-deep FIFO; the
executor sends receive tokens to R0, transmit tokens to T0, and DMA actions to
the DMA (reset of the DMA state; kick). Each command ends with CMD_DONE(op,
dir, chan), posted when its effect is complete:

=======  =======================================  =======================================
Op       Receive                                  Transmit
=======  =======================================  =======================================
start    HUNT; DMA unparks                        IDLE fill, DMA unparks and fetches
stop     finish the frame in flight (its status   finish the frame on the line, then
         written), then STOPPED                   STOPPED; later frames stay in the ring
abort    close the frame in flight with ABORT     send abort now, drop the frame, STOPPED
         status now, STOPPED
reset    drop the frame, context and pool         context, pool pointers and DMA state
         pointers and DMA state cleared, head     cleared, head index 0, STOPPED
         index 0, STOPPED
kick     descriptors were given: unpark           frames were queued: unpark
=======  =======================================  =======================================

Events. Sources post ``{type, dir, chan, info, fence}`` into a 16-deep staging
FIFO (round robin over sources). The writer takes an entry, writes it at
``EQ_BASE + 4*prod`` as a fenced write (after the status it reports), and
increments ``prod`` when it is acknowledged. Full queue (``prod - cons ==
size``): the event is not written; ``EQ_LOST`` counts it and, when space
returns, the next entry written is an OVERFLOW event carrying the count; the
overflow interrupt is immediate. Rings stay the truth: software that sees
OVERFLOW rescans its rings. A staging FIFO that is full behaves the same (drop,
count, OVERFLOW).

Interrupt coalescing. ``irq_o`` = ``IRQ_STATUS & IRQ_ENABLE``. ``IRQ_STATUS.EV``
is set when events written since the last acknowledge reach ``COAL_COUNT``, or
when the oldest of them is ``COAL_TIME`` microseconds old (a 1 us tick from a
prescaler of 80); errors (OVERFLOW, BUS_ERR, LOA) set it at once. Writing 1 to
``IRQ_STATUS.EV`` clears it and restarts both counters.

Budgets
-------

Cycles per byte
~~~~~~~~~~~~~~~

80 MHz against 2,048 timeslots x 8,000 bytes/s = 16.384 M bytes/s per
direction: 80 / 16.384 = **4.88 cycles per timeslot byte**. Each engine handles
one byte per cycle, so each pipeline is 20.5 % occupied by line bytes, plus
command tokens (negligible). The DMA service pipeline accepts one service per
cycle; at full load it sees about 1.5 M services/s (2 %).

RAM inventory
~~~~~~~~~~~~~

Accesses are per cycle at peak; "P" = port.

==================  ======================  ====  =========================  =========================================
RAM                 line-card (minimal)     Pts   Peak use                   SG13G2 mapping (minimal)
==================  ======================  ====  =========================  =========================================
rx map              4,096 x 19 (128 x 19)   1P    1 rd/cyc engine; sw, copy  3 x 1P_4096x8 (flops)
tx map              4,096 x 19 (128 x 19)   1P    same                       3 x 1P_4096x8 (flops)
rx context          1,024 x 87 (8 x 87)     2P    1 rd + 1 wr / cyc          3 x 2P_1024x32 (flops)
tx context          1,024 x 96 (8 x 96)     2P    1 rd + 1 wr / cyc          3 x 2P_1024x32 (flops)
rx config           1,024 x 36 (8 x 36)     1P    1 rd/cyc; sw               1P_1024x64 (flops)
tx config           1,024 x 27 (8 x 27)     1P    1 rd/cyc; sw               1P_1024x32 (flops)
rx/tx dma config    1,024 x 59 (8 x 59)     1P    1 rd/cyc; sw               1P_1024x64 each (flops)
rx pool             4,096 x 32 (512 x 32)   1P    1 wr/cyc + DMA rd          2 x 1P_4096x16 (1P_512x32)
tx pool             4,096 x 32 (512 x 32)   1P    1 rd/cyc + DMA wr          2 x 1P_4096x16 (1P_512x32)
pool tags (each)    512 x 8 (64 x 8)        1P    with its pool (bit write)  1P_512x8 (flops)
rx/tx wp mirror     1,024 x 13 (8 x 10)     2P    1 wr + 1 rd / cyc          2P_1024x16 (flops)
rx/tx rp mirror     1,024 x 15 (8 x 12)     2P    1 wr + 1 rd / cyc          2P_1024x16 (flops)
rx/tx dma state     1,024 x 128 (8 x 128)   1P    1 rd or 1 wr / cyc         2 x 1P_1024x64 (flops)
rx/tx request FIFO  1,024 x 10 (8 x 3)      2P    1 push + 1 pop / cyc       2P_1024x16 (flops)
==================  ======================  ====  =========================  =========================================

RAMs of 128 entries or fewer are flop arrays behind the same wrapper. Line-card
macro area from the kit's Liberty files: about 6.5 mm2 (pools and tags 1.1,
contexts 1.6, maps 0.9, DMA state 1.1, mirrors and request FIFOs 0.9, config
0.9). Software writes to a channel's pool registers go to both the engine's and
the DMA's configuration RAM, so each RAM has one hardware reader.

Wishbone master occupancy
~~~~~~~~~~~~~~~~~~~~~~~~~

Busy = cycles with ``wbm_cyc_o`` high. Host memory stalls each request cycle
with probability 0.5, so a beat takes 2 cycles on average; four bursts
outstanding hide the acknowledge latency except when the port drains. Per frame
and direction (one descriptor per frame, per-frame events on):

======================================  =====================  =====================
Item                                    32-byte frames         32..1,500 (mean 766)
======================================  =====================  =====================
line bytes/frame (FCS-16, 1 flag,       35.6                   781
random data, 1.6 % stuffing)
frames/s per direction                  460 k                  21.0 k
rx beats: desc 2 + data + status 1 +    2 + 9 + 1 + 1 = 13     2 + 192 + 1 + 1 = 196
event 1
tx beats: desc 2 + data + wb 1 + ev 1   2 + 8 + 1 + 1 = 12     2 + 192 + 1 + 1 = 196
beats/s both directions                 11.5 M                 8.2 M
busy cycles/s (2 per beat)              23.0 M = 28.8 %        16.5 M = 20.6 %
drain tails (port idles, +4 cycles,     +1.5 %                 +0.1 %
one per frame end at worst)
**total**                               **30.3 %**             **20.7 %**
======================================  =====================  =====================

FCS-32 adds two line bytes per frame: 32-byte frames give 436 k frames/s, 9 data
words on receive, 28.7 %; the long mix is unchanged within 0.1 %. All under the
40 % limit; the 32-byte case is the bound and is measured by a test.

Closing flag to status write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Path: flag in the last bit of a timeslot (<= 1 us to finish the byte), word
packing (<= 3 more slots, 2.9 us), FIFO crossing (0.05 us), R0..R6 (0.1 us),
service queue wait, tail data burst and its acknowledges, status write.

Worst case: all 1,024 channels (two slots each, 16-byte regions, threshold 2
words) close a frame in the same 125 us. Each closing service moves at most
3 words (threshold 2 plus a partial word) and enqueues status and event: 5 beats
= 10 cycles, so the last of 1,024 waits 10.2 k cycles = 128 us. Transmit
services interleave (round robin) but at full load take about 15 % of the port
(512 words and 460 k/s x 4 beats per 125 us), stretching it to 151 us. Total
about 156 us against 250 us. Channels with larger regions have larger tails
but fewer of them exist: the sum of all tails is bounded by half of each region,
8 KB = 2,048 words = 4,096 cycles, which is inside the figure above.

FIFO and queue depths
~~~~~~~~~~~~~~~~~~~~~

==========================  =====  ==============================================================
Queue                       Depth  Reason
==========================  =====  ==============================================================
rx afifo per highway        4      one word per 3.9 us; core drains within 64 cycles (0.8 us)
tx request afifo            4      at most 2 requests outstanding per highway
tx byte afifo               4      at most 2 bytes (current + prefetched)
rx pool write queue         16     R0 issues only with credit for 2 writes per byte in flight
dma rx prefetch             3      pool read latency 2 plus one word of look-ahead
dma tx response buffer      32     read bursts issued only with credit for every beat
request FIFOs (rx, tx)      1,024  each channel at most once (``queued``)
wbm work queue              4      four bursts outstanding
wbm fenced queue            8      status + event per frame end; services wait when full
event staging FIFO          16     bursts of 16 highways or frame ends; overflow counted
command FIFO                8      slave stalls when full
==========================  =====  ==============================================================

Longest combinational paths at 80 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================================  ==========================================================
Path                                   How it is kept short
=====================================  ==========================================================
RAM clock-to-data (7.4 ns slow)        every RAM output lands in a flop; at most one 2:1 or
                                       3:1 forwarding mux before it (R3)
R4 scan over 8 bits                    ones run is 3 bits; each step is a compare and an
                                       increment (~3 levels), 8 steps ~ 24 levels
R4b hold-back merge                    compaction of entered bits then a 16-bit shift by
                                       ``hold_n``: ~12 levels
R5 CRC over 0..8 bits                  parallel XOR matrices (6 levels) + 9:1 select
T7 stuffing                            8-step ones-run chain, then a 10-bit result
T8 accumulator                         17-bit shift by ``acc_n`` (5 levels) + mask spread
wbm response routing                   outstanding table head registered
arbiters over 16 FIFOs                 round robin with a registered grant
=====================================  ==========================================================
