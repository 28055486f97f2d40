Known issues
============

Missing features, failing tests and missed targets, a line and a reason each.
Tests listed here still run in ``make test``; ``dv/tests/known_failures.txt``
holds the same names, and the runner fails if one of them starts to pass.

Failing tests
-------------

None. ``reset_traffic`` failed until the model was corrected to expect the RING_EMPTY
of a ring parked empty by a frame that the reset later cuts (receive plan, D3, item 1).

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
``ENABLE`` toggled under traffic       receive frames open when ``CTRL.ENABLE`` goes to 0 close
                                       with ABORT by design (design review T4, T5); no top-level
                                       case toggles ``ENABLE`` with frames open (the model has
                                       no support for it), so this is untested
Per-channel DMA command state          the DMA keeps each channel's pending command step and
                                       tag, and its bus-error flag, in flops (about 7 k more in
                                       line-card), where a RAM would serve
Command executor timing                its update stage (about 20 logic levels, estimated) is
                                       not yet timed in ``make synth``
``mdh_dma.sv`` size                    947 lines, past the 600-line split guide
Clock stopped before its first word    a highway whose bit clock runs a few edges after reset and
                                       stops before its first receive word is neither down nor
                                       in CLK_LOSS (the watchdog is armed by the first word), so
                                       it gets no down-lane stream and stops on its channels
                                       wait for the clock. Found by reading; no test
Register bench, other seeds            seeds 19, 23, 33 (line-card 23, 33; minimal 19) report
                                       "RESULT 0 before its steps completed" (the bench credits a
                                       reset's step to a command the reset ended) and seed 9
                                       fires ``a_dma_echo`` (the bench's DMA answers steps that a
                                       newer one replaced); bench modelling, not in the
                                       regression's seeds, not fixed
=====================================  ==========================================================

Not built or not run yet
------------------------

=====================================  ==========================================================
Item                                   State
=====================================  ==========================================================
80 MHz at the slow corner              missed by 0.66 ns before layout. ``make synth`` (minimal):
                                       89.6 k cells, 1.86 mm2 of cells; after ``repair_design``
                                       buffering, no wires: WNS -0.66 ns, TNS -2.06 ns, 6
                                       endpoints, all the DMA's stage-3 state into its stage-4
                                       work entry (needs that decision split over two stages).
                                       Wire delay is not in the figure. Line-card not
                                       synthesized to the end
Coverage, formal, mutants              not started (the next milestone)
Layout (``make pnr``)                  not started
Full-load window                       transmit starts at frame 4 and receive at frame 40, so both
                                       directions carry full traffic together for about 14 of the
                                       20 ms, frame ends bunch at the end of the window, and busy
                                       is counted from the first CYC to the end of the program;
                                       the requirement's load and window are not yet measured
                                       as such
32-octet-only load                     master busy 40.2 % (``fullload_bunch``): over 40 %, as the
                                       budget predicts; not one of the requirement's targets
Highway TxEnable = 0 variant           unit test exists, the regression runner cannot pass the
                                       parameter yet
=====================================  ==========================================================
