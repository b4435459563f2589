.. ============================================================================
.. protocol_models.rst : protocol models and their findings
.. ============================================================================

================================================
Congaree-HN Coherent Home Node: Protocol Models
================================================

1 Models
========

The home protocol is checked by two Murphi models that run with rumur before
the protocol RTL is written. The message model (``model/cghn_msg.m``) holds
the clusters, the channels and the home as message handlers. The pipeline
model (``model/cghn_sfpipe.m``) holds the snoop filter read-modify-write
pipeline cycle by cycle, with the tracker state it reads. Each model carries
constants that switch features and the rules in section 5 on and off, and
``model/run.sh`` runs them in fixed configurations.

The script generates each verifier into ``build/model``, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of five minutes. It exits non-zero
on any error, on a configuration that runs past the limit, and on a constant
that the configuration names but the model lacks. ``make model`` runs every
configuration, outside CI, and the figures of sections 2.2 and 3.2 were
measured by the script.

.. code-block:: sh

   model/run.sh                 # every configuration
   model/run.sh msg_line        # one configuration

2 Message model
===============

2.1 Contents
------------

Each cluster is a MOESI cache per line with a write-back buffer. Clean lines
(S and E) are dropped silently or with Evict. A store takes E or M to M and
writes a new value. A write-back moves a dirty line into the buffer and sends
WriteBackFull. The write grant makes the cluster send the buffer with the
state it holds at that moment, and a snoop that hits the buffer is answered
from it. A cluster has at most one request per line outstanding and answers
snoops while it waits.

The six channels are modelled as one message slot per cluster, line and
source, with no order between slots. This allows every order that the
per-channel ordering allows, and more. A slot that is found busy when a
message is sent is an assertion, so the model also shows that no channel ever
holds two messages for one line and one transaction.

The home keeps the snoop filter entry per line (state INV, SC, UQ or OW,
presence vector and owner), one request transaction per line, a wait chain
per line, one back-invalidation entry per line, one scrub entry for the set,
and memory. Every request type of the specification is modelled with the
table and its further rules, and the rules decided in section 5. A request is
admitted, looked up (which writes the expected outcome and records the way),
finishes when every snoop response is in (which writes the final outcome and
sends the answer), and retires at CompAck, write data or the final response.
A request that finds its line busy waits in the chain and is woken into the
replay queue when the line is free. A miss allocates a way, spawns a
back-invalidation or parks as the specification describes. The number of
ways is a constant, and both lines map to one set.

Cluster 2 (cluster 1 in the two-cluster configurations) can be fenced at any
time at which the home waits on it, which covers a silent cluster and a late
one. The fence drops every message to and from it, completes its outstanding
snoops as misses, walks the filter and retires its transactions as section 5
states. The same cluster can also send ReadShared or ReadUnique while it owns
an OW line, and dirty write data after a snoop took its buffer.

Data values are 0 and 1 in the configurations that run (the model takes any
number). A ghost variable per line holds the last written value. MakeInvalid
sets it to the memory value, because the line's data is discarded.

The model checks the following properties.

.. list-table:: Message model properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - single writer
     - No two healthy clusters hold a line when one of them holds E or M, and
       at most one holds O.
   * - read value
     - Every data response with a clean status carries the last written value,
       and every copy held by a healthy cluster (cache or write-back buffer)
       equals it.
   * - presence
     - Every healthy holder has its presence bit set, unless a snoop to it is
       outstanding or its own write-back has been looked up. Every holder in
       E, M or O, and every dirty buffer, is the recorded owner of a UQ or OW
       entry.
   * - one transaction
     - No line has a request transaction past its lookup while a
       back-invalidation or scrub query is live on it.
   * - expected messages
     - Every message is checked against the state that receives it (snoop
       response without a snoop, CompAck or write data without a waiting
       transaction, a completion or grant without a request, a dataless
       upgrade completion to a cluster without a copy, a shared grant to a
       unique read, dirty write data from a non-owner that is not the
       misbehaving cluster, two dirty copies in one snoop round).
   * - progress
     - From every reachable state, a state can be reached in which no healthy
       cluster has a request outstanding (rumur liveness, that is AG EF).
       Rumur's stuttering deadlock check is also on.

2.2 Configurations and results
------------------------------

The model with every feature on and two lines did not finish within five
minutes (more than 14 million states), so ``run.sh`` checks it in three cuts.
The table below gives each cut, its size and the result measured on an
eight-thread machine.

.. list-table:: Message model runs
   :header-rows: 1
   :widths: 14 46 14 13 13

   * - Name
     - Configuration
     - States
     - Time
     - Result
   * - msg_line
     - 3 clusters, 1 line, every request type, fencing, illegal requests,
       no scrub, values 0 and 1, liveness
     - 5,290,504
     - 167 s
     - pass
   * - msg_pair
     - 2 clusters, 2 lines, 2 ways, ReadShared, ReadUnique, Upgrade,
       WriteBackFull, fencing, one write per line, no liveness, depth bound
       34
     - 7,419,786
     - 151 s
     - pass
   * - msg_set
     - 2 clusters, 2 lines in 1 way, ReadShared, ReadUnique, WriteBackFull,
       MakeInvalid, fencing, one write per line, no liveness, depth bound 32
     - 5,568,363
     - 147 s
     - pass

2.3 Left out
------------

The message model leaves the following out.

* The ingress checks (parity, quarter, duplicate ID, credits) and credit
  flow. Messages are never refused for lack of a credit.
* Unfencing and the rejoin handshake, the downstream-credit timeout and the
  outstanding-write table. Memory writes complete at once, which is what the
  table's ordering gives a later read.
* Per-channel order. Channels are unordered, which covers every order the
  channels allow.
* The arbitration order and bank busy stalls. Any ready step can happen next.
* A parked request is woken when an allocation would now succeed rather than
  by the named events. Every event that can make allocation succeed is one
  of the named events (a retirement on the set or a freed internal entry).
* The quarter limit on internal entries per cluster, and the tracker size.
* Scrub in the two-line runs, and CleanShared, CleanInvalid and Evict in the
  two-line runs. Maintenance requests come from cluster 0 only.
* msg_pair and msg_set are bounded runs. They cover every state within 34
  and 32 steps of reset, which includes every counterexample of section 4
  (the longest has 32 steps), but they are not proofs. Longer runs (msg_pair unbounded, msg_set
  to depth 36) explored 11.3 and 7.8 million states without an error before
  the five-minute limit stopped them.
* The two-line runs drop the liveness check.

3 Pipeline model
================

3.1 Contents
------------

One bank is modelled with one set of one or two ways and two lines that map
to it. Each way holds a valid bit, a tag, a token that stands for the state
and presence bits, a poison mark and, on a poisoned way, whether sharers
remain. Every op changes the token of the line it touches, so a lost or
stale write shows as a wrong token.

The pipe has the four stages of the microarchitecture (issue, read, decide,
write). An op is issued and reads the array in the same cycle, the data and
the lost-line compare are in the read stage, the decide stage computes the
new set value, and the write stage writes it. The array has one port, so an
op is not issued in a cycle in which the op of the write stage writes. The
bank arbiter serves update ops, then the scrub update, then replays, then
new requests, then scrub probes.

The tracker holds one request per line, a back-invalidation entry per line
and one scrub entry, and sees the snoop filter only through the decision
register. The decide stage stores its result for the tracker in the op, and
the tracker applies it when the op is in the write stage, so a decision is
shown to ops issued from the second cycle after its decide cycle. The ways
that the tracker pins are taken at issue, and the ways held by the op in
the write stage are merged in the read and in the decide stage. A request
is checked against the hazard CAM at issue and waits behind a live
back-invalidation or scrub entry. In the decide stage an op takes the newest
set value from the op in the write stage or from the last write, compares
its line with the lines claimed by the op in the write stage and with the
tracker's internal entries, and hits, allocates, spawns a back-invalidation
for a valid unpinned victim and installs the new line at once, moves a
poisoned way into the lost-line table, parks, or gets an error. A spawn
takes the offered internal entry, which is absent while another spawn is in
the decision register. A retried op whose claimer has retired by the time
its decision arrives is replayed.

Retirement takes a pick cycle and a retire cycle, one entry at a time, and
the model lets the arbiter pick any finished entry. The retire cycle wakes
every parked lookup and the request waiting on the line, and marks every
request in its lookup phase (issue to decision), so that a park decided
meanwhile is replayed. A live request ends with or without an update op,
and an update op keeps the token, clears the way, or poisons it with or
without sharers. A scrub probe moves a poisoned way into the table when the
table has more than LOST_ENTRIES/4 free entries, spawns a
back-invalidation instead of its scrub when the moved way has sharers, and
otherwise creates the scrub entry and queries the valid unpinned ways. A
MakeInvalid of a lost line clears it in its decide cycle, and software can
clear a lost line at any time. Requests, the end of a transaction,
back-invalidation ends and scrub answers happen at any cycle.

A ghost copy of every line's entry, poison mark and table entry is updated
in the decide stage of each op. The model checks the following:

* every decide sees exactly the ghost entries (no stale, missing or wrongly
  marked entry) and the ghost table;
* the array equals the ghost copy when the pipe is empty;
* a poisoned line is held either in the snoop filter or in the table, never
  in both and never in neither, until MakeInvalid or software clears it;
* the table never holds more than LOST_ENTRIES lines, and no two spawns take
  one internal entry;
* an update op finds its tag in its way, and no line holds two ways;
* no line has a request transaction together with a back-invalidation or
  scrub query;
* a parked lookup always has a live entry whose retirement wakes it, and a
  waiting request always has the entry that it waits behind, so a lost
  wake-up shows at once;
* every request completes (rumur liveness, in the runs without poison).

3.2 Configurations and results
------------------------------

The table below gives the pipeline runs. Each run was compiled with
``-O2 -mcx16`` and measured on the shared eight-core machine while it was
heavily loaded.

.. list-table:: Pipeline model runs
   :header-rows: 1
   :widths: 14 46 14 13 13

   * - Name
     - Configuration
     - States
     - Time
     - Result
   * - sfpipe_1
     - 1 way, tokens 0 to 2, scrub probes, liveness
     - 59,613
     - 16 s
     - pass
   * - sfpipe_2
     - 2 ways, tokens 0 and 1, scrub probes, liveness
     - 187,211
     - 28 s
     - pass
   * - sflost_1
     - 1 way, tokens 0 and 1, poisoning with and without sharers, a
       lost-line table of one entry, software clears, no liveness
     - 328,476
     - 7 s
     - pass
   * - sflost_2
     - 2 ways, token 0 only, poisoning with and without sharers, a
       lost-line table of one entry, software clears, no liveness
     - 1,044,385
     - 32 s
     - pass

3.3 Left out
------------

The pipeline model has one bank and one set, so it leaves out bank-aware
admission, other banks and the init and fence walks. The admission register
ahead of the tracker is folded into the wait in the request FIFO, because
the hazard CAM still compares in the admit cycle. Replacement takes the
first eligible way and ignores the touched bits and the round-robin pointer.
The protocol table itself and the message timing are in the message model
only. A UQ or OW victim is replaced at once, as an SC victim is, because its
wait for the back-invalidation is in the message model. A lookup that gets
an error holds no way. The lost-line table has one entry, so the reserve of
LOST_ENTRIES/4 entries for lookups is zero, and the register clear acts in
one step, without the shown bit and the registered compare. The ``FILTER``
flag and the pass flag are left out. No run reaches two spawns in
consecutive decide cycles, because the first spawn claims or pins every line
that a second could take with two lines (a run with three lines and one
internal entry, 421,349 states, did not reach it either), so
``OFFER_HELD`` is modelled but not shown to be needed. The two runs with poison drop the
liveness check, whose proof was still 450,000 constraints short after a
minute in a first try, and rely on the two wake-up invariants instead.

4 Findings
==========

Each finding below was shown by a counterexample with the named rule off and
is gone with the rule on. Findings 1 to 5 are the cases that a second reading
of the protocol raised, finding 9 was found by the msg_pair run itself, and
findings 6 to 8, 10 and 11 by the pipeline model. Finding 7 was first found
against a pipeline without the decision register and shown again with it,
in sfpipe_1 and in a two-way run with poison with ``HELD_MERGE`` off.
Finding 10 was shown in sfpipe_1 and finding 11 in sflost_1. The rule
constants are listed so that the run can be repeated (set the constant to
``false`` in a copy of the model). The last column names the top-level test
that covers each finding. Finding 9 has a case file (section 6) but no
top-level test.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 34 30 15 15

   * - No.
     - Failing case
     - Property that failed
     - Constant
     - Directed test
   * - 1
     - A woken request sits in the replay queue. A miss on another line of the
       set picks its way as a victim. The replay is looked up while the
       back-invalidation is live.
     - one transaction (message and pipeline models)
     - ``REPLAY_CHECK``
     - case_replay_victim
   * - 2
     - A requester is fenced after a shared grant from UQ(X) or SC. Its entry
       is written INV although X keeps a copy.
     - presence
     - ``FENCED_REQUESTER_KEEPS``
     - case_fence_shared_clean, case_fence_shared_dirty
   * - 3
     - A sharer of OW(X) upgrades. SnpInvalid destroys X's dirty data, and the
       requester is fenced before its completion. Memory is stale and the
       entry is INV, so the next read returns the old value.
     - read value (msg_pair)
     - ``UPGRADE_SNPUNIQUE``
     - case_upgrade_sharer_fenced
   * - 4
     - The owner of a back-invalidated dirty line is fenced. No poison is left
       and the next read returns the old value.
     - read value (msg_set)
     - ``OWNED_VICTIM_WAITS``
     - case_binv_owner_timeout
   * - 5
     - The last sharer of a poisoned OW line sends Evict. The entry becomes
       INV and the next read returns the old value.
     - read value (msg_line)
     - ``POISON_STICKY``
     - case_poison_last_sharer
   * - 6
     - An op reads the array, the op admitted two cycles before it writes in
       the next cycle and leaves the pipe, and the first op decides on the
       array value.
     - decide sees a stale or missing entry
     - ``BYPASS_LAST_WRITE``
     - case_sfpipe_bypass_gap
   * - 7
     - A lookup allocates a way in the decide stage. An op issued in that
       cycle or the next took the pinned ways from the tracker before the
       tracker showed the record, so it takes the way as a victim or queries
       it unless the held way of the op in the write stage is merged.
     - one transaction
     - ``HELD_MERGE``
     - case_sfpipe_pinned_window
   * - 8
     - A back-invalidation or scrub entry is created in a decide stage. A
       lookup admitted in the same cycle misses it in the CAM and decides
       after the creating op has left the pipe.
     - one transaction
     - ``CLAIM_AT_DECIDE``
     - case_sfpipe_claim_window
   * - 9
     - The owner of OW(F) upgrades, its lookup writes UQ(F) and invalidates
       the sharer, and F is fenced before Comp UD. Writing the entry INV (the
       fenced requester's outcome without F) loses F's dirty data.
     - read value (msg_pair)
     - ``OWNER_UPGRADE_POISONS``
     - none, the case file only
   * - 10
     - A lookup is issued while another transaction holds the only way, so
       its pinned ways include that way. The transaction retires before the
       lookup's decision reaches the tracker, and the lookup is parked with
       no live entry left to wake it.
     - a parked lookup has an entry whose retirement wakes it
     - ``RETIRE_NOTE``
     - case_hang_admit_wake
   * - 11
     - A lookup moves a poisoned line into the lost-line table and installs
       its own line in the way. The lookup of the moved line one op behind
       compared its line with the table in the read stage, before the entry
       was written, and would install the line as a clean miss.
     - decide misses a lost line
     - ``MOVE_CLAIM``
     - case_sfpipe_move_claim

In the message model a miss into a set full of poisoned entries follows rule
14 of section 5 and gets an error response for a line that the fenced cluster
never held. The model allows this error and checks the rest around it. The
specification has since replaced that rule with the lost-line table (rule 11
of section 8.3 of the interface specification): such a miss moves the lowest
poisoned way into the table and is served, and error 10 is left for a full
table. The message model has no lost-line table. The pipeline runs sflost_1
and sflost_2 check the move, and the top-level test ``case_poison_full_set``
checks the present rule. The case file ``model_poison_full_set.txt`` still
gives the outcome of rule 14.

5 Rules for the specification
=============================

The rules below were decided while writing the models. The models check the
protocol with every one of them. Each gives the rule and, where the
specification left a choice, the reason for it in one sentence.

1. A lookup that comes from the replay queue compares its line in the decide
   stage with the live back-invalidation and scrub entries, and on a hit goes
   back to wait behind that entry. Internal entries never wait on request
   entries, and a request never compares with entries of its own chain, so no
   two entries can wait on each other.
2. The decide stage of every op also compares its line with the live
   back-invalidation and scrub entries in the tracker, not only with the
   claims of older ops still in the pipe. An entry created in the cycle in
   which a lookup is admitted is otherwise seen by neither check.
3. The pinned ways that the decide stage uses are those that the tracker
   shows at issue, plus the ways held by older ops that decided in the issue
   cycle or later, which are in the write stage while the op is in the read
   or the decide stage and are merged there. The tracker shows a decision
   from the second cycle after its decide cycle, so a mask taken at issue
   alone misses a way recorded by an op that decided up to one cycle
   before.
4. The decide stage takes the newest set value from the op in the write stage
   and, if none, from the set value written in the previous cycle, before it
   falls back to the array data. An op admitted two cycles after another op
   reads the array before that op writes and decides after it has left the
   pipe.
5. A fenced requester's transaction, once every response it waits for is in,
   writes its dirty data to memory and writes the entry as the outcome
   without the requester. If the requester was to be the UQ owner, the entry
   becomes INV. Other holders stay recorded, because they keep their copies.
   If the requester was the owner before its lookup (an Upgrade from O), the
   entry is left poisoned instead, because the requester held the only dirty
   copy.
6. If the grant (CompData or Comp) had already been sent to the fenced
   requester, the transaction sends no update op. Masking the fenced cluster
   then leaves a unique grant poisoned and removes a shared grant's bit,
   because the requester may have written a unique line before it went
   silent.
7. An Upgrade from a sharer of OW(X) sends SnpUnique to X, not SnpInvalid.
   X's dirty data goes to the data buffer and is dropped when the requester
   sends CompAck, or written to memory if the requester is fenced. This keeps
   the only copy of the data while the requester can still be lost.
8. A victim in UQ or OW keeps its way until its back-invalidation retires, and
   the request that chose it parks until then. If the owner is fenced, the
   back-invalidation sends an update op that poisons the victim in place. An
   SC victim is replaced at once as before, because it holds no dirty data.
   This costs a snoop round trip only on misses that must evict an owned
   line, which the victim order already puts after invalid and SC ways.
9. Clearing presence bits of a poisoned entry (Evict, scrub clear, snoop
   miss, fence walk) never changes its state or owner. Only MakeInvalid
   clears poison.
10. Write-back crossing a snoop: the cluster answers from its write-back
    buffer. If the snoop took the line, the write-back's later lookup finds
    the writer no longer owner, grants, expects data marked invalid and drops
    it. If SnpShared left it in O, the lookup finds it owner of OW and the
    data is written. If SnpCleanShared cleaned it, the data arrives marked
    clean from the recorded owner and is dropped, because memory already
    holds it.
11. The owner of an OW line (or of UQ for CleanShared and CleanInvalid with
    dirty data expected) that answers a snoop with a miss, or without data
    where the table needs it, is treated as lost. The line is poisoned by an
    update op, the requester gets an error and a syndrome entry is logged.
    A UQ owner's miss on a read is normal (the line was dropped clean) and is
    served from memory.
12. Dirty write data from a cluster that is not the recorded owner is dropped
    and logged with no response, because the write grant was the
    transaction's final response.
13. A read or upgrade that gets an error response ends without CompAck. A
    fenced cluster's request that has not been looked up when the fence
    comes is retired without a lookup or a response when it reaches the head
    of its chain.
14. A miss that finds every unpinned way of its set poisoned gets an error
    response, and the syndrome entry names the set. This keeps healthy
    clusters from ever reading stale data, at the cost of an error until
    software clears the set. The message model keeps this rule. The
    specification has replaced it with the lost-line table, which takes a
    poisoned way for such a miss and gives error 10 only when it is full.
    Software finds the poisoned lines through ``LOST_STATUS``,
    ``LOST_SELECT`` and ``LOST_INFO`` (section 9.4 of the interface
    specification).
15. MakeInvalid discards the data of every holder, so the line's value after
    it is the memory value.
16. ReadShared or ReadUnique from a cluster whose bit is set on SC, or as a
    sharer of OW, treats the bit as stale. An SC entry left with no bit acts
    as INV for the table but keeps its way, so no allocation is needed.

6 Counterexamples
=================

Each counterexample is kept as a directed test case in ``dv/tests/cases``,
with its initial state, its stimulus in order and its expected outcome under
the rules of section 5. The table below lists them.

.. list-table:: Directed test cases from the models
   :header-rows: 1
   :widths: 40 60

   * - File
     - Case
   * - model_replay_victim.txt
     - finding 1, replay against a back-invalidation of its line
   * - model_fence_shared_requester.txt
     - finding 2, fenced requester of a shared grant
   * - model_upgrade_sharer_fenced.txt
     - finding 3, sharer upgrade on OW with the requester fenced
   * - model_owner_upgrade_fenced.txt
     - finding 9, owner upgrade on OW with the requester fenced
   * - model_binv_owner_timeout.txt
     - finding 4, back-invalidation whose dirty owner is fenced
   * - model_poison_last_sharer.txt
     - finding 5, last sharer of a poisoned line evicts
   * - model_poison_full_set.txt
     - a set full of poisoned entries, with the outcome of rule 14 of
       section 5
   * - model_sfpipe_bypass_gap.txt
     - finding 6, bypass across a one-cycle gap
   * - model_sfpipe_pinned_window.txt
     - finding 7, pinned way recorded after admission
   * - model_sfpipe_claim_window.txt
     - finding 8, internal entry created in the cycle of admission
   * - model_sfpipe_move_claim.txt
     - finding 11, lookup of a line one op behind its move into the
       lost-line table
