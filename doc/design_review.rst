Design review record
====================

The plan (``architecture.rst``, ``registers.rst``, ``verification.rst``, first
draft) was given, with the requirements and nothing else, to three reviewers
who had no part in it: one on the highway interface, map and receive engine,
one on the buffer manager, DMA, master, commands and events, one on the budgets,
the transmit engine and timing. Each reported only faults shown by a worked
case. Duplicates are merged below. Severity: H data corruption, hang or a
requirement missed; M wrong status or event, a budget wrong but met, or an
ambiguity that would make the RTL and the model disagree; L clarity.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix in the plan                                    Covered by
=====  =================================================  ===  =================================================  ======================
1      RX burst planned from ``wp - rp`` ends early at a  H    service = one transaction; its completion returns  ``rx_one``,
       status word; state already advanced by the plan,        through D0 with the true counts; state written     ``shared_flags``
       status never written                                    only at completion
2      Mirrors written at plan time run ahead of the      H    mirror written only after the data are in place    ``loopback``,
       data (tx engine sends words not yet landed; rx          (tx per landed word, rx at completion)             ``fullload``
       engine overwrites unread words)
3      Same-cycle read and write of a mirror address      H    wrapper bypass on the mirror RAMs                  RAM collision model
       returns an undefined value (macro)                                                                         (behavioural body)
4      Edge-triggered thresholds and "done, not dirty"    H    level requests per word while above THRESH; DMA    ``superchan``,
       strand data above the threshold; frame end never        ``done(more)`` re-pushes while work remains        ``fullload``
       delivered, 1,500-octet frame overruns
5      Park clears ``queued`` while the channel is still  H    park leaves ``queued``; a popped parked channel    ``ring_empty``,
       in the FIFO: a kick pushes it twice, two services       is dropped at D1 and ``queued`` cleared there;     ``cmd``
       race on the state RAM                                   kick never clears an error park
6      Kick while queued is lost; descriptor read         M    kick while queued sets ``dirty``; a ring-empty     ``ring_empty``
       returns the old OWN = 0, channel parks for good         park with ``dirty`` re-fetches
7      Request FIFO push port over-subscribed (engine,    H    engine first; DMA and executor each hold one       assertion: request
       DMA re-push, commands); a re-push is dropped            entry and stall while it is full                   FIFO holds a channel
                                                                                                                  once; ``fullload``
8      Channel reset waits only for outstanding beats;    H    reset sets ``error`` (cancels every queued entry   ``cmd``,
       queued burst, fenced status and event of the            of the channel), waits for its service to end,     ``reset_traffic``
       channel land after CMD_DONE on a re-armed ring          then clears; engine and DMA steps ordered
9      Reset leaves stale pointer in a mirror; engine     H    executor orders quiesce, engine reset, DMA clear;  ``cmd``
       sees a full region after restart                        only reset makes the executor wait (bounded)
10     ERR: cancelling by tag order kills another         H    per-channel ``error`` bit checked at every issue;  ``bus_err``
       channel's status; a good status written over            never by tag order; failed transaction retires;
       unwritten data; failed burst never retires              every entry has a tag
11     Executor blocking on a long stop (94 ms on a       H    non-blocking command chains; only reset            ``cmd``
       two-slot channel) stalls every command                  waits, for at most four transactions
12     TX stop/abort drop frames already reported as      M    TX descriptors return when sent; stop sends the    ``cmd``
       done; software cannot tell what was sent                pool, abort drops it and rewinds head to tail
13     Truncation at descriptor SIZE has no owner         M    DMA reads words beyond SIZE out without writing,   ``abort_nonoctet``
                                                               patches status (LENGTH = SIZE, LEN_VIOL, ERR)
14     Last-word SEL specified two ways                   M    whole words, pad bytes zeroed by the engine        ``rx_one``
15     Event queue: no interrupt when full with a large   M    OVERFLOW at first drop; EQ_LOST reduced by N;      ``evq``
       COAL_COUNT; EQ_LOST cleared loses drops; ERR on         ERR leaves a counted hole; indices cleared on
       an event write undefined; stale phase after             reconfiguration
       reconfiguration
16     Coalescing: event after the acknowledge never      M    EV is a level from ``prod - cons`` and a timer     ``evq``
       signalled                                               restarted by writing EQ_CONS
17     Event writer one write at a time; staging FIFO     M    several event writes outstanding; prod advances    ``fullload_bunch``
       overflows in a burst of frame ends                      in order on acknowledges
18     CLK_LOSS watchdog shorter than one word time in    H    ``ClkLossCycles`` per configuration, more than     ``fp_faults`` (minimal)
       minimal: 128 k events/s                                 four word times
19     Frame-pulse check counts events: one slip gives    M    one bad flag per frame, judged at count 0          ``fp_faults``
       two errors, glitches give LOA in one frame
20     TX stale byte after a new alignment shifts the     H    discard until requests = bytes on any counter      ``fp_faults``
       whole highway by a slot                                 jump; ALIGNED only at zero
21     Line down: no TX requests, swaps and frames hang;  M    TX requests follow the flywheel while not          ``fp_faults``,
       open RX frames fed misaligned bytes after clock         aligned; CLK_LOSS forces HUNT (0xFF words)         ``map_swap``
       returns
22     Field groups and token stages unspecified: a       M    group table; each token writes each group in its   ``cmd``, R-engine
       byte behind a reset sees ``ones`` = 6 and opens a       owner stage                                        unit test
       frame the model drops
23     Aborted frames: stored length and status bits      M    frame exists from its first committed bit; table   ``abort_nonoctet``
       undefined; silent or reported unclear                   of results per case
24     Flag after a saturated ones run ambiguous          M    flag iff ``ones`` == 6                             ``stuff_runs``
25     LOST specified two ways (count vs none)            M    one LOST event per frame, INFO 0, no counter       ``ring_empty``
26     Power-up state inconsistent (HUNT vs STOPPED),     M    sweep and reset leave STOPPED; UNITS = 0 means no  ``reset_traffic``
       mirrors not swept, UNITS = 0 undefined                  region; sweep clears the mirrors
27     Closing-flag latency omitted the descriptor        H    next descriptor prefetched during the frame;       ``fullload_bunch``
       fetch and bunched transmit ends: 215 to 311 us          bound recomputed with both directions bunched:
                                                               about 200 us
28     Occupancy: drain tails miscounted (4.6 %, not      H    budget recomputed per transaction with the stated  ``fullload`` (both
       1.5 %); isolated transactions not counted; CYC          acknowledge latency; CYC high only while a beat    maps)
       held for waiting fences                                 is offered or outstanding; 32-octet-only load
                                                               stated as over the limit (not a target)
29     A wide channel cannot get 8 bytes per slot when    H    sizing rule stated (one unit per two slots); the   ``fullload`` (464-channel
       1,024 channels share 1,024 units                        target maps obey it                                map)
30     DMA state RAM single-port but read and written     M    one access per cycle, completion first; at most    ``fullload``
       each cycle; two services of one channel                 one service per channel in flight
31     TX prefetch budget omitted token grant, interlock  M    tokens only in free T0 cycles; load from the FIFO  assertion: no TXF
       and registered grant (34 of 36 cycles)                  at the bit-0 edge: 976 ns deadline, 147 ns margin  underflow while aligned
32     RAM timing: 4,096-deep macros 9.2 ns, 2P 7.7 ns,   M    table corrected; enables from flops                synthesis (make synth)
       1 ns enable setup
33     Header symbol of 0 bits breaks the accumulator     L    header taken while FCS or flags are sent           ``shared_flags``
       bound
34     MIN_FLAGS undefined in all-ones idle               L    at least MIN_FLAGS flags after ones                ``tx_one``
35     Map copy time 256 accesses, not "under 2 us";      L    corrected; THRESH added to the config widths;      none needed
       config widths; hold-back after a shared zero;           wording fixed
       SEL on reads
=====  =================================================  ===  =================================================  ======================

All fixes are in the current plan. The tests named are in ``verification.rst``.

Second review: changes made while building
------------------------------------------

Testing the first RTL against the model changed the architecture in six places:
(a) a lap bit on receive pool pointers, (b) ``line_ok`` on transmit requests,
(c) the transmit DMA's fetch rule and the wake-up of a parked transmit channel,
(d) the register slave's write order, (e) RING_EMPTY, LOA and the CLK_LOSS
watchdog, (f) what a transmit reset sends. Three new reviewers, given the
requirements and the revised documents only, attacked these changes.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix, or reason for none                            Covered by
=====  =================================================  ===  =================================================  ======================
R1     Fetch rule (c) missing from the documents: a       H    documented: fetch only while fetched minus         ``ref30`` (4-descriptor
       ring wraps while its first frame is still in the        returned is below the ring size (the RTL had it)   rings, failed before)
       pool; the descriptor is read again, sent twice
R2     A parked transmit channel drops the engine's       H    documented: a sent-frame request unparks and       ``tx_one`` (failed
       sent-frame request: write-back never happens            pushes; the DMA fetches nothing until a kick       before)
R3     Lap bit (a) has no room in the field and RAM       H    widths documented (context 89 bits, mirrors 14     ``superchan``,
       widths: a full region reads as empty                    and 13, DMA ``rp`` with lap)                       ``ring_empty``
R4     After the line returns, a frame starts without     H    any request without ``line_ok`` sets ``flags``     ``tx_one`` (start before
       an opening flag (flags counted before the loss)         to 0                                               alignment), ``tx_down_*``
R5     Line lost in FCS or closing flag: frame counted    M    FCS and closing flag off the line end as an        ``tx_down_*_fcs``,
       as sent, no UNDERRUN                                    underrun (abort, UNDERRUN)                         ``tx_down_*_flag``
R6     Transmit stop never completes while the line is    M    stop completes at once while the line is down;     ``tx_down_loa_stop``,
       down (no frame starts, pool never empties)              frames in the pool go out after the next start     ``tx_down_clk_stop``
R7     Watchdog arming missing: unclocked highways        M    documented (armed by the first word); LOA(1) is    ``fp_faults``, every
       post CLK_LOSS and LOA after reset; LOA(1) twice         posted only when ALIGNED falls                     case (late framers)
R8     Reset in mid-frame lets a flag close the cut       M    a reset in DATA or FCS appends the abort 0xFE      ``cmd`` (transmit reset
       frame; a cut prefix may pass its FCS                    after the pending bits                             in mid-frame)
R9     Transmit stop posts CMD_DONE before the last       M    a third step: once the engine has stopped, the     ``cmd`` (transmit stop
       write-back; software reads a sent frame as unsent       DMA answers the stop when every sent frame is      with frames pooled)
                                                               written back
R10    ``line_ok`` is sampled a slot ahead: a closing     M    not fixed: the frame is lost with the line in any  none
       flag sent at the LOA boundary is discarded, the         case and LOA is reported; known issue
       frame counted as sent
R11    RING_EMPTY "at each park" would include abort and  L    wording: at each ring-empty park (the RTL posts    ``bus_err``, ``cmd``
       bus-error parks                                         only when a fetch finds OWN = 0)
R12    Copy engine could hold the map RAM from software   L    software has priority over the copy engine         ``map_swap``
       for 64 us
R13    A 4,096-entry transmit ring cannot tell full from  L    none: a full ring in flight needs 4,096 frames in  none
       empty with 12-bit counts                                the pool, which cannot hold them
=====  =================================================  ===  =================================================  ======================


Third review: robustness changes
--------------------------------

A plan of five changes (reset of the highway crossings, the master's answer
to ERR and to a same-clock answer, receive intake while disabled, ordered
commands, bring-up) went, with the requirements and the architecture and
register documents only, to three reviewers who had no part in it: one on the
crossings and the disabled state, one on the master, one on commands and
bring-up. Their faults are merged below; the plan was then revised and built.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix, or reason for none                            Covered by
=====  =================================================  ===  =================================================  ======================
T1     No bit clock (never started, or stopped): no word  H    the core side generates the lane's stream while    ``tx_down_clk_stop``
       or request reaches the engines, so receive and          the lane is down or in CLK_LOSS: all-ones words,
       transmit stops and aborts never complete                requests with ``line_ok`` = 0 and ``fill``
T2     Commands waiting behind a pending stop fill the    H    per channel and direction a RAM entry holds the    ``cmd_many_pending``
       shared 8-entry table; a reset cannot get in,            running and at most one held command; a further
       other channels' commands wait, the slave stalls         one is refused (RESULT 2); the FIFO head never
       ``CMD`` writes for good                                 waits for another channel
T3     ``MAP_SWAP`` for a highway without a clock never   H    swaps complete on the down-lane stream's frame     ``fp_faults``
       completes: bring-up hangs, its shadow is locked         starts (T1)
T4     Receive stop while ``ENABLE`` = 0 never completes  H    while disabled, mapped bytes are issued as 0xFF    ``bringup_enable_last``,
       (bytes issued as unmapped: no flag, no abort)           (map and swaps unchanged): open frames abort       ``enable_toggle``
T5     Frames spliced across a disabled interval; a       H    same fix: cut frames close with ABORT, channels    ``enable_toggle``
       tail fragment delivered as a frame                      hunt after re-enable
T6     After a clock returns, one word of frozen and new  M    real words during CLK_LOSS are dropped except one  bank checker
       bits passes as aligned data                             with ``aligned`` = 0, which clears it; the one
                                                               transmit byte that may leave is documented
T7     A slave that answers every beat after ERR feeds    H    ERR ends its beat and the master collects the      ``bus_err``
       stale answers into re-issued slots when the             other answers with CYC high; it ends the cycle
       master drops CYC at ERR                                 and re-issues only after ``BUS_TIMEOUT`` clocks
                                                               with no answer
T8     Behind an interconnect that drops the cycle, a     H    fixed after this review: hand-back writes go only  ``rearm_wb_bus_abort``,
       re-issued status write or write-back overwrites         with nothing older outstanding (fourth review),    ``rearm_status_bus_abort``
       a descriptor software already re-armed                  so none is ever issued again
T9     Receive prefetch not emptied at re-issue: another  H    prefetch emptied, pool reads in flight discarded,  ``bus_err_many``
       channel's words written with good status                stream restarted; assertion on beat addresses
T10    Transmit response-buffer credit of abandoned       H    reservation returned at retire as planned minus    ``bus_err_many``
       beats never returned: all transmit underruns            pushed; re-issued reads keep theirs
T11    The error-bit cancel removes the failing           H    event writes are never cancelled by a channel's    ``bus_err``
       channel's own BUS_ERR event; ``EQ_PROD`` stops          error bit (the RTL already exempted them; now
                                                               documented)
T12    A cancelled slot completes its tag ahead of older  M    cancelled slots retire in table order              master checker
       re-issued slots: FRAME_DONE before its write-back
T13    A kick held behind a receive stop that waits for   H    kick is never held; its CMD_DONE is posted         ``cmd_kick_stop``
       that kick (empty ring): deadlock                        at once
T14    A receive abort that starts at once overtakes an   M    an abort ends the running stop and the held        ``cmd_pairs_rx_*``
       earlier held start: channel left running, or the        command (RESULT 1), then runs
       abort never completes
T15    Transmit stop that cannot finish (line down,       H    an abort or a reset ends a running stop            ``cmd_pairs_tx_*``
       frame does not fit the pool); the plan made the
       abort wait behind it
T16    Transmit stop token in SKIP stops mid-frame; the   M    a stop in SKIP finishes the skip, then stops at    ``tx_down_loa_skip_stop``
       next start idles on a data word                         the next header
T17    A unit's late completion gives a second CMD_DONE   M    the executor alone launches steps and posts        command checker
       after a reset; a stale stop token stops a               CMD_DONE; each step carries a tag that units
       restarted channel                                       echo; stale completions are dropped
T18    Events written before the queue is set up (to      H    ``CTRL.EQ_EN``: while 0 events are counted in      ``evq_enable``
       ``EQ_BASE`` = 0); an ``EQ_BASE`` write during an        ``EQ_LOST``, not written; ``EQ_BASE`` and
       event write skews ``EQ_PROD`` for good                  ``EQ_SIZE`` writes answer ERR while ``EQ_EN`` = 1
                                                               or a write is outstanding
=====  =================================================  ===  =================================================  ======================

Fourth review: interlock across highways, hand-back writes, counted drops
-------------------------------------------------------------------------

Three changes (a transmit request that meets its channel in flight from
another highway goes on as unmapped; receive status writes and transmit
write-backs issued only with nothing older outstanding; event sources that
cannot wait count their drops in ``EQ_LOST``) went, as their plan paragraphs
with the requirements and the architecture and register documents, to three
reviewers who had no part in them. Their faults are merged below. "Not fixed"
rows stand in ``known_issues.rst``.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix, or reason for none                            Covered by
=====  =================================================  ===  =================================================  ======================
U1     1,024 closes in one 125 us: event writes and       H    master unchanged; the budget is rewritten around   ``fullload_bunch32``
       hand-back writes alternate in the fenced queue,         the measured limit, the DMA's service rate, and a  (latency over 20 ms,
       so each close pair exposes three acknowledge            receive pass cut short by the buffer or the        checked <= 250 us)
       tails, not two: 260 us by the budget's own sums         region wrap is served again at once
                                                               (continuation) instead of queueing a second time
U2     Tokens of three channels interleaved with those    M    budget corrected: three waits, 954 ns against      none (no test makes
       channels' requests in the 4-deep hold buffer            976 ns, margin 23 ns; no RTL change                the chain)
       chain three interlock waits; the prefetch budget
       counted one
U3     A receive reset races its channel's status write   M    not fixed                                          none
       queued behind a drain: written after the reset,
       or cancelled into a hole counted in ``EQ_LOST``,
       depending on bus timing
U4     "13 us more where a write-back follows a read"     M    budget rewritten (U1)                              ``fullload_bunch32``
       also applies to status writes after refill
       reads: up to 26 us
U5     A channel moved between highways in one            L    ``MAP_SWAP``: swap the old highway, wait for its   none
       ``MAP_SWAP`` meets itself in flight and loses its       MAP_SWAPPED, then the new one
       transmit frame
U6     Wording: "up to L cycles" (3 at most); a read      L    reworded                                           -
       cannot follow a hand-back write at once; a hole
       may hold its event; "no beat offered" mid-burst
U7     ``EQ_BUSY`` described as "a write outstanding":    H    the RTL already holds ``EQ_BUSY`` while any entry  ``evq_enable``
       an event allocated but queued lets an                   is allocated and not acknowledged; the register
       ``EQ_BASE`` rewrite skew ``EQ_PROD``                    text now says so
U8     OVERFLOW write that gets ERR, or drops while an    M    not fixed                                          none
       OVERFLOW is in flight: N counted once, twice or
       as 1
U9     A long master stall fills event staging; the       M    not fixed (the command FIFO holds 8)               none
       command executor reserves event room, so ``CMD``
       writes stall the slave for the stall's length
U10    Two maps' swaps completing together count one      M    no fault: each direction's map is its own unit     map checker
       drop                                                    with its own bit, and one swap completes per       (one swap per cycle)
                                                               cycle in each (asserted)
U11    An abort cancels a re-issued event write of a      M    no fault in the RTL (event writes are never        ``bus_err_many``
       channel in error                                        cancelled); the text now says so
U12    A dropped LOST or UNDERRUN leaves no per-channel   M    not fixed: software learns the count from          ``ev_blocked``
       trace                                                   OVERFLOW and ``EQ_LOST`` only                      (accounting)
U13    LOA 1 then LOA 0 collapsed in a pending flag:      M    fixed later: ``IRQ_STATUS.LOA`` is set by the      ``loa_collapse``
       ``IRQ_STATUS.LOA`` never set for that loss              highway bank's loss pulse, not by the event        (line-card)
U14    The drop counting had no test                      M    ``ev_blocked``: 3 ms stall, LOST and UNDERRUN       ``ev_blocked``
                                                               accounted frame by frame against ``EQ_LOST`` and
                                                               OVERFLOW
U15    Wording of the drop rules (OVERFLOW set at every   L    reworded                                           -
       drop; the staging FIFO itself never drops)
=====  =================================================  ===  =================================================  ======================

Fifth review: DMA plan over two stages
--------------------------------------

The plan to register the DMA plan's terms in D3 and choose the rule in D4 (DMA
engine, Service pipeline), with the split of ``mdh_dma`` into units, went with
the requirements and the DMA, buffer-manager, register and budget sections to
three reviewers who had no part in it. Their faults are merged below.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix, or reason for none                            Covered by
=====  =================================================  ===  =================================================  ======================
V1     A register access passes D3 with a stale table     H    the D3 table write is enabled for service items    ``a_d3_entry``; every
       index: its state, configuration and mirror              only                                               top-level case
       overwrite an in-flight service's entry
V2     Transmit length without floors: free 0 with a      H    floors written into the plan as the RTL had        ``a_tx_len``,
       header due, or credit below the header, wraps           them: ``(free > hdr) ? free - hdr : 0`` in D3,     ``a_tx_read_len``,
       to a long read into a full pool or buffer               ``(credit > hdr) ? ... : 0`` in D4; reservation    ``a_reserve_credit``
                                                               never above the credit
V3     A read cancelled at the master's head keeps its    L    the existing return at retire kept and checked:    ``a_reserve_returned``
       reservation: a reset's quiesce never ends               no reservation left with the table empty
V4     Receive prefetch address: one sum for rules 1      L    the head index is already the next fetch index;    ``rx_one``,
       and 3 would fetch the current descriptor again          D3 computes that one sum                           ``ring_empty``
V5     Continuation register outside the quiesce          L    the quiesce already waits for the continuation     ``a_clear_idle``
       match: a reset could rewrite under it                   register; stated, and checked
V6     Kick consumed at the completion would lose a       L    the kick is taken where a service reads it (D1),   ``ring_empty``
       second kick                                             as before; stated
V7     Interfaces short of what crosses them (parked,     L    state-RAM write enable and the transmit wp clear   lint, elab
       state write enable, wp clear, sweep)                    come from the completion side by port; sweep
                                                               reaches every unit with per-channel state
V8     Service-rate figures disagree (0.18 vs 0.20 per    M    budget restated: the larger of the port bound and  ``fullload_bunch32``
       cycle; "one service every three cycles")                the service bound, with what overlaps; the
                                                               measured figure is a measurement
V9     Margin: after the change the worst path is the     M    measured after the change (``make synth``): the    ``make synth``
       transmit engine's T6 at about +1.3 ns, thin for         DMA stages have 5 ns and more; the design's WNS
       wire delay                                              is listed in ``known_issues.rst``; T6 unchanged
V10    Only minimal was timed; line-card adds 1,024:1     L    line-card synthesized and timed (``make synth      ``make synth``
       flag lookups and SRAM macros on D1                      SYN_CFGS=linecard``)
V11    A channel reset does not wait for its queued       M    not part of this change; listed (U3)               none
       fenced writes
=====  =================================================  ===  =================================================  ======================

Sixth review: command step answers counted
------------------------------------------

The register unit bench found that the command executor's 2-bit tag repeats
after four starts on one channel and direction, so a late answer of an ended
reset's quiesce could be taken as the running reset's. The plan to count each
entry's unanswered steps per unit instead (Registers and events, Commands)
went with the requirements and the command, DMA and budget sections to three
reviewers who had no part in it. Their faults are merged below.

=====  =================================================  ===  =================================================  ======================
#      Failing case                                       Sev  Fix, or reason for none                            Covered by
=====  =================================================  ===  =================================================  ======================
W1     A kick launched while a stop, start or clear       H    kicks are never counted or held; their answers     register bench
       waits takes the count-1 condition from it, or           are discarded before the counts                    (``cmd_counts``),
       its answer drives the count below zero: the                                                                ``cmd_kick_stop``
       running command never posts CMD_DONE
W2     A pending step answered twice, by the command      H    the single place that clears the pending flag      ``a_pend_answer``,
       that replaces or ends it and by a completion            (DMA completion stage, D1) answers it; a           ``a_replaced_answered``
       whose service read the flag earlier: the count          completion answers only if the flag read at its
       wraps and the channel hangs                             own D1 still holds the step it finished
W3     The tag decides nothing once answers are           M    tag removed from the entry, tokens, answers and    lint, elab
       counted; 18 bits no longer fit the 2P_1024x16           the DMA's pending flags: entry 16 bits, 4 k
       RAM                                                     flops fewer in line-card
W4     A command item may owe two answers (the            L    every DMA command item keeps two completion        ``a_cd_room``
       replaced step and its own at once); "leave the          places
       new one for the next poke" hangs an idle channel
W5     A start that rewrites the counts, or a count       L    counts change only by launches and answers         ``a_counts``
       past either end, hangs the entry for good               (reset sweep aside); saturation asserted
W6     Launch FIFO: an entry pushed twice when a held     L    ``queued`` set at push, cleared by the pop's       ``a_lq_once``
       launch's answer and a start race, or never              update; push whenever out of the FIFO with a
       pushed again                                            launch its counts allow
W7     Counts stale by the writes in flight               L    counts are entry fields on the same forward path   register bench
W8     Per-channel answer order rests on the              L    stated: while a quiesce is unanswered the          ``a_quiesce_only``
       executor's launch pattern and D0 taking the             executor launches only further quiesces of the
       finished quiesce first, not on the FIFO alone           entry (kicks aside); asserted
W9     A reset's token may now wait for an ended          L    a token passes in bounded time on a dead or        ``tx_down_clk_stop``,
       command's token: the engines' bound is not              unmapped highway too (down-lane stream)            ``clk_stop_first_word``
       stated
=====  =================================================  ===  =================================================  ======================
