Morganite-HN slice interface
============================

The Morganite-HN slice is the home node for one quarter of physical memory on
a 16-cluster server die. It accepts coherent requests from 16 clusters and
from one I/O-coherent AXI4 port, serializes them per 64-byte line in its own
accept order, keeps an inclusive snoop filter of every line a cluster may
hold, snoops the holders, moves lines between clusters, memory and the I/O
port, and records a trace from which any transaction can be rebuilt. This
document specifies what is seen at the ports and registers of the top level,
``mhn_slice``.

The slice runs on one clock (``clk``, 333 MHz) and one active-low
asynchronous reset (``rst_n``). There is no second clock or reset domain.

Build sizes
-----------

Two builds are made from the same source. The full-size build is the default.
The reduced build, used for layout, is selected with the define
``MHN_SMALL``. Everything else in this document is the same for both builds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Parameter
     - Full size
     - ``MHN_SMALL``
   * - Filter sets (``SF_SETS``)
     - 4096
     - 256
   * - Filter ways
     - 16
     - 16
   * - Trackers (``TRACKERS``)
     - 128
     - 32
   * - Reserved trackers per requester (``RESERVED_PER_REQUESTER``)
     - 2
     - 1
   * - Shared trackers (``TRACKERS`` minus 17 times the reserved count)
     - 94
     - 15
   * - Back-invalidation slots
     - 8
     - 8
   * - Data buffer lines
     - 64
     - 64
   * - Trace records
     - 4096
     - 4096

The widths below do not depend on the build.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Quantity
     - Width
     - Encoding
   * - Byte address
     - 48
     - Physical address. The line address is ``addr[47:6]``.
   * - Cluster
     - 4
     - Clusters 0 to 15.
   * - Requester
     - 5
     - Clusters 0 to 15, and 16 for the I/O port.
   * - Agent (trace only)
     - 5
     - Requesters 0 to 16, 17 for the home (the slice), 18 for memory.
   * - txn_id
     - 8
     - On every port.
   * - Partition
     - 3
     - Partitions 0 to 7.
   * - QoS class
     - 2
     - Classes 0 to 3.

Transaction identifiers
-----------------------

A requester names each of its requests with a txn_id from its own pool. The
slice names each of its transactions with a home txn_id, which snoops carry
and which responses and data from the clusters must echo.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Home txn_id
     - Meaning
   * - 0 to ``TRACKERS`` - 1
     - A tracker, which holds one accepted request.
   * - 0x80 + s
     - Back-invalidation slot s, for s from 0 to 7.
   * - 0xFF
     - Discard. Data sent on DAT in with this id is accepted and dropped.

A home txn_id is not given to a new transaction until the data for every
WbPull that named it has arrived.

Register map
------------

The registers are reached through the APB4 port. Each register is 32 bits
wide and sits at a word-aligned byte offset in a 64 KiB space
(``apb_paddr[15:0]``). Offsets not listed below are unmapped.

Access rules
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Access
     - Behaviour
   * - RO
     - Read only. Writes to a register whose fields are all RO are refused with
       PSLVERR and change nothing.
   * - RW
     - Read and write.
   * - W1C
     - Reads the current value. Writing 1 to a bit clears it, and writing 0 has
       no effect. When a hardware event sets the bit in the same cycle as a
       clearing write, the bit stays set.
   * - WO
     - Write only. Reads return 0.

Reserved bits read as 0 and ignore writes. ``apb_pstrb`` is honoured byte by
byte, so a byte lane whose strobe is low is not written. ``apb_paddr[1:0]``
and ``apb_pprot`` are ignored. A read or write of an unmapped offset completes
with ``apb_pslverr`` high, and a read returns 0. An APB error is reported only
to the APB master. It is not logged and sets no interrupt status bit.

Every access outside the trace block (offsets 0x1000 to 0x1FFF) completes
without wait states. An access to the trace block may hold ``apb_pready`` low
for up to four cycles. A write takes effect in the cycle after its access
phase.

Overview
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Offset
     - Block
     - Contents
   * - 0x0000
     - Status and interrupts
     - Slice index, init state, build sizes, interrupt status and enable
   * - 0x0100
     - Admission
     - Per-requester partition and QoS class, class weights, burst allowance
   * - 0x0200
     - Partitions
     - Way masks and shared-tracker caps
   * - 0x0400
     - RAS log
     - Filter, memory, protocol and configuration errors
   * - 0x1000
     - Trace
     - Control, status, filters, trigger, readout window, snapshot

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 8 10 30

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0000
     - STATUS
     - 1:0
     - SLICE_ID
     - RO
     - strap
     - Value of ``strap_slice_id``, sampled in every cycle.
   * -
     -
     - 8
     - INIT_DONE
     - RO
     - 0
     - Set when the filter init walk ends.
   * - 0x0004
     - BUILD
     - 7:0
     - TRACKERS
     - RO
     - 128 (``MHN_SMALL``: 32)
     - Trackers.
   * -
     -
     - 11:8
     - SET_BITS
     - RO
     - 12 (``MHN_SMALL``: 8)
     - log2 of ``SF_SETS``.
   * -
     -
     - 13:12
     - RESERVED
     - RO
     - 2 (``MHN_SMALL``: 1)
     - Reserved trackers per requester.
   * -
     -
     - 16
     - TRACE_STATE
     - RO
     - 1
     - 1 when trace records carry the state fields (0 with
       ``MHN_TRACE_NO_STATE``).
   * -
     -
     - 17
     - TRACE_HASH
     - RO
     - 1
     - 1 when trace records carry the payload hash (0 with
       ``MHN_TRACE_NO_HASH``).
   * -
     -
     - 31:24
     - SHARED
     - RO
     - 94 (``MHN_SMALL``: 15)
     - Shared trackers.
   * - 0x0008
     - IRQ_STATUS
     - 10:0
     - see below
     - W1C
     - 0
     - One bit per event class.
   * - 0x000C
     - IRQ_ENABLE
     - 10:0
     - see below
     - RW
     - 0
     - Same layout as IRQ_STATUS.

A status bit is set by every event of its class, whether or not it is
enabled. ``irq`` is a registered output that is high in the cycle after any
bit of IRQ_STATUS AND IRQ_ENABLE is 1, and stays high until that AND is zero.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Set when
   * - 0
     - SF_CORRECTED
     - A filter lookup corrects a single-bit error.
   * - 1
     - SF_UNCORRECTED
     - A filter lookup finds a double-bit error. This is fatal for the line.
   * - 2
     - MEM_READ_ERROR
     - A memory R response is SLVERR or DECERR.
   * - 3
     - MEM_WRITE_ERROR
     - A memory B response is SLVERR or DECERR.
   * - 4
     - POISON_FULL
     - A failed write finds the poison table full. This is uncorrectable.
   * - 5
     - PROTOCOL
     - A protocol error is detected.
   * - 6
     - CONFIG
     - A configuration error is detected.
   * - 8
     - TRACE_TRIGGERED
     - The trace triggers.
   * - 9
     - TRACE_FROZEN
     - The trace freezes after its post-trigger count.
   * - 10
     - TRACE_OVERFLOW
     - A trace record is dropped.

Admission
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 14 8 10 26

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0100 + 4r
     - REQUESTER_CFG[r], r = 0 to 16
     - 2:0
     - PARTITION
     - RW
     - 0
     - Partition of requester r (16 is the I/O port).
   * -
     -
     - 5:4
     - CLASS
     - RW
     - 0
     - QoS class of requester r.
   * - 0x0180
     - CLASS_WEIGHT
     - 3:0
     - WEIGHT0
     - RW
     - 1
     - Weight of class 0.
   * -
     -
     - 7:4
     - WEIGHT1
     - RW
     - 1
     - Weight of class 1.
   * -
     -
     - 11:8
     - WEIGHT2
     - RW
     - 1
     - Weight of class 2.
   * -
     -
     - 15:12
     - WEIGHT3
     - RW
     - 1
     - Weight of class 3.
   * - 0x0184
     - BURST_ALLOWANCE
     - 15:0
     - ALLOWANCE
     - RW
     - 8192
     - How far, in virtual time, a requester may run ahead of the
       system before its requests are refused.

A weight of 0 is used as 1. A write that leaves any weight field at 0 logs
one configuration error (kind 1, index of the lowest-numbered class whose
weight is 0).

Partitions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 14 8 10 26

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0200 + 4p
     - WAY_MASK[p], p = 0 to 7
     - 15:0
     - WAYS
     - RW
     - 0xFFFF
     - Filter ways in which lines for partition p may be allocated.
   * - 0x0220 + 4p
     - SHARED_CAP[p], p = 0 to 7
     - 7:0
     - CAP
     - RW
     - 94 (``MHN_SMALL``: 15)
     - Most shared trackers partition p may hold.

A way mask of 0 is used as 0xFFFF. A write that leaves WAYS at 0 logs one
configuration error (kind 0, index p). A change of mask moves no line and
affects only later allocations. A change of cap affects only later
admissions. Trackers already held are not taken back.

RAS log
~~~~~~~

The log has five parts: corrected filter errors, uncorrected filter errors,
memory errors, protocol errors and configuration errors. Each part records the
details of its first error, counts every error, and flags the loss of details
when a further error arrives before software clears the part.

Every part starts with a status register of the same layout.

.. list-table::
   :header-rows: 1
   :widths: 10 15 8 10 57

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - VALID
     - W1C
     - 0
     - Set by the first error. The detail registers hold that error until
       VALID is cleared. Writing 1 clears VALID and COUNT.
   * - 1
     - OVERFLOW
     - W1C
     - 0
     - Set by an error that arrives while VALID is 1. Its details are not
       kept.
   * - 2
     - POISON_LOST
     - W1C
     - 0
     - Memory part only (reserved elsewhere). Set when a failed write finds
       the poison table full.
   * - 31:16
     - COUNT
     - RO
     - 0
     - Number of errors since VALID was last cleared, the first included.
       It stops at 0xFFFF.

When several errors of one part occur in one cycle they are logged in this
order: lower filter way first, RSP in lane 0 before lane 1, and REQ before
RSP in before DAT in.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 8 10 30

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0400
     - SF_CE_STATUS
     - 31:0
     - VALID, OVERFLOW, COUNT
     - W1C, RO
     - 0
     - Corrected filter errors.
   * - 0x0404
     - SF_CE_LOCATION
     - 11:0
     - SET
     - RO
     - 0
     - Set index (``MHN_SMALL`` uses bits 7:0).
   * -
     -
     - 19:16
     - WAY
     - RO
     - 0
     - Way.
   * -
     -
     - 30:24
     - SYNDROME
     - RO
     - 0
     - SECDED syndrome, see Filter errors.
   * - 0x0410
     - SF_UE_STATUS
     - 31:0
     - VALID, OVERFLOW, COUNT
     - W1C, RO
     - 0
     - Uncorrected filter errors.
   * - 0x0414
     - SF_UE_LOCATION
     - 30:0
     - SET, WAY, SYNDROME
     - RO
     - 0
     - Same layout as SF_CE_LOCATION.
   * - 0x0420
     - MEM_STATUS
     - 31:0
     - VALID, OVERFLOW, POISON_LOST, COUNT
     - W1C, RO
     - 0
     - Memory errors on R and B.
   * - 0x0424
     - MEM_ADDR_LO
     - 31:6
     - ADDR
     - RO
     - 0
     - Byte address bits 31:6 of the failing line.
   * - 0x0428
     - MEM_ADDR_HI
     - 15:0
     - ADDR
     - RO
     - 0
     - Byte address bits 47:32.
   * - 0x042C
     - MEM_INFO
     - 1:0
     - RESP
     - RO
     - 0
     - AXI response (2 SLVERR, 3 DECERR).
   * -
     -
     - 4
     - CHANNEL
     - RO
     - 0
     - 0 for R, 1 for B.
   * - 0x0430
     - PROTO_STATUS
     - 31:0
     - VALID, OVERFLOW, COUNT
     - W1C, RO
     - 0
     - Protocol errors.
   * - 0x0434
     - PROTO_INFO
     - 2:0
     - KIND
     - RO
     - 0
     - 0 unexpected response, 1 unexpected data, 2 duplicate request,
       3 credit error, 4 unknown opcode.
   * -
     -
     - 5:4
     - CHANNEL
     - RO
     - 0
     - 0 REQ, 1 RSP in, 2 DAT in.
   * -
     -
     - 11:8
     - SOURCE
     - RO
     - 0
     - Source cluster.
   * -
     -
     - 15:12
     - OPCODE
     - RO
     - 0
     - Opcode of the message (0 for DAT in).
   * -
     -
     - 23:16
     - TXN_ID
     - RO
     - 0
     - txn_id of the message.
   * - 0x0438
     - PROTO_ADDR_LO
     - 31:6
     - ADDR
     - RO
     - 0
     - Byte address bits 31:6 of a REQ message, 0 for other channels.
   * - 0x043C
     - PROTO_ADDR_HI
     - 15:0
     - ADDR
     - RO
     - 0
     - Byte address bits 47:32.
   * - 0x0440
     - CFG_STATUS
     - 31:0
     - VALID, OVERFLOW, COUNT
     - W1C, RO
     - 0
     - Configuration errors.
   * - 0x0444
     - CFG_INFO
     - 1:0
     - KIND
     - RO
     - 0
     - 0 empty way mask, 1 class weight of 0.
   * -
     -
     - 6:4
     - INDEX
     - RO
     - 0
     - Partition (way mask) or class (weight).

The errors and what is done with each message are listed under Errors.

Trace control and status
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 16 8 10 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x1000
     - TRACE_CTRL
     - 0
     - ENABLE
     - RW
     - 0
     - A write that changes ENABLE from 0 to 1 starts a new capture.
       Writing 0 stops capture.
   * -
     -
     - 1
     - TRIGGER
     - WO
     - 0
     - Writing 1 triggers the trace while capture runs and has not yet
       triggered.
   * - 0x1004
     - TRACE_STATUS
     - 0
     - RUNNING
     - RO
     - 0
     - Capture runs (enabled and not frozen).
   * -
     -
     - 1
     - TRIGGERED
     - RO
     - 0
     - The trace has triggered.
   * -
     -
     - 2
     - FROZEN
     - RO
     - 0
     - The post-trigger count is complete and capture has stopped.
   * -
     -
     - 3
     - OVERFLOW
     - RO
     - 0
     - At least one record was dropped.
   * -
     -
     - 4
     - SNAP_VALID
     - RO
     - 0
     - The snapshot registers hold the snapshot of this capture.
   * -
     -
     - 28:16
     - RECORD_COUNT
     - RO
     - 0
     - Valid records in the buffer, 0 to 4096.
   * - 0x1008
     - TRACE_POSITION
     - 11:0
     - WRITE_INDEX
     - RO
     - 0
     - Index one past the newest valid record.
   * -
     -
     - 27:16
     - TRIGGER_INDEX
     - RO
     - 0
     - Index of the first record written at or after the trigger.
   * - 0x100C
     - TRACE_DROPS
     - 31:0
     - DROPS
     - RO
     - 0
     - Records dropped since the capture started. It stops at 0xFFFFFFFF.
   * - 0x1010
     - TRACE_TIME
     - 31:0
     - TIME
     - RO
     - 0
     - The timestamp counter, which counts every cycle from reset and
       wraps.
   * - 0x1014
     - TRACE_PRE
     - 12:0
     - COUNT
     - RW
     - 2048
     - Records that must be written before a match can trigger.
   * - 0x1018
     - TRACE_POST
     - 12:0
     - COUNT
     - RW
     - 2048
     - Records written from the trigger on before capture freezes.

Trace filters and trigger
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 8 10 30

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x1020
     - FILTER_ADDR_LO
     - 31:6
     - ADDR
     - RW
     - 0
     - Byte address bits 31:6 to compare.
   * - 0x1024
     - FILTER_ADDR_HI
     - 15:0
     - ADDR
     - RW
     - 0
     - Byte address bits 47:32 to compare.
   * - 0x1028
     - FILTER_MASK_LO
     - 31:6
     - MASK
     - RW
     - 0
     - Address bits 31:6 that take part in the compare.
   * - 0x102C
     - FILTER_MASK_HI
     - 15:0
     - MASK
     - RW
     - 0
     - Address bits 47:32 that take part in the compare.
   * - 0x1030
     - FILTER_AGENT
     - 18:0
     - AGENTS
     - RW
     - 0x7FFFF
     - One bit per agent code.
   * - 0x1034
     - FILTER_TYPE_LO
     - 31:0
     - TYPES
     - RW
     - 0xFFFFFFFF
     - One bit per message type code 0 to 31.
   * - 0x1038
     - FILTER_TYPE_HI
     - 31:0
     - TYPES
     - RW
     - 0xFFFFFFFF
     - One bit per message type code 32 to 63.
   * - 0x103C
     - FILTER_PARTITION
     - 7:0
     - PARTITIONS
     - RW
     - 0xFF
     - One bit per partition.
   * - 0x1040
     - TRIGGER_CTRL
     - 0
     - MATCH_ENABLE
     - RW
     - 0
     - A captured record can trigger.
   * -
     -
     - 1
     - TYPE_ENABLE
     - RW
     - 0
     - The trigger record must have type TYPE.
   * -
     -
     - 2
     - ERROR_ONLY
     - RW
     - 0
     - The trigger record must have its error flag set.
   * -
     -
     - 13:8
     - TYPE
     - RW
     - 0
     - Message type code for TYPE_ENABLE.
   * - 0x1044
     - TRIGGER_ADDR_LO
     - 31:6
     - ADDR
     - RW
     - 0
     - Byte address bits 31:6 to compare.
   * - 0x1048
     - TRIGGER_ADDR_HI
     - 15:0
     - ADDR
     - RW
     - 0
     - Byte address bits 47:32 to compare.
   * - 0x104C
     - TRIGGER_MASK_LO
     - 31:6
     - MASK
     - RW
     - 0
     - Address bits 31:6 that take part in the compare.
   * - 0x1050
     - TRIGGER_MASK_HI
     - 15:0
     - MASK
     - RW
     - 0
     - Address bits 47:32 that take part in the compare.

Trace readout and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 16 8 10 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x1060
     - READ_INDEX
     - 11:0
     - INDEX
     - RW
     - 0
     - Record shown in the window.
   * - 0x1070 + 4k
     - READ_DATA[k], k = 0 to 4
     - 31:0
     - DATA
     - RO
     - 0
     - Bits 32k + 31 to 32k of record INDEX. Words past the record width read
       as 0. The window reads as 0 while capture runs.
   * - 0x1100
     - SNAP_STATUS
     - 0
     - VALID
     - RO
     - 0
     - Same as TRACE_STATUS.SNAP_VALID.
   * -
     -
     - 1
     - DIR_HIT
     - RO
     - 0
     - The filter holds an entry for the line.
   * -
     -
     - 11:8
     - ENTRIES
     - RO
     - 0
     - Entries held in SNAP_ENTRY, 0 to 8.
   * -
     -
     - 23:16
     - MATCHES
     - RO
     - 0
     - Trackers and slots that held the line, 0 to 136.
   * - 0x1104
     - SNAP_ADDR_LO
     - 31:6
     - ADDR
     - RO
     - 0
     - Byte address bits 31:6 of the snapshot line.
   * - 0x1108
     - SNAP_ADDR_HI
     - 15:0
     - ADDR
     - RO
     - 0
     - Byte address bits 47:32.
   * - 0x110C
     - SNAP_DIR
     - 3:0
     - WAY
     - RO
     - 0
     - Way of the entry.
   * -
     -
     - 5:4
     - STATE
     - RO
     - 0
     - Directory state (0 I, 1 S, 2 E).
   * -
     -
     - 31:16
     - PRESENCE
     - RO
     - 0
     - Presence vector, bit c for cluster c.
   * - 0x1110 + 4k
     - SNAP_MATCH[k], k = 0 to 4
     - 31:0
     - MATCH
     - RO
     - 0
     - Bit i of word k is 1 when home txn_id 32k + i held the line, for
       trackers 0 to 127. Word 4 bits 7:0 are back-invalidation slots 0 to 7.
       Bits for trackers that the build lacks read as 0.
   * - 0x1140 + 4i
     - SNAP_ENTRY[i], i = 0 to 7
     - 7:0
     - HOME_ID
     - RO
     - 0
     - Home txn_id of the entry.
   * -
     -
     - 12:8
     - REQUESTER
     - RO
     - 0
     - Requester, or 17 for a back-invalidation slot.
   * -
     -
     - 19:16
     - OPCODE
     - RO
     - 0
     - Request opcode (REQ encoding, 8 ReadOnce, 9 WriteUnique,
       10 back-invalidation).
   * -
     -
     - 27:20
     - TXN_ID
     - RO
     - 0
     - The requester's txn_id, or the I/O AXI ID, or 0xFF for a slot.
   * -
     -
     - 28
     - ACTIVE
     - RO
     - 0
     - The entry is the line's active transaction.
   * -
     -
     - 29
     - LOOKED_UP
     - RO
     - 0
     - The entry has looked the line up.
   * -
     -
     - 30
     - GRANTED
     - RO
     - 0
     - Its grant, completion or I/O response has been sent.
   * -
     -
     - 31
     - COMPACK_PENDING
     - RO
     - 0
     - It still waits for CompAck.

Trace records
-------------

The trace stores records of 140 bits with both optional fields, in the layout
below, least significant bit first. The fields are those that the
trace-first method requires of a coherence trace (Trace-First Coherence
Debug, table of captured fields), and the snapshot is the one it asks for at
the trigger.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 60

   * - Bits
     - Field
     - Width
     - Contents
   * - 41:0
     - line address
     - 42
     - ``addr[47:6]`` of the line. For a marker, the drop count.
   * - 47:42
     - message type
     - 6
     - Code from the type table below.
   * - 49:48
     - capture point
     - 2
     - 0 in, 1 out, 2 accept, 3 memory.
   * - 54:50
     - source
     - 5
     - Agent code.
   * - 59:55
     - destination
     - 5
     - Agent code.
   * - 67:60
     - txn_id
     - 8
     - See the type table.
   * - 70:68
     - partition
     - 3
     - Partition of the requester of the transaction.
   * - 71
     - error
     - 1
     - The message carried or raised an error.
   * - 103:72
     - timestamp
     - 32
     - TRACE_TIME in the cycle the tap fired.
   * - 105:104
     - state before
     - 2
     - Optional. Directory state of the line before the lookup.
   * - 107:106
     - state after
     - 2
     - Optional. Directory state after the lookup.
   * - 139:108
     - payload hash
     - 32
     - Optional. Hash of the data carried.

The optional fields are build options, both present by default. Defining
``MHN_TRACE_NO_STATE`` removes the two state fields and ``MHN_TRACE_NO_HASH``
removes the hash. A removed field takes no bits, and the fields above it move
down, so the hash starts at bit 104 when the states are removed. A record
occupies one 32-bit APB word per started 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Options
     - Record bits
     - APB words
   * - states and hash (default)
     - 140
     - 5
   * - hash only
     - 136
     - 5
   * - states only
     - 108
     - 4
   * - neither
     - 104
     - 4

The states use the directory encoding (0 I, 1 S, 2 E). They are filled on
every record of a transaction made after its lookup result, and are 0 on
records made before it (the request, its acceptance, a Retry) and on records
that belong to no transaction. A back-invalidation slot's records carry the
victim's state before and I after.

The payload hash is the XOR of the sixteen 32-bit words of the 512-bit line,
``data[31:0] ^ data[63:32] ^ ... ^ data[511:480]``. Records that carry no
data have a hash of 0. An Atomic request hashes its 128-bit operand
zero-extended to 512 bits. A partial write hashes its line with the bytes
that are not written taken as zero.

Message types
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 28 8 52

   * - Code
     - Message
     - Point
     - Source, destination and txn_id
   * - 0x00 to 0x0F
     - REQ, code = ``req_opcode`` (0x00 ReadShared, 0x01 ReadExclusive,
       0x02 Upgrade, 0x03 WriteBack, 0x04 CleanEvict, 0x05 Atomic,
       0x06 CreditReturn, 0x07 to 0x0F unknown)
     - 0
     - Cluster to home, the requester's txn_id.
   * - 0x10 to 0x12
     - SNP Invalidate, FwdShared, FwdExclusive
     - 1
     - Home to one target, the home txn_id. An Invalidate to several clusters
       makes one record per target, in ascending cluster order.
   * - 0x13
     - DAT in
     - 0
     - Cluster to home, the home txn_id or 0xFF.
   * - 0x14 to 0x1B
     - RSP in, code = 0x14 + ``rsp_in_opcode`` (0x14 InvAck, 0x15 FwdAck
       clean, 0x16 FwdAck dirty, 0x17 FwdAck miss, 0x18 CompAck, 0x19 to 0x1B
       unknown)
     - 0
     - Cluster to home, the home txn_id. Lane 0 is recorded before lane 1.
   * - 0x1C
     - I/O ReadOnce
     - 0
     - I/O port to home, the AXI ID. One record per line request each time it
       is presented to admission.
   * - 0x1D
     - I/O WriteUnique
     - 0
     - As ReadOnce.
   * - 0x1E
     - I/O read data
     - 1
     - Home to I/O port, the AXI ID. One record per line, when its data is
       released to the R channel.
   * - 0x1F
     - I/O write response
     - 1
     - Home to I/O port, the AXI ID. One record per B response, with the line
       of the burst's first byte.
   * - 0x20 to 0x25
     - RSP out, code = 0x20 + ``rsp_out_opcode`` (Retry, CreditGrant,
       GrantM, Nack, WbPull, Comp)
     - 1
     - Home to cluster, ``rsp_out_txn_id``.
   * - 0x28 to 0x2A
     - DAT out DataS, DataE, AtomicData
     - 1
     - Home to cluster, ``dat_out_txn_id``.
   * - 0x2C
     - Memory AR
     - 3
     - Home to memory, the home txn_id of the transaction.
   * - 0x2D
     - Memory R
     - 3
     - Memory to home, the home txn_id.
   * - 0x2E
     - Memory AW
     - 3
     - Home to memory, the home txn_id. The hash covers the W data.
   * - 0x2F
     - Memory B
     - 3
     - Memory to home, the home txn_id.
   * - 0x30
     - Tracker accept
     - 2
     - Requester to home, the home txn_id of the new tracker.
   * - 0x31
     - Back-invalidation accept
     - 2
     - Home to home, the home txn_id of the transaction the slot follows, or
       0xFF when it follows none.
   * - 0x32
     - Marker
     - 2
     - Home to home, txn_id 0. The line address field holds the drop count.
   * - 0x33
     - I/O refusal
     - 1
     - Home to I/O port, the AXI ID.
   * - 0x34
     - I/O credit grant
     - 1
     - Home to I/O port, txn_id 0.
   * - 0x3F
     - Pad
     - 0
     - Fills the second half of a row when capture stops after an odd number
       of records. All other fields are 0.

Codes 0x26, 0x27, 0x2B and 0x35 to 0x3E are not used.

Records of the RSP in and DAT in taps carry the line of the transaction that
the home txn_id names, and line 0 when it names none (discard, or an unknown
id). A CreditGrant is not tied to a line and carries line 0. Records of a
transaction carry the partition its requester had when it was accepted.
Records that belong to no transaction carry the partition register of the
cluster at the far end, and markers and pads carry 0. The error flag is set
on DAT out with ``dat_out_error``, on memory R and B with a response other
than OKAY, on I/O responses other than OKAY, on every message that is a
protocol error, and on a marker whose drop count is not zero.
