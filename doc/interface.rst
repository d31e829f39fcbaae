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

Ports
-----

Every cluster-side channel is a single valid/ready port that carries one
message per cycle, except RSP in, which carries up to two. The interconnect
outside the slice multiplexes the 16 clusters onto REQ, RSP in and DAT in,
replicates a multicast snoop to its targets, and carries data from an owner
straight to a requester. Owner-to-requester data never passes through the
slice. Fields that a message does not use are driven as 0 by the slice and
ignored by it on its inputs.

Handshake rules
~~~~~~~~~~~~~~~

A message moves on a rising edge of ``clk`` at which its valid and ready are
both high. The rules below hold on every valid/ready port, in both directions,
and on the AXI4 ports as the AXI4 protocol states them.

* Once valid is high it stays high, and every payload field stays unchanged,
  until the message moves.
* A sender must not wait for ready before raising valid. A receiver may raise
  ready before valid.
* Ready may fall at any time while valid is low.

The slice relies on the interconnect to deliver the messages of one channel
between one cluster and the slice in the order they were sent. Different
channels have no order between them, and each may delay a message for any
time.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock, 333 MHz (3.0 ns).
   * - ``rst_n``
     - in
     - 1
     - Active-low reset. Assertion acts at once. Release passes through a
       two-stage synchronizer inside the slice.
   * - ``strap_slice_id``
     - in
     - 2
     - Slice index, shown in STATUS.SLICE_ID and BUILD.SLICE_ID. It must be
       held constant while ``rst_n`` is high.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of IRQ_STATUS AND IRQ_ENABLE, registered.

REQ (cluster to home)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``req_valid``
     - in
     - 1
     - A request is presented.
   * - ``req_ready``
     - out
     - 1
     - The slice takes the request.
   * - ``req_opcode``
     - in
     - 4
     - 0 ReadShared, 1 ReadExclusive, 2 Upgrade, 3 WriteBack, 4 CleanEvict,
       5 Atomic, 6 CreditReturn. Codes 7 to 15 are unknown opcodes.
   * - ``req_src``
     - in
     - 4
     - Requesting cluster.
   * - ``req_txn_id``
     - in
     - 8
     - The requester's txn_id, echoed in the response.
   * - ``req_addr``
     - in
     - 48
     - Byte address. Bits 5:0 are ignored except for an Atomic, whose
       address is the byte address of its operand, aligned to its size.
       Ignored for CreditReturn.
   * - ``req_credited``
     - in
     - 1
     - The request spends a credit from a CreditGrant.
   * - ``req_amo_op``
     - in
     - 4
     - Atomic only. 0 swap, 1 add, 2 and, 3 or, 4 xor, 5 smin, 6 smax,
       7 umin, 8 umax, 9 compare-and-swap. Codes 10 to 15 are unknown.
   * - ``req_amo_size``
     - in
     - 1
     - Atomic only. 0 for 32 bits, 1 for 64 bits.
   * - ``req_operand``
     - in
     - 128
     - Atomic only. Bits 63:0 hold the operand (bits 31:0 for 32 bits). For
       compare-and-swap, bits 63:0 hold the compare value and bits 127:64 the
       swap value (bits 31:0 and 95:64 for 32 bits).

``req_ready`` is low while the slice is in reset and during the filter init
walk. After the walk it is low only in these cases:

* For one cycle to let an I/O line request into admission, in the cycle after
  a cycle in which an I/O line request waited and REQ moved a message, so REQ
  is never held two cycles in a row for the I/O port.
* In a cycle c in which the Retries decided and not yet presented on RSP out,
  plus the REQ messages that moved in cycles c - 1 to c - 3, number 16 or
  more. The Retry queue holds 16, so every REQ message that may still be
  refused has room in it.
* In a cycle c in which the WbPulls of forced WriteBacks decided and not yet
  presented on RSP out, plus the WriteBacks that moved on REQ in cycles c - 1
  to c - 3, number 8 or more. The queue of these WbPulls holds 8.

Both queues drain onto RSP out (see Admission latencies), so with
``rsp_out_ready`` held high they fill only when refusals or forced
WriteBacks arrive faster than RSP out carries them. While REQ is held for
them, I/O line requests still enter admission.

SNP (home to cluster)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``snp_valid``
     - out
     - 1
     - A snoop is presented.
   * - ``snp_ready``
     - in
     - 1
     - The interconnect takes the snoop.
   * - ``snp_opcode``
     - out
     - 2
     - 0 Invalidate, 1 FwdShared, 2 FwdExclusive.
   * - ``snp_targets``
     - out
     - 16
     - Invalidate: every cluster to invalidate, at least one. Forward: the
       owner, one-hot.
   * - ``snp_txn_id``
     - out
     - 8
     - Home txn_id of the transaction or back-invalidation slot.
   * - ``snp_addr``
     - out
     - 48
     - Line address with bits 5:0 at 0.
   * - ``snp_fwd_home``
     - out
     - 1
     - Forward only. The owner sends the data to the home on DAT in.
   * - ``snp_fwd_cluster``
     - out
     - 4
     - Forward with ``snp_fwd_home`` low. The requester that receives the data.
   * - ``snp_fwd_txn_id``
     - out
     - 8
     - Forward with ``snp_fwd_home`` low. The requester's txn_id, which the
       owner puts on the data.

RSP in (cluster to home)
~~~~~~~~~~~~~~~~~~~~~~~~

RSP in carries up to two responses per beat on lanes 0 and 1, with one ready
for both. Either lane may be valid alone. Two responses in one beat are
handled as if lane 0 came first.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rsp_in_ready``
     - out
     - 1
     - The slice takes both lanes.
   * - ``rsp_in{k}_valid``
     - in
     - 1
     - Lane k (0 or 1) holds a response.
   * - ``rsp_in{k}_opcode``
     - in
     - 3
     - 0 InvAck, 1 FwdAck clean, 2 FwdAck dirty, 3 FwdAck miss, 4 CompAck.
       Codes 5 to 7 are unknown opcodes.
   * - ``rsp_in{k}_src``
     - in
     - 4
     - Responding cluster.
   * - ``rsp_in{k}_txn_id``
     - in
     - 8
     - Home txn_id being answered.

DAT in (cluster to home)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``dat_in_valid``
     - in
     - 1
     - A line is presented.
   * - ``dat_in_ready``
     - out
     - 1
     - The slice takes the line.
   * - ``dat_in_src``
     - in
     - 4
     - Sending cluster.
   * - ``dat_in_txn_id``
     - in
     - 8
     - Home txn_id named by the WbPull or the forward, or 0xFF (discard).
   * - ``dat_in_data``
     - in
     - 512
     - The line. Byte k of the line is ``data[8k+7:8k]``.

``rsp_in_ready`` and ``dat_in_ready`` are high in every cycle in which the
slice is out of reset, including the init walk. The slice never
back-pressures them, because every message that can bring data back is sent
only after a data buffer line has been reserved for it.

RSP out (home to cluster)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rsp_out_valid``
     - out
     - 1
     - A response is presented.
   * - ``rsp_out_ready``
     - in
     - 1
     - The interconnect takes the response.
   * - ``rsp_out_opcode``
     - out
     - 3
     - 0 Retry, 1 CreditGrant, 2 GrantM, 3 Nack, 4 WbPull, 5 Comp.
   * - ``rsp_out_dst``
     - out
     - 4
     - Destination cluster.
   * - ``rsp_out_txn_id``
     - out
     - 8
     - The requester's txn_id of the request answered.
   * - ``rsp_out_home_txn_id``
     - out
     - 8
     - See the table below.
   * - ``rsp_out_inv_valid``
     - out
     - 1
     - WbPull only. The WriteBack answered an Invalidate.
   * - ``rsp_out_inv_txn_id``
     - out
     - 8
     - WbPull with ``rsp_out_inv_valid`` high. Home txn_id of that Invalidate.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Opcode
     - ``rsp_out_txn_id``
     - ``rsp_out_home_txn_id``
     - Answer expected from the cluster
   * - Retry
     - The refused request
     - 0xFF
     - None. A CreditGrant follows.
   * - CreditGrant
     - 0
     - 0xFF
     - One credited REQ message.
   * - GrantM
     - The Upgrade
     - The transaction
     - CompAck with that id.
   * - Nack
     - The Upgrade
     - 0xFF
     - None. The cluster may send ReadExclusive.
   * - WbPull
     - The WriteBack
     - The id its data must carry, or 0xFF
     - One DAT in message with that id, 0xFF included.
   * - Comp
     - The CleanEvict
     - 0xFF
     - None.

DAT out (home to cluster)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``dat_out_valid``
     - out
     - 1
     - A line is presented.
   * - ``dat_out_ready``
     - in
     - 1
     - The interconnect takes the line.
   * - ``dat_out_opcode``
     - out
     - 2
     - 0 DataS, 1 DataE, 2 AtomicData.
   * - ``dat_out_dst``
     - out
     - 4
     - Destination cluster.
   * - ``dat_out_txn_id``
     - out
     - 8
     - The requester's txn_id.
   * - ``dat_out_home_txn_id``
     - out
     - 8
     - DataS and DataE: the home txn_id that CompAck must carry. AtomicData:
       0xFF.
   * - ``dat_out_data``
     - out
     - 512
     - DataS and DataE: the line. AtomicData: the old value zero-extended in
       bits 63:0 (bits 31:0 for 32 bits), the rest 0.
   * - ``dat_out_error``
     - out
     - 1
     - The data came from a failed or poisoned memory read. When it is high
       ``dat_out_data`` has no defined value.

Memory AXI4 master
~~~~~~~~~~~~~~~~~~

The memory port is an AXI4 master with 512-bit data and 5-bit IDs. Every
transfer is one beat of one whole line.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Signals
     - Use
   * - ``m_axi_awid``, ``m_axi_arid`` (5)
     - Any of the 32 IDs. A write holds its AWID alone until its B. Up to
       four reads (``MHN_SMALL``: two) are outstanding on one ARID, so 128
       reads (``MHN_SMALL``: 64) can be outstanding in all. The memory must
       keep AXI4 order per ID and may reorder between IDs.
   * - ``m_axi_awaddr``, ``m_axi_araddr`` (48)
     - Line address, bits 5:0 at 0.
   * - ``m_axi_awlen``, ``m_axi_arlen`` (8)
     - 0 (one beat).
   * - ``m_axi_awsize``, ``m_axi_arsize`` (3)
     - 6 (64 bytes).
   * - ``m_axi_awburst``, ``m_axi_arburst`` (2)
     - 1 (INCR).
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - 0.
   * - ``m_axi_awcache``, ``m_axi_arcache`` (4)
     - 0b0010 (normal, non-cacheable, non-bufferable), so that B reports
       the result at the memory.
   * - ``m_axi_awprot``, ``m_axi_arprot`` (3)
     - 0.
   * - ``m_axi_wdata`` (512), ``m_axi_wstrb`` (64), ``m_axi_wlast``
     - The line, all strobes high for a full line and the written bytes for a
       partial one. ``wlast`` is 1. W may move before, with or after its AW.
   * - ``m_axi_bid``, ``m_axi_bresp`` (2)
     - Write result. ``m_axi_bready`` is high in every cycle out of reset.
   * - ``m_axi_rid``, ``m_axi_rdata`` (512), ``m_axi_rresp`` (2), ``m_axi_rlast``
     - Read data. ``m_axi_rready`` is low while the data buffer has no line
       for the data.

I/O AXI4 slave
~~~~~~~~~~~~~~

The I/O port is an AXI4 slave with 128-bit data and 8-bit IDs. It has the
five AXI4 channels with the signals listed and no QoS, region or user
signals.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Signals
     - Use
   * - ``s_axi_awid``, ``s_axi_arid`` (8)
     - Transaction ID.
   * - ``s_axi_awaddr``, ``s_axi_araddr`` (48)
     - Start byte address, any alignment.
   * - ``s_axi_awlen``, ``s_axi_arlen`` (8)
     - Beats minus one. INCR up to 256 beats, WRAP 2, 4, 8 or 16 beats,
       FIXED up to 16 beats.
   * - ``s_axi_awsize``, ``s_axi_arsize`` (3)
     - Bytes per beat as a power of two, at most 4 (16 bytes).
   * - ``s_axi_awburst``, ``s_axi_arburst`` (2)
     - 0 FIXED, 1 INCR, 2 WRAP. Code 3 is treated as INCR.
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - Ignored. An exclusive access is done as a normal one and answered
       with OKAY, which tells the master that it failed.
   * - ``s_axi_awcache``, ``s_axi_arcache``, ``s_axi_awprot``, ``s_axi_arprot``
     - Ignored.
   * - ``s_axi_wdata`` (128), ``s_axi_wstrb`` (16), ``s_axi_wlast``
     - Write data. Strobes outside the lanes that a narrow beat addresses are
       ignored.
   * - ``s_axi_bid``, ``s_axi_bresp`` (2)
     - Write response, OKAY or SLVERR.
   * - ``s_axi_rid``, ``s_axi_rdata`` (128), ``s_axi_rresp`` (2), ``s_axi_rlast``
     - Read data, OKAY or SLVERR per beat. All 16 byte lanes carry the bytes
       at their addresses, and the master uses the lanes the beat addresses.

``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low during reset
and the init walk, and may be low at any time after it. ``s_axi_wready`` is
low for beats whose AW has not yet moved, so W never runs ahead of AW.
The use of the port is specified under I/O port.

APB4
~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 16
     - Byte offset in the register map.
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32
     - Write and read data.
   * - ``apb_pstrb``
     - in
     - 4
     - Byte write strobes.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``apb_pready``
     - out
     - 1
     - End of the access phase. See the register map for wait states.
   * - ``apb_pslverr``
     - out
     - 1
     - Unmapped offset, or a write to a read-only register.

Coherence protocol
------------------

The cluster protocol is MESI over the four cluster channels. The slice keeps
one directory entry per line that a cluster may hold and answers each request
from that entry, as the PicoLink coherency manager does (PicoLink Glossary,
CM and Directory). The slice serializes the transactions of one line in its
own accept order, and that order is the coherence order of the line (PicoLink
Glossary, Serialization point).

Directory
~~~~~~~~~

A directory entry holds a tag, a state and a 16-bit presence vector, with bit
c for cluster c.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - I
     - No entry. No cluster holds the line.
   * - S{P}
     - Clean copies may be held by the clusters in P. Memory is current.
   * - E{o}
     - Cluster o may hold the line in E or M. Memory may be stale.

Clean evictions are silent, and a store to an E line makes it M without a
message (PicoLink Glossary, Silent transition). P and o therefore
over-approximate the real holders, E means E or M, and a cluster can be
snooped for a line it no longer holds. It then answers with InvAck or FwdAck
miss.

The filter has ``SF_SETS`` sets of 16 ways. The set index is the low
SET_BITS bits of the line address (``addr[17:6]`` at full size, ``addr[13:6]``
for ``MHN_SMALL``) and the tag is the rest. A lookup matches the tag in all 16
ways, whatever the way masks. A request that allocates an entry uses only the
ways of its requester's partition (WAY_MASK). The victim is the
lowest-numbered invalid way of the mask, and when there is none, the way that
the pseudo-LRU tree picks among the ways of the mask.

The pseudo-LRU state of a set is a tree of 15 bits. Node 0 is the root, node
n has children 2n + 1 (lower ways) and 2n + 2 (higher ways), and node 7 + k
chooses between ways 2k and 2k + 1. A bit of 0 points to the lower half. The
victim walk starts at the root and follows each bit, except that it takes the
other half when the half the bit points to holds no way of the mask. Every
lookup that finds or allocates an entry sets each bit on the path of its way
to point away from that way. The bits are 0 after reset.

Holding the line
~~~~~~~~~~~~~~~~

Same-line transactions are served one at a time in accept order. A line has
at most one active transaction, and the other accepted requests for the line
wait in its chain. The active transaction looks the line up, and the lookup
writes the entry that the transaction leaves behind. The transaction then
holds the line until it retires, so no other transaction looks the line up
in the meantime. A transaction retires when all of these have happened:

* Its grant, completion or I/O response has been sent.
* Its CompAck, if the grant gives a copy, has arrived.
* Every acknowledgment it waits for (InvAck, FwdAck, or a forced WriteBack in
  place of an InvAck) has arrived.
* The data for every WbPull it issued, and the home copy of forwarded data,
  has arrived.
* Its memory write, if any, has been handed to the memory master.

Retirement releases the next request of the chain, which then looks the line
up.

Transactions retire one per cycle, taken round-robin over the trackers, and
the creation or completion of a back-invalidation slot takes the place of one
retirement. A transaction whose last condition is its CompAck retires 3 cycles
after the CompAck moves on RSP in, when no other transaction is ready to
retire and no slot is created or completes in those cycles. Each other
transaction that is ready to retire at the same time, and each slot creation
or completion, can add one cycle. The tracker is freed in the cycle of
retirement and is available to admission from the next cycle.

A cluster's copy of a line is recorded when the line's entry names the
cluster, when the pending acknowledgments of the line's active transaction
include it, or when a back-invalidation slot for the line names it. Every copy
held by a cluster is recorded in one of these ways.

No grant leaves before every acknowledgment of its transaction has arrived.
The grants are DataS, DataE, GrantM and AtomicData, and the release of I/O
read data and the commit of an I/O write.

Decision table
~~~~~~~~~~~~~~

In the table, r is the requester, P a presence set, and o a cluster recorded
as owner with o different from r. "r removed" means that S{P} becomes S{P
minus r} (I when that is empty), E{r} becomes I, and every other entry is
unchanged. ReadOnce and WriteUnique come from the I/O port, whose requester
is never recorded in the directory.

.. list-table::
   :header-rows: 1
   :widths: 12 14 16 30 12 16

   * - Request
     - Entry at lookup
     - Snoops
     - Data and response to r
     - Memory write
     - Entry after
   * - ReadShared
     - I
     - none
     - Memory, DataE
     - none
     - E{r}, allocated
   * - ReadShared
     - E{r}
     - none
     - Memory, DataE
     - none
     - E{r}
   * - ReadShared
     - S{P}, P minus r empty
     - none
     - Memory, DataE
     - none
     - E{r}
   * - ReadShared
     - S{P}, P minus r not empty
     - none
     - Memory, DataS
     - none
     - S{P + r}
   * - ReadShared
     - E{o}
     - FwdShared to o, data to r
     - o sends the data to r. After FwdAck miss, memory and DataS.
     - home copy, if FwdAck dirty
     - S{o, r}
   * - ReadExclusive
     - I
     - none
     - Memory, DataE
     - none
     - E{r}, allocated
   * - ReadExclusive
     - E{r}
     - none
     - Memory, DataE
     - none
     - E{r}
   * - ReadExclusive
     - S{P}
     - Invalidate P minus r, if not empty
     - Memory read at once, DataE after the last acknowledgment
     - none
     - E{r}
   * - ReadExclusive
     - E{o}
     - FwdExclusive to o, data to r
     - o sends the data to r. After FwdAck miss, memory and DataE.
     - none
     - E{r}
   * - Upgrade
     - S{P} with r in P
     - Invalidate P minus r, if not empty
     - GrantM after the last acknowledgment
     - none
     - E{r}
   * - Upgrade
     - E{r}
     - none
     - GrantM
     - none
     - E{r}
   * - Upgrade
     - any entry that does not record r
     - none
     - Nack
     - none
     - unchanged
   * - WriteBack (voluntary)
     - E{r}
     - none
     - WbPull naming its own home txn_id
     - the line
     - I
   * - WriteBack (voluntary)
     - any other
     - none
     - WbPull naming 0xFF
     - none
     - r removed
   * - CleanEvict
     - any
     - none
     - Comp
     - none
     - r removed
   * - Atomic
     - I
     - none
     - Memory, ALU, AtomicData
     - the new line
     - I
   * - Atomic
     - S{P}
     - Invalidate P (r included)
     - Memory read at once, ALU after the last acknowledgment, AtomicData
     - the new line
     - I
   * - Atomic
     - E{o} or E{r}
     - Invalidate the owner
     - Forced WriteBack data, or memory read after InvAck. ALU, AtomicData.
     - the new line
     - I
   * - ReadOnce
     - I or S{P}
     - none
     - Memory, I/O read data
     - none
     - unchanged, nothing allocated
   * - ReadOnce
     - E{o}
     - FwdShared to o, data to the home
     - o's data from DAT in. After FwdAck miss, memory.
     - the line, if FwdAck dirty
     - S{o}
   * - WriteUnique
     - I or S{P}
     - Invalidate P (S only)
     - Commit after the last acknowledgment
     - the written bytes (WSTRB)
     - I
   * - WriteUnique
     - E{o}
     - Invalidate o
     - Commit after the acknowledgment
     - see below
     - I

Only ReadShared and ReadExclusive allocate. An allocation that finds every
way of the mask valid evicts the victim into a back-invalidation slot (see
Back-invalidation).

A full-line WriteUnique writes its line to memory whatever o answers, and a
forced WriteBack's data is discarded. A partial WriteUnique on E{o} merges
the forced WriteBack's data under the written bytes and writes the full line,
or after an InvAck writes only the written bytes with WSTRB. A partial
WriteUnique on I or S{P} writes only the written bytes.

Answers to snoops
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Answer
     - Effect on the transaction
   * - InvAck
     - One acknowledgment.
   * - Forced WriteBack
     - One acknowledgment, see WriteBack classification. Its data is used when
       the writer is the recorded owner (E{o} at lookup), and discarded when
       the writer was recorded only as a sharer, because memory is current
       for an S line.
   * - FwdAck clean, data to r
     - The owner sent the data to r. The home sends no data.
   * - FwdAck dirty, data to r
     - As clean. After a FwdShared the owner also sends the home copy on DAT
       in, which is written to memory. After a FwdExclusive no home copy is
       sent.
   * - FwdAck clean or dirty, data to the home
     - The data arrives on DAT in. Dirty data is written to memory.
   * - FwdAck miss
     - The owner did not hold the line. The home reads memory and sends DataS
       (ReadShared), DataE (ReadExclusive) or the I/O read data (ReadOnce).

The home copy and the FwdAck may arrive in either order. The transaction
waits for both.

WriteBack classification
~~~~~~~~~~~~~~~~~~~~~~~~

A cluster in M answers an Invalidate with a WriteBack, which is the
Invalidate's implicit acknowledgment (PicoLink Glossary, Implicit InvAck).
The slice tells forced from voluntary WriteBacks by its outstanding-Invalidate
state, never by txn_id (PicoLink Glossary, Forced WriteBack). A WriteBack
always carries a txn_id from the cluster's own pool.

A WriteBack is classified three cycles after it moves on REQ, in the cycle in
which a request would be accepted. It is forced when the line's active
transaction or back-invalidation slot has an Invalidate to the WriteBack's
source whose acknowledgment has not arrived. A forced WriteBack is that
acknowledgment. It takes no tracker, is never refused, and is not an
acceptance for admission. If it was sent credited, the credit is returned and
the tracker that was set aside for it is freed. The home answers it with a
WbPull whose ``rsp_out_inv_txn_id`` names the Invalidate, and whose
``rsp_out_home_txn_id`` names the transaction (data used) or 0xFF (data
discarded).

Every other WriteBack is voluntary and is admitted like any request. An
outstanding Forward does not make a WriteBack forced, because the owner
answers a Forward with FwdAck.

An Invalidate counts as outstanding from the cycle in which its targets are
fixed, which follows the search of the chain described in WriteBacks waiting
in the chain. That cycle comes before the Invalidate is presented on SNP, and
any number of cycles before it while older snoops wait for ``snp_ready``, so a
WriteBack can be forced although it moved on REQ before its Invalidate was
presented. At the ports the outcome follows from the Invalidate's targets. A
WriteBack that is not refused is forced when its source is a target whose
answer has not arrived, whether the Invalidate is presented before or after
the WriteBack moves on REQ, and it stands in when the Invalidate leaves its
source out. The WbPull's ``rsp_out_inv_valid`` shows which. The WbPull of a
forced WriteBack may leave RSP out before its Invalidate moves on SNP, and the
cluster then drops the Invalidate when it arrives (rule 8 of Cluster
obligations).

WriteBacks waiting in the chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before a snoop goes to a cluster, the home checks the line's chain for a
voluntary WriteBack from that cluster. When one waits there, no snoop is sent
to that cluster and the WriteBack stands in for its answer. The home sends the
WriteBack's WbPull without waiting for the WriteBack's turn in the chain, as
soon as a buffer line is reserved when one is needed. The WbPull has
``rsp_out_inv_valid`` low and names the transaction's home txn_id when the
cluster is the recorded owner, else 0xFF.

The transaction then proceeds as if the cluster had answered.

* In place of an Invalidate, the WriteBack counts as a forced WriteBack.
* In place of a FwdShared to r, it counts as FwdAck dirty with the data at the
  home. The home sends the data to r as DataS and writes it to memory.
* In place of a FwdExclusive, the home sends the data to r as DataE and writes
  nothing.
* In place of a FwdShared to the home (ReadOnce), the data goes to the I/O
  port and to memory.

When the WriteBack is later released from the chain it retires without a
lookup, makes no change to the entry and sends no second WbPull. Every
WriteBack message gets exactly one WbPull. The same check is made before a
back-invalidation slot sends its Invalidates.

The chain is searched two cycles before the snoop can first be presented on
SNP, and a WriteBack is found there from the third cycle after it moves on
REQ. A WriteBack that moves on REQ at most four cycles before the snoop is
first presented therefore does not stand in for it.

Data buffer reservation
~~~~~~~~~~~~~~~~~~~~~~~

A message that may bring data back is sent only after a data buffer line has
been reserved for the data, so DAT in never waits. These messages are a
FwdShared (to r or to the home), an Invalidate to a recorded owner, and a
WbPull whose data is used. A FwdExclusive brings no data back. A WbPull that
names 0xFF needs no line. Memory read data takes a line when it arrives, or
uses the line its transaction already holds.

Atomics
~~~~~~~

An Atomic runs after the slice has taken the line from every holder, so it
works on the only copy. It operates on the naturally aligned 32- or 64-bit
little-endian word at ``req_addr`` within the line. Address bits below the
size are ignored. The operations are these, with ``old`` the word before and
``op`` the operand.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Operation
     - New value
   * - 0
     - swap
     - op
   * - 1
     - add
     - old + op, wrapping
   * - 2, 3, 4
     - and, or, xor
     - old AND op, old OR op, old XOR op
   * - 5, 6
     - smin, smax
     - Signed minimum or maximum of old and op
   * - 7, 8
     - umin, umax
     - Unsigned minimum or maximum of old and op
   * - 9
     - compare-and-swap
     - The swap value when old equals the compare value, else old

The new line is written to memory with all strobes high, even when the value
did not change, and AtomicData returns ``old``. AtomicData needs no CompAck
and the line is left in I.

Cluster obligations
~~~~~~~~~~~~~~~~~~~

The slice is correct only with clusters that follow these rules. The
testbench's cluster models follow them, and the slice's protocol checks log
the violations it can see (see Errors).

1. A cluster answers every snoop at once from its current state, transient
   states included, and never waits for a request of its own to complete.
   The answers are given in the table below.
2. A cluster answers DataS, DataE, GrantM and data forwarded by an owner with
   CompAck carrying the home txn_id that came with the grant
   (``dat_out_home_txn_id``, ``rsp_out_home_txn_id``, or the forward's
   ``snp_txn_id``). Nack, Comp, WbPull and AtomicData need no CompAck.
3. An owner that sends data to a requester puts on it the requester's txn_id
   (``snp_fwd_txn_id``) and the snoop's home txn_id. The requester installs
   the line in S after a FwdShared and in M after a FwdExclusive.
4. A line received for a ReadExclusive, from memory, from a pulled WriteBack
   or from an owner, is always installed in M, so its eviction always writes
   back.
5. A cluster has at most one request outstanding per line, and it sends no
   request for a line until every WriteBack it sent for that line has
   received its WbPull (PicoLink Glossary, Outstanding transaction). The I/O
   port is exempt, because the chain orders its requests to one line.
6. A WriteBack is sent only from M, and the cluster keeps the data until the
   WbPull arrives. It answers every WbPull with one DAT in message carrying
   the named id, 0xFF included.
7. While a WriteBack for a line has not received its WbPull, the cluster
   sends nothing for an Invalidate of that line, because the WriteBack
   answers it. The cluster remembers that Invalidate until the WbPull or a
   Retry for the WriteBack arrives (rule 9). A Forward is answered from the
   held data with FwdAck dirty, sending the data to the target and, for a
   FwdShared to a cluster, the home copy. The WriteBack is later handled as a
   stale voluntary one.
8. When a WbPull names an Invalidate (``rsp_out_inv_valid``) that the cluster
   has not yet received, the cluster drops that Invalidate when it arrives.
   It matches the Invalidate by home txn_id and line.
9. A WriteBack that was refused with Retry is not at the home and cannot
   answer an Invalidate. When the cluster holds a refused WriteBack for a
   line and has an Invalidate of that line to answer, it re-sends the
   WriteBack at once, uncredited, whichever of the Retry and the Invalidate
   arrived first. The re-sent WriteBack is classified as forced. The Retry
   still gets its CreditGrant, which is spent under rule 11.
10. After receiving a Retry, a cluster sends no new uncredited request until
    it has received one CreditGrant for every Retry it has received and every
    uncredited request that it sent after the refused one, before the Retry
    arrived, has been answered. Admission refuses each of those (rule 1 of
    Admission of a request), so each gets a Retry, except a WriteBack that is
    classified as forced, which gets its WbPull. A forced WriteBack is an
    answer, not a request, and is always sent.
11. Every CreditGrant is spent on exactly one credited REQ message: a re-send
    of a refused request that still exists, else the cluster's next request,
    else CreditReturn. A cluster that has nothing to send when a CreditGrant
    arrives sends CreditReturn as its next REQ message, so the tracker set
    aside for it is freed at once.
12. A cluster's txn_ids are unique among its requests that have not been
    answered. A WriteBack's txn_id is in use until its WbPull arrives.
13. After a Nack, the cluster may send the request again as ReadExclusive
    (PicoLink Glossary, Nack).

.. list-table::
   :header-rows: 1
   :widths: 24 24 26 26

   * - Cluster state of the line
     - Invalidate
     - FwdShared
     - FwdExclusive
   * - I
     - InvAck
     - FwdAck miss
     - FwdAck miss
   * - S
     - InvAck, to I
     - Data to the target, FwdAck clean, stays S
     - Data to r, FwdAck clean, to I
   * - E
     - InvAck, to I
     - Data to the target, FwdAck clean, to S
     - Data to r, FwdAck clean, to I
   * - M
     - WriteBack (forced), to I
     - Data to the target, home copy when the target is a cluster, FwdAck
       dirty, to S
     - Data to r, FwdAck dirty, to I
   * - WriteBack not yet pulled
     - Nothing (rule 7)
     - As M from the held data, line stays gone
     - Data to r from the held data, FwdAck dirty
   * - Refused WriteBack
     - Re-send the WriteBack (rule 9)
     - As M from the held data, line stays gone
     - Data to r from the held data, FwdAck dirty
   * - Invalidate named by a WbPull already received
     - Dropped (rule 8)
     - not applicable
     - not applicable

A cluster waiting for its own grant answers from its current state. A
cluster in S with an Upgrade outstanding answers an Invalidate with InvAck
and moves to I, and its Upgrade is then Nacked.

Back-invalidation
-----------------

When an allocation finds every way of its mask valid, the lookup moves the
victim entry (tag, state and presence) into a free back-invalidation slot and
writes the new line in its place. The slot takes home txn_id 0x80 + s and
enters the hazard check at once. When no slot is free, the lookup writes
nothing and is made again when a slot frees.

The slot is placed in the victim line's chain. When the victim line has an
active transaction that has already looked it up, the slot goes directly
behind that transaction and sends its Invalidates only after the transaction
retires, so that they follow its grant and CompAck. Otherwise the slot goes
to the head of the chain, ahead of every waiter. A released waiter whose
lookup is still in the pipeline is then made again behind the slot. New
requests join the tail. Every later lookup of the victim line waits
behind the slot and is made after the slot completes.

The slot sends an Invalidate to every cluster of the victim's presence vector
(S) or to the owner (E), after reserving a data buffer line when the victim
was E. A forced WriteBack from the owner is written to memory. A WriteBack
waiting in the chain stands in for an answer as described above. The slot
completes when every acknowledgment has arrived and its memory write, if any,
has been handed to the memory master.

The creation of a slot is traced as a back-invalidation accept record with
the victim's line address, whose txn_id is the home txn_id of the transaction
the slot follows, or 0xFF when it is at the head. A trace checker can
therefore place the slot in the line's order.

Admission and credits
---------------------

There are 17 requesters, the 16 clusters and the I/O port (requester 16).
Each has a partition and a QoS class (REQUESTER_CFG), and each class has a
weight (CLASS_WEIGHT). Admission decides, for every request that needs a
tracker, whether it is accepted or refused with Retry. A refused requester is
later given a credit with CreditGrant, and a request sent with that credit is
always accepted.

The weights act at admission through per-requester virtual time, because the
REQ port rather than the tracker pool is usually the bottleneck. Reserved
trackers guarantee that a requester can always get a tracker, not a rate.

Acceptances
~~~~~~~~~~~

An acceptance is the allocation of a tracker to a request. These REQ messages
are acceptances when admitted: ReadShared, ReadExclusive, Upgrade, voluntary
WriteBack, CleanEvict and Atomic, and from the I/O port each ReadOnce and
WriteUnique line request. These are not acceptances and never refused: a
forced WriteBack, a CreditReturn, and a message dropped as a protocol error.
Ingress handles one message per cycle, from REQ or from the I/O port.

Tracker accounting
~~~~~~~~~~~~~~~~~~

Each requester has RESERVED_PER_REQUESTER reserved trackers. The others,
SHARED in BUILD, are shared by all. The slice counts for each requester r the
reserved trackers it uses, and for each partition p the shared trackers it
uses. A tracker set aside for an unspent credit counts as used. A tracker
is taken as reserved when its requester uses fewer than
RESERVED_PER_REQUESTER reserved trackers, else as shared.

Each tracker, and each credit not yet spent, is counted in the pool it was
taken from until it is freed, whatever the registers say by then. A shared
credit is counted in the partition that admission sees for its requester in
the cycle of the grant. The credited request that spends it is accepted on
the tracker set aside by the grant, and that tracker stays counted in the
same partition until it is freed. A credited request or a CreditReturn
spends a shared credit of its requester before a reserved one. The
transaction itself has the partition of its requester at acceptance (see
Trace records), which selects its filter ways and can differ from the
partition its tracker is counted in.

A tracker is available to r when either of these holds:

* r uses fewer than RESERVED_PER_REQUESTER reserved trackers.
* Fewer than SHARED shared trackers are used in all, r's partition uses
  fewer than its SHARED_CAP, and r holds no shared credit counted in another
  partition.

A shared tracker is taken for partition p, by an acceptance or by a grant,
only in a cycle in which p uses fewer than SHARED_CAP[p], and an acceptance
and a grant of one cycle never take p past its cap together (see Credit
arbiter). A partition therefore never uses more shared trackers than its
cap, except after a write that lowers the cap below its use.

A requester refused only because its partition is at its cap holds back no
other requester.

Partition and cap writes
~~~~~~~~~~~~~~~~~~~~~~~~

Admission sees REQUESTER_CFG and SHARED_CAP one cycle late (see Admission
in the register map). A write to either never changes a count already kept,
never takes back a tracker or a credit, and never causes a credited request
to be refused. The cases are as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Write
     - Outcome
   * - SHARED_CAP[p] lowered to or below the shared trackers that p uses
     - Trackers and credits already counted in p stay there and are freed as
       usual. No shared tracker is taken for p, by an acceptance or a grant,
       until p uses fewer than the new cap. Requesters of p are still
       accepted on their reserved trackers, and their credits already granted
       are still spent.
   * - SHARED_CAP[p] raised
     - p may take shared trackers up to the new cap from the cycle in which
       the write takes effect.
   * - REQUESTER_CFG[r].PARTITION changed from a to b while r holds trackers
       or credits
     - Each stays counted in a until it is freed. Later uncredited
       acceptances and grants of r are counted in b.
   * - The partition of r changed between a Retry and its grant
     - The grant is made against b and its cap, as they stand in the cycle
       of the grant. While r holds a shared credit counted in a, no tracker
       is available to r except a reserved one, so r gets no shared credit
       in b until that credit is spent or returned.
   * - The partition of r changed between a CreditGrant and the credited
       re-send
     - The re-send is accepted. A shared credit's tracker stays counted in a,
       and the transaction has partition b.

Virtual time
~~~~~~~~~~~~

Each requester r has a 24-bit virtual time vt[r], and the slice has a system
virtual time vt_sys. All are 0 after reset. Two times are compared through
their difference taken modulo 2^24 as a signed 24-bit number. The step of a
class of weight w is STEP[w] = floor(4096 / w), with a weight of 0 used as 1.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10

   * - w
     - STEP
     - w
     - STEP
     - w
     - STEP
     - w
     - STEP
   * - 1
     - 4096
     - 5
     - 819
     - 9
     - 455
     - 13
     - 315
   * - 2
     - 2048
     - 6
     - 682
     - 10
     - 409
     - 14
     - 292
   * - 3
     - 1365
     - 7
     - 585
     - 11
     - 372
     - 15
     - 273
   * - 4
     - 1024
     - 8
     - 512
     - 12
     - 341
     -
     -

The I/O port takes no part in virtual time. It is never active and never
ahead, and its vt is held at vt_sys. Its line requests are limited instead by
the 16 data buffer lines that they hold (see I/O port), and they must not wait
for the clusters to fall back to the I/O port's share. The rest of this
section applies to the clusters.

A cluster is active while it has sent a request in the last 32 cycles, while
it is waiting for a credit, or while a credit granted to it has not yet been
sent, unless it is held by its cap. A request is a REQ message with the opcode
ReadShared, ReadExclusive, Upgrade, WriteBack, CleanEvict, or Atomic with a
known operation, whatever its outcome. A CreditReturn and a message with an
unknown opcode do not count, so a cluster whose messages are all dropped holds
back no one. A request that moves on REQ in cycle t counts from cycle t + 1 to
cycle t + 32. A credit counts as sent from the cycle after its CreditGrant
leaves RSP out. A requester is held by its cap while it uses all its reserved
trackers and its partition uses at least SHARED_CAP shared trackers, where
SHARED_CAP is less than SHARED. Such a requester cannot be accepted until its
own partition frees a tracker, so it must not hold back the others. A
partition whose cap is SHARED or more is limited only by the pool, which all
partitions share, and its requesters are never held by their cap. The window
is about twice the time a cluster waits for its turn when REQ is served
round-robin over 16 clusters, so a cluster that always has a request ready
stays active, and a cluster that had nothing to send for 32 cycles stops
holding the others back. The system virtual time follows the slowest active
requester. In every cycle in which at least one requester is active, vt_sys
becomes max(vt_sys, m), where m is the smallest vt[r] over the active
requesters as registered in the previous cycle. vt_sys never decreases, and it
holds while no requester is active.

On every acceptance of a request from r, credited or not, with w the weight of
r's class at that time:

* start = max(vt[r], vt_sys)
* vt[r] = start + STEP[w]

In every cycle, a requester whose vt lags vt_sys by more than 2^22 is pulled
up to vt_sys minus 2^22, so that wrapping never turns a lag into a lead. A
requester held by its cap whose vt lags vt_sys is pulled up to vt_sys in every
cycle, so that it banks no credit while its partition keeps it out. An idle
requester is brought up to vt_sys by its next acceptance, so it banks no
credit while idle, and it leaves the minimum 32 cycles after its last request,
so it holds back no one for longer. A requester r is ahead when vt[r] minus
vt_sys is greater than BURST_ALLOWANCE. With every requester busy and a
request on REQ in every cycle, a requester of weight w can therefore lead the
slowest one by at most BURST_ALLOWANCE plus one step, and the acceptances of
busy requesters settle in proportion to their weights. A credit granted after
a cycle with no REQ message can go to a requester that is ahead (Credit
arbiter), which takes it further ahead. When the tracker pool rather than REQ
limits the rate, REQ is often idle and every waiting cluster keeps its
reserved trackers in use whatever its lead, so a cluster of a small weight
gets more than its weighted share.

Admission of a request
~~~~~~~~~~~~~~~~~~~~~~

A requester is waiting while some Retry it was given has not yet been answered
by a grant. A grant answers one Retry in the cycle the credit arbiter makes
it, which can be some cycles before its CreditGrant leaves RSP out. A waiting
requester is eligible when its oldest unanswered Retry has left RSP out (for
the I/O port, has been signalled), a tracker is available to it, and it is not
ahead. An uncredited request from r is decided as follows, in this order.

1. If r is waiting, or holds a credit it has not spent, the request is
   refused. Under rule 10 of the cluster obligations such a request was sent
   before its cluster received the Retry, so one refusal costs only the
   requests that were already on their way when its Retry left.
2. If r is ahead, the request is refused.
3. If r uses fewer than RESERVED_PER_REQUESTER reserved trackers, the request
   is accepted on a reserved tracker.
4. If a shared tracker is available to r, the request is accepted on a
   shared tracker, unless r is a cluster and the grant of the same cycle
   takes the last shared tracker of the pool or of r's partition.
5. Otherwise the request is refused.

A refused request gets a Retry that echoes its txn_id, and r's count of
unanswered Retries grows by one. The I/O port is refused by a signal to the
I/O slave, which holds its request and every later one until the credit
comes.

A credited request is accepted without any check, on the tracker set aside by
its credit. A credited request from a requester that holds no credit is a
protocol error and is dropped. A CreditReturn frees the tracker set aside by
the credit and gets no answer.

Credit arbiter
~~~~~~~~~~~~~~

The credit arbiter grants at most one credit per cycle. When the I/O port is
eligible, the grant goes to it, ahead of every cluster and outside the
weighted round-robin below, whose turn and count it leaves unchanged.
Otherwise the candidates are the eligible clusters and, when REQ carried no
message (``req_valid`` low) in the previous cycle, also the waiting clusters
that would be eligible but for being ahead. The weighted round-robin below
chooses among them. While REQ carries a message in every cycle, the credit of
a cluster that runs ahead is withheld until it is back within its allowance.

The class is chosen by weighted round-robin. The classes take turns in the
order 0, 1, 2, 3. A class keeps the turn while it has a candidate and has had
fewer grants in this turn than its weight. The turn then passes to the next
class in that order that has a candidate, and when the class holding the turn
has no candidate the turn passes at once. A class's count of grants restarts
each time it gets the turn, and class 0 has the turn after reset. Within the
class, the candidate that has waited longest is chosen. A requester starts to
wait when it is first refused, and when it is granted a credit and still has
unanswered Retries it starts to wait anew at the grant.

A grant sets a tracker aside (earmarks it) for the requester at once, counted
as a reserved tracker when r uses fewer than RESERVED_PER_REQUESTER, else as a
shared one of r's partition. A grant to a cluster is sent as a CreditGrant. A
grant to the I/O port is a signal to the I/O slave, which then presents its
held request as credited.

Within one cycle, the admission decision and the credit arbiter both use the
counts and virtual times as they stood at the start of the cycle. When both
would take the last shared tracker of the pool or of a partition, the grant
takes it and a cluster's request is refused, so a waiting requester is not
passed by a new request. An I/O line request takes it instead, and the grant
waits. A cluster's request is therefore never refused for want of a tracker
while a shared tracker within its partition's cap is neither used nor set
aside by the end of the cycle. A tracker freed in a cycle is available from
the next cycle.

RSP out is shared round-robin among three sources: completions (GrantM,
Nack, WbPull, Comp), Retries and CreditGrants. Each therefore gets at least a
third of the port, and a requester's Retry always leaves before its
CreditGrant.

Admission latencies
~~~~~~~~~~~~~~~~~~~

A REQ message that moves in cycle t is decided in cycle t + 3. A grant is
made in the first cycle in which its requester is eligible and is the
arbiter's choice. A waiting cluster becomes eligible at the earliest in the
cycle after its Retry moves on RSP out, and it is then the arbiter's choice
when no other requester is eligible. The I/O port is eligible from the cycle
after the refusal is decided, when a tracker is available to it.

The messages that admission puts on RSP out queue behind the other messages
of their source, and the sources share the port as described above. The
table gives the cycle in which each moves on RSP out, counted from the event
named, when RSP out carries nothing else (Alone), and the latest cycle with
``rsp_out_ready`` held high whatever the other sources send (Bound). Each
cycle in which ``rsp_out_ready`` is low while ``rsp_out_valid`` is high adds
one cycle to the bound.

.. list-table::
   :header-rows: 1
   :widths: 26 42 12 20

   * - Message
     - Counted from
     - Alone
     - Bound
   * - Retry
     - REQ handshake of the refused message
     - 5
     - 52
   * - WbPull of a forced WriteBack
     - REQ handshake of the WriteBack
     - 5
     - 52
   * - CreditGrant
     - The grant
     - 2
     - 49
   * - CreditGrant
     - The Retry it answers, when the cluster is eligible from the next cycle
       and no other requester is
     - 3
     - 50

The bounds follow from the queues. Up to 15 Retries can wait ahead of a new
one, and the Retry source is served in at least every third cycle. Up to 7
WbPulls can wait ahead of a new one, and they share the completion source
with the tracker table's messages, so they are served in at least every sixth
cycle. CreditGrants wait as a count per cluster and are taken round-robin
over the clusters, so a grant waits for at most one CreditGrant to each other
cluster. The CreditGrant bound holds for a grant to a cluster that has no
earlier CreditGrant waiting, and each earlier one adds up to 48 cycles.

A grant to the I/O port is signalled to the I/O slave in the cycle after the
grant.

I/O line requests
~~~~~~~~~~~~~~~~~

An I/O line request enters ingress in the cycle of its I/O request record
(capture point in) and is decided three cycles later, like a REQ message. It
is presented to ingress by the I/O slave and enters at once when REQ moves
no message, else in the next cycle, because REQ is then held for a cycle
(see REQ).

The I/O port is never ahead, it takes a shared tracker even when the grant of
the cycle needs the last one (rule 4), and it is granted ahead of every
cluster. An I/O line request is therefore refused only when no tracker is
available to the I/O port or when the port already waits for a credit. After a
refusal the I/O slave presents nothing new until every refused line request
has been presented again with its credit, in the order of the refusals. The
line requests that entered ingress before the refusal was decided, at most
three, are refused in turn.

An I/O line request is accepted at most 14 cycles after it first enters
ingress, counted between its first I/O request record and its tracker accept
record, when a tracker is available to the I/O port in every one of those
cycles. This bound holds whatever the clusters send, so it is the latency
bound of an I/O line request under full cluster load. While no tracker is
available to the I/O port, its grants wait, and each is made in the first
cycle in which one is. A tracker is available to the I/O port in every cycle
when the 16 line requests it can hold fit in its reserved trackers and in
shared trackers that the clusters cannot take. That is the case when the I/O
port has a partition of its own with a SHARED_CAP of at least 16 minus
RESERVED_PER_REQUESTER, and the SHARED_CAP values of the clusters'
partitions add up to at most SHARED minus that figure (80 in the full-size
build).

I/O port
--------

The I/O slave splits each burst into line requests, in the order the burst
visits its lines. An INCR burst gives one request per line it touches, and a
FIXED burst gives one request. A WRAP burst gives one request for each run of
consecutive beats in one line, in beat order from the start address, so a
burst that starts inside a line and wraps back into it gives two requests for
that line. Each request is served on its own, so the beats of the second visit
may observe a write that was served between the two. A read gives ReadOnce
requests. A write gives WriteUnique requests, each with the union of its
strobed bytes in that line. For a FIXED write, later beats overwrite earlier
ones. A line with no strobed byte makes no request. The line requests are
presented to admission as requester 16, and their admission and its latency
are given under I/O line requests. ReadOnce requests are presented in AR
order. WriteUnique requests keep AW order only per AWID, by the commit rule
below. The lines of one burst, and the bursts of different AWIDs, are
presented in no fixed order, so a line whose W beats are in does not wait for
another AWID. The read and write streams are merged in no fixed order, as AXI4
sets no order between reads and writes.

* Each line request holds a data buffer line from before it is presented
  until its data has left the buffer for the R channel or the memory master.
  A ReadOnce reserves its line in AXI order before it is presented. At most
  16 of the 64 lines are held by the I/O port at once. The data of up to
  three further ReadOnce lines can wait outside the buffer for R, so while
  RREADY is low at most 19 ReadOnce lines are requested and not yet
  returned.
* A WriteUnique line is presented only after its W beats have arrived and
  after every earlier write burst with the same AWID has committed. A line
  commits when its transaction has collected every acknowledgment and handed
  its data to the memory master, and the tracker table reports that point to
  the I/O slave. A reader that sees a later same-ID write therefore sees the
  earlier one too.
* R data is returned in order per ARID. The port does not interleave the
  beats of bursts with different IDs, although AXI4 allows it, so once the
  first beat of a burst has been sent, R carries only that burst until its
  RLAST. A read does not wait for reads with other ARIDs. Its beats can
  start once its first line has its data and every earlier read with its
  ARID has sent its RLAST, so bursts with different IDs complete in any
  order. A burst whose later line is still waiting, for example for a slow
  owner, holds R for every ARID.
* B is returned in order per AWID, once every line of the burst has its
  memory B response. A line with no strobed byte writes nothing and needs no
  response. BRESP is SLVERR when the memory answered any line of the burst
  with SLVERR or DECERR, else OKAY. A burst whose memory responses arrive
  before those of an earlier burst with the same AWID still waits for it.
* A beat of R data has RRESP SLVERR when its line was read with an error or
  from a poisoned line, else OKAY.

Memory port
-----------

The memory master issues one-beat reads and writes of whole lines, with WSTRB
for partial writes. For each line, these rules hold on the port.

* At most one write to the line is outstanding (its AW or W has moved and
  its B has not been received). A second write waits for the first's B, so writes to one line
  reach memory in the order they were handed to the master.
* No read of the line is issued while a write to it is outstanding.

A read error (RRESP SLVERR or DECERR) marks the data, which reaches the
requester with ``dat_out_error`` or RRESP SLVERR. An Atomic whose line is
marked writes nothing to memory and returns AtomicData with the error flag.

A write error (BRESP SLVERR or DECERR) puts the line in the poison table of 8
entries. A line in the table is checked on every read, so the data of a later
read of that line is marked even when RRESP is OKAY. A full-line write to the
line that ends with OKAY takes it out of the table. A write counts as full
when its WSTRB has all 64 bits set, whatever request it came from. A partial
write leaves the line in the table. A write error that finds the table full,
for a line not already in it, is lost and logged as uncorrectable
(POISON_FULL).

Where requests meet
-------------------

This section gives the outcome wherever two requests or events can meet on
one address or resource. Where it says that the order is free, any order is
correct and the reference model must accept each.

Same line
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two requests for one line
     - Served one at a time in accept order, which is the order of their
       tracker accept records. Ingress takes one message per cycle, so
       requests accepted in consecutive cycles keep that order. A refused
       request is not in the chain, and its credited re-send joins the tail
       when it is accepted.
   * - A request arrives as the line's last waiter retires
     - The result is the same as if it had arrived after the retirement. A
       request whose tail retires in the cycle of its decision or the cycle
       before is ready for lookup at once and is not linked behind the
       retired entry.
   * - WriteBack arrives while an Invalidate to its source is outstanding
     - Forced WriteBack, the acknowledgment of that Invalidate.
   * - WriteBack accepted before the Invalidate is sent
     - It waits in the chain and stands in for the answer. No snoop goes to
       its source.
   * - Two WriteBacks from one cluster against one Invalidate
     - Only the first is forced. The Invalidate is no longer outstanding for
       the second, which is voluntary.
   * - WbPull reaches the cluster before the Invalidate it names
     - The cluster drops the Invalidate when it arrives. The InvAck that
       could be counted against a reused home txn_id is never sent.
   * - WriteBack against an outstanding Forward
     - The WriteBack is voluntary. The owner answered the Forward from its
       held data, and the WriteBack is looked up later like any voluntary one.
       The entry then no longer records it as owner, so its data is
       discarded.
   * - Refused WriteBack against an Invalidate
     - The cluster re-sends the WriteBack uncredited as the answer, and it is
       forced. The pending Retry still gets its CreditGrant.
   * - Two Upgrades on S{A, B}
     - The first accepted invalidates the other cluster, which answers InvAck
       at once, and gets GrantM. The second finds its requester not recorded
       and is Nacked, and that cluster may then send ReadExclusive.
   * - ReadExclusive waiting behind a transaction that invalidates its
       requester
     - The requester answers the Invalidate at once. Its own request is
       served afterwards in accept order.
   * - Atomic on a line its requester holds in M
     - The Atomic invalidates the requester, which answers with a forced
       WriteBack. The ALU works on that data.
   * - Eviction of a line whose active transaction has looked it up
     - The slot waits behind that transaction and invalidates after it
       retires.
   * - Eviction of a line with waiters only, or whose active transaction has
       not looked it up
     - The slot goes to the head of the chain. Those transactions look the
       line up after the slot completes, and find it absent.
   * - Lookup of a victim line already in the pipeline when the slot is made
     - The lookup writes nothing and is made again behind the slot.
   * - A second request from one cluster for one line (rule 5 broken)
     - Logged as a duplicate request and served in accept order.
   * - Requests from the I/O port for one line
     - Served in accept order. No duplicate error is logged.
   * - Trace snapshot and a lookup of the same line
     - The debug read takes a pipeline slot like a lookup, and sees the entry
       as every earlier lookup left it.

Other shared resources
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Lookups of different lines in one set
     - Applied in the order they enter the pipeline, each on the row that the
       previous one left. The order among lines is free, and it decides the
       pseudo-LRU state and so the victims.
   * - A WAY_MASK write and an allocation of its partition
     - The allocation uses the mask in effect in the cycle of its lookup. The
       lookup comes after the request is accepted and before its first
       message on SNP, RSP out, DAT out or the memory read channel, so a
       request accepted before the write takes effect whose first such
       message comes after it can allocate, and evict, under either mask.
   * - One data buffer line
     - A buffer line serves one transaction or one I/O line request at a
       time, from its reservation until its data has left. The data sources
       of one transaction exclude each other, except that a partial
       WriteUnique takes the cluster's data only under the bytes it does not
       write.
   * - Memory read or write to a line with a write in flight
     - It waits for that write's B. A read then returns the written data (or
       the error flag, for a poisoned line).
   * - Two I/O writes with the same AWID
     - The later one commits after the earlier one. B responses come back in
       AWID order.
   * - Two I/O reads with the same ARID
     - R data comes back in ARID order. Their coherence order is their
       accept order.
   * - Two I/O reads with different ARIDs
     - The R order is free. The later read does not wait for the earlier
       one's lines, but its beats never fall between two beats of one burst.
   * - I/O read and write, or different IDs
     - The order is free.
   * - Credit grant and admission in one cycle
     - The grant takes the last shared tracker and a cluster's request is
       refused. An I/O line request takes it and the grant waits (see Credit
       arbiter).
   * - Tracker free and credit grant or admission in one cycle
     - The freed tracker is available from the next cycle.
   * - A REQUESTER_CFG or SHARED_CAP write and an admission or grant
     - Decided with the register as it stood in the cycle before. The write
       takes back nothing (see Partition and cap writes).
   * - A forced, credited WriteBack
     - The credit is spent and its tracker freed. No second credit is given.
   * - Retry and CreditGrant for one cluster
     - The Retry leaves RSP out first.

Trace
-----

The trace follows the trace-first method, in which the failing line is
captured, frozen and dumped before a hypothesis is formed (Trace-First
Coherence Debug, opening). It records messages at four capture points and
keeps 4,096 records. Any transaction can be rebuilt from them by the three
passes of that method (Trace-First Coherence Debug, worked rebuild):

#. sort the accept records by time to get the serialization order,
#. chain the records by txn_id,
#. apply the protocol rules to each chain.

The slice queues and retries requests, so the arrival
order is not its serialization order, and the accept record is traced for
that reason (Trace-First Coherence Debug, timestamp field).

Taps
~~~~

Each tap makes one record per message or event.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Capture point
     - Taps, each fired by the handshake or event named
   * - 0 in
     - REQ message (every one, refused, forced, credited and erroneous
       included), each valid RSP in lane, DAT in message, and each I/O line
       request as it is presented to admission.
   * - 1 out
     - SNP message, RSP out message, DAT out message, I/O line data released
       to R, I/O B response, I/O refusal and I/O credit grant.
   * - 2 accept
     - Tracker allocation, back-invalidation slot creation, and markers.
   * - 3 memory
     - AR, AW, R and B handshakes of the memory port.

A multicast snoop is one record. Its target vector is kept in the record, so
that an Invalidate to one cluster can be told from one to another
(Trace-First Coherence Debug, source and destination field).

Every record carries the value of TRACE_TIME in the cycle of its handshake,
or of its event for accept records. An I/O write response record carries the
cycle before its response is first presented on B, however long BREADY stays
low. A REQ record thus carries the cycle in
which its message moved on REQ, and the tracker accept record of the same
request the cycle of its acceptance, three cycles later.

Records enter the buffer in timestamp order. Records with one timestamp enter
in this order: the marker, then REQ, RSP in lane 0, RSP in lane 1, DAT in,
I/O request, tracker accept, back-invalidation accept, SNP, RSP out, DAT out,
I/O read data, I/O write response, I/O refusal, I/O credit grant, memory AR,
AW, R and B. At most 17 records share a timestamp, one per tap and a marker,
because an I/O refusal never shares a cycle with I/O read data, nor an I/O
credit grant with a write response.

Filters
~~~~~~~

A record is captured when it passes all four filters. Markers and pads pass
every filter.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Filter
     - Passes when
   * - Address
     - (line address XOR FILTER_ADDR) AND FILTER_MASK is zero, with the
       registers taken as bits 47:6 of a byte address. A mask of 0 passes
       every record.
   * - Agent
     - The FILTER_AGENT bit of the record's source or of its destination is
       1. For a snoop every target counts as a destination.
   * - Message type
     - The FILTER_TYPE bit of the record's type code is 1.
   * - Partition
     - The FILTER_PARTITION bit of the record's partition is 1.

While capture runs, every write to a filter register (offsets 0x1020 to
0x103C), even one that leaves the value unchanged, inserts a marker record.
The marker carries the timestamp of the cycle in which the write's access
phase completes (``apb_pready`` high). The new settings select the records
stamped in that cycle and later, and the old settings those stamped earlier.
The marker stands after every record stamped before it and ahead of every
record that shares its timestamp.

The marker's line address field holds the number of records stamped before
it that were dropped since the previous marker (or since capture started),
and its error flag is set when that number is not zero. A marker is never
dropped. Drops can thus be placed relative to each filter change, and no
record stamped before a change is found after its marker.

Staging and drops
~~~~~~~~~~~~~~~~~

Every record that passes the filters is written into a staging FIFO of 64
records, and two records per cycle are moved from the FIFO into the buffer.
A record that finds the FIFO full is dropped. When the records of one
timestamp do not all fit, the ones later in the order above are dropped. One
entry is kept free for a marker. A drop adds one to TRACE_DROPS, sets
TRACE_STATUS.OVERFLOW and sets IRQ_STATUS.TRACE_OVERFLOW.

The FIFO is sized so that a filter that selects one line drops no record
under any traffic that the protocol allows. The bound is derived from the
worst burst of records of one line.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Records of one line
   * - One cycle in which every tap fires for the line, with a marker. Each
       tap sits on its own port or event, and the line's active transaction,
       its waiting requests, a back-invalidation and the I/O port drive
       different taps.
     - 17
   * - The acknowledgments of an Invalidate to all 16 clusters (I/O
       WriteUnique or back-invalidation), two per cycle on RSP in for 8
       cycles. In each of those cycles REQ, the I/O request, the tracker
       accept and RSP out can add a record of the line, from other
       requesters, their acceptances and their Retries.
     - 8 x 6 = 48
   * - Drained in those 9 cycles
     - 9 x 2 = 18
   * - Peak backlog
     - 17 + 48 - 18 = 47

Every other tap brings at most one record per transaction of the line, and
the transactions of a line are served one at a time, so the burst above is
the largest. The 47 records and the marker's entry fit in 48, and the FIFO
has 64.

The buffer holds 4,096 records in 2,048 rows of two. Record i is in row i / 2.
Records are written in pairs, and a record without a partner waits in the
FIFO until another arrives or capture stops. When capture stops after an odd
number of records the last row is completed with a pad record. The buffer is
circular. The valid records are the RECORD_COUNT records that end just before
WRITE_INDEX, and the pad, if any, is at WRITE_INDEX.

Trigger and freeze
~~~~~~~~~~~~~~~~~~

Capture starts when TRACE_CTRL.ENABLE is written from 0 to 1. The start
clears RECORD_COUNT, WRITE_INDEX, TRIGGER_INDEX, TRACE_DROPS, the drop count
of the next marker, TRACE_STATUS.TRIGGERED, FROZEN, OVERFLOW and SNAP_VALID.
A capture holds the records stamped from the cycle of the access phase of the
write that sets ENABLE up to the cycle before the access phase of the write
that clears it.

The trace triggers on the first of these while capture runs and has not
triggered:

* A record written into the buffer that matches the trigger condition, when
  at least TRACE_PRE records were written before it since the start. A
  record matches when TRIGGER_CTRL.MATCH_ENABLE is 1, (line address XOR
  TRIGGER_ADDR) AND TRIGGER_MASK is zero, its type equals
  TRIGGER_CTRL.TYPE if TYPE_ENABLE is 1, and its error flag is set if
  ERROR_ONLY is 1. A dropped record cannot trigger.
* A write of 1 to TRACE_CTRL.TRIGGER.

At the trigger TRIGGERED and IRQ_STATUS.TRACE_TRIGGERED are set.
TRIGGER_INDEX takes the index of the trigger record, or for a register
trigger the index of the next record written. When TRACE_POST records have
been written from that index on, capture freezes. FROZEN and
IRQ_STATUS.TRACE_FROZEN are set, RUNNING falls, and records still in the
FIFO are discarded without being counted as drops. A TRACE_POST of 0 freezes
at the trigger, and the trigger record is then not written. When TRACE_PRE
plus TRACE_POST exceeds 4,096, the oldest pre-trigger records are
overwritten.

Writing ENABLE to 0 stops capture at once. Records in the FIFO are written
(with a pad when needed), and RUNNING falls when the FIFO is empty. The FIFO
drains two records per cycle, so RUNNING reads 0 at most 34 cycles after the
cycle in which the write takes effect, and at the earliest 2 cycles after it.
Writing ENABLE to 1 while it is 1 has no effect, so a frozen trace is
restarted by writing 0 and then 1.

Snapshot
~~~~~~~~

At the trigger the trace takes a snapshot of the state that the messages do
not show, as the trace-first method asks (Trace-First Coherence Debug,
snapshot at the trigger). The snapshot line is that of the trigger record,
or the line in TRIGGER_ADDR for a register trigger.

* The directory entry is read through the filter pipeline's debug read,
  which takes one pipeline slot like a lookup, writes nothing and moves no
  pseudo-LRU bit. SNAP_DIR and SNAP_STATUS.DIR_HIT show the entry as every
  earlier lookup left it.
* A search of the hazard check finds every tracker and back-invalidation
  slot that holds the line. SNAP_MATCH shows them, SNAP_STATUS.MATCHES counts
  them, and SNAP_ENTRY holds every one of them in ascending home txn_id
  order, trackers before slots. SNAP_ENTRY has room for every tracker and
  slot of the build (136, and 40 for ``MHN_SMALL``), which is the longest
  chain the tracker table can hold. The entries are read two per cycle from
  the search on, and each shows its entry as it stands in the cycle it is
  read.

SNAP_VALID is set when both parts are complete, within 80 cycles of the
trigger. The snapshot occupies the snapshot registers only and takes no
record in the buffer.

Readout
~~~~~~~

The buffer is read through the APB window while capture is frozen or
disabled (RUNNING is 0). Software writes a record index to READ_INDEX and
reads the record's words from READ_DATA, word 0 holding bits 31:0. BUILD
tells which optional fields the records carry. While capture runs the window
reads as 0, and so does an index outside the valid records and the pad. The
buffer contents do not survive a reset.

Trace records
-------------

A record has 156 bits when both optional fields are built, in the layout
below, least significant bit first. The fields are those that the
trace-first method requires of a coherence trace (Trace-First Coherence
Debug, field table).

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
     - Agent code. For a snoop, the lowest-numbered target.
   * - 67:60
     - txn_id
     - 8
     - See the type table.
   * - 70:68
     - partition
     - 3
     - See below.
   * - 71
     - error
     - 1
     - The message carried or raised an error.
   * - 103:72
     - timestamp
     - 32
     - TRACE_TIME in the cycle of the handshake or event.
   * - 119:104
     - targets
     - 16
     - For a snoop, bit c is 1 for each target cluster c. 0 on every other
       record.
   * - 121:120
     - state before
     - 2
     - Optional. Directory state of the line before the lookup.
   * - 123:122
     - state after
     - 2
     - Optional. Directory state after the lookup.
   * - 155:124
     - payload hash
     - 32
     - Optional. Hash of the data carried.

The optional fields are build options, both present by default. Defining
``MHN_TRACE_NO_STATE`` removes the two state fields and ``MHN_TRACE_NO_HASH``
removes the hash. A removed field takes no bits, and the fields above it move
down, so the hash starts at bit 120 when the states are removed. A record
occupies one 32-bit APB word per started 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Options
     - Record bits
     - APB words
   * - states and hash (default)
     - 156
     - 5
   * - hash only
     - 152
     - 5
   * - states only
     - 124
     - 4
   * - neither
     - 120
     - 4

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
     - Home to the targets in the targets field, the home txn_id. One record
       per message, however many clusters it targets.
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

The line, partition and state fields are filled as below, whether or not
the message itself carries the line. An RSP out or DAT out record other than
Retry and CreditGrant takes them from the transaction that sends the
message, which for the WbPull of a forced WriteBack is the transaction that
sent the Invalidate, and for the WbPull of a WriteBack that waits in the chain
is that WriteBack's own transaction, with states 0. A memory AW or B record takes them from the transaction
that handed the write to the memory port, as they stood when it did, because
that transaction may retire before its AW and B. An SNP, RSP in, DAT in, or
memory AR or R record takes them from the transaction most recently given its
home txn_id. The states use the directory encoding (0 I, 1 S, 2 E). A
transaction's states are those of its lookup result from the cycle in which
the tracker table receives it, and 0 before. A back-invalidation slot's
states are the victim's state before and I after.

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Records
     - Line
     - Partition
     - States
   * - REQ, I/O request
     - The request's line
     - Requester's partition register in the handshake cycle
     - 0
   * - Tracker accept
     - The request's line
     - Requester's partition register in the cycle before acceptance
     - 0
   * - Back-invalidation accept
     - The victim's line
     - Partition of the way the victim held
     - Victim's state before, I after
   * - SNP, memory AR, AW, R and B
     - The message's line
     - The transaction's partition
     - The transaction's
   * - RSP out and DAT out except Retry and CreditGrant, and RSP in and DAT
       in whose home txn_id names a tracker or slot
     - The transaction's line
     - The transaction's partition
     - The transaction's
   * - RSP in and DAT in whose home txn_id is 0xFF, names no tracker or slot,
       or has not been given since reset, Retry, CreditGrant
     - The refused request's line for a Retry, else 0
     - Partition register of the cluster at the far end in the handshake
       cycle
     - 0
   * - I/O read data, write response, refusal and credit grant
     - The line of the message
     - Partition register of the I/O port (requester 16) in the handshake
       cycle
     - 0
   * - Marker, pad
     - Drop count, 0
     - 0
     - 0

A transaction's partition is the one its requester had in admission when
it was accepted, and a slot's is that of the victim's way. The I/O port's
responses carry states 0, because they name no home txn_id.

The error flag is set on DAT out with ``dat_out_error``, on memory R and B
with a response other than OKAY, on I/O responses other than OKAY, on every
message that is a protocol error, and on a marker whose drop count is not
zero.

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
phase. A read returns the register as it stands in the cycle before the one in
which ``apb_pready`` is high, which outside the trace block is the setup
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
     - Slice index, init state, build sizes, interrupt status and enable,
       part number and version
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
     - 15:14
     - SLICE_ID
     - RO
     - strap
     - Value of ``strap_slice_id``, as in STATUS.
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
   * - 0x0014
     - ID
     - 7:0
     - MINOR
     - RO
     - 9
     - Minor version.
   * -
     -
     - 15:8
     - MAJOR
     - RO
     - 0
     - Major version.
   * -
     -
     - 31:16
     - PART_NUMBER
     - RO
     - 0x4D48
     - Part number of the slice.
   * - 0x0018
     - BUFFERS
     - 3:0
     - DATA_LINE_BITS
     - RO
     - 6
     - log2 of the data buffer lines.
   * -
     -
     - 7:4
     - TRACE_RECORD_BITS
     - RO
     - 12
     - log2 of the trace records.

The part number is the same for every slice and build, and MAJOR and MINOR
hold the release version (0.9). Software tells the four slices apart by
SLICE_ID and the builds by BUILD and BUFFERS. Sizes that are powers of two are
given as their log2, and tracker counts as plain counts.

A status bit is set by every event of its class, whether or not it is
enabled. ``irq`` is a registered output that is high in the cycle after any
bit of IRQ_STATUS AND IRQ_ENABLE is 1, and stays high until that AND is zero.

The table gives the first cycle in which the status bit is 1 and in which
``irq`` is high (with the bit enabled), counted from the handshake that
carries the error.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Error
     - IRQ_STATUS
     - ``irq``
   * - Protocol error of a REQ message (unknown opcode or operation, credit
       error, duplicate request)
     - 5
     - 6
   * - Protocol error of an RSP in or DAT in message
     - 3
     - 4
   * - Memory R or B response with SLVERR or DECERR
     - 4
     - 5

Memory errors pass through a queue of four events in the memory master, which
hands one per cycle to the log. Each memory error event still queued ahead of
an event adds one cycle to its figures, so at most three cycles are added.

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
     - 65535
     - How far, in virtual time, a requester may run ahead of the
       system before its requests are refused.

Ingress registers REQUESTER_CFG, CLASS_WEIGHT and SHARED_CAP again where it
takes them in. A write to one of them therefore takes effect in admission,
in the credit arbiter and in virtual time in the second cycle after its
access phase, one cycle later than the general rule for writes. A write to
BURST_ALLOWANCE takes effect in the third cycle after its access phase,
because the allowance is compared with each requester's lead in a stage of
its own. The partition carried by REQ records and by the Retry and
CreditGrant records of RSP out is read from the register without this delay.

The CLASS field of the I/O port (REQUESTER_CFG[16]) has no effect, because
the I/O port takes no part in virtual time and is granted ahead of the
classes. Its PARTITION field sets the cap it is counted against.

A weight of 0 is used as 1. A write that leaves any weight field at 0 logs
one configuration error (kind 1, index of the lowest-numbered class whose
weight is 0).

The reset values suit requesters of equal weight. Every weight is 1, so every
step is 4096, and BURST_ALLOWANCE is the largest value of its field, 16 steps
less one. With equal weights and REQ served round-robin, requesters with a
request ready are accepted in turn, so a lead only comes from a requester
that sends less often than the others while it stays active. Such a lead
grows by about one step each time the slower requester misses its turn, and
it is dropped when that requester stays silent for the 32 cycles of the
activity window. An allowance of 16 steps keeps these leads from causing a
refusal. With unequal weights the same allowance lets a busy requester of
weight 1 lead the slowest busy requester by at most 17 of its own
acceptances, which the measurement of a share must allow for in its
warm-up.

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

The filter pipeline registers the way masks where it takes them in. A
WAY_MASK write therefore takes effect for lookups in the second cycle after
its access phase, one cycle later than the general rule for writes.

A way mask of 0 is used as 0xFFFF. A write that leaves WAYS at 0 logs one
configuration error (kind 0, index p). A change of mask moves no line and
affects only later allocations. A change of cap takes back no tracker (see
Partition and cap writes).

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
     - 15:8
     - ENTRIES
     - RO
     - 0
     - Entries held in SNAP_ENTRY, equal to MATCHES.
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
     - SNAP_ENTRY[i], i = 0 to 135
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

Errors
------

Every error is logged in its part of the RAS log and sets its IRQ_STATUS bit.
A message that cannot be used is dropped, and every other message goes on as
normal.

.. list-table::
   :header-rows: 1
   :widths: 22 34 30 14

   * - Error
     - Detected when
     - Outcome
     - Log, IRQ bit
   * - Filter single-bit error
     - A lookup or debug read decodes a way with a correctable syndrome.
     - The corrected entry is used, and a lookup writes the corrected row
       back. The debug read writes nothing.
     - SF_CE, 0
   * - Filter double-bit error
     - A lookup or debug read decodes a way with an uncorrectable syndrome.
     - The way is taken as invalid, and a lookup writes it back as invalid.
       The holders of that line are no longer known, so the error is fatal
       for the line until reset.
     - SF_UE, 1
   * - Memory read error
     - RRESP is SLVERR or DECERR.
     - The data is marked. An Atomic writes nothing. The requester gets
       ``dat_out_error`` or RRESP SLVERR, and the coherence flow is
       unchanged (CompAck is still required).
     - MEM (R), 2
   * - Memory write error
     - BRESP is SLVERR or DECERR.
     - The line enters the poison table. An I/O write that wrote it ends with
       BRESP SLVERR.
     - MEM (B), 3
   * - Poison table full
     - A write error for a line not in the table finds all 8 entries used.
     - The line is not recorded, so later reads of it are not marked. This
       is uncorrectable.
     - MEM with POISON_LOST, 3 and 4
   * - Unexpected response
     - An RSP in response names a home txn_id that does not wait for that
       response from that cluster (no snoop outstanding to it, the wrong kind
       of acknowledgment, a CompAck not awaited, or an id not in use).
     - Dropped.
     - PROTO kind 0, 5
   * - Unexpected data
     - DAT in names a home txn_id other than 0xFF that does not wait for data
       from that cluster.
     - Dropped.
     - PROTO kind 1, 5
   * - Duplicate request
     - A cluster's request finds a tracker of the same cluster for the same
       line whose response (grant, Comp, Nack or WbPull) has not been sent.
       Not checked for the I/O port or for forced WriteBacks.
     - Served in accept order.
     - PROTO kind 2, 5
   * - Credit error
     - A credited message from a cluster that holds no credit, or an
       uncredited CreditReturn.
     - Dropped.
     - PROTO kind 3, 5
   * - Unknown opcode
     - ``req_opcode`` 7 to 15, an Atomic with ``req_amo_op`` 10 to 15, or
       ``rsp_in{k}_opcode`` 5 to 7.
     - Dropped. A credited message spends its credit and its tracker is
       freed.
     - PROTO kind 4, 5
   * - Class weight of 0
     - An APB write leaves a weight field at 0.
     - The weight is used as 1.
     - CFG kind 1, 6
   * - Empty way mask
     - An APB write leaves a WAY_MASK at 0.
     - The mask is used as 0xFFFF.
     - CFG kind 0, 6
   * - APB error
     - An access to an unmapped offset, or a write to a read-only register.
     - PSLVERR. A write changes nothing and a read returns 0.
     - none

A read of a poisoned line is not logged again. A line leaves the poison table
only through a full-line write that ends with OKAY, or through reset.

Filter error code
~~~~~~~~~~~~~~~~~

Each 48-bit filter entry (52-bit with ``MHN_SMALL``, whose tag is 34 bits)
carries a 7-bit Hsiao code, which corrects one bit and detects two. Entry bit
j, counted from the least significant bit of the presence vector, has the
j-th 7-bit column of odd weight at least 3. The columns are taken by weight
(the 35 of weight 3, then the 21 of weight 5, then the one of weight 7) and in
ascending numeric value within a weight, so entry bit 0 has column 0b0000111
and bit 1 has 0b0001011. Check bit i is the XOR of the entry bits whose
column has bit i set. An all-zero entry has an all-zero code.

On a read, the syndrome is the recomputed code XOR the stored code, and
SYNDROME in the log holds these 7 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Syndrome
     - Result
   * - 0
     - No error.
   * - The column of entry bit j
     - Entry bit j is wrong. Corrected.
   * - A single 1 at bit i
     - Check bit i is wrong. Corrected.
   * - Any other value
     - Uncorrectable. An even weight means two wrong bits, and an odd weight
       that names no bit means three or more.

The 15 pseudo-LRU bits of a set are not protected, because a wrong bit only
changes a victim choice.

Reset
-----

Reset acts on the whole slice, which has one clock and one reset domain.
Asserting ``rst_n`` resets every tracker, slot, buffer line, queue, credit
count, virtual time, poison entry, RAS log, trace status and register at
once. While ``rst_n`` is low every valid and ready output of the slice is low,
no port accepts a transfer, ``irq`` is low, and APB accesses are not
completed.

Release is synchronized. Let edge 1 be the first rising edge of ``clk`` at
which ``rst_n`` is high. The slice leaves reset at edge 2, and cycle 0 is the
cycle that starts at edge 2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - From
     - State
   * - Cycle 0
     - APB completes accesses. ``rsp_in_ready``, ``dat_in_ready`` and
       ``m_axi_bready`` are high. The init walk writes four filter rows per
       cycle as empty rows with valid codes. ``req_ready``,
       ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low.
       STATUS.INIT_DONE is 0. The timestamp counter is 0.
   * - Cycle ``SF_SETS`` / 4 (1024, or 64 with ``MHN_SMALL``)
     - The walk has ended and STATUS.INIT_DONE reads 1. ``req_ready`` is
       high, and the I/O port may accept.

A reset in mid-traffic abandons every transaction in the slice. The clusters,
the memory and the I/O master must be reset with it, and the testbench resets
its models at the same time.

The memory drops every read and write that it took before the reset. It sends
no R or B beat for one of them after the reset, and it withdraws a beat that
it was presenting when the reset was asserted. The slice matches a response
to its request by ID only, so a late beat would be taken as the answer to a
read or write issued after the reset. An R or B that arrives with an ID on
which no transfer is outstanding is taken and dropped without a log entry.

The trace buffer contents are lost, because its status is cleared. The RAM
contents of the data buffer and the trace are not cleared, and nothing can
read them until they are written again.

Performance targets
-------------------

The admission targets are measured over the 20,000 cycles that follow a
warm-up of 1,000 cycles after the init walk, from the first acceptance after
warm-up to the end of the run. The trace target is measured in a run of
20,000 cycles from the end of the init walk, whose first 1,000 cycles are
warm-up. Memory never back-pressures, and the cluster models answer snoops,
grants and credits as their rules require. Registers not named in the table
keep their reset values.

.. list-table::
   :header-rows: 1
   :widths: 16 20 44 20

   * - Target
     - Figure
     - Traffic
     - Registers
   * - Throughput
     - At least 0.9 acceptances per cycle.
     - 16 clusters, each with enough requests in flight. ReadShared 50%,
       ReadExclusive 20%, Upgrade 10%, WriteBack 10% and CleanEvict 10%, each
       where the cluster's line state allows it. A working set that fits in
       the filter, so that no request evicts. Memory answers in 50 cycles,
       clusters answer snoops within 8 cycles, and the interconnect serves
       the clusters on REQ in round-robin order.
     - Reset values (one class, equal weights).
   * - Throughput with a capped partition
     - Partition 0 accepts at least 95% of the requests per cycle that it
       accepts with partition 1 idle, and no partition 0 cluster is refused
       for running ahead.
     - As above, run once with clusters 8 to 15 idle and once with all 16
       clusters loaded.
     - REQUESTER_CFG[8] to [15] in partition 1, SHARED_CAP[1] at 4.
   * - Flood
     - Every victim request is accepted within 64 cycles of its first
       refusal, counted between the REQ handshakes of the refused attempt
       and of the accepted one.
     - Cluster 0 always has a request ready. Clusters 1 to 15 each offer 10%
       of an equal share of REQ (1 request in 160 cycles on average). Memory
       answers in 200 cycles, so the flooder can hold every shared tracker
       its cap allows. The throughput mix, and clusters that re-send in the
       cycle after a CreditGrant arrives.
     - Reset values (one class, equal weights).
   * - Share
     - Each cluster's share of the acceptances is within 10% (relative) of
       its weight's share, w / 60 for a cluster of weight w.
     - Every cluster always has a request ready. Memory answers in 50
       cycles.
     - REQUESTER_CFG[4k] to [4k + 3] in class k, CLASS_WEIGHT with weights
       8, 4, 2 and 1 for classes 0 to 3.
   * - Trace
     - No dropped record (TRACE_DROPS stays 0).
     - The throughput traffic, plus a hot line that all 16 clusters read and
       one cluster then writes, so that it sees repeated 15-sharer
       invalidations. The trace filter selects the hot line (full address
       mask, every agent, type and partition).
     - Reset values, and the trace filter.
