.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

==========================================
Congaree-HN Coherent Home Node: Review
==========================================

1 Review of the plan
====================

The plan was reviewed independently before design. Each finding below names
the failing case, its severity, the fix now in the design, and the tests that
cover it. Top-level tests are named as in ``dv/tests/top.list``, and unit
testbenches by their top module.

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
written, each was read against the existing RTL from the side of another
unit, and concrete cases were worked through it (requests admitted or replayed in
the cycle of a retirement, a successor linked to a retiring tail, a pinned
way handed over while a lookup of its set is in the pipe, credits returned
while snoops wait, a full table, a fence or MakeInvalid in the middle of a
move, reset in the middle). The rows below list the faults shown, including
those found in the existing design while the change was prepared, and the
cases that were worked and held.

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

4 Review of the release changes
===============================

The release adds an admission register between the cluster request FIFOs and
the tracker, a DAT output stage that holds a beat for a missing credit, and
fixes found by the seed sweep and by the rule tests. Rows R1 to R7 were
worked against the admission register as it was written. A second, separate
reading of its RTL worked rows R14 to R19 and found the two leave faults.
Rows R20 to R26 were worked by reading the leave walk against each live
transaction kind of another cluster, with a directed test for each. Rows R30
and R31 were found by reading the leave against the points on which the
specification had been silent. The other rows are faults that a test showed,
each with the test that failed before its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 26 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A request admitted from the admission register in the pick or retire
       cycle of the tail of its line. The hazard CAM runs in the admit cycle
       against the entries of that cycle, so the register opens no window.
     - none
     - None needed.
     - tb_cghn_tracker (case_retire_line, case_retire_retry,
       case_retire_handover)
   * - R2
     - A request admitted in the retire cycle of a retirement on its set, or
       of the scrub lock it parks behind.
     - none
     - None needed. The scrub case now starts its request in the scrub-end
       cycle so that it still reaches the same admit cycles.
     - tb_cghn_tracker (case_retire_set, case_retire_scrub),
       case_hang_admit_wake
   * - R3
     - Two clusters' heads on one line in one cycle. The second is chosen in
       the admit cycle of the first, enters one cycle later and links behind
       it.
     - none
     - None needed.
     - tb_cghn_tracker (case_stage_same_line)
   * - R4
     - A duplicate ID sent in the cycle after a request that the tracker took
       straight from the flit register.
     - none
     - The ID is marked in use in the check cycle, so the duplicate gets the
       duplicate-ID error.
     - tb_cghn_ingress (duplicate ID behind a taken request),
       dup_id_full_load
   * - R5
     - The requester loses coh_ack while its request waits in the admission
       register. The request would be admitted after its cluster left
       coherency, and a leave could end while it waited.
     - wrong response
     - The request is dropped in the first cycle its cluster is inactive,
       and it counts as busy for a leave while it waits.
     - tb_cghn_tracker (case_stage_fence), cghn_tracker_chk
   * - R6
     - Block reset while a request waits in the admission register.
     - none
     - The register is reset with the entries.
     - tb_cghn_tracker (case_stage_reset)
   * - R7
     - Replays taken into the same register as new requests. A replay waits
       behind a new request that waits for a free entry, while every entry
       waits for the replay.
     - hang (rejected design)
     - Replays keep their own queue beside the register.
     - tb_cghn_tracker (case_capacity, case_chain)
   * - R8
     - A ReadShared of a UQ line whose owner dropped it silently is granted
       UC. If the new owner is fenced before its owner update reaches the
       decide stage, normalization writes INV, and a later read is served
       from stale memory without error 8.
     - data corruption
     - An update whose result is owned by a fenced cluster that it does not
       clear skips normalization, so the entry stays poisoned.
     - case_fence_owner_update, fault_fatal (min, seed 2)
   * - R9
     - A UQ or OW victim is chosen while its owner is not yet fenced, and
       the back-invalidation is spawned in the fence cycle. The fenced owner
       was masked out of the targets, so the victim was written INV instead
       of poisoned.
     - data corruption
     - The back-invalidation keeps every holder that the decide stage saw.
       A holder fenced since completes at once as timed out, which poisons
       the victim.
     - case_fence_victim_owner, fault_mix (default, seed 5)
   * - R10
     - Write-back data marked clean from the owner of an OW line was dropped
       after the lookup had written SC, so memory stayed stale.
     - data corruption
     - The data is written to memory as if dirty (rule 17 of section 8.3 of
       the interface specification).
     - owner_clean_wb, rule_owner_clean_data
   * - R11
     - A leave ended while a snoop to the leaving cluster, decided before
       the leave walk passed its set, was still unanswered. The snoop timed
       out and poisoned a line that the cluster had dropped clean.
     - wrong response
     - A cluster stays busy while a tracker entry waits for its snoop
       answer, so the leave waits for the answer.
     - leave_snoop_pending
   * - R12
     - Memory error entries named cluster 0 whatever the requester.
     - wrong log entry
     - The tracker entry logs a read error with its requester, and a write
       error names the cluster whose data was written.
     - memory_error_cluster, rule_memory_error_cluster
   * - R13
     - DAT beats reached at most two clusters a cycle, because a data queue
       read a beat only while it held a credit.
     - performance
     - A beat is read without a credit and held in the DAT output register
       until the credit comes. A held beat is discarded at a fence.
     - dat_credit_release, dat_held_fence
   * - R14
     - A cluster leaves with a WriteBack still queued in its request FIFO
       while the tracker is full. The walk ends and coh_ack falls with the
       WriteBack unanswered, and the FIFO then drops it with its dirty data.
     - data corruption
     - The leave walk starts only once every request of the cluster, in the
       ingress, the admission register or the tracker, has ended.
     - leave_queued_write_back, tb_cghn_fence, cghn_fence_chk
   * - R15
     - A cluster leaves with a WriteBack waiting in the admission register.
       The walk clears the cluster as owner first, so the WriteBack is
       decided as for INV and its dirty data is dropped as a non-owner's.
     - data corruption
     - As R14, and section 10 of the interface specification states the
       order.
     - leave_register_write_back
   * - R16
     - A request in the admission register and a replay of its line in the
       same or the next cycle.
     - none
     - None needed. A new request is not admitted while a replay is queued,
       and either order links the later one behind the earlier.
     - cghn_tracker_chk, tb_cghn_tracker (case_retire_line, case_chain)
   * - R17
     - A request waits in the register with the tracker full while the tail
       of its line retires.
     - none
     - None needed. It is admitted two cycles after the retirement and
       looks the line up after the tail's update.
     - tb_cghn_tracker (case_retire_line)
   * - R18
     - The check-cycle bypass against a FIFO that has just become non-empty,
       and a request and a WriteBack of one line from one cluster.
     - none
     - None needed. A request offered with a non-empty FIFO is pushed
       behind it, so the order per cluster holds.
     - formal cghn_ingress, tb_cghn_ingress (test_random)
   * - R19
     - A scrub probe or MakeInvalid of the line, a fence with a quick
       rejoin, or the REQ credit, while a request waits in the register.
     - none
     - None needed. The credit returns once at the take into the register,
       and a dropped request returns none.
     - tb_cghn_tracker (case_stage_fence), scrub tests, fence tests
   * - R20
     - A leaving cluster answers a ReadUnique, Upgrade, CleanShared,
       CleanInvalid or back-invalidation snoop with data, and the data beats
       reach the home after the answer.
     - hang, data loss
     - A tracker entry that waits for snoop data keeps its data source busy,
       so the leave waits for the data. The leave had ended on the answer and
       the beats were discarded at the fall of coh_ack.
     - leave_snoop_data
   * - R21
     - A scrub query reaches a cluster after it lowered coh_req and is
       answered after the leave walk ends.
     - wrong response
     - The snoop engine reports every cluster still pending in any entry, and
       the leave waits while it is.
     - leave_query_pending
   * - R22
     - ReadUnique or Upgrade of a line whose entry holds a stale bit of the
       leaver, with the walk between the lookup and the retirement.
     - none
     - None needed. The lookup writes UQ of the requester, which holds no bit
       of the leaver.
     - leave_walk_read_unique, leave_walk_upgrade, leave_race_*
   * - R23
     - WriteBackFull of the owner of an OW line with the leaver as a sharer,
       the walk before the data, with the data dirty, clean or invalid.
     - none
     - None needed. The pinned way keeps its tag, and the poison of rule 16
       keeps the sharers that remain.
     - leave_walk_write_back
   * - R24
     - CleanShared of a stale UQ line of the leaver, and CleanInvalid or
       MakeInvalid of a line it holds.
     - none
     - None needed. The walk writes INV under the pinned way and the update
       changes nothing.
     - leave_walk_clean_shared, leave_walk_clean_invalid,
       leave_walk_make_invalid
   * - R25
     - Back-invalidation of a UQ or OW victim of the leaver in flight.
     - none
     - None needed. The walk empties the way early and the back-invalidation
       writes INV.
     - leave_walk_victim
   * - R26
     - Scrub move of a poisoned way with the leaver as a sharer.
     - none
     - None needed. Either order leaves the line in the table and the
       leaver's bit gone.
     - leave_walk_scrub_move
   * - R27
     - A cluster keeps its SNP credits back with more lookups on its own
       back-invalidations than its share of internal entries.
     - performance
     - A lookup parked on its holders' share is woken only by its set or by
       an internal entry that counted against them. Every internal retirement
       had woken it, and its replays went ahead of new requests of every
       cluster.
     - snoop_withhold_traffic, tb_cghn_tracker (case_park_share)
   * - R28
     - Two clusters fenced in the same cycle.
     - wrong count
     - The fence unit reports how many clusters it fenced in the cycle, and
       CNT_FENCES adds that number.
     - fence_two_at_once, fault_fatal default seed 9, tb_cghn_regs
   * - R29
     - A cluster that keeps its RSP credits back inside the timeout sends
       more refused requests than its error queue holds.
     - lost response, hang of those IDs
     - Each cluster's REQ channel has an input buffer ahead of the
       transaction ID check, held while the error queue is full. Only a
       refusal sent without a credit can be dropped, and a fence clears the
       buffer and the queue.
     - case_spec_error_queue, tb_cghn_ingress, formal cghn_ingress
   * - R30
     - A cluster lowers ``coh_req`` while error responses of its refused
       requests wait for RSP credits in the ingress or response queues.
     - lost response
     - The leave ends only once both error queues of the cluster are empty.
       A cluster that holds its credits past the timeout is fenced, and the
       fence drops the queued responses.
     - leave_error_queue, leave_error_queue_fence, tb_cghn_fence, formal
       cghn_fence
   * - R31
     - A cluster lowers ``coh_req`` with a ReadUnique outstanding, and the
       dirty data of the previous owner reaches it with a UD grant, which it
       can no longer write back. The leave walk cleared the line.
     - data loss
     - A Comp or CompData UD sent to a cluster whose ``coh_req`` has fallen
       fences the cluster (bit 11 of word 0 of the fence entry), and the
       fence poisons the line as for any unique grant.
     - tb_cghn_fence, formal cghn_fence
