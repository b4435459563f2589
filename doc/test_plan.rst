.. ============================================================================
.. test_plan.rst : top-level testbench, checks, tests and cover points
.. ============================================================================

=========================================
Congaree-HN Coherent Home Node: Test Plan
=========================================

1 Testbench
===========

The top-level testbench ``tb_cghn_top`` places ``cghn_top`` among
behavioural models of its neighbours: one cluster model per cluster port, an
AXI4 slave memory, an APB requester and a checker. Every expected value comes
from the interface specification through a transaction-level reference
model, never from the design. The file list is ``dv/tb/tb_cghn_top.f``, and
the tests are listed in ``dv/tests/top.list``.

The parts of the testbench are listed below.

=========================  ==========================================================
Part                       Function
=========================  ==========================================================
``cghn_cluster``           MOESI cache of one cluster, with a write-back buffer,
                           credits, transaction IDs, snoop answers and fault knobs
``cghn_cluster_model``     port wrapper that steps one cluster model every cycle
``cghn_axi_mem``           sparse memory with random latency, backpressure on every
                           channel, out-of-order completion and injected errors
``cghn_apb_driver``        APB requester with read and write tasks
``cghn_ref_model``         last written value of every line, what each cluster
                           holds, poison and tracker index bookkeeping
``cghn_tb_checker``        per-cycle invariants, reset checks and cover points
``cghn_tb_pkg``            register offsets, cover point and fault codes, header
                           parity
``cghn_tests*.svh``        the tests, selected by ``+test``
=========================  ==========================================================

A test is chosen with ``+test=NAME`` and seeded with ``+seed=N``. Each
process of the testbench seeds its own random sequence from the seed, so one
seed gives one run. A run that passes prints ``TEST PASSED``. The first check
that fails prints ``TEST FAILED`` and ends the run with an error. A watchdog
ends a run that passes ``+watchdog=CYCLES`` cycles (400,000 by default).

1.1 Cluster model
-----------------

The cluster model holds lines of a shared address pool in the states I, S, E,
M and O. Random traffic loads and stores lines of the pool. A load of a line
held S, E, M or O is compared with the last written value. A store needs E
or M and writes new random data, which becomes the line's last written value.
A store to a line held S or O sends Upgrade, and a store to a line not held
sends ReadUnique. Clean lines are dropped silently at a programmable share
or with Evict, and dirty lines leave by WriteBackFull. Maintenance requests
are sent for held and unheld lines.

The model grants its downstream credits after it sees ``coh_ack`` high, up to
15 on each channel, and returns each credit with a programmable chance per
cycle. It sends upstream only with a credit and stops counting when
``coh_ack`` falls. Snoops are answered in order after a programmable delay,
from the cache, the write-back buffer, or as I while a read waits for its
data.

The fault knobs are listed below.

=====================  ==============================================================
Knob                   Effect
=====================  ==============================================================
``FAULT_PARITY``       REQ header with the parity bit inverted
``FAULT_OPCODE``       REQ opcode 8 to 15
``FAULT_OFFSET``       address bits 5:0 not zero
``FAULT_QUARTER``      address bits 7:6 of another instance
``FAULT_NO_CREDIT``    REQ sent while the cluster holds no REQ credit
``FAULT_DUP_ID``       REQ with the ID of a live transaction of the same cluster
``FAULT_ILLEGAL_WB``   write-back of a line held S, sent with dirty data
``FAULT_ILLEGAL_REQ``  ReadShared, ReadUnique or Evict from the owner of an OW line
``wrong_snoop_pct``    a snoop response that breaks the snoop table, then the right one
``missing_snoop_pct``  a snoop that is never answered
``silent``             no flit and no credit leaves the cluster
=====================  ==============================================================

In random traffic a cluster with ``misbehaving`` set draws its faults from the
chances below, each in percent. A fault that the home logs is drawn only
while fewer than six awaited log entries are open, so the log is drained
before it can overflow.

=====================  ==============================================================
Knob                   Effect
=====================  ==============================================================
``req_fault_pct``      a REQ with bad parity, opcode, offset or quarter
``join_fault_pct``     a REQ sent at a join ahead of the first credit
``illegal_pct``        a write-back of an S line with dirty data, or a ReadShared,
                       ReadUnique or Evict from the owner of an O line
``dup_id_pct``         a second REQ with the ID of the read just sent
``srsp_parity_pct``    a copy of an SRSP flit with bad parity ahead of the flit
``wdat_parity_pct``    a copy of a WDAT beat with bad parity ahead of the beat
``wrong_snoop_pct``    a snoop answer with a state that no start state gives, data
                       for SnpInvalid or SnpQuery, or a tracker index that no snoop
                       uses (that of its own pending CompAck), then the right one
``missing_data_pct``   an answer with ``op`` 1 whose data is never sent
``late_snoop_pct``     an answer held back for ``late_delay`` cycles, sent after the
                       fence without credits
``fatal_quiet``        cycles after a join before a fault that leads to a fence
=====================  ==============================================================

The wrong states are M for SnpShared, O for SnpCleanShared, S for the
invalidating snoops and an undefined code for SnpQuery. Data is sent where
none is due only for SnpInvalid and SnpQuery, because the home may expect
data from an owner for the other snoops and would take the wrong beats as
the answer.

1.2 Memory model
----------------

The memory model accepts reads and writes of one line each. Read data is
taken from the memory content when the read address is accepted, and a write
updates the content when both data beats are in. Latency is drawn per burst
between two limits, or fixed at 40 cycles for the throughput measurement.
Ready on AR, AW and W and valid on R and B are drawn per cycle. Read bursts
are returned whole, in any order across IDs and in order within one ID.
Write responses come in any order. A block reset abandons every burst and
keeps the content.

2 Checks
========

The checks below run in every test. Each failure names the cluster, the line
and the values seen.

======================================================================  ==============
Check                                                                   Section
======================================================================  ==============
Header parity of every SNP, RSP and DAT flit                            5.2
No SNP, RSP or DAT flit to a cluster without a downstream credit        5.3
Upstream credits only after the cycle ``coh_ack`` rises, at most 4      5.3
Response type and granted state allowed for the request                 6.1, 8.2
Comp for Upgrade only while the requester holds S (UC) or O (UD)        8.2
Error codes of injected faults, and no other error unless poison or
memory errors allow it                                                  9.1, 9.2
CompData and every load carry the last written value of the line        6.3
Single writer or many readers, at most one O, at every cycle            8.1
A cluster granted UC or UD is the only holder                           8.1
No copy held from before a CleanInvalid or MakeInvalid at its Comp      6.5
Memory holds the last written value at the Comp of CleanShared and
CleanInvalid, and at the end for every line no cache holds dirty        6.5
No tracker index in a response or snoop while a cluster owes CompAck
or write data for it                                                    6.2
No response for an ID that is not live; error 5 only for a duplicate    6.2
Poisoned lines answer error 8 until MakeInvalid                         9.4
No ``coh_ack`` or credit before the init walk, none for a cluster
whose ``coh_req`` stayed high through reset                             10
AXI bursts of two beats, full strobes, line of this instance            12
AXI valid and payload stable until ready                                12
No AR or AW to a line whose write waits for BRESP, at most 8 writes     12
No AXI request before the first cluster request after reset             10
Dirty data of a non-owner never reaches memory                          8.3
Control outputs known after reset                                       10
Every cluster that holds a line has its presence bit, and an E, M or
O holder is the owner of a UQ or OW entry                               1, 8.1
Exact outcome of a read or Upgrade that meets nothing else (2.1)        8.2
======================================================================  ==============

The presence check reads the snoop filter entries through the same
read-only copy of the RAM tiles as the stale-bit measurement. It runs every
1,024 cycles and at the end of every test, and checks a set only when no
request, snoop or answer of any line of the set has been seen for 256
cycles and none is pending, because the filter is written some cycles after
the ports show an event.

An SC victim and a poisoned entry moved into the lost-line table lose their
entry before the SnpCleanInvalid to their holders is sent, and a scrub probe
makes such a move with nothing seen on the ports first. A cluster that holds
a line in S with no entry is therefore recorded, and the check fails if it
still holds the line without an entry 4,096 cycles later (the bound within
which a silent cluster is fenced). At the end of a test the check waits for
every recorded line to be settled. A holder in E, M or O with no entry, and
an entry without the holder's bit, fail at once.

2.1 Exact and legality checks
-----------------------------

A response is checked exactly where the specification fixes it from what
the testbench knows. The reference model keeps the presence bits as the
specification sets and clears them (stale bits included): a grant adds the
requester, UC or UD leaves it alone, an answer of I, an Evict, a
write-back, CleanInvalid and MakeInvalid clear bits, and a fence or leave
clears the cluster everywhere. A read, Upgrade, CleanShared, CleanInvalid
or MakeInvalid is checked exactly when no other request, snoop or scrub
query of its line was seen from 64 cycles before it until its response, no
poison or memory error touches the line, no fence or leave happened in the
last ``SF_SETS`` cycles, and no earlier error or illegal write-back left the
presence bits in doubt. Its snoops are those that carried its tracker index.
A cluster that holds the line E, M or O at issue is the owner that the snoop
filter names, because only a request or a snoop, both seen at the ports,
can remove it. An owner that dropped its line silently is still named, and
the model cannot tell its entry from SC.

The exact checks are listed below. "Owned" means that a cluster other than
the requester held the line E, M or O at issue, and for maintenance
requests the requester counts as well (rule 6 of section 8.3).

==========================================  =============================================
Request and state at issue                  Checked exactly
==========================================  =============================================
any                                         no cluster without a presence bit is
                                            snooped, the requester's own bit counting
                                            only for maintenance requests
ReadShared, owned                           the owner alone is snooped
ReadShared, no other presence bit           UC, no snoop, one memory read
ReadShared, others present, none snooped    SC, one memory read
ReadShared, one owner snooped, data         SnpShared only, SC, no memory read
ReadShared, one owner snooped, miss         SnpShared only, UC, one memory read
ReadUnique, Upgrade answered by CompData    every other presence bit snooped with
                                            SnpUnique or SnpInvalid, and only with
                                            SnpUnique when owned, UD exactly when dirty data
                                            passed, UC when no other bit is present, one
                                            memory read unless snoop data passed and
                                            none when it did
Upgrade answered by Comp                    SnpInvalid to every other presence bit, no
                                            memory read
CleanShared                                 SnpCleanShared only, to at most one cluster,
                                            to the owner when owned, no memory read
CleanInvalid                                every presence bit snooped, the requester's
                                            included, with SnpInvalid or SnpCleanInvalid,
                                            and only with SnpCleanInvalid when owned, no
                                            memory read
MakeInvalid                                 SnpInvalid to every presence bit, the
                                            requester's included, no memory read
==========================================  =============================================

Every other response is checked for legality only: the granted state
allowed for the request, data equal to the last written value, single
writer or many readers, the copies that CleanInvalid and MakeInvalid must
remove, and the errors that poison or faults allow. Requests that meet on
one line are served in an order that the specification leaves free, so for
them only legality is checked.

The home's side of a final response (the presence bits it sets or clears,
the data that a MakeInvalid discards, and the memory and remaining copies
checked at a Comp) is applied when the flit is on the requester's port,
whether or not the requester takes it. A requester that goes silent after
its request therefore cannot leave the model behind the home.

3 Tests
=======

The tests are listed below with the section of the interface specification
that each covers. The outcome table tests are named ``table_`` followed by
the request and the snoop filter state.

=========================  ==================================================  =============
Test                       Covers                                              Section
=========================  ==================================================  =============
``smoke_read_miss``        one ReadShared miss end to end                      6.3, 8.2
``write_back``             write-back of a stored line, write-back crossing a  6.4, 11
                           snoop with its data marked invalid
``miss_latency``           cycles from REQ to ``hn_axi_arvalid`` on an idle    14
                           block, at most 6
``ingress_errors``         every ingress error, its syndrome entry, and no     9.1, 13.1
                           change to the snoop filter
``dup_id_full_load``       a duplicate ID while the tracker is full            6.2, 11
``axi_backpressure``       random traffic with AXI backpressure and latency    12
``credit_backpressure``    random traffic with one or two downstream credits   5.3
``join_leave``             leave and join again in mid-traffic                 10
``reset_mid_traffic``      two block resets in mid-traffic: ``pready`` low in  10
                           cycles 0 and 1, an APB access that waits for cycle
                           2 and one whose access phase is cycle 2,
                           ``coh_ack`` in cycle SF_SETS/4 + 3, the first
                           credit one cycle later and a queued request in
                           the cycle after it
``random_mix``             every cluster, random reads and writes with         8, 11
                           sharing, silent drops and the scrubber
``silent_cluster``         a cluster goes silent, is fenced within 4,096       9.3, 9.4
                           cycles, the others finish, and it joins again
``registers``              reset values, unlisted offsets, read-back, init     13
                           status and coherency state
``table_rs_*``             ReadShared in INV, SC, UQ dirty, clean, miss, OW    8.2
``table_ru_*``             ReadUnique in the same states                       8.2
``table_up_*``             Upgrade in SC, OW as owner and as sharer, and       8.2, 11
                           crossing another Upgrade
``table_wb_*``             WriteBackFull in INV, UQ, OW and from a sharer      8.2, 8.3
``table_ev_*``             Evict in INV, SC, UQ and OW                         8.2
``table_cs_*``             CleanShared in INV, SC, UQ and OW                   8.2
``table_ci_*``             CleanInvalid in INV, SC, UQ and OW                  8.2
``table_mi_*``             MakeInvalid in INV, SC, UQ and OW                   8.2
``table_*_ow_owner``       CleanShared, CleanInvalid and MakeInvalid from the  8.2
                           owner of an OW line
``table_illegal_owner``    ReadShared, ReadUnique and Evict from the OW owner  8.3
``scrub_stale``            stale bits of dropped lines found by SnpQuery and   1, 8.3
                           cleared, and not snooped again
``scrub_crossing``         scrub queries meeting requests of the same line     11
``case_scrub_crossing``    ReadShared (also of a stale line), ReadUnique,      11, 13
                           WriteBackFull and MakeInvalid of a line in the set
                           that the scrubber queries next, swept over 22
                           cycles around the probe at intervals of 16 and 9.
                           The outcome table holds either way, the line is
                           queried exactly when the request came after the
                           probe and is then served after the answer, and
                           no poison, fence or error is seen. ``CNT_CLEARS``
                           equals the queries answered I, and ``CNT_PROBES``
                           less ``CNT_DEFERRED`` the intervals enabled.
``sf_victim``              a set with twice as many lines as ways, victims     8.4, 11
                           with live transactions on the set
``fence_dirty_lines``      a cluster fenced while it owns dirty lines, error   9.4
                           8 until MakeInvalid
``throughput``             six clusters, 40-cycle memory, at least 0.425       14
                           lines per cycle
``stale_bits``             six clusters of 2,048 lines dropping 30% of clean   1, 8.3
                           lines silently, scrubber at one probe per 16
                           cycles, stale bits under 10% of valid entries
``stale_bits_short``       ``stale_bits`` with one walk sampled                1, 8.3
``stale_bits_stress``      ``stale_bits`` with caches of 64 lines on a pool    1, 8.3
                           of 1,024 lines in 256 sets
``case_*``                 the other directed cases of the protocol models:    8.3, 9.4
                           ``case_fence_shared_clean``,
                           ``case_fence_shared_dirty``,
                           ``case_upgrade_sharer_fenced``,
                           ``case_binv_owner_timeout`` and
                           ``case_poison_last_sharer``
``case_hang_*``            a read that takes over the emptied way of its own   8.3, 8.4, 11
                           line's back-invalidation
                           (``case_hang_inherited_way``), and a read admitted
                           while another read holds the only healthy way of
                           its set, swept so that the other retires in its
                           admission cycle (``case_hang_admit_wake``). The
                           other ways are poisoned and the lost-line table is
                           full, and both reads get UC.
``hang_one_set_owned``     every cluster loads and stores lines of a pool of   8.4, 11
                           2 x SF_WAYS lines of one set and answers snoops
                           after 10 to 60 cycles, so that owned victims are
                           back-invalidated while their lines are asked for
                           again. Every request completes, and a
                           back-invalidation is seen.
``case_replay_victim``     a woken read waits to replay while its line is      8.4, 11
                           chosen as a victim, and reads the last written
                           value
``case_sfpipe_*``          two ops on one set of the snoop filter, a few       8.4, 11
                           cycles apart
``fault_recoverable``      one or two misbehaving clusters with the faults     5.2, 6.2, 7.3,
                           the home refuses without a fence                    8.3, 9.1
``fault_fatal``            missing answers, missing snoop data, late answers   7.3, 9.3, 9.4
                           and silence, each fenced, unfenced and joined
                           again
``fault_dup_full_load``    duplicate IDs and REQ faults with every cluster at  6.2, 11
                           16 requests outstanding
``fault_mix``              every fault knob at once                            5 to 9, 13.1
=========================  ==================================================  =============

3.1 Builds
----------

Every test of ``dv/tests/top.list`` runs at the default build except the
``leave_race_*`` tests, which run at the smallest build only, and a set of
them also runs at the smallest, middle and largest builds below. The build is
chosen by the defines of its file list, and a line of ``dv/tests/top.list``
names the build after the seed.

=========  ========  ========  ====  =======
Build      Clusters  Sets      Ways  Tracker
=========  ========  ========  ====  =======
``min``    2         256       4     16
default    6         2,048     8     64
``mid``    9         1,024     8     32
``max``    16        4,096     16    128
=========  ========  ========  ====  =======

A test names its clusters by role, and the roles are taken from the clusters
of the build. The cluster that goes silent or is fenced is always the last
one, and other roles fold onto the remaining clusters, so two roles can share
a cluster in the smallest build. A test whose roles need more distinct
clusters than the build has fails at once with the number it needs. This
applies to most outcome table tests, which need four clusters, and to the
throughput and stale-bit measurements, which need six. Such runs are not
listed.

``make regress`` runs ``dv/tests/regress.list`` outside CI, in both
simulators. It sweeps seeds 1 to 10 of ``random_mix``, ``sf_victim``,
``scrub_crossing``, the four ``fault_`` tests and ``hang_one_set_owned`` at
every build, and of ``throughput`` at the default, middle and largest builds.
A seed that fails and is then fixed joins ``dv/tests/top.list``. A test or
run listed in ``dv/tests/known_fail.list`` is reported with its reason and
does not fail the test run.

3.2 Misbehaving clusters
------------------------

The ``fault_`` tests draw one or two misbehaving clusters from the seed (one
in the smallest build) while the others run the random mix of
``random_mix`` over 96 lines with the scrubber on and a memory latency of 16
to 40 cycles, so that a read outlives the duplicate sent right behind it.
The timeout is 256 cycles in ``fault_fatal`` and ``fault_mix`` and the reset
value elsewhere. After an error 8 a cluster sends MakeInvalid for the line,
as software would, which keeps the rate of poison entries below the rate at
which the test drains the log.

The checks below are added to those of section 2.

* Every response and data value that a healthy cluster sees is checked by
  the reference model, and every healthy request completes.
* A refused request gets its error code and a log entry of source 0 or 1
  with its cluster, transaction ID and line. The live transaction of a
  duplicate ID completes normally.
* A refused SRSP or WDAT flit gets a log entry of source 3, 4 or 5 with its
  cluster, tracker index and flit header, and the transaction it belongs to
  completes without a fence.
* A cluster is fenced only after it missed a wait, and within the timeout
  plus 16 cycles of the first wait it missed, as seen at its ports. Each
  fence gives a fence entry whose identifier names the wait, at least one
  timeout entry, ``IRQ_STATUS.FENCE``, the interrupt and the coherency state
  FENCED. The cluster is then unfenced and joins again.
* A line whose snoop data was held back dirty answers error 8 until
  MakeInvalid.
* Every log entry matches a fault or an allowed event (poison, set full,
  flits of a fenced cluster), and every entry that a fault requires is
  found by the end of the run. The log may overflow when requests that
  waited behind a fenced owner meet its poison together, faster than the log
  drains. ``CNT_FENCES`` equals the fences seen, and ``CNT_ERRORS`` equals
  the entries seen, or exceeds them after an overflow.

Entries whose identifier or SYND1 differ from section 13 are counted and
fail the run at its end, so that the other checks still run. A flit sent to
a cluster in the cycle its ``coh_ack`` fell for a fence is reported the same
way.

3.3 Measurements
----------------

Four tests measure a target of the specification and print one line that can
be searched in the log. Each fails when its target is missed. ``make measure``
runs them in the four-state simulator with a limit of its own
(``MEASURE_TIMEOUT``, 1,800 s), because the stale-bit measurement is longer
than a per-landing test may take. The test list runs ``stale_bits_short`` in
its place. The tests and the lines that they print are listed below.

====================  =========================================  ==========================  ========
Test                  Line printed                               Target                      Section
====================  =========================================  ==========================  ========
``miss_latency``      ``MISS_LATENCY <n>``                       at most 6 cycles            14
``throughput``        ``THROUGHPUT <x> lines per cycle``         at least 0.425              14
``silent_cluster``    ``FENCE_CYCLES <n>``                       at most 4,096 cycles        14
``stale_bits``        ``STALE_PCT <x>``                          under 10                    1
``stale_bits_short``  ``STALE_PCT <x>``                          under 10                    1
====================  =========================================  ==========================  ========

The throughput test runs six clusters with random reads, stores and
write-backs, no maintenance, and a memory latency fixed at 40 cycles. After
2,000 cycles of warm-up it counts, over 5,000 cycles, the beats that leave the
home's data buffers: DAT beats to the clusters and W beats accepted by memory.
Snoop data forwarded to a requester therefore counts once, and write data that
the home drops does not count.

The silent-cluster test makes the last cluster own four lines outside the
random pool, then silences it and has the other clusters read those lines.
The fence time is counted from the cycle in which the cluster goes silent.

The stale-bit test runs six clusters, each with a cache of 2,048 lines (a
quarter of 512 KB of L2 in 64-byte lines), on a pool of twice their combined
capacity spread evenly over every set (12 lines a set at the default build).
Each cluster has a request chance of 30% per cycle, sends no maintenance and
drops 30% of its clean lines silently. The scrubber probes once every 16
cycles, so one walk over 2,048 sets takes 32,768 cycles. After two walks, the
test samples the snoop filter every 1,024 cycles for another two walks. A
presence bit is stale when its cluster holds no copy of the line and has no
request outstanding for it, and the figure is the sum of stale bits over the
sum of valid entries across the samples. The test also prints the figure of
each walk and the probe and clear counters, and fails if the scrubber cleared
nothing. ``stale_bits_short`` is the same run with one walk sampled.
``stale_bits_stress`` runs caches of 64 lines on a pool of 1,024 lines in 256
sets and samples every 256 cycles. With 384 lines cached in a snoop filter of
16,384 entries, most entries are stale by construction, so its figure is
reported and the run is a known failure.

These are the only tests that read the design's state: one task copies the
entry arrays of the snoop filter from the storage of their RAM tiles, read
only, and decodes them with the entry format of the package.

3.4 Review cases
----------------

The review cases of the snoop filter pipeline name cycles of the pipeline,
which the ports do not control. Each test sends the two requests of its case
to one set from two clusters, sweeps the gap between them over a few cycles,
and checks the outcome through later requests and the testbench invariants.
Exact cycle placement inside the pipeline is not controlled from the ports,
so a passing run shows that the pattern was offered, not that each cycle of
the case was hit. The cases are listed below.

==============================  ========================================================
Test                            Stimulus and check
==============================  ========================================================
``case_replay_victim``          A in UQ dirty, the other ways OW. A slow scrub query of
                                the set holds a ReadShared of A and a ReadShared of B,
                                and both are woken when it ends. A must read the
                                value last written, with a clean grant.
``case_sfpipe_bypass_gap``      ReadShared of A and of B on an empty set, 0 to 5
                                cycles apart, with and without the scrubber. Each
                                line is then read by the other cluster and must
                                snoop its holder.
``case_sfpipe_claim_window``    A in SC with one sharer, the other ways OW. ReadShared
                                of B and of A from two clusters, up to 4 cycles apart
                                in either order. A ReadUnique of A must then leave no
                                other copy.
``case_sfpipe_pinned_window``   one usable way, the others poisoned by a fenced owner.
                                ReadShared of A and of B, 0 to 5 cycles apart, with
                                the scrubber at its highest rate. Both are served, and
                                the holder of A is still snooped.
==============================  ========================================================

The plusargs below help to debug a failing run and are not used by the test
list.

=======================  =====================================================================
Plusarg                  Effect
=======================  =====================================================================
``+trace_line=HEX``      prints every request, snoop, response and memory access of one line
``+keep_going``          reports up to 20 failed checks before the run ends
``+owner_cmo=0``         random traffic sends no maintenance request from an O line
``+mem_latency=N``       fixes the memory latency at N cycles
=======================  =====================================================================

3.5 Containment, interrupts and parallel data
---------------------------------------------

The tests below check that a faulty cluster or memory stays contained, that
the interrupt follows its causes, and that read data can leave for several
clusters in one cycle. They use the ports and registers only.

===============================  ===========================================================  ==============
Test                             Stimulus and check                                           Section
===============================  ===========================================================  ==============
``memory_errors``                RRESP SLVERR on a read gives error 9 and removes the         8.3, 9.2, 13
                                 reader's bit. A CleanShared behind a write-back whose
                                 BRESP is SLVERR gets error 9. Both are logged, and
                                 ``hn_soc_irq`` follows ``IRQ_STATUS`` and its enables.
``memory_error_line``            word 1 of the memory read error entry holds the line         13.1
``dat_all_clusters``             every cluster reads a neighbour's dirty line, or a line      6.3
                                 from memory, in the same cycle
``owner_invalid_wb``             the owner of an OW line sends write-back data marked         6.4, 8.3
                                 invalid: no memory write, a bad write data entry with
                                 error 8, no fence, error 8 for later reads until
                                 MakeInvalid. From the owner of a UQ line the data is only
                                 dropped.
``snoop_wait``                   twelve directed rounds with no other work in the home:       7.4
                                 the owner of a line is snooped for a ReadShared, the owner
                                 has spent its only SNP credit and keeps the return back
                                 for 20 to 97 cycles, or a sharer is snooped beside an owner
                                 with no SNP credit left. Each snoop must reach its cluster
                                 within 10 cycles of the request on REQ plus the SNP flits
                                 to that cluster and the cycles without its SNP credit in
                                 between, and no cluster is fenced.
``case_poison_full_set``         a miss in a set whose ways are all poisoned moves the        8.3, 9.4, 13
                                 lowest poisoned way into the lost-line table and is
                                 served. The moved line answers error 8 until MakeInvalid.
``lost_table_full``              sixteen moves fill the table, the next miss gets error 10    8.3, 9.2, 13
                                 with a set-full entry naming the set, and a register
                                 clear makes room for one more move
``lost_readout``                 software reads out and clears the table with the scrubber    9.4, 13
                                 on until it is empty and the filter holds no poison. Every
                                 line that the fenced cluster owned is seen once.
``rule_owner_clean_data``        the owner of an OW line sends its write-back data marked     8.3
                                 clean while it holds the line O: one memory write of the
                                 owner's value, nothing logged, and a later reader gets
                                 that value with SC
``rule_memory_error_cluster``    a read error names the requester, and write errors name      13.1
                                 the writer of a write-back and the snooped owner whose
                                 data a CleanShared or CleanInvalid flushed
``rule_fenced_unique_grant``     a requester with a unique grant is fenced without sending    9.4
                                 CompAck, after its CompAck, and in twelve rounds whose
                                 fence sweeps across the CompAck. A line granted unique is
                                 poisoned every time, and one not granted is not.
``rule_fence_stops_flits``       the last cluster gives one credit a channel and returns      5.3, 9.4, 10
                                 them slowly, and is fenced six times with flits waiting.
                                 No flit or credit reaches a cluster in a cycle in which its
                                 ``coh_ack`` is low, and all traffic completes after the
                                 last join without another fence.
``case_sfpipe_move_claim``       a read of a poisoned line of a set sent with a miss that     8.3, 11
                                 moves a way of the set into the lost-line table, one
                                 round per set. The read gets error 8 every time.
``dat_credit_release``           every cluster grants one DAT credit and holds its return     5.3
                                 back, then all return in one cycle: the held second beats
                                 leave together, six clusters in one cycle
``dat_held_fence``               the last cluster keeps its one DAT credit back until the     9.3, 9.4
                                 credit wait fences it: the held beat is dropped, another
                                 cluster reads the line, and the cluster rejoins and runs
                                 traffic
``case_fence_owner_update``      a requester reads lines whose owner dropped them silently,   9.4
                                 back to back, until it is fenced for a missed snoop: a
                                 later read gets error 8
``case_fence_victim_owner``      other clusters miss in sets whose every way the faulty       8.4, 9.4
                                 cluster holds E, until its fence: each owned victim is
                                 poisoned
``owner_clean_wb``               the owner of an OW line sends write-back data marked clean:  8.3
                                 one memory write, nothing logged
``memory_error_cluster``         read error of the last cluster, write-back error of cluster  13.1
                                 1 and a flush error of a snooped owner: each entry names
                                 that cluster
``fence_before_ack``             a requester with a unique grant withholds CompAck and is     9.4
                                 fenced for it: the line is poisoned
``fence_after_ack``              a requester with a unique grant sends CompAck and is fenced  9.4
                                 for another snoop: the line is poisoned
``fence_flits_rejoin``           each round aims at a channel that has not yet had a flit     9.4, 10
                                 stopped in the fence cycle. A stream of read data or of
                                 CleanShared Comps runs across the fence, or a backlog of
                                 snoops is released just before it is due, and each round
                                 of a channel moves the unanswered snoop one cycle later.
                                 Rounds go on until SNP, RSP and DAT have each been reached,
                                 within 300,000 cycles, and each ends with a rejoin and
                                 random traffic with no second fence.
``snoop_wait_ports``             the bound of 7.4 checked from the REQ flit to the SNP flit   7.4
                                 at the ports
``snoop_withhold_traffic``       one cluster keeps its SNP credits back in stretches of 256   7.4, 9.3
                                 to 640 cycles while the others run the random mix on lines
                                 of sets that it never uses. Phases with and without the
                                 stretches alternate on the same pools and operation counts,
                                 and the snoop waits of the other clusters must meet the
                                 limits of 7.4. No cluster is fenced. Default and mid
                                 builds, since the min build has two clusters.
``leave_snoop_pending``          a cluster leaves while a snoop to it is unanswered: coh_ack  10
                                 stays high until the answer, and no healthy read gets error
                                 8
``leave_queued_write_back``      a cluster leaves with a WriteBack queued in its request      10
                                 FIFO behind a full tracker: the WriteBack is answered
                                 before coh_ack falls and its data is written
``leave_register_write_back``    a cluster leaves with a WriteBack in the admission           10
                                 register: its data is written, and a later read returns it
``leave_query_pending``          a scrub query reaches a leaving cluster after coh_req fell   10
                                 and is answered after the leave walk: coh_ack stays high
                                 until the answer
``leave_snoop_data``             a leaving cluster answers a ReadUnique's snoop with dirty    10
                                 data and sends the beats after the answer: coh_ack stays
                                 high until the data, and the reader gets UD with it
``fence_ack_window_unique``      a requester is fenced for a snoop of another line that it    9.4, 11
                                 leaves unanswered, the fence aimed at every cycle from 1 to
                                 14 after the CompAck of its ReadUnique, before the tracker
                                 entry retires: the line is poisoned each time, and exact
                                 reads after MakeInvalid show no bit of the fenced cluster
``fence_ack_window_shared``      the same sweep for a ReadShared granted SC with the dirty    9.4, 11
                                 data of an owner: the owner keeps O, and its Upgrade after
                                 the fence snoops nobody
``fence_ack_window_shared_uc``   the same sweep for a ReadShared of a line nobody holds,      9.4, 11
                                 granted UC: the line is poisoned each time
``fence_collected_write_error``  a requester is fenced while its ReadUnique waits for the     9.4, 11, 13.1
                                 owner's dirty snoop data, and the memory write of that data
                                 gets SLVERR: a memory write entry naming the owner and the
                                 tracker index, ``IRQ_STATUS.MEM_WRITE``, error 8 or memory
                                 data for later reads, and memory data after MakeInvalid
``leave_walk_read_unique``       a cluster leaves after dropping a UQ line silently, and a    8.2, 10
                                 ReadUnique of another cluster snoops it before the walk
                                 reaches the set and is answered after the walk: UC, coh_ack
                                 falls after the answer, nothing logged, no fence, and exact
                                 reads after the leaver joins again
``leave_walk_upgrade``           the same for an Upgrade by the owner of an OW line whose     8.2, 10
                                 sharer leaves: Comp UD
``leave_walk_write_back``        the owner of an OW line writes it back while its sharer      8.2, 10
                                 leaves, and its data is held until the walk has ended: the
                                 data is written and a later read gets UC with no snoop
``leave_walk_make_invalid``      the ``leave_walk_read_unique`` case for MakeInvalid          8.2, 10
``leave_walk_clean_shared``      the ``leave_walk_read_unique`` case for CleanShared          8.2, 10
``leave_walk_clean_invalid``     the ``leave_walk_read_unique`` case for CleanInvalid         8.2, 10
``leave_walk_victim``            the leaver holds every way of a set, and a miss of another   8.4, 10
                                 cluster back-invalidates one of them across the walk: the
                                 miss gets UC, and the old lines read UC with no snoop
``leave_walk_scrub_move``        a scrub probe moves a poisoned OW line into the lost-line    8.1, 9.4, 10
                                 table and back-invalidates its sharer, which then leaves
                                 with the snoop unanswered: coh_ack falls after the answer,
                                 the table names the fenced owner, and the line answers
                                 error 8 until MakeInvalid
``leave_error_queue``            a cluster keeps its RSP credits back, fills its error        9.1, 10
                                 queue and REQ buffer with nine requests of bad parity and
                                 lowers ``coh_req``, holding the credits for 300 cycles in
                                 one round and none in the other, then joins again as soon
                                 as ``coh_ack`` falls. ``coh_ack`` stays high until the last
                                 answer, each request gets exactly one error 1 before it
                                 falls, none comes after the rejoin, reads of the new
                                 membership get data, and nine ingress entries mark no
                                 dropped answer.
``leave_error_queue_fence``      the same leave with the RSP credits kept back for good and   9.1, 9.3, 9.4
                                 a timeout of 256: the credit wait fences the cluster within
                                 the timeout of the fall of ``coh_req``, one answer comes
                                 before, none after the unfence and rejoin, and the log has
                                 five ingress entries (the four requests still in the input
                                 buffer are discarded), then a timeout and a fence entry
                                 naming a downstream credit
``leave_race_*``                 the ``leave_walk_*`` cases for ReadUnique, Upgrade,          8.2, 8.4, 10
                                 write-back, MakeInvalid, CleanShared, CleanInvalid and a
                                 victim, each in 25 rounds that move the leaver's answer,
                                 or the held write-back data, from 40 cycles before the end
                                 of the walk to 8 after it in steps of 2. No request ends
                                 before the answer it waits for, and every round is checked
                                 as its ``leave_walk_*`` case. They run at the smallest
                                 build, where a walk takes 256 cycles.
``leave_read_unique_dirty``      a cluster sends a ReadUnique of a line that another holds M  9.4, 10, 13.1
                                 and lowers ``coh_req`` before the snoop is answered. Beat 0
                                 of the CompData UD reaches it with ``coh_req`` low,
                                 ``coh_ack`` is low in the next cycle and beat 1 never
                                 comes. The log holds one fence entry whose identifier is
                                 0x008 (bit 11 of word 0 alone) and no timeout entry. A
                                 later ReadShared gets error 8 and a poison entry, and after
                                 a MakeInvalid memory's value UC.
``fence_readshared_owner_o``     a ReadShared takes the owner's dirty data while the owner    9.4, 12
                                 keeps O, and the requester withholds CompAck: one AXI write
                                 of the line after the fence and none before, memory then
                                 equal to the owner's copy, the owner still O, a later
                                 ReadShared snooped to it with no write, and a second write
                                 at the owner's write-back. Nothing is poisoned.
``fence_sharer_write_back``      a sharer of an SC line and of an OW line gets the write      9.4
                                 grants of its two WriteBackFulls and sends no data: one
                                 fence for write data, the other sharer keeps S and the
                                 owner O, later ReadShareds get memory's value and the
                                 owner's data SC, and the log has no poison entry.
``fence_two_at_once``            two clusters each read a line that the other holds dirty     9.4, 13
                                 and answer no snoop, so both are fenced in one cycle:
                                 ``CNT_FENCES`` counts two, and each cluster has its fence
                                 entry
``log_refusals``                 up to four clusters have REQ, SRSP and WDAT flits refused    13, 13.1
                                 in the same cycles, back to back and spaced by the slot
                                 gap, with the log empty at the start of each round: every
                                 entry that the slot gap guarantees is logged with its exact
                                 fields, ``CNT_SYND_DROPS`` equals the refusals not logged,
                                 ``CNT_ERRORS`` equals the entries logged, and a write
                                 clears ``CNT_SYND_DROPS``
``log_fence_comp_ack``           a cluster takes the CompData of a ReadShared and sends no    13.1
                                 CompAck (``TIMEOUT`` 64): its timeout entry and then its
                                 fence entry, both with error 0, identifier 0x002 and the
                                 line in word 1
``log_fence_snoop``              a cluster leaves the snoop of a line it holds M unanswered:  9.3, 13.1
                                 the snoop engine's timeout entry carries the tracker index
                                 of the SNP flit and the line, the fence entry 0x001 and the
                                 line, and no other entry of the cluster is logged
``log_fence_snp_credit``         a cluster grants no SNP credit and a SnpInvalid of a line    9.3, 13.1
                                 it shares waits for one (``TIMEOUT`` 128): exactly a
                                 timeout and a fence entry, both 0x004 with the line
``log_fence_waits``              a cluster is fenced in turn for a DAT credit, an RSP credit  9.3, 13.1
                                 and the data of a granted write-back, and joins again after
                                 each: timeout and fence entries with 0x004, 0x004 and
                                 0x002 and the line of the wait
``log_fence_refused_rsp``        F keeps its RSP credits back after four and sends six        9.1, 9.3, 13.1
                                 requests that are refused with error 2, so only error
                                 responses wait for an RSP credit: word 1 of its timeout
                                 and fence entries holds the line of one of the two
                                 waiting error responses
``log_probe_parity``             one request of F refused for header parity, its error        9.1, 9.3, 13.1
                                 response waiting for an RSP credit: timeout and fence
                                 entries with 0x004 and the request's line
``log_probe_offset``             as ``log_probe_parity``, refused for a nonzero offset        9.1, 13.1
``log_probe_quarter``            as ``log_probe_parity``, for an address of another quarter   9.1, 13.1
``log_probe_no_credit``          as ``log_probe_parity``, for a request sent without a REQ    9.1, 13.1
                                 credit
``log_probe_dup_id``             as ``log_probe_parity``, for a duplicate ID of a live read   9.1, 13.1
``log_probe_error_order``        three refused requests 80 cycles apart: the line of one of   9.3, 13.1
                                 the three
``log_probe_error_then_comp``    an error response and, 120 cycles later, the Comp of a       9.3, 13.1
                                 CleanShared wait for RSP credits: either line
``log_probe_comp_then_error``    as ``log_probe_error_then_comp``, in the other order         9.3, 13.1
``log_probe_error_beside_comp``  as ``log_probe_error_then_comp``, sent in one cycle          9.3, 13.1
``log_probe_error_then_dat``     an error response waits for an RSP credit and, 120 cycles    9.3, 13.1
                                 later, a CompData for DAT credits: the error's line
``log_probe_dat_then_error``     as ``log_probe_error_then_dat``, in the other order: the     9.3, 13.1
                                 read's line
``log_probe_illegal``            an error 7 response waits for an RSP credit: its line        9.3, 13.1
``log_probe_write_grant``        the write grant of a WriteBackFull waits for an RSP credit:  9.3, 13.1
                                 its line, with 0x004 or 0x006
``log_probe_two_errors``         two clusters are fenced in one window, each for an error     9.3, 13.1
                                 response's RSP credit wait: each cluster's entries carry
                                 its own line
``log_probe_error_and_comp``     as ``log_probe_two_errors``, with a Comp waiting at one      9.3, 13.1
                                 cluster
``log_fence_credit_ud``          a UD grant of F leaves on DAT or RSP within ten cycles       9.3, 13.1
                                 before an RSP or DAT credit wait of another line times out
                                 (``TIMEOUT`` 64): timeout and fence entries with 0x004 and
                                 the line of the wait
``log_fence_same_tick``          a snoop or CompAck wait and an RSP credit wait of F time     9.3, 13.1
                                 out in one tick (``TIMEOUT`` 1,024): the fence unit's
                                 entries carry both bits
``log_tick_ack_mid``             F's CompAck wait and the RSP credit wait of an error         9.3, 13.1
                                 response start in one cycle in the middle of a tick
                                 interval (``TIMEOUT`` 1,024): timeout and fence entries
                                 with 0x006 and the line of one of the waits
``log_tick_ack_late``            as ``log_tick_ack_mid``, 30 cycles before the next tick      9.3, 13.1
``log_tick_ack_early``           as ``log_tick_ack_mid``, 34 cycles after a tick              9.3, 13.1
``log_tick_ack_apart``           as ``log_tick_ack_mid`` with the credit wait a tick later:   9.3, 13.1
                                 0x002 and the read's line
``log_tick_snoop``               F leaves a SnpInvalid unanswered and sends a refused         9.3, 13.1
                                 request in the cycle the snoop arrives: fence entry 0x005,
                                 and the snoop engine's own timeout entry
``log_tick_write_data``          F sends no data after a write grant and a refused request    9.3, 13.1
                                 in the grant's cycle: 0x006
``log_tick_dat_credit``          F's CompAck wait and a CompData's DAT credit wait time out   9.3, 13.1
                                 in one tick: 0x006
``log_tick_probe_*``             twelve probes pair or join snoop answer, CompAck, write     9.3, 13.1
                                 data, snoop data and RSP, DAT or SNP credit waits of F at
                                 chosen cycles of one tick interval (middle, both edges,
                                 the tick cycle, a tick apart, the smallest ``TIMEOUT``,
                                 two clusters): the bits and line of both fence unit
                                 entries, the snoop engine's own entry, and every entry
                                 made logged or counted in ``CNT_SYND_DROPS``
``ack_before_timeout``           F sends a held CompAck 1 to 4 cycles before the tick at      9.3
                                 which its wait would time out: no fence, no entry, and
                                 another cluster reads the line without error
``wdat_before_timeout``          as ``ack_before_timeout`` for the data of a write-back       9.3, 9.4
``log_bad_wdat_line``            F sends the data of a write-back that is not written twice,  13.1
                                 with the log idle and busy and another cluster's read
                                 taking the freed entry: the tracker's entry carries the
                                 write-back's line
``log_bad_comp_ack``             CompAcks that the tracker does not expect of the sender, to  13.1
                                 a free index, to another cluster's read awaiting CompAck
                                 and to its write-back awaiting data: error 7, the flit's
                                 index, and the entry's line or 0
``scrub_rate_traffic``           two clusters send reads, write-backs and maintenance at a    13
                                 chance of 0.25 a cycle on 200 lines in 60 sets while the
                                 scrubber runs 1,000 intervals of 16 cycles: fewer than half
                                 of the probes are deferred, and ``CNT_PROBES`` less
                                 ``CNT_DEFERRED`` is within 5 below and 1 above the number
                                 of intervals
``scrub_rate_busy``              as ``scrub_rate_traffic``, with a request whenever one may   13
                                 go and snoops answered after up to 60 cycles
===============================  ===========================================================  ==============

The cluster model has six knobs for these tests: ``wb_data_invalid`` and
``wb_data_clean`` mark write-back data invalid or clean while the line is
still held dirty, and ``snp_credits_held`` keeps SNP credits back without
touching RSP and DAT. ``answer_lag`` and ``data_lag`` delay the SRSP flit and the
WDAT beats of a snoop answer by a number of cycles after the answer is decided.
``wb_shared_on`` lets a cluster send WriteBackFull for a line that it holds S.

3.6 Tracker retry cases
-----------------------

The tracker's own testbench, ``tb_cghn_tracker``, stands in for the snoop
filter, the snoop engine, the memory port, the fence unit and the scrubber,
and forces snoop filter decisions where a case needs them. Its case
``case_retry_scrub`` checks how a retried lookup is resolved, as given in
sections 5 and 5.2 of the Microarchitecture, through the lookup ops, snoops,
memory requests and responses that the tracker sends. The two parts of the
case are listed below.

==================  ============================================================
Part                Stimulus and check
==================  ============================================================
no lock             A lookup is retried with no claiming entry and no scrub lock
                    of its set. It must look up again within 8 cycles of the
                    retry decision, before any entry retires.
scrub lock          A scrub probe of the set is taken with the admission
                    register empty, and a lookup of the set follows two cycles
                    later, before the scrub entry exists. The lookup is retried,
                    and its retry resolves with the scrub entry live. For 40
                    cycles after the retry no lookup, snoop, memory request or
                    response of its line may leave, and ten requests of other
                    sets waiting at admission must look up in ten consecutive
                    cycles. After the scrub ends the line must look up exactly
                    once more, within 16 cycles.
==================  ============================================================

3.7 Fault outcome rules
-----------------------

The tests below pin one outcome where a fault could be read two ways. Each
runs at the default and smallest builds. The fault tests of section 3.2
check the same rules in random traffic: a fence entry names write data alone
for missing snoop data, dirty write data of a non-owner gives one illegal
entry with its transaction ID and line, no ingress entry marks a dropped
error response, and every fence walk ends within 16 cycles a set of its
start. A fenced cluster's unique grant that was seen at its port, or its
ReadUnique or Upgrade whose memory read or snoop was seen with no other
request on the line, must leave the line poisoned. A request that the ports
show undecided at the fence must be discarded and poison nothing (section
3.8). For its other requests the ports do not show whether the home had
decided them, so either outcome passes.

===============================  ===========================================================  ==============
Test                             Stimulus and check                                           Section
===============================  ===========================================================  ==============
``case_spec_undelivered_grant``  the last cluster keeps its one DAT credit back. A UC grant   9.4, 11
                                 whose first beat left, a ReadUnique served from memory and
                                 one served by a dirty owner, both held in the home, are
                                 poisoned by the credit fence. A held SC grant is not.
``case_spec_snoop_data_wait``    an owner answers a snoop with data and sends none, dirty     9.3, 13.1
                                 and clean: a timeout entry and a fence entry that name
                                 write data alone. An owner that never answers gets a fence
                                 entry naming the snoop.
``case_spec_nonowner_dirty``     a sharer of an SC line writes back dirty data, beside        8.3, 9.1
                                 another sharer and alone: write grant, one illegal entry
                                 with its transaction ID and line, no bad write data entry,
                                 memory unchanged
``case_spec_error_queue``        the last cluster keeps its one RSP credit back for 300       9.1, 13
                                 cycles while it sends twelve requests with bad parity:
                                 every request gets error 1, no entry marks a dropped
                                 response, no fence
``case_spec_fence_walk``         a fence on an idle block, then under heavy traffic of the    9.4
                                 others: the walk ends within SF_SETS + 8 cycles, then
                                 within 16 cycles a set
===============================  ===========================================================  ==============

A MakeInvalid whose SnpInvalid reached the port of the line's owner was
decided before that owner's fence, whether or not its own requester had been
fenced, so that fence must not poison the line. This is checked exactly.
Where the owner is fenced while a MakeInvalid of its line is in flight, or
after the requester of one was fenced, and no such snoop was seen, the snoop
may still have been waiting for a SNP credit, so either outcome passes. The
data of a line whose MakeInvalid lost its Comp to a fence is not checked
until the line is written again.

3.8 Undecided requests of a fenced cluster
------------------------------------------

A request of a fenced cluster that had not been decided at the fence is
discarded and leaves its line as it was. The reference model takes a
request as undecided when the ports show one of three waits at the fence
and no memory read or unique grant of it was seen. It waits behind a
transaction of its line from another cluster that was sent 16 cycles
earlier, or whose memory read came before it, and has not been answered. It
needs a way of a set whose every way an older read holds, with that read's
memory read seen and its answer not yet sent. Or it is the only request of
its set, and a SnpCleanInvalid of another line of the set with no request
on it reached a holder after it and is still unanswered. The tests below
run at a timeout of 128 cycles unless stated, with H healthy and F the
cluster fenced.

===========================  ===============================================================  ========
Test                         Stimulus and check                                               Section
===========================  ===============================================================  ========
``undecided_make_invalid``   H and F share line L and H drops it silently. H sends a          9.4, 11
                             ReadUnique of L whose SnpInvalid to F cannot complete, and F a
                             MakeInvalid of L 10 cycles later, which waits behind it. F is
                             fenced, in six rounds, for its SNP credit wait, a CompAck, a
                             DAT credit, an RSP credit, the write data of a granted
                             write-back, and a snoop of another line. H gets UC and keeps L
                             in M, no snoop of L reaches H, and L's data comes back from
                             memory after H's write-back.
``undecided_read_unique``    the same rounds with a ReadUnique of F in place of the           9.4, 11
                             MakeInvalid: L is not poisoned
``undecided_clean_invalid``  the same rounds with a CleanInvalid of F                         9.4, 11
``undecided_way``            smallest build, timeout 256. F takes a CompData and sends no     8.3, 9.4
                             CompAck. H reads one line per way of set S, with memory
                             answering after 2,000 cycles, and F sends a ReadUnique of L in
                             S, which waits for a way. After the fence no line of H is
                             back-invalidated, H keeps every line E, and its ReadShared of
                             L gets memory's data UC.
``undecided_victim``         timeout 256. H holds every way of S unique and answers snoops    8.4, 9.4
                             200 cycles late. F sends a ReadUnique of a new line of S
                             120 cycles after it took a CompData whose CompAck it keeps
                             back, and is fenced while its victim's SnpCleanInvalid waits
                             for H. H's ReadShared of L then gets memory's data UC and no
                             error 8.
===========================  ===============================================================  ========

4 Cover points
==============

The checker samples one cover group, ``cg_events``, with an event of the
cluster models per bin, and holds cover properties on the ports, each of
which counts its hits. At the end of every run the testbench prints
``COVER points <n> of <m>`` and then one line ``COVER <name> <count>`` per
cover point, so that a coverage target can check that each point was hit in
at least one run. The cover points are listed below.

================================  ==============================================================
Cover point                       Meaning
================================  ==============================================================
``EV_READ_SHARED_SC``, ``_UC``    ReadShared granted SC or UC
``EV_READ_UNIQUE_UC``, ``_UD``    ReadUnique granted UC or UD
``EV_UPGRADE_COMP_UC``, ``_UD``   Upgrade answered by Comp UC or UD
``EV_UPGRADE_AS_READ_UNIQUE``     Upgrade answered by CompData
``EV_WB_DIRTY``                   write-back data sent dirty
``EV_WB_CLEAN``                   write-back data sent clean after a snoop
``EV_WB_INVALID``                 write-back data sent invalid after a snoop took the line
``EV_WB_SNOOPED``                 snoop answered from the write-back buffer
``EV_EVICT``                      Evict sent
``EV_SILENT_DROP``                clean line dropped silently
``EV_CLEAN_SHARED``               CleanShared completed
``EV_CLEAN_INVALID``              CleanInvalid completed
``EV_MAKE_INVALID``               MakeInvalid completed
``EV_SNP_*``                      each snoop type received
``EV_SNP_MISS``                   snoop of a line not held (stale presence bit)
``EV_SNP_DIRTY_DATA``             snoop answered with dirty data
``EV_SNP_CLEAN_DATA``             snoop answered with clean data
``EV_SNP_PENDING_READ``           snoop of a line whose read waits for data
``EV_SNP_QUERY_CROSSING``         scrub query of a line with a request outstanding
``EV_BACK_INVALIDATION``          SnpCleanInvalid of a line no cluster requested
``EV_ERR_*``                      each error code received
``EV_FENCE``                      cluster fenced
``EV_LEAVE``, ``EV_JOIN``         cluster left or joined
``EV_CREDIT_STALL``               request held back for want of a REQ credit
``cover_all_joined``              every cluster coherent at once
``cover_snoop_multicast``         snoops to several clusters in one cycle
``cover_dat_all_clusters``        DAT beats to more than two clusters in one cycle
``cover_axi_read_write``          AR and AW valid in one cycle
``cover_axi_rready_low``          the home holds R back
``cover_ack_drop``                ``coh_ack`` falls
``cover_irq``                     the interrupt rises
================================  ==============================================================

The bound checker of the lost-line table (``rtl/assert/cghn_sf_lost_chk.sv``)
holds three unnamed cover properties of its own: a move into the table while
a scrub probe would find no room, a full table, and a MakeInvalid that clears
an entry. They print no ``COVER`` line, but the coverage runs record them, so
the coverage report counts them with the points above.
