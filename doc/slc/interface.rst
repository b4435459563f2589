.. ============================================================================
.. interface.rst : system cache slice interface specification
.. ============================================================================

================================================
Congaree-HN System Cache Slice: Interface
================================================

1 Function
==========

The system cache slice is a memory-side, write-back cache for one quarter of
physical memory. It takes reads and writes of 64-byte lines on a 256-bit
AXI4 slave port, holds lines in a set-associative array, and reads and
writes memory through a 256-bit AXI4 master port. Four slices sit side by
side, and the slice number comes from a strap. Registers sit on APB.

The slice is below the point of coherence. It keeps no coherence state and
is never snooped. Every access to an address it serves is looked up,
whatever its cache attributes, and a non-allocating access still sees the
data that the slice holds. Software sees the slice only through performance,
the partition table and the maintenance walks.

Every request names a partition on its AXI user bits. Each partition has an
enable, a read-allocate and a write-allocate bit, a mask of the ways it may
allocate into and a capacity limit in lines. Software can clean, clean and
invalidate, or invalidate the whole slice or one partition.

The slice has one clock, ``clk`` (333 MHz), and one active-low asynchronous
reset, ``rst_n``. Everything in this document is synchronous to ``clk``.

2 Parameters
============

The build parameters are set by the defines ``CGHN_SLC_SETS``,
``CGHN_SLC_WAYS``, ``CGHN_SLC_TRK_DEPTH`` and ``CGHN_SLC_PARTITIONS``. Each
is a power of two. Four builds are shipped, as listed below.

=========  ========  ========  =============  ==============  =========
Build      ``SETS``  ``WAYS``  ``TRK_DEPTH``  ``PARTITIONS``  Capacity
=========  ========  ========  =============  ==============  =========
default    2048      16        64             16              2 MiB
min        256       4         16             2               64 KiB
mid        2048      8         64             8               1 MiB
max        4096      16        128            32              4 MiB
=========  ========  ========  =============  ==============  =========

``SETS`` is the number of sets, ``WAYS`` the ways of each set,
``TRK_DEPTH`` the number of requests that can be live at once and
``PARTITIONS`` the number of partitions with a table entry. The sizes in the
next table are the same in every build.

===============  =====  ====================================================
Name             Value  Meaning
===============  =====  ====================================================
``ID_W``         8      upstream ID width
``MEM_ID_W``     8      memory port ID width
``WALK_DEPTH``   2      internal entries for walk write-backs
``WB_DEPTH``     8      write-back slots
``OWT_DEPTH``    16     outstanding memory writes
``LOG_DEPTH``    8      syndrome log entries
===============  =====  ====================================================

The derived values that a user sees are given below.

============  ========================  =======  =====  =====  =====
Name          Rule                      default  min    mid    max
============  ========================  =======  =====  =====  =====
``LINES``     SETS x WAYS               32768    1024   16384  65536
``SET_W``     clog2(SETS)               11       8      11     12
``TAG_W``     32 - SET_W                21       24     21     20
``WAY_W``     clog2(WAYS)               4        2      3      4
``OCC_W``     clog2(LINES + 1)          16       11     15     17
============  ========================  =======  =====  =====  =====

3 Address map
=============

Physical addresses are 40 bits. The fields of an address are given below.

==================  ===================  ==========================================
Bits                Default              Meaning
==================  ===================  ==========================================
4:0                 4:0                  byte in a 32-byte beat
5                   5                    half of the line (0 for bytes 31:0)
7:6                 7:6                  slice number
SET_W+7:8           18:8                 set index
39:SET_W+8          39:19                tag
==================  ===================  ==========================================

A slice serves the addresses whose bits 7:6 equal its strap
``soc_slc_instance``, and consecutive lines go to consecutive slices. The set
index and the tag leave out the offset and the slice bits. In this document
a line is named by its address with bits 5:0 zero.

4 Ports
=======

4.1 Upstream port
-----------------

The upstream port is an AXI4 slave with the signals below. ``ID_W`` is 8.

======================  ====  =====  ================================================
Port                    Dir   Width  Description
======================  ====  =====  ================================================
``up_slc_arvalid``      in    1      read address valid
``slc_up_arready``      out   1      read address ready
``up_slc_arid``         in    8      read ID
``up_slc_araddr``       in    40     read address
``up_slc_arlen``        in    8      beats minus one
``up_slc_arsize``       in    3      beat size
``up_slc_arburst``      in    2      burst type
``up_slc_arlock``       in    1      ignored
``up_slc_arcache``      in    4      bit 2 is the read-allocate hint, others ignored
``up_slc_arqos``        in    4      ignored
``up_slc_aruser``       in    5      partition
``slc_up_rvalid``       out   1      read data valid
``up_slc_rready``       in    1      read data ready
``slc_up_rid``          out   8      read ID
``slc_up_rdata``        out   256    read data
``slc_up_rresp``        out   2      read response
``slc_up_rlast``        out   1      last beat of the burst
``up_slc_awvalid``      in    1      write address valid
``slc_up_awready``      out   1      write address ready
``up_slc_awid``         in    8      write ID
``up_slc_awaddr``       in    40     write address
``up_slc_awlen``        in    8      beats minus one
``up_slc_awsize``       in    3      beat size
``up_slc_awburst``      in    2      burst type
``up_slc_awlock``       in    1      ignored
``up_slc_awcache``      in    4      bit 3 is the write-allocate hint, others ignored
``up_slc_awqos``        in    4      ignored
``up_slc_awuser``       in    5      partition
``up_slc_wvalid``       in    1      write data valid
``slc_up_wready``       out   1      write data ready
``up_slc_wdata``        in    256    write data
``up_slc_wstrb``        in    32     byte strobes
``up_slc_wlast``        in    1      ignored, the beat count comes from AWLEN
``slc_up_bvalid``       out   1      write response valid
``up_slc_bready``       in    1      write response ready
``slc_up_bid``          out   8      write ID
``slc_up_bresp``        out   2      write response
======================  ====  =====  ================================================

4.2 Memory port
---------------

The memory port is an AXI4 master with the signals below. ``MEM_ID_W`` is 8.

======================  ====  =====  ================================================
Port                    Dir   Width  Description
======================  ====  =====  ================================================
``slc_mem_arvalid``     out   1      read address valid
``mem_slc_arready``     in    1      read address ready
``slc_mem_arid``        out   8      read ID, the tracker entry
``slc_mem_araddr``      out   40     line address
``slc_mem_arlen``       out   8      always 1
``slc_mem_arsize``      out   3      always 5 (32 bytes)
``slc_mem_arburst``     out   2      always INCR
``mem_slc_rvalid``      in    1      read data valid
``slc_mem_rready``      out   1      read data ready
``mem_slc_rid``         in    8      read ID
``mem_slc_rdata``       in    256    read data
``mem_slc_rresp``       in    2      read response
``mem_slc_rlast``       in    1      last beat, marks beat 1
``slc_mem_awvalid``     out   1      write address valid
``mem_slc_awready``     in    1      write address ready
``slc_mem_awid``        out   8      write ID, the outstanding-write entry
``slc_mem_awaddr``      out   40     line address
``slc_mem_awlen``       out   8      always 1
``slc_mem_awsize``      out   3      always 5 (32 bytes)
``slc_mem_awburst``     out   2      always INCR
``slc_mem_wvalid``      out   1      write data valid
``mem_slc_wready``      in    1      write data ready
``slc_mem_wdata``       out   256    write data
``slc_mem_wstrb``       out   32     byte strobes
``slc_mem_wlast``       out   1      high on beat 1
``mem_slc_bvalid``      in    1      write response valid
``slc_mem_bready``      out   1      write response ready
``mem_slc_bid``         in    8      write ID
``mem_slc_bresp``       in    2      write response
======================  ====  =====  ================================================

4.3 Clock, reset, registers and interrupt
-----------------------------------------

The remaining ports are listed below. The APB port is the slave of
section 14.

======================  ====  =====  ================================================
Port                    Dir   Width  Description
======================  ====  =====  ================================================
``clk``                 in    1      clock, 333 MHz
``rst_n``               in    1      asynchronous reset, active low
``soc_slc_instance``    in    2      slice number strap, static
``apb_slc_psel``        in    1      select
``apb_slc_penable``     in    1      access phase
``apb_slc_pwrite``      in    1      write
``apb_slc_paddr``       in    12     byte address
``apb_slc_pwdata``      in    32     write data
``slc_apb_prdata``      out   32     read data
``slc_apb_pready``      out   1      ready, low in reset
``slc_apb_pslverr``     out   1      error, for a refused maintenance command
``slc_soc_irq``         out   1      interrupt, active high, level
======================  ====  =====  ================================================

5 Upstream transfers
====================

5.1 Accepted forms
------------------

The slice serves bursts that stay inside one 64-byte line. A request is
accepted in the form of service when ``AxSIZE`` is 5 (32 bytes), ``AxLEN``
is 0 or 1, and the burst and address match a row of the table below. The
table gives the half of the line that each beat carries.

=========  =====  ==================  ===========  ===========
Burst      AxLEN  Address condition   Beat 0       Beat 1
=========  =====  ==================  ===========  ===========
INCR       0      none                addr[5]      none
INCR       1      addr[5] is 0        half 0       half 1
WRAP       1      addr[4:0] is 0      addr[5]      the other half
=========  =====  ==================  ===========  ===========

Address bits 4:0 are otherwise ignored. Every beat carries the aligned
32-byte half, and the bytes that a write changes are given by ``WSTRB``
alone. ``AxLOCK`` and ``AxQOS`` are ignored. An exclusive access is served as a
normal access and gets OKAY, not EXOKAY.

A write is a full-line write when ``AWLEN`` is 1 (INCR or WRAP) and all 32
strobe bits are set on both beats. Every other write, one with all strobes
clear included, is a partial write.

5.2 Refused requests
--------------------

A request is refused with DECERR when its address bits 7:6 differ from
``soc_slc_instance``. Otherwise it is refused with SLVERR when its form is
not one of section 5.1. The refused forms are:

- ``AxSIZE`` other than 5,
- ``AxLEN`` above 1,
- a FIXED burst or the reserved burst type 3,
- a WRAP burst with ``AxLEN`` 0,
- an INCR burst with ``AxLEN`` 1 and address bit 5 set,
- a WRAP burst with ``AxLEN`` 1 and address bits 4:0 not zero.

A refused request is not looked up and changes no state, and it is not
counted in any partition counter. It takes a tracker entry like any other
request and keeps its place in the order of its ID. A refused read returns
``ARLEN`` + 1 beats, each with the error response and zero data, and
``RLAST`` on the last. A refused write takes all ``AWLEN`` + 1 of its W
beats, discards them, and then gets B with the error response. Each refusal
writes one syndrome log entry of cause ADDRESS (for DECERR) or FORM (for
SLVERR), section 9.

5.3 Write data
--------------

The slice takes W beats only for writes whose AW it has accepted, in the
order of the AWs, one beat a cycle. ``WREADY`` may stay low until the AW of
the beat has been accepted and has a tracker entry. The master must be
able to hold W data until then, as AXI4 allows. The number of beats of a
write is ``AWLEN`` + 1, and ``WLAST`` is not checked. Beat n of a served
write carries the half given for it in section 5.1, and only its strobed
bytes are written.

5.4 Order
---------

A request is accepted in the cycle of its AR or AW handshake. The slice is
the point of serialization for its lines, and the requests of one line take
effect in the order in which they were accepted. An AR and an AW accepted in
the same cycle take effect with the read first, and the read does not see
that write.

A read therefore returns, for each byte of its beats, the value of the last
served write accepted before it whose strobe for that byte was set, or the
memory value if there is none. A read accepted after the B of a write sees
that write. Section 6.4 gives the few cases in which a byte's value is not
known.

Responses follow these rules:

- The R bursts of one ID are returned in the order in which the reads were
  accepted, and the B responses of one ID in the order in which the writes
  were accepted. Refused requests keep their place in this order.
- Responses of different IDs may come in any order, also when they are of
  one line.
- The beats of one R burst are not interleaved with those of another.
- R and B are independent of each other.

6 Request outcomes
==================

6.1 Lookup and allocation
-------------------------

Every served request is looked up in its set. A hit is a valid way whose tag
equals the request's tag, whatever partition owns the line. A hit is served
from the slice for every partition, an out-of-range one included, and the
line keeps its owner.

A request of partition P (``AxUSER``) may allocate on a miss only when all
of the following hold. P is in range when it is below ``PARTITIONS``.

===============  ===================================  ===================================
Term             Read                                 Full-line write
===============  ===================================  ===================================
slice            ``CTRL.ENABLE`` set                  ``CTRL.ENABLE`` set
partition        P in range, ``PART_CFG[P].ENABLE``   P in range, ``PART_CFG[P].ENABLE``
                 set                                  set
policy           ``PART_CFG[P].READ_ALLOC`` set       ``PART_CFG[P].WRITE_ALLOC`` set
hint             ``ARCACHE[2]`` set                   ``AWCACHE[3]`` set
victim           a way qualifies (section 7.2)        a way qualifies (section 7.2)
===============  ===================================  ===================================

A partial write never allocates. A request that may not allocate, or for
which no way qualifies, is served without allocating.

6.2 Outcome table
-----------------

The outcome of every served request is given below. The victim write-back
of an allocation is made only when the victim was valid and dirty.

.. list-table::
   :header-rows: 1
   :widths: 24 26 28 22

   * - Case
     - Tag change
     - Data and memory
     - Response
   * - Read hit
     - way re-reference value 0
     - line read from the array
     - R from the array, OKAY
   * - Read miss, allocating
     - victim way gets the line, valid, clean, owner P, re-reference 2
     - victim write-back, memory read, fill of the array
     - R from the memory data, OKAY or SLVERR
   * - Read miss, not allocating
     - none
     - memory read
     - R from the memory data, OKAY or SLVERR
   * - Full-line write hit
     - dirty, re-reference 0
     - array write
     - B OKAY after the array write
   * - Partial write hit
     - dirty, re-reference 0
     - array read, merge of the strobed bytes, array write
     - B OKAY after the array write
   * - Full-line write miss, allocating
     - victim way gets the line, valid, dirty, owner P, re-reference 2
     - victim write-back, array write, no memory read
     - B OKAY after the array write
   * - Full-line write miss, not allocating
     - none
     - memory write of the whole line
     - B after the memory B
   * - Partial write miss
     - none
     - memory write of the strobed bytes
     - B after the memory B
   * - Refused read or write
     - none
     - none
     - error response (section 5.2), a write's B after its last W beat

A B that follows a memory B carries OKAY when ``BRESP`` was OKAY and SLVERR
otherwise. An error B also writes a syndrome
log entry of cause WRITE.

6.3 Read data and errors
------------------------

Each R beat carries the 32-byte half of the line given in section 5.1, from
the array on a hit and from the memory data on a miss. A memory read
returns both halves, and a served read of one beat uses only its own half.

A memory read has an error when either of its beats has an ``RRESP`` other
than OKAY. The requester then gets SLVERR on every beat of its read, with
zero data, and a syndrome log entry of cause READ is written. An allocating
read whose memory read fails keeps nothing. Its way is made invalid again,
the occupancy of P falls back, and no later request can hit the line before
that has happened. The victim it displaced stays displaced, and its
write-back is made as usual. A read with an error still counts as a miss.

6.4 Values that are not known
-----------------------------

The value of a line is known at every point except in the cases below, and
a reference model must treat the bytes concerned as unknown until they are
next written.

- A memory write with an error ``BRESP`` (a partial or non-allocating write,
  a victim write-back or a walk write-back) leaves the bytes it wrote as
  the memory left them. A line that a walk write-back with an error left
  valid and clean in the slice keeps its value while it stays there.
- An INVAL walk drops the dirty data of the lines it handles (section 8).

7 Partitions and replacement
============================

7.1 Partition table
-------------------

Each partition P below ``PARTITIONS`` has an entry with an enable, a
read-allocate and a write-allocate bit, a way mask and a limit in lines
(section 14). The slice keeps for each partition its occupancy, which is the
number of valid lines that P owns, and its hit and miss counts. A line is
owned by the partition that allocated it, and no later access changes the
owner.

A request takes its table values, ``CTRL.ENABLE`` and the occupancy when it
reaches its tag decision. A request accepted after the APB access phase of a
table or ``CTRL`` write sees the new value. A request accepted before the
end of that access phase may see the old or the new value. Lowering a limit
or clearing bits of a mask evicts nothing at once.

7.2 Victim choice
-----------------

Each way holds a 2-bit re-reference value. A hit sets it to 0 and an
allocated line gets 2. The victim of an allocating request of partition P is
chosen in one step as follows, where the first way of a group is the one with
the lowest index and the locked ways are those of section 7.4.

#. The candidates are the ways of P's mask that are not locked.
#. If P's occupancy is equal to or above P's limit, the candidates are cut
   to the valid ways that P owns. The victim is the first candidate with the
   highest re-reference value.
#. Otherwise, if a candidate is invalid, the victim is the first invalid
   candidate. No value ages.
#. Otherwise the victim is the first candidate with the highest
   re-reference value.
#. If no candidate is left, the request does not allocate.

When the victim was chosen by its re-reference value (steps 2 and 4), every
candidate of that step ages by 3 minus the highest value in the same
write, so the highest becomes 3. The victim then gets the new line and the
value 2.

An allocation adds one to P's occupancy and, if the victim was valid,
subtracts one from the occupancy of the victim's owner. A partition at its
limit therefore replaces only its own lines and its occupancy does not grow.
An occupancy never rises above its limit through allocations. After software
lowers a limit below the occupancy, the partition allocates only over its
own lines until invalidations bring it under the limit.

A miss that does not allocate changes no way of the set.

7.3 Counters
------------

Every served request of an in-range partition P adds one to P's hit count
when it hits and to its miss count when it misses, at its tag decision. This
holds whatever the enables and the policy. Refused requests and requests of
an out-of-range partition count nothing, and walks count nothing. The
counts are 32 bits wide and wrap. Any write to ``PART_HITS`` or
``PART_MISSES`` clears it. A request accepted after the access phase of the
clearing write is counted after the clear, and one accepted before it may be
counted before or after.

The occupancy changes at the tag decision. It rises by one for every
allocation of P, and falls by one for every valid line of P that is taken as
a victim, invalidated by a walk, or removed by a failed fill.

7.4 Locked ways
---------------

A way is locked from the tag decision of a request that hits or allocates
it until that request has retired, which is after its response and, for an
allocating read, after its fill has been written or, when the fill failed,
after its way has been made invalid again. A walk write-back locks
its way until the line's data has been copied out of the array. A locked way
is never a victim and is skipped by walk visits. A hit on a locked way is
served as usual. Locks are not visible at the ports, but they decide which
way is chosen. A model that predicts victims exactly must therefore know
which requests are live (section 7.5).

7.5 Decision order
------------------

The requests of different lines reach their tag decisions in an order that
is free within these rules:

- A request reaches its decision after it was accepted. A write reaches it
  after its last W beat.
- A served request reaches its decision after every earlier accepted,
  served request of its line has retired.

With no other request live, a request retires within 16 cycles of its last
response. When no walk runs and each request is accepted at least 16 cycles
after the last response of the one before, the decisions come in acceptance
order and no lock is held. Hits, victims, re-reference values and counts
then follow from sections 7.2 and 7.3 alone.
Under concurrent traffic a model checks those sections as rules (every
allocation inside the mask, no occupancy above a limit that was not lowered,
every occupancy equal to the valid lines that the partition owns, and one
hit or miss for each served request of an in-range partition).

8 Maintenance walks
===================

8.1 Commands
------------

A maintenance walk is started by a write to ``MAINT_CMD``. The command
names a kind and a scope. The kinds are given below.

===============  ==========================================================
Kind             Effect on each handled way
===============  ==========================================================
CLEAN            a dirty line is written to memory and stays valid, clean
CLEAN_INVAL      a dirty line is written to memory and made invalid, a clean
                 line is made invalid
INVAL            the line is made invalid, dirty data is dropped
===============  ==========================================================

The scope is the whole slice, or the lines that one partition owns. A
command is refused with ``PSLVERR`` and changes nothing when a walk is
running, when the init walk of section 11 has not ended, or when it names a
partition that is not in range. A write with ``KIND`` 0 is no command and
is never refused.

8.2 Visits
----------

A walk visits the sets from 0 to SETS-1 in order. A visit is one tag
operation of a set. It meets requests in the order of the tag decisions, so
its order against a request that is live during the walk is free.

The first visit of a set records its ways in scope: the valid ways, and for
a partition walk only those that the partition owns. At each visit the
recorded ways that are still valid (and still owned by the partition, for a
partition walk) and not locked are handled as follows:

- CLEAN handles every clean way at once. Of the dirty ways it writes back
  the one with the lowest index and leaves the others for later visits.
- CLEAN_INVAL makes every clean way invalid. Of the dirty ways it writes
  back the one with the lowest index, makes it invalid and leaves the
  others for later visits.
- INVAL makes every way invalid.

Each visit writes back at most one line. A way that is done, or that is no
longer valid or in scope, leaves the record. While a recorded way is left,
the set is visited again. A way that a visit finds locked stays recorded
and is handled at a later visit. A visit whose write-back finds no free
write-back slot, outstanding-write entry or walk entry is not taken and is
made again, with no effect on the outcome.

A walk changes no re-reference value and counts no hit or miss. Every line
it makes invalid subtracts one from its owner's occupancy. A walk
write-back carries the line's tag and set, goes to memory like a victim
write-back (section 10) and logs a WRITEBACK entry on an error ``BRESP``.

Ways are recorded, not lines. A line that is allocated into a recorded way
after the first visit of its set is handled if a later visit finds it.
A line that is allocated into a way that was not recorded, or that is
dirtied by a hit after the way was done, is behind the walk and stays.
Software that flushes a partition clears its allocation bits first.

8.3 Completion
--------------

A walk ends when the last visit of set SETS-1 has been decided and, for
CLEAN and CLEAN_INVAL, every write-back the walk started has had its
``BRESP``. ``MAINT_STATUS.BUSY`` then falls, ``MAINT_STATUS.DONE`` is set
and ``IRQ_STATUS.WALK_DONE`` is set.

The work of a set is fixed at its first visit. With no request live during
the walk, a set with d recorded dirty ways is visited max(1, d) times by
CLEAN and CLEAN_INVAL and once by INVAL. Such a walk makes SETS visits plus
one for each dirty line beyond the first in its set. Under traffic a set
needs further visits only for recorded ways that a visit found locked. Each
lock is held by a live request, which retires without waiting for the walk.
Requests accepted after the command never add recorded ways.

Two rules keep requests from holding a walk back:

- When a visit finds a recorded way locked and leaves ways to a later
  visit, every request of that set accepted after the visit reaches its tag
  decision only after the walk has left the set. A request accepted shortly
  before the visit may be held as well, and a failed fill's invalidate is
  never held.
- A visit that waits for a write-back slot, an outstanding-write entry or a
  walk entry takes them ahead of requests. While it waits, no request that
  needs a slot or an outstanding-write entry reaches its decision.

When a walk ends, every line in scope that was valid when the command was
written, and was not allocated, written or evicted by a request while the
walk ran, has been handled. For a line that requests used during the walk,
whether it was handled is free.

8.4 Walk duration
-----------------

A walk ends within a bounded time whatever the traffic. The bound below is
given for a CLEAN walk of the whole slice that starts with no dirty line,
while the masters write full lines to one set at the full rate of the
upstream port and the memory accepts one W beat every P cycles and returns
each B within L cycles of the last W beat. The walk ends, counted from the
access phase of the ``MAINT_CMD`` write to the cycle in which
``MAINT_STATUS.DONE`` is set, within T cycles, where::

    T = (SETS + WAYS + TRK_DEPTH) x (8 + 2P + L) + (TRK_DEPTH + OWT_DEPTH) x 2P + L

A visit takes at most 8 + 2P + L cycles, of which 2P + L is the wait
for a write-back slot and an outstanding-write entry to come back. The walk
makes one visit for each set, one for each dirty way of the written set and
at most one for each request of that set that was live when the walk first
found a way of it locked. The second term covers the write-backs of those
requests and the B of the last walk write-back. The values for P = 2 and
L = 20 are given below.

=========  ======
Build      T
=========  ======
default    68,436
min        8,980
mid        68,180
max        136,276
=========  ======

9 Syndrome log and interrupt
============================

9.1 Log entries
---------------

The syndrome log is a FIFO of ``LOG_DEPTH`` (8) entries. Each entry holds a
cause, an ID, a user value and an address, read through the registers of
section 14. The causes are given below.

=====  ==============  ==================================  ===============  =========
Code   Cause           Logged when                         ID and user      Address
=====  ==============  ==================================  ===============  =========
1      ``FORM``        a request is refused with SLVERR    the request's    ``AxADDR``
2      ``ADDRESS``     a request is refused with DECERR    the request's    ``AxADDR``
3      ``READ``        a requester's memory read fails     the request's    line
4      ``WRITE``       a requester's memory write fails    the request's    line
5      ``WRITEBACK``   a victim or walk write-back fails   zero             line
=====  ==============  ==================================  ===============  =========

A refused request logs its address as given on AR or AW. Every other entry
logs the line address with bits 5:0 zero and bits 7:6 equal to the strap. A
WRITE entry comes from a partial write or a non-allocating full-line write.

The log takes up to three entries a cycle, one each from the ingress, the
tracker and the memory port, in that order, while it has room. A pop in the
same cycle makes room for one entry of that cycle. Every entry that finds
the log full is dropped and adds one to ``LOG_STATUS.LOST``, which holds at
65,535. Each error gives exactly one entry or one count in ``LOST``. Errors
that arise within a few cycles of each other may enter the log in either
order.

9.2 Interrupt
-------------

``IRQ_STATUS`` has three causes. ``WALK_DONE`` is set when a maintenance
walk ends, ``LOGGED`` when an entry enters the log and ``LOST`` when an
entry is dropped. A write-back error therefore reaches the interrupt through
``LOGGED`` or ``LOST``. ``slc_soc_irq`` is a register output. It is high
from the cycle after a bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both set, and low from the cycle after no such pair is
left. A cause that comes in the cycle of a write that clears it stays set.

10 Memory port
==============

Every memory transfer is one line: an INCR burst of two 32-byte beats
(``len`` 1, ``size`` 5), beat 0 for bytes 31:0, at the line address with
bits 5:0 zero and bits 7:6 equal to ``soc_slc_instance``. The transfers are
listed below.

=======================  ====================  ===========================================
Transfer                 ID                    Made for
=======================  ====================  ===========================================
read                     tracker entry, below  a read miss, allocating or not
                         ``TRK_DEPTH``
write, all strobes set   outstanding-write     a victim write-back, a walk write-back or a
                         entry, below 16       non-allocating full-line write
write with strobes       outstanding-write     a partial write miss, with the strobes of
                         entry, below 16       the request and zero strobes elsewhere
=======================  ====================  ===========================================

The data of a strobe bit that is zero has no defined value. A victim
write-back carries the victim's value at the decision that evicted it, and a
walk write-back the line's value at its visit.

The memory port keeps the order of each line. A read or write of a line is
not issued on AR or AW while a write of that line decided before it has no
B. A request reaches memory only after the earlier requests of its line have
retired. As a result at most one transfer of a line is outstanding on the
memory port at a time, and a read that follows a write-back of its line
reads the written-back data.

Up to ``TRK_DEPTH`` reads and 16 writes are outstanding, and no two
outstanding reads, or two outstanding writes, share an ID. W beats follow
the order of the AWs, and ``WLAST`` is high on beat 1. The memory must
return two R beats for each AR, in order within the ID and with ``RLAST`` on
the second only, and one B for each AW. Beats of different IDs may
interleave, and R and B of different IDs may come in any order. The slice
can hold ``RREADY`` and ``BREADY`` low. An ``RRESP`` or ``BRESP`` other than
OKAY is an error. A write error of a requester goes back in its B (section
6.2), a read error in its R (section 6.3), and a write-back error, which has
no requester, is logged (section 9).

A read or a full-line write reserves a write-back slot and an
outstanding-write entry before its lookup, because whether it allocates
over a dirty line is known only at the lookup. A partial write reserves an
outstanding-write entry. A full write-back buffer or outstanding-write
table therefore delays every request that reserves one, hits included, and
the reservation is returned after the lookup when it was not used. The
same holds for a full tracker (section 12).

11 Reset
========

The slice has one clock domain and one reset. ``rst_n`` is asserted
asynchronously, and its release is synchronized to ``clk`` by two register
stages. Cycles are counted from cycle 0, the first cycle in which ``rst_n``
is high, and the logic leaves reset at the start of cycle 2.

From cycle 2 the init walk makes every way of every set invalid, one set at
a time from set 0 to SETS-1. ``STATUS.INIT_DONE`` is set when it ends, no
later than cycle SETS + 10 (2,058 at the default). ``slc_up_arready``,
``slc_up_awready`` and ``slc_up_wready`` are low in reset and until the init
walk has ended, and on an idle slice ``slc_up_arready`` and
``slc_up_awready`` are high from that cycle on. No upstream transfer is
therefore accepted while the logic behind the port is in reset or
initializing. In reset the slice also holds every other valid and ready
output of both AXI ports low.

``slc_apb_pready`` is low in cycles 0 to 2 and high in every access phase
from cycle 3 on, so an APB transfer whose access phase starts before cycle 3
waits until then. Registers can be read and written during the init walk,
and a maintenance command is refused until it ends.

After reset every way is invalid and every occupancy and count is zero.
``CTRL.ENABLE`` is clear and nothing allocates until software sets it.
Every partition entry is disabled, with its mask all ones and its limit
``LINES``. The log is empty and every interrupt cause and enable is clear.
A reset in mid-traffic abandons every transfer in flight on both AXI ports
and drops the slice's dirty data. The masters and the memory must
therefore be reset with the slice.

12 Requests that meet
=====================

The table below gives the outcome wherever requests or walk steps meet on
one line, set, way or resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Two requests of one line, any mix of reads, full and partial writes
     - They take effect in acceptance order (section 5.4). The later one
       reaches its tag decision only after the earlier one has retired, so
       a read sees every earlier write, and a write after a read does not
       change what the read returns. Their responses follow the order of
       section 5.4, which is free between different IDs.
   * - An AR and an AW of one line accepted in the same cycle
     - The read takes effect first.
   * - Refused requests and other requests of their line
     - A refused request touches no line, waits for no request of its line
       and holds none back. It keeps only its place in the order of its ID.
   * - A victim write-back and a new miss of its line
     - The miss finds the line gone. Its memory read or write is issued
       after the B of the write-back, so a read returns the written-back
       data. An allocating full-line write puts the line in the array, and
       a later write-back of it waits for the first B.
   * - A victim whose line has a live request
     - A request that has hit or allocated a line locks its way, and that
       line cannot be a victim. A live request of the line that has not yet
       reached its decision finds the line gone and misses, as in the row
       above.
   * - A failed fill with requests of its line waiting
     - The waiting requests reach their decisions only after the failed
       line has been made invalid. They miss, and a read reads memory again
       and may allocate again.
   * - A walk visit and a locked way
     - The way is skipped, stays recorded and is handled at a later visit
       of the set if it is still valid and in scope. The visit handles the
       other ways.
   * - A walk write-back and a later request of its line
     - After CLEAN the line stays valid and a read hits. After CLEAN_INVAL
       a read misses and its memory read is issued after the B of the
       walk write-back. A CLEAN that left the line clean, followed by a
       clean eviction and a miss, orders the miss the same way. A write
       that hits the way before the line has been copied out is served and
       leaves the line dirty, and the write-back carries the value before
       that write.
   * - A walk and a request of a line in scope, live during the walk
     - The order is free. The line may be handled before or after the
       request, and for INVAL the request's written data may be dropped.
   * - A hit of one partition on a line of another
     - Served from the slice. The owner and both occupancies stay, the
       way's re-reference value becomes 0, a write makes it dirty, and the
       hit counts for the requester's partition if it is in range.
   * - A partition at its limit with invalid ways in its mask
     - The invalid ways are not candidates. Only the valid, unlocked lines
       that P owns in its mask are, and if there are none the request does
       not allocate.
   * - Allocations of one set that reach their decisions back to back
     - Each decision sees the set as the previous one left it, its victim,
       ages and locks included, and two allocations never take one way.
   * - A table or ``CTRL`` write during traffic
     - A request accepted after the APB access phase sees the new value.
       One accepted earlier may see either value. Nothing is evicted.
   * - A counter clear during traffic
     - As in section 7.3, a request accepted before the clear may be
       counted before or after it.
   * - A maintenance command while a walk runs or before the init walk ends
     - Refused with ``PSLVERR``, and nothing changes.
   * - A full tracker
     - The AR and AW input registers each take one more request, and then
       ``ARREADY`` and ``AWREADY`` stay low until an entry is free.
       Backpressure only.
   * - Full write-back slots or a full outstanding-write table
     - Every request that reserves them waits before its lookup (section
       10), hits included. Backpressure only, and walk visits are made
       again.
   * - The syndrome log full
     - The entry is dropped, ``LOST`` counts it and ``IRQ_STATUS.LOST`` is
       set. Nothing else changes.

13 Performance
==============

The figures below are the targets that the design is measured against.

=================  =====================================================  ==============================
Figure             Condition                                              Target
=================  =====================================================  ==============================
read hit latency   idle slice, AR handshake to the first R beat           within 10 cycles
read miss latency  idle slice, AR handshake to the memory AR              within 7 cycles
hit throughput     random 2:1 read and write mix of whole lines over a    upstream R at 85% of one line
                   warmed footprint that fits, four IDs                   every two cycles
miss throughput    the same mix over four times the capacity, 40-cycle    upstream R at 85% of one line
                   memory, default build                                  every two cycles
=================  =====================================================  ==============================

14 Registers
============

.. include:: interface_registers.rst
