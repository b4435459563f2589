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
     - Fixed by the lost-line table (C11 below).
     - case_poison_full_set, lost_table_full, lost_readout

3 Review of the closure changes
===============================

Four changes made for timing closure and fault containment altered the
architecture: the tracker's two-cycle retirement, the snoop filter's
decision register and victim order, snoops issued per target with a
free-running scrub interval, and the lost-line table. Before their RTL was
written, each was read against the existing RTL by a designer of another
unit, who worked concrete cases through it (requests admitted or replayed in
the cycle of a retirement, a successor linked to a retiring tail, a pinned
way handed over while a lookup of its set is in the pipe, credits returned
while snoops wait, a full table, a fence or MakeInvalid in the middle of a
move, reset in the middle). The rows below list the faults shown, including
those that the designers found in the existing design while preparing the
change, and the cases that were worked and held.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 26 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A lookup admitted or replayed in the cycle of a retirement on its set
       still counts the retiring entry's way as pinned but does not note the
       retirement. With every other way of the set poisoned it parks and
       nothing wakes it (existing design).
     - hang
     - A retirement in the admission cycle of a lookup counts as its wake-up.
     - tb_cghn_tracker (case_retire_set), case_hang_admit_wake
   * - C2
     - A request parked behind a scrub lock in the cycle in which that scrub
       entry retires waits for an unrelated retirement (existing design).
     - stall
     - The admitted entry goes straight to the replay queue when its
       admission cycle holds an internal retirement or one on its set.
     - tb_cghn_tracker (case_retire_scrub)
   * - C3
     - A request admitted or replayed in the pick or retire cycle of the tail
       of its line, or a retry resolved in the retire cycle of its claiming
       back-invalidation, could link behind an entry freed in that cycle.
     - none shown
     - In the retire cycle admission and retry compare with the registered
       pick, write no link and wake the entry with the retiring way.
     - tb_cghn_tracker (case_retire_line, case_retire_retry)
   * - C4
     - A pinned way handed from a retiring entry to its successor while a
       lookup of the same set is in the pipe, and reset between the pick and
       the retire cycle.
     - none shown
     - The retiring entry pins the way through the retire cycle and the
       successor from the next. The registered pick is reset with the
       entries.
     - tb_cghn_tracker (case_retire_handover, case_retire_reset)
   * - C5
     - Two ops with spawns decide in consecutive cycles. The tracker still
       offers the first spawn's internal entry to the second, so both
       transactions take one entry.
     - data corruption
     - No spawn while a spawn sits in the decision register. The lookup
       parks, or the probe is deferred, as with no free entry.
     - tb_cghn_sf, assertion in cghn_sf_chk
   * - C6
     - The tracker shows a decision from the second cycle after the decide
       cycle. An op of the same set issued in the first cycle would see
       neither the new pin nor the claim.
     - none shown
     - None needed, because the older op writes its bank in that cycle and
       no op of its set can be issued then.
     - tb_cghn_sf (pins shown two cycles late, taken ways checked)
   * - C7
     - Without saturating age bits every way of a busy set becomes touched
       between probes, and a miss would take UQ or OW ways and wait for
       their back-invalidation while SC ways are present.
     - performance
     - Touched SC ways form a group of their own ahead of any other way.
     - tb_cghn_sf (victim order)
   * - C8
     - With per-target issue and the snoop age running from the take, a
       cluster that answers every snoop and returns every credit within 100
       cycles but is sent 56 snoops at once sees its last snoop sent about
       1,400 cycles after the take and is fenced.
     - false fence
     - The credit wait is timed per port and restarts whenever a credit
       comes. The answer wait starts once the snoop has left to every
       target.
     - tb_cghn_snoop (slow cluster with a backlog of 56)
   * - C9
     - A cluster answers a snoop ID before the home has sent that snoop to
       it. The entry completed and freed its index while the snoop was still
       queued, and the flit was sent later under a reused index.
     - misdirected snoop
     - An answer is accepted only once the snoop has left to that target.
       Otherwise it is refused and logged.
     - tb_cghn_snoop (early answer), cghn_snoop_chk
   * - C10
     - A deferred probe that stays due could be issued again within five
       cycles, and a set whose probe keeps being deferred would take op slots
       ahead of new requests.
     - performance
     - After a deferral no probe is issued until the next interval ends.
     - tb_cghn_snoop (probe rate)
   * - C11
     - Poisoned entries fill a set, so a healthy miss gets error 10 for a
       line the fenced cluster never held, and software cannot find the
       poisoned lines.
     - loss of service
     - A poisoned way that no transaction uses moves into the lost-line
       table when no other victim exists, and scrub probes move poison while
       a quarter of the table is free. LOST_* registers read and clear it.
     - tb_cghn_sf, tb_cghn_sf_lost, case_poison_full_set, lost_readout
   * - C12
     - A lookup one op behind a move compared the table before the entry was
       written and would be served as a miss.
     - data corruption
     - The move claims the line like a back-invalidation victim, so the
       lookup is retried and then hits the table.
     - tb_cghn_sf (claims), cghn_sf_lost_chk
   * - C13
     - LOST_CLEAR by line after a MakeInvalid, a new fill and a new fence
       lost the same line again removed the second record, and a later read
       got old memory data with no error.
     - data corruption
     - An entry can be cleared only after LOST_SELECT has shown it, and a new
       fill hides it again.
     - tb_cghn_sf_lost (re-loss case)
   * - C14
     - A full table and a set of poisoned ways with nothing pinned.
     - none
     - The miss gets error 10 naming the set, and no poison is dropped.
     - tb_cghn_sf (full table), lost_table_full
