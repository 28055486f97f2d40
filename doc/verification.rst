Meander-HDLC verification plan
==============================

Expected values come from one transaction-level reference model written from
``architecture.rst``, ``registers.rst`` and the requirements, never from the
RTL; the 32-bit FCS is checked with zlib's crc32. Tests are self-checking, on
fixed seeds, with assertions on, and every test ends by counting frames in
against frames out per channel and direction.

Flow
----

The flow is file based, as in the 30-channel HDLC case of *Шпаргалка для
перехода от AHDL к VHDL* (I. Karshenboym, M. Kostkin; the section on reading
stimulus from files and writing one result file per channel, compared with a
mathematical model)::

   dv/tests/cases/<case>.json
          |
          v
   dv/model/mdh_model.py  --->  build/<case>/stim/hwy<h>.bin     line bits per highway
          |                    build/<case>/stim/host.hex        rings, buffers, tx frames
          |                    build/<case>/expect/rx_ch<c>.txt  expected rx frames+status
          |                    build/<case>/expect/tx_ch<c>.txt  expected tx frames
          |                    build/<case>/expect/events.txt    expected events
          v
   tb_mdh_top (Verilator)  --->  build/<case>/out/rx_ch<c>.txt  received rings
          |                      build/<case>/out/txline_hwy<h>.bin  captured tx lines
          |                      build/<case>/out/figures.txt    targets measured
          v
   dv/model/mdh_check.py   --->  decodes tx lines, compares, prints PASS/FAIL with
                                 channel, frame and byte of the first difference

Reference model (``dv/model``)
------------------------------

Python 3, standard library and zlib only.

- HDLC encoder: flags, zero insertion after five ones (across octet and
  timeslot boundaries), FCS-16 (reflected 0x8408, init 0xFFFF, complemented,
  low byte first) and FCS-32 (``zlib.crc32``, little-endian), aborts (0 then
  seven or more ones), non-octet frames, bad FCS on request, minimum flags,
  flag or all-ones idle.
- Mapper: lays each channel's bit stream into its timeslots' masked bits in
  line order, frame by frame, applying map changes at their frame number; idle
  (0xFF) where unmapped.
- Receive expectation: per channel, frames with length and status bits as
  ``registers.rst`` defines them, including shared flags, shared zeros, empty
  frames dropped, ``MAX_LEN`` and buffer-size truncation, overrun and lost frames
  where the case withholds descriptors.
- Transmit expectation and decoder: from captured transmit lines and the map it
  recovers each channel's bit stream, removes stuffing, finds flags and aborts,
  checks FCS and the minimum flag count between frames, and reports violations.
- Events: the expected multiset per channel and type (order is checked per
  channel only, since arbitration between channels is not specified).

Bus-functional models (``dv/bfm``)
----------------------------------

Module based, with tasks; each has one driving process.

- ``mdh_framer_bfm`` (one per highway): own bit clock (nominal rate, per-highway
  ppm offset and start phase), frame pulse one bit wide at bit 0 of slot 0,
  receive data from the stimulus file, transmit data captured to a file;
  commands for a missing, early or late frame pulse; loopback mode (transmit
  fed back to receive).
- ``mdh_wb_host_bfm``: Wishbone B4 pipelined master for registers, with tasks
  for the programming sequences of ``registers.rst`` (configure channel, write
  map, swap, give and refill descriptors, kick, read and acknowledge events,
  commands); checks ERR where the register map requires it.
- ``mdh_wb_mem_bfm``: host memory as a pipelined slave: STALL with a set
  probability (0.5 for the targets), acknowledge latency uniform in a set range
  (1 to 3 cycles for the targets), several requests outstanding, ERR at chosen addresses or beat numbers, and a
  protocol checker of the master (STB only within CYC; a stalled request held;
  one ACK or ERR per accepted request, in order; nothing without an outstanding
  request).
- Monitors: master busy cycles over all cycles; per frame the time from the
  closing flag on the line (from the stimulus) to the acknowledge of its status
  write; overrun, underrun and lost frame counts; map changes per highway.

Files between the model and the harness
---------------------------------------

All files are text, one item per line, ``#`` starts a comment. ``<case>`` is a
directory ``build/<config>/<case>/``.

``stim/hwy<h>.hex``
   The receive line of highway h: one byte per timeslot in line order (frame 0
   slot 0, slot 1, ...), two hex digits, bit 0 = first bit on the line. The
   framer repeats the last frame's bytes as 0xFF once the file ends.

``stim/prog.txt``
   The host program, executed in order by ``tb_mdh_top`` through the Wishbone
   host BFM, each line one of:

   - ``W <addr> <data>``: register write (hex), expects ACK;
   - ``WE <addr> <data>``: register write that must be answered with ERR;
   - ``R <addr> <data> <mask>``: register read, compare under mask;
   - ``M <addr> <data>``: host memory word preload (hex, byte address);
   - ``F <h> <n>``: wait until highway h has sent frame pulse number n;
   - ``T <us>``: wait the given microseconds;
   - ``Q <n>``: wait until n events have been written to the event queue;
   - ``E``: end of program (the harness then drains for ``drain_us`` and
     dumps).

``stim/plusargs.txt``
   Plusargs for the run: ``+stall=<p>``, ``+ack_min=<n>``, ``+ack_max=<n>``,
   ``+err_addr=<hex>`` (repeatable), ``+ppm<h>=<n>``, ``+phase<h>=<ns>``,
   ``+fp_fault<h>=<frame>:<missing|early|late>``, ``+loopback=1``,
   ``+drain_us=<n>``, ``+seed=<n>``, ``+eq_base=<hex>``, ``+eq_size=<log2>``,
   ``+ring<c>r=<hex>:<log2>`` and ``+ring<c>t=<hex>:<log2>`` (ring addresses the
   harness reads back).

``expect/rx_ch<c>.txt`` and ``out/rx_ch<c>.txt``
   One line per receive descriptor that the block has returned (``OWN`` = 0),
   in ring order: ``<index> <status word hex> <data hex>`` where the data are
   the first ``LENGTH`` octets of the buffer.

``expect/tx_ch<c>.txt`` and ``out/tx_ch<c>.txt``
   One line per frame: ``<octets hex>`` (payload without FCS). ``out`` comes
   from decoding the captured lines with the map; the decoder also prints any
   violation (bad FCS, stuffing, fewer than ``MIN_FLAGS`` flags) as
   ``ERROR ...`` lines.

``out/txline_hwy<h>.hex``
   Captured transmit line of highway h, the same format as ``stim``, from the
   first frame pulse on.

``expect/events.txt`` and ``out/events.txt``
   One line per event entry: ``<type> <dir> <chan> <info hex>``; compared as a
   multiset per channel and type, in order within a channel and type.

``out/figures.txt``
   ``key value`` lines: ``busy_pct``, ``cycles``, ``busy_cycles``,
   ``lat_max_us``, ``lat_frames``, ``overrun``, ``underrun``, ``lost``,
   ``map_changes``, ``stall_ratio``, ``tx_ufl``.

Comparison prints ``PASS <case>`` or ``FAIL <case>: channel <c> frame <n>
byte <k>: expected <x> got <y>`` (or the count mismatch), and the runner ends
with ``N passed, N failed``.

Tests
-----

Unit testbenches exist only for the hardest units: the receive engine
(``tb_mdh_rx_engine``: back-to-back bytes of one channel at every distance,
random channel patterns, against the model's bit-level decoder), the transmit
engine (``tb_mdh_tx_engine``) and the master (``tb_mdh_wbm``: fences, four
outstanding, ERR in mid-burst).

Top-level tests (``tb_mdh_top``, both configurations unless noted):

==========================  ==============================================================  ============================
Test                        What it shows                                                   Requirement
==========================  ==============================================================  ============================
``rx_one``                  one highway, one channel into the ring, FCS-16 and FCS-32,      main path, build order
                            stall 0.5, random acknowledge latency
``tx_one``                  one channel from the ring to the line, both FCS                 main path
``ref30``                   30 channels, >= 10 octets each, both directions, one output     reference case
                            file per channel
``loopback``                transmit wired to receive, all channels of the config           end to end
``stuff_runs``              0x7E and 0xFF runs across slot and mask boundaries, Nx56        corner case 1
``superchan``               32 slots of one highway, one channel, consecutive cycles        corner case 2, forwarding
``shared_flags``            single shared flags and shared zeros between minimum frames     corner case 3
``abort_nonoctet``          aborted, non-octet, bad-FCS, short and long frames              corner case 4, status bits
``ring_empty``              no descriptor during a long frame, then refill: delivered       corner case 5
                            or OVERRUN/LOST as the model says
``bus_err``                 ERR on one channel's data, descriptor and status writes:        error isolation
                            that channel stops with BUS_ERR, others exact
``cmd``                     start, stop, abort, reset per direction with frames in          commands
                            flight, back to back
``map_swap``                100 map changes on random highways while traffic runs;          hitless swap
                            unchanged channels lose nothing
``fp_faults``               missing, early, late pulses: LOA after three bad frames,        frame-pulse check
                            recovery; a stopped bit clock (CLK_LOSS, frames aborted)
``evq``                     queue full, OVERFLOW event with count, coalescing by count      events
                            and by time
``reset_traffic``           reset in mid-traffic from random state, then normal traffic     reset
``random_<seed>``           random maps, settings and frames on fixed seeds                 regression
``fullload`` (line-card)    2,048 slots, back-to-back 32..1,500 octets, 20 ms, stall        targets
                            0.5, 100 map changes; the 464-channel map of the sizing rule
                            and the 1,024 x 2-slot map
``fullload_bunch``          1,024 two-slot channels closing and ending frames in the        worst latency
                            same 125 us; and the 32-octet-only load
==========================  ==============================================================  ============================

Targets measured by ``fullload`` and quoted in the README: overrun, underrun and
lost frames (0), master busy (< 40 %), worst closing-flag-to-status latency
(<= 250 us), frames lost on unchanged channels across 100 map changes (0).

Assertions
----------

Bound checker modules (``rtl/sva``), on in every test: Wishbone rules on the
slave and the master; every ``mdh_stream_if`` holds payload while stalled;
asynchronous FIFOs never overflow or underflow; no transmit FIFO underflow while
aligned; a receive status write or transmit write-back is never issued before
the last acknowledge of its frame's data; at most four bursts outstanding;
forwarded receive context equals a shadow reference; the request FIFO never
holds a channel twice; event producer never passes the consumer.

Cover points
------------

Forwarding at each distance 1..5; two flags in one byte; a byte closing and
opening frames; stuffed zero in bit 7 followed by a flag; abort in every bit
position; map swap in each direction on every highway; fenced write waiting;
four bursts outstanding; ERR in the middle of a burst; event queue full;
coalescing by count and by time; each command in each channel state.

Not yet run
-----------

Everything above needs the RTL; until it lands ``make test`` runs the
environment's self-tests.
