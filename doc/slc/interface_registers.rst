.. ============================================================================
.. interface_registers.rst : system cache slice register map and fields
.. ============================================================================

14.1 Register map
-----------------

The registers sit on the APB slave port in a 4 KiB space. Every register is
32 bits wide and 4-byte aligned. The port has no wait states. A write takes
effect at the end of its access phase, so the next access sees it. Reads of
an offset that the map does not list, and of the partition registers of a
partition P at or above ``PARTITIONS``, return zero, and writes to them are
ignored, both without ``PSLVERR``. Writes to read-only registers are
ignored. ``PSLVERR`` is raised only for a refused maintenance command. The C
header ``include/cghn_slc_regs.h`` gives the same offsets and fields.

The registers are listed below. In the access column, RO is read-only, RW is
read and write, WO is write-only and reads as zero, W1C clears each bit
written as one, and WC clears the register on any write. The reset values
are those of the default build.

==================  ==================  ======  ============  ==========================================
Offset              Name                Access  Reset         Description
==================  ==================  ======  ============  ==========================================
0x000               ``ID``              RO      0x534C0100    identification constant
0x004               ``PARAM0``          RO      0x00100800    sets and ways
0x008               ``PARAM1``          RO      0x00100040    tracker depth and partitions
0x00C               ``PARAM2``          RO      0x08021008    fixed sizes
0x010               ``CTRL``            RW      0x00000000    slice enable
0x014               ``STATUS``          RO      0x00000000    init and walk status
0x018               ``MAINT_CMD``       WO      none          starts a maintenance walk
0x01C               ``MAINT_STATUS``    RO      0x00000000    maintenance walk status
0x020               ``IRQ_STATUS``      W1C     0x00000000    interrupt causes
0x024               ``IRQ_ENABLE``      RW      0x00000000    interrupt cause enables
0x030               ``LOG_STATUS``      RO      0x00000000    syndrome log count and lost entries
0x034               ``LOG_POP``         WO      none          pops the oldest entry, clears ``LOST``
0x038               ``LOG_ADDR_LO``     RO      0x00000000    oldest entry, address bits 31:0
0x03C               ``LOG_ADDR_HI``     RO      0x00000000    oldest entry, address bits 39:32
0x040               ``LOG_INFO``        RO      0x00000000    oldest entry, ID, user and cause
0x100 + 0x20 x P    ``PART_CFG``        RW      0x00000000    partition enable and policy
0x104 + 0x20 x P    ``PART_WAYS``       RW      0x0000FFFF    ways the partition may allocate into
0x108 + 0x20 x P    ``PART_LIMIT``      RW      0x00008000    capacity limit in lines
0x10C + 0x20 x P    ``PART_OCC``        RO      0x00000000    valid lines the partition owns
0x110 + 0x20 x P    ``PART_HITS``       WC      0x00000000    hits of the partition's requests
0x114 + 0x20 x P    ``PART_MISSES``     WC      0x00000000    misses of the partition's requests
==================  ==================  ======  ============  ==========================================

The partition registers repeat with a stride of 0x20 for P from 0 to
``PARTITIONS`` - 1. The build-dependent reset values are given below.

=========  ============  ============  ==============  ================
Build      ``PARAM0``    ``PARAM1``    ``PART_WAYS``   ``PART_LIMIT``
=========  ============  ============  ==============  ================
default    0x00100800    0x00100040    0x0000FFFF      0x00008000
min        0x00040100    0x00020010    0x0000000F      0x00000400
mid        0x00080800    0x00080040    0x000000FF      0x00004000
max        0x00101000    0x00200080    0x0000FFFF      0x00010000
=========  ============  ============  ==============  ================

14.2 Fields
-----------

The fields of each register are listed below. Bits that the table does not
name read as zero and ignore writes.

==================  =========  ==================  ==============================================
Register            Bits       Field               Meaning
==================  =========  ==================  ==============================================
``PARAM0``          15:0       ``SETS``            ``SETS``
``PARAM0``          23:16      ``WAYS``            ``WAYS``
``PARAM1``          15:0       ``TRK_DEPTH``       ``TRK_DEPTH``
``PARAM1``          23:16      ``PARTITIONS``      ``PARTITIONS``
``PARAM2``          7:0        ``WB_DEPTH``        write-back slots, 8
``PARAM2``          15:8       ``OWT_DEPTH``       outstanding-write entries, 16
``PARAM2``          23:16      ``WALK_DEPTH``      walk write-back entries, 2
``PARAM2``          31:24      ``LOG_DEPTH``       syndrome log entries, 8
``CTRL``            0          ``ENABLE``          allocation is allowed when set
``STATUS``          0          ``INIT_DONE``       the init walk has ended
``STATUS``          1          ``WALK_BUSY``       a maintenance walk runs, as ``MAINT_STATUS.BUSY``
``MAINT_CMD``       1:0        ``KIND``            0 none, 1 CLEAN, 2 CLEAN_INVAL, 3 INVAL
``MAINT_CMD``       8          ``PART_ONLY``       walk only the lines that ``PART`` owns
``MAINT_CMD``       20:16      ``PART``            partition of a partition walk
``MAINT_STATUS``    0          ``BUSY``            a maintenance walk runs
``MAINT_STATUS``    1          ``DONE``            the last walk has ended
``MAINT_STATUS``    3:2        ``KIND``            kind of the last walk started
``IRQ_STATUS``      0          ``WALK_DONE``       a maintenance walk has ended
``IRQ_STATUS``      1          ``LOGGED``          an entry entered the syndrome log
``IRQ_STATUS``      2          ``LOST``            an entry was dropped at a full log
``IRQ_ENABLE``      2:0        ``ENABLE``          enables of the ``IRQ_STATUS`` bits
``LOG_STATUS``      3:0        ``COUNT``           entries in the log, 0 to 8
``LOG_STATUS``      31:16      ``LOST``            entries dropped, held at 65,535
``LOG_POP``         0          ``POP``             one removes the oldest entry
``LOG_POP``         1          ``CLEAR_LOST``      one clears ``LOG_STATUS.LOST``
``LOG_ADDR_LO``     31:0       ``ADDR``            address bits 31:0 of the oldest entry
``LOG_ADDR_HI``     7:0        ``ADDR``            address bits 39:32 of the oldest entry
``LOG_INFO``        7:0        ``ID``              ID of the oldest entry
``LOG_INFO``        12:8       ``USER``            user value of the oldest entry
``LOG_INFO``        18:16      ``CAUSE``           cause of the oldest entry, section 9.1
``PART_CFG``        0          ``ENABLE``          the partition may allocate
``PART_CFG``        1          ``READ_ALLOC``      reads of the partition may allocate
``PART_CFG``        2          ``WRITE_ALLOC``     full-line writes of the partition may allocate
``PART_WAYS``       WAYS-1:0   ``WAYS``            one bit a way, set for a way the partition may take
``PART_LIMIT``      OCC_W-1:0  ``LIMIT``           most lines the partition may own through allocation
``PART_OCC``        OCC_W-1:0  ``OCC``             valid lines the partition owns
``PART_HITS``       31:0       ``COUNT``           hits, wraps
``PART_MISSES``     31:0       ``COUNT``           misses, wraps
==================  =========  ==================  ==============================================

14.3 Side effects
-----------------

A write to ``MAINT_CMD`` with ``KIND`` other than 0 starts a walk of that
kind, of the whole slice when ``PART_ONLY`` is clear and of the lines that
``PART`` owns when it is set. The write is refused with ``PSLVERR`` and
changes nothing while ``MAINT_STATUS.BUSY`` is set, while ``STATUS.INIT_DONE``
is clear, and when ``PART_ONLY`` is set with ``PART`` at or above
``PARTITIONS``. A write with ``KIND`` 0 does nothing and gets no error. A
walk that starts sets ``BUSY``, clears ``DONE`` and records its ``KIND``
from the cycle after the access phase. At the end of the walk ``BUSY``
clears and ``DONE`` and ``IRQ_STATUS.WALK_DONE`` are set. The init walk
changes neither register.

The log registers show the oldest entry and read as zero while the log is
empty. A write to ``LOG_POP`` with ``POP`` set removes that entry, and one
to an empty log does nothing. ``CLEAR_LOST`` sets ``LOST`` to the number of
entries dropped in the same cycle, which is usually zero. Section 9 gives
the log's intake and the interrupt.

A write to ``IRQ_STATUS`` clears the bits written as one. A cause that comes
in the same cycle keeps its bit set.

Any write to ``PART_HITS`` or ``PART_MISSES`` clears the count, whatever the
data. A write to ``PART_CFG``, ``PART_WAYS``, ``PART_LIMIT`` or ``CTRL`` is
seen by the requests accepted after its access phase (section 7.1), and it
evicts nothing. A limit may be set above ``LINES``, and a limit of zero
stops a partition that owns no line from allocating.
