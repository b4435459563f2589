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
     - ``make synth-slc`` gives -206.8 ps at the default build, with a
       total negative slack of -9,641 ps. The worst paths start at the tag
       pipeline's s2 register and end in its credit counts, or run through the bank-free flags, every
       entry's op request, the tracker's round-robin tag op pick, the picked
       op's set and kind, the issue check of bank and credits, and the ready
       back into every entry and the pick's pointer. Cutting them needs each
       entry to see its bank and credits before the pick, which changes the
       interface between the tag pipeline and the tracker and the unit
       testbenches of both. Two designs of that change were built and
       passed the slice's tests, proofs and CI mutants, and neither was
       kept, because ``make synth-slc`` gave each a worse figure: -350.9 ps
       with the credits checked before the pick, and -307.7 ps (total
       -20,787 ps) with the credits also taken from the s1 register, whose
       worst path then ran from the maintenance unit's state through the
       walk's credit wait and the credit flags into every entry's request
       and the pick's pointer, about twenty gate levels of the pick's found
       and grant logic. The response unit's B pick (``b_entry_q`` through
       the B arbiter and the indexed select to ``b_id_q``) was near -300 ps
       in those runs. The R path from the response
       unit's pick through the line buffer read is cut by a beat register
       that takes the pick a cycle ahead, at one cycle of hit latency
       (``make measure`` gives 10 cycles on ``hit_latency``, target 10). The
       syndrome log's pop and drop count now only select between sums formed
       from its registers. Three runs of ``make synth-slc`` with the tracker
       and the tag pipeline unchanged put this path at -369 ps, -106 ps and
       -223 ps, so the figure of one run is not a firm margin.
   * - Cell count
     - ``make synth-slc`` counts 350,954 cells at the default build. The
       line buffer holds 64 lines of 512 bits with their strobes in flops
       with three write and three read ports, and takes well over half of
       the cells. ``limits.rpt`` of the same run lists 3,693 nets over their
       slew limit, which were not looked into.
   * - Layout, equivalence and netlist runs
     - The slice has not been placed and routed, proved equal to its RTL or
       run as a netlist. Only ``make synth-slc`` was run.
   * - Coverage
     - ``make coverage-report`` scores the slice apart from the home node,
       over the files of ``rtl/slc/cghn_slc.f`` in ``rtl/slc`` (checkers
       left out), from the passing Verilator runs of both unit testbenches
       and of ``dv/slc/tests/top.list``. After ``make test SIMS=verilator``
       of the slice's runs alone, in which all 101 top-level runs and both
       unit testbenches passed, ``make coverage-report-slc`` gave 99.8% of
       lines (568 of 569) and 99.8% of branches (423 of 424) against the
       90% target. The three line points of two case defaults that no
       state or op code reaches are waived in
       ``dv/slc/coverage_waivers.txt``. Continuous assignments carry no line
       point in Verilator, so ``cghn_slc_top.sv``, ``cghn_slc_mem.sv`` and
       the package have none. The slice's test plan lists no cover points,
       so none are scored, and the four-state runs give no coverage data.
   * - Coverage points not reached
     - Two points were reached by no run of ``make coverage-report-slc``.
       The lost count of the syndrome log never reached its hold value of
       65,535, and no APB read fell on an unlisted offset of an in-range
       partition (``0x118`` or ``0x11C`` plus ``0x20`` x P). The tests
       ``log_lost_hold`` and ``part_reserved_words`` were written for them,
       and ``fill_bank_busy`` for a fill that waits for a busy bank of the
       data array. ``make coverage-report-slc`` has not been run since, so
       whether these points are now reached is not measured.
   * - Proofs
     - ``make formal`` holds bounded proofs of the memory port and the
       tracker alone (test plan, section 6), at a build below the min one
       and to depths of 9 to 11 cycles, and none of them is full. The
       response return, the tag pipeline, the data array, the ingress and
       the maintenance unit have no proof, so the order of R bursts of one
       ID at the upstream port rests on the tracker proof and the response
       checker. The progress of a memory
       read is not proved, because a read behind a blocked queue head waits
       for a B while the park is full.
       At the proof's four tracker entries the outstanding-write table's
       index of entry or slot has two bits, so write-back slots 4 to 7 alias slots 0
       to 3 in the RTL and in the proof's shadow alike, and the proof's
       check of write-back slot fills is weaker than at the shipped builds,
       whose index is wide enough for all eight slots.
   * - Data array banks
     - The interface specification gives no mapping of lines to the banks
       of the data array. ``fill_bank_busy`` takes the bank from set bits
       1:0, as ``set_bank`` in ``cghn_slc_pkg`` does, and nothing at the
       ports shows whether a fill met a busy bank.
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
   * - B ahead of the memory B in random runs
     - The reference model takes a memory write when its data arrives, so
       in the random tests an upstream B given before the memory B of a
       write that goes to memory would pass. ``table_write_miss_mem_b``
       checks that order for the directed cases only.
   * - Partition counters of the table tests
     - ``table_read_hit`` reads the hit and miss counters of partitions 0
       and 1 only, so its hit from the last partition is checked against
       the counters at the min build alone.
   * - Responses of one ID with equal contents
     - Outside exact mode the reference model gives each R burst or B to
       the oldest open request of its ID, so two responses of one ID that
       changed places with the same response code (and for R the same data)
       would pass. Their order rests on the tracker's order proof.
   * - Failed walk write-back
     - A walk write-back whose memory write fails is run only by the random
       walk tests, with no directed test of its log entry and interrupt.
   * - Write-back slots held past AW
     - With the memory's AW held, ``probe_wb_slots_full`` saw 9 of 12
       misses with dirty victims complete at every build, one more than the
       8 write-back slots. Every write-back carried the right value. The
       specification does not state whether a slot is held until its AW,
       so the test accepts either.
   * - Protocol model cuts
     - The per-line model runs no configuration that combines three entries
       or two IDs with partial writes, failed fills or the walk, checks the
       walk's progress with one request entry only, and has the
       clean-invalidate walk alone (the slice's protocol model document,
       section 4).
   * - Mutants
     - ``dv/slc/mutants.tsv`` holds 30 rows, of which 18 are on control
       lines rather than 15, because the second half of the first draw took
       from every line left and a later draw only adds rows. Row m24 is
       waived as equal, and no equivalence proof of it was run.
   * - ``random_hot`` at the max build, seed 1
     - The failure was the reference model's, and no data was lost in the
       RTL (row B1 in section 2 of the slice's review). It failed in the
       four-state simulator on the RTL before commit c9d1b90. A read miss
       took the dirty line ``0x2005D940`` as its victim, with its tag
       result in cycle 7811. A full-line write of that line had its result
       in cycle 7812, one stage behind on the same set, found the line
       gone, allocated it again in another way and had its B in cycle
       7819. The write-back of the old copy then ended on W in cycle 7820
       without that write, as interface section 12 allows, and a later
       read hit the new copy. The partial write of the line before them
       and a read hit of the way had both retired before the victim was
       chosen, so no lock was missed, and the write-back held the partial
       write's bytes. The model of that time required the full-line write
       in the write-back. Under ``make test-top`` the present testbench
       passes the run on that RTL, with the same stimulus and the same
       counts of cycles, write-backs and memory traffic as the failing
       run. From commit c9d1b90 on, the meeting no longer arises in this
       run. The run passes on the present RTL in both simulators and is no
       longer listed as a known failure.
   * - Write-back check after a full-line write
     - The reference model accepts a victim write-back that lacks a
       full-line write whose B came first, and every write after it,
       whether that write missed and allocated the line again or hit the
       evicted way. A full-line write lost by the RTL before its line's
       write-back would then be found only by a later read of the line or
       by the memory compare at the end of the test.

