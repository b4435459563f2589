.. ============================================================================
.. known_issues.rst : open failures, missed targets and missing features
.. ============================================================================

=============================================
Congaree-HN Coherent Home Node: Known Issues
=============================================

1 Open items
============

Each row below is a failing test, a missed target, a feature not yet built
or a weakness found by a test, a proof or a reading of the design, with its
reason. A release needs every row closed except the weaknesses that are
accepted in writing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Poisoned entries can fill a set
     - A set whose unpinned ways are all poisoned answers every miss with
       error 10 until software clears a poisoned line with MakeInvalid, so
       healthy clusters lose service in that set. The syndrome names the set
       but not the poisoned lines. A separate table for lost lines is not
       built (``case_poison_full_set`` shows the behaviour).
   * - Invalid write data from the owner of an OW line
     - The write-back lookup leaves SC of the sharers, and data marked
       invalid from the recorded owner is dropped, so memory stays stale
       under an SC entry. Only a misbehaving owner can cause it. No test
       covers it.
   * - A snoop request waits for room at every target
     - The snoop engine takes a request only when every target's queue has
       room, so a cluster without SNP credits holds up snoops to the others
       until it is fenced (at most the timeout).
   * - Stale presence bits above target
     - ``stale_bits`` (``make measure``) measures 39.22% stale presence bits
       against the target of under 10%, with six clusters each requesting on
       30% of cycles and dropping 30% of clean lines, and one probe per 16
       cycles. The first measurement gave 46.82%, because new requests
       starved the probes. Background ops now go ahead after waiting eight
       cycles, and the second figure is the one above. One probe per 16
       cycles visits each set once every 32,768 cycles, which is long against
       the lifetime of a line at this load. The test stays in the suite as a
       known failure.
   * - Victim hang at the smallest build
     - ``sf_victim`` at the min build (two clusters, four ways, a 16-entry
       tracker) stops answering after about 8,000 cycles of traffic on one
       set, with nothing owed by the clusters. The cause is not found. The
       run stays in the suite as a known failure.
   * - Scrub queries at the largest build
     - ``scrub_crossing`` saw no scrub query at the max build, so that run is
       not listed. It was seen before background ops could go ahead of new
       requests, and has not been run at the max build since.
   * - Timing at 333 MHz
     - ``make synth`` gives a worst setup slack of -373 ps at the slow
       corner, on paths from one tracker entry to another (retirement, the
       line read of the retiring entry and the wake-up of waiting entries).
       An earlier run failed by -111.9 ps on the decide-stage read into the
       memory read queue, which is now registered ahead of the queue.
   * - Cell count
     - ``make synth`` counts 208,941 cells at the default build against the
       plan's 40,000 to 80,000. The tracker entries, the per-cluster data
       FIFOs and the tracker's line array take most of them.
   * - Hold at the fast corner
     - ``make pnr`` (tracker of 16 entries) routed every net with no router
       DRC violation and met setup at both corners and hold at the slow one,
       but missed hold at the fast corner by 2.8 ps on the removal checks of
       ``rst_n``. A reset synchronizer, or reset constraints that credit the
       clock latency upstream, would close it.
   * - Equivalence of the routed netlist
     - The equivalence check gave no answer within 1,500 s on the routed
       netlist, with 2,210 registers left unpaired. A unit-by-unit check is
       not built.
   * - Cover points
     - Line coverage is 98.7% and branch coverage 98.0% against 90%, but 3 of
       the 49 cover points of the test plan are never hit (the event counted
       as seen[36] in ``cg_events``, ``cover_dat_all_clusters`` and
       ``cover_irq``), so the coverage check fails (``make coverage-report``, which ``make ci`` runs). CI
       reports it and carries it as a known failure.
   * - Bounded proofs
     - The memory port proofs (depth 9 and 12) and the tracker order proof
       (depth 8, requests only) are bounded, not full.
   * - Pipeline cases from the models
     - The three snoop filter pipeline cases of the protocol models depend on
       exact cycle placement, which the ports do not control. The snoop
       filter's own testbench covers the bypass patterns instead.
   * - CI time
     - The Verilator builds of the full design take several minutes each,
       so ``make ci`` took about 20 minutes on eight cores, against the
       ten-minute aim.
