.. ============================================================================
.. known_issues.rst : open failures, missed targets and missing features
.. ============================================================================

=============================================
Congaree-HN Coherent Home Node: Known Issues
=============================================

1 Open items
============

Each row below is a failing test, a missed target or a weakness found by a
test, a proof, a review or a reading of the design, with its reason. A
release needs every row closed except the weaknesses that are accepted in
writing. The tests named here are listed in ``dv/tests/known_fail.list``,
so CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing at 333 MHz
     - ``make synth`` gives a worst setup slack of -225.5 ps (total -44.5 ns)
       at the slow corner, against -289 ps (total -144 ns) before this
       release. The 20 worst paths that it reports all run from the count of a
       cluster's request FIFO through admission (cluster choice, bank check,
       hazard CAM) into a tracker entry's next state. The first attempt made
       retirement two cycles and registered every result of the snoop filter
       and every counter event, the second picked the admitted cluster and
       the next free entry from registers. On the tracker's own branch the
       worst slack was -129.7 ps, and it grew when the lost-line table and
       the per-target snoop ports were merged.
   * - Cell count
     - ``make synth`` counts about 255,000 cells at the default build
       against the plan's 40,000 to 80,000. The tracker entries, the
       per-cluster snoop send ports and the per-cluster data queues take most
       of them.
   * - Equivalence of the synthesized netlist
     - ``make pnr`` proves the routed netlist equal to the synthesized one
       register by register, but the proof of the synthesized netlist
       against the RTL gives no answer within 1,500 s. About 18 reads past
       the end of an array in the RTL give unknown values, and the output of
       the reset synchronizer clears every register. The same proof, with
       unknown values left free, passed in 4.5 minutes on the design before
       the synchronizer. A unit-by-unit proof is not built.
   * - Hold repair cost
     - The layout meets hold at both corners only after about 84,000 hold
       buffers (11% of the area), most of them on input ports, because the
       port minimum delays do not credit the clock insertion delay of the
       neighbours.
   * - Stale memory after a fence at the smallest build
     - ``fault_fatal`` at the min build, seed 3 (found by ``make regress``),
       ends with memory holding an older value of line 0x000106a4 than the
       last one written, after a misbehaving cluster that held lines was
       fenced. This is a data error. Its cause is not found. The run is in
       the test list as ``fault_fatal.min.3`` and carried as a known
       failure.
   * - Presence bit missing after a lost-line move
     - ``lost_readout`` at the default build, seed 1, fails in Verilator:
       the presence check finds cluster 0 holding line 0x00011087 in S while
       the snoop filter has no entry for it. The same run passes in the
       four-state simulator. The presence check does not yet look at the
       lost-line table or at back-invalidations in flight, so this may be a
       check that runs too early or a real loss of a presence bit, and it is
       treated as a possible coherence fault until the cause is found.
   * - Further sweep failures on the merged design
     - A sweep of the fault tests on the merged design, made before the
       last tracker fix, also saw a read of a poisoned line served without
       error 8 (``fault_fatal`` default seed 5) and a run that did not reach
       its corner (``scrub_crossing`` min seed 2). These seeds are not in the
       test list and were not run again after the last merges.
   * - Seed sweep
     - ``make regress`` passed 40 of 40 runs at the min build and 50 of 50 at
       the default build on the design before the lost-line table, the
       per-target snoops and the two-cycle retirement were merged, and the
       fault tests at the min build on the merged design except the run
       above. The sweep was not run at the mid and max builds, nor again on
       the release design.
   * - Cluster of memory error entries
     - Memory read and write error entries name cluster 0, because the
       memory port does not know the requester, while section 13.1 of the
       specification asks for the cluster concerned. The tests pass only
       because their requester is cluster 0.
   * - Poison after CompAck
     - A reading of the tracker shows that it poisons the line of a fenced
       requester that had a unique grant whether or not its CompAck had
       arrived, while section 9.4 of the specification names only the case
       without a CompAck. The fence walk poisons a line that the cluster
       owned in either case, and whether any outcome differs has not been
       checked by a test.
   * - Specification gaps found by the fault tests
     - The tests accept both readings where the specification is silent:
       whether a unique grant that was decided but never delivered to a
       fenced requester poisons its line, whether missing snoop data is
       logged as a snoop wait or a write-data wait, whether dirty write data
       from a non-owner is logged as an illegal request or as unexpected data,
       the size of the error queue that may drop an error response, and how
       long a fence walk may take (11,000 to 14,000 cycles were seen at the
       default build under traffic).
   * - Snoop wait bound at internal handshakes
     - The bound of section 7.4 counts from the snoop engine's own request
       handshake, which is not a port, so ``snoop_wait`` reads it by a
       hierarchical reference.
   * - Write data marked clean from an OW owner
     - Write data marked clean (not dirty) from the recorded owner of an OW
       line leaves memory stale under an SC entry. Only a misbehaving owner
       can send it, and no test covers it.
   * - Cover points
     - ``cover_dat_all_clusters`` (DAT to more than two clusters in one
       cycle) is never hit, because the data buffer has two read ports and
       DAT beats reach at most two clusters in one cycle
       (``dat_all_clusters`` shows it). The cover point stays, and the
       coverage check carries it as a known failure.
   * - Mutant table
     - Three rows (m19, m21, m29) left the table because their lines were
       rewritten, so 27 rows remain. A new draw needs the Verilator coverage
       data of a full run to pick each row's test and has not been made.
   * - Bounded proofs
     - The memory port proofs (depth 9 and 12) and the tracker order proof
       (depth 8, requests only) are bounded, not full.
   * - Protocol models
     - The three snoop filter pipeline cases of the protocol models depend
       on exact cycle placement, which the ports do not control, so the snoop
       filter's own testbench covers the bypass patterns instead. The
       pipeline model still shows the tracker taking a decision in the decide
       cycle, not two cycles later, and was not rerun after the decision
       register, the two-cycle retirement or the lost-line table were added.
   * - Verilator run time at the largest build
     - ``sf_victim``, ``fault_recoverable`` and ``fault_fatal`` at the max
       build run past the 300 s test limit in Verilator, whose models are
       compiled without C++ optimisation, while they pass in the four-state
       simulator. They are carried as known failures by run name.
   * - Snoop filter testbench in Verilator
     - The Verilator build of ``tb_cghn_sf`` runs past the 2,400 s build
       limit since the decision register, the touched-bit victim order and
       the lost-line table were added, so the testbench runs in the
       four-state simulator only. ``make test`` reports it as a known
       failure (``VL_UNIT_SKIP`` in the Makefile). Its line coverage is
       missing from the merged coverage data.
   * - CI time
     - The last full run of ``make ci`` on a clean clone took over 30
       minutes on a machine shared with other runs, most of it in the
       Verilator builds of the four builds and their runs at the max build,
       against the half-hour aim.

2 Closed in this release
========================

The rows below were open before this release and are closed by the tests
named.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Closed by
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
