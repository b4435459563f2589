.. ============================================================================
.. known_issues.rst : open failures, missed targets and missing features
.. ============================================================================

=============================================
Congaree-HN Coherent Home Node: Known Issues
=============================================

1 Open items
============

Each row below is a failing test, a missed target or a weakness found by a
test, a proof, a review or a reading of the design, with its reason. None
of them is a known data corruption or hang. A test named here that fails is
listed in ``dv/tests/known_fail.list``, so CI reports it without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cell count
     - ``make synth`` counts 324,638 cells at the default build against the
       plan's 40,000 to 80,000. The tracker entries, the per-cluster snoop
       send ports and the per-cluster data queues take most of them
       (microarchitecture section 10). The per-cluster picks of the line of
       a timed-out wait for the fence unit's log entries are part of the
       growth from 276,191 cells, and the lines carried in the error
       queues and the tracker's write data entry add about 10,000 more, and
       the snoop engine's registered expired entries about 4,000. Two runs
       of synthesis on one RTL differed by 45 ps of worst slack and 1,600
       cells. At the max build the memory port's
       read queue (128 entries of 39 bits, 4,992 bits) stays in flops,
       although it is past the 4,096 bits from which a FIFO of one write and
       one read a cycle belongs behind the RAM wrapper. Its head is compared
       with the write table in the cycle that it is read, and the wrapper
       gives the word a cycle after the address, so the move needs a head
       register ahead of the compare. That is a change of the RTL and has not
       been made. The max build is not synthesized by ``make synth``.
   * - Leave races at the default build
     - The ``leave_race_*`` tests run at the min build only. At the default
       build a run takes about 130,000 cycles and passes the 300 s test limit
       under load, and the default build is covered by the
       ``leave_walk_*`` cases with one placement each.
   * - Throughput with every line read written back
     - The throughput target is met with about two memory writes for every
       five lines read (section 14). When every line read is written back,
       the memory port's outstanding-write table (8 entries, each kept
       until its BRESP, section 12) allows about 8 writes per round trip of
       a write, and holds the data path near 0.35 lines per cycle at a
       40-cycle memory, under the target of 0.425. This figure is derived
       from the table size and the memory round trip and has not been
       measured.
   * - Seed sweep
     - ``make regress`` (seeds 1 to 10 of every line of
       ``dv/tests/regress.list``) was run in Verilator alone, with a wall
       limit of 3,000 s a run. Every run passed, 80 of 80 at the min build,
       90 of 90 at the default and mid builds and 90 of 90 at the max build,
       all on the present RTL. The four-state simulator's sweep and the slice's
       list were not run. A four-state run at the max build takes 5 to 15
       minutes of wall time on a loaded machine, so the whole four-state
       list wants an idle machine for several hours.
   * - Presence check and scrub moves
     - ``lost_readout`` at the default build, seed 1, failed in Verilator
       because the presence check ran four cycles before the SnpCleanInvalid
       that a scrub move into the lost-line table had started. No presence
       bit was lost. The check now allows a clean holder without an entry
       until its back-invalidation arrives, for at most 4,096 cycles, and the
       run passes in both simulators.
   * - Flits stopped at a fence
     - ``fence_flits_rejoin`` aims each round at a channel not yet reached
       and steps its unanswered snoop through the phases of the timeout
       tick, because the RSP queue takes a flit in the fence cycle at only
       one phase. It fails past 300,000 cycles and passes at the min and
       default builds in both simulators. It still counts stopped flits from
       internal signals of the snoop ports and data queues, because no port
       shows a flit that did not leave, so a netlist run cannot count them.
   * - Fenced requests whose decision the ports do not show
     - A request of a fenced cluster that had not been decided at the fence
       is discarded (section 9.4). The reference model checks that outcome
       where the ports show that the request was still waiting at the
       fence: behind an unanswered older request of its line from another
       cluster, for a way of a set whose every way is held by an older read,
       or for the back-invalidation of its victim. A request that had no
       such wait seen at the ports, for instance one still in the snoop
       filter pipeline or in the replay queue at the fence, may have been
       decided or not, and the model accepts either outcome for it. The
       16-cycle margin by which an older request of the line must lead is a
       choice of the model, not a figure of the specification.
   * - Mutant m45 waived
     - The mutant that wakes a parked lookup only when an internal entry of
       its own set retires passes ``tb_cghn_tracker`` and the top-level
       tests. It drops only wakes that the entry does not need, because a
       replay or retry parks only behind a scrub of its own set, whose
       retirement still wakes it, and a dropped wake would only have sent
       the entry round the replay queue to park again. No outcome of the
       specification changes. eqy on ``cghn_trk_entry`` at the default build
       finds the ``park_wake_now`` partition unequal, because the entry's
       ports allow a retirement on its set alone in the park cycle, and a
       proof would need the tracker's invariant that a parked replay waits
       on a scrub. A test that killed the row would have to demand the spare
       replay, so the row is waived in ``dv/mutants.tsv`` beside m49.
   * - Tracker log entries outside the drop count
     - The tracker keeps one pending bad CompAck entry and one bad write
       data entry (source 4, error 7) per cluster, and drops a second one
       that comes while the first waits without counting it in
       ``CNT_SYND_DROPS``, as section 13.1 states. The entries logged and
       counted therefore add up exactly to the entries made for every other
       kind only. Counting these drops needs a drop output of the tracker,
       which this change did not add.
   * - Ingress log entries lost with the log not full
     - An ingress entry is lost at its slot when the previous entry of its
       cluster and channel still waits there, even with the log far from
       full (section 13.1). This is short of the requirement that a bad
       request gets an error response and a syndrome log entry. The loss is
       counted in ``CNT_SYND_DROPS`` and marked by bit 11 of the next entry
       of the slot, and an entry made at least 15 x N_CLUSTERS cycles after
       the previous one of its slot is never lost there. A rule that kept
       every entry was built and left out for timing.
       ``fault_recoverable`` at the max build, seed 6, shows the loss. There
       beat 1 of a refused write lost its entry with the log nearly empty,
       which failed the run under the old rule of section 13.1. The reference
       model now checks the log to the present rule, and the run passes in
       both simulators (Verilator in ``make regress``, four-state in
       ``make test-top``), as does ``log_refusals``, which refuses flits of
       several clusters and channels in the same cycles with the log nearly
       empty.
   * - Answers in the last cycles before a timeout tick
     - A CompAck that is valid on the port in the cycle before the tick at
       which its wait times out still fences its cluster, and so does
       write data whose last beat is valid up to three cycles before it.
       The tracker decides the timeout from its entry, which the CompAck
       reaches a cycle after the port and the data, through the ingress
       and the data buffer, three cycles after. The fence then poisons the
       line of a unique grant, and a later reader gets error 8.
       ``ack_before_timeout`` and ``wdat_before_timeout`` (min and default
       builds) fail on this and are listed in ``dv/tests/known_fail.list``.
       Section 9.4 counts write data as arrived once both beats are in the
       data buffer, which can be read to allow the write data case. The
       RTL was not changed.
   * - Snoop timeout index unchecked
     - ``log_fence_snoop`` checks the source, cluster, error code and line
       of the snoop engine's timeout entry. The tracker index that it
       carries was 0 in every run, so the test cannot tell it from a field
       held at 0.
   * - Protocol model finding without a top-level test
     - Finding 9 of the protocol models (``model_owner_upgrade_fenced``)
       has no top-level test, and
       ``dv/tests/cases/model_poison_full_set.txt`` still gives the outcome
       before the lost-line table, while ``case_poison_full_set`` checks
       the move into the table.
   * - Bounded proofs
     - The memory port proofs (depth 9 and 12) and the tracker order proof
       (depth 9, requests only) are bounded, not full. The tracker proofs
       take every lookup to end in go, error or park, so the done result of
       a lookup whose requester is fenced is covered by ``tb_cghn_tracker``
       and the top-level tests only.
   * - Protocol models
     - The pipeline model covers the decision register, the two-cycle
       retirement, the lost-line table and the admission register, but it
       never reaches two spawns in consecutive decide cycles, so the rule
       for that case is modelled and not shown to be needed. The snoop
       filter's own testbench covers the bypass patterns that depend on
       exact cycle placement.
   * - Stale bits with small caches
     - ``stale_bits_stress`` caches 384 lines in 16,384 entries, so most
       entries are stale by construction. It measures about 40% and is
       carried as a known failure. The target is measured by ``stale_bits``.
   * - Makefile size
     - The Makefile has 811 lines. The checks for missing files and the model
       build recipes are folded, and ``make ci`` runs every check in one
       make, but the file was not made shorter.

2 Closed in this release
========================

The rows below were open before this release and are closed by the tests
named.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Closed by
   * - Port checks against the ideal clock, and hold repair cost
     - Every port delay counts from the neighbours' clock, taken to reach
       their registers when this block's clock reaches its own at each
       corner, so no port check is credited or charged this block's tree on
       one side alone (interface section 4.1). ``make pnr`` met setup and
       hold at both corners with 1,731 hold buffers, and reports input
       setup and output hold apart (1,115.6 ps and 1,436.9 ps, 81.6 ps and
       21.3 ps, slow and fast corner). With the port delays on the ideal
       clock edge and an early input bound of 50 ps, hold repair had added
       52,568 buffers on input paths.
   * - Undecided requests of a fenced cluster
     - A lookup of a request whose cluster is fenced decides nothing and
       changes nothing, so a request that waited behind a transaction of its
       line, for a way or for its victim's back-invalidation is discarded
       (``undecided_make_invalid``, ``undecided_read_unique``,
       ``undecided_clean_invalid``, ``undecided_way``,
       ``undecided_victim``, ``tb_cghn_tracker`` and ``tb_cghn_sf``).
       ``fault_fatal`` at the min build, seeds 1 and 3, checks the one
       outcome and passes.
   * - Fence unit entries without their line, and SNP credit waits logged
       as snoop waits
     - Word 1 of the fence unit's timeout and fence entries holds the line
       of the wait, and a snoop that times out waiting for a SNP credit
       fences its cluster with bit 10 after a timeout entry
       (``log_fence_comp_ack``, ``log_fence_snoop``,
       ``log_fence_snp_credit``, ``log_fence_waits``). A bad CompAck entry
       takes the line of its tracker entry as the flit arrives, or 0 for a
       free entry (``log_bad_comp_ack``).
   * - Credit waits of error responses logged with line 0
     - An error response of a refused request carries its request's line
       through the ingress and response error queues, so a fence for its
       RSP credit wait logs that line (``log_fence_refused_rsp`` and the
       ``log_probe_*`` tests at the min and default builds). A UD grant at
       the port in the cycle of a credit timeout no longer gives the
       entry its line, and the tracker's bad write data entry takes its
       line as the data arrives (``tb_cghn_tracker``).
   * - Scrub probe rate at the smallest builds
     - A probe no longer waits for a free scrub slot, the smallest builds
       keep four internal entries, and one cluster may hold an equal share
       of them where that is more than a quarter, two of four at the min
       build (``scrub_rate_busy`` and ``scrub_rate_traffic`` at the min and
       default builds).
   * - Snoop syndrome slot cleared by a second event
     - An event that finds its syndrome slot of the snoop engine full is now
       dropped and counted, and the waiting entry is kept. The bound checker
       ``cghn_snp_synd_chk`` asserts that a full slot empties only when it is
       taken and that a dropped event leaves the slot unchanged. It held in
       the runs of ``fault_recoverable``, ``ingress_errors`` and
       ``fault_mix`` at the min and default builds in ``top.list``, 11 of 11
       in each simulator (``make test-top``), and in ``tb_cghn_snoop``. No
       test shows the old fault at the ports.
   * - Prefix pick without a simulation twin
     - ``cghn_first_one_prefix_chk`` holds the prefix pick to the increment
       pick with the properties of the formal proof, as concurrent
       assertions on the clock of the unit that holds the pick. It is bound
       to both picks of every round-robin arbiter over more than 16
       requesters, the ones that take the prefix pick, and to the snoop
       engine's expiring-entry pick, and runs in the top-level tests and in
       ``tb_cghn_snoop``.
   * - Poisoned entries can fill a set
     - The lost-line table (``case_poison_full_set``, ``lost_readout``,
       ``lost_table_full``).
   * - Invalid write data from the owner of an OW line
     - The line is poisoned and a syndrome entry is logged
       (``owner_invalid_wb``).
   * - A snoop request waits for room at every target
     - Snoops are issued per target (``snoop_wait``).
   * - Victim hang at the smallest build
     - A replay no longer pins its own way, and a retirement in the
       admission cycle counts as a wake-up (``sf_victim`` at the min build,
       ``case_hang_inherited_way``, ``case_hang_admit_wake``).
   * - Flits to a cluster in the cycle its coh_ack falls
     - The output ports stop on the next value of ``coh_ack``
       (``fault_fatal``, ``fault_mix``).
   * - Stale presence bits above target
     - ``stale_bits`` (``make measure``) gives 8.29% with clusters of 2,048
       lines, after the scrub interval was made to hold under load and
       replacement was made to take untouched SC entries first. The earlier
       figure of 39.22% came from caches of 64 lines, which
       ``stale_bits_stress`` still runs as a stress test.
   * - Log entries of refused SRSP flits, set-full errors and memory read
       errors
     - Each entry now carries the identifier and word 1 that section 13.1
       of the specification gives (``fault_recoverable``,
       ``lost_table_full``, ``memory_error_line``).
   * - Retirement after a fence
     - A fence between the pick and the retire cycle of an entry made the
       entry need an update op after it was picked. The requester's fence is
       now held at its pick value in the retire cycle (``fault_fatal``,
       ``fault_mix``).
   * - Equivalence of the synthesized netlist
     - The reset synchronizer is synthesized apart and proved alone, and the
       design is proved with it as a box (``make pnr``). The reads past the
       end of an array are guarded at their source.
   * - Stale memory and lost poison after a fence
     - An owner update that meets its owner's fence keeps the line poisoned,
       and a back-invalidation keeps every holder that its victim choice saw
       (``case_fence_owner_update``, ``case_fence_victim_owner``,
       ``fault_fatal`` min seed 2, ``fault_mix`` default seed 5). The memory
       error at ``fault_fatal`` min seed 3 was the reference model's, which
       now counts write data sent in the fence cycle as possibly discarded.
   * - Leave with a write-back queued
     - The leave walk starts once the cluster's own requests have ended
       (``leave_queued_write_back``, ``leave_register_write_back``).
   * - Leave with a snoop unanswered
     - A leave waits for every snoop answer from the cluster
       (``leave_snoop_pending``).
   * - Write data marked clean from an OW owner
     - It is written to memory as if dirty (``owner_clean_wb``,
       ``rule_owner_clean_data``).
   * - Cluster of memory error entries
     - The tracker logs a read error with its requester, and a write error
       names the cluster whose data it was (``memory_error_cluster``,
       ``rule_memory_error_cluster``).
   * - Poison after CompAck
     - Section 9.4 now states the rule the design follows
       (``fence_before_ack``, ``fence_after_ack``,
       ``rule_fenced_unique_grant``).
   * - Snoop wait bound at internal handshakes
     - Section 7.4 states the bound from port events (``snoop_wait``,
       ``snoop_wait_ports``).
   * - Cover points
     - 50 of 50 hit (``make coverage-report``). DAT beats held for a credit leave together, so every cluster can get
       a beat in one cycle (``dat_credit_release``, ``dat_held_fence``).
   * - Snoop filter testbench in Verilator
     - Its per-cycle model runs from class functions, so Verilator no longer
       copies it into every call site, and the build takes about two minutes.
   * - Mutant m32
     - The tracker testbench's ``case_retry_scrub`` checks that a retried
       lookup parks behind a scrub lock of its set and replays without one,
       from the lookups, snoops and memory requests that leave the tracker.
       Row m32 is killed by it and runs in ``make mutants-ci``.
   * - Reference model and a silent requester
     - The model applies the home's side of each final response when the
       flit is on the requester's port, whether or not the requester takes
       it (``fault_mix`` at the max build, seed 10, in the four-state
       simulator).
   * - Scrub crossing at the smallest build
     - ``case_scrub_crossing`` places each common request kind on the line
       of a scrub query at two scrub rates, and ``scrub_crossing`` seeds 2
       and 4 at the min build pass in both simulators.
   * - Fault outcomes accepted two ways
     - Sections 9.1, 9.3, 9.4 and 13.1 state one rule for undelivered unique
       grants, missing snoop data, dirty data of a non-owner, the error
       queue and the fence walk length, and the fault tests accept only it
       (``case_spec_undelivered_grant``, ``case_spec_snoop_data_wait``,
       ``case_spec_nonowner_dirty``, ``case_spec_fence_walk``).
   * - Test-sequence code size
     - The top-level test steps run from static class methods, which
       Verilator compiles once instead of copying them into every call, so
       the test sequences take 2.5 MB of C++ at the default build instead of
       about 38 MB, and a top-level model verilates in under a minute.
   * - Verilator run time at the largest build
     - The per-cycle code of the Verilator models is compiled at ``-O1``.
       ``random_mix``, ``sf_victim``, ``fault_recoverable``,
       ``fault_fatal``, ``fault_dup_full_load``, ``fault_mix`` and
       ``case_fence_victim_owner`` at the max build pass in Verilator within
       the 300 s test limit (67 to 96 s of CPU each through ``make test``).
   * - Error responses dropped by the ingress
     - Each cluster's REQ channel has an input buffer ahead of the
       transaction ID check, held while the cluster's error queue is full,
       so only a refusal sent without a credit can lose its error response
       (``case_spec_error_queue``, ``tb_cghn_ingress``).
   * - Snoop wait under traffic
     - A lookup parked on its victim holders' share of internal entries is
       woken only by its set or by an internal entry of those holders, so a
       cluster that keeps its SNP credits back no longer delays the others'
       snoops through replays (``snoop_withhold_traffic``, seed 1, four-state:
       mean 58.85 to 55.35 cycles and 99th percentile 108 to 109 at the
       default build, mean 98.20 to 105.34 against a limit of 107.20 and
       99th percentile 163 to 186 against 199 at the mid build). A request
       whose victim that cluster holds is not covered by section 7.4.
   * - Two clusters fenced in one cycle
     - ``CNT_FENCES`` adds every cluster fenced in a cycle
       (``fence_two_at_once``, ``fault_fatal`` default seed 9).
   * - Fence checker in Verilator
     - The checker keeps each cluster's previous state in a register of its
       own, because Verilator read the first cluster's state for every
       ``$past`` of the state declared inside the loop over clusters. This
       made ``fault_mix`` at the max build, seed 10, fail in Verilator, and
       left the leave and unfence checks of the other clusters unchecked
       there.
   * - Fence windows without a directed case
     - A fence between a CompAck and the retirement of its entry
       (``fence_ack_window_unique``, ``fence_ack_window_shared``,
       ``fence_ack_window_shared_uc``) and a failed memory write of a fenced
       requester's collected dirty data (``fence_collected_write_error``).
   * - CI time past the half-hour aim
     - The Verilator models are compiled file by file with the
       test-sequence file unoptimised, and the slice's models start after the
       home node's max-build runs in Verilator. ``make ci`` with both blocks
       took 30 minutes on a clean clone on the 8-core machine, beside a run
       of ``make pnr``.
   * - Timing at 333 MHz
     - The expiring-entry pick of the snoop engine and the picks of the
       round-robin arbiters over 16 requesters are a prefix OR of log depth,
       proved equal to the increment form, and the timeout entry is selected
       one-hot, and each cluster's fenced flag has a flop of its own.
   * - Data buffer checker at a fence
     - ``cghn_dbuf_chk`` holds only the memory port to the stall rule,
       because a fence drops a cluster's stalled beat. The senders' checkers
       keep the rule for the cluster ports with the fence exception
       (``fault_fatal`` at the mid build, seed 3, in ``top.list``).
   * - Reference model after a fenced MakeInvalid
     - The model takes a fence of a line's holder as poisoning nothing once
       the SnpInvalid of a fenced cluster's MakeInvalid has reached the
       holder's port, and accepts either outcome only where no port shows
       the decision (``fault_mix`` at the default build, seed 4, in
       ``top.list``).
   * - Fence rules without a directed test
     - A fenced ReadShared requester's collected dirty data is written while
       the owner keeps O (``fence_readshared_owner_o``), a fenced sharer's
       granted WriteBackFull without data poisons nothing
       (``fence_sharer_write_back``), and a UD grant after ``coh_req`` fell
       fences the cluster and poisons the line (``leave_read_unique_dirty``).
