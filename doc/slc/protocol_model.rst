.. ============================================================================
.. protocol_model.rst
.. System cache slice per-line order model
.. ============================================================================

==========================
Slice Protocol Model
==========================

1 Model
=======

The per-line order of the system cache slice is checked by one Murphi model
(``model/cghn_slc_line.m``) that runs with rumur. It holds one set of the tag
array cycle by cycle through the read, decide and write stages of the tag
pipeline, together with the tracker entries, the data bank queue, the
write-back slot, the outstanding-write table, memory and a clean-invalidate
walk. Constants switch features and the rules of section 7 on and off, and
``model/run.sh`` runs the model in fixed configurations next to the home
node's models. ``make model`` runs the script, which builds every
configuration into ``build/model`` with ``cc -O2 -mcx16`` and fails on any
error and on any run past five minutes.

.. code-block:: sh

   make model                   # every configuration
   model/run.sh slc_req         # one configuration

2 Contents
==========

2.1 Set, Ways and Lines
-----------------------

The set has two ways and two lines map to it. Each way holds a valid bit, a
dirty bit and a tag. The data array holds a copy per way, tagged with the
line it was written for. Replacement values, partition owners, occupancy and
counters are not held. An allocation instead takes its way mask and victim
from a free choice made at every decide: either both ways or one named way,
then an invalid unlocked way of the mask first, else any unlocked valid way
of it. This covers every victim that the re-reference values and any way mask
can give, and it is the only way to get a victim with two lines in two ways.

Each half of a line holds one of two values, the line's last written value
or an older one. A write takes effect in its decide cycle. It then makes
every other copy of the line older (array, memory, write-back slot and data
in flight to memory) and its own data the last written value. Half 0 is
written by every write and half 1 by full-line writes only, so a partial
write that merges the wrong bytes shows as an old half 1.

2.2 Tag Pipeline
----------------

The pipeline has the stages of the microarchitecture. An op issued in cycle
x reads the tag array and samples the lock CAM in cycle x+1 (s1), decides in
x+2 (s2) and writes the set and broadcasts its result in x+3 (s3). The tracker,
the data bank queue, the memory port and the walk take the result at the end
of s3, so the lock CAM shows a new lock from the next cycle. The decide stage
takes the set from s3 when s3 holds an op and from the s1 read otherwise, and
ORs the s1 lock sample with the way of the op in s3 when that op locks one
(hit, allocation, walk write-back).

One op is issued a cycle, and no op is issued while the op in s2 is on the
same bank. With one set, this means that an op never reads in the cycle of a
write. Any eligible op may be issued and any cycle may issue none, which
covers the tracker's pick, the alternation with the maintenance unit and the
stalls of other sets. An op takes its credits at issue (write-back slot,
outstanding-write entry, walk entry) and returns the unused ones at s3.

2.3 Tracker, Data Bank and Memory
---------------------------------

The tracker has two or three request entries and one walk entry. A request
is a read, a full-line write or a partial write, of one line, with one of
one or two IDs and an allocation hint. A write's data is complete when it is
admitted. An entry waits for issue while an older live entry of its line
holds the line chain, and its response waits while an older entry of its ID
and direction has not sent its own. Every outcome of the decide rules is
modelled: read hit, allocating and non-allocating read miss, full-line write
hit, allocating and non-allocating full-line write miss, partial write hit
(merge) and miss (memory write), dirty victims, and failed fills with their
invalidate op (``OP_FILL_FAIL``).

The data bank is one in-order queue of seven entries that serves its head at
any time: victim read to the write-back slot, read to the line buffer, merge
read and array write. The fill write of an allocating read joins the queue
when its memory data is in. The slot is freed when its data leaves for
memory.

The memory port holds the outstanding-write table (two entries). A victim or
walk write-back takes an entry in its result cycle and can be sent once its
data is in the slot. A memory write of a request takes an entry in its result
cycle and is ready at once. Each sent write completes, in any order with the
others, by writing memory and returning B. A memory read is held while an
ordered write of its line has no B. It then returns the memory copy, or
SLVERR when failed fills are on. Memory writes always complete with OKAY.

2.4 Walk
--------

A clean-invalidate walk of the set can start at any time that no walk runs.
Its first visit records the valid ways. In each visit the handled ways are
the recorded ways that are valid and not locked. Clean ones are invalidated,
the first dirty one is invalidated and written back, and the rest stay in
the remaining mask for the next visit, which is issued later as a new op.
A write-back takes the walk entry, which locks the way until the data is in
the slot, and its line enters the outstanding-write table. The walk ends when
a visit leaves nothing and every write-back it started has its B.

3 Properties
============

The model checks the properties in the table below.

.. list-table:: Properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - read value
     - Every read with OKAY returns the last written value in both halves.
   * - one line per set
     - No line is valid in two ways, in the array and in every decided set.
   * - per-line order
     - A request decides only when no older live entry of its line holds
       the line chain, and at most one request per line is past issue.
   * - per-ID order
     - R and B of one ID and direction leave in admission order, which the
       ID chain gives. The progress check shows that the ID and line chains
       never wait on each other.
   * - locks
     - A hit is never on a way that another entry or the walk holds, and the
       fill-fail op finds its own line in its way.
   * - resources
     - The bank queue, write-back slot, outstanding-write table and walk
       entry never overflow, and the credits match them.
   * - pipeline
     - The tag array is never read and written in one cycle, and a result
       arrives only for an entry in the pipeline.
   * - progress
     - From every reachable state, a state with no live entry and no walk
       can be reached (rumur liveness), in the configurations that run it.

4 Configurations and Results
============================

Every configuration has two lines, two ways, one walk entry, one write-back
slot, two outstanding-write entries and a bank queue of seven. The model
with every feature on and three entries had explored 7.3 million states
without an error when the five-minute limit stopped it, so ``run.sh`` checks
it in the five cuts below. The figures were measured by the ``model`` target
(``make model``, which runs ``model/run.sh``) on a shared eight-core machine
that other jobs loaded heavily, so the times vary from run to run.

.. list-table:: Runs
   :header-rows: 1
   :widths: 14 46 14 13 13

   * - Name
     - Configuration
     - States
     - Time
     - Result
   * - slc_req
     - 3 entries, 2 IDs, reads and full-line writes, allocating and not,
       victims, no failed fills, no walk, no liveness
     - 1,282,922
     - 51 s
     - pass
   * - slc_part
     - 2 entries, 1 ID, reads, full-line and partial writes, no failed
       fills, no walk, liveness
     - 90,961
     - 5 s
     - pass
   * - slc_fill
     - 2 entries, 1 ID, reads and full-line writes, failed fills, no walk,
       liveness
     - 45,825
     - 4 s
     - pass
   * - slc_walk
     - 1 entry, 1 ID, every request kind, failed fills, clean-invalidate
       walk, liveness
     - 68,049
     - 3 s
     - pass
   * - slc_all
     - 2 entries, 1 ID, every request kind, failed fills, clean-invalidate
       walk, no liveness
     - 1,767,471
     - 52 s
     - pass

No run combines three entries or two IDs with partial writes, failed fills
or the walk, and the walk's progress is checked with one request entry
only. The two largest runs leave the liveness check out, because its proof
takes longer than the state search itself.

5 Left Out
==========

The model leaves the following out.

* Partitions, occupancy, limits, counters and the re-reference values. The
  free victim choice of section 2.1 covers every victim they can give, but
  the model does not check that a partition stays within its mask or limit.
* Refused requests, the ingress form checks, AxLEN and beat order, and W
  beats. A write is admitted with its data complete.
* The clean and invalidate walks, partition walks, the init walk and more
  than one set or bank. The bank rule is modelled for the one bank.
* The data queue room signal (``dat_tag_bank_room``). The queue is deep
  enough for every op that can be in it, which the model asserts.
* Memory write errors and the syndrome log. A memory read is sent and
  returns in one step, because no write of its line can start while it is
  out.
* The tracker's wait pointers. The line and ID chains are modelled as the
  wait for every older live entry of the line or ID, which is what the
  pointers give.

6 Findings
==========

Each finding below was shown by a counterexample with the named constant set
to ``false`` and is gone with it set to ``true``. The runs used two entries,
one ID and no liveness check, and each stopped at its first error. Finding 1
led to rule 1 of section 7. Findings 2 and 3 show the cases that rules 7 and
8 guard against.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 38 22 16 18

   * - No.
     - Failing case
     - Property that failed
     - Constant
     - Directed test
   * - 1
     - A full-line write evicts dirty X, and a partial write of X issued one
       cycle behind it misses and becomes a memory write. Both writes are
       sent, the write-back first, and memory completes the partial write
       first, because their AWIDs differ. The write-back's old bytes
       overwrite the partial write, and a later read of X returns them.
     - read value
     - ``WRITE_ORDER``
     - model_write_order
   * - 2
     - An allocating read of A takes way 0, and its memory read returns
       SLVERR. The entry gives up its lock at the error, an allocating read
       of B takes way 0, and the invalidate op of A then finds B in way 0
       and would clear it.
     - fill-fail op finds its own line
     - ``FILL_FAIL_HOLDS``
     - model_fill_fail_reuse
   * - 3
     - A clean-invalidate walk writes dirty X back without an
       outstanding-write entry. A read of X misses and reaches memory before
       the write-back completes, and returns the older value.
     - read value
     - ``WALK_ORDER``
     - model_walk_order

With ``WALK_LOCK`` set to ``false`` the walk write-back takes no entry and
locks nothing. The slc_all configuration then explored 1,756,232 states with
no error. A request that takes the way after the walk invalidated it queues
its data write behind the walk's victim read, because both go through the
one in-order bank queue, so the victim data is read first. The lock is kept
all the same (rule 8).

7 Rules for the Specification
=============================

The rules below were decided while writing the model. The model checks the
slice with every one of them.

1. A memory write of a line, from a request or from a write-back, is held
   while an older outstanding-write entry of the same line has no B, as a
   memory read is. Writes with different AWIDs may complete in any order,
   so sending them in table order is not enough.
2. A memory read of a line is held while any outstanding-write entry of the
   line has no B. No new entry of the line can be made while the read is
   out, because the line belongs to the reading entry (line chain head, and
   its locked way for an allocating read).
3. Every op writes its set back in s3, a miss that changes nothing included,
   and no op is issued while the op in s2 is on the same bank. An op then
   never reads its set in the cycle of a write to it, and an op that read
   the set before an older op wrote it is always directly behind that op,
   so the bypass from s3 is the only bypass needed.
4. The tracker records a decision at the end of s3, and the lock CAM shows
   the lock from the next cycle. The decide stage ORs the s1 lock sample with
   the way of the op in s3 (hit, allocation or walk write-back). This covers
   every lock, because the bank rule never leaves a gap of exactly one cycle
   between two ops of one bank.
5. A write takes effect on its line in its decide cycle. The line chain
   makes decide order equal to admission order for each line, so that order
   is the order in which the requests of a line take effect.
6. A hit never meets a way that another request entry holds, because the
   line chain lets one entry of a line past admission. The decide stage
   needs no lock check for a hit, and a locked way is only excluded from
   victims and from walk handling. The model has only the clean-invalidate
   walk, whose written-back line is invalid, so a hit on a way that the walk
   entry holds never arises in it. A CLEAN walk leaves the line valid and
   the design serves such a hit. That case is left to the bank queue order
   of item 8 and to the top-level tests.
7. A failed fill keeps its way lock and the head of its line chain until its
   ``OP_FILL_FAIL`` op has passed decide. The op's tag check then always
   holds.
8. A walk write-back takes the walk entry, which locks the way until the
   data is in the slot, and its line enters the outstanding-write table in
   its decide cycle. The lock is kept although the bank queue order already
   protects the data (section 6), so that the protection does not rest on
   the queue order alone.
9. The fill write of an allocating read joins the bank queue when the
   memory data is in, which is always after the victim read that the same
   decision queued, so the victim is read before the fill overwrites it.
10. A walk step that finds a handled way locked leaves it in the remaining
    mask and is re-issued later as a new op. The walk and every request then
    complete under any interleaving in the configurations with liveness.

8 Counterexamples
=================

Each counterexample is kept as a directed test case in
``dv/slc/tests/cases``, with its initial state, its stimulus in order and
its expected outcome under the rules of section 7. The table below lists
them.

.. list-table:: Directed test cases from the model
   :header-rows: 1
   :widths: 40 60

   * - File
     - Case
   * - model_write_order.txt
     - finding 1, partial write miss behind the write-back of its line
   * - model_fill_fail_reuse.txt
     - finding 2, failed fill whose way is taken before its invalidate op
   * - model_walk_order.txt
     - finding 3, read of a line behind its clean-invalidate write-back
