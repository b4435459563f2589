.. ============================================================================
.. microarchitecture.rst : system cache slice microarchitecture
.. ============================================================================

===========================================================
Congaree-HN System Cache Slice: Microarchitecture
===========================================================

1 Structure
===========

The slice is built around one transaction tracker. Requests enter through
the ingress, take a tracker entry, and are looked up by the tag pipeline,
whose result is broadcast to the tracker, the data array and the memory
port in the same cycle. Line data moves only through the line buffer, which
holds one line per request entry and the write-back slots. The response
return sends R and B upstream, and the maintenance unit drives the init walk
and the maintenance walks through the tag pipeline.

The units and their files are listed below.

=====================  ==========================  ==============================================
Unit                   Top file                    Job
=====================  ==========================  ==============================================
Ingress                ``cghn_slc_ingress.sv``     AR and AW input registers, acceptance order,
                                                   form and slice checks, one admission a cycle,
                                                   write data queue (``cghn_slc_ing_wdat.sv``)
Tracker                ``cghn_slc_tracker.sv``     request entries, line and ID chains, tag op
                                                   pick, fills, retirement, walk entries, lock CAM
Tag pipeline           ``cghn_slc_tag.sv``         four tag banks, issue, bypass, decide, victim
                                                   choice, credits, occupancy and counters
Data array             ``cghn_slc_data.sv``        four data banks, per-bank op queues, read and
                                                   write scheduler
Line buffer            ``cghn_slc_lbuf.sv``        one line and its strobes per request entry,
                                                   write-back slots
Memory port            ``cghn_slc_mem.sv``         AXI4 master, read queue and park,
                                                   outstanding-write table, W order
Response return        ``cghn_slc_rsp.sv``         upstream R bursts and B
Maintenance            ``cghn_slc_maint.sv``       init walk, maintenance walks
Registers              ``cghn_slc_regs.sv``        APB slave, partition table, syndrome log,
                                                   interrupt
=====================  ==========================  ==============================================

Shared types, widths and the unit messages live in ``cghn_slc_pkg.sv``. The
tag and data banks sit behind the project's one-port RAM wrapper
(``cghn_ram_1p``), which maps them onto ``fakeram7_256x256`` macros. The
release of ``rst_n`` passes the two-stage reset synchronizer
(``cghn_rst_sync``) in the top level, and every unit runs from its output.

1.1 Unit connections
--------------------

Unit-to-unit signals are named source, destination and meaning, with the
prefixes ``ing``, ``trk``, ``tag``, ``dat``, ``lbf``, ``mem``, ``rsp``,
``mnt`` and ``reg``. A valid with a ready follows the usual rule. A valid
with no ready is a one-cycle event that the receiver always takes. The main
messages are listed below.

=================================================  ===========  ======================================================
Message                                            Handshake    Meaning
=================================================  ===========  ======================================================
``ing_trk_adm``                                    valid/ready  checked request, admitted into the offered entry
``ing_lbf_wbeat``                                  event        one W beat for a request entry
``ing_trk_wdone``                                  event        last W beat of a write, with the full-line flag
``trk_tag_op``, ``mnt_tag_op``                     valid/ready  one tag op, offered only into a free bank
``tag_bank_free``                                  level        banks that may take an op this cycle
``tag_trk_lock_set``                               level        set of the op in s1, answered by ``trk_tag_lock_ways``
``tag_res_s3``                                     event        result of an op, to every unit that acts on it
``dat_tag_bank_room``                              level        bank queues with room for the ops in flight
``trk_dat_fill``                                   valid/ready  fill of an allocating read into its way
``dat_trk_read_done``                              event        array line of a hit or merge is in the entry
``dat_trk_write_done``                             event        array write of an entry's line
``dat_wb_done``                                    event        victim or walk line is in its write-back slot
``mem_trk_rdone``                                  event        both R beats of a memory read are in the entry
``mem_trk_bdone``                                  event        B of a request's memory write
``mem_tag_wb_free``                                event        write-back slot free, its second beat is in W
``mem_tag_owt_free``                               event        outstanding-write entry freed by its B
``mem_mnt_walk_bdone``                             event        B of a walk write-back
``mnt_tag_op_pending``                             level        walk visit op waiting to issue
``mnt_trk_hold``                                   level        set whose new requests wait behind the walk
``trk_tag_walk_free``                              event        walk entry freed
``trk_rsp_rvalid``, ``trk_rsp_bvalid``             level        entries whose response may leave
``rsp_trk_rdone``, ``rsp_trk_bdone``               event        last R beat or B of an entry has left
``ing_reg_log``, ``trk_reg_log``, ``mem_reg_log``  event        syndrome log entries
=================================================  ===========  ======================================================

2 Request flow
==============

Every request takes a tracker entry at admission and keeps it until it
retires. A read asks for its tag op as soon as no older served request of
its line is live. A write asks once its last W beat is in the line buffer. The tag
result tells each unit what to do, and the entry sequences the rest through
completion events. The actions of each outcome are given below.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Outcome
     - Data array
     - Memory port
     - Response
   * - Read hit
     - array read into the entry's line
     - none
     - R after the read done
   * - Read miss, allocating
     - victim read into a slot if dirty, fill write after the memory read
     - victim write-back if dirty, memory read
     - R after the memory read, fill written before retirement
   * - Read miss, not allocating
     - none
     - memory read
     - R after the memory read
   * - Full-line write hit or allocating miss
     - victim read into a slot if dirty, array write from the entry's line
     - victim write-back if dirty
     - B after the array write
   * - Partial write hit
     - array read merged into the entry's line, array write
     - none
     - B after the array write
   * - Partial write miss, full-line write not allocating
     - none
     - memory write from the entry's line and strobes
     - B after the memory B
   * - Refused request
     - none
     - none
     - R at once, B after the last W beat

A read whose memory read fails gets SLVERR and logs READ. If it had
allocated, the entry then issues a ``FILL_FAIL`` op that makes its way
invalid again. It keeps its lock and its place at the head of the line until
that op's result, so no later request of the line can reach its decision in
between.

2.1 Idle read hit
-----------------

The pipeline of a read hit on an idle slice is given below. Cycle 0 is the
cycle of the AR handshake, and the first R beat is valid in cycle 10.

=====  ================  =============================================================
Cycle  Unit              Work
=====  ================  =============================================================
0      ingress           AR taken into the AR input register
1      ingress, tracker  form and slice check, admission into the entry offered a
                         cycle ahead, line and ID CAMs, entry written
2      tag s0            entry asks for its op, op pick, bank and credit check, issue
3      tag s1            tag bank read, lock CAM, bypass compare, partition row,
                         limit look-ahead
4      tag s2            tag compare, decision, new set, counters, result register
5      tag s3            tag bank write, result broadcast, read pushed into the bank
                         queue
6      data array        read picked from the queue head, array read
7      data array        array line into the entry's line, read done to the tracker
8      response return   R pick into the beat register
9      response return   line buffer read into the R register
10     response return   ``slc_up_rvalid`` high with beat 0
=====  ================  =============================================================

2.2 Idle read miss
------------------

A read miss follows the hit through cycle 4. In cycle 5 the result loads the
memory port's AR register directly, because no write of the line is
outstanding and no older read waits, and ``slc_mem_arvalid`` is high in
cycle 6. The AR handshake with the memory therefore comes 6 cycles after the
upstream AR handshake when ``mem_slc_arready`` is high.

The two figures are measured by the top-level tests ``hit_latency`` and
``miss_latency``, which run under ``make test`` and print ``HIT_LATENCY``
and ``MISS_LATENCY`` under ``make measure``. The targets are 10 and 7 cycles
(interface specification, section 13).

Under load a request can also wait in the AR or AW input register for a free
entry, behind an older request in the other register, for room in the write
data queue, in its line chain, for a free tag bank or for credits. None of
these waits is part of the figures above.

3 Ingress
=========

AR and AW each have one input register, which takes a request whenever it is
empty or its request is admitted in the same cycle. ``ARREADY`` and
``AWREADY`` stay low until the init walk has ended. Lock, QoS and
``WLAST`` are not used, and only the allocate hint of ``AxCACHE`` is kept.

One request is admitted a cycle. A flop records whether the AW register was
loaded in an earlier cycle than the AR register while both hold, and the
older one is offered first. Requests taken in one cycle leave AR first. The
offered request is checked in its register. A slice number that differs from
the strap gives DECERR, and otherwise a form outside section 5.1 of the
interface specification gives SLVERR. A refusal is logged at admission.

A write also needs a place in the write data queue, which holds up to 8
admitted writes that are still owed beats. The older register waits for that
room even when the other could go, so that admission keeps acceptance order.
``WREADY`` is high while the queue holds a write. Beats are counted against
``AWLEN``, registered, and written into the entry's line by their strobes.
The half of beat n is address bit 5 of the write, inverted for odd beats. The
last beat raises ``ing_trk_wdone``, with the full-line flag set when the
write has two beats and every strobe of both is set. The beats of a refused
write are counted and dropped.

4 Tag pipeline
==============

4.1 Banks and stages
--------------------

The tag array has four banks selected by set bits 1:0. A bank row is one
whole set, with a valid bit, a dirty bit, the tag, the owning partition and a
2-bit re-reference value for each way (29 bits a way and 464 bits a set at
the default build). The banks are one-port, so every op reads its set in s1
and writes the whole set back in s3.

The ops of the pipeline are listed below.

===============  ==============  ====================================================
Op               Source          Effect
===============  ==============  ====================================================
``READ``         tracker         lookup, may allocate
``WRITE_FULL``   tracker         lookup, may allocate
``WRITE_PART``   tracker         lookup, never allocates
``FILL_FAIL``    tracker         the named way is made invalid, its owner loses a line
``INIT``         maintenance     the whole set is made invalid
``WALK``         maintenance     one visit of a maintenance walk
===============  ==============  ====================================================

An op passes the four stages below, and the suffix names the stage in
signal names.

======  =======  ================================================================
Stage   Suffix   Work
======  =======  ================================================================
issue   ``_s0``  pick between tracker and maintenance, bank and credit check,
                 credits reserved
read    ``_s1``  bank read, lock CAM in the tracker, bypass compare, partition
                 row, limit look-ahead
decide  ``_s2``  set from the bank or the bypass, hit, victim, walk step, new
                 set, write-back slot, counters
write   ``_s3``  bank write, result broadcast
======  =======  ================================================================

Issue takes at most one op a cycle. The tracker and the maintenance unit
each offer one op, only into a bank that ``tag_bank_free`` shows free, and
take turns by a round-robin arbiter when both fit. An op that does not fit is
offered again later and is never held inside the pipeline.

4.2 Bank rule and bypass
------------------------

A bank is not free while the op in s2 is on it, because that op writes the
bank in s3 in the cycle in which a new op would read it in s1. A bank is also
not free while its data queue lacks room (section 6). One bank therefore
takes at most two ops in any four consecutive cycles.

Two ops of one set are either one stage apart or at least three. When they
are one apart, the younger reads the bank before the older has written it.
The younger then takes the set value from the older op's s3 register in its
decide cycle instead of the bank data (``bypass_s2``), so back-to-back ops on
one set need no stall. Ops three or more apart read what the older one wrote.

4.3 Locks
---------

A way is locked while a request entry that hit or allocated it is live, and
while a walk entry holds it. In s1 the tracker compares the op's set with
every holder and returns the locked ways, which are registered into s2. The
tracker takes a result up at the end of s3, so the locks of the op one ahead
are not yet in its entries. Its held ways (the hit way, the victim or the
walk write-back way) are added in s2 through the bypass. The op two ahead is
never on the same bank.

A locked way is never a victim and is skipped by walk visits. A hit on a
locked way is served as usual.

4.4 Credits
-----------

Each op reserves at issue the resources that its result may need, so that a
result is never held back. Three counters hold the free credits, and the
reservations of each op are given below.

==================================  ===============  ============  ===========
Op                                  Write-back slot  Write entry   Walk entry
==================================  ===============  ============  ===========
``READ``, ``WRITE_FULL``            yes              yes           no
``WRITE_PART``                      no               yes           no
``WALK`` of CLEAN or CLEAN_INVAL    yes              yes           yes
``WALK`` of INVAL, ``INIT``,        no               no            no
``FILL_FAIL``
==================================  ===============  ============  ===========

There are 8 write-back slots, 16 outstanding-write entries and 2 walk
entries. A reservation that the result does not use is given back from s3.
A used slot comes back when the memory port frees it, a write entry when its
B is taken and a walk entry when the tracker frees it. A credit that comes
back in a cycle counts from the next. The decide stage takes the lowest free
write-back slot, which is ready from a flop at the start of the cycle.

Because every read and full-line write reserves a slot and a write entry,
lookups of those kinds wait at issue while either pool is empty, hits
included.

A walk visit that lacks a credit it needs takes the returning credits ahead
of requests. While the maintenance unit offers a visit (``mnt_tag_op_pending``)
and the visit lacks a credit, no tracker op that needs a write-back slot or a
write entry is issued. Under a flood of request writes those ops could
otherwise take every credit that comes back and hold the walk indefinitely.
Fail ops need no credit and still issue.

4.5 Decision
------------

A hit is a valid way whose tag equals the op's tag. The partition row read
in s1 gives whether the op may allocate: ``CTRL.ENABLE``, the partition in
range and enabled, the allocate hint, and ``READ_ALLOC`` for a read or
``WRITE_ALLOC`` for a full-line write. A read or full-line write that
misses allocates when it may and a victim is found.

The new set is built in the decide cycle. A hit sets the way's
re-reference value to 0 and, for a write, its dirty bit. An allocation
writes the victim way valid, with the op's tag and partition, value 2 and
dirty for a full-line write, and ages the other candidates. ``FILL_FAIL``
clears its way and ``INIT`` clears the set.

4.6 Victim choice
-----------------

The victim is chosen in one step with no search loop. The candidates are
the ways of the partition's mask that are not locked.

#. The limit flag from s1 decides first. Below the limit, an invalid
   candidate is taken if there is one, the first by way index, and nothing
   ages.
#. Otherwise the ranked ways are the valid candidates, cut at the limit to
   those the partition owns.
#. The highest re-reference value among the ranked ways is found by one OR
   level per bit, high bit first, and the victim is the first ranked way
   with that value.
#. Every ranked way ages by 3 minus that value in the same write, and the
   victim is then overwritten with value 2.

With no candidate left the request does not allocate. A dirty valid victim
gives a write-back, with its tag and the slot in the result.

4.7 Counters and limit look-ahead
---------------------------------

Hit and miss counts and occupancies change at the end of the decide cycle,
so the next decision sees them. A request of an in-range partition adds one
hit or one miss. An allocation adds one line to its partition and, if the
victim was valid, takes one from the victim's owner. A failed fill takes one
from the owner of its way. A walk visit takes from each partition the number
of its ways that the visit made invalid, counted by an adder tree. Each
possible new occupancy is computed from the flops, and the decide outcome
only selects one. A counter clear arrives as a pulse one cycle after its APB
access phase, and a count in the same cycle as the clear is lost.

The op in s1 needs to know whether its partition is at its limit after the
op in s2 has changed the occupancy. The comparison of the occupancy with the
limit is made in s1 for each outcome of the op in s2 (no change, one more,
one fewer, fewer by the walk's count), and the outcome selects one. The flag
is registered into s2, which keeps the compare out of the decide cycle.

4.8 Result
----------

The result carries the op kind, entry, set, tag, hit, allocation and way,
the data and memory actions, the victim or walk write-back with its tag and
slot, and for a walk the ways that remain and whether a recorded way was
locked (``walk_locked``). The actions are given below.

=================  ================================================
Flag               Set for
=================  ================================================
``data_read``      read hit
``data_merge``     partial write hit
``data_write``     full-line write hit or allocation
``mem_read``       read miss
``mem_write``      partial write miss, full-line write miss that
                   does not allocate
``victim_wb``      allocation over a dirty line, walk write-back
=================  ================================================

5 Tracker
=========

5.1 Entries
-----------

The tracker has ``TRK_DEPTH`` request entries and ``WALK_DEPTH`` (2) walk
entries. A walk entry is allocated from a walk result, which the tracker
tells apart from request results by its op kind. A request entry holds the request, its line
and ID chain links, its decision (allocation, lock, way) and the state bits
of its progress, 96 bits at the default build. The events that move an
entry are given below.

=====================================  ==============================================
Event                                  Effect on the entry
=====================================  ==============================================
admission                              request stored, chain links set, a refused read
                                       is ready to respond
last W beat                            write data complete, full-line flag
walk hold of the entry's set           held at admission, released when the hold drops
tag op taken                           op issued, or the fail op in flight
tag result                             way, allocation, lock when hit or allocated
array read done (read)                 response ready, OKAY
array write done                       write response ready, or the fill written
memory read done                       response ready with OKAY or SLVERR, fill or
                                       fail op pending if allocated, log on error
memory B                               response ready with OKAY or SLVERR, log on error
fill taken                             fill in flight
last R beat or B left                  response sent
=====================================  ==============================================

5.2 Line and ID chains
----------------------

At admission two CAMs compare the request with the live entries. The line
CAM looks for the tail of the request's line among served entries, and the
new entry waits on that tail unless it retires in the same cycle. A waiting
entry asks for no tag op. It is released when its predecessor retires, and
because one entry retires a cycle each waiter compares a single index.
Refused requests take no part in line chains. One line therefore has at most
one served entry past its wait.

The ID CAM looks for the tail of the same ID and direction, refused requests
included. The new entry waits unless the tail's response has been sent or
leaves in the same cycle, and is released when the predecessor's last R beat
or its B is taken. A waiting entry does not offer its response. Every wait
points at an older entry, so neither chain can form a cycle.

5.3 Picks and retirement
------------------------

Each channel from the entries (tag ops, fills, log entries and
retirements) picks among all entries with a round-robin arbiter whose
pointer moves only on a transfer, and each payload is selected by an AND-OR
of the one-hot grant. A tag op is requested only while the entry's bank is
free, so an entry never blocks the pick for another bank.

An entry retires once its response has been sent, and no fill, fail op or
log entry is pending or in flight. One entry retires a cycle. Its lock ends
with it, so a hit or allocation holds its way until the response has left
and, for an allocating read, until its fill has been written or its fail op
has passed the decide stage.

5.4 Walk entries and the lock CAM
---------------------------------

A walk result with a write-back takes a free walk entry, which records the
set, way and slot. The entry holds the way locked until the data array
reports the slot filled, and then frees itself and returns its credit to the
tag pipeline one cycle later. The tag pipeline's walk credit guarantees a
free entry.

The lock CAM covers all request and walk entries. The way decode of each
holder runs beside its set compare, so the path is one compare and the OR
tree.

5.5 Walk hold
-------------

While the maintenance unit holds a set (``mnt_trk_hold_valid`` with
``mnt_trk_hold_set``), a request of that set admitted with a passed check is
marked held. A held entry asks for no request tag op, but its fail op still
goes. The mark is cleared in every entry when the hold drops. Entries
admitted before the hold rose are not held, nor are refused requests.

6 Data array
============

6.1 Banks and queues
--------------------

The data array has four one-port banks selected by set bits 1:0, each
holding ``SETS``/4 x ``WAYS`` lines of 512 bits at the address {row, way}.
Every access moves a whole line. Each bank has an in-order queue of 16 ops
that takes up to four pushes a cycle. A result pushes its victim read first,
then the read of a hit or merge, then the write, and a fill enters behind
every op queued before it, so a victim read of a way is never passed by a
later write of that way.

The queue never refuses a push. Instead the bank is shown free to the tag
pipeline only while its room flag is set. The flag is a register, loaded
each cycle with whether the queue, counted after this cycle's result pushes
and the fill that enters in this cycle, has at least 9 free places. The
register keeps the result decode out of the issue path. Because the flag is
one cycle old, it covers two ops each from s1, s2 and s3 and the op now
issued, and a fill. The flag is low in the first cycle after reset. A fill
is accepted while at least 5 places are free, counted after this cycle's
result pushes.

6.2 Scheduler
-------------

One read and one write leave the queues a cycle, each picked from the bank
heads by its own round-robin arbiter. A write is picked a cycle ahead of its
array access and registered, so its bank takes no read in that next cycle,
and the line buffer read of the write starts from a flop. The write reads
the entry's line in its access cycle and reports ``dat_trk_write_done`` in
the same cycle.

A read returns its line in the next cycle. A victim or walk read goes to its
write-back slot and reports ``dat_wb_done``, any other read goes to the
entry's line and reports ``dat_trk_read_done``.

6.3 Merge
---------

A partial write hit queues a read marked as a merge and the write behind it.
The array line is written into the entry's line except for the bytes whose
strobes the entry holds, so the written bytes are kept. The write reaches the
head only after its read has left, so it reads the line buffer two cycles
after the array read at the earliest, once the merged line is in.

7 Line buffer
=============

The line buffer is built from flops. It holds one 512-bit line and 64
strobe bits for each request entry, and ``WB_DEPTH`` (8) write-back slots of
one line each. An entry's line is written by its W beats (strobed bytes of
one half), by memory R beats (a whole half) and by array reads (the whole
line, or the bytes without strobes for a merge). These writers of one entry
never meet in a cycle. The strobes are cleared at the admission of a served
write and collect the strobes of its beats.

The buffer has three read ports: the array write data (an entry's line), the
upstream R beat (an entry's half) and the memory W beat. A W beat from a slot
carries all strobes set, and one from an entry carries the entry's
strobes.

8 Memory port
=============

8.1 Reads
---------

A result with ``mem_read`` enters the memory port in s3. The read compares
its line with the outstanding-write table and records a wait mask of the
matching entries, less one whose B is taken in that cycle. A read that waits
for nothing, with the AR register free, no parked read ready and the queue
empty, loads the AR register at once. Any other read enters the read queue,
which holds one read per request entry and is never full.

A queue head that still waits for a write steps aside into the park, so that
reads of other lines keep flowing. The park has 16 places. Parked reads are
older than every queued read, and among the parked reads that are ready the
oldest goes first, by an age matrix. A blocked head holds the queue while the
park is full. Wait masks lose their bits as Bs free table entries.

The AR register drives every memory read with ``ARID`` equal to the tracker
entry, ``ARLEN`` 1, ``ARSIZE`` 5 and INCR. ``RREADY`` is high from the cycle
after reset release, and each R beat is registered before it is written into
the entry's line. The beat with ``RLAST`` is half 1. An error on either beat
makes the read complete with SLVERR, for which the error of beat 0 is kept
per entry.

8.2 Outstanding-write table
---------------------------

The outstanding-write table has ``OWT_DEPTH`` (16) entries, allocated in s3
by a result with a victim or walk write-back or with ``mem_write``. An entry
holds the line, the data source (a write-back slot or a request entry) and a
wait mask of the older entries of the same line that have no B yet. The tag
pipeline's write credit guarantees a free entry.

An entry becomes eligible for its AW when its data is ready and its wait
mask is clear, and it sends exactly one AW. A request write has its data in the line buffer already.
A write-back becomes ready when the data array reports its slot filled. The
AW pick is round-robin over the ready entries, and ``AWID`` is the table
index. A read or write of a line waits for every older write of that line,
and the line chains keep requests of one line apart, so at most one transfer
of a line is outstanding at a time.

``BREADY`` is high from the cycle after reset release. A B is registered and
then frees its entry and its credit and clears its bit in every wait mask.
The B of a request write goes to the tracker with OKAY or SLVERR. The B of a
write-back has no requester, so an error logs WRITEBACK with the line. Each
entry records whether a walk result allocated it, and the B of such an entry
pulses ``mem_mnt_walk_bdone`` to the maintenance unit.

8.3 Write jobs
--------------

The sources of the AWs are pushed into an order queue as the AW register is
loaded, so W beats follow AW order. The W register loads one beat a cycle,
reading the line buffer in the loading cycle, and ``WLAST`` is high on beat
1. A write-back slot is freed once its second beat is in the W register. The
free goes to the tag pipeline's slot credit.

9 Response return
=================

The R side has two registers in a row. The beat register holds the entry
of the next beat to send, as an index and as a one-hot select, and the beat
number within its burst. The R register holds the beat on the port. A
round-robin arbiter picks one entry among those that offer R and loads it
into the beat register, masking the entries held in the beat and R
registers by their one-hot selects, because both are still shown ready. The
entry's ID, response, length and half are read through the one-hot select
in the beat register's cycle, since they do not change while the entry is
shown ready. The beat register moves a beat into the R register whenever
the R register is empty or taken, and data is read from the entry's line in
that cycle. The pick and the line buffer read therefore fall in different
cycles, at one cycle of hit latency.

A burst stays in the beat register until its last beat has moved, and the
next pick is loaded in that cycle, so bursts follow each other with no idle
cycle. Beat 0 carries the half given by address bit 5 and beat 1 the other
half. Beats beyond the second exist only for refused reads. Data is zero
whenever the response is not OKAY. The handshake of the last beat reports
``rsp_trk_rdone``.

The B side picks one entry among those that offer B, loads the B register,
and reports ``rsp_trk_bdone`` at the handshake. The order of each ID is kept
by the tracker's ID chains, so both picks are free among the entries they
see.

10 Maintenance
==============

10.1 Init walk
--------------

The maintenance unit leaves reset in its init state and offers one
``INIT`` op a cycle for sets 0 to SETS-1. The first op waits one cycle,
because the data array's room flags are low in the first cycle after reset.
Consecutive sets fall into different banks, and nothing else is issued, so
one set is cleared each cycle from cycle 3. The unit then waits for the
result of the last set and sets ``STATUS.INIT_DONE``, which counting from
the RTL is readable from cycle SETS + 6. The ingress registers the flag once
more, so ``ARREADY`` and ``AWREADY`` rise in cycle SETS + 7 (2,055 at the
default build).

10.2 Maintenance walks
----------------------

A walk runs through the states below.

==========  ===============================================================
State       Work
==========  ===============================================================
idle        waits for an accepted command, then starts at set 0 with every
            way in the visit mask
issue       offers the visit op while its bank is free
wait        waits for the visit's result, then revisits the set with the
            remaining ways or moves to the next set
drain       after the last set, waits until every write-back of the walk
            has its B
==========  ===============================================================

One visit is in flight at a time. A visit that the tag pipeline does not
take, for want of a free bank or of credits, is offered again with no
effect. A visit meets requests in the order of the tag decisions.

In the decide stage, the recorded ways of a visit are the ways of the visit
mask that are valid and, for a partition walk, owned by the partition. The
handled ways are the recorded ways that are not locked. The first visit of a
set has a mask of all ones, and each later visit has the ways that the
previous visit left, so ways filled or taken over after the first visit are
not added. The handling of each kind is given below.

===============  =======================================================
Kind             Handled ways
===============  =======================================================
CLEAN            clean ways done, the lowest dirty way written back and
                 made clean
CLEAN_INVAL      clean ways and the lowest dirty way made invalid, that
                 dirty way written back
INVAL            every handled way made invalid
===============  =======================================================

The ways left for a revisit are the recorded ways that are not done, which
are the locked ways and the dirty ways beyond the first. A write-back takes
a walk entry, a slot and an outstanding-write entry from the result, and its
line enters the table in that cycle, so a later read of the line reaches
memory after the write-back. The walk counts no hit or miss and changes no
re-reference value.

The maintenance unit counts the walk's write-back results up and
``mem_mnt_walk_bdone`` pulses down. The drain state ends in the cycle in
which the count is zero, so the walk ends at the B of its last write-back.
The count cannot exceed ``OWT_DEPTH`` because each write-back holds a table
entry until its B.

A visit whose result reports a recorded way locked and leaves ways for a
revisit raises the hold on the walk's set, and the visit result that leaves
no ways drops it (section 5.5). Requests admitted to the set while the hold
is up wait, so the live requests that hold or may take a lock of the set
form a fixed group. Each of them retires without the walk, so the set is
left after a bounded number of visits. Holding only later requests keeps an
older request of the same ID, on which a lock holder may wait, free to go.

11 Registers
============

The APB port has no wait states. ``PREADY`` rises in cycle 3, the cycle
after the logic leaves reset (interface section 11), and a write takes
effect at the end of its access phase. The partition table sits in flops and
drives the tag pipeline directly, which samples it in s1. The count clears
leave as pulses one cycle after the write.

A maintenance command is refused while a walk runs, while a command
accepted in the previous cycle is still on its way to the maintenance unit,
before the init walk has ended, or for a partition out of range. An
accepted command reaches the maintenance unit one cycle after its access
phase.

The syndrome log is a FIFO of 8 entries that takes up to three pushes a
cycle, from the ingress, the tracker and the memory port in that order,
into consecutive places. A pop in the same cycle makes room for one. Every
push that finds no room adds one to the lost count, which holds at 65,535.
``IRQ_STATUS`` takes a new cause ahead of a clear in the same cycle, and
``slc_soc_irq`` is registered from the enabled causes.

12 Storage
==========

The default build uses 272 ``fakeram7_256x256`` macros. Everything else is
in flops. The storage of each unit at the default build, counted from the
RTL widths, is given below. Flops of handshakes, pointers and small counters
are left out.

================  ==================================================  ============  ======
Unit              Item                                                Flop bits     Macros
================  ==================================================  ============  ======
Ingress           AR and AW input registers                           134
Ingress           write data queue, 8 writes                          128
Ingress           W beat register                                     about 300
Tracker           64 request entries of 96 bits                       6,144
Tracker           2 walk entries                                      38
Tag pipeline      stage registers s1 to s3, with the s3 set           780
Tag pipeline      occupancy, hit and miss counts, 16 partitions       1,280
Tag pipeline      4 banks of 512 rows by 464 bits                                   16
Data array        4 bank queues of 16 ops and a head, 22 bits each    1,496
Data array        4 banks of 8,192 lines by 512 bits                                256
Line buffer       64 entry lines with strobes                         36,864
Line buffer       8 write-back slots                                  4,096
Memory port       read queue, 64 reads of 38 bits                     2,432
Memory port       read wait masks, 64 by 16                           1,024
Memory port       park, 16 reads with wait masks and ages             1,136
Memory port       outstanding-write table, 16 entries                 928
Memory port       R, AR, AW and W registers, W order queue            about 830
Response return   beat, R and B registers with their selects          about 430
Registers         partition table                                     560
Registers         syndrome log, 8 entries of 56 bits                  448
================  ==================================================  ============  ======

13 Decisions made in the RTL
============================

The slice's architecture leaves the points below open, and the RTL settles
them as follows.

- The ingress has one input register for AR and one for AW, an acceptance
  order flag between them and a write data queue of 8 admitted writes.
  Admission needs room in that queue for a write.
- The tracker entry for the next admission is chosen one cycle ahead from
  the free entries, and one entry retires a cycle.
- The ID chain releases a waiter when its predecessor's response has left,
  not at retirement.
- Tag ops reserve write-back slots, outstanding-write entries and walk
  entries at issue and give back what the result does not use, so a result
  never waits. Read and full-line write lookups therefore wait while either
  pool is empty, even when they hit.
- The data array's bank queues feed back into the tag pipeline's bank rule
  as room, with fixed thresholds for the ops in flight.
- The result of an op reaches every unit in s3, one cycle after decide. A
  write-back's line enters the outstanding-write table and a miss loads the
  AR register there. Results are in decide order, so a later read of the
  line still finds the entry.
- The memory port keeps reads that wait for a write in a park of 16, so
  that reads of other lines pass them.
- ``RREADY`` and ``BREADY`` are always high after reset, and R and B are
  registered on entry.
- A write-back slot is freed when its second beat is in the W register.
  The walk's drain state waits for the B of every write-back of the walk.
- A walk keeps one visit in flight, and its revisit mask comes from the
  result.
