Meander-HDLC registers and host-memory formats
==============================================

All registers are 32 bits, little-endian, at byte addresses on the Wishbone
slave (``wbs_adr_i[19:0]``). Access types: RW read/write, RO read-only (write
gives ERR), WO write-only (reads return 0), W1C write 1 to clear. Reserved bits
read 0 and must be written 0. Every access must have ``SEL`` = 4'hF; any other
``SEL``, an unmapped address or a write to an RO register is answered with ERR.
``sw/include/mdh_regs.h`` carries the same names and positions.

C = ``NumChannels``, H = ``NumHighways``, S = ``NumSlots``.

Address map
-----------

=====================  ===========================  ==========================================
Range (line-card)      Window                       Entry
=====================  ===========================  ==========================================
0x00000 - 0x000FF      global registers             below
0x10000 - 0x11FFF      receive map, shadow (RW)     ``0x10000 + 4*(h*S + s)``
0x12000 - 0x13FFF      receive map, active (RO)     ``0x10000 + 4*H*S + 4*(h*S + s)``
0x14000 - 0x15FFF      transmit map, shadow (RW)    ``0x14000 + 4*(h*S + s)``
0x16000 - 0x17FFF      transmit map, active (RO)    ``0x14000 + 4*H*S + 4*(h*S + s)``
0x40000 - 0x47FFF      channel configuration (RW)   ``0x40000 + 32*c``, 8 words
0x50000 - 0x53FFF      channel DMA status (RO)      ``0x50000 + 16*c``, 4 words
=====================  ===========================  ==========================================

The active copy of a map starts ``4*H*S`` bytes after its shadow: 0x2000 in
line-card (the ranges above), 0x100 in minimal, where the windows are

=====================  ===========================  ==========================================
Range (minimal)        Window                       Entry
=====================  ===========================  ==========================================
0x10000 - 0x100FF      receive map, shadow (RW)     ``0x10000 + 4*(h*32 + s)``
0x10100 - 0x101FF      receive map, active (RO)     ``0x10100 + 4*(h*32 + s)``
0x14000 - 0x140FF      transmit map, shadow (RW)    ``0x14000 + 4*(h*32 + s)``
0x14100 - 0x141FF      transmit map, active (RO)    ``0x14100 + 4*(h*32 + s)``
0x40000 - 0x400FF      channel configuration (RW)   ``0x40000 + 32*c``, c < 8
0x50000 - 0x5007F      channel DMA status (RO)      ``0x50000 + 16*c``, c < 8
=====================  ===========================  ==========================================

Addresses beyond the configuration's H, S or C inside a window answer ERR.

Global registers
----------------

=======  ================  ====  =====================================================
Offset   Name              Type  Fields
=======  ================  ====  =====================================================
0x000    ``ID``            RO    [31:0] 0x4D444843 ("MDHC")
0x004    ``VERSION``       RO    [31:16] major, [15:0] minor; reads 0x00000100
0x008    ``CAPS``          RO    [7:0] H, [15:8] S/4, [31:16] C
0x00C    ``CTRL``          RW    [0] ``ENABLE``: 0 receives every mapped slot as
                                 0xFF (open frames abort) and sends all ones on
                                 every transmit slot (reset 0); [1] ``EQ_EN``: 1
                                 writes events to the queue, 0 counts them in
                                 ``EQ_LOST`` instead (reset 0)
0x010    ``STATUS``        RO    [0] ``INIT_BUSY`` reset sweep running,
                                 [1] ``CMD_FULL`` command FIFO full,
                                 [2] ``EQ_BUSY`` an event allocated and not yet
                                 acknowledged (queued or on the bus)
0x014    ``CMD``           WO    [2:0] ``OP`` (1 start, 2 stop, 3 abort, 4 reset,
                                 5 kick), [8] ``DIR`` (0 receive, 1 transmit),
                                 [25:16] ``CHAN``; another ``OP`` or a ``CHAN``
                                 >= C answers ERR
0x018    ``MAP_SWAP``      WO    [15:0] receive highways, [31:16] transmit highways:
                                 1 requests a swap at that highway's next frame;
                                 a bit for a highway whose swap is pending merges
                                 with it; written during the copy it requests a
                                 further swap at the next frame; to move a
                                 channel between highways, swap the old highway,
                                 wait for its MAP_SWAPPED, then swap the new one
                                 (in one write the moved channel may lose its
                                 transmit frame in flight)
0x01C    ``MAP_BUSY``      RO    [15:0] receive, [31:16] transmit: swap pending or
                                 shadow copy running
0x020    ``HWY_STATUS``    RO    [15:0] ``ALIGNED``, [31:16] ``CLK_OK`` (a word
                                 received since reset, no CLK_LOSS)
0x024    ``HWY_ERR``       W1C   [15:0] ``FP_ERR`` a bad frame (pulse missing or
                                 misplaced) in CONFIRM or ALIGNED; none in HUNT,
                                 [31:16] ``TXF_UFL`` transmit FIFO
                                 underflow (internal fault)
0x028    ``MAP_WR_ERR``    RO    [15:0] shadow writes refused while busy (saturating,
                                 cleared by reset)
0x030    ``EQ_BASE``       RW    [31:2] event queue address (4-byte aligned)
                                 (reset 0)
0x034    ``EQ_SIZE``       RW    [3:0] log2 of entries, 4..15 (reset 4)
0x038    ``EQ_PROD``       RO    [15:0] producer count (free running)
0x03C    ``EQ_CONS``       RW    [15:0] consumer count, written by software
0x040    ``EQ_LOST``       RO    [15:0] events not written (queue full, the
                                 write got ERR, ``CTRL.EQ_EN`` = 0, or dropped
                                 by its source while the event path was
                                 blocked), saturating; reduced by N when an
                                 OVERFLOW event carrying N is written
0x044    ``IRQ_STATUS``    W1C   [0] ``EV`` coalesced events (a level, read-only:
                                 see below), [1] ``OVERFLOW``, [2] ``BUS_ERR``,
                                 [3] ``LOA`` (sticky, write 1 to clear; set at
                                 each loss of alignment, whether or not its LOA
                                 event with ``INFO`` 1 is kept, not when
                                 alignment is gained, nor at a CLK_LOSS of a
                                 highway not ALIGNED); ``BUS_ERR``
                                 is set by an event-queue write that got ERR (a
                                 data, descriptor, status or write-back ERR is
                                 reported by its channel's BUS_ERR event and
                                 ``*_DSTAT.BUS_ERR``)
0x048    ``IRQ_ENABLE``    RW    same bits as ``IRQ_STATUS`` (reset 0)
0x04C    ``COAL_COUNT``    RW    [15:0] events per interrupt (0 acts as 1)
                                 (reset 0)
0x050    ``COAL_TIME``     RW    [15:0] microseconds from the first unacknowledged
                                 event to the interrupt (0 = count only)
                                 (reset 0)
0x054    ``BUS_TIMEOUT``   RW    [15:0] core clocks without an answer, after an ERR
                                 with beats outstanding, before the master ends
                                 the cycle and re-issues the other transactions
                                 (reset 64; 0 = never)
=======  ================  ====  =====================================================

Event queue indices: entry k is written at ``EQ_BASE + 4*(k mod 2^EQ_SIZE)``;
``EQ_PROD`` counts entries whose write has been acknowledged, in order; the
queue is full when the entries allocated minus ``EQ_CONS`` equal
``2^EQ_SIZE`` (16-bit arithmetic). Writing ``EQ_BASE`` or ``EQ_SIZE`` sets the
producer, the allocation count and ``EQ_CONS`` to 0 (``EQ_LOST`` is kept); it
answers ERR while
``CTRL.EQ_EN`` = 1 or ``STATUS.EQ_BUSY`` = 1.

``IRQ_STATUS.EV`` is 1 while ``EQ_PROD - EQ_CONS >= COAL_COUNT``, or while
``EQ_PROD != EQ_CONS`` and the coalescing timer has reached ``COAL_TIME``; the
timer runs while the queue is not empty and restarts when ``EQ_CONS`` is
written. Writing ``EQ_CONS`` is therefore the acknowledge of ``EV``.
``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.

Map entry
---------

=======  ==========  =======================================================
Bits     Field       Meaning
=======  ==========  =======================================================
[9:0]    ``CHAN``    channel (upper bits beyond log2 C must be 0)
[23:16]  ``MASK``    bit i = use line bit i of the slot (bit 0 first on the
                     line); 0xFF Nx64, 0x7F Nx56
[31]     ``EN``      1 = slot carries ``CHAN``; 0 = unused (receive ignores
                     it, transmit sends 0xFF)
=======  ==========  =======================================================

A write to a shadow entry whose highway has ``MAP_BUSY`` set for that direction
gets ERR and counts in ``MAP_WR_ERR``. ``EN`` = 1 with ``MASK`` = 0 behaves as
``EN`` = 0.

Channel configuration (``0x40000 + 32*c``)
------------------------------------------

=======  ===============  ==============================================================
Offset   Name             Fields
=======  ===============  ==============================================================
+0x00    ``RX_CFG``       [0] ``FCS32``, [1] ``FRAME_EV`` post FRAME_DONE per frame,
                          [29:16] ``MAX_LEN`` octets including FCS (0 = 16,383)
+0x04    ``RX_POOL``      [9:0] ``BASE`` unit, [20:10] ``UNITS`` 0..1,024 (0 = no
                          region: every frame is LOST), [26:22] ``THRESH`` words
                          1..16 (0 = min(16, ``UNITS``)); in effect at most
                          half the region, 2 * ``UNITS`` words, and on receive
                          1 word when ``UNITS`` is 1
+0x08    ``RX_RING``      [31:3] ring address (8-byte aligned)
+0x0C    ``RX_RING_SZ``   [3:0] log2 of descriptors, 1..12
+0x10    ``TX_CFG``       [0] ``FCS32``, [1] ``FRAME_EV``, [2] ``IDLE_ONES`` (0 flags,
                          1 all ones), [7:4] ``MIN_FLAGS`` 1..15 (0 acts as 1)
+0x14    ``TX_POOL``      as ``RX_POOL``
+0x18    ``TX_RING``      as ``RX_RING``
+0x1C    ``TX_RING_SZ``   as ``RX_RING_SZ``
=======  ===============  ==============================================================

Write a direction's configuration only while that direction is stopped, then
issue reset and start. The hardware does not check that pool regions are
disjoint; overlapping regions corrupt both channels.

Channel DMA status (``0x50000 + 16*c``, RO)
-------------------------------------------

=======  ===============  ===============================================================
Offset   Name             Fields
=======  ===============  ===============================================================
+0x0     ``RX_DSTAT``     [11:0] ``HEAD`` next descriptor index to fetch, [16]
                          ``PARKED`` (ring empty), [17] ``BUS_ERR`` a transfer got
                          ERR (stopped until reset)
+0x4     ``TX_DSTAT``     as ``RX_DSTAT``
+0x8     ``TX_TAIL``      [11:0] next descriptor index to return (sent frames)
+0xC     reserved         ERR
=======  ===============  ===============================================================

Receive descriptor (8 bytes, ring of 2^``RX_RING_SZ``)
------------------------------------------------------

=======  =======  ==========  ===============================================================
Word     Bits     Field       Meaning
=======  =======  ==========  ===============================================================
0        [31:2]   ``ADDR``    buffer address (4-byte aligned); [1:0] ignored
1        [13:0]   ``SIZE``    host: buffer size in bytes, a multiple of 4 ([1:0] ignored);
                              data are written as whole words, the pad bytes of the
                              last word are zero; octets beyond ``SIZE`` are dropped and
                              the status says ``LENGTH`` = ``SIZE``, ``LEN_VIOL``
1        [31]     ``OWN``     host sets 1 to give the buffer (after writing word 0);
                              hardware writes 0
=======  =======  ==========  ===============================================================

Word 1 after the hardware writes it (status word; also the pool's status word):

=======  ==============  ========================================================
Bits     Field           Meaning
=======  ==============  ========================================================
[13:0]   ``LENGTH``      octets written to the buffer, FCS included; whole octets
                         only (the trailing bits of a non-octet frame are not
                         stored)
[16]     ``FCS_ERR``     FCS check failed
[17]     ``ABORT``       seven ones, or an abort command, ended the frame
[18]     ``NON_OCTET``   bits between flags not a multiple of 8
[19]     ``LEN_VIOL``    shorter than FCS + 1 octets, or longer than ``MAX_LEN``
                         or ``SIZE`` (data beyond were dropped)
[20]     ``OVERRUN``     the pool region filled; data beyond were dropped
[30]     ``ERR``         OR of bits [20:16]
[31]     ``OWN``         0
=======  ==============  ========================================================

Transmit descriptor (8 bytes)
-----------------------------

=======  =======  ==========  ===============================================================
Word     Bits     Field       Meaning
=======  =======  ==========  ===============================================================
0        [31:2]   ``ADDR``    frame address (4-byte aligned)
1        [13:0]   ``LENGTH``  frame octets without FCS, 1..16,383
1        [31]     ``OWN``     host sets 1 (after writing word 0); hardware writes 0
                              (only byte 3 of word 1,
                              ``SEL`` = 4'b1000, bits [30:24] = 0) when the frame has
                              been sent, or aborted by underrun or an abort command.
                              Descriptors return in ring order. After a stop or abort,
                              descriptors still owned were not sent and are sent after
                              the next start; after a reset the ring starts again at 0
=======  =======  ==========  ===============================================================

Bring-up
--------

1. Reset; wait until ``STATUS.INIT_BUSY`` = 0.
2. Event queue: ``EQ_BASE``, ``EQ_SIZE``, ``COAL_COUNT``, ``COAL_TIME``,
   ``IRQ_ENABLE``, then ``CTRL.EQ_EN`` = 1 (events before it are counted in
   ``EQ_LOST`` and reported by one OVERFLOW event).
3. Channel configuration of each direction used.
4. Shadow maps, ``MAP_SWAP``, wait until ``MAP_BUSY`` = 0 (a highway without a
   bit clock swaps too).
5. Per channel and direction: ``CMD`` reset, then start.
6. ``CTRL.ENABLE`` = 1.

Setting ``ENABLE`` first and configuring afterwards also works; channels
carry traffic once started.

Event entry (4 bytes)
---------------------

=======  ==========  =============================================================
Bits     Field       Meaning
=======  ==========  =============================================================
[15:0]   ``INFO``    per type, below
[25:16]  ``CHAN``    channel, or highway for highway events
[26]     ``DIR``     0 receive, 1 transmit
[30:27]  ``TYPE``    below
[31]     ``PHASE``   NOT bit ``EQ_SIZE`` of the producer count: 1 on the first pass
                     through the queue, 0 on the second, and so on
=======  ==========  =============================================================

=====  ================  ==================================================================
Type   Name              ``INFO``
=====  ================  ==================================================================
1      ``FRAME_DONE``    [11:0] ring index of the descriptor written, [15] receive error
                         summary (status ``ERR``)
2      ``RING_EMPTY``    0: the head descriptor was not owned (also with no data waiting);
                         the channel parks until a kick; posted at each park
3      ``UNDERRUN``      [7:0] frames sent or aborted on the channel since its reset
                         before this one, mod 256 (0 for the first) (transmit): the
                         frame was aborted on the line
4      ``LOST``          0 (receive): a frame found no pool space for its status
5      ``BUS_ERR``       [1:0] 0 data, 1 descriptor read, 2 status or write-back
6      ``CMD_DONE``      [2:0] ``OP``, [5:4] ``RESULT``: 0 done (the command's effect
                         is complete), 1 ended by a later abort or reset of the
                         channel and direction, 2 refused (a command was already
                         waiting); one per command, in command order per channel
                         and direction, except a kick's (at once) and a refusal's
                         (at once) (``architecture.rst``,
                         Registers and events)
7      ``MAP_SWAPPED``   0; ``CHAN`` = highway, ``DIR`` = map direction
8      ``LOA``           [0] 1 alignment lost (three bad frames, or CLK_LOSS while
                         ALIGNED), 0 alignment gained (also the first alignment after reset)
9      ``CLK_LOSS``      [0] 1 no words for 25.6 us (minimal 102 us), counted from the
                         first bit clocks after reset or the last word; 0 words again
10     ``TXF_UFL``       0; transmit FIFO underflow on highway ``CHAN``
11     ``OVERFLOW``      number of events not written (saturating at 65,535): queue
                         full, ``CTRL.EQ_EN`` = 0, write ERR, or dropped by its
                         source while the event path was blocked
=====  ================  ==================================================================

Pool words (internal, for reference)
------------------------------------

Receive status word (tag 1): the receive descriptor status word layout with
``OWN`` = 0. Transmit header word (tag 1): [13:0] frame length, [31:14] 0.
