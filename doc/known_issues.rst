Known issues
============

Missing features, failing tests and missed targets, a line and a reason each.
Tests listed here still run in ``make test``; ``dv/tests/known_failures.txt``
holds the same names, and the runner fails if one of them starts to pass.

Failing tests
-------------

None. ``reset_traffic`` failed until the model was corrected to expect the RING_EMPTY
of a ring parked empty by a frame that the reset later cuts (receive plan, item 1).

Behaviour known to be incomplete
--------------------------------

=====================================  ==========================================================
Item                                   Reason / state
=====================================  ==========================================================
Frame at a loss of alignment           ``line_ok`` is sampled one slot ahead, so a closing flag
                                       sent in the slot where alignment is lost is discarded and
                                       the frame counts as sent (R10); LOA is reported
Early frame pulse                      an early pulse costs two bad frames, a late one one; the
                                       plan's "one, not two" holds for late pulses only
Transmit commit at retire              an older transmit read's commit at retire also closes a
                                       word that a younger burst pushed in the same clock; if
                                       that younger burst then fails, its first word reaches the
                                       pool. Only the failing channel is affected, and it needs
                                       a reset anyway. Found by reading; no test
Per-channel DMA command state          the DMA keeps each channel's pending command step (2
                                       bits) and its bus-error flag in flops (6 k in line-card),
                                       where a RAM would serve
Receive reset, queued status write     a status write queued behind a drain when its channel's
                                       receive reset arrives is written after the reset or
                                       cancelled into an event hole (counted in ``EQ_LOST``),
                                       depending on bus timing (design review U3). No test
OVERFLOW count in flight               an OVERFLOW write that gets ERR, or drops while one is in
                                       flight, can report N once, twice or as 1 (design review
                                       U8). No test
``CMD`` during a long master stall     the command executor reserves event room before it takes
                                       an item, and the DMA's scheduler waits for its event
                                       FIFO; in a master stall long enough to fill event staging
                                       the command FIFO fills and ``CMD`` writes stall the slave
                                       (design review U9)
Dropped LOST or UNDERRUN               an event its source cannot keep is counted in ``EQ_LOST``
                                       and OVERFLOW only; no per-channel trace (U12)
Shared flop FIFO drop                  ``mdh_fifo`` refuses a push when full even if it pops in
                                       the same cycle; for the LOST and UNDERRUN FIFOs such a
                                       push is counted lost where it could have been kept
Closing flag, port bound               if none of the hand-back and event waits overlapped other
                                       channels' beats, 1,024 closes bunched with 1,024 frame
                                       ends would take the port near 260 us, past the 250 us
                                       limit (Budgets, Closing flag to status write); measured
                                       148.1 us (``fullload_bunch32``, ``make fullload``), up to
                                       213 us reported for other starts; no bound shown below
                                       250 us
Transmit prefetch, three waits         the worst chain (three channels' tokens between their own
                                       requests in the hold buffer) leaves 23 ns of the prefetch
                                       budget (design review U2); no test makes it
=====================================  ==========================================================

Not built or not run yet
------------------------

=====================================  ==========================================================
Item                                   State
=====================================  ==========================================================
80 MHz at the slow corner              met before layout in both configurations; with wires
                                       line-card will likely miss. ``make synth`` after
                                       ``repair_design`` buffering, no wires: minimal 90.1 k
                                       cells, 1.86 mm2 of cells, WNS +2.27 ns, TNS 0; the
                                       transmit engine's T6 precompute varies between
                                       syntheses of the same RTL (+1.32 to +2.83 ns), so about
                                       +1.3 ns is the margin to count on; the DMA's plan has
                                       5 ns and more (D3, D4). Line-card (``make synth
                                       SYN_CFGS=linecard``, 38 min): 233 k cells, 4.27 mm2 of
                                       standard cells besides the SRAM macros, WNS +0.43 ns
                                       (+0.84 ns in the synthesis before the last command
                                       change, same path), TNS 0: the receive map macro's read
                                       data into R3 (``s3_bits``), thin for wires; the fix is a
                                       register on the macro's output (one receive stage more),
                                       not built. Crossings constrained and met: minimal 34
                                       paths core to highway at 11.50 ns slack and 91 highway
                                       to core at 9.33 ns; line-card 272 at 11.50 ns and 380
                                       at 7.49 ns
CI time                                ``.ci/run`` (``make lint test elab``) takes 17.0 minutes
                                       on a clean clone of this machine, against the ten
                                       minutes the requirement aims at
Coverage, formal, mutants              not started (the next milestone)
Layout (``make pnr``)                  not started
Full-load window                       ``fullload`` and ``fullload_1024`` start transmit at frame 4
                                       and receive at frame 40, so both directions are loaded
                                       together for about 12 of the 20 ms; busy and latency are
                                       also counted over that window (``busy_pct_window``,
                                       ``make fullload``: 31.1 % and 38.9 %), not yet over 20 ms
                                       of both directions loaded
32-octet-only load                     master busy 51.6 % over the loaded window
                                       (``fullload_bunch32``, ``make fullload``: channels
                                       starting in frame 40 of highways at random phases) and
                                       52.1 % (``fullload_bunch``): over 40 %, as the budget
                                       predicts; not one of the requirement's targets
=====================================  ==========================================================
