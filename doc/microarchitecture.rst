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
Ingress checker            ``cghn_ingress.sv``      flit registers, header parity, legality, quarter, ID-in-use
                                                    table, request FIFOs, credit return, routing of SRSP and WDAT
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
1      check     parity, opcode, offset, quarter, fence, ID in use, FIFO write
2      admit     op arbiter, entry allocation, hazard CAM, array address to the macro
3      read      array data, tag compare on every way, bypass select, write-table compare
4      decide    protocol table, victim choice, new set value, AR output register loaded
5      issue     ``arvalid`` high
=====  ========  ===================================================================

Under load a request also waits in its cluster FIFO for admission. The
tests report that wait separately from the pipeline latency.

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
``ing_trk_req``                    valid/ready  head of a cluster's request FIFO, popped at admission
``trk_sf_op``                      bank ready   one snoop filter op a cycle, only into a bank that is ready
``sf_trk_dec``                     event        decide result of an op, in its decide cycle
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
=================================  ===========  ===========================================================

4 Snoop filter
==============

Each of the four banks holds SF_SETS/4 rows, and a row is one whole set of
SF_WAYS entries (32 bits each at the default: 2 state, 21 tag, 6 presence,
3 owner). A separate one-port array holds one not-recently-used bit per way.
Both are one-port without a write mask, so every op reads the whole set and
writes the whole set, taking a read slot and a later write slot of its bank.

The tracker's op arbiter issues at most one op a cycle, in the priority order
update, replay, new request, fence walk, scrub probe, and skips a candidate
whose bank has no free slot. A fence walk or scrub probe that has waited eight
cycles goes ahead of new requests, so that steady request traffic cannot hold
background work off. The init walk runs inside the snoop filter before
any other op. Because the read of an op may come before the write of an
older op to the same set, the decide stage takes the newest set value from
the ops ahead of it in the pipe. Back-to-back ops on one set therefore need
no stall.

A lookup records its set and way at the decide stage, and that way stays
pinned until the transaction retires. The tracker passes the pinned ways of
a set with every op, and the decide stage adds the ways held by older ops in
the pipe. Back-invalidation and scrub entries are created in the decide
stage, so every op there also compares its line with lines claimed by older
ops in the pipe and is retried behind the claimer on a match.

5 Tracker ordering and forward progress
=======================================

The tracker holds TRK_DEPTH entries. One eighth of them (at least two) are
kept for back-invalidations and scrub queries, and at most a quarter of those
(at least one) may wait on any one cluster. At admission the hazard CAM
compares the line with every live entry and the set with every scrub lock. A
hit puts the new entry at the tail of that line's wait chain, or parks it
behind the scrub lock. The replay queue beats new requests at admission, and
new requests are admitted round-robin over the clusters with a request
waiting. The chosen request waits while its bank is busy, so that the choice
does not depend on the bank lookup of every cluster. The request entry for
the next admission is chosen a cycle ahead, so an entry freed in one cycle
can be taken from the cycle after. A lookup that cannot allocate parks and
is woken by the next retirement on its set or the next retirement of an
internal entry.

5.1 Retirement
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

5.2 Channel picks
-----------------

Each channel from the entries to another unit (snoop requests, memory reads,
writes and flushes, update ops, syndromes, responses), the replay queue and
the retirement arbiter pick among all entries. Above sixteen entries the
pick has two round-robin levels, one among groups of eight entries and one
inside each group, and every requester still waits at most one turn of each
level. Responses are selected by the one-hot grant, because the response
unit's ready arrives late in the cycle.

6 Data path
===========

The data buffer has one bank per beat, each a 1R1W array of TRK_DEPTH lines
of 256 bits. Each bank takes one write and one read a cycle. AXI R beats and
the clusters' WDAT beats compete for the writes, and the clusters' DAT reads
and the AXI W reads compete for the reads, through work-conserving
round-robin arbiters.

The budget for the throughput target (0.425 lines per cycle, half reads and
half writes, 40-cycle memory) is given below.

===========================  ======================  ======================
Resource                     Load                    Capacity
===========================  ======================  ======================
tracker admission            0.43 per cycle          1 per cycle
snoop filter ops             about 0.58 per cycle    1 per cycle
data buffer writes           0.85 beats per cycle    2 beats per cycle
data buffer reads            0.85 beats per cycle    2 beats per cycle
AXI R and AXI W              0.43 beats per cycle    1 beat per cycle each
tracker entries              about 22                56
===========================  ======================  ======================

7 Physical plan
===============

The default build uses eight ``fakeram7_256x256``, four ``fakeram_512x8``
and eight ``fakeregfile_64x64`` macros. The longest planned logic paths are
the admit stage (op arbiter, CAM over every entry, bank select) and the decide
stage (protocol table, victim priority, new set value).
