.. ============================================================================
.. interface.rst : Congaree-HN interface specification
.. ============================================================================

===========================================
Congaree-HN Coherent Home Node: Interface
===========================================

1 Function
==========

Congaree-HN is the home node and point of coherence for one quarter of
physical memory. Coherent clusters send requests for 64-byte lines on their
own set of channels. The block looks each line up in a snoop filter, snoops
the clusters that hold it, returns data and completions, and reads and writes
memory through one 256-bit AXI4 master. It caches no data of its own. Four
instances sit side by side, and the instance number comes from a strap.

The snoop filter holds tags, states and presence vectors but no line data,
and it is independent of the system cache behind the AXI4 port, so it is
called non-inclusive. Toward the cluster caches it is inclusive. It tracks
every line that a cluster caches, and an entry that is replaced is
back-invalidated in every cluster that holds it. Every line that
a cluster holds has an entry with the cluster's presence bit set, but a bit
may stay set after the cluster has silently dropped a clean line (a stale
bit). A background scrubber and the snoop responses clear stale bits.

The block has one clock, ``clk`` (333 MHz), and one active-low asynchronous
reset, ``rst_n``. Everything in this document is synchronous to ``clk``.

2 Parameters
============

The build parameters below are set by the defines ``CGHN_N_CLUSTERS``,
``CGHN_SF_SETS``, ``CGHN_SF_WAYS``, ``CGHN_TRK_DEPTH`` and
``CGHN_LOST_ENTRIES``. Every width of the interface follows from them. Every
shipped build uses the default of ``LOST_ENTRIES``.

=================  =======  ===========  ==========================================
Parameter          Default  Range        Meaning
=================  =======  ===========  ==========================================
``N_CLUSTERS``     6        2 to 16      coherent clusters, one port set each
``SF_SETS``        2048     256 to 4096  snoop filter sets, a power of two
``SF_WAYS``        8        4 to 16      snoop filter ways, a power of two
``TRK_DEPTH``      64       16 to 128    tracker entries, a power of two
``LOST_ENTRIES``   16       4 to 32      lost-line table entries
=================  =======  ===========  ==========================================

The derived values that a user sees are listed next.

==================  ===========================  ===================================
Name                Value at default             Rule
==================  ===========================  ===================================
``CL_W``            3                            clog2(N_CLUSTERS), at least 1
``TRK_W``           6                            clog2(TRK_DEPTH), tracker index width
``WAY_W``           3                            clog2(SF_WAYS)
``TXID_W``          6                            cluster transaction ID width
``INT_DEPTH``       8                            TRK_DEPTH/8, at least 4
``REQ_DEPTH``       56                           TRK_DEPTH minus INT_DEPTH
==================  ===========================  ===================================

3 Address map
=============

Physical addresses are 40 bits. Bits 5:0 are the byte offset in the line and
bits 7:6 select the instance, so consecutive lines go to consecutive
instances. An instance serves the addresses whose bits 7:6 equal its strap
``soc_hn_instance``. Inside the block a line is named by its line number,
bits 39:8 (32 bits). The snoop filter set is the low ``clog2(SF_SETS)`` bits
of the line number, and the tag is the rest.

4 Ports
=======

The ports are listed in the table below. Per-cluster valid and credit signals
are packed vectors indexed by cluster number, and flits are unpacked arrays
``[N_CLUSTERS]`` of the packed flit types of section 5. The types are defined
in ``rtl/cghn_pkg.sv``.

======================  ====  ======================  =====================================
Port                    Dir   Type                    Description
======================  ====  ======================  =====================================
``clk``                 in    logic                   clock
``rst_n``               in    logic                   asynchronous reset, active low
``soc_hn_instance``     in    [1:0]                   instance strap, static
``cl_hn_coh_req``       in    [N-1:0]                 cluster asks to join coherency
``hn_cl_coh_ack``       out   [N-1:0]                 cluster is coherent
``cl_hn_req_valid``     in    [N-1:0]                 REQ flit valid
``cl_hn_req_flit``      in    req_flit_t [N]          REQ flit
``hn_cl_req_credit``    out   [N-1:0]                 REQ credit return, one per cycle
``cl_hn_srsp_valid``    in    [N-1:0]                 SRSP flit valid
``cl_hn_srsp_flit``     in    srsp_flit_t [N]         SRSP flit
``hn_cl_srsp_credit``   out   [N-1:0]                 SRSP credit return
``cl_hn_wdat_valid``    in    [N-1:0]                 WDAT flit valid
``cl_hn_wdat_flit``     in    wdat_flit_t [N]         WDAT flit
``hn_cl_wdat_credit``   out   [N-1:0]                 WDAT credit return
``hn_cl_snp_valid``     out   [N-1:0]                 SNP flit valid
``hn_cl_snp_flit``      out   snp_flit_t [N]          SNP flit
``cl_hn_snp_credit``    in    [N-1:0]                 SNP credit return
``hn_cl_rsp_valid``     out   [N-1:0]                 RSP flit valid
``hn_cl_rsp_flit``      out   rsp_flit_t [N]          RSP flit
``cl_hn_rsp_credit``    in    [N-1:0]                 RSP credit return
``hn_cl_dat_valid``     out   [N-1:0]                 DAT flit valid
``hn_cl_dat_flit``      out   dat_flit_t [N]          DAT flit
``cl_hn_dat_credit``    in    [N-1:0]                 DAT credit return
``hn_axi_ar*``          out   AXI4                    read address: valid, id, addr, len, size, burst
``axi_hn_arready``      in    logic                   read address ready
``axi_hn_r*``           in    AXI4                    read data: valid, id, data, resp, last
``hn_axi_rready``       out   logic                   read data ready
``hn_axi_aw*``          out   AXI4                    write address: valid, id, addr, len, size, burst
``axi_hn_awready``      in    logic                   write address ready
``hn_axi_w*``           out   AXI4                    write data: valid, data, strb, last
``axi_hn_wready``       in    logic                   write data ready
``axi_hn_b*``           in    AXI4                    write response: valid, id, resp
``hn_axi_bready``       out   logic                   write response ready
``apb_hn_p*``           in    APB                     psel, penable, pwrite, paddr[11:0], pwdata[31:0]
``hn_apb_p*``           out   APB                     prdata[31:0], pready, pslverr
``hn_soc_irq``          out   logic                   interrupt, active high, level
======================  ====  ======================  =====================================

4.1 Port timing
---------------

Every port but ``clk`` is launched and captured by registers of ``clk`` in
the neighbouring blocks. Their clock is taken to reach those registers when
``clk`` reaches the registers of this block, at each corner, so the delays
below count from the edge of ``clk`` at the registers and the latency of the
clock trees cancels. Port paths carry the clock uncertainty of the block
(50 ps for setup, 10 ps for hold). The budgets of each port group are given
in the table below, for a period of 3.0 ns at both the slow and the fast
corner.

========================================  ==========  ===========  ===========  ===========  ========================
Port group                                Input late  Input early  Output late  Output hold  Neighbours' latency
========================================  ==========  ===========  ===========  ===========  ========================
Cluster ports (``cl_hn_*``, ``hn_cl_*``)  600 ps      50 ps        600 ps       20 ps        this block's, per corner
AXI4 (``axi_hn_*``, ``hn_axi_*``)         600 ps      50 ps        600 ps       20 ps        this block's, per corner
APB (``apb_hn_p*``, ``hn_apb_p*``)        600 ps      50 ps        600 ps       20 ps        this block's, per corner
``soc_hn_instance``, ``hn_soc_irq``       600 ps      50 ps        600 ps       20 ps        this block's, per corner
``rst_n``, release                        600 ps      50 ps        \-           \-           this block's, per corner
========================================  ==========  ===========  ===========  ===========  ========================

An input is valid from its late delay after the edge until its early delay
after the next edge. An output must be valid its late delay before the next
edge and must hold for the hold time after it. The neighbours' latency is
taken in the layout at the clock pin of the reset synchronizer's release
register.

5 Cluster channels
==================

5.1 Channels
------------

Each cluster has six channels, three in each direction. A flit is
transferred in a cycle where its valid bit is high. Every channel is credited
by its receiver, and a sender never sends without a credit. Each channel is in
order on its own, and there is no ordering between channels. The channels
are listed below.

=========  ================  ===========================================================
Channel    Direction         Carries
=========  ================  ===========================================================
REQ        cluster to home   requests, with the cluster's transaction ID
SRSP       cluster to home   snoop responses and CompAck
WDAT       cluster to home   write-back data and snoop data, two beats a line
SNP        home to cluster   snoops
RSP        home to cluster   completions, write grants and error responses
DAT        home to cluster   read data with its completion, two beats a line
=========  ================  ===========================================================

5.2 Flit fields
---------------

The flits are packed structs, first field at the most significant end. Every
header carries one even parity bit: the XOR of every header bit, the parity
bit included, is zero. The 256-bit data field of WDAT and DAT is not covered.

The REQ flit is given first.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``op``         4        request type, section 6.1; codes 8 to 15 are illegal
``txn_id``     6        cluster transaction ID
``addr``       40       line address, bits 5:0 zero
``parity``     1        header parity
=============  =======  ===========================================================

The SRSP flit carries a snoop response or a CompAck.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``op``         2        0 snoop response, 1 snoop response with data, 2 CompAck
``trk_idx``    TRK_W    tracker index from the snoop or the response
``way``        WAY_W    way from the snoop ID, zero for CompAck
``state``      3        cluster state after the snoop: 0 I, 1 S, 2 E, 3 M, 4 O,
                        ignored for CompAck
``parity``     1        header parity
=============  =======  ===========================================================

The WDAT flit carries one 32-byte beat of write-back or snoop data.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``trk_idx``    TRK_W    tracker index from the write grant or the snoop
``beat``       1        0 for bytes 31:0, 1 for bytes 63:32, sent in that order
``state``      2        0 invalid, 1 clean, 2 dirty; equal on both beats
``parity``     1        header parity
``data``       256      beat data
=============  =======  ===========================================================

The SNP flit carries one snoop. Its snoop ID is the pair of tracker index and
way.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``op``         3        snoop type, section 7.1
``trk_idx``    TRK_W    tracker index of the snooping transaction
``way``        WAY_W    snoop filter way, meaningful for SnpQuery only
``addr``       40       line address
``parity``     1        header parity
=============  =======  ===========================================================

The RSP flit carries a dataless response.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``op``         2        0 Comp, 1 write grant, 2 error
``txn_id``     6        the request's transaction ID
``trk_idx``    TRK_W    tracker index for the CompAck or the write data
``grant``      2        granted state: 0 I, 1 SC, 2 UC, 3 UD
``err``        4        error code, section 9.2; zero unless ``op`` is error
``parity``     1        header parity
=============  =======  ===========================================================

The DAT flit carries one beat of CompData.

=============  =======  ===========================================================
Field          Width    Meaning
=============  =======  ===========================================================
``txn_id``     6        the request's transaction ID
``trk_idx``    TRK_W    tracker index for the CompAck
``beat``       1        beat number, beat 0 first
``grant``      2        granted state: 1 SC, 2 UC, 3 UD
``parity``     1        header parity
``data``       256      beat data
=============  =======  ===========================================================

5.3 Credits
-----------

A credit is returned as a one-cycle pulse on the channel's credit signal and
stands for one flit. The home grants its upstream credits, starting in the
cycle after it raises ``coh_ack``. It grants 4 REQ credits, 4 SRSP credits and
4 WDAT credits (one WDAT credit is one beat), one pulse a cycle on each
channel, and returns each credit once the flit has left its input buffer. The
cluster grants the downstream credits in the same way after it sees
``coh_ack`` high. It must grant at least one and at most 15 on each of SNP,
RSP and DAT, and each DAT beat takes one credit.

When ``coh_ack`` falls, for a leave or a fence, both sides set every count
to zero and the home ignores credit pulses until the next join. A block reset
clears every count.

The cluster must accept every snoop independently of its own requests, and
return SNP credits without waiting for any response from the home, or the
block can deadlock. A DAT or RSP credit must likewise never wait on a snoop.

6 Requests and responses
========================

6.1 Request types
-----------------

The request types are given in the table below with the response that ends
each one.

====  =====================  =====================================================  ==========================
Code  Request                Use                                                    Final response
====  =====================  =====================================================  ==========================
0     ReadShared             read a line to hold it shared or unique clean          CompData SC or UC
1     ReadUnique             read a line to write it                                CompData UC or UD
2     Upgrade                make a shared copy unique                              Comp UC or UD, or CompData
3     WriteBackFull          write a dirty line back and drop it                    write grant
4     Evict                  optional notice of a dropped clean line                Comp
5     CleanShared            make memory up to date, holders may keep copies        Comp
6     CleanInvalid           make memory up to date and remove every copy           Comp
7     MakeInvalid            remove every copy, discarding dirty data               Comp
====  =====================  =====================================================  ==========================

An Upgrade whose requester no longer holds the line in the snoop filter is
served as a ReadUnique and ends with CompData. A cluster that sent an Upgrade
must therefore accept either answer.

Any request can instead end with an error response (RSP ``op`` 2), which is
final and carries the error code of section 9.2. After an error the cluster
must treat the line as not held by it.

6.2 Transaction IDs
-------------------

A transaction ID is in use from the cycle the request is accepted until the
home sends the final response. A request that arrives with an ID in use is
refused with a duplicate-ID error, and the live transaction with that ID is
not affected. The error response carries the duplicate's ID, so a cluster
must take an error with code 5 as the answer to the duplicate. Later messages
of a transaction (CompAck, write data) carry the tracker index from the
response, so the cluster may reuse its ID as soon as it has the final
response.

6.3 Reads and CompAck
---------------------

ReadShared, ReadUnique and Upgrade end with CompData or Comp, and the cluster
then sends CompAck on SRSP with the response's tracker index. The home keeps
the line locked until CompAck arrives, so no snoop for the line reaches the
cluster before the data it follows. CompData is two DAT beats, beat 0 first,
and the cluster must take both before it counts the line as held. The granted
state is SC (shared clean), UC (unique clean, the cluster may hold it E) or
UD (unique dirty, the cluster holds it M).

6.4 Write-backs
---------------

A write-back is two-phase. The cluster sends WriteBackFull and keeps the line
in a write-back buffer. The home answers with a write grant carrying a
tracker index, and the cluster then sends both beats on WDAT with that index
and with the state it holds at that moment: dirty if it still holds the line
M or O, clean if E or S, and invalid if a snoop took the line in between. The
write grant is the final response, and the write data is the last message.
Write data marked invalid is dropped without a memory write. When the
write-back came from the owner of an OW line, memory is stale and the
sharers' entry is already SC, so such data poisons the line (rule 16 of
section 8.3).

6.5 Evict and cache maintenance
-------------------------------

Evict is optional. A cluster may drop a clean line silently. CleanShared,
CleanInvalid and MakeInvalid may be sent for a line the cluster does not
hold, and their Comp is sent only once memory holds the line's latest value
(CleanShared, CleanInvalid) or every copy is gone (MakeInvalid).

7 Snoops
========

7.1 Snoop types
---------------

The snoop types and the cluster's obligations are given below. "Data" means
the cluster sends both beats on WDAT with the snoop's tracker index and
answers on SRSP with ``op`` 1 and its new state. Otherwise it answers with
``op`` 0 and its new state.

====  ===================  =========  =========  ================  ================  ================
Code  Snoop                from I     from S     from E            from M            from O
====  ===================  =========  =========  ================  ================  ================
0     SnpShared            I          S          S, clean data     O, dirty data     O, dirty data
1     SnpUnique            I          I          I, clean data     I, dirty data     I, dirty data
2     SnpInvalid           I          I          I                 I                 I
3     SnpCleanShared       I          S          E                 E, dirty data     S, dirty data
4     SnpCleanInvalid      I          I          I                 I, dirty data     I, dirty data
5     SnpQuery             I          S          E                 M                 O
====  ===================  =========  =========  ================  ================  ================

SnpQuery changes nothing and carries no data. It names the way of the entry
in the snoop ID and the cluster must copy it into the response.

7.2 Snoop rules for the cluster
-------------------------------

A cluster answers every snoop from its current state, even while it has a
request outstanding for the same line. A line in the write-back buffer is
answered from that buffer as if it were held in its state (M or O), and the
write-back data sent later carries the state left after the snoop. A line
with a read outstanding and no data yet is answered as I. The cluster sends
exactly one response for each snoop and never sends a response for a snoop
it did not get.

7.3 Snoop responses that the home refuses
-----------------------------------------

A response from a cluster the snoop did not target, a response that arrives
before the home has sent the snoop to that cluster, a second response to one
snoop, and a response whose state or data breaks the table of section 7.1
are logged in the syndrome log and dropped. The snoop stays outstanding and
times out if no valid response follows.

7.4 Snoop issue
---------------

Snoops are sent to each target on its own. A snoop to cluster H never waits
for the credits, answers or fence of another cluster, so a cluster that
holds back its SNP credits delays only its own snoops. Snoops to one cluster
may leave in any order, because two snoops of one line are never outstanding
together (section 11).

The snoop wait of H is counted at the ports, from the cycle t0 in which the
request that causes the snoop is valid on REQ with a credit to the cycle t1
in which ``hn_cl_snp_valid[H]`` is high with that snoop (the request's line
and the tracker index that its final response carries). While H stays
joined and not fenced, the wait is bounded as follows::

   t1 - t0 <= 10 + F + Z

F is the number of SNP flits sent to H in cycles t0+1 to t1-1. Z is the
number of cycles from t0+1 to t1-1 in which the home holds no SNP credit of
H, which is the case in cycle t when the SNP credit pulses of H before cycle
t, counted since H's join, equal the SNP flits sent to H up to and including
cycle t. No term of the bound belongs to another cluster, and the credits,
answers and fence of the other targets of the same snoop do not count.

The bound holds for a request that meets no other work in the home. Every
request accepted before t0 has ended at the ports by cycle t0-16 (its final
response sent and its CompAck or write data accepted), except one that waits
only for SNP credits, snoop answers or snoop data of a cluster other than H.
From cycle t0-16 to t1 no other REQ flit is accepted, no AXI4 transfer takes
place, the scrubber is disabled and ``STATUS.WALK_BUSY`` is low.

Under traffic a request also waits for admission, for snoop filter slots and
internal entries, and for an earlier transaction of its line or a scrub
query of its set, which can in turn wait for the cluster that it snoops
(section 11). Admission, snoop filter slots and internal entries are shared
by the requests of every cluster, and their waits are seen neither at the
ports of H nor on the request's line, so no bound made of terms of H and of
the line holds under traffic.
What is required instead is that a cluster W that keeps its SNP credits
back, or returns them slowly, does not lengthen the snoop waits of the other
clusters. The rule covers requests for lines of sets in which W holds no
line. A request that allocates in a set where the victim is held by W waits
for W's answer to the back-invalidation (section 8.4), and it is not
covered.

The rule compares the waits under the same traffic, once with W returning
every SNP credit at once and once with W keeping its credits back in
stretches that each end before its credit timeout (section 9.3), so that W
is never fenced. Each wait t1 - t0 is counted as above, over all snoops to
clusters other than W, and the waits with the stretches must meet the
limits below.

=========================  ===================================================
Figure                     Limit
=========================  ===================================================
mean wait                  the mean without the stretches plus N_CLUSTERS
                           cycles
99th percentile of wait    the 99th percentile without the stretches plus
                           4 x N_CLUSTERS cycles
=========================  ===================================================

The margin of the mean is one turn of the admission arbiter, and that of the
99th percentile is one turn for each of the requester's REQ credits.

8 Home protocol
===============

8.1 Snoop filter states
-----------------------

Each snoop filter entry holds a tag, a state, a presence vector and an owner
pointer. The home cannot tell E from M, so UQ means that the single holder
may be dirty. The states are listed below.

==========  ===============================================================
State       Meaning
==========  ===============================================================
INV         no entry
SC          one or more holders, all clean, memory up to date
UQ          one holder, the owner, clean or dirty
OW          owner holds the line dirty in O, the other holders have it in S
poisoned    UQ or OW whose owner bit is clear, written by fencing or by invalid
            write-back data from an OW owner (rule 16 of section 8.3)
==========  ===============================================================

A poisoned line is a line whose only up-to-date copy was lost when its owner
was fenced, or when the owner of an OW line sent its write-back data marked
invalid. It is held in one of two places, never both. A poisoned entry of
the snoop filter is a UQ or OW entry whose owner bit is clear. A lost line is
held in the lost-line table of LOST_ENTRIES entries, outside the snoop
filter, and has no snoop filter entry. A request meets a lost line exactly as
it meets a poisoned entry (rule 4 of section 8.3).

A poisoned entry moves into the lost-line table, and its way is given back,
when a request that must allocate finds no other way in its set (rule 11 of
section 8.3), or when a scrub probe meets it while more than LOST_ENTRIES/4
entries of the table are free. An entry that a live transaction uses does not
move. Holders that remain on a moved entry (the sharers of an OW line) get
SnpCleanInvalid, as the holders of an SC victim do. The clusters see a move
only as that SnpCleanInvalid.

8.2 Outcome table
-----------------

The table gives the normal outcome of a request from cluster R. "Others"
means the presence bits other than R. A presence bit of R on a clean line
that R requests again is a stale bit and is treated as clear. UQ(R) acts as
INV for a read or upgrade from R.

=============  ====================  ====================  ========================================  ========================================
Request        INV                   SC                    UQ(X), X is not R                         OW(X)
=============  ====================  ====================  ========================================  ========================================
ReadShared     memory read, UC,      memory read, SC,      SnpShared to X. Dirty data: X keeps O,    SnpShared to X, X forwards and keeps O,
               UQ(R)                 add R                 SC, OW(X). Clean data: SC, SC. Miss:      SC, add R
                                                           clear X, memory read, UC, UQ(R)
ReadUnique     memory read, UC,      SnpInvalid to others  SnpUnique to X. Data passes as UD or UC.  SnpUnique to X and the sharers, UD, UQ(R)
               UQ(R)                 and memory read in    Miss: memory read, UC. UQ(R)
                                     parallel, UC, UQ(R)
Upgrade        as ReadUnique         R present:            as ReadUnique                             R is X: SnpInvalid to the sharers, Comp
                                     SnpInvalid to                                                   UD. R is a sharer: SnpUnique to X and the
                                     others, Comp UC,                                                other sharers, the data passes, CompData
                                     UQ(R). Else as                                                  UD. UQ(R). R absent: as ReadUnique
                                     ReadUnique
WriteBackFull  grant, data expected  as INV                as INV                                    R is X: grant, write memory, SC(sharers)
               invalid                                                                               or INV. Else as INV
Evict          Comp                  Comp, clear R         Comp                                      Comp, clear R if R is a sharer
CleanShared    Comp                  Comp                  SnpCleanShared to X, write dirty data,    SnpCleanShared to X, write data, SC, Comp
                                                           Comp after BRESP                          after BRESP
CleanInvalid   Comp                  SnpInvalid to all,    SnpCleanInvalid to X, write dirty data,   SnpCleanInvalid to all, write data, INV,
                                     INV, Comp             INV, Comp after BRESP                     Comp after BRESP
MakeInvalid    Comp                  SnpInvalid to all,    SnpInvalid to X, data discarded, INV,     SnpInvalid to all, INV, Comp
                                     INV, Comp             Comp
=============  ====================  ====================  ========================================  ========================================

8.3 Further rules
-----------------

The following rules complete the table.

#. A WriteBackFull from the owner of UQ(R) is granted, its dirty data is
   written and the entry becomes INV. An Evict from UQ(R) leaves INV.
#. Write data marked dirty from a cluster that is not the owner is illegal.
   It is logged and dropped, and memory is not written.
#. A ReadShared, ReadUnique or Evict from the owner of an OW line is illegal.
   It gets error 7 and changes nothing.
#. A ReadShared, ReadUnique, Upgrade, CleanShared or CleanInvalid of a
   poisoned line gets error 8 and a poison syndrome entry. An Evict of a
   poisoned line gets Comp, and a WriteBackFull is served as for INV.
   MakeInvalid clears the poison, snoops the holders of a poisoned entry with
   SnpInvalid and leaves INV. A MakeInvalid of a lost line removes it from
   the lost-line table, snoops nobody and gets Comp.
#. Outside fencing, a change that removes the owner bit of a UQ entry, or the
   last presence bit of an entry, writes INV. A poisoned entry is exempt.
   Clearing its last presence bit leaves it poisoned, so the poison survives
   a scrub clear or an Evict by the last sharer. A move into the lost-line
   table is the only other way a poisoned entry leaves the snoop filter.
#. CleanShared, CleanInvalid and MakeInvalid snoop the requester as well when
   it is a holder, so a requester that owns the line dirty has its data
   written to memory like any other owner. A CleanShared of an SC line snoops
   nobody, the requester included.
#. A CleanShared, CleanInvalid or MakeInvalid whose line has a memory write
   outstanding holds its Comp until that write's BRESP, and a BRESP error
   turns the Comp into error 9.
#. The home sends data or a completion to R only after every snoop response
   of the transaction has arrived. It issues the memory read in parallel with
   invalidating snoops, and after a snoop miss.
#. A snoop target that answers I has its presence bit cleared. A target that
   was snooped as owner of a UQ line and answers I for a ReadShared leaves
   UQ(R) after the memory read.
#. An RRESP error gives R error 9, and R's presence bit is removed.
#. A request that must allocate an entry in a set where no way may be a
   victim moves a poisoned way that no live transaction uses into the
   lost-line table and takes that way. If no such way exists, or the table
   is full, the request waits while any way of the set is in use by a live
   transaction, and otherwise gets error 10 and a syndrome naming the set.
   Error 10 therefore means that the lost-line table is full.
#. An SC line whose only holders are the requester (a stale bit) or fenced
   clusters is served as INV for a read, so the requester gets UC.
#. Outside fencing, an OW line that loses its owner becomes SC of the
   remaining holders, or INV if none remain.
#. Write data marked invalid or clean from the recorded owner of a UQ line is
   dropped without a memory write, and the entry stays INV as the lookup wrote
   it. Clean data matches memory, and the home cannot tell whether an owner
   that sends invalid data held the line clean.
#. Software clears a lost line by writing its line number to ``LOST_CLEAR``,
   and from then on the line is served as INV. The write clears the line
   only if its table entry has been shown to software by a ``LOST_SELECT``
   write since the line entered the table. A line that was lost again after
   software read it is therefore kept, and software finds it on its next
   scan. A request accepted on REQ after the access phase of the write sees
   the line as cleared. A request accepted before it may still meet the line
   as poisoned. Clearing a line that the table does not hold changes
   nothing.
#. Write data marked invalid from the recorded owner of an OW line is
   dropped, and memory is not written. Because the owner held the only
   up-to-date copy, the line is poisoned as for a granted write-back whose
   data never came. The entry becomes OW of that owner with the owner bit
   clear, and the sharers' bits stay. A bad write data entry is logged with
   error 8, the owner's cluster number and the tracker index. Later requests
   for the line get error 8 until a MakeInvalid clears it.
#. Write data marked clean from the recorded owner of an OW line is written
   to memory as if it were marked dirty. The lookup has already left the
   sharers' SC entry over stale memory, and the owner's data is the only
   up-to-date copy. Nothing is logged.

8.4 Allocation and back-invalidation
------------------------------------

A request that misses allocates a way. Each way carries a touched flag,
which is set by a request that hits or allocates the way and by the end of a
transaction that changes the way. A scrub probe of the set that is sent
clears the flags of every way of the set. A way that a live transaction uses
is never a victim, and a poisoned way is one only when no other way may be
(rule 11 of section 8.3). The victim is taken from the first group in the
table below that has such a way, and within a group the ways are taken in
round-robin order.

=====  ============================================================
Group  Ways
=====  ============================================================
1      INV, or SC with no holder that is not fenced
2      SC, not touched
3      UQ, not touched
4      OW, not touched
5      SC, touched
6      any other way
=====  ============================================================

An SC victim is replaced at once and its holders get SnpCleanInvalid. A
poisoned victim is the lowest poisoned way that no live transaction uses. It
is replaced at once, its line moves into the lost-line table, and its
holders, if any, get SnpCleanInvalid. A UQ or OW victim stays in its way
until its holders have answered SnpCleanInvalid and any dirty data is on its
way to memory. The request waits meanwhile. If the owner of such a victim is
fenced before it answers, the victim stays in its way as poisoned, and the
request takes another way.

The clusters see a back-invalidation as a SnpCleanInvalid for a line that
nobody requested. The line stays locked until it ends, so a request for it
waits.

9 Errors, timeouts and fencing
==============================

9.1 Request checks
------------------

A request that fails a check changes no state. It gets an error response
with its own ID and a syndrome log entry. The ingress checks, in this order,
a send without a credit, header parity, the opcode, the address offset
(bits 5:0 must be zero), the address quarter (bits 7:6 must equal the strap)
and the transaction ID. Checks against the snoop filter follow (rules 3, 4
and 10 of section 8.3). A SRSP or WDAT flit with a parity error, a send
without a credit, or write data that the home does not expect from that
cluster for that tracker index is logged and dropped.

Write data marked dirty from a cluster that is not the owner (rule 2 of
section 8.3) is logged once per write-back, as an illegal entry (source 1,
error 7) with the write-back's transaction ID and line, and not as bad write
data. The write grant has already been sent, and both beats are dropped.

The error responses of requests that the ingress refuses wait for RSP
credits in two queues of two entries per cluster, one in the ingress and one
in the response unit. Four error responses of a cluster can therefore wait.
The response unit sends from this queue and from the queue of the tracker's
responses in turn while both hold a response. The errors of the checks
against the snoop filter (7, 8 and 10) are tracker responses and do not use
these queues. No error response of a request sent with a credit is ever
dropped. While the ingress queue of a cluster is full, the ingress takes no
further REQ flit of that cluster from its input buffer, whether the flit
would pass its checks or not. The REQ credit of a refused request comes back
once its error response has entered the ingress queue. While the home holds
no RSP credit of a cluster, the credits of four refused requests therefore
come back, and the next requests of the cluster wait in the input buffer
with their credits until an error response leaves. The ingress queue is
full when all four wait, and it can also be full for a few cycles while the
error responses of other clusters move to the response unit, which takes
one a cycle. Only a request sent without a credit while the ingress queue
is full loses its error response, and its log entry then carries bit 10 of
the identifier (section 13).

9.2 Error codes
---------------

The error codes of the RSP flit are given below.

====  ==============  ==========================================================
Code  Name            Cause
====  ==============  ==========================================================
1     parity          REQ header parity
2     opcode          REQ opcode 8 to 15
3     field           address offset not zero
4     quarter         address not served by this instance
5     duplicate ID    transaction ID already in use
6     no credit       REQ sent without a credit
7     illegal         request illegal against the snoop filter
8     poison          line lost by its owner (fenced, or invalid write-back data)
9     memory          memory read error or write error
10    set full        no way of the set may be a victim and the lost-line table
                      is full
====  ==============  ==========================================================

9.3 Timeouts
------------

Every wait on a cluster is timed: a snoop response or its data, write-back
data after a grant, CompAck, and a downstream credit. The timeout register
(reset value 1,024 cycles) sets the limit. A tick every one eighth of the
limit advances a three-bit age of each wait, so a wait times out between
seven and eight eighths of the limit after the tick that follows its start,
and at most 1,024 cycles after it starts at the reset value. A cluster that
misses a wait is fenced in the cycle after the tick, and its ``coh_ack`` is
low from the cycle after that.

The data of a snoop is a write-data wait. A snoop response that carries data
(SRSP ``op`` 1) ends the snoop wait, and its two WDAT beats are then awaited
like the data of a granted write-back. A cluster that answers with data and
sends none is therefore fenced for write data, which the log records with
bit 9 of word 0 (section 13.1). A cluster that does not answer at all, or
answers too late, misses the snoop wait, bit 8.

A response, data or snoop that waits for an RSP, DAT or SNP credit is a
downstream-credit wait of its cluster and channel, which restarts whenever
the home holds a credit of that channel.
The wait for the answers of a snoop starts once the snoop has been sent to
every target. A cluster that returns its credits and answers within the
limit is therefore never fenced, however many snoops wait for it.

9.4 Fencing
-----------

Fencing cluster F does the following:

- It sets F's fence bit, drops F's ``coh_ack``, logs a syndrome entry and
  raises the fence interrupt status.
- Every flit from F is discarded, and nothing is sent to F. F's credits
  stop. Flits that F sent before the fence and that are still in the
  ingress buffers are discarded too. Write data counts as arrived only once
  both beats are in the data buffer, so the data of a write-back that F sent
  in the last cycles before the fence can be lost, and its line is then
  poisoned as below.
- Every outstanding snoop to F completes as a miss with no data. A
  transaction that needed F's dirty data answers its requester with error 8.
  A read that gets error 8 because its owner was fenced while the read
  waited for the owner's answer makes no poison entry.
- F's own transactions keep their tracker entries until every memory and
  snoop response they wait for has arrived. Their messages to F are dropped.
  When one ends, F alone is removed from its line's entry, the other holders
  and the owner stay, and data it collected that is dirty is written to
  memory. This includes the dirty data that an owner passed for a ReadShared
  of F while it kept the line in O. That owner stays the owner of the OW line
  with its other sharers, and memory then holds the same value as its copy.
- A granted write-back from F whose data never came poisons the line when F
  was the line's owner (UQ or OW) at the lookup, and so does an Upgrade by F
  as the owner of an OW line, because F held the only dirty copy. A granted
  write-back of a line that F held only as a sharer (SC, or S under an OW
  owner), or did not hold, poisons nothing, because memory or the owner has
  the latest value. The fence walk then clears F's bit as for any holder.
- A unique grant (UC or UD) to F poisons its line once the lookup of F's
  request has decided it, before the fence. This holds whether the grant
  reached F, still waited in the home for a credit, or was dropped at the
  fence, and whether or not its CompAck had arrived, because the snoop
  filter already names F as the owner. A request of F that had not been
  decided at the fence is discarded and poisons nothing. A request is decided
  by the lookup that lets it go ahead. One that waits behind a transaction of
  its line, for a way or for its victim's back-invalidation is not yet
  decided. A grant of SC poisons nothing. After the CompAck the line is one
  that F owns, and the transaction's own update and the fence walk both leave
  it poisoned, so the outcome does not depend on which of them reaches the
  entry first.
- F's presence bits are masked in every later lookup, and a line that F owned
  is treated as poisoned. This holds also where the snoop filter change that
  made F the owner, or that chose F's line as a victim, is applied after the
  fence.
- A background walk clears F's bits in every set and leaves F's owned lines
  poisoned. Walks of fences and leaves run one at a time. A walk ends within
  SF_SETS + 8 cycles of its fence on a block with no other work. Under any
  traffic it ends within 16 cycles a set of its start (32,768 cycles at the
  default). Each step of the walk goes ahead of new requests once it has
  waited eight cycles, and the rest of the limit leaves room for the update,
  scrub clear and replay ops that can still pass it. ``STATUS.WALK_BUSY`` is
  high from the fence until the last queued walk ends.

Later requests for a poisoned line get error 8, except MakeInvalid, which
clears the poison (rule 4 of section 8.3).

Software finds every poisoned line through the lost-line table. Scrub
probes move poisoned entries into the table while more than LOST_ENTRIES/4
of its entries are free. The ``FILTER`` flag of ``LOST_STATUS`` is set by
every fence, by every poisoning of an entry and by a scrub probe that leaves
a poisoned entry in its set. It clears when a scrub pass ends (the completed
probe of the last set) after a whole pass in which none of these happened,
so it stays set while the scrubber is disabled. After a fence, software
enables the scrubber and repeats the steps below until ``LOST_STATUS`` shows
a count of zero and ``FILTER`` clear.

#. For each index from 0 to LOST_ENTRIES-1, write the index to
   ``LOST_SELECT`` and read ``LOST_INFO``. If the entry is valid, read
   ``LOST_LINE``, handle the loss and write the line to ``LOST_CLEAR``.
#. Read ``LOST_STATUS`` again.

A block reset clears the lost-line table and its flags together with the
snoop filter.

Software unfences F by writing F's number to the unfence register. The home
accepts it only once the fence walk is done, F has no live transaction, and
F's ``coh_req`` has been seen low since the fence. F then joins again by the
handshake of section 10.

10 Coherency handshake and reset
================================

A cluster joins and leaves coherency with a four-phase handshake. It raises
``coh_req`` with an empty cache, and the home raises ``coh_ack`` once the
snoop filter is initialized and the cluster is not fenced. The home then
grants the upstream credits, and the cluster grants its downstream credits.
To leave, the cluster writes back its dirty lines, drops its clean lines and
lowers ``coh_req``. The home waits until every request that the cluster
sent has ended, including those still queued in the ingress, so that a
write-back sent before ``coh_req`` fell is decided while the cluster still
owns its line. It then clears the cluster's presence bits with a walk of
every set, waits for every snoop sent to it to be answered, scrub queries
included, and for both data beats of every answer that carries data. It also
waits until every error response of a refused request of the cluster has been
sent (section 9.1), and only then lowers ``coh_ack``. After ``coh_ack`` falls
it stays low for at least five cycles, so that requests sent before the leave
have left the home's buffers. The cluster may send nothing after ``coh_req``
falls except responses to snoops with their data, CompAck and write data of
transactions it started before.

A cluster that leaves therefore receives the final response of every request
that it sent before ``coh_req`` fell, error responses included, before
``coh_ack`` falls. It must keep returning RSP and DAT credits until then. A
response that waits for a credit is timed as in section 9.3, so a cluster that
keeps its credits back past the limit is fenced and does not hold the leave
open. When a fence drops ``coh_ack``, the responses still queued for the
cluster are discarded (section 9.4). No response to a request that was sent
before ``coh_ack`` fell is sent after the cluster joins again.

A cluster must not lower ``coh_req`` while a ReadShared, ReadUnique or Upgrade
of its own still waits for its CompData or Comp. Such a read is still served,
because the leave walk waits for the cluster's own requests. A grant of SC or
UC loses nothing. The home sends the response, waits for the CompAck, which
the cluster must still send and which is timed as in section 9.3, and then
starts the walk, which removes the line from the cluster without poisoning
it, so the cluster must drop the line. A grant of UD gives the cluster the
only up-to-date copy, which it can no longer write back. The home therefore
fences a cluster when a Comp UD, or beat 0 of a CompData UD, is valid on its
port in a cycle in which its ``coh_req`` is low, or after ``coh_req`` has
fallen while ``coh_ack`` is still high. ``coh_ack`` falls in the next cycle,
and beat 1 is not sent. The fence entry carries bit 11 of word 0 and has no
timeout entry before it (section 13.1), and the line is poisoned as for any
unique grant to a fenced cluster (section 9.4). A response that arrived
before ``coh_req`` fell is the normal case. The cluster writes the line back
or drops it before it lowers ``coh_req``, and it may send the CompAck
after.

A block reset clears every state of the block. ``rst_n`` is asserted
asynchronously, and its release is synchronized to ``clk`` by two register
stages, so the logic leaves reset two cycles after ``rst_n`` rises. The cycles
below are counted from cycle 0, the first cycle in which ``rst_n`` is high,
which ends at the first rising edge of ``clk`` that samples it high. From cycle
2 the snoop filter walks every set to INV, which takes SF_SETS/4 cycles (512 at
the default), and no cluster gets ``coh_ack`` or a credit before the walk ends.
No port therefore accepts a transfer while the logic behind it is in reset or
initializing.

A cluster may have kept its cache through a reset of the block, so after reset
every cluster is treated as fenced until its ``coh_req`` has been seen low in
cycle 2 or later. A cluster whose ``coh_req`` stayed high through the reset
therefore gets no ``coh_ack`` until it drops ``coh_req`` and joins again with
an empty cache.

The earliest transfer on each port after reset is given in the table below. The
cluster figures hold for a cluster whose ``coh_req`` is low in cycle 2 and high
by cycle SF_SETS/4 + 2.

===============================  =====================  =========  ============================
Event                            First cycle            Default    Note
===============================  =====================  =========  ============================
``hn_apb_pready`` high           2                      2          low in cycles 0 and 1
First APB access phase to end    2                      2          setup phase in cycle 1
``hn_cl_coh_ack`` high           SF_SETS/4 + 3          515
First upstream credit pulse      SF_SETS/4 + 4          516        REQ, SRSP and WDAT together
===============================  =====================  =========  ============================

An APB transfer whose access phase starts before cycle 2 waits with
``hn_apb_pready`` low until cycle 2. The AXI master issues nothing until a
cluster request needs it. Every AXI transfer outstanding at reset is abandoned,
so the memory system must be reset with the block.

11 Ordering and collisions
==========================

The table below gives the outcome wherever two requests or messages meet on
one line or one resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two requests for one line from different clusters
     - Served one at a time in the order they are admitted. Requests from
       different clusters that reach admission in the same cycle are taken
       in round-robin order, so their order is free.
   * - Two requests for one line from one cluster
     - Served in REQ channel order.
   * - Requests for different lines
     - Served in parallel, and their responses may come in any order.
   * - A request crossing a snoop for the same line
     - The cluster answers the snoop from its current state and the request
       is served after the snooping transaction ends. An Upgrade whose copy
       was invalidated is served as ReadUnique.
   * - A write-back crossing a snoop
     - The snoop is answered from the write-back buffer. The write-back is
       served later and its data is marked invalid if the snoop took the
       line, or dirty if the cluster kept O.
   * - CompAck and a later snoop of the same line
     - The line stays locked until CompAck, so the snoop comes after it.
   * - Read data and snoops of other lines
     - Unordered, because they travel on different channels.
   * - A scrub query crossing a new request for the same line
     - The query locks the whole set. A request admitted after the probe
       waits for the query to end, and one admitted before it is served
       first and its way is not queried. Either order is correct.
   * - A victim whose line has a live transaction
     - Not possible: ways of live transactions are never chosen. The
       request waits for a retirement on its set.
   * - A request for a line being back-invalidated
     - Waits until the back-invalidation ends, then misses.
   * - A maintenance request after a write-back of the same line
     - Comp follows the BRESP of that write.
   * - A read after a write-back of the same line
     - The AXI read is issued only after the write's BRESP.
   * - A duplicate ID under full load
     - The duplicate gets error 5 and the live transaction is unaffected.
   * - A full tracker
     - Requests wait in the cluster's REQ buffer, throttled by credits.
       Every cluster is admitted in round-robin order, and a waiting request
       is admitted within a bounded number of retirements.
   * - Requests of a fenced cluster in flight
     - Discarded with no response.
   * - A leave and error responses still queued for the cluster
     - Sent before ``coh_ack`` falls, and never after a rejoin (section 10).
       A fence discards them.
   * - A leave and a read of the cluster still waiting for its response
     - The read is served and the leave waits for its CompAck. A UD grant
       fences the cluster instead (section 10).
   * - A request for a line that is being moved into the lost-line table
     - A request admitted after the move meets the lost line. One already in
       the snoop filter pipeline is retried, and if the move
       back-invalidates holders it waits for that to end. Either way it gets
       the poisoned outcome.
   * - Two requests that need a poisoned way of one set
     - Served in the order of their lookups. Each takes the lowest poisoned
       way that no live transaction uses at its lookup, so two moves never
       take one way or one table entry.
   * - Moves into a lost-line table with one free entry
     - The first lookup or scrub probe in snoop filter order takes it. A
       probe takes none unless more than LOST_ENTRIES/4 entries are free.
   * - A fence while a poisoned way is moved
     - A fence before the move's lookup can make more ways poisoned and
       movable, and one after it finds the line already in the table. Either
       order is correct.
   * - A fence and write-back data in flight from the fenced cluster
     - The line is written if both beats reached the data buffer before the
       fence, and is otherwise poisoned. Either outcome is correct.
   * - A fence and a unique grant (UC or UD) to the fenced cluster
     - The line is poisoned if the grant was decided before the fence,
       whether it reached the cluster or was still inside the home, and
       whether or not its CompAck arrived (section 9.4). A request not yet
       decided is discarded and leaves the line as it was.
   * - A MakeInvalid decided before a fence of the line's owner
     - The MakeInvalid removes the line, and the fence poisons nothing on
       it, whether or not the owner's snoop answer came before the fence.
       Later reads get the memory value.
   * - MakeInvalid and a ``LOST_CLEAR`` of one lost line
     - Whichever comes first removes the line, and the other changes nothing.
   * - ``LOST_CLEAR`` and a request for the same line
     - Rule 15 of section 8.3.

12 AXI4 master
==============

Every read and write is one INCR burst of two 32-byte beats (``len`` 1,
``size`` 5) with every strobe set, at the line address with bits 7:6 equal to
the strap. ARID is the tracker index. Writes take an AWID from the memory
port's outstanding-write table of 8 entries, which keeps each line address
until its BRESP. No AR and no AW to a line in that table is issued until its
BRESP. The master accepts R and B in any order across IDs, and takes
backpressure on every channel. An RRESP or BRESP other than OKAY is an error
(section 8.3).

13 Registers
============

.. include:: interface_registers.rst

13.1 Syndrome log
-----------------

The syndrome log is a FIFO of 16 entries. Each entry is two 32-bit words. Word
0 holds the source in bits 31:28, the error code in bits 27:24, the cluster in
bits 23:20 and an identifier in bits 19:8. Word 1 holds the line number.

The identifier is the transaction ID for an ingress error, an illegal request
or a poison entry, the tracker index for a bad snoop response, bad write data
or a memory error, and the set for a set-full error. A snoop timeout entry
carries the snoop's tracker index. A fence entry carries the causes of the
fence as the bits of word 0 given below, and the timeout entry logged before
a fence carries the wait bits of its fence entry.

===  ==========================================================================
Bit  Cause of the fence
===  ==========================================================================
8    a snoop response timed out
9    write data, of a write-back or of a snoop, or a CompAck timed out
10   a downstream credit wait timed out
11   a UD grant was sent after ``coh_req`` fell (section 10)
===  ==========================================================================

Word 1 of a timeout or fence entry holds the line of the wait that timed out,
one of them when several time out in one cycle, and for bit 11 alone the
granted line. For a downstream credit wait it is the line of one of the
responses or snoops that wait for the credit, and for an error response of a
refused request that is the request's line, as in its ingress entry. A fence caused by a wait other than a
snoop is logged as a timeout entry followed by the fence entry, and a snoop
timeout is logged by itself when it happens. A fence for a UD grant is logged
by its fence entry alone.

The entry of a refused SRSP flit carries the error code of its ingress check
(1, 2 or 6), or 0 when the snoop engine refuses it. Timeout and fence entries
carry error 0. A bad CompAck entry carries error 7, the flit's tracker index
and the line of that tracker entry, or 0 if the entry is free.

A memory read error names the requester of the read. A memory write error
names the cluster that sent the data written: the requester of a
write-back, and for other writes the owner whose dirty data a snoop
collected (for a maintenance request, a back-invalidation or the read of a
requester that was fenced). Its tracker index is that of the transaction
that issued the write, which may have been reused by the time BRESP
arrives.

The sources are listed below.

====  ==================  =================================================
Code  Source              Logged when
====  ==================  =================================================
0     ingress             a request fails an ingress check
1     illegal             a request is illegal against the snoop filter
2     set full            a set has no way to allocate
3     bad snoop response  a snoop response is refused or has a parity error
4     bad write data      write data is not expected, has a parity error, or
                          is marked invalid by the owner of an OW line
5     bad CompAck         a CompAck is not expected
6     timeout             a wait on a cluster times out
7     fence               a cluster is fenced
8     poison              a request meets a poisoned line
9     memory read         RRESP is not OKAY
10    memory write        BRESP is not OKAY
====  ==================  =================================================

Each case in the table above makes one entry. Every flit that the ingress
refuses makes its own entry, each beat of write data included, and so does
every snoop response that the snoop engine refuses. Flits that are discarded
because their cluster is fenced or out of coherency make no entry.

An entry is either written to the log or lost, never both. Every lost entry
adds one to ``CNT_SYND_DROPS``, so the entries written to the log and the
count of that register add up exactly to the entries made. The two tracker
cases at the end of this section are the only exception. Entries are lost at
the places listed below.

============  ==============================================  =====================================
Place         Pending entries                                 An entry is lost when
============  ==============================================  =====================================
ingress       one slot per cluster and channel (REQ, SRSP     it is made while its slot still holds
              and WDAT), 3 x N_CLUSTERS slots                 the previous entry of that slot
snoop engine  one slot per cluster and kind (refused snoop    it is made while its slot still holds
              response, snoop timeout), 2 x N_CLUSTERS slots  the previous entry of that slot
log           16 entries                                      it reaches the log while the log holds
                                                              16 entries
============  ==============================================  =====================================

At a slot the waiting entry is kept and the new one is lost. A slot passes its
entry on in the cycle in which the slot is granted, and an entry made in that
cycle takes the slot. An entry lost at the log sets ``STATUS.SYND_OVERFLOW``.

The slots pass their entries on in round-robin order, one entry every few
cycles, and the arbitration among them and the other sources of the log
decides when each slot is granted. Which entries are lost at their slots,
beyond the guarantee below, is therefore free. An entry of the ingress or the
snoop engine is never lost at its slot when the previous entry of the same
slot was made at least 15 x N_CLUSTERS cycles before it (90 cycles at the
default). It is then written to the log unless it finds the log full. The
first entry of a slot after reset is such an entry too.

The ingress makes the entry of a refused SRSP or WDAT flit, and the snoop
engine that of a refused snoop response, in the cycle after the flit is valid
on its port, so the gap between two such entries of one slot equals the gap
between their flits at the port. The entry of a refused REQ flit is made in
the cycle after the flit is valid on the port when no other request of the
cluster is in the home (sent and not yet answered by its final or error
response). Otherwise the flit can wait in the input buffer and make its entry
later.

An ingress entry carries identifier bit 11 exactly when the entry made before
it in the same slot was lost at that slot. An entry lost at the log sets no
mark. Entries of the snoop engine and the other sources carry no such mark.

Once no flit has been valid on any cluster channel, no transaction has been
live and no snoop has been outstanding for 5 x (TRK_DEPTH + 3 x N_CLUSTERS) +
64 cycles (474 cycles at the default), every entry made has been written to
the log or counted in ``CNT_SYND_DROPS``. Before then an entry can still wait
in a slot, and neither shows it. What software reads from the register within
that time is free.

The tracker keeps one pending bad CompAck entry (source 5) and one bad write
data entry with error 7 (source 4) for each cluster. A second such entry of a
cluster made while the first waits, up to and including the cycle in which the
first leaves, is lost and is not counted in ``CNT_SYND_DROPS``. It is kept
when it is made more than 5 x (TRK_DEPTH + 2 x N_CLUSTERS + 8) cycles after
the first.

Every CompAck that is not expected makes a tracker entry, in the cycle after
the flit is valid on the port. The tracker's write data entry is made once for
both beats of a write whose beats passed the ingress check but that the
tracker no longer expects once both beats are in the data buffer, as when a
cluster sends the data of one tracker index twice within a few cycles. Its
identifier holds the tracker index and word 1 the line that the tracker entry
held when both beats were in the data buffer, or 0 if the entry was free.
An ingress entry of a refused WDAT beat, with error 7 as well, holds the flit
header in word 1 instead.

14 Performance
==============

The figures below are the targets that the design is measured against.
A ReadShared or ReadUnique that misses the snoop filter on an idle block has
``hn_axi_arvalid`` high in the fifth cycle after the cycle in which it was
valid on REQ with a credit (target six). With six clusters sending random
reads, stores and write-backs to a memory of 40 cycles latency, the data path
moves at least 0.425 lines per cycle, counted as the lines that leave the data
buffer to the clusters on DAT and to memory on W. Each cluster keeps up to 16
requests outstanding and up to 64 lines cached, over 512 lines that the six
clusters share, and writes back every dirty line that it evicts, so memory
sees about two writes for every five lines read. A cluster that goes silent
is fenced within 4,096 cycles, and the other clusters' traffic completes.
