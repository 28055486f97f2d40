Known issues
============

Missing features, failing tests and missed targets, a line and a reason each.

=====================================  ==========================================================
Item                                   Reason / state
=====================================  ==========================================================
SG13G2 RAM bodies, synthesis, timing   ``rtl/ram/sg13g2`` and ``make synth`` are not written yet:
                                       behavioural RAMs only; no timing figure exists
Coverage, formal, mutants, layout      not started (milestones 2 and 3)
=====================================  ==========================================================
