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
Transmit stop, clock stopped           with the bit clock stopped a transmit stop completes only
                                       when the clock returns (``tx_down_clk_stop``)
Stop then start on a running channel   a start only acts from STOPPED, so a start while a stop
                                       is still pending leaves the channel to stop (documents
                                       silent); tests avoid the sequence
Status-write ERR                       the descriptor fetch reads word 1 first, so an
                                       address-based ERR on it shows as kind 1; kind 2 is not
                                       reachable with the memory model's ERR option
Early frame pulse                      an early pulse costs two bad frames, a late one one; the
                                       plan's "one, not two" holds for late pulses only
=====================================  ==========================================================

Not built or not run yet
------------------------

=====================================  ==========================================================
Item                                   State
=====================================  ==========================================================
80 MHz at the slow corner              missed by 0.76 ns before layout. ``make synth`` (minimal):
                                       86 k cells, 1.78 mm2 of cells; after ``repair_design``
                                       buffering, no wires: WNS -0.76 ns, TNS -3.9 ns, 9 endpoints,
                                       all the DMA's stage-3 state into its stage-4 work entry
                                       (needs that decision split over two stages). Wire delay
                                       is not in the figure. Line-card not synthesized to the end
                                       in this run (Yosys over 30 minutes)
Coverage, formal, mutants              not started (the next milestone)
Layout (``make pnr``)                  not started
32-octet-only load                     master busy 41.4 % (``fullload_bunch``): over 40 %, as the
                                       budget predicts; not one of the requirement's targets
Highway TxEnable = 0 variant           unit test exists, the regression runner cannot pass the
                                       parameter yet
=====================================  ==========================================================
