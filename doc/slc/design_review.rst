.. ============================================================================
.. design_review.rst : system cache slice review findings and their tests
.. ============================================================================

===========================================================
Congaree-HN System Cache Slice: Review
===========================================================

1 Review of the architecture
============================

The slice's architecture was read before design by a reviewer who had no
part in it, and the cases below were worked through it. The ordinary hit and
miss flows, the victim ordering, the per-ID chains against the line chains,
and the latency and bank budgets were worked as well and held. Each finding
below names the failing case, its severity, the fix as it stands in the RTL,
and the tests that exercise it. Top-level tests are named as in
``dv/slc/tests/top.list``, and unit testbenches by their top module. Runs
that are known to fail are listed in section 2.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Tests
   * - 15
     - A partition at its limit misses into a set that has an invalid way
       in its mask. The invalid way was taken before the limit was checked,
       so the partition kept growing until it filled its mask.
     - partition over its limit
     - The limit flag is taken first. At the limit only the valid, unlocked
       ways that the partition owns are candidates, and invalid ways count
       only below the limit. The flag is looked ahead in s1 past the change
       of the op in s2.
     - tb_cghn_slc_tag (random limits against its set model), random_mix,
       random_hot
   * - 16
     - An allocating read whose memory read fails sends its error beats and
       retires while its invalidate op still waits. A later read of the
       line then hits the way and gets the old victim's data with OKAY, or
       a later write hits and is lost.
     - data corruption
     - The entry keeps its lock and its place at the head of the line until
       the result of its ``FILL_FAIL`` op, so a later request of the line
       reaches its decision only after the way is invalid.
     - tb_cghn_slc_tracker (retirement checked against the fail op),
       failed_fill_waiting, random_mix, random_hot
   * - 17
     - A walk write-back had none of a victim's protections. A CLEAN_INVAL
       visit frees a dirty way before its data is read, and a full-line
       write allocates the way and writes first, so the new line's data
       goes to the old address. A CLEAN visit cleans a line whose
       write-back still waits, the line is then evicted clean with no
       ordering entry, and a read of it reaches memory first.
     - data corruption
     - A walk write-back takes one of two walk entries, which locks its way
       until the line is in its write-back slot. Its line enters the
       outstanding-write table with the visit's result, and later reads and
       writes of the line wait for its B.
     - tb_cghn_slc_tracker (walk entries and their locks), tb_cghn_slc_tag
       (walk credits), walk_meets_alloc, random_walks
   * - 18
     - A CLEAN walk revisits a set until no dirty line is left, while a
       master keeps writing hits into lines of that set, so the walk never
       leaves the set. A visit held in the pipeline behind a locked way
       also deadlocks when the lock holder needs a tag op to finish.
     - hang
     - The first visit records the ways in scope, and each revisit handles
       only what is left of that record. A visit that cannot be taken is
       offered again and is never held in the pipeline. A visit that leaves
       locked ways holds the set's later requests until the walk leaves the
       set, and a waiting walk op takes the write-back credits first, which
       gives the bound of interface section 8.4.
     - tb_cghn_slc_tag (recorded and remaining ways, credit priority),
       tb_cghn_slc_tracker (set hold), walk_meets_alloc, walk_clean_hit,
       random_walks, walk_write_flood
   * - 19
     - With a 2:1 mix over four times the capacity and about one hit in
       four, memory reads limit upstream R to about 0.375 lines a cycle,
       below 85% of the 0.5 that the target assumed.
     - target not reachable as stated
     - The target is upstream R at 85% of one line every two cycles at the
       default build. The outstanding-write table has 16 entries.
     - throughput_miss (0.452 lines a cycle), throughput_hit

2 Faults found while building
=============================

The faults below were shown by tests while the slice was built. Each row
gives the case, its severity, the state of its fix and the runs that show
it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 26 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Tests
   * - B1
     - The reference model required a victim write-back to carry a
       full-line write whose B came first, although that write reached its
       decision after the eviction, missed and allocated the line again.
       Section 12 gives the old copy's value to such a write-back.
     - testbench fault, no port outcome wrong
     - The model accepts the value at the evicting decision when the next
       write of the line is a full-line write.
     - random_hot (max build, seed 1), part_lower_traffic
   * - B2
     - The tracker checker refused a read hit on a way that a CLEAN walk's
       write-back still held, which the interface specification allows
       (sections 7.4 and 12).
     - checker fault, no port outcome wrong
     - The checker allows one request entry and one walk entry on a way,
       never two of either.
     - walk_clean_hit, random_walks
   * - B3
     - In a two-state simulator the synchronized reset can start low with
       no falling edge, so the register checker saw ``pready`` high at the
       first clock edge of reset.
     - checker fault
     - The checker skips the first clock edge of a reset and checks every
       later one.
     - every slice run in Verilator
   * - B4
     - A walk ended when the data of its last write-back had left on W,
       before its B, against interface section 8.3, so a write-back error
       could be logged after DONE.
     - wrong status
     - The memory port marks the outstanding writes of a walk and reports
       their B to the maintenance unit, which ends the walk at the last one.
     - walk_kinds, walk_failed_fill, random_walks
   * - B5
     - The data array's bank room was combinational from the decision
       register and fed the tracker's pick, a path of -654 ps in
       ``make synth-slc``.
     - timing
     - The room is a register, with a threshold raised from 7 to 9 queue
       entries for the op it no longer sees.
     - ``make synth-slc``, random_hot, throughput_hit
   * - B6
     - A reading of the RTL against the specification found that hits also
       wait for write-back credits and that each AXI input register takes
       one request with the tracker full, which the specification did not
       state.
     - specification gap
     - The specification states both (sections 10 and 12).
     - none, found by reading
