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

The receiver is one bit-level decoder of the line (ones run, seven-bit
hold-back, the frame rules of ``architecture.rst``); it decodes the receive
stimulus for the expected rings and the captured transmit lines for the check.
A run-based copy of it, used where no command or pool model is involved, is
held equal to it by the self-tests.

=================  ==============================================================
File               Content
=================  ==============================================================
``hdlc.py``        FCS, zero insertion, line writer, receivers
``tdm.py``         map timelines with changes, mapper, demapper, hex files
``cases.py``       case file to scenario: channels, maps, frames, commands
``expect.py``      receive line, expected rings and transmit frames, events
``hostprog.py``    host memory layout, ``prog.txt``, plusargs, event-queue model
``mdh_model.py``   ``gen``: writes ``stim/`` and ``expect/``
``mdh_check.py``   ``check``: decodes ``out/txline_hwy<h>.hex``, compares
``selftest.py``    self-tests, including every case file through an ideal device
``linedown.py``    transmit line-down cases: fault placement, expected outcome
``txabort.py``     transmit aborts at one request near a frame's end
``hostmem.py``     stall windows, memory taken back, DMA-status reads, slave bound
``enable.py``      ``CTRL.ENABLE`` cleared under traffic: bytes seen as 0xFF, line-down
=================  ==============================================================

``dv/run.py`` runs them: ``selftest``; ``list --config <cfg>``; ``gen <case>
--config <cfg> --out build/<cfg>/<case>``; ``check <case> --config <cfg> --dir
build/<cfg>/<case>``. The flow's ``hwy<h>.bin`` and ``host.hex`` are the
``stim/hwy<h>.hex`` and ``stim/prog.txt`` of the section on files below.

Conventions of the model where the plan leaves a choice:

- Frame pulses count from 0: stimulus frame n, captured frame n and ``F h n``
  are the same frame. The first ``lead`` frames are idle while the program sets
  up; receive channels start in the setup.
- A map change from frame n: ``F h n-1``, ``T`` 20 us (line-card) or 50 us
  (minimal), so past that frame's first receive word and the last shadow copy,
  then the differing shadow entries and ``MAP_SWAP``.
- Every transmit start is followed by a kick (a start pushes no service
  request unless the channel is parked). A kick is never held (architecture.rst, Commands), so
  where the start may be held (behind the reset in the setup, behind another
  command of its program group) a ``V`` line waits for the start's CMD_DONE
  before the kick; a start held behind a stop gets its kick two line frames
  after the stop's frame end, and the model sends its frames from there. Such
  a kick may find a ring that the DMA has already read whole and parked on
  (the documents leave open whether a start pushes a service), so where the
  queued frames fit the pool one more RING_EMPTY is optional.
  Transmit channels with ``start_frame`` start at that frame, the others in
  the setup.
- The setup writes ``CTRL.EQ_EN`` = 1 right after ``EQ_BASE`` and ``EQ_SIZE``
  (registers.rst, CTRL.EQ_EN; with ``bringup`` after coalescing and ``IRQ_ENABLE``), and every
  later ``CTRL`` write keeps it. The first event possible is the first
  alignment, a pulse and then a whole good frame after the lanes leave reset
  (at least 125 us); the model refuses a setup that reaches ``EQ_EN`` later
  than 100 us (the reset sweep, 51 us in line-card, counted), so no event is
  lost before it. A program line that clears ``EQ_EN`` drops the events the
  model places before it sets it again: they leave ``expect/events.txt``, count
  in ``EQ_LOST`` and come back as one OVERFLOW event with their number.
- Rings hold one descriptor per expected frame; entries not given are zero
  words, and a dumped entry with status 0 is such an entry and is ignored.
  After a reset the program writes the ring again before the start. A host
  ring (``host.ring``) has a fixed size instead: the setup gives every receive
  entry and the first ``tx_given`` transmit frames, and the host service gives
  the rest one for each descriptor returned; FRAME_DONE ``INFO`` then carries
  the frame's number mod the ring size. Commands, refills, errors, underruns,
  line-downs, resets and map changes are not modelled with it.
- Receive pointers carry a lap bit, so every pool word is usable: a frame
  stores a data word only if one word then stays free for its status (a
  region of W words holds W-1 data words of a frame and its status word).
- ``expect/rx_ch<c>.txt`` lines may end ``prefix <n>``: the frame was cut by an
  abort command or a loss of alignment known to one frame; ``LENGTH`` is from n
  to the given value, the data a prefix, the other bits exact.
- ``tx_ch<c>.txt``: ``ABORT`` is a frame aborted on the line, ``ABORT|<hex>``
  either outcome; ``ERROR`` lines from the decoder fail the check. ``expect/check.json`` carries what the check
  needs (transmit map with its changes, FCS and ``MIN_FLAGS``, targets).
- Events compare per (type, dir, channel), in order except CMD_DONE (a stop
  that waits may complete after the next command); LOA, CLK_LOSS and TXF_UFL
  per highway without DIR, OVERFLOW by type. Expected besides frames: LOA
  (INFO 0) per highway at the first alignment, MAP_SWAPPED per highway and
  direction swapped, CMD_DONE for every command including kick, a
  RING_EMPTY in either direction each time a ring runs dry (also after the last
  frame) and for each kick that finds it still empty, and an LOA (INFO 1) with
  each CLK_LOSS (INFO 1).
- Command sequences (architecture.rst, Commands): per channel and direction the
  executor runs one command and holds at most one. A stop runs until the frame
  it waits for has ended (receive: and its status is written; with frames
  waiting in the pool for descriptors, until the refill's kick); every other
  command completes at once in the model but may still run when the next
  command of the same program group arrives. A command written while a stop
  runs is held and applied at the stop's end (the receive decoder just after
  it, in the timing variant one line frame later); one more is refused at once
  (RESULT 2) and changes nothing; an abort or a reset ends the stop and the
  held command (RESULT 1) and runs at once (a transmit abort cuts the stop's
  frame on the line; it counts as sent and is written back). A kick is never
  held. CMD_DONE carries ``INFO`` = OP | RESULT << 4: 0 done, 1 ended, 2
  refused; either of 0 and 1 where the ender (reset, or an abort behind a
  stop) follows in the same program group and the earlier command may just
  have completed (a stop that waits only for the next flag of the idle).
  Where it cannot tell, because a command falls near the end of the frame a
  stop waits for, or a third command follows two of the same group, the
  model raises ``CaseError``. With ``cmd_order`` the check takes CMD_DONE of
  start, stop, abort and reset in command order per channel and direction
  (architecture.rst, Commands), and kicks and refused commands, which are posted at once, as a
  multiset.
- A start on a running channel changes nothing in its engine (architecture.rst,
  Commands: the start token only leaves STOPPED): the receive ones run is kept,
  so the zero after five ones is still removed (requirements, framing). A
  transmit start unparks the DMA as a kick does, so one that finds the ring
  read whole parks it again and adds a RING_EMPTY.
- An abort of a transmit frame whose ring the DMA has read whole (it parked on
  the next descriptor, RING_EMPTY) drops the frames behind it from the pool;
  they stay owned and go out after the next start, when the ring parks again.
  ``ring_check`` on such an abort with ``within_us``: after its CMD_DONE the
  program reads ``TX_TAIL`` and ``TX_DSTAT.HEAD`` at the tail (the frames
  written back; the head rewound to it) and compares word 1 of each descriptor
  of the ring: ``OWN`` = 0 before the tail, 1 from it on. ``ring_size`` gives
  a transmit ring at least that many entries (entries beyond the frames are
  zero words).
- Transmit aborts at a request (case key ``tx_abort_at``: chan, ``frame`` k,
  ``octets`` m), on a channel of one full timeslot with MIN_FLAGS 1, flag idle,
  ``start_frame``, stuffing-free frames up to k (``nostuff``) and a ring that
  fits its pool: each request then sends one symbol, so the request of octet j
  of frame k (data, then FCS) is that of line frame s/8 + j, s the frame's
  first channel bit as the line-down plan places it. The abort is written at
  the pulse of the line frame of octet m, so the token lands after the request
  of octet m-1 (the slot is requested 30 us or more after the pulse). Expected,
  with n data and F FCS octets: m < n + F (DATA or FCS) the frame cut, 0xFE
  after its m octets; m = n + F (CLOSE, the closing flag's request) the cut
  after the FCS or the whole frame (the documents leave it open: the check
  takes either); m = n + F + 1 (after the closing flag) the whole frame. Each
  is written back once (FRAME_DONE); the program waits 250 us at most for the
  abort's CMD_DONE (RESULT 0) and then checks the ring as ``ring_check`` does
  with the tail at k+1; four line frames after the abort a start and a kick
  send frames k+1 on, back to back from the second request after the start,
  once each (``tx_not_before``, ``tx_cut`` with the whole frame allowed in
  CLOSE). RING_EMPTY: once at the start (the ring is read whole) and once after
  the restart. Program steps of different aborts and starts closer than
  350 us are refused, since a CMD_DONE wait would move the next.
- Descriptors given again (``rearm``; registers.rst lets software give a
  returned descriptor at once). Transmit: a full ring of 2^k frames, and the
  ``rearm`` frames go to the descriptors in ring order as they return, so the
  channel sends the ring's frames and then these, back to back, each written
  back with its descriptor's index; the DMA holds a current and a next
  descriptor only, so with a pool of a few frames it reads a descriptor again
  long after software gave it. Receive: the ring has half the channel's frames
  (2 * 2^k) and each descriptor is given a new buffer once; the check takes
  ``out/rearm_rx.txt`` and then the ring dump as the channel's frames. The
  program gives them with ``A`` lines in the setup; the target ``rearms``
  counts them all, and ``tb_errors`` holds the memory's flag of a block write
  over a descriptor software gave again before the block read it. Channels
  with re-armed descriptors have no commands, resets or bus errors. The two
  ``rearm_`` cases make the window happen by construction: answers 20 clocks
  or more after acceptance, two highways with ppm 0 and the second 50 ns
  later, and the same channel and frames on the same slots of each, so the
  second channel's write-back or status write follows the first one's by a
  few clocks and is accepted before the first one's ERR comes back. For the
  transmit write-backs that is fixed by the work queue's order; for the
  receive status writes it also needs the second status write queued before
  the first channel's descriptor prefetch read, which the documents do not
  order, hence fixed latency and no stalls there, and four pairs.
  ``rearm_window`` reports how often the window was met.
- Where the documents leave the outcome open, ``expect/events.txt`` lists the
  values allowed as ``a/b``, and ``-`` for an event that may be missing
  (``optional_events``): the FRAME_DONE of a frame an abort closes right before
  a reset (its status or write-back may be dropped).
- ``+err_addr`` answers ERR to every access to that word; ``+fp_fault<h>`` may
  repeat, and early or late moves the pulse only, not the data.
- Bus errors (``bus_errors``): the first entries (``kind`` data or desc at a
  ``frame``) use ``+err_addr`` on word 0 of the buffer or descriptor; the
  others (``status``, a ``word``, or a point ``at``) an ``+err_rule`` on the
  first access of that one word (``status``: the write of word 1, not its
  fetch; receive data: the write; transmit data and descriptors: the read).
  ``event_errors`` puts rules on event entries. What the documents fix for the
  channel (architecture.rst, DMA engine: the error bit cancels its queued work
  and fenced writes; a current and a next descriptor only; status writes and
  write-backs in order; a transmit frame starts only whole or with half the
  region in the pool, else it never starts, and one partly there ends in an
  underrun abort) gives each count a range. A status, write-back or event
  counts as certain only if its frame ended two line frames before the
  earliest time of the failing transfer:

  ========  ===============================  ===================================
  kind      receive ring (frames before)     transmit line; write-backs
  ========  ===============================  ===================================
  data k    certain..k                       k, an abort after it if frame k
                                             may reach half the region;
                                             certain..k
  desc k    certain..k (k is fetched once    k-1..k, an abort after k-1 if
            k-1 is current)                  frame k-1 is long enough;
                                             certain..k
  status k  exactly k (k stays owned)        k+1..all, an abort after any long
                                             frame; exactly k
  ========  ===============================  ===================================

  FRAME_DONEs of that channel: certain..(ring or write-backs shown);
  UNDERRUN exactly with the abort; LOST 0..each frame behind the first one the
  stopped DMA leaves in the pool; RING_EMPTY only where the ring could run dry
  before the ERR (a status error near the end). BUS_ERR ``INFO`` is the kind
  (0 data, 1 descriptor, 2 status or write-back), and ``RX_DSTAT``/
  ``TX_DSTAT.BUS_ERR`` is read at the end: set on the erring channel unless a
  reset followed, clear on every other. Each event hole (``# entry k not
  written``) stands for one event of any channel; the check accepts the events
  if the holes in the dump equal the rules on event entries and the missing
  events can be those holes plus what the ranges leave out. Targets added:
  ``bus_errors`` = injected ERRs (each reaches the master once),
  ``ev_err_slots`` = ``eq_lost`` = holes, ``irq_bus_err`` = 1 with holes,
  ``eq_prod_gap`` = 0. Other channels are exact, with every transmit
  write-back in ring order.
- Transmit underruns (case key ``underruns``): ``+hold`` delays the answer to
  the first read of word w of frame k's buffer. The model predicts frame k
  aborted on the line after its first 4w octets (the words before w are in the
  pool, since answers come in order), one UNDERRUN with ``INFO`` = k, the
  number of frames sent before it since the reset (``registers.rst`` leaves
  open whether the count includes the frame; the model takes the 0-based
  number, the value of ``sent`` while the frame is sent), its descriptor
  written back like a sent frame (and FRAME_DONE), the later frames intact and
  only later in time. It raises ``CaseError`` unless the outcome is certain:
  w at least the region's words (the DMA reads into free pool space only, so
  frame k has started when word w is read), a hold at least twice the time to
  send a full pool, no other transmit channel with a frame that could start
  before it is whole in its pool (half the region), no receive pool that could
  fill during the hold, no commands or bus errors on that channel. Such a case
  also checks every transmit write-back (``status_wr.txt`` ``t`` lines: ring
  indices in order, byte 3 = 0), the aborted frame's octets, and the figures
  ``underrun`` and ``holds_fired`` equal to the model's counts.
- Transmit line-downs (case key ``line_downs``, one per highway, or several
  ``at`` = ``stop`` in one clock stop). With ``at``
  = ``data``, ``fcs`` or ``flag`` the loss (``loa``: ``pulses`` >= 3 missing
  pulses; ``clk_stop``: ``us``) falls inside that part of ring frame
  ``frame`` of a channel on one full timeslot, MIN_FLAGS 1, flag idle, with
  ``start_frame``. Its request in that frame takes the header with a flag,
  the first frame starts at the next request, the rest follow back to back,
  so every bit's place is known; the loss comes at the first frame pulse
  whose channel bits begin inside the part (else ``CaseError``). Expected:
  that frame aborted after its bits so far, one UNDERRUN (its sent number),
  its write-back, later frames after the line is back; LOA(1), and LOA(0) at
  n + max(5, m+1) for pulses missing at n .. n+m-1; or CLK_LOSS(1),
  CLK_LOSS(0) and LOA(0) two frames after the clock returns. With ``at`` =
  ``stop`` (R6) the line goes down at frame ``frame``; the channel (a full
  ring of 2^k frames that fits its pool, so the DMA holds every frame and
  neither parks nor stops inside one) is started while it is down; 150 us
  later the program checks ``ALIGNED`` = 0, stops it, waits at most 200 us
  for CMD_DONE (``V``), reads ``TX_TAIL`` = 0 and every ``OWN`` = 1 (``C``);
  a start two frames after the line is back sends every frame; ``op``
  ``abort`` in place of the stop: then ``TX_TAIL`` and ``TX_DSTAT.HEAD`` 0.
  Steps are timed on another highway while a clock is stopped. ``bit`` b
  (``clk_stop`` at frame 0): the clock runs bits 0 .. b-1 of frame 0, at
  least three rising edges after ``rst_ni`` rises (the lane leaves reset),
  and stops before the first receive word (b < 32): CLK_LOSS(1) ClkLossCycles
  after the lane came up, an LOA(1) with it or none (the highway was never
  aligned), CLK_LOSS(0) at the first word after the return, and the first
  alignment's LOA(0) two frames later. The check requires the
  cut frame to start at the model's bit and abort after its octets
  (``tx_cut``), later frames not to start before the line or the restart
  (``tx_not_before``), and the write-backs in ring order.
- Stall windows (case key ``stall_windows``: {hwy, frame, offset_us, us,
  stall, ack}): from pulse ``frame`` of ``hwy`` plus ``offset_us`` for ``us``
  microseconds the memory stalls each offered beat with probability ``stall``
  (default 1, every beat) and answers a beat accepted then ``ack`` clocks
  later. The pools neither drain nor fill from memory meanwhile, so the model
  raises ``CaseError`` unless nothing is lost: every receive region holds all
  the frames that can be in it from 125 us before a window to 125 us after it
  (data words and a status word each), and no transmit frame has as many data
  words as half its region (architecture.rst, Transmit engine, Between frames:
  a frame starts whole or with half the region in the pool). Commands other
  than receive kicks are refused; a kick only posts its CMD_DONE, which waits
  in the event path during a window.
- DMA-status reads (``reg_reads``: {from_frame, to_frame, gap}): from pulse
  ``from_frame`` (default ``lead``) to ``to_frame`` of highway 0 the harness
  reads ``RX_DSTAT``, ``TX_DSTAT`` or ``TX_TAIL`` of a random channel with a
  ring, one read at a time, ``gap`` clocks (default 10 to 200) after each
  answer; each reads ``BUS_ERR`` and the reserved bits 0 (such a case gives no
  ERR). The figure ``reg_reads`` must reach the span over the longest gap and
  the bound.
- Slave bound (``slave_bound``: clocks, or true for 80): every register
  access is answered within the bound of its acceptance, and, from the first
  traffic frame on (the setup waits for the reset sweep), of the clock it is
  first driven, except writes of ``CMD`` (they stall while the command FIFO is
  full). 80 clocks = three of a RAM-backed window's answer, up to 64 while an
  engine holds the RAM port, and one earlier RAM answer pending
  (architecture.rst, Registers and events, Slave). Targets ``slave_lat_max``
  and ``slave_wait_max`` at most the bound.
- Memory that software holds (``host_owner``): a descriptor's buffer
  (receive ``SIZE``, transmit ``LENGTH`` octets from word 0) is the block's
  from the ``M`` line that sets word 1's ``OWN`` until its status or
  write-back is acknowledged; any access the master offers after that
  acknowledge fails the run. A ring stays the block's while its channel runs
  (a descriptor prefetch, of an owned entry or not, is allowed). Targets:
  ``own_violations`` 0, ``own_takes`` at least the statuses and write-backs
  the model certainly expects, every ``K`` line that waits for an event fired.
- Receive rings moved at a stop (``rx_ring_move``, with ``host_owner``): each
  reset epoch has its own ring and buffers. Those of later epochs are held by
  software from the setup; a receive stop arms ``K`` lines that take the
  running epoch's ring and buffers back at the stop's CMD_DONE (RESULT 0, else
  ``CaseError``); the reset behind it (required, after the stop has completed)
  is preceded by a ``V`` on that CMD_DONE and the new ``RX_RING`` and
  ``RX_RING_SZ`` (registers.rst: configuration while stopped, then reset and
  start); the start gives the new ring and buffers (``G``) and writes them.
  The harness dumps the last ring (``+ring<c>r``) and monitors the others
  (``+ring_alt<c>r``).
- ``dstat_until_done`` on a command: right behind it a ``U`` line reads that
  direction's ``DSTAT`` back to back until the command's CMD_DONE, each read
  with ``BUS_ERR`` 0 (no ERR is given); targets ``until_lines`` and
  ``until_reads``.
- ``CTRL.ENABLE`` cleared under traffic (``enable_off``): ``CTRL`` is written,
  ``EQ_EN`` kept, first at the pulse and again ``frames`` later, each read back,
  with no waiting program line in the 400 us before. Receive: R0 issues every
  byte as 0xFF while disabled (architecture.rst, Receive engine, Input), so the
  model sets the words whose last bit comes between the writes to 0xFF; a word
  ending 2.5 us before to 1 us after a write may fall either side, and the
  timing variant takes the narrower span, so a frame open at the change ends
  with ABORT and a ``prefix``. No frame boundary lies in such a word and no
  receive command near a change (``CaseError``); after the change back the
  channels hunt, so the frame then in flight is not delivered. Transmit:
  requests have no ``line_ok`` (Transmit engine, Line down), so the frame in
  flight ends like an underrun (abort on the line, UNDERRUN with its sent
  number, written back) and the frames behind it start only after the change
  back (``tx_not_before``); channels start at ``tx.start_frame``, which places
  their frames within a line frame, a frame boundary within a line frame of
  the change is refused, and there are no transmit commands. Every captured
  transmit byte launched from three slots and 1 us after the first write to
  the second is 0xFF on every highway (registers.rst, ``CTRL``).
- Bit clock stopped before frame f (``clk_stops``): the highway is down from f
  and aligned again from f + 2 (CLK_LOSS forces the hunt; pulse at f + 1, good
  frame). Once CLK_LOSS is raised the down-lane stream runs the engines during
  the stop, so on its transmit channels the frame in flight ends like an
  underrun there (abort on the line, UNDERRUN with its sent number, written back
  and FRAME_DONE), and open receive frames close with ABORT; the frames behind
  it leave after the realignment. ``CaseError`` if a transmit frame starts or
  ends within two frames of the stop, or the channel has commands, underruns,
  bus errors or a line-down. The receive side, CLK_LOSS (1 then 0) and the LOA
  of the realignment are given by the case (``rx_substitute``,
  ``events_extra``), as in ``fp_faults``.
- A receive command with ``on`` {hwy, frame} is written at that highway's
  pulse while its own highway's clock is stopped (at least 1 ms before the
  clock returns, so its group ends first); for the channel it lands at the
  start of the frame the stop is in, so the channel may have no bits before
  the stop. ``clk_stop_first_word`` bounds their CMD_DONE by ClkLossCycles,
  one generated frame (125 us: every slot group comes round) and the status
  write: 200 us, minimal 300.
- Framer start (``framer.start_us``, per highway): the first bit-clock edge
  that many microseconds after ``rst_ni`` rises (negative: before), with
  ``reset_us`` the power-on reset length (default 2).
- ``rst_ni`` in mid-traffic (case key ``hw_reset``): after pulse ``frame`` of
  highway ``hwy`` and ``offset_us``, ``rst_ni`` is low for ``us`` (program line
  ``X``) while the framers run; the program then brings the block up from
  scratch as software does: ``STATUS.INIT_BUSY`` = 0 (``P``), the event queue
  and ``CTRL.EQ_EN`` = 1, rings, channel configuration, maps and ``MAP_SWAP``,
  ``MAP_BUSY`` = 0 (``P``; a highway without a clock swaps on the down-lane
  stream), reset and start of every channel in each direction (transmit with a
  kick), ``CTRL.ENABLE`` = 1 (``enable_first``: with ``EQ_EN``).
  Queue, rings and buffers go to the same addresses, the rings rewritten; the
  transmit rings after the restart hold the frames of ``hw_reset.tx`` (a gen).
  Receive frames may not start between the frame before the reset and the frame
  after ``restart_frame``, nor end around ``restart_frame`` (``CaseError``), so
  the restart may fall anywhere in between; the program must end by then.
  Checked after the restart, exactly: every receive ring, every transmit frame
  on the line from two frames after ``rst_ni`` rose, and the events, which are
  the bring-up's (LOA 0 per highway, MAP_SWAPPED, CMD_DONE) and those of the
  later frames only, since the queue starts again. Checked before the reset,
  what the documents promise: a receive descriptor returned before the reset
  carries its whole frame and descriptors return in ring order, so the ring as
  the harness finds it when ``rst_ni`` falls (``out/pre_rx_ch<c>.txt``) is a
  prefix of the frames closed by the end of the reset's frame, each exact, with
  at least those closed four frames (twice the latency target) before it; the
  transmit line up to the frame holding the reset decodes, with no error, to a
  prefix of the ring's frames, with at least those the model ends eight frames
  before it. Buffers, descriptors and events written before the reset are not
  checked otherwise, nor the frame the reset cuts in either direction.
- Losses left to the timing (case key ``loss_accounting``): memory that stalls
  every beat for a while (``stall_windows``) fills receive regions, so
  later frames are LOST or cut by OVERRUN, and starves transmit frames, which
  underrun; which ones depends on timing. The model expects every frame; the
  check takes each receive ring, from index 0, as the offered frames in line
  order with some left out, each exact or cut by OVERRUN (``LENGTH`` a
  multiple of 4 below the frame's, data a prefix, ``OVERRUN`` and ``ERR``
  added, and ``LEN_VIOL`` allowed where fewer than FCS + 1 octets were stored:
  registers.rst leaves open whether its "shorter than FCS + 1 octets" counts
  the frame's octets or those stored); each transmit line as every frame of the ring in order, each exact
  or aborted. Per channel at most one LOST event per frame left out and one
  UNDERRUN per frame aborted (``INFO`` an aborted frame's 0-based number);
  frames left out plus frames aborted, less the LOST and UNDERRUN events
  written, equal the OVERFLOW ``INFO`` sum plus ``EQ_LOST`` after the drain
  (architecture.rst, Events; registers.rst, ``EQ_LOST``). Other events are
  exact, so such a case has no FRAME_DONE or commands, frame-pulse faults only
  on highways without channels, program lines only reading registers or
  clearing ``IRQ_STATUS`` away from the windows, and receive rings with
  ``spare`` descriptors; the queue holds an event for every frame. Highway
  events listed in ``source_drops`` (optional in ``events_extra``: a pending
  flag keeps the newest state) count the same way: each is written, beyond
  the events of its kind expected for certain, or counted. The figures go to
  ``out/accounting.txt``.
- A transmit channel on several highways (case key ``tx_spread`` {chan,
  frame}): from that frame its slots on every other highway carry it too, one
  ``MAP_SWAP`` of those highways, written as a map change. The documents say
  only that this corrupts the channel's own frames (architecture.rst, Timeslot
  map, Channels across highways), so its line is not checked; its frames end
  before the spread (``CaseError`` otherwise, counting the setup's length), so
  it idles through it, and its events stay exact.
- The check fails on a non-zero ``tb_errors`` in ``figures.txt``. It computes
  ``lat_max_us`` and ``lat_frames`` itself from ``check.json``'s ``rx_close``
  (frame and line bit of each closing flag, in status-write order),
  ``out/fp_hwy<h>.txt`` and ``out/status_wr.txt``, into ``out/latency.txt``.

Case files (``dv/tests/cases/<case>.json``; the self-tests run each one):

====================  ============================================================
Key                   Meaning
====================  ============================================================
``name``, ``what``    file name; one line on what the case shows
``configs``           configurations it runs in; a ``linecard`` or ``minimal``
                      object overrides any key for that configuration
``seed``              every random choice
``frames``            ``lead`` (idle, setup), ``traffic``, ``tail``, in frames
``host``              ``stall``, ``ack_min`` (0: the answer in the accepting clock),
                      ``ack_max``, ``err_mode`` (``answer-all`` or ``drop``);
                      ``ring`` (entries of every ring, a power of two),
                      ``tx_given`` (transmit frames given at a time; default
                      ``ring``),
                      ``service_cycles`` (host service period)
``load_window``       mark the loaded window and measure over it (figures)
``drain_us``          drain after ``E`` (default 2,000)
``reset_us``          power-on ``rst_ni`` low time (default 2)
``framer``            ``ppm``, ``phase_ns`` (value, per highway or ``random``),
                      ``start_us`` (per highway or one value; replaces the phase),
                      ``loopback``, ``faults`` [{hwy, frame, kind, count}]
                      (``count`` frames from ``frame``), ``clk_stops`` [{hwy,
                      frame, us, bit}] (``bit``: the stop comes before that bit
                      of the frame)
``map``               ``style``: channels only, ``random``, ``even`` (``width``,
                      ``channels``, from slot ``first``), ``twoslot``
                      (``shuffle`` false: adjacent slots), ``mixed464`` (the
                      sizing rule's map)
``channels``          [{chan, hwy, slots, mask, tx_slots, rx, tx}]; ``rx`` or
                      ``tx`` null: direction unused
``defaults``          ``rx``/``tx`` settings for every channel
rx settings           ``fcs`` 16/32, ``max_len``, ``frame_ev``, ``units``,
                      ``thresh``, ``buf`` (SIZE), ``idle`` flags/ones, ``unused``
                      ones/random, ``desc_limit``, ``spare`` (owned descriptors
                      beyond the expected frames: the ring never runs dry),
                      ``rearm`` (true: each descriptor given again once),
                      ``frames`` or ``gen``
tx settings           ``fcs``, ``frame_ev``, ``idle``, ``min_flags``, ``units``,
                      ``thresh``, ``start_frame``, ``ring_size``, ``frames`` or
                      ``gen``, ``rearm`` (frames software gives to returned
                      descriptors)
receive frame         ``len``, ``payload``, ``flags`` before it, ``share_zero``,
                      ``idle_ones``, ``start_frame``, ``gap_frames``,
                      ``abort_after``, ``extra_bits``, ``bad_fcs``, ``raw_bits``
``gen``               ``count``, ``fill``, ``len`` [a, b], ``payload`` (random,
                      heavy, 7e, ff, zeros, count, nostuff, ``7eff:<share>``: that
                      share of the octets 0x7E or 0xFF, or weights), ``clip``
                      (default true: the last frame shortened to fit),
                      ``flags``, ``share_zero``, ``idle_ones``, ``errors``
                      {abort, bad_fcs, non_octet}; a list of phases with
                      ``window``, ``share``, ``span``, ``otherwise``
``traffic``           ``rx``/``tx`` gen for channels without their own
``random_settings``   random FCS, MAX_LEN, SIZE, idle, MIN_FLAGS per channel
``map_changes``       [{frame, hwy, dir, set: [{chan, slots}]}] or {count, kind
                      swap/move/width/mixed, dir, first, last}
``cmds``              [{chan, dir, op, at_frame, during (with ``at``, the
                      fraction of that frame, default 0.5), gap_after or
                      after_prev (frames after the channel's previous command
                      in the list; 0: back to back), frames, kick,
                      within_us, ring_check, dstat_until_done, on}]; ``kick``
                      false: no kick behind a transmit start; ``within_us``: a
                      ``V`` line right behind the command waits at most that
                      long for its CMD_DONE; ``ring_check``: then the ring's
                      state after an abort; ``dstat_until_done``: a ``U`` line
                      reads DSTAT until its CMD_DONE; ``on`` {hwy, frame}: a
                      receive command written at another highway's pulse while
                      its own clock is stopped
``cmds_all``          the same for every channel
``refills``           [{chan, at_frame or gap_after}]: withheld descriptors, kick
``bus_errors``        [{dir, chan, kind data/desc/status, frame or at (fraction of
                      the frames), word (index or random)}]
``bus_err_random``    {share, kinds {kind: weight}}: one error on that share of
                      the channels of each direction
``event_errors``      {entries} or {count, first}: event writes answered ERR
``underruns``         [{chan, frame, word, us}]: the first read of that word of
                      that transmit frame's buffer answered ``us`` late
``line_downs``        [{chan, kind loa/clk_stop, at data/fcs/flag/stop, frame,
                      pulses or us, stop, op, bit}]: transmit line loss placed by
                      the model; ``op`` (at stop): ``stop`` or ``abort``; ``bit``:
                      a clock stopped before its first receive word;
                      ``stop`` (loa in the data): a stop while the line is down,
                      the engine skipping the rest of the cut frame, then a start
                      once the skip is surely over (one octet per request)
``tx_abort_at``       [{chan, frame, octets, restart_after}]: a transmit abort at
                      the request of that octet of the frame, placed by the model
``rx_substitute``     [{hwy, frames [nominal, other], count}]: frames the engine
                      sees as 0xFF while not aligned
``prog``              [{frame, hwy, lines}]: more program lines, after the
                      commands of their frame; ``?`` (also for ``EQ_BASE`` and
                      ``EQ_SIZE``) and ``prod`` take values from the
                      event-queue model, which also follows ``W CTRL``
                      (``EQ_EN``)
``events``            ``strict`` or ``off``; ``events_extra`` [[type, dir, chan,
                      info, frame]] (info a list: the values allowed, null: may
                      be missing), ``events_ignore``
``eq_size``           event queue size (default: room for every event)
``swap_all``          initial swap of highways without channels too (default)
``map_busy_probe``    a refused (``WE``) shadow write after the first swap
``targets``           figures to check: {key: "<40", ...}
``bringup``           {order ``enable_last`` or ``enable_first``, coal_count,
                      coal_time, irq_enable}: the setup follows registers.rst's
                      bring-up sequence (part E), below
``cmd_order``         CMD_DONE compared in command order
``optional_events``   events the documents leave open may be missing
``stall_windows``     [{hwy, frame, offset_us, us, stall, ack}]: memory stall windows
``reg_reads``         {from_frame, to_frame, gap}: DMA-status reads in the background
``slave_bound``       clocks (true: 80) every register access is answered within
``host_owner``        buffers taken back at their status or write-back
``rx_ring_move``      a new receive ring and buffers after each stop and reset
``hw_reset``          {hwy, frame, offset_us, us, restart_frame, enable_first, tx}:
                      ``rst_ni`` pulse in mid-traffic and the bring-up after it
``loss_accounting``   LOST, OVERRUN and UNDERRUN left to the timing, counted
                      against the events (conventions above)
``source_drops``      [[type, dir, chan, info]]: highway events the pending flag
                      may drop, each written or counted (``loss_accounting``)
``tx_spread``         {chan, frame}: that transmit channel also on its slots of
                      every other highway from that frame; its line unchecked
``enable_off``        [{hwy, frame, frames}]: ``CTRL.ENABLE`` = 0 at that pulse,
                      1 again ``frames`` later (conventions above)
====================  ============================================================

Bring-up (``bringup``, registers.rst, Bring-up): poll ``STATUS.INIT_BUSY`` = 0; ``EQ_BASE``,
``EQ_SIZE``, ``COAL_COUNT``, ``COAL_TIME``, ``IRQ_ENABLE``, ``CTRL.EQ_EN`` = 1
(read back); rings and frames in memory; channel configuration; maps and
``MAP_SWAP``, poll ``MAP_BUSY`` = 0; reset and start per direction (transmit
kicks after the start's CMD_DONE); ``CTRL.ENABLE`` = 1 last (``enable_last``),
or with ``EQ_EN`` (``enable_first``). Without it the setup enables after
``MAP_SWAP`` and does not poll.

Bus-functional model  s (``dv/bfm``)
--------------------  --------------

Module based, with t  asks; each has one driving process.

- ``mdh_framer_bfm``   (one per highway): own bit clock (nominal rate, per-highway
  ppm offset and sta  rt phase), frame pulse one bit wide at bit 0 of slot 0,
  receive data from   the stimulus file, transmit data captured to a file;
  commands for a mis  sing, early or late frame pulse; loopback mode (transmit
  fed back to receiv  e).
- ``mdh_wb_host_bfm`  `: Wishbone B4 pipelined master for registers, with tasks
  for the programmin  g sequences of ``registers.rst`` (configure channel, write
  map, swap, give an  d refill descriptors, kick, read and acknowledge events,
  commands); checks   ERR where the register map requires it.
- ``mdh_wb_mem_bfm``  : host memory as a pipelined slave: STALL with a set
  probability (0.5 f  or the targets), acknowledge latency uniform in a set range
  (1 to 3 cycles for   the targets), several requests outstanding, ERR at chosen addresses or beat numbers, and a
  protocol checker o  f the master (STB only within CYC; a stalled request held;
  one ACK or ERR per   accepted request, in order; nothing without an outstanding
  request).           
- Monitors: master b  usy cycles over all cycles; per frame the time from the
  closing flag on th  e line (from the stimulus) to the acknowledge of its status
  write; overrun, un  derrun and lost frame counts; map changes per highway.

Models as built
~~~~~~~~~~~~~~~

Each model is one module whose single driving process owns its outputs; tasks
only queue work for it (Verilator 5.052 loses back-to-back beats when two
processes drive one signal in the same time step). ``mdh_dv_pkg`` holds the
text parsers and a per-model xorshift generator, so a model's random stream
does not depend on process order.

``mdh_framer_bfm`` (parameter ``NumSlots``)
   - Bit period 125 us / (8 * ``NumSlots``) / (1 + ppm * 1e-6): 8.192 MHz at
     128 slots, 2.048 MHz at 32. Edges are scheduled on absolute times, so
     rounding to the 1 ps precision never adds up to a frequency error.
   - ``start(ppm, phase, loopback, txfile, fpfile)``. The falling edge at
     ``phase`` ns raises frame 0's pulse and puts its first bit on rxd.
   - rxd and fp change on falling edges, and the block samples them on the
     next rising edge. txd is sampled on falling edges, so captured bit k is
     the bit launched at the rising edge that sampled receive bit k. Transmit
     and receive frames are therefore aligned.
   - ``frame_cnt_o`` is n + 1 once the rising edge at bit 0 of frame n has
     passed.
   - Pulse faults at frame n: missing (no pulse), early (the pulse moves to
     the last bit of frame n - 1), late (it moves to bit 1 of frame n). The
     data keep their places.
   - Clock stop before frame n: after the last bit of frame n - 1 the clock
     stays high for the given time, then frame n follows; before bit b of
     frame n: after bit b - 1. No bit is lost or added.
   - Loopback: rxd repeats the transmit bit at the same position one frame
     earlier (a slot-aligned 125 us loop, all ones in frame 0). A channel
     therefore receives on the slots it transmits on.
``mdh_wb_host_bfm``
   - ``post`` queues a request and returns its id at once; ``write``,
     ``write_expect_err``, ``read`` and ``read_expect_err`` wait for their
     answer. Queued requests go out back to back, SEL = 4'hF.
   - It checks the slave: ACK or ERR as expected, never both at once, never
     without an accepted request, an answer within 1,000 cycles of acceptance,
     and STALL for fewer than 200,000 cycles.
   - It measures each answer in clocks from acceptance (``lat_max``) and from
     the clock the request is first driven (``wait_max``, STALL included).
     ``set_latency_bound(clocks, from, exempt_on, exempt_adr)`` fails an
     access past the bound; the wait counts from ``from`` on, and writes to
     ``exempt_adr`` are not bounded by it.
``mdh_wb_mem_bfm``
   - Sparse 32-bit words with byte lanes by SEL; a word never written reads 0.
   - STALL is drawn every cycle with probability ``stall``, independently of
     the master. The ratio of stalled to offered cycles (CYC and STB high) is
     therefore ``stall``.
   - A beat accepted at one edge is answered at the L-th edge after it, with L
     uniform in [``ack_min``, ``ack_max``] and drawn before the beat comes.
     L = 0 answers in the clock of STB & !STALL: the memory samples the bus at
     the falling edge and answers then, if no older answer is due. An answer
     is pushed later only to keep the order. ACK, ERR and ``mon_valid`` are
     gated by CYC: nothing is answered while CYC is low.
   - Every access to an ``err_addr`` word gets ERR and leaves the word
     unchanged. ERR rules (``add_err_rule(lo, hi, rd, wr, count, p)``): reads
     and/or writes in [lo, hi) get ERR, the first ``count`` of them (an ERR the
     master never saw, because the cycle ended first, is given again), or
     each with probability p.
   - CYC falling with answers due ends them (B4): they are dropped. Answer-all
     mode answers every accepted beat while CYC stays high. Drop mode
     (``set_err_drop``, ``+err_mode=drop``), as behind a crossbar that ends the
     slave cycle at ERR: after an ERR nothing more of the cycle is answered,
     and beats accepted after the ERR clock are not performed; answers resume
     with the next cycle. ``set_bus_timeout`` (the harness follows writes of
     ``BUS_TIMEOUT``, 0x054; default 64) sets the master's timeout for the
     checks below. Counters ``same_clock``, ``aborted``, ``dropped``.
   - Held reads (``add_hold(lo, hi, cycles)``): the first read of a word in
     [lo, hi) is answered ``cycles`` later than drawn; answers stay in order,
     so every later answer waits too. Each window fires once
     (``holds_fired``).
   - Software's writes (``host_write``, a descriptor given again): each word is
     remembered until the master reads it, and a master write to it before
     then is flagged, since it undoes what software wrote. ``rearm_window``
     counts the times a software write and a master write to the same word
     whose answer was lost (dropped after an ERR, or at a bus abort) meet
     before the master has read the word: the window in which a write issued
     again would land on the new descriptor.
   - Stall windows (``add_stall_window(t0, t1, p, lat_min, lat_max)``): from
     t0 to t1 STALL is drawn with probability p and an accepted beat is
     answered lat_min..lat_max clocks later, in place of the run's settings;
     no answer in the accepting clock. Counters ``windows_fired``,
     ``win_cycles``.
   - Memory taken back (``take_back(lo, hi, why)``, ``give_back(lo, hi)``): an
     access accepted after the edge that took a word back fails with its
     reason (``own_violations``); one accepted at that edge does not, since
     the master offered it before it saw the acknowledge that decided it.
   - Checks of the master: STB only with CYC; a stalled request keeps STB, WE,
     ADR, SEL and, on writes, DAT (after an ERR the master may withdraw it);
     CYC held while answers are due, except after an ERR in the cycle (the
     architecture.rst, DMA engine, Bus abort): in answer-all mode once no answer has come
     for ``BUS_TIMEOUT`` clocks, in drop mode at any time (CYC kept high after
     the ERR is legal there, a beat offered after it is not); after a bus
     abort CYC low for two clocks; a request answered in its own clock unchanged
     at the edge; a new request's WE equal to that of the answers still due
     (an answer is due until its ACK cycle); ADR[1:0] = 0.
   - ``mon_*`` outputs repeat each answer in the cycle it is on the bus.
     Counters: ``cycles``, ``busy_cycles`` (CYC high), ``offered``,
     ``stalled``, ``accepted``, ``responses``.
   - ``dump_rx_ring`` and ``dump_events`` write the ring and event files.

The host model has no programming-sequence tasks. Those sequences are lines of
``stim/prog.txt``, which the model writes.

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
   - ``V <type> <dir> <chan> <info> <n> <us>``: wait at most ``us``
     microseconds until n events with these fields (decimal, info hex) have
     been written since the start, else an error; a write of one that got ERR
     counts (the event was posted and left a hole);
   - ``C <addr> <data> <mask>``: compare a host memory word under a mask;
   - ``P <addr> <data> <mask> <us>``: read every microsecond until the value
     matches under mask; an error if it does not within ``us``;
   - ``X <us>``: ``rst_ni`` low for the given microseconds (framers running);
   - ``A <addr> <word0> <word1>``: software gives the descriptor at ``addr``
     again once it is returned: when the harness reads ``OWN`` = 0 in its word
     1 it writes word 0 and word 1 into host memory ``+rearm_delay`` core
     clocks later (not over the bus); entries of one descriptor are taken in
     program order, one per return. A receive descriptor's status and data go
     to ``out/rearm_rx.txt`` first, as software reads them;
   - ``K <lo> <hi> [<type> <dir> <chan> <info> <n>]``: software takes host
     memory [lo, hi) back, at once or when the n-th such event has been
     written (the rule is armed now; it fires at the edge that samples the
     event's acknowledge); ``G <lo> <hi>``: it gives it again;
   - ``U <addr> <data> <mask> <type> <dir> <chan> <info> <n> <us>``: read the
     register back to back until n such events have been written, every read
     equal to data under mask; an error naming how many differed, or if the
     event does not come within ``us``;
   - ``E``: end of program (the harness then drains for ``drain_us`` and
     dumps).

``stim/plusargs.txt``
   Plusargs for the run: ``+stall=<p>``, ``+ack_min=<n>``, ``+ack_max=<n>``,
   ``+err_addr=<hex>`` (repeatable), ``+err_rule=<lo>:<hi>:<r|w|rw>:<count>``
   or ``...:p<probability>`` (repeatable, hex byte addresses, hi exclusive),
   ``+err_mode=drop``, ``+ppm<h>=<n>``, ``+phase<h>=<ns>``,
   ``+fp_fault<h>=<frame>:<missing|early|late>``, ``+loopback=1``,
   ``+drain_us=<n>``, ``+seed=<n>``, ``+eq_base=<hex>``, ``+eq_size=<log2>``,
   ``+ring<c>r=<hex>:<log2>`` and ``+ring<c>t=<hex>:<log2>`` (ring addresses the
   harness reads back).

``expect/rx_ch<c>.txt`` and ``out/rx_ch<c>.txt``
   One line per receive descriptor that the block has returned (``OWN`` = 0),
   in ring order: ``<index> <status word hex> <data hex>`` where the data are
   the first ``LENGTH`` octets of the buffer.

``expect/tx_ch<c>.txt`` and ``out/tx_ch<c>.txt``
   One line per frame: ``<octets hex>`` (payload without FCS), ``ABORT``, or in
   ``expect`` the outcomes allowed as ``ABORT|<octets hex>``. ``out`` comes
   from decoding the captured lines with the map; the decoder also prints any
   violation (bad FCS, stuffing, fewer than ``MIN_FLAGS`` flags) as
   ``ERROR ...`` lines.

``out/txline_hwy<h>.hex``
   Captured transmit line of highway h, the same format as ``stim``, from the
   first frame pulse on.

``expect/events.txt`` and ``out/events.txt``
   One line per event entry: ``<type> <dir> <chan> <info hex>``; compared as a
   multiset per channel and type, in order within a channel and type. An
   expected INFO may be ``a/b`` (either value) and include ``-`` (the event
   may be missing).

``out/figures.txt``
   ``key value`` lines: ``busy_pct``, ``cycles``, ``busy_cycles``,
   ``lat_max_us``, ``lat_frames``, ``overrun``, ``underrun``, ``lost``,
   ``map_changes``, ``stall_ratio``, ``tx_ufl``.

Comparison prints ``PASS <case>`` or ``FAIL <case>: channel <c> frame <n>
byte <k>: expected <x> got <y>`` (or the count mismatch), and the runner ends
with ``N passed, N failed``.

Harness (``tb_mdh_top``)
------------------------

Build and run from the repository root. The configuration's file list selects
``mdh_cfg_pkg`` (``NumHighways``, ``NumSlots``, ``NumChannels``), so the
harness has no define of its own::

   mkdir -p build/<cfg>
   verilator --binary --timing -j 8 -Wno-fatal --timescale 1ns/1ps \
     --top-module tb_mdh_top -f rtl/mdh_<cfg>.f -f rtl/mdh_sva.f -f dv/tb/tb.f \
     --Mdir build/<cfg>/obj_tb -o simv
   build/<cfg>/obj_tb/simv +dir=build/<cfg>/<case>
   slang --top tb_mdh_top --timescale 1ns/1ps -f rtl/mdh_<cfg>.f -f dv/tb/tb.f

- Verilator creates only the last directory of ``--Mdir``, hence the
  ``mkdir``.
- ``--timescale`` gives RTL files that have no ``timescale`` the harness's
  1 ns / 1 ps. Both tools refuse the mix without it.
- Assertions stay on (the Verilator 5.052 default): add neither
  ``--no-assert`` nor the assertion-off define.
- ``tb_mdh_top`` is the only top, so the bind statements of the checker list
  must stand at file scope.
- Random initial state: build with ``--x-initial unique`` (Verilator's
  default) and run with ``+verilator+rand+reset+2 +verilator+seed+<n>``.
  ``dv/regress.py`` runs every test this way: a top-level case with n a
  CRC-32 of configuration and case name, a unit test with its own seed;
  ``--zero-init`` runs from zeroed state instead.

Sequence: 80 MHz clock; ``rst_ni`` falls at 1 ns (the edge stands for the
power-up level that clears the asynchronously reset flops) and rises after
``reset_us`` (2 us) at a falling clock edge; settings; ``prog.txt``; drain;
dump; ``$finish``. After the dump the simulator exits non-zero on any
harness or model error, for example ERR where ACK was expected or a read
mismatch. Each ``ERROR`` line names its program line.

Settings. The harness reads ``stim/plusargs.txt`` in ``+dir`` itself. A
plusarg given again on the command line replaces a single-valued setting and
adds to a repeatable one (the command line shows only the first of each).
Defaults: ``stall`` 0, ``ack_min`` = ``ack_max`` = 1, ppm and phase 0,
``drain_us`` 500, ``seed`` 1, ``eq_size`` 4; no event queue and no ring unless
given. These plusargs are added to the documented set:

==========================  ================================================================
Plusarg                     Meaning
==========================  ================================================================
``+clk_stop<h>=<f>:<us>``   stop highway h's clock for ``us`` microseconds before frame f
                            (repeatable); ``<f>:<us>:<b>``: before bit b of frame f
``+timeout_us=<n>``         global timeout. Default: longest receive stimulus + ``drain_us``
                            + 10 ms
``+hold=<lo>:<hi>:<n>``     the first read of a word in [lo, hi) (byte addresses, hex) is
                            answered n core cycles late (repeatable)
``+reset_us=<n>``           power-on reset length (default 2)
``+rearm_delay=<n>``        core clocks from reading ``OWN`` = 0 to giving the descriptor
                            again (``A`` lines; default 8)
``+stall_win=<w>``          a stall window, w = ``<start us>:<us>:<stall>:<ack min>:<ack max>``
                            (repeatable)
``+reg_reads=<r>``          DMA-status reads in the background, r =
                            ``<from us>:<to us>:<gap min>:<gap max>`` (clocks after each answer)
``+slave_bound=<n>:<us>``   slave latency bound in clocks; the wait bounded from ``us`` on
``+own_check=1``            buffers taken back at their status or write-back, given by an
                            ``M`` of word 1 with ``OWN`` = 1
``+ring_alt<c>r=<r>``       another ring of channel c, r = ``<hex>:<log2>`` (also ``t``),
                            monitored like ``+ring`` but not dumped (repeatable)
``+service_cycles=<n>``     the host service runs every n core cycles (default 0: none),
                            below
==========================  ================================================================

Program lines:

- A run of consecutive ``W`` and ``WE`` lines goes out back to back, with
  several requests in flight. Any other line first waits for their answers;
  ``M`` writes memory at once.
- ``F h n`` returns at the rising edge at which the block samples bit 0 of
  frame n. Frames count from 0, the first frame of ``stim/hwy<h>.hex``, and
  count whether or not a pulse was sent.
- ``Q n`` counts event writes acknowledged since the start of the run.
- ``X us`` asserts ``rst_ni`` at a falling clock edge after the writes in
  flight are answered, writes ``out/pre_rx_ch<c>.txt`` (the receive rings as
  they stand, format of ``rx_ch<c>.txt``), and releases it at a falling edge.
  The memory drops the answers it owes.
- A ``W`` to ``EQ_BASE`` or ``EQ_SIZE`` moves the harness's view of the event
  queue, as it moves the block's.
- ``L 1`` opens the loaded window, ``L 0`` closes it (once each, in that
  order): the window figures below count between them.

Host service (``+service_cycles``): every n core cycles the harness gives, for
each descriptor returned since the last service (a receive status or transmit
write-back acknowledged), the channel's next descriptor of
``stim/feed.txt`` (``<r|t> <chan> <k> <word 0> <word 1>``, per channel in
order): word 0, then word 1 with ``OWN``, into ring entry k mod the ring size.
Entries 0 .. k-1 of the first line of a channel hold that channel's
descriptors 0 .. k-1 at the start. Once an event has been written it also
reads ``EQ_PROD`` and writes it to ``EQ_CONS``. It stops at the ``E`` line.
``out/rx_ch<c>.txt`` of a refilled ring lists its returned descriptors by
number (the status word as written, the data from the buffer), up to the first
not returned.

Outputs beyond the documented ones, both in ``out/``:

=====================  ==================================================================
File                   Lines
=====================  ==================================================================
``fp_hwy<h>.txt``      ``<frame> <time ns>``: the rising edge at bit 0 of slot 0 of each
                       frame; the header comment gives the bit period in ns
``status_wr.txt``      ``<time ns> <r|t> <chan> <index> <word hex>``: each acknowledged
                       write to word 1 of a ring entry with ``OWN`` = 0 (receive status;
                       transmit write-back, of which only byte 3 is meaningful), timed at
                       the edge that samples its ACK
``rearm_rx.txt``       ``<chan> <index> <status hex> <data hex>``: a returned receive
                       descriptor as software read it before giving it again (``A``)
=====================  ==================================================================

Details of the documented files:

- ``rx_ch<c>.txt`` is written for each channel with ``+ring<c>r``. Status is 8
  hex digits, data 2 lowercase hex digits per octet, and a descriptor with
  ``LENGTH`` = 0 has no data field. The walk also stops at a word 1 that
  neither ``M`` nor the block ever wrote. A descriptor that the host left at
  ``OWN`` = 0 reads as returned, so the model preloads every entry.
- ``events.txt`` gives type, dir and chan in decimal and info in 4 hex digits.
  It covers the last 2^``EQ_SIZE`` entries that the block wrote, counted on
  the bus. Entry k is listed if its ``PHASE`` is NOT bit ``EQ_SIZE`` of k.
  Otherwise its write got ERR, and ``# entry k not written`` stands in its
  place.

Figures (``out/figures.txt``):

======================  =================================================================
Key                     Definition
======================  =================================================================
``cycles``              core cycles from the first with ``wbm_cyc_o`` high to the ``E``
                        line (the drain is not counted)
``busy_cycles``         of those, cycles with ``wbm_cyc_o`` high; ``busy_pct`` =
                        100 * ``busy_cycles`` / ``cycles``
``window_open_ns``,     loaded window: the times of the ``L 1`` and ``L 0`` lines (a case
``window_close_ns``     with ``load_window``)
``window_cycles``,      core cycles inside the window, and of those cycles with
``window_busy_cycles``  ``wbm_cyc_o`` high; ``busy_pct_window`` = 100 *
                        ``window_busy_cycles`` / ``window_cycles``
``stall_ratio``         stalled / offered master cycles over the whole run
``overrun``             receive status writes with ``OVERRUN`` seen on the bus, every
                        pass of the rings
``underrun``            UNDERRUN events acknowledged
``lost``                LOST events acknowledged
``map_changes``         MAP_SWAPPED events acknowledged (also ``map_changes_hwy<h>``)
``tx_ufl``              TXF_UFL events acknowledged
``service_ticks``,      host service runs, and descriptors it gave (``+service_cycles``)
``descs_fed``
``lat_max_us``,         not written by the harness; the checker computes them into
``lat_frames``          ``out/latency.txt`` (below), with ``_window`` over the frames
                        whose closing flag falls in the loaded window, and
                        ``lat_late_frames`` (and ``_window``): frames above a
                        ``lat_max_us`` target of the form ``<= X``
======================  =================================================================

Extra keys: ``offered_beats``, ``stalled_beats``, ``status_writes``,
``events_written``, ``cycles_total`` (since reset), ``bus_errors`` (ERR
answers the master saw), ``err_rules_fired``, ``same_clock_answers``,
``aborted_answers``, ``dropped_after_err``, ``ev_slots`` and ``ev_err_slots``
(event writes answered, of them ERR), ``holds_fired`` (held reads that fired),
``rearms`` (``A`` entries carried out), ``rearm_window`` (the memory's count),
``resets`` (``X`` lines), ``rst_assert_ns`` and ``rst_release_ns`` (the last
``X``), ``tb_errors``. After the drain the harness reads ``EQ_PROD``,
``EQ_LOST`` and ``IRQ_STATUS``: ``eq_prod``, ``eq_prod_gap`` (``EQ_PROD`` minus
the entries answered on the bus, mod 2^16), ``eq_lost``, ``irq_bus_err``.
Slave and host memory: ``slave_lat_max`` (worst slave access latency in clocks,
acceptance to answer), ``slave_wait_max`` (worst from the clock a request is
first driven, over the accesses the wait bound covers), ``slave_accesses``,
``reg_reads``, ``until_lines`` and ``until_reads`` (``U`` lines and their
reads), ``stall_windows`` (windows begun) and ``stall_win_cycles``,
``own_takes`` (take-backs), ``own_rules_fired`` and ``own_rules_armed``
(``K`` lines on an event fired, still waiting), ``own_violations``.

Latency. The model knows each receive frame's closing flag: frame f of highway
h and the line bit p (0 .. 8 * ``NumSlots`` - 1) of the flag's last bit. The
checker computes t_flag = t_fp[f] + p * bit period, both taken from
``fp_hwy<h>.txt``. It pairs the n-th receive frame of channel c with the n-th
``r c`` line of ``status_wr.txt``: latency = ack time - t_flag. ``lat_max_us``
is the largest latency and ``lat_frames`` the number of pairs.

Loaded window (case key ``load_window``): the model takes, over every channel
and direction with frames, the latest start of a first frame and the earliest
end of a last frame, so that every channel carries traffic both ways
throughout; the program marks it on highway 0's first frame pulse after the
start (``L 1``) and its last before the end (``L 0``).

Self-test of the models (``make test``; no RTL needed)::

   mkdir -p build/selftest
   verilator --binary --timing -j 8 -Wno-fatal --top-module tb_bfm_selftest \
     -f dv/tb/tb_bfm_selftest.f --Mdir build/selftest/obj -o simv
   build/selftest/obj/simv +dir=build/selftest

It prints ``PASS tb_bfm_selftest``, or exits non-zero, and checks:

- the framer at 128 slots, +100 ppm, with a 20 us clock stop before a frame
  and a 10 us one before bit 24 of another, and at 32 slots, -250 ppm, in
  loopback. Every bit period matches within 2 ps, the mean within 0.01 ppm,
  and every frame-pulse spacing within 2 ps;
- missing, early and late pulses at exactly their bits;
- receive bits as the stimulus file gives them, looped bits one frame late,
  and the captured line equal to the launched bits;
- the memory with the host model as master, over 40,000 beats at stall 0.5,
  latency 1..3 and again 0..3. The stall ratio is within 0.5 +/- 0.02, each
  read returns its own word (order), latencies lie in range with both bounds
  drawn, every request gets one answer, and ERR words change nothing; a count
  rule on writes gives exactly its ERRs, to writes only;
- five planted master violations, each flagged by the memory's checker;
- aborts at ERR: in answer-all mode CYC dropped the clock after an ERR ends
  the answer due without an error with ``BUS_TIMEOUT`` 1 and is flagged with
  64, CYC high again one clock after the abort is flagged, a stalled beat
  withdrawn after an ERR is not; in drop mode the beat of the ERR clock is
  performed but not answered, CYC kept high after the ERR is legal, a beat
  offered after it is flagged and not performed, and the next cycle is
  answered;
- software's writes: a master write over one not read since is flagged, one
  after the master read the word is not; a write whose answer was lost at an
  ERR in drop mode, then software's write to that word, counts once in
  ``rearm_window``, and the write issued again is flagged.
- stall windows: with stall 1 a read waits for the window's end; with stall 0
  and latency 20 it is answered 20 clocks after acceptance, as the host and
  the latency monitor measure it, and the host's bound of 10 flags it; a read
  of a word taken back is flagged, a read after it is given again is not.

The BFM self-test runs in ``make test`` (``selftest_bfm``), beside the model's
(``selftest_model``).

Tests
-----

Unit testbenches exist only for the hardest units: the receive engine
(``tb_mdh_rx_engine``: back-to-back bytes of one channel at every distance,
random channel patterns, against the model's bit-level decoder), the transmit
engine (``tb_mdh_tx_engine``) and the master (``tb_mdh_wbm``: fences, four
outstanding, ERR in mid-burst). ``tb_mdh_dma`` (buffer manager, DMA and
master) runs its host memory on ``mdh_wb_mem_bfm``: seeds 1..4 at latency
1..3, then latency 0 for every beat (with and without STALL) and 0..3, extra
errors (``+more_errs=1``: a status write, a descriptor fetch, 5 % of one ring's
accesses) in answer-all and drop mode; a run with latency 0 needs 1,000 answers
in the accepting clock, a drop run at least one answer dropped after an ERR;
each run ends with receive stops each followed by a reset at a different gap,
each stop answered once and before the quiesce, at least once by the quiesce
and once by its own completion. ``tb_mdh_regs`` (register slave, command
executor, event queue) models the engines' and the DMA's step answers
(architecture.rst, Commands; DMA engine, Commands) and checks every launch and
CMD_DONE against the command rules; its command tests include resets
superseding each other behind a DMA that answers late (three DMA steps out, a
step waiting for the full count) and commands of one channel behind another
channel's slow quiesce.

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
``bus_err_drop``            the same behind a memory that drops the cycle at ERR            bus abort (architecture.rst)
``bus_err_status``          ERR on receive status writes and a write-back (kind 2, the      error isolation, events
                            descriptor stays owned, parked until a reset, then running),
                            and on three event writes (holes, ``EQ_LOST``, BUS_ERR);
                            ``_drop``: in drop mode
``bus_err_many``            over 1,000 ERRs (line-card) on random transfers of half the     error isolation, bus abort
                            channels and on event writes, drop mode, latency 0..3
``rearm_wb_bus_abort``      drop mode, answers 20..28 clocks late, BUS_TIMEOUT 40: a        bus abort, error isolation
                            write-back gets ERR while another channel's, a few clocks
                            behind it (highway 50 ns later), is performed unanswered;
                            software gives each returned descriptor a new frame at once:
                            no block write over it before the block read it, every new
                            frame sent
``rearm_status_bus_abort``  the same for receive status writes, four pairs, answers 24      bus abort, error isolation
                            clocks late without stalls (the erring channels have
                            FRAME_EV 0, so no event is fenced between the two status
                            writes); every frame of both laps received
``cmd``                     start, stop, abort, reset per direction with frames in          commands
                            flight, back to back
``cmd_pairs_rx_gap``,       (line-card) every ordered pair of start, stop, abort, reset     command sequences
``cmd_pairs_rx_frame``      on one receive channel back to back, between frames and in a
                            long frame: CMD_DONE in order with RESULT, later frames show
                            the channel's state; other channels exact
``cmd_pairs_rx_pending``    (line-card) a receive stop waiting for the end of a long        command sequences
                            frame, then start, stop, abort or reset
``cmd_pairs_tx_frame``,     (line-card) the pairs on one transmit channel back to back in   command sequences
``cmd_pairs_tx_stop``       a long frame (start, abort, reset first; stop first)
``cmd_pairs_tx_pending``    (line-card) a transmit stop early in a long frame, the second   command sequences
                            command while it is still sent; an abort ends the stop
                            (RESULT 1) and cuts its frame, in both directions
``cmd_three``               a stop waiting in a long frame, a held command, a third: the    command sequences (D3)
                            third refused (RESULT 2) without effect, or an abort or reset
                            that ends the stop and the held one (RESULT 1); both
                            directions
``cmd_many_pending``        a receive and a transmit stop waiting on each of 12 (minimal    command sequences (D2)
                            6) channels with a start held behind each; another channel's
                            stop, start and reset in each direction done within 100 us
``cmd_kick_stop``           a receive stop while a frame waits for a descriptor: the        command sequences (D1)
                            refill's kick is not held, the stop completes within 300 us,
                            a later start receives again
``rx_start_running``        a receive start written to a running channel (slots 0, 3, 6,    commands, framing
                            9) at seven points of back-to-back frames rich in 0xFF
                            octets: every frame intact
``tx_start_running``        the same for a transmit channel: every frame intact on the      commands, framing
                            line; a start that finds the ring read whole unparks the
                            DMA, which parks again (RING_EMPTY)
``tx_abort_parked``         a transmit abort while a sent frame is still to be written      commands (transmit abort)
                            back and the ring is parked (RING_EMPTY), 0, 1 and 2 frames
                            behind it in the pool: written back, CMD_DONE within 250 us,
                            tail, head and OWN at the tail; the rest after a start
``tx_abort_frame_end``      on one-slot channels an abort in the request of each of the     commands (transmit abort)
                            last data octets, each FCS octet (FCS-16, FCS-32), the
                            closing flag (CLOSE: cut or sent, either allowed) and the
                            request after it: every frame written back once, none sent
                            twice after the next start, a cut frame ends in an abort
``evq_enable``              ``EQ_BASE`` and ``EQ_SIZE`` writes answer ERR while             event queue enable (E1, E2)
                            ``CTRL.EQ_EN`` = 1; with ``EQ_EN`` = 0 no event is written,
                            ``EQ_LOST`` counts them, one OVERFLOW with the count after
``bringup_enable_last``     registers.rst's bring-up order, ``CTRL.EQ_EN`` = 1 before the        bring-up
                            channels, ``CTRL.ENABLE`` = 1 last; traffic in both directions
                            exact
``bringup_enable_first``    ``CTRL.ENABLE`` = 1 before channels and maps; traffic exact     bring-up
``enable_toggle``           ``CTRL.ENABLE`` cleared in mid-frame for 36 line frames, more   ``CTRL.ENABLE`` (T4, T5)
                            than a frame of the slowest channel, under back-to-back frames
                            both ways, with a receive stop and a map swap while disabled:
                            open receive frames end with ABORT, none opens, transmit
                            frames in flight abort with UNDERRUN, written back, all ones
                            on every transmit slot; the stop done; later frames exact
``tx_underrun``             a host read in one superchannel frame held 400 us: that frame   transmit underrun
                            aborted, one UNDERRUN (its sent number), written back; every
                            other frame of every channel and direction exact
``tx_down_loa_fcs``         alignment lost (three missing pulses) inside one frame's FCS:   line down (R5)
                            that frame aborted, one UNDERRUN, written back; the rest exact
``tx_down_clk_fcs``         the same with the bit clock stopped for 300 us, FCS-32          line down (R5)
``tx_down_loa_flag``        as ``tx_down_loa_fcs``, inside the closing flag                 line down (R5)
``tx_down_clk_flag``        as ``tx_down_clk_fcs``, inside the closing flag, FCS-16         line down (R5)
``tx_down_loa_stop``        transmit stop while alignment is lost: CMD_DONE within 200 us,  line down (R6)
                            nothing written back; after a start once the line is back
                            every frame exact
``tx_down_clk_stop``        the same with the bit clock stopped for 1.5 ms                  line down (R6)
``tx_down_loa_skip_stop``   alignment lost in a long frame's data, then a stop while the    transmit stop in SKIP (D6)
                            engine skips its rest: the stop completes, a start after the
                            line returns sends the later frames exact
``map_swap``                100 map changes on random highways while traffic runs;          hitless swap
                            unchanged channels lose nothing
``fp_faults``               missing, early, late pulses: LOA after three bad frames,        frame-pulse check
                            recovery; a stopped bit clock (CLK_LOSS, frames aborted)
``evq``                     queue full, OVERFLOW event with count, coalescing by count      events
                            and by time
``ev_blocked``              every channel: 1..3-octet frames into 1-unit regions and        events (no source drops)
                            transmit frames longer than the region, memory stalling every
                            beat for 3 ms: each frame LOST or aborted by underrun has its
                            event written or counted in ``EQ_LOST`` and OVERFLOW; the rest
                            exact
``loa_collapse``            LOST events fill the event path in a stall of 3.5 ms            ``IRQ_STATUS.LOA``, events
                            (line-card 3) while a highway loses and regains alignment
                            twice (line-card once, after four other highways regain it
                            in the stall): ``IRQ_STATUS.LOA`` 1, then 0 after W1C; each
                            LOA the pending flag drops counted in OVERFLOW and
                            ``EQ_LOST``
``thresh_units12``,         ``THRESH`` at or above what the region holds (``UNITS`` 1: 3,   thresholds; no overrun or
``thresh_units4``           4, 5, 16; 2: 7, 8, 16; 4: 15, 16), two-slot channels, idle      underrun
                            bus, two frames each way (40 octets, minimal 60): every frame
                            exact, no OVERRUN or UNDERRUN
``rx_thresh_unit1``         receive, ``UNITS`` 1 with ``THRESH`` 0, 1, 2, 3, 16, 2, 0, 5,   thresholds; no overrun or
                            two-slot channels sharing a receive word, idle bus, rings of    lost frame
                            16, back-to-back frames with one shared flag (minimal 24 of
                            30..70 octets, line-card 8 of 20..44): every frame exact
``tx_thresh_unit1``         the same on transmit, ``MIN_FLAGS`` 1: every frame exact on     thresholds; no underrun
                            the line, no UNDERRUN
``tx_spread`` (line-card)   an idle transmit channel also mapped on slot 2 of the other 15  a map fault stalls no other
                            highways (one clock and phase, one ``MAP_SWAP``), four-slot     channel
                            channels on slots 4..127 of every highway both ways, stall
                            0.5: every other channel exact, no TXF_UFL
``reset_traffic``           every channel reset in both directions in mid-traffic, then     reset
                            normal traffic
``powerup_early_late``      highway bit clocks starting 35 us before ``rst_ni`` rises,      clock order at power-up
``powerup_late_release``    as it rises or up to 2 ms after, per highway; every frame
``powerup_release_early``   exact
``clk_stop_traffic``        a bit clock stopped 625 us in mid-frame of both directions:     clock loss
                            CLK_LOSS, LOA, cut frames aborted during the stop (transmit:
                            UNDERRUN), later frames and the other highways exact
``clk_stop_first_word``     a bit clock running a few bits after ``rst_ni`` rises, then     clock loss, commands (T1)
                            stopped 4 ms before its first receive word: CLK_LOSS (an
                            LOA(1) allowed), receive and transmit stops and aborts done
                            within 200 us (minimal receive 300), nothing written back, a
                            swap done; after the return every frame exact, other highways
                            exact throughout
``reset_pulse``             ``rst_ni`` pulsed in mid-traffic, framers running, then the     reset, bring-up
                            bring-up from scratch: everything after it exact, the frames
                            before it a prefix
``reset_pulse_en_first``    the same, enabling first
``reset_pulse_clk_stop``    the same, a highway clock stopped across the pulse: its swap
                            and commands complete on the down-lane stream
``random_<seed>``           random maps, settings and frames on fixed seeds; latency        regression, same-clock answers
                            0..3, 0..1, 0..6 (seeds 1, 2, 3)
``slave_lat_stall``         eight four-slot channels both ways, host memory stalling        register access latency
                            every beat for 0.25..0.6 ms four times, two receive kicks
                            per channel in each stall; DMA-status reads (``RX_DSTAT``,
                            ``TX_DSTAT``, ``TX_TAIL`` of random channels, one at a time,
                            10..200 clocks apart) and every other access answered
                            within 80 clocks; traffic exact
``own_tx_underrun``         an eight-slot channel, ``UNITS`` 2, 200-octet frames, one       host memory ownership
                            read held 1.5 ms in mid-frame: the underrun as
                            ``tx_underrun``, and no access to a buffer after its
                            descriptor's write-back (``host_owner``)
``own_rx_stop``             24 receive stops (eight channels, three each, in a frame and    host memory ownership,
                            between frames) under traffic both ways; at each CMD_DONE       receive stop
                            the ring and buffers are taken back, a new ring, reset,
                            start: no access to memory software holds
``dstat_cmd_bus_err``       one channel with 40-octet frames both ways; transmit abort,     ``DSTAT.BUS_ERR``
                            transmit reset, receive reset in mid-frame, ``DSTAT`` read
                            back to back until each CMD_DONE: ``BUS_ERR`` 0 in every
                            read
``fullload`` (line-card)    2,048 slots, back-to-back 32..1,500 octets, 20 ms, stall        targets
                            0.5, 100 map changes; the 464-channel map of the sizing rule
                            and the 1,024 x 2-slot map
``fullload_bunch``          1,024 two-slot channels closing and ending frames in the        worst latency
                            same 125 us; and the 32-octet-only load
``fullload_bunch32``        1,024 channels of two adjacent slots, each starting in line     worst latency
                            frame 40 of its highway in both directions (the first receive
                            frame opens there; transmit start and kick at its pulse), the
                            highways' pulses at random phases over 120 us: 32-octet
                            frames (30 + FCS-16, 2 % of octets 0x7E or 0xFF) received and
                            30-octet frames sent back to back at full line rate, 20 ms;
                            rings of 8 and the event queue (2^15) served by the host every
                            2,000 cycles, three transmit frames given at a time; busy and
                            latency also over the loaded window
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
holds a channel twice; event producer never passes the consumer; an event that
its source cannot keep is counted in ``EQ_LOST``, never dropped unseen; a
receive start on a running channel leaves its context unchanged; the DMA
answers a register access three cycles after its grant, writes at D3 only its
own service's table entry, starts no channel reset while a service or
continuation of the channel is in flight, plans a transmit read within the
pool's free words, the region's wrap and the response buffer's credit, and
holds no reservation when no service is in flight.

Cover points
------------

Forwarding at each distance 1..5; two flags in one byte; a byte closing and
opening frames; stuffed zero in bit 7 followed by a flag; abort in every bit
position; map swap in each direction on every highway; fenced write waiting;
four bursts outstanding; ERR in the middle of a burst; event queue full;
coalescing by count and by time; each command in each channel state.

Runs
----

``make test`` runs the self-tests, the unit tests and every top-level case except
the full-load ones in both configurations; ``make fullload`` runs ``fullload``,
``fullload_1024``, ``fullload_bunch`` and ``fullload_bunch32`` (80 to 200 s each);
``make sim`` runs
``ref30``. Known failures are listed in ``dv/tests/known_failures.txt`` and
``known_issues.rst``; they run, are reported as KNOWN, and fail the run if they
pass. Coverage, formal proofs and mutants are not run yet.
