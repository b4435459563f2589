.. ============================================================================
.. known_issues.rst : slice failures, missed targets and missing checks
.. ============================================================================

==================================================
Congaree-HN System Cache Slice: Known Issues
==================================================

1 Open items
============

Each row below is a failing test, a missed target, a check not yet made or
a weakness found by a test, a review or a reading of the design, with its
reason. None of them is a known data corruption or hang. A failing test
named here is also listed in ``dv/slc/tests/known_fail.list``, so CI reports
it without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Setup slack at 333 MHz
     - ``make synth-slc`` gives -223.3 ps at the default build, with a
       total negative slack of -7,804 ps. The worst paths start at the tag
       pipeline's s2 register and run through the bank-free flags, every
       entry's op request, the tracker's round-robin tag op pick, the picked
       op's set and kind, the issue check of bank and credits, and the ready
       back into every entry and the pick's pointer. Cutting them needs each
       entry to see its bank and credits before the pick, which changes the
       interface between the tag pipeline and the tracker and the unit
       testbenches of both, and was not done. The R path from the response
       unit's pick through the line buffer read is cut by a beat register
       that takes the pick a cycle ahead, at one cycle of hit latency
       (``make measure`` gives 10 cycles on ``hit_latency``, target 10). The
       syndrome log's pop and drop count now only select between sums formed
       from its registers. Three runs of ``make synth-slc`` with the tracker
       and the tag pipeline unchanged put this path at -369 ps, -106 ps and
       -223 ps, so the figure of one run is not a firm margin.
   * - Cell count
     - ``make synth-slc`` counts 351,120 cells at the default build. The
       line buffer holds 64 lines of 512 bits with their strobes in flops
       with three write and three read ports, and takes well over half of
       the cells. ``limits.rpt`` of the same run lists 3,496 nets over their
       slew limit, which were not looked into.
   * - Layout, equivalence and netlist runs
     - The slice has not been placed and routed, proved equal to its RTL or
       run as a netlist. Only ``make synth-slc`` was run.
   * - Coverage and proofs
     - ``make coverage-report`` scores the home node's sources only, so the
       slice's line and branch coverage is not measured, and ``make formal``
       holds no proof of the slice.
   * - Seed sweep
     - ``dv/slc/tests/regress.list`` was not run whole. The random tests
       ran on the seeds of ``dv/slc/tests/top.list`` and, in the four-state
       simulator, ``random_walks`` on seeds 1 to 4 at the min, default and
       mid builds and 1 to 3 at the max build.
   * - Exact allocation under traffic
     - The reference model predicts the way, the victim, the occupancy and
       the hit and miss counts exactly only when requests are accepted at
       least 16 cycles apart and no walk runs (interface section 7.5). Under
       traffic it checks data, order, the limit and the mask, and the
       decision order of different lines is free.
   * - Protocol model cuts
     - The per-line model runs no configuration that combines three entries
       or two IDs with partial writes, failed fills or the walk, checks the
       walk's progress with one request entry only, and has the
       clean-invalidate walk alone (the slice's protocol model document,
       section 4).
   * - Mutants
     - ``dv/slc/mutants.tsv`` holds 29 rows, because m22 did not build and
       left the table, and no row was drawn in its place. Of the 29, 27 were
       killed, m24 is waived as equal without a proof, and 20 rows are
       marked for CI. The seven rows that name ``random_walks`` were killed
       on the design before the walk changes, when that test still failed
       on the design itself, and have not been run since, so they stay out
       of CI. m02 is killed by ``smoke_read_miss`` only past the 300 s limit
       of ``make mutants-ci`` and stays out of CI.
   * - ``random_hot`` at the max build, seed 1
     - Its failure was the reference model's (row B1 in section 2 of the
       slice's review), and the model is fixed. It passes in the four-state simulator and stays listed until
       its Verilator run at the max build has passed.

