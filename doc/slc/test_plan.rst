.. ============================================================================
.. test_plan.rst : slice testbench, checks and tests
.. ============================================================================

=========================================
Congaree-HN System Cache Slice: Test Plan
=========================================

1 Testbench
===========

The top-level testbench ``tb_cghn_slc_top`` places ``cghn_slc_top`` between
an AXI4 master model on the upstream port and an AXI4 memory model on the
memory port, with an APB requester on the register port and a checker on
every port. Expected values come from the interface specification through a
transaction-level reference model, never from the design. The file list is
``dv/slc/tb/tb_cghn_slc_top.f``, which takes the RTL, the macro models and
the bound checkers from ``rtl/slc/cghn_slc_sim.f``. The tests are listed in
``dv/slc/tests/top.list``.

The parts of the testbench are listed below.

===============================  ==========================================================
Part                             Function
===============================  ==========================================================
``cghn_slc_axi_master``          upstream AXI4 master with request queues, gaps and ready
                                 knobs
``cghn_slc_axi_mem``             memory with random latency, backpressure on every
                                 channel, out-of-order completion and injected errors
``cghn_slc_apb_driver``          APB requester with read and write tasks
``cghn_slc_ref_model``           value history of every line, a tag model of the slice,
                                 and the expected responses and memory traffic
``cghn_slc_tb_checker``          per-cycle port checks and reset checks
``cghn_slc_tb_pkg``              register offsets, address and data helpers
``cghn_slc_tests_steps.svh``     common steps: reset, registers, walks, requests, waits
``cghn_slc_tests.svh``           directed tests, selected by ``+test``
``cghn_slc_tests_random.svh``    random traffic tests
``cghn_slc_tests_walks.svh``     partition, walk, log and throughput tests
``cghn_slc_tests_corner.svh``    reserved partition words, the lost count held at its
                                 limit, fills against a busy data array
``cghn_slc_tests_table.svh``     request table rows: hit re-reference values, sets kept
                                 by misses that do not allocate, B after the memory B,
                                 victims of failed write-backs and fills
``cghn_slc_tests_probe.svh``     requests held against one resource, line or ID for long
                                 (section 4.5)
===============================  ==========================================================

A test is chosen with ``+test=NAME`` and seeded with ``+seed=N``, so one seed
gives one run. The clock has a 10 ns period, and reset is asserted before the
first clock edge so that the reset synchronizer starts from a known state.
A failed check prints its message as an error and is counted. At its end a
test waits until every request is answered and the memory port has been idle
for 64 cycles, then prints a ``STATS`` line and ``TEST PASSED`` when no check
failed, or ``TEST FAILED`` with the count and the first message. A watchdog
ends a run that passes ``+watchdog=CYCLES`` cycles (200,000 by default) with
``TEST FAILED``. The plusargs ``+up_trace`` and ``+mem_trace`` print every
upstream and memory transfer.

1.1 AXI master model
--------------------

The tests build each request in the reference model and queue it in the
master, which keeps one queue for AR, one for AW and one for W. Each channel
offers the head of its queue unless a gap is drawn for that cycle, and the
master hands every handshake to the reference model in the cycle it
happens. An AR and an AW taken in one cycle are recorded AR first. W beats
follow AW order and, unless ``w_early`` is set, wait until their AW is
accepted. Lock and QoS are driven with random values, which the slice
ignores. The knobs are listed below.

===============  ================================================================
Knob             Effect
===============  ================================================================
``ar_gap_pct``   chance in percent that AR offers nothing in a cycle
``aw_gap_pct``   the same for AW
``w_gap_pct``    the same for W
``r_ready_pct``  chance that ``RREADY`` is high in a cycle (100 by default)
``b_ready_pct``  chance that ``BREADY`` is high in a cycle (100 by default)
``w_early``      W beats may be offered before their AW is accepted
===============  ================================================================

1.2 Memory model
----------------

The memory model holds a sparse copy of memory in the reference model. A line
never written reads as a pattern made from its address. Read data is taken
when the read address is accepted, and a write updates the content when both
of its beats are in, unless it is answered with an error. Latency is drawn
per burst between two limits. R beats of one ID come in order, and beats of
different IDs may interleave. B responses come in any order across IDs. A
reset drops every transfer in flight and keeps the content. The knobs are
listed below.

=========================================  ===================================================
Knob                                       Effect
=========================================  ===================================================
``latency_min``, ``latency_max``           least and most cycles from AR to the first R beat
                                           (2 and 20)
``b_latency_min``, ``b_latency_max``       least and most cycles from the last W beat to B
                                           (2 and 20)
``ar_ready_pct``, ``aw_ready_pct``,        chance that each ready or valid is high in a cycle
``w_ready_pct``, ``r_valid_pct``,          (100 by default)
``b_valid_pct``
``w_ready_period``                         ``WREADY`` high once every N cycles instead
``rresp_error_pct``, ``bresp_error_pct``   chance of SLVERR or DECERR on a read beat or a B
``interleave``                             R beats of different IDs may interleave
=========================================  ===================================================

A test can also plan errors for a line. ``plan_read_error`` makes the next
memory reads of the line fail, and ``write_error_line`` makes every write of
the line fail. An errored R beat carries random data.

1.3 APB driver
--------------

The APB driver runs one access at a time, with a setup phase and an access
phase that lasts until ``PREADY``. It fails the run when ``PREADY`` stays low
for 1,000 cycles, when read data is unknown, or when ``PSLVERR`` is unknown.

1.4 Reference model
-------------------

The reference model keeps every request in acceptance order, per ID and per
line. The value of a line is a base (the memory content after a reset, or
the address pattern) followed by the writes and the losses of the line in
acceptance order. A request sees the base and every write accepted before it.
A lost value (a failed write-back, a dirty line dropped by an INVAL walk, or
a write accepted while an INVAL walk runs) makes the line's bytes unknown
until they are written again, and reads of the line that are still open are
no longer compared.

In exact mode the model also keeps a tag model of the slice: the valid,
dirty, tag, partition and re-reference value of every way, and the partition
table, occupancies and hit and miss counts. Each request is decided at its
acceptance, in acceptance order, with the victim choice of the
specification. Tests use exact mode where the decisions follow acceptance
order, which holds when each request waits for the previous one to retire
(20 cycles after its last response) and no lock is held. Section 2.1 lists
what exact mode adds.

1.5 Checker
-----------

The checker ``cghn_slc_tb_checker`` watches every port in every cycle. Its
checks are part of section 2.

2 Checks
========

The checks below run in every test. Each failure names the request, the line
and the values seen.

============================================================================  =============
Check                                                                         Section
============================================================================  =============
Valid, ready and interrupt outputs known after reset, payloads known while
valid, and the strobed bytes of a memory W beat known                         4, 11
Every valid output low in reset (from the second edge), ``PREADY`` low        11
No upstream ready in the first SETS cycles after reset release                11
Upstream R and B and memory AR, AW and W held with their payload until ready  4.1, 4.2
R beat and B only for an ID with a request waiting, oldest first, and no R
beat of another ID inside a burst                                             5.4
``RRESP`` and ``BRESP`` as the form, a memory error or a failed write gives,
and data zero with an error                                                   5.2, 6.3
Read data equal to the line's value at acceptance, on the known bytes         6.3, 12
``RLAST`` on the last beat, B only after every W beat                         5.1, 5.3
Memory AR and AW of one line of this slice, two beats of 32 bytes, INCR,
``WLAST`` on the second beat                                                  10
Memory read IDs below ``TRK_DEPTH`` and write IDs below ``OWT_DEPTH``, none
reused while outstanding                                                      10
No memory read of a line while a write of it has no B or another read of it
is outstanding, and no memory write while any transfer of it is outstanding   10
A memory read only for the oldest open request of its line, a read, at most
one read a request                                                            6.2
A strobed memory write only for the oldest open request, a write, with
exactly its bytes, at most one write a request                                6.2
Every other memory write is a write-back, checked as in section 2.1           6.2, 8.2
============================================================================  =============

2.1 Exact and legality checks
-----------------------------

Outside exact mode the model checks legality only. Read data must equal the
value of the line that the request sees at acceptance, on the bytes that are
known. A write-back must hold every write of its line that has ended and may
hold later ones, so its data must equal the value after some prefix of the
line's history that contains every ended write. After a walk under traffic
(``wb_any_prefix``) any prefix is allowed, because a walk may copy a line out
before a write that hit it. A victim may also lack an ended full-line write
that missed because the line had already been evicted, since that write
allocated a new copy. Whether a request hits, allocates or goes to memory is
not checked, because the tag decisions may follow another order than
acceptance when requests meet.

In exact mode the checks below are added.

=====================================  ======================================================
Item                                   Checked exactly
=====================================  ======================================================
hit or miss                            a predicted hit reads and writes no memory, a read
                                       miss reads memory once, a partial write miss writes
                                       memory once, a full-line write miss writes memory
                                       only when it cannot allocate
victim choice                          a dirty victim is written back, a clean one is not,
                                       and each write-back carries the line's whole value at
                                       its decision, in order per line
walk write-backs                       a walk of an idle slice (``walk()`` in the model)
                                       writes back every dirty line in scope
missing write-backs                    every predicted write-back has come when the test ends
partition counters                     ``PART_OCC``, ``PART_HITS`` and ``PART_MISSES`` equal
                                       the model where the test reads them
failed fills                           the tag model leaves the way of a read whose memory
                                       read is planned to fail invalid
=====================================  ======================================================

2.2 Bound checkers
------------------

Each unit carries a checker module from ``rtl/slc/assert``, bound into it.
Every checker runs in every top-level run, and the tag and tracker checkers
also run in their unit testbenches. Each failure prints the unit and the
rule. The checkers are listed below.

===============================  ==================================================================
Checker                          Holds
===============================  ==================================================================
``cghn_slc_ing_chk``             upstream handshakes stable, nothing taken before the init walk,
                                 admission in acceptance order with the right fields and check
                                 result, refusal log entries, W beats of admitted writes only and
                                 in order, write done after the last beat
``cghn_slc_tracker_chk``         admission only by handshake, one request op and at most one
                                 invalidate an entry, no op for a line waiter, line and ID waiters
                                 behind live older entries, no way locked twice by requests or by
                                 walks, no victim or walk write-back of a locked way, fill, response
                                 and retirement rules, walk entry credits
``cghn_slc_tag_chk``             one op a cycle into a free bank with its credits, no request op
                                 that takes credits ahead of a waiting walk op, alternation, credit
                                 bounds, allocations inside the way mask and limit and never into a
                                 locked way, no line in two ways, result one cycle after decide,
                                 occupancy bounds
``cghn_slc_data_chk``            at most two data ops a result, no queue overflow or empty pop,
                                 one read and one write a cycle, no read and write of one bank in a
                                 cycle, array writes in bank order and after the victim reads of
                                 their way, stalled fill held
``cghn_slc_lbuf_chk``            one writer of an entry's line a cycle, no merge into a write-back
                                 slot, indices known
``cghn_slc_mem_chk``             table and queue bounds, stable AXI requests, line bursts of this
                                 slice, no AR or AW while an older write of the line has no B, one
                                 AW a table entry, write-back AW after its slot is filled, W after
                                 AW with ``WLAST`` on beat 1, known R and B IDs, frees after their
                                 response
``cghn_slc_rsp_chk``             R and B stable, only from entries shown ready, bursts not
                                 interleaved, beat halves and ``RLAST``, zero data with an error,
                                 an idle port picks a ready entry at once and sends it in the
                                 next cycle
``cghn_slc_maint_chk``           init ops once each in set order, init done once every set is
                                 cleared, walk visits in order one at a time, done only after
                                 every set and the B of every walk write-back, no walk B without a
                                 write-back
``cghn_slc_regs_chk``            no wait state, ``PSLVERR`` only and exactly for a refused
                                 maintenance command, one-cycle command, log count within depth
``cghn_slc_mem_formal_sva``      AR on the line of its read, every R beat into the line buffer and
                                 the read's completion with its response, no idle AW register while
                                 a write may go, AW within 17 free cycles, W beats from their
                                 sources in AW order, every B to the tracker, the maintenance unit
                                 or the log
``cghn_slc_tracker_formal_sva``  R and B of one ID and direction in admission order, retirement
                                 within TRK_DEPTH - 1 cycles and of live entries only, lock CAM
                                 equal to the locks in force
===============================  ==================================================================

The last two checkers hold the properties of the proofs in section 6 and are
bound by ``rtl/slc/assert/cghn_slc_formal_bind.sv``. They run in the
top-level tests only, not in the unit testbenches. With them bound,
``make test-top`` ran the default and min lines of ``top.list`` and
``smoke_write_read`` at the max build in both simulators at commit f20292d,
and all 170 runs passed. The mid lines and the other max lines of
``top.list`` have not been run with them.

The memory port's checker ``cghn_slc_mem_chk``, the twin
``cghn_slc_mem_formal_sva`` and the proof's property module
``cghn_slc_mem_props`` keep one copy of their shadow state of the port, in
three files of ``rtl/slc/assert`` that each module includes in its body. The
files and the modules that include them are listed below.

=================================  ==========================================  ==============================
File                               Holds                                       Included by
=================================  ==========================================  ==============================
``cghn_slc_mem_shadow_owt.svh``    handshakes, decoded results and the         all three
                                   outstanding-write table
``cghn_slc_mem_shadow_read.svh``   reads per tracker entry and the older       ``cghn_slc_mem_chk``,
                                   writes each waits for                       ``cghn_slc_mem_props``
``cghn_slc_mem_shadow_order.svh``  read lines and errors, walk flags, AW       ``cghn_slc_mem_formal_sva``,
                                   order, the W register, the last R and B     ``cghn_slc_mem_props``
=================================  ==========================================  ==============================

The tracker's checker ``cghn_slc_tracker_chk``, its twin
``cghn_slc_tracker_formal_sva`` and the proof's property module
``cghn_slc_tracker_props`` share their views of the tracker in the same way.
The twin and the property module differ only in the form of their
properties, and the property module adds the environment and its own record
of ops in flight. The files are listed below.

=====================================  ==================================  ==================================
File                                   Holds                               Included by
=====================================  ==================================  ==================================
``cghn_slc_tracker_shadow_order.svh``  handshakes, decoded results, and    ``cghn_slc_tracker_formal_sva``,
                                       the direction, ID, set and older    ``cghn_slc_tracker_props``
                                       requests of each admitted entry
``cghn_slc_tracker_shadow_lock.svh``   live entries, their locks and       ``cghn_slc_tracker_formal_sva``,
                                       ways, walk write-backs, the         ``cghn_slc_tracker_props``
                                       expected lock CAM ways and the
                                       retirement waits
``cghn_slc_tracker_line_view.svh``     two served entries on one line      ``cghn_slc_tracker_chk``,
                                       past their line wait                ``cghn_slc_tracker_props``
=====================================  ==================================  ==================================

With the tracker's views in these files, ``make test-top`` ran the default
and min lines of ``top.list`` and ``smoke_write_read`` at the max build in
both simulators at commit 09da4dc, and all 228 runs passed.

3 Unit testbenches
==================

Three units have their own testbench in ``dv/slc/unit``. Each runs under
``make test`` with seed 1 in both simulators, with its unit's bound checker,
and passes when it prints ``PASS``. Each also fails when a case that it
counts was never reached.

``tb_cghn_slc_tag`` drives the tag pipeline with models of the tracker, the
memory port, the data array and the maintenance unit. After the init walk it
runs 30,000 cycles of random tracker ops over six sets (0 to 4 and the last)
and 2 x WAYS + 2 tags, with walk steps now and then, a random partition table
and random locks, then drains for 300 cycles. It compares in every cycle the
bank free flags, the ready of each op source (including the hold of request
ops behind a walk op that waits for credits), the lock request of s1, every
result and written set against a set model, the partition counters and the
credit counts. After the drain every credit must be back. It must reach hits,
allocations at the limit, victim and walk write-backs, failed fills,
bypasses, visits that meet a lock and request ops held behind a walk op.

``tb_cghn_slc_tracker`` drives the tracker with models of the ingress, the
tag pipeline, the data array, the memory port and the response return. It
admits 3,000 random requests over four IDs, in phases of 250 that each draw
their own load, pool of sets and pool of tags, with walk write-backs and walk
holds on one set of the pool. It checks the tag ops (free bank, line,
kind, partition, line order, no op of a held request, one op a request and
one invalidate after a failed fill), the log entries, retirement, the
responses against ID order, and the lock CAM against its model. It must
reach fills, failed fills, walk write-backs, walk holds and at least 100
lock checks.

``tb_cghn_slc_maint`` joins the maintenance unit and the register block,
with models of the tag pipeline and the memory port's write responses. It
runs between 8 and 48 walks of random kinds and reads ``MAINT_STATUS``,
``IRQ_STATUS`` and ``STATUS``, or writes ``MAINT_CMD``, at moving distances
from each walk's end, until each of these accesses has fallen in the first
cycle after the end. Every read is compared with a model in which ``BUSY``
clears in the cycle in which ``DONE`` and ``IRQ_STATUS.WALK_DONE`` are set.

4 Tests
=======

``make test`` runs every line of ``dv/slc/tests/top.list`` in both
simulators, the two-state one and the four-state one, beside the unit
testbenches. A line names the test, the seed and the build, and a missing
build is the default one. Most tests end with a CLEAN walk of the whole
slice and compare memory with the model. A run that has already failed
skips the final wait for a quiet memory port and ends at once. The tests are listed below with
their runs, each named by build with its seeds where they are not just seed
1, and with the section of the interface specification that each covers.

=================================  =================  ====================================================  ============
Test                               Runs               Checks                                                Section
=================================  =================  ====================================================  ============
``smoke_read_miss``                default            a read miss of two beats and one of one beat on the   6.2
                                   min                slice as reset, no allocation
``smoke_read_hit``                 default            a read miss that allocates, then a hit of its line    6.2
``smoke_write_read``               default            a full-line write and a partial write, each read      6.2, 6.3
                                   min                back
                                   mid
                                   max
``registers``                      default            reset values, parameters, read-back of every          8.1, 9.2, 14
                                   min                partition entry, unlisted offsets, commands refused
                                   mid                during the init walk, during a walk and for a
                                   max                partition out of range, ``WALK_BUSY``, ``WALK_DONE``
                                                      and the interrupt, counter clears
``table_read_hit``                 default            read hits in every accepted form, from another        5.1, 6.2
                                   min                partition and without the allocate hint
                                   mid
                                   max
``table_write_full_hit``           default            full-line write hits, INCR and WRAP, without the      6.2
                                   min                allocate hint
                                   mid
                                   max
``table_write_part_hit``           default            partial write hits of one beat and of two beats with  5.3, 6.2
                                   min                strobe holes, merged bytes read back
                                   mid
                                   max
``table_write_part_miss``          default            partial write misses, an empty beat among them,       6.2
                                   min                written to memory with their strobes and not
                                   mid                allocated
                                   max
``table_read_miss_alloc``          default            allocating read misses of two partitions, the read    6.1, 7.2
                                   min                hint alone, and a partition of one way
                                   mid
                                   max
``table_read_miss_noalloc``        default            each reason not to allocate a read (slice off,        6.1
                                   min                partition off, no read allocation, no hint,
                                   mid                partition out of range, no ways, limit 0), for a
                                   max                first and a repeated read
``table_write_full_miss_alloc``    default            full-line write misses that allocate without a        6.1, 6.2
                                   min                memory write, INCR and WRAP
                                   mid
                                   max
``table_write_full_miss_noalloc``  default            the same reasons for full-line writes, each written   6.1
                                   min                to memory
                                   mid
                                   max
``table_victim_wb``                default            dirty victims written back with their value, clean    6.2, 7.2
                                   min                victims dropped
                                   mid
                                   max
``table_hit_rereference``          default            a set of dirty lines at value 2 whose first way is    6.1, 6.2,
                                   min                hit by a read, a full-line write, a partial write, a  7.2, 7.3
                                   mid                disabled partition with the slice off and an
                                   max                out-of-range partition (not at the max build), then
                                                      WAYS allocations: way 1 is the victim of the first
                                                      and the last, so the hit and allocated values are 0
                                                      and 2, the hit line still hits, occupancy and
                                                      counts of both partitions
``table_miss_keeps_set``           default            a full set of dirty lines meets every kind of miss    6.1, 6.2,
                                   min                that does not allocate (no hint on a read and on a    7.2
                                   mid                write, a partial write, partition off, no write
                                   max                allocation, no ways, limit 0, slice off, out of
                                                      range): the next allocation still takes way 1, and
                                                      every other line still hits
``table_write_miss_mem_b``         default            full-line writes that may not allocate and partial    6.2, 9.1
                                   min                write misses, with memory B 60 to 80 cycles after
                                   mid                the data, first OKAY and then an error: upstream B
                                   max                only after the memory B of its line, SLVERR and a
                                                      WRITE log entry for the error
``table_victim_errors``            default            a dirty victim whose write-back fails (a WRITEBACK    6.2, 6.3,
                                   min                entry with ID and user zero, its request OKAY), and   6.4, 9.1
                                   mid                a failed allocating read over a dirty victim (victim
                                   max                written back, way invalid again, occupancy back, the
                                                      next allocation of the set in that way)
``same_line_write_read``           default            a read offered once a write of its line is accepted,  5.4, 12
                                                      over hits, misses, one-beat writes and one ID,
                                                      memory latency 30 to 60
``same_line_read_write``           default            a write offered once a read of its line is accepted   5.4, 12
``same_line_write_write``          default            two partial writes of a line held and not held, two   12
                                                      full-line writes allocating and not
``same_line_wb_miss``              default            a line misses again, by a read and by a partial       10, 12
                                   min                write, while its victim write-back waits 200 to 250
                                                      cycles for B
``same_line_victim_live``          default            the first-choice victim is locked by a read whose R   7.4
                                   min                is held back, so another way is chosen
                                   mid
                                   max
``victim_meets_hit``               default            a partial or full write hits the first-choice victim  7.4, 7.5
                                   min                0 to 9 cycles before a read miss of the set
``victim_pending_write``           default            a partial write hits a line in the only way that      7.4, 12
                                   min                its partition may take, just behind six read hits
                                   max                of other sets of its data bank, and a read or a
                                                      full-line write miss of that partition and set
                                                      follows 0 to 39 cycles later: data, write-backs
                                                      and memory, and at least one miss that meets the
                                                      live hit and does not allocate
``failed_fill_waiting``            default            failed allocating reads with a read, a write or both  6.3, 9.1,
                                   min                waiting on the line, a failed read that does not      9.2
                                   mid                allocate and a failed partial write: SLVERR, log
                                   max                entries and the ``LOGGED`` interrupt
``refused_forms``                  default            thirteen refused forms between legal requests of the  5.2, 9.1
                                   min                same IDs: DECERR or SLVERR, a log entry with ID,
                                                      partition and address, and order kept
``ar_aw_same_cycle``               default            a read and a write of one line taken in one cycle,    5.4
                                                      the read first
``first_cycle_access``             default            requests offered from reset, accepted within SETS +   11
                                   min                14 cycles of release, and again after a reset of an
                                   max                idle slice
``reset_mid_traffic``              default (1, 2)     a reset of 1 to 6 cycles in random traffic, then the  11
                                   min                init walk, new traffic and the memory check
                                   mid
                                   max
``hit_latency``                    default            an idle read hit: AR handshake to the first R beat,   13
                                                      at most 10 cycles
``miss_latency``                   default            an idle read miss: AR handshake to the memory AR, at  13
                                                      most 7 cycles
``walk_meets_alloc``               default            a CLEAN walk over full dirty sets while allocating    7.4, 8.2
                                   min                reads choose victims in them
                                   mid
                                   max
``walk_clean_hit``                 default            reads hit dirty lines 0 to 15 cycles behind a CLEAN   7.4, 8.2
                                   min                walk
``part_limit_invalid``             default            a partition at its limit replaces its own lines and   7.1, 7.2
                                   min                leaves invalid ways to another partition
``part_lower_traffic``             default            the way mask and limit of a partition lowered under   7.1, 7.3
                                   min                traffic: its occupancy never rises at the limit,
                                                      falls, and its lines in the kept ways stay
``part_disable_flush``             default            a partition disabled and flushed by a partition       7.1, 8.1
                                   min                CLEAN_INVAL while another partition hits its lines,
                                                      empty after a second flush, memory up to date
``walk_kinds``                     default            each kind of walk, of the slice and of one            8.1 to 8.3
                                   min                partition, over clean and dirty lines of two
                                                      partitions: write-backs, memory, occupancy and later
                                                      hits against the model
``walk_back_to_back``              default            commands refused while a walk runs leave              8.1, 9.2, 14
                                   min                ``MAINT_STATUS`` alone, the ``WALK_DONE`` interrupt,
                                                      and a command accepted as soon as the previous walk
                                                      ends
``walk_end_poll``                  default            back-to-back reads of ``MAINT_STATUS``, ``STATUS``    8.1, 14
                                   min                and ``IRQ_STATUS`` through the end of every kind of
                                                      walk: ``BUSY`` never reads clear with ``DONE``
                                                      clear, nor set with ``DONE`` set
``walk_inval_write_miss``          default            a CLEAN_INVAL walk meets full-line write misses into  8.2, 12
                                   min                the sets it empties, at six offsets
``walk_clean_evict_read``          default            a line cleaned by a walk is evicted clean and read    8.2, 10
                                   min                again while the walk write-back may still lack its B
``walk_failed_fill``               default            walks of every kind meet allocating reads whose       6.3, 8.2,
                                   min                fills fail: log entries and the ``LOGGED`` interrupt  9.1
``walk_reset``                     default            a reset during a CLEAN_INVAL walk: init within SETS   8.3, 11
                                   min                + 40 cycles, registers at reset values, no line kept
``walk_write_flood``               default            a CLEAN of a clean slice under full-rate full-line    8.4
                                   min                writes to one set, memory taking one W beat every 2
                                                      cycles and giving B within 20 cycles: the walk ends
                                                      within the bound T, printed as ``WALK_FLOOD_CYCLES``
``log_full``                       default            eleven refusals into a log of 8: count and lost       9.1, 9.2
                                   min                count, pop order, ``LOGGED`` and ``LOST``, interrupt
                                                      enables, lost count clear
``log_lost_hold``                  min                a full log, then 64,535 refusals at the full          9.1, 9.2,
                                                      upstream rate (AR with ``ARSIZE`` 4, AW to another    14.2
                                                      slice): ``LOST`` exact below 65,535, held there over
                                                      3,000 more, the ``LOST`` cause cleared and set
                                                      again, ``CLEAR_LOST`` alone and with ``POP``, the
                                                      first eight entries in order, printed as
                                                      ``LOST_FLOOD``
``part_reserved_words``            default            the unused words ``0x118`` and ``0x11C`` of the       14.1
                                   min                first, a middle and the last partition, and every
                                                      word of partition ``PARTITIONS``, read and written
                                                      with ones and zero: zero, no ``PSLVERR``, table,
                                                      occupancy and counts unchanged, the entries still
                                                      allocating as written
``fill_bank_busy``                 default            32 allocating read misses into the last way of eight  6.2, 12
                                   min                sets with equal set bits 1:0, while reads and
                                                      partial writes of the other ways of those sets are
                                                      offered on AR and AW in every cycle, memory latency
                                                      30 to 40: data, one memory read a miss, and a read
                                                      of each missed line offered 3 cycles later that
                                                      hits
``throughput_hit``                 default            a 2:1 mix of whole-line reads and writes from four    13
                                                      IDs over a warmed footprint of half the capacity,
                                                      40-cycle memory: R beats for at least 0.425 lines a
                                                      cycle over 4,000 cycles, printed as
                                                      ``HIT_THROUGHPUT``
``throughput_miss``                default            the same mix over four times the capacity, counted    13
                                                      once the misses equal the capacity: at least 0.425
                                                      lines a cycle, printed as ``MISS_THROUGHPUT``
``random_mix``                     default (1, 2, 3)  1,500 random requests over three hot sets of WAYS +   5 to 7, 10
                                   min (1, 2)         4 lines and 24 lines spread wide, a random partition
                                   mid                table and knobs, 2% memory errors, then 500 more
                                   max                while the table changes
``random_hot``                     default (1, 2)     random requests over one set of WAYS + 2 lines and 4  5.4, 12
                                   min                more, three IDs, up to TRK_DEPTH + 8 requests live,
                                   mid                10% refused forms and 3% memory errors
                                   max
``random_walks``                   default (1, 2)     random traffic with four walks of random kind and     8, 12
                                   min (1, 2)         scope, the table changed between walks, 1% memory
                                   mid (1, 2)         errors
                                   max (1, 2)
=================================  =================  ====================================================  ============

The interface specification gives no mapping of sets or ways to the banks
of the data array. ``fill_bank_busy`` takes the bank from set bits 1:0, as
the ``set_bank`` function of ``cghn_slc_pkg`` does, and keeps all of its
requests in sets of one such bank. It waits for the read behind the previous
miss of a set and 100 more cycles before the next miss of that set, because
a miss that finds the last way locked by that read does not allocate.

``log_lost_hold`` raises the watchdog to its own bound, four cycles a
refusal plus 50,000, when that is above the plusarg's value. Its run in
``make test-top TEST=slc:log_lost_hold`` takes 68,443 cycles at the min
build, with one refusal accepted a cycle.

``make -j2 test-top`` ran each of the three tests at the builds and seed of
its rows in both simulators, and every run passed. ``fill_bank_busy`` also
passed seeds 2 to 5 at the default and min builds in the four-state
simulator, run outside make. ``make coverage-report-slc`` was not run with
them.

``victim_pending_write`` takes the bank of its filler reads from set bits
1:0 in the same way. Its ports show whether a miss met the live hit, since
the next read of the missed line then reads memory again, but not whether
the hit's array write was still queued at that moment. The test prints
``VICTIM_PENDING rounds <n> met <m> after <k>`` and fails when no miss met
the hit. A miss that decides after the hit has retired evicts the line, and
the model then checks that the write-back carries the partial write. Under
``make -j2 test-top`` at seed 1, 24 of the 80 misses met the hit at each of
the default, min and max builds in both simulators, and every run passed.

Every row of the outcome table of interface section 6.2 that a served
request reaches runs at all four builds, with the victim write-back and the
failed fill. The tests ``table_*`` and ``failed_fill_waiting`` check the
data, the response, the memory traffic and the partition counters of each
row. Four tests in ``cghn_slc_tests_table.svh`` check what those leave out:
the re-reference values that a hit and an allocation set, a set that a miss
without allocation leaves alone, a B that waits for the memory B, and the
victims of a failed write-back and of a failed fill. The tag state shows at
the ports through the victim choice, because the write-back of a dirty
victim and the hits that follow name the way that was taken.

``make -j2 test-top TOP_TESTS=build/empty.list SLC_TESTS=FILE`` ran, in
both simulators, the 24 runs of the table tests at the min, mid and max
builds that ``top.list`` did not hold before, and the 16 runs of the four
new tests at the four builds. All 80 runs passed, at a machine load average
of 30 to 65. Their times are listed below, summed over the runs of each
simulator. The two-state times are those that the model prints, and the
four-state times run from the creation of each log to its last line and
include the compile of each run.

===============================  =========  ==============  ==============  ================
Runs                             Lines      Two-state wall  Two-state CPU   Four-state wall
===============================  =========  ==============  ==============  ================
table tests, min, mid and max    24         217 s           115 s           324 s
new tests, four builds           16         264 s           121 s           255 s
===============================  =========  ==============  ==============  ================

``make test``, ``make ci`` and ``make coverage-report-slc`` were not run
with these lines of ``top.list``.

4.1 Builds
----------

The build is chosen by the defines of its file list in ``rtl/slc``. The
builds are listed below.

=========  =====  ====  =======  ==========
Build      Sets   Ways  Tracker  Partitions
=========  =====  ====  =======  ==========
``min``    256    4     16       2
default    2,048  16    64       16
``mid``    2,048  8     64       8
``max``    4,096  16    128      32
=========  =====  ====  =======  ==========

4.2 Seed sweep
--------------

``make regress`` runs the lines of ``dv/slc/tests/regress.list`` in the
two-state simulator, outside CI, beside the sweep of the home node. A line
gives a range of seeds, and a failing seed that is fixed joins
``top.list``. The sweep is listed below.

=========================  =====  ========================
Test                       Seeds  Builds
=========================  =====  ========================
``random_mix``             1-10   default, min, mid, max
``reset_mid_traffic``      1-10   default, min, mid, max
``random_hot``             1-10   default, min, mid, max
``random_walks``           1-10   default, min, mid, max
``part_lower_traffic``     1-10   default, min
``walk_inval_write_miss``  1-10   min
``walk_failed_fill``       1-10   min
=========================  =====  ========================

4.3 Measurements
----------------

``make measure`` runs the two latency tests of the slice at the default
build with seed 1 in the four-state simulator, with the limit
``MEASURE_TIMEOUT`` (1,800 s), and prints the line each test prints. A run
that fails or prints no figure fails the target. The same tests also run
under ``make test`` from ``top.list``. The measured figures are listed
below.

=================  ========================  =====================================  ===============  =======
Test               Line printed              Measured from and to                   Target           Section
=================  ========================  =====================================  ===============  =======
``hit_latency``    ``HIT_LATENCY <n>``       AR handshake to the first R beat of a  at most 10       13
                                             read hit on an idle slice
``miss_latency``   ``MISS_LATENCY <n>``      AR handshake to the memory AR of a     at most 7        13
                                             read miss on an idle slice
=================  ========================  =====================================  ===============  =======

The throughput tests and ``walk_write_flood`` also print their figures
(``HIT_THROUGHPUT``, ``MISS_THROUGHPUT`` and ``WALK_FLOOD_CYCLES``) and fail
when their targets are missed, but ``make measure`` does not collect them.

4.4 Known failures
------------------

``dv/slc/tests/known_fail.list`` names the runs that are known to fail, with
the reason, and a test summary counts them apart from other failures. A test
name covers all its runs, and ``name.build.seed`` one run. The list is
empty at present.

4.5 Probes of requests that meet
--------------------------------

The tests of ``cghn_slc_tests_probe.svh`` hold requests against one shared
resource, line or ID for hundreds to thousands of cycles, where the other
tests meet it only briefly or by chance. Each of them runs in exact mode
except ``probe_rb_stall``, and each ends with the CLEAN walk and memory
comparison of section 4.

The rules of the interface specification where requests meet are listed
below with the tests that check their outcome. A rule whose probe column is
empty got no probe. Each such rule has a directed test, except a walk
write-back with an error, which only the random walks meet.

==================================================  =======  ===========================================  =========================
Rule                                                Section  Tests before the probes                      Probe
==================================================  =======  ===========================================  =========================
R and B of one ID in order, refused requests in     5.2,     ``refused_forms`` (between hits),            ``probe_refused_order``
their place                                         5.4      ``random_hot``
Requests of one line in acceptance order            5.4, 12  ``same_line_*`` (pairs), ``random_hot``      ``probe_line_chain``
Refused requests and the other requests of their    5.2, 12  ``refused_forms``, ``random_hot``            ``probe_line_chain``
line
An AR and an AW of one line in one cycle            5.4, 12  ``ar_aw_same_cycle``
A victim write-back and a new miss of its line      10, 12   ``same_line_wb_miss`` (B held)               ``probe_wb_w_stall``
A victim whose line has a live request              7.4, 12  ``same_line_victim_live``,
                                                             ``victim_meets_hit``
A failed fill with requests of its line waiting     6.3, 12  ``failed_fill_waiting`` (clean victim, a     ``probe_wb_w_stall``
                                                             read or a full-line write waiting)
Memory write errors of a partial write, a           6.2,     ``failed_fill_waiting`` (partial write),     ``probe_wb_w_stall``
non-allocating full-line write and a victim         9.1      random tests without log checks
write-back
A walk write-back with an error                     8.2,     ``random_walks``, without log checks
                                                    9.1
The outstanding-write table full                    10, 12   random tests (B valid 50 to 100%)            ``probe_owt_full``
Every write-back slot full                          10, 12   none                                         ``probe_wb_slots_full``
The tracker full                                    12       ``random_hot`` (count not checked)           ``probe_rb_stall``,
                                                                                                          ``probe_line_chain``
R and B independent, long upstream backpressure     5.4      random tests (ready 40 to 100%)              ``probe_rb_stall``
Allocations of one set back to back                 7.2, 12  ``fill_bank_busy``, ``tb_cghn_slc_tag``
Limit, mask, table and ``CTRL`` writes under        7.1, 12  ``part_lower_traffic``,
traffic                                                      ``part_limit_invalid``, ``random_mix``
A counter clear during traffic                      7.3, 12  ``registers`` (idle slice)
Walk visits, locked ways and later requests of a    8.2, 12  ``walk_meets_alloc``, ``walk_clean_hit``,
walked line                                                  ``walk_clean_evict_read``,
                                                             ``walk_inval_write_miss``, ``random_walks``
A walk waiting for a slot ahead of requests         8.2,     ``walk_write_flood``
                                                    8.4
The syndrome log full                               9.1      ``log_full``, ``log_lost_hold``
A reset under traffic or during a walk              11       ``reset_mid_traffic``, ``walk_reset``
==================================================  =======  ===========================================  =========================

The probes are listed below.

=========================  ================================================================  ===========
Test                       Stimulus and checks                                               Section
=========================  ================================================================  ===========
``probe_owt_full``         16 partial write misses of distinct lines with memory B held,     10, 12
                           then a 17th, a read hit and a read of one of the written lines:
                           no further memory write and no B for 3,000 cycles, then every
                           request answered with its data once B flows
``probe_wb_w_stall``       dirty victims held in their write-back slots by a memory that     6.3, 9.1,
                           takes no W beat, with reads, a partial write and a full-line      10, 12
                           write of the victim lines behind them: none answered while W is
                           held, data and memory order after. Then the same with a victim
                           write-back that fails beside a failing non-allocating full-line
                           write (WRITEBACK and WRITE log entries, SLVERR on B), and with
                           an allocating read whose fill fails over a dirty victim while a
                           partial write and a read of its line wait (READ entry, the line
                           allocated again). Last, with memory B held, a line is written
                           back, allocated again by a full-line write and evicted again
                           through a partition whose mask holds only its way, so that two
                           write-backs of the line meet
``probe_wb_slots_full``    WB_DEPTH + 4 allocating read misses over dirty sets while memory  10, 12
                           takes no AW, with hits and reads of the victim lines behind
                           them: every request answered and every write-back with the
                           victim's value once AW opens
``probe_line_chain``       TRK_DEPTH + 8 requests of one line from four IDs, offered at      5.4, 10,
                           once, the first half going to memory and the rest hitting after   12
                           an allocating read, upstream ready 70%: data, one memory
                           transfer of the line at a time and at most TRK_DEPTH + 2
                           requests accepted and unanswered. A refused read and a refused
                           write of the line on IDs of their own, offered three quarters
                           of the way in, must end before the last request of the line
                           accepted ahead of them, with one FORM entry each
``probe_refused_order``    five refused forms, each as a read and a write between a memory   5.2, 5.4,
                           access of 150 to 200 cycles and a hit of the same ID: R and B in  9.1
                           ID order, error responses, and one log entry each
``probe_rb_stall``         RREADY and BREADY low for 5,000 cycles under TRK_DEPTH + 40       5.4, 12
                           random requests, 10% of them refused: at least TRK_DEPTH and at
                           most TRK_DEPTH + 2 accepted, all answered after. Then BREADY
                           alone low, and six reads of other lines must return behind six
                           held writes
=========================  ================================================================  ===========

``make -j2 test-top`` ran the 18 probe lines of ``top.list`` (seed 1 at the
default, min and max builds) in both simulators, with the list of the
slice's runs cut to those lines, and all 36 runs passed. In the four-state
simulator ``probe_line_chain``, ``probe_rb_stall`` and
``probe_wb_slots_full`` also passed seeds 2 to 5 at the default and min
builds, run the same way from a list outside ``top.list``. The other lines
of ``top.list``, any other seed or build, ``make coverage-report-slc`` and
the mutants were not run with the probes, and no probe was run against a
design with a planted fault, so the faults that they catch are not measured.

In the 36 runs ``probe_wb_slots_full`` saw 9 of its 12 misses end while
memory took no AW, one more than ``WB_DEPTH``, at every build, with every
write-back carrying the victim's value. The interface specification does
not say that a slot stays in use until its AW, so this is not counted as a
failure. With R and B held, ``probe_rb_stall`` found exactly
TRK_DEPTH + 2 requests accepted at each build.

5 Mutants
=========

``dv/slc/mutants.tsv`` holds 30 one-line faults in the slice's units, each
with the old and new text of its line and the test that must catch it.
``scripts/mutants_draw.sh`` draws the lines with ``shuf`` and picks each
fault from a fixed list of operators, and a later draw only adds rows.
``scripts/mutant_run.sh`` applies one row to a copy of ``rtl/`` and runs its
test, at every seed and build of ``top.list``, in the four-state simulator.
A row is killed when a run of its test fails with an exit code or without
its pass line. A build error or a time-out is no kill, and the cycle
watchdog of the testbench is one. The table's header records how each row
was drawn and against which design it was run.

The targets are listed below. Each first runs the tests that its rows name
on the design itself and stops if one of them fails, and each run is limited
by ``TEST_TIMEOUT`` (300 s).

========================  =========================================================
Target                    Rows
========================  =========================================================
``make mutants-slc``      every row, with its result written back to the table
``make mutants-ci-slc``   the rows marked ``ci``, also run by ``make mutants-ci``
========================  =========================================================

Eighteen rows are on control lines and twelve on other lines. Row m24 is
waived as equal without a proof, and the other 29 are marked for CI. The
rows of each unit and the tests that they name are listed below.

================  ===========================  ===================================
Unit              Rows                         Tests
================  ===========================  ===================================
Ingress           m11, m12, m20                ``random_mix``
Tracker           m04, m14, m16, m17, m30      ``tb_cghn_slc_tracker``
Tag pipeline      m01, m03, m13, m18, m23,     ``tb_cghn_slc_tag``
                  m24, m26, m29
Data array        m07, m28                     ``smoke_read_hit``, ``random_mix``
Memory port       m02, m06, m09, m10, m21,     ``smoke_read_hit``,
                  m25                          ``table_write_part_miss``,
                                               ``random_mix``, ``same_line_wb_miss``
Response return   m05, m15, m31                ``smoke_read_hit``
Maintenance       m27                          ``smoke_read_hit``
Registers         m08, m19                     ``table_read_miss_noalloc``,
                                               ``registers``
================  ===========================  ===================================

``make -j2 mutants-ci-slc SIMS=fourstate`` ran the 29 rows marked for CI at
commit a0b0c75. The 20 runs of their tests passed on the design first, and
every row was killed (``mutants slc: 29 killed, 0 waived, 0 not killed``),
the longest mutant run taking 55 s. Rows m07 and m10 are caught only by the
bound checkers, whose errors fail ``smoke_read_hit`` while the reference
model sees correct data. ``make mutants-slc`` was not run on this design,
and m24 was not run again.

6 Proofs
========

``make formal`` runs every SymbiYosys proof in ``formal/`` at once, each
with the limit ``FORMAL_TIMEOUT`` (280 s), and passes only when every task
ends in PASS. The slice has two proofs, of the memory port and of the
tracker, each on its unit alone. Both run at a build below the min one, with
16 sets, 2 ways, 4 tracker entries and 2 partitions, and keep the fixed
sizes (16 outstanding-write entries, 16 park places, 8 write-back slots and 2
walk entries). The build is set by the defines in the ``read_slang`` line of
each ``.sby`` file. Only one tag bit, one set bit and one ID bit are drawn,
because the units compare these fields for equality alone.

The environment of each unit is given as assumptions taken from the
specification and from the checkers that hold the neighbouring units in
simulation. The memory port gets results with at most one memory write, a
write only while a table credit is held, a write-back only into a free slot,
a slot fill only for a slot in use, and a read only for an entry without
one in the port. Its memory answers only transfers it has taken, with
``RLAST`` on beat 1 and one B a write after the AW and the last W beat. The
tracker gets results only for ops it sent, data and memory completions only
for requests whose op was sent, response completions only for responses on
offer, and walk write-backs only with a free walk entry and a slot of their
own.

6.1 Properties
--------------

Each property below is an immediate assertion in the proof's property module
(``formal/cghn_slc_mem_props.sv`` and ``formal/cghn_slc_tracker_props.sv``)
and a concurrent assertion in the bound checker named, which runs in every
top-level test at every build. Both property modules take their shadow
state from the include files of section 2.2, so the proof and the checkers
in simulation track each unit with the same logic. The properties are listed
below.

========  ==========  ======================================================  ===============================
Unit      Task        Property                                                Checker in simulation
========  ==========  ======================================================  ===============================
mem       ``reads``   one AR a read, for its tracker entry and its line       ``cghn_slc_mem_chk``,
                                                                              ``cghn_slc_mem_formal_sva``
mem       ``reads``   no AR while an older write of the line has no B         ``cghn_slc_mem_chk``
mem       ``reads``   every R beat written into the line buffer with its      ``cghn_slc_mem_formal_sva``
                      entry, half and data, and the last beat completes the
                      read, with SLVERR when either beat had an error
mem       ``writes``  one AW a write, after its data is ready, on its line    ``cghn_slc_mem_chk``
mem       ``writes``  no AW while an older write of the line has no B         ``cghn_slc_mem_chk``
mem       ``writes``  the AW register is loaded whenever it is free and a     ``cghn_slc_mem_formal_sva``
                      write has been free to go for two cycles
mem       ``writes``  W beats in AW order, each read from its own slot or     ``cghn_slc_mem_formal_sva``,
                      entry in beat order, ``WLAST`` on beat 1                ``cghn_slc_mem_chk``
mem       ``writes``  every B frees its entry and reaches the tracker with    ``cghn_slc_mem_formal_sva``,
                      its response, the maintenance unit (walk write-back)    ``cghn_slc_mem_chk``
                      or the log (failed write-back, with its line)
tracker   ``order``   R and B of one ID and direction offered in admission    ``cghn_slc_tracker_formal_sva``
                      order, refused requests included
tracker   ``order``   at most one served entry of a line past its line wait   ``cghn_slc_tracker_chk``
tracker   ``order``   an entry that may retire does so within                 ``cghn_slc_tracker_formal_sva``
                      TRK_DEPTH - 1 cycles, which releases its lock
tracker   ``locks``   the lock CAM gives exactly the ways held by requests    ``cghn_slc_tracker_formal_sva``
                      (from a hit or allocation result to retirement) and by
                      walk write-backs (until the slot is filled)
========  ==========  ======================================================  ===============================

The two cycles cover the registered B, which clears the wait masks a cycle
after the property's own view. ``cghn_slc_mem_formal_sva`` also holds a
bound that no proof reaches at its depth: a write that is free to go is on AW
within 17 cycles in which the AW register is free, OWT_DEPTH for the
round-robin pick and one for the registered B. It is checked in simulation
only.

Each task was also run on copies of the RTL with one fault planted, and each
copy failed within the depth. The faults were a write that does not wait for
an older write of its line, a read that does not wait either, a request that
does not wait for the tail of its ID, a lock CAM that leaves out the walk
entries and an AW register that loads only when it is empty.

6.2 Depths and runs
-------------------

Every task is a bounded model check from reset, not a full proof. The depths
are listed below, in cycles from the first cycle out of reset.

=====================  ==========  =====
Proof                  Task        Depth
=====================  ==========  =====
``cghn_slc_mem``       ``reads``   9
``cghn_slc_mem``       ``writes``  10
``cghn_slc_tracker``   ``order``   11
``cghn_slc_tracker``   ``locks``   9
=====================  ==========  =====

``make formal`` passed every task of both blocks on an idle machine, in
101 s of wall time for all eleven proofs at once, with the slice's four tasks
among them. Five earlier runs with ``FORMAL_JOBS=2`` on a machine with a load
average of 40 to 80 failed on time-outs, in the slice's two proofs and in four
of the home node's, so ``make ci`` runs the proofs first and alone.

With the memory port's shadow state in the include files of section 2.2,
``FORMAL_JOBS=2 FORMAL_TIMEOUT=2400 make formal`` passed every task of every
proof at commit 3553325, in 12 minutes under a load average of about 40 on
eight cores. The memory port's ``reads`` and ``writes`` tasks took 279 s and
496 s in that run.

With the tracker's shadow state in the include files as well,
``FORMAL_JOBS=2 FORMAL_TIMEOUT=2400 make formal`` passed every task of every
proof at commit 09da4dc, in under five minutes under a load average of about
23 on eight cores. The tracker's ``order`` and ``locks`` tasks took 86 s and
145 s in that run. Run with sby alone, the ``order`` task builds the same
AIGER model as before the change, gate for gate. The ``locks`` model has five
more gates, because the shared lock shadow takes a request result only when
it names a tracker entry, which the proof assumes of every request result.
The lock CAM fault and the ID tail fault of section 6.1 were planted again
on copies of the RTL, and failed ``locks`` at step 2 and ``order`` at step 4.
