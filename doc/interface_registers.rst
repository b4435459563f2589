.. ============================================================================
.. interface_registers.rst : register map and fields
.. ============================================================================

The registers sit on the APB slave port in a 4 KiB space. Every register is
32 bits wide and 4-byte aligned. The port holds ``hn_apb_pready`` low in the
two cycles after reset (section 10) and has no wait states after them. An
access to an offset that the table below does not list completes with
``pslverr`` high, reads as zero and changes nothing. Writes to read-only registers are ignored. The C header
``include/cghn_regs.h`` gives the same offsets and fields.

The registers are listed below. In the access column, RO is read-only, RW is
read and write, WO is write-only and reads as zero, W1C clears each bit
written as one, and WC clears the whole register on any write.

======  ==================  ======  ============  =============================================
Offset  Name                Access  Reset         Description
======  ==================  ======  ============  =============================================
0x000   ``ID``              RO      0x43474E01    identification constant
0x004   ``PARAM``           RO      build         build parameters and instance strap
0x008   ``CTRL``            RW      0x00000000    scrubber enable
0x00C   ``SCRUB_INTERVAL``  RW      0x00000010    cycles between two due scrub probes
0x010   ``TIMEOUT``         RW      0x00000400    timeout of every wait on a cluster, in cycles
0x014   ``STATUS``          RO      0x00000000    init, walk and syndrome log status
0x018   ``COH_STATE0``      RO      0x00000000    coherency state of clusters 0 to 7
0x01C   ``COH_STATE1``      RO      0x00000000    coherency state of clusters 8 to 15
0x020   ``UNFENCE``         WO      none          unfence request for one cluster
0x024   ``IRQ_STATUS``      W1C     0x00000000    interrupt causes
0x028   ``IRQ_ENABLE``      RW      0x00000000    interrupt cause enables
0x030   ``SYND0``           RO      0x00000000    word 0 of the oldest syndrome entry
0x034   ``SYND1``           RO      0x00000000    word 1 of the oldest syndrome entry
0x038   ``SYND_POP``        WO      none          removes the oldest syndrome entry
0x040   ``CNT_ERRORS``      WC      0x00000000    syndrome entries other than fences
0x044   ``CNT_FENCES``      WC      0x00000000    clusters fenced
0x048   ``CNT_BACKINV``     WC      0x00000000    back-invalidations spawned
0x04C   ``CNT_PROBES``      WC      0x00000000    scrub probes issued
0x050   ``CNT_CLEARS``      WC      0x00000000    presence bits cleared by the scrubber
0x054   ``CNT_DEFERRED``    WC      0x00000000    scrub probes deferred by the snoop filter
0x058   ``CNT_SYND_DROPS``  WC      0x00000000    syndrome entries lost (section 13.1)
0x060   ``LOST_STATUS``     RO      build         lost-line table count and flags
0x064   ``LOST_SELECT``     RW      0x00000000    table entry shown in ``LOST_INFO`` and ``LOST_LINE``
0x068   ``LOST_INFO``       RO      0x00000000    selected entry, valid flag and owner
0x06C   ``LOST_LINE``       RO      0x00000000    selected entry, line number
0x070   ``LOST_CLEAR``      WO      none          removes a line from the lost-line table
======  ==================  ======  ============  =============================================

The fields of each register are listed below. Bits that the table does not
name read as zero.

==================  =======  ==================  ==============================================
Register            Bits     Field               Meaning
==================  =======  ==================  ==============================================
``PARAM``           4:0      ``CLUSTERS``        ``N_CLUSTERS``
``PARAM``           12:8     ``WAYS``            ``SF_WAYS``
``PARAM``           19:16    ``SETS_LOG2``       base-two logarithm of ``SF_SETS``
``PARAM``           23:20    ``TRK_LOG2``        base-two logarithm of ``TRK_DEPTH``
``PARAM``           25:24    ``INSTANCE``        instance strap ``soc_hn_instance``
``CTRL``            0        ``SCRUB_ENABLE``    the scrubber issues probes when set
``SCRUB_INTERVAL``  15:0     ``INTERVAL``        one probe due every ``INTERVAL`` cycles
``TIMEOUT``         15:0     ``TIMEOUT``         the wait timeout, ticked in eighths, at least 16
``STATUS``          0        ``INIT_DONE``       the snoop filter init walk has finished
``STATUS``          1        ``WALK_BUSY``       a leave or fence walk is running or queued
``STATUS``          2        ``SYND_VALID``      the syndrome log holds an entry
``STATUS``          3        ``SYND_OVERFLOW``   an entry found the log full, cleared when a pop empties the log
``COH_STATE0``      4n+2:4n  ``CLUSTER_n``       state of cluster n, for n from 0 to 7
``COH_STATE1``      4n+2:4n  ``CLUSTER_8+n``     state of cluster 8+n, for n from 0 to 7
``UNFENCE``         3:0      ``CLUSTER``         cluster to unfence
``IRQ_STATUS``      0        ``FENCE``           a cluster was fenced
``IRQ_STATUS``      1        ``SYND``            an entry reached the log, full or not
``IRQ_STATUS``      2        ``MEM_WRITE``       a memory write returned an error
``IRQ_ENABLE``      2:0      ``ENABLE``          enables of the ``IRQ_STATUS`` bits
``SYND0``           31:28    ``SRC``             source of the entry
``SYND0``           27:24    ``ERR``             error code
``SYND0``           23:20    ``CLUSTER``         cluster concerned
``SYND0``           19:8     ``IDENT``           identifier
``SYND1``           31:0     ``LINE``            line number, or the flit header for SRSP and WDAT entries
``CNT_*``           31:0     ``COUNT``           event count, held at its maximum
``LOST_STATUS``     5:0      ``COUNT``           valid entries of the lost-line table
``LOST_STATUS``     8        ``FULL``            every entry of the table is valid
``LOST_STATUS``     9        ``FILTER``          the snoop filter may still hold a poisoned entry
``LOST_STATUS``     21:16    ``ENTRIES``         ``LOST_ENTRIES``
``LOST_SELECT``     4:0      ``INDEX``           entry to show
``LOST_INFO``       0        ``VALID``           the shown entry holds a lost line
``LOST_INFO``       7:4      ``CLUSTER``         cluster that owned the line when it was lost
``LOST_LINE``       31:0     ``LINE``            line number of the shown entry, as in ``SYND1``
``LOST_CLEAR``      31:0     ``LINE``            line number to remove, if shown since it was lost
==================  =======  ==================  ==============================================

Each counter shows an event from the second cycle after the unit reports
it, so a read that closely follows an event can miss it. A write that clears
a counter in the cycle in which an event is added loses that event.
``CNT_ERRORS`` counts the entries other than fences that reach the log, those
that find it full included, and no entry lost at its slot. ``CNT_SYND_DROPS``
counts every entry lost at a slot or at the full log, several in one cycle
where several are lost, and section 13.1 gives when the count is complete.

While ``SCRUB_ENABLE`` is set the interval counter runs freely and a probe
falls due at the end of every interval (an interval of 0 acts as 1), whether
or not the previous probe has been served. Up to four due probes are kept, and
a probe falling due beyond four is dropped. A probe is issued whenever one is
due, the previous scrub has sent all of its queries, no probe is outstanding
and an internal tracker entry is free. A probe that the snoop filter defers
(it counts in ``CNT_DEFERRED``) stays due for the same set, and after a
deferral no probe is issued until the next interval ends. The probe rate
therefore holds at one set per interval as long as fewer than half of the
probes are deferred and internal entries are free. Back-invalidations and
scrubs keep their internal entries until their snoops are answered, so late
snoop answers lower the rate. Clearing
``SCRUB_ENABLE`` drops the due probes and restarts the interval, and a probe
already issued completes. ``CNT_PROBES`` counts every probe issued, a retried
one included.

The coherency state field takes the values below. Fields of clusters that the
build does not have read as zero.

=====  ==================  ====================================================
Value  State               Meaning
=====  ==================  ====================================================
0      ``RESET_FENCED``    after reset, until ``coh_req`` has been seen low
1      ``IDLE``            out of coherency
2      ``JOINED``          in coherency, ``coh_ack`` high
3      ``LEAVING``         leave walk running, ``coh_ack`` still high
4      ``FENCED``          fenced, waiting for the fence walk and an unfence
=====  ==================  ====================================================

The interrupt output ``hn_soc_irq`` is registered. It is high, from the cycle
after a status bit is set, while any bit of ``IRQ_STATUS`` is set together
with its enable. A cause that comes in the cycle of a clear stays set. The
home accepts an unfence request only when the cluster is fenced, its fence
walk is done, it has no live transaction and its ``coh_req`` has been seen low
since the fence. It ignores a request that fails these conditions or names a
cluster that the build does not have (a written value of N_CLUSTERS or more,
bits above 3 included), and software reads ``COH_STATE0`` or ``COH_STATE1`` to
see whether the request took effect.

For entries of the ingress, identifier bit 11 marks an entry whose slot lost
the entry made just before it (section 13.1), and bit 10 marks a request sent
without a credit whose error response was dropped because the cluster's
ingress error queue was full (section 9.1). The identifier holds the
transaction ID in bits 5:0 for a refused request, and the tracker index for a
bad SRSP or WDAT flit.

A write to ``LOST_SELECT`` copies the entry it names into ``LOST_INFO`` and
``LOST_LINE`` in the cycle after its access phase, before a later access can
read them, and they hold that copy until the next write of ``LOST_SELECT``.
Both read as zero for an invalid entry or an index of LOST_ENTRIES or more.
The reset value of ``LOST_STATUS`` holds LOST_ENTRIES in bits 21:16 and zero
elsewhere. Section 9.4 gives the sequence that finds and clears every
poisoned line, and rule 15 of section 8.3 the effect of ``LOST_CLEAR``.
