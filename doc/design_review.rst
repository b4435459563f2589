.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

==========================================
Congaree-HN Coherent Home Node: Review
==========================================

1 Review of the plan
====================

The plan was reviewed before design by readers who had no part in it. Each
finding below names the failing case, its severity, the fix now in the
design, and the tests that cover it. Top-level tests are named as in
``dv/tests/top.list``, and unit testbenches by their top module.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The scrubber clears the bit of a UQ owner that dropped its line, which
       reads as poison, so the next reader gets an error.
     - wrong response, then hang
     - Outside fencing, removing a UQ owner or the last presence bit writes INV.
     - tb_cghn_sf (scrub clear and update ops), table_rs_uq_miss
   * - 2
     - A snoop miss of an earlier transaction sends an update op to a way
       that was written INV and then reallocated to another line.
     - data corruption
     - A way recorded by a live transaction stays pinned until it retires.
       Update ops carry the tag, checked by assertion.
     - tb_cghn_sf (update ops with their tag, pinned ways), tb_cghn_tracker, random_mix
   * - 3
     - An Upgrade meets OW with the requester absent and gets a dataless
       Comp, losing the owner's dirty data.
     - data corruption
     - Upgrade on OW with R absent is served as ReadUnique.
     - tb_cghn_sf (every table cell, Upgrade with R absent)
   * - 4
     - A CleanShared completes while an earlier write-back of the line is
       still before its BRESP.
     - data corruption for non-coherent readers
     - Maintenance Comp waits for the BRESP of every outstanding write to
       the line.
     - tb_cghn_mem (flush after BRESP), table_cs_* and table_ci_* (memory checked at Comp), axi_backpressure
   * - 5
     - A write-back or an owner snoop of a fenced cluster leaves no poison,
       so a reader gets stale memory with a good response.
     - data corruption
     - The transaction sends an update op that poisons the line.
     - fence_dirty_lines, silent_cluster, tb_cghn_tracker (fence cases)
   * - 6
     - A fenced cluster's transaction frees its tracker index while its read
       is outstanding, and the late data fills another transaction's line.
     - data corruption
     - A fenced cluster's transaction keeps its entry until every response
       it waits for has arrived.
     - tb_cghn_tracker (fenced requester keeps its entry), silent_cluster
   * - 7
     - Clusters rejoin an empty snoop filter after a block reset with lines
       still cached.
     - data corruption
     - After reset every cluster is fenced until its ``coh_req`` is seen low.
     - reset_mid_traffic, tb_cghn_fence
   * - 8
     - A set full of poisoned entries makes misses replay forever.
     - deadlock
     - Such a miss gets error 10 and a syndrome entry.
     - case_poison_full_set, tb_cghn_sf (all-poisoned set)
   * - 9
     - Failed allocations poll through the replay queue and block
       admission.
     - performance, hang risk
     - They park and are woken by a retirement on their set or a free
       internal entry.
     - tb_cghn_tracker (parking and wake-up)
   * - 10
     - One probe per set visit leaves more than 10% stale bits.
     - target missed
     - A probe queries every holder of every valid unpinned entry of the set.
     - scrub_stale, stale_bits (make measure)
   * - 11
     - Miss latency reached six cycles with no margin.
     - target at risk
     - The decide stage loads the AR output register.
     - miss_latency (make measure), tb_cghn_mem
   * - 12
     - Four internal entries block back-invalidations and probes.
     - performance
     - One eighth of the tracker is internal, with a per-cluster quota.
     - tb_cghn_tracker (reserved entries and quota)
   * - 13
     - Admission before bank arbitration saturates the snoop filter.
     - performance
     - Bank-aware admission and four banks.
     - throughput (make measure), tb_cghn_sf (bank slot patterns)
   * - 14
     - The platform macro models OR data into old data and model the register
       file as one-port, so clears are lost in simulation.
     - simulation wrong
     - The wrappers carry the project's own models with plain overwrite.
     - tb_cghn_ram_1p, tb_cghn_ram_1r1w

2 Second review of the plan
===========================

A second reading of the plan raised the cases below. Each row gives the
case, the decision taken, and its coverage.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 26 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A woken request waits in the replay queue while its line, no longer
       pinned, is chosen as a victim, so the replay reads stale memory.
     - data corruption
     - A retiring entry hands its pinned way to its successor on the line. A
       replay that meets a claim in the pipe retries behind the claimer.
     - case_replay_victim
   * - R2
     - Fencing a reader of an OW line writes INV, and the owner's O copy is
       no longer tracked.
     - data corruption
     - A fenced requester's transaction removes only that requester.
     - case_fence_shared_clean, case_fence_shared_dirty
   * - R3
     - An Upgrade by a sharer of OW invalidates the owner's dirty copy, then
       the requester is fenced before CompAck.
     - data loss
     - The owner gets SnpUnique and its data is held in the buffer, then
       written to memory if the requester is fenced.
     - case_upgrade_sharer_fenced
   * - R4
     - A back-invalidation whose dirty owner times out leaves no poison,
       because the way already holds the new line.
     - data corruption
     - An owned victim stays in its way until its owner answers, and is
       poisoned in place on a timeout.
     - case_binv_owner_timeout
   * - R5
     - Clearing the last sharer of a poisoned line writes INV and erases the
       poison.
     - data corruption
     - Poisoned entries are exempt from the last-bit rule.
     - case_poison_last_sharer
   * - R6
     - Poisoned entries fill a set and give healthy clusters errors on lines
       the fenced cluster never held.
     - loss of service
     - No fix yet. Listed as a known issue.
     - case_poison_full_set shows the loss of service
