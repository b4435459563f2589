.. ============================================================================
.. microarchitecture.rst : Congaree-HN microarchitecture
.. ============================================================================

==================================================
Congaree-HN Coherent Home Node: Microarchitecture
==================================================

1 Structure
===========

The block contains ten units around one transaction tracker. Requests enter
through the ingress checker, are admitted into the tracker, look up the snoop
filter, and are sequenced by the tracker through the snoop engine, the memory
port and the response return. Line data moves only through the data buffer,
which holds one line per tracker entry.

The units and their files are listed below.

=========================  =======================  ==========================================================
Unit                       Top file                 Job
=========================  =======================  ==========================================================
Ingress checker            ``cghn_ingress.sv``      flit registers, REQ input buffers held while the error queue
                                                    is full, header parity, legality, quarter, ID-in-use table,
                                                    request FIFOs, credit return, routing of SRSP and WDAT
Transaction tracker        ``cghn_tracker.sv``      entries, op arbiter, hazard CAM, wait chains, replay queue,
                                                    parking, per-entry sequencing, pinned ways
Snoop filter               ``cghn_sf.sv``           four banks, read-modify-write pipeline with bypass, protocol
                                                    decision table, victim choice, init and fence walks
Snoop engine               ``cghn_snoop.sv``        multicast, SNP credits, response collection and merge,
                                                    per-snoop timeout
Scrubber                   ``cghn_scrub.sv``        set walk, query snoops, presence clears
Memory port                ``cghn_mem.sv``          AXI4 master, read queue, outstanding-write table, flushes
Data buffer                ``cghn_dbuf.sv``         two 1R1W beat banks with write and read arbiters
Response return            ``cghn_rsp.sv``          per-cluster RSP and DAT queues, downstream credits, parity
Fence and error control    ``cghn_fence.sv``        coherency handshake, fence state, timeout tick, walks,
                                                    syndrome log
Registers                  ``cghn_regs.sv``         APB slave, control, status, counters, interrupt
=========================  =======================  ==========================================================

Shared types, opcodes and widths live in ``cghn_pkg.sv``. The RAMs sit
behind a one-port wrapper and a 1R1W wrapper. Each wrapper maps an array of
4,096 bits or more onto the PDK macros (``fakeram7_256x256``,
``fakeram_512x8``, ``fakeregfile_64x64``) and uses flops below that. The
macro simulation models in ``rtl/macro`` have the Liberty pin names and plain
overwrite, because the platform's own models OR new data into old and model
the register file as one-port.

2 Request pipeline
==================

A request that misses the snoop filter on an idle block has ``arvalid`` high
in cycle 5, where cycle 0 is the cycle in which it is valid on REQ with a
credit. The stages are given below.

=====  ========  ===================================================================
Cycle  Stage     Work
=====  ========  ===================================================================
0      accept    flit captured in the port register
1      check     parity, opcode, offset, quarter, fence, ID in use, FIFO write or
                 cluster choice into the admission register
2      admit     op arbiter, entry allocation, hazard CAM, array address to the macro
3      read      array data, tag compare on every way, bypass select, write-table compare
4      decide    protocol table, victim choice, new set value, memory read to the AR
                 register, decision register loaded
5      write     set written, decision and spawns to the tracker, ``arvalid`` high
=====  ========  ===================================================================

Under load a request also waits in its cluster FIFO or in the admission
register for admission. The tests report that wait separately from the
pipeline latency.

3 Unit interfaces
=================

Every unit-to-unit signal is named source, destination and meaning
(``trk_sf_op_valid`` goes from the tracker to the snoop filter), with
``fen_all_`` for the fence unit's broadcasts. A valid with a ready follows the
usual rule: the sender holds valid and payload until ready. A valid with no
ready is a one-cycle event that the receiver always takes. Per-cluster ready
vectors (``rsp_trk_req_ready``, ``rsp_ing_err_ready``) let a sender pick a
request whose cluster has room, so a cluster without credits never blocks the
others.

The main messages are listed below.

=================================  ===========  ===========================================================
Message                            Handshake    Meaning
=================================  ===========  ===========================================================
``ing_trk_req``                    valid/ready  head of a cluster's request FIFO, taken into the admission register
``trk_sf_op``                      bank ready   one snoop filter op a cycle, only into a bank that is ready
``sf_trk_dec``                     event        decide result of an op, in the cycle after its decide cycle
``sf_trk_backinv``                 event        back-invalidation spawned into the offered internal entry
``sf_scr_scrub``                   event        scrub transaction spawned into the offered internal entry
``sf_mem_rd``                      event        memory read from the decide stage, loads the AR register
``trk_snp_req``, ``scr_snp_req``   valid/ready  one snoop multicast to a target vector
``snp_trk_result``                 event        merged answers of one snoop request
``trk_mem_rd``, ``trk_mem_wr``     valid/ready  later read, write of an entry's buffer line
``trk_mem_flush``                  valid/ready  completes once no earlier write to the line is outstanding
``trk_rsp_req``                    valid/ready  response for one entry, per-cluster ready
``rsp_trk_sent``                   event mask   entries whose response has completely left
``ing_trk_ack``, ``ing_trk_wdat``  event        CompAck and write-data arrival by tracker index
``fen_trk_walk``                   valid/ready  one set of a fence or leave walk
``ing_reg_synd_drop``              event mask   syndrome entries dropped at a slot, added into ``CNT_SYND_DROPS``
``snp_reg_synd_drop``              event mask   the same for the snoop engine's slots
``fen_reg_synd_drop``              event        a syndrome entry dropped at the full log
=================================  ===========  ===========================================================

The timeouts that fence a cluster are events of this kind. The tracker, the
snoop engine and the response unit each raise the timeouts of a tick from
flops in the cycle after the tick, with the line of one of the waits, so
the fence unit takes every wait of one tick into a single fence entry. A
UD grant fences in its own cycle, so a fence for a grant also takes the
waits that arrive in the cycle after it.

4 Snoop filter
==============

Each of the four banks holds SF_SETS/4 rows, and a row is one whole set of
SF_WAYS entries (32 bits each at the default: 2 state, 21 tag, 6 presence,
3 owner). A separate one-port array holds one touched bit per way. Both are
one-port without a write mask, so every op reads the whole set and writes
the whole set, taking a read slot and a later write slot of its bank.

The tracker's op arbiter issues at most one op a cycle, in the priority order
update, scrub clear, replay, new request, fence walk, scrub probe, and skips a
candidate whose bank has no free slot. A fence walk or scrub probe that has waited eight
cycles goes ahead of new requests, so that steady request traffic cannot hold
background work off. The init walk runs inside the snoop filter before
any other op.

An op passes the four stages below. The suffix names the stage in signal
names.

======  ======  ===============================================================
Stage   Suffix  Work
======  ======  ===============================================================
issue   ``_i``  bank read of the set and its touched bits
read    ``_r``  array data, bypass from the write stage, tag compare
decide  ``_d``  bypass from the write stage, protocol table, victim choice, new
                set and touched bits, memory read, decision register loaded
write   ``_w``  bank write, decision and spawns leave the filter
======  ======  ===============================================================

Because the read of an op may come before the write of an older op to the
same set, the newest set value is taken from the op in the write stage, in
the read stage and again in the decide stage. The whole read-modify-write of
a set is done in the decide cycle, so back-to-back ops on one set need no
stall.

The decide stage's results for the other units are registered and leave the
filter in the write stage: the decision, the back-invalidation and scrub
spawns, the deferred probe, the walk acknowledge and the back-invalidation
event. The register keeps the tracker's entry update and the event counter
out of the decide cycle. The memory read alone leaves in the decide stage
and loads the AR register, so that the miss latency is not lengthened. The
tracker sees the decision of such a read one cycle after the read, and the
read cannot complete before the entry has entered its run phase.

A lookup records its set and way at the decide stage, and that way stays
pinned until the transaction retires. The tracker passes the pinned ways of
a set with every op, taken at issue, and shows a decision from the second
cycle after its decide cycle. An op therefore adds the ways held by older ops
that decided in its issue cycle or later. Those ops are in the write stage
while it is in the read or the decide stage, and their held ways are merged
there. An op that decided in the cycle before the issue cycle writes its bank
in the issue cycle, so no op of its set can be issued then.

Back-invalidation and scrub entries are created from the decide stage, so
every op there also compares its line with the lines claimed by older ops in
the write stage and is retried behind the claimer on a match. The same bank
slot covers the claims that the tracker's hazard CAM does not show yet.

A lookup of a request whose cluster is fenced ends as done in the decide
stage. It writes nothing, spawns nothing and sends no memory read, and the
tracker entry retires without a response or update op.

A spawn takes the internal entry that the tracker offers in the decide
cycle. The tracker allocates that entry at the end of the write stage and
offers it until then, so the decide stage treats the offer as absent while a
spawn is in the decision register. A lookup that needs a back-invalidation
then parks and a scrub probe is deferred, as when no entry is free. The
spawned entry's retirement wakes the parked lookup.

The touched bit of a way is set by a lookup that hits or installs the way
and by an update op on it. A scrub probe that spawns its scrub clears every
touched bit of its set, and a deferred probe leaves them. The victim order
built on these bits is given in the interface specification (section 8.4).
Each group is searched from a round-robin pointer, which is shared by all
sets and moves past the way taken by every allocation and back-invalidation.

4.1 Lost-line table
-------------------

The lost-line table lists lines whose data was lost when their owner was
fenced and whose snoop filter way has been given back. It holds
LOST_ENTRIES entries in flops, each a valid bit, a line number and the
cluster that owned the line, and sits inside the snoop filter
(``cghn_sf_lost.sv``).

Every op compares its line with every entry in the read stage, and the
match is registered into the decide stage beside the tag compare. An entry
cleared in between no longer counts. A hit makes the protocol table treat the
line as poisoned, whatever the set holds. The decide stage writes at most one
entry a cycle, into the lowest free entry, and sees the full and probe-room
flags as flops computed from the table's next state, so two moves in
consecutive cycles never take one entry or overfill the table.

A poisoned way moves into the table in two cases:

#. A lookup that must allocate finds no victim, the table is not full, and
   a poisoned way is not pinned. The lowest such way becomes the victim. Its
   line goes into the table, and the lookup installs its own entry in the way
   in the same cycle.
#. A scrub probe finds a poisoned way that is not pinned, and the table has
   more than LOST_ENTRIES/4 free entries. The lowest such way is written INV
   and its line goes into the table. The reserve keeps room for the first
   case.

Pinned ways are those the tracker sends with the op and those held by older
ops in the pipe, as for victims. A poisoned OW way can still hold sharers. Its
move then spawns a back-invalidation of those holders into the offered
internal entry, with the state given as SC, so the tracker handles it as an
SC victim. A move that needs a back-invalidation and cannot have one does not
happen: the lookup parks as for an SC victim, and the probe leaves the way.
A probe that spawns a back-invalidation spawns no scrub and is reported as
deferred, so the scrubber probes the set again.

A move claims the moved line like a back-invalidation victim. A lookup of
that line one op behind compared its line before the entry was written, so
the claim retries it, and it finds the entry on its next lookup.

A MakeInvalid that hits the table clears the entry at the end of its decide
cycle. A ``LOST_CLEAR`` write is registered by the register block, compared
with every entry in the next cycle and clears the match at the end of that
cycle. Each entry has a shown bit, set when a ``LOST_SELECT`` write copies
the entry for software and cleared when the entry is filled. The register
clear matches only entries with the bit set, so a line that was lost a second
time after software read it is not cleared by the write meant for the first
loss. A move takes a free entry and a clear only a valid one, so they never
meet in one entry.

The table also keeps the ``FILTER`` flag of ``LOST_STATUS`` and a pass flag.
Both are set by a fence, by an update op that poisons its way, and by a probe
that leaves a poisoned way in its set. The completed probe of set SF_SETS-1
ends a pass: the ``FILTER`` flag takes the pass flag, or the poison that this
probe leaves, and the pass flag is cleared.

The signals between the table and the rest of the snoop filter are listed
below.

==============================  ====  =======  ============================================
Signal                          Dir   Stage    Meaning
==============================  ====  =======  ============================================
``sf_lost_read_valid_r``        in    read     an op is in the read stage
``sf_lost_read_line_r``         in    read     its line
``lost_sf_hit_d``               out   decide   the op's line is in the table
``lost_sf_full_d``              out   decide   every entry is valid
``lost_sf_probe_room_d``        out   decide   more than LOST_ENTRIES/4 entries are free
``sf_lost_insert_d``            in    decide   write the moved line into a free entry
``sf_lost_insert_entry_d``      in    decide   moved line and its owner
``sf_lost_clear_d``             in    decide   a MakeInvalid removes the entry it hit
``sf_lost_poison_d``            in    decide   poison was made or left in the snoop filter
``sf_lost_pass_end_d``          in    decide   completed probe of the last set
``reg_sf_lost_select``          in    any      entry shown to software
``reg_sf_lost_copy``            in    any      the register block copies the selected entry
``reg_sf_lost_clear_valid``     in    any      registered ``LOST_CLEAR`` write
``reg_sf_lost_clear_line``      in    any      its line
``sf_reg_lost_status``          out   any      count, full and filter flags
``sf_reg_lost_entry``           out   any      selected entry
==============================  ====  =======  ============================================

The read-stage compare is LOST_ENTRIES equality compares of 32 bits on
flopped inputs. The decide stage gets only flopped hit, full and room bits,
so the table adds one OR in front of the protocol table's poisoned input.
The move adds a lowest-one pick over the poisoned and unpinned ways, in
parallel with the victim tiers, and one way mux behind them. The move and
the MakeInvalid clear arrive late in the decide cycle, so the table forms the
possible next counts and flags from flops and the late signals only select
one, and the lowest free entry loads the moved line every cycle while only
its valid bit waits for the move. At the default build the table is 16
entries of 36 bits and 32 equality compares.

5 Tracker ordering and forward progress
=======================================

The tracker holds TRK_DEPTH entries. One eighth of them (at least four) are
kept for back-invalidations and scrub queries, and at most a quarter of those
(at least one), or an equal share of them where that is more, may wait on
any one cluster. At admission the hazard CAM
compares the line with every live entry and the set with every scrub lock. A
hit puts the new entry at the tail of that line's wait chain, or parks it
behind the scrub lock. The replay queue beats new requests at admission.
The request entry for the next admission is chosen a cycle ahead, so an
entry freed in one cycle can be taken from the cycle after. A lookup that
cannot allocate parks and is woken by the next retirement on its set. A
lookup that parks because no internal entry is offered is also woken by the
next retirement of any internal entry. One that parks only because the
victim's holders have used up their share of the internal entries is woken
instead by the retirement of an internal entry that counted against one of
those holders, so that a cluster that is slow to answer its
back-invalidations does not fill the replay queue, which goes ahead of new
requests, each time another cluster's internal entry retires. The decision
names the reason and the holders, and a retirement met while the lookup is in
the snoop filter pipeline is kept with its kind and clusters so that the
decision can tell whether it applies.

5.1 Admission register
----------------------

New requests reach admission through one admission register, which the
clusters share. A round-robin arbiter picks one cluster among those with a
request waiting, and that request moves from the cluster's FIFO into the
register. A request that arrives at an empty FIFO is offered in its check
cycle straight from the flit register and is written to the FIFO only if
it is not taken, so the register adds no cycle to the pipeline of section 2.
The register loads whenever it is empty or its request is admitted, so one
new request can be admitted every cycle.

In the admit cycle the bank check, the hazard CAM, the entry write and the
lookup op all start from the admission register, the replay queue head and
the entry registers. The CAM compares the replay queue head and the
admission register side by side, each straight from its register, and takes
the result of the replay head whenever the queue holds an entry. The replay
head is compared by set with every entry and by line with the internal
entries only, because a replay links only behind a back-invalidation. No
select or bank check lies ahead of the compare, so the request in the
register is admitted only once the replay queue is empty, no update op or
clear takes the cycle, its bank is ready and a request entry is free.
Until then it stays in the register and the arbiter does not move, so the
choice does not depend on the bank of every cluster's head. The CAM compares
in the admit cycle with the entries of that cycle, so the rules of section
5.2 for a retirement in the admit cycle apply unchanged.

The register keeps the following rules:

- A cluster has at most one request in the register, and its next request
  can be chosen at the earliest in the admit cycle of the previous one, so
  requests of one cluster are admitted in their FIFO order.
- Two requests on one line, from two clusters in one cycle, are admitted in
  two cycles. The second is chosen in the admit cycle of the first, and its
  CAM sees the first entry and links behind it.
- The ID of a request is marked in use in its check cycle, so a duplicate ID
  that arrives while the request waits in the register is refused like one
  behind a request in the FIFO.
- The request is dropped in the first cycle in which its cluster's
  ``coh_ack`` is low, like the requests in the cluster's FIFO, and is never
  admitted. While valid it counts as a live transaction of its cluster
  (``trk_fen_busy``), so a leave waits for it.
- Reset clears the register together with the entries.

5.2 Retirement
--------------

Retirement takes two cycles, so that the choice among all entries and the
broadcast to all entries never share a cycle. In the pick cycle the
retirement arbiter chooses one finished entry and registers it. In the
retire cycle that entry is freed, and its set, its kind, its successor and
its pinned way are read from the entry, which is still intact, and
broadcast. The arbiter does not choose the entry of the retire cycle again,
so at most one entry retires per cycle.

The broadcast of the retire cycle does the following:

- The successor on the line leaves the wait chain for the replay queue and
  takes over the pinned way.
- Every entry parked on the retiring entry's set is woken. When an internal
  entry retires, every parked entry is woken.
- Every entry in the lookup phase notes the retirement, so that a lookup
  decided as parked afterwards is woken at once.

The retiring entry stays visible to admission and to retry resolution until
the end of the retire cycle. Where either would link to it in that cycle,
the registered choice is compared instead, as listed below.

=============================================  ==============================================
Event in the retire cycle                      Outcome
=============================================  ==============================================
new request or replay links behind the         no link is written, and the admitted entry
retiring entry                                 goes to the replay queue with the retiring
                                               entry's pinned way
retry resolution finds the retiring entry      no link is written, and the retried entry
as its claiming back-invalidation              parks behind a scrub lock of its set or
                                               replays
new request or replay enters the lookup        the entry notes the retirement, because its
phase on the retiring entry's set              pinned ways still include the retiring one
new request admitted behind a scrub lock       the entry goes to the replay queue
that retires, or while an internal entry
retires
lookup decided as parked on the retiring       the entry goes to the replay queue
entry's set, or for lack of an internal entry
=============================================  ==============================================

A link written in the pick cycle is read in the retire cycle like any other
successor. From the cycle after the retire cycle the entry is free and
matches nothing. The retiring entry keeps its way pinned through the retire
cycle, and the successor holds it from the next cycle, so a lookup of the
set sees the way pinned in every cycle.

5.3 Channel picks
-----------------

Each channel from the entries to another unit (snoop requests, memory reads,
writes and flushes, update ops, syndromes, responses), the replay queue and
the retirement arbiter pick among all entries. Above sixteen entries the
pick has two round-robin levels, one among groups of eight entries and one
inside each group, and every requester still waits at most one turn of each
level. Every pick also selects the payload of its winner in two levels,
each group's by its local grant while the group level settles, and the
group grant selects last. An index encoder ahead of a 64-input mux missed
the clock at the full size.

The response unit's queues are FIFOs whose free slot at the write pointer
takes the push bus in every cycle (``WRITE_FREE``), and only the pointer
and count wait for the push. The tracker decides its push late in
the cycle, and as a write enable it reached every bit of the slot too
late.

6 Snoop engine
==============

The snoop engine holds one collection entry for each tracker index and one
for each way of each scrub row, TRK_DEPTH + INT_DEPTH x SF_WAYS entries in
all (128 at the default build). A request is taken from its input register
as soon as its entry is free, whatever the state of its targets, and the
tracker and scrubber inputs share one take a cycle through a round-robin
arbiter. The take stores the op, line and way of the snoop in the entry and
sets a pending bit and an unsent bit for every target that is joined and
not fenced. A target that is fenced or not joined is completed at once as
timed out.

Every cluster has its own send port. Each cycle the port picks one entry
whose unsent bit for that cluster is set, with a round-robin arbiter over
all entries. When the cluster is joined, not fenced and holds a credit, the
port builds the SNP flit from the entry through a one-hot AND-OR select,
loads its output register, takes the credit and clears the unsent bit. No
port waits for another, and there is no snoop FIFO, so a cluster that holds
back its credits delays only its own snoops. An unsent snoop waits at most
one send for every other entry with a snoop for the same cluster.

An answer is accepted from a target that is still pending and whose snoop
has left, if it is legal for the op. Anything else is refused and logged.
A target that is fenced or leaves has its pending and unsent bits cleared
and counts as timed out. Each port ages its credit wait on the fence unit's
tick while it has a snoop to send and no credit, and restarts the age
whenever a credit is there. Each entry ages its answer wait once its snoop
has left to every target. A credit wait that reaches its end raises the
cluster's credit timeout and an answer wait its snoop timeout, and either
fences the cluster. The engine hands the fence unit the line of the snoop
with each flag, so that the fence entry carries it. An entry whose pending bits are all clear reports
its merged result. Tracker and scrub results leave on their own outputs,
one entry a cycle each.

The engine reports every cluster that is still pending in some entry, scrub
queries included, to the fence unit. A leave ends only once none of its
snoops is pending, so no answer is still owed when ``coh_ack`` falls.

The fence unit ends a leave only when, besides the snoops, the cluster has no
request in the ingress, no tracker entry and no error response waiting in
the ingress or response queues. A Comp or CompData UD that the response unit
sends to a cluster whose ``coh_req`` has already fallen fences the cluster,
because the cluster can no longer write the line back.

An SRSP answer of the tick cycle decides which entries expire, so each
cluster's expiring entries are registered at the tick and picked in the
cycle after. The first of them is found by a prefix OR of log depth, and the
timeout entry's payload and the fence unit's line are an AND-OR over its
one-hot result. An increment pick with an index mux missed the clock at 128
entries.

The storage and selection of the send ports at the default build are given
below.

===========================  ==================================================
Item                         Size
===========================  ==================================================
payload store                line, op and way of 64 tracker entries, line of
                             64 scrub entries
unsent bits                  128 entries by 6 clusters
expired bits                 128 entries by 6 clusters
pick                         one 128-input round-robin arbiter per cluster
flit select                  one 128-input AND-OR per cluster
===========================  ==================================================

7 Scrubber
==========

The scrubber walks the sets in order, one probe at a time. A probe takes an
internal tracker entry and a scrub slot, and the snoop filter answers it
with the ways whose holders are to be queried. The scrubber sends one
SnpQuery request per way, collects the results in its slot, sends one clear
op with the presence bits of every target that answered I, and then frees
the entry.

The interval counter runs freely while the scrubber is enabled and makes a
probe due at the end of every interval. Up to four due probes are kept. A
probe is issued whenever one is due, no probe is outstanding, the previous
scrub has sent all of its queries and an internal tracker entry is free. The
scrubber keeps one slot per internal entry, and a slot is freed before its
entry retires, so a spawned scrub always finds one. A probe that the snoop
filter defers stays due, and the next probe of the same set waits for the end
of the next interval, so that a set that keeps being deferred takes no more
than one op slot an interval. The probe rate therefore holds at the
programmed interval as long as fewer than half the probes are deferred and
internal entries are free. Back-invalidations and scrubs hold their internal
entries until their snoops are answered, so late snoop answers lower the
rate. Every deferral is counted in ``CNT_DEFERRED``.

8 Data path
===========

The data buffer has one bank per beat, each a 1R1W array of TRK_DEPTH lines
of 256 bits. Each bank takes one write and one read a cycle. AXI R beats and
the clusters' WDAT beats compete for the writes, and the clusters' DAT reads
and the AXI W reads compete for the reads, through work-conserving
round-robin arbiters.

The budget for the throughput target (0.425 lines per cycle at the mix of
interface section 14, 40-cycle memory) is given below. The AXI loads take the
proportions of a run of ``throughput`` (seed 1, Verilator), which made 1,942
memory reads and 772 memory writes while 3,368 lines went to the clusters.

===========================  ======================  ======================
Resource                     Load                    Capacity
===========================  ======================  ======================
tracker admission            0.43 per cycle          1 per cycle
snoop filter ops             about 0.58 per cycle    1 per cycle
data buffer writes           0.85 beats per cycle    2 beats per cycle
data buffer reads            0.85 beats per cycle    2 beats per cycle
AXI R                        0.40 beats per cycle    1 beat per cycle
AXI W                        0.16 beats per cycle    1 beat per cycle
outstanding-write table      0.08 writes per cycle   8 per write round trip,
                                                     about 0.17 per cycle
tracker entries              about 22                56
===========================  ======================  ======================

8.1 DAT output stage
--------------------

Each cluster's data queue reads its head line from the data buffer one beat
a cycle and sends each beat from the cluster's DAT output register in the
cycle after the read. A read made while the cluster's DAT credit count is
nonzero takes a credit at the grant. A read made with no credit is unpaid.
If a credit has arrived by the data cycle, the unpaid beat takes it then and
leaves as usual. Otherwise the beat is held in the output register, and the
queue makes no further read until the beat has left. A held beat takes a
credit in the first cycle in which the count is nonzero and is sent in the
cycle after, so a held beat leaves two cycles after its credit pulse.

The data buffer grants at most two reads a cycle, one in each beat bank, so
beats that are read only once credits are back reach at most two clusters a
cycle. Held beats have already been read, and clusters whose credits return
in the same cycle therefore all receive a beat in one cycle. A credit pulse
also reaches a held beat one cycle sooner than a read that must still be
granted a bank.

A held beat counts as a downstream-credit wait of its cluster for the
timeout. If the cluster leaves coherency or is fenced, the held beat is
discarded. The tracker is told that a response has left (``rsp_trk_sent``)
when the last beat of its line is sent or discarded, so an entry is never
retired while its last beat is still held.

The output register already holds each flit for its send cycle, so the stage
adds no data flops. It adds two flops per cluster (the unpaid read and the
held beat) and the credit and valid terms. A separate holding register
beside the output register would instead cost 272 flops per cluster (1,632 at
the default build) and one more mux level in front of the output. Section 10
gives the response return's cells and flops from ``make synth``.

9 Physical plan
===============

The default build uses eight ``fakeram7_256x256``, four ``fakeram_512x8``
and eight ``fakeregfile_64x64`` macros. The longest planned logic paths are
the admit stage (op arbiter, CAM over every entry, bank select) and the decide
stage (protocol table, victim priority, new set value).

10 Cost per unit
================

The cells, flops and RAM macros of each unit of ``cghn_top`` at the default
build are given below, as ``make synth`` measured them at the 3.0 ns clock
before placement. The netlist is flat, and ``scripts/synth_units.py`` splits
it. Flops and macros are counted by their instance names, and every other
cell is counted with the unit whose flops, macros or output ports it drives.
A cell that drives those of several units is counted with the unit whose
flops or input ports drive it, and the cells that neither rule places in one
unit are listed as between units. The total is the cell count that
``make synth`` reports.

=========================  =========  ========  ======
Unit                           Cells     Flops  Macros
=========================  =========  ========  ======
Ingress checker               47,219    12,503       0
Transaction tracker          102,986    11,723       0
Snoop filter                  13,795     1,666      12
Snoop engine                  98,446    11,243       0
Scrubber                       4,331       966       0
Memory port                   20,493     5,074       0
Data buffer                    6,082        42       8
Response return               13,344     3,714       0
Fence and error control       14,255     1,487       0
Registers                      2,703       362       0
Reset synchronizer                 4         2       0
Between units                    980         0       0
Total                        324,638    48,782      20
=========================  =========  ========  ======

The tracker entries and the snoop engine's entries and send ports take 62% of
the cells. The per-cluster picks of the line of a timed-out wait, for the
fence unit's log entries, sit in the tracker and the snoop engine. The
tracker's picks are counted with the fence unit, whose line registers they
drive. A refused request has no tracker entry, so its error record carries
the line of its ingress entry through the ingress and response error queues,
and the response unit gives that line to the fence unit when the response
waiting for an RSP credit is an error response. About half of the ingress
flops (6,360 of 12,503) hold the clusters' WDAT beat FIFOs, four beats of 265
bits for each cluster. Every flop FIFO takes one write and one read a cycle,
and the RAM wrappers use macros from 4,096 bits on. At the default build the
largest FIFO is the memory port's read queue of 64 entries of 38 bits (2,432
bits), so no flop array of one write and one read a cycle is past the
threshold. At the max build that queue holds 128 entries of 39 bits (4,992
bits), which is past it, and it stays in flops. Its head is compared with the
write table in the cycle that it is read, and a wrapper gives its word a
cycle after the address.

