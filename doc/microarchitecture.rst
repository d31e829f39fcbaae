Morganite-HN slice microarchitecture
====================================

The slice is built from eleven units around a tracker table. Requests enter
through ingress, which admits them and links each into its line's chain. The
tracker table sends one ready tracker per cycle into the snoop-filter
pipeline, keeps the decision that comes back, and drives every later action of
the transaction from events. All units run on ``clk`` and share one reset,
released through the reset synchronizer. What is seen at the ports is
specified in the interface document, and this document covers only how it is
built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 5 25 70

   * - #
     - Module
     - Owns
   * - 1
     - ``mhn_ingress``
     - REQ port, merge of I/O line requests, WriteBack classification
       hand-off, admission (reserved and shared trackers, partition caps,
       virtual time), Retry queue, credit counts and credit arbiter.
   * - 2
     - ``mhn_tracker_table``
     - Tracker entries, the hazard CAM over trackers and back-invalidation
       slots, per-line waiter chains, lookup arbiter, per-transaction action
       arbiters, atomic operand store, RSP out merge.
   * - 3
     - ``mhn_sf_pipeline``
     - Four-stage lookup and update, filter RAM banks and write queue, SECDED,
       partitioned pseudo-LRU, victim choice, init walk, debug read.
   * - 4
     - ``mhn_bi_engine``
     - Eight back-invalidation slots, their Invalidates, acknowledgments and
       WriteBack data to memory.
   * - 5
     - ``mhn_snoop``
     - SNP port, RSP in port, pending-acknowledgment vectors, forced-WriteBack
       detection, the search of the chain for waiting WriteBacks.
   * - 6
     - ``mhn_data_buffer``
     - 64 lines with byte masks, reservation and allocation, merge on write,
       DAT in and DAT out ports, direct-transfer bookkeeping.
   * - 7
     - ``mhn_mem_master``
     - Memory AXI4 master, ID use, read-after-write and write-after-write
       holds per line, poison table, error responses.
   * - 8
     - ``mhn_io_slave``
     - I/O AXI4 slave, burst split into line requests, buffer reservation for
       the I/O port, same-ID write ordering, R and B order per ID.
   * - 9
     - ``mhn_atomic_alu``
     - Pipelined 32- and 64-bit atomic operations on a line in the data
       buffer.
   * - 10
     - ``mhn_trace``
     - Taps, filters, staging FIFO, two records per cycle into the buffer,
       trigger, pre and post counts, freeze, snapshot, readout.
   * - 11
     - ``mhn_regs``
     - APB4 slave, configuration, status, RAS log, interrupt.

The shared pieces are the RAM wrappers (``mhn_ram_sp`` and ``mhn_ram_1r1w``),
the FIFO, the round-robin arbiter, the SECDED encoder and decoder, and the
reset synchronizer. The RAM wrappers map an array of more than 4,096 bits onto
the ASAP7 macros and a smaller one onto flops, unless the instance asks for
macros.

Ingress
-------

Ingress handles one message per cycle from REQ or from the I/O slave in three
stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - I0
     - Registers the message and fires the REQ or I/O request trace tap.
   * - I1
     - Searches the hazard CAM (all trackers and back-invalidation slots) for
       the line, classifies a WriteBack against the outstanding Invalidates,
       and checks for a duplicate request and for a credit.
   * - I2
     - Decides accept, Retry, forced WriteBack or drop, allocates the
       tracker, fires the accept tap, and either marks the tracker ready for
       lookup or appends it to the tail of the line's chain.

Events that land between I1 and I2 are forwarded into I2, because the CAM
result is one cycle old by then. They are the entry allocated in I2 in the
previous cycle (so back-to-back requests for one line link in order), a tail
that retires in the same cycle or the one before (the new entry is then ready
for lookup rather than linked), an acknowledgment that clears the Invalidate a
WriteBack was classified against, and a snoop dispatch that searches the chain
for a WriteBack being linked.

Tracker table
-------------

The lookup arbiter picks one ready tracker per cycle, oldest first, so the
pipeline never stalls ingress. The lookup result is a decision stored in the
tracker: snoop type and targets, whether memory is read, the data source, the
grant type and whether a buffer line is needed. From then on each tracker
advances on events (pipeline result, acknowledgments, memory data and write
hand-off, DAT in, ALU done, port handshakes), and one arbiter per action picks
one tracker per cycle for SNP, RSP out, DAT out, memory read and memory
write. Every tracker makes progress at once, and none waits for another
transaction that is not on its line.

Snoop-filter pipeline
---------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Lookup arbitration and bank read. The read is skipped when the write
       queue or a later stage holds the set.
   * - S1
     - The row is taken from the RAM, the write queue or a later stage,
       newest first. SECDED decode and correction of the 16 ways.
   * - S2
     - Tag match, partition way mask, victim choice, back-invalidation CAM
       check, decision and next row.
   * - S3
     - SECDED encode, row into the write queue, result to the tracker.

Every lookup writes its whole row, because the macros have no write mask and
the pseudo-LRU bits change on every hit. Writes wait in the write queue and
drain into any bank that is not being read in that cycle. A lookup whose set
is in the write queue reads it from there, which frees its bank for a drain.
S0 stops issuing only when the write queue is full. The init walk writes one
row in each of the four banks per cycle. The debug read for the trace
snapshot enters at S0 like a lookup and is dropped after S1.

RAM mapping
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Array
     - Size
     - Macros
   * - Filter rows
     - ``SF_SETS`` rows of 895 bits (959 with ``MHN_SMALL``)
     - Four single-port banks chosen by the low two set-index bits. Each
       bank is 4 by 4 ``fakeram7_256x256`` at full size (1,024 rows of 1,024
       bits), and 4 ``fakeram7_64x256`` side by side for ``MHN_SMALL``
       (64 rows).
   * - Data buffer
     - 64 lines of 512 bits, 1R1W
     - Eight ``fakeregfile_64x64`` side by side. Byte masks and bookkeeping
       are flops.
   * - Trace buffer
     - 2,048 rows of two records, single-port
     - ``fakeram7_2048x39`` side by side: 8 macros for 280-bit rows, 7 with
       ``MHN_TRACE_NO_STATE`` (272 bits), 6 with ``MHN_TRACE_NO_HASH``
       (216 or 208 bits).
   * - Operand store
     - ``TRACKERS`` by 128 bits, 1R1W
     - Two ``fakeregfile_128x64`` at full size. Three ``fakeregfile_32x46``
       for ``MHN_SMALL``, which keeps the reduced layout free of a large flop
       array.
   * - Tracker entries, CAM, slots, queues
     - small
     - Flops.

A filter row holds 16 ways of one entry and its 7-bit code, then the 15
pseudo-LRU bits. An entry is 48 bits at full size (30-bit tag, 2-bit state,
16-bit presence) and 52 bits for ``MHN_SMALL`` (34-bit tag).

The trace staging FIFO takes one record per tap per cycle and stores a
multicast Invalidate as one entry, which the writer expands to one record per
target. Its depth is set from the worst single-line burst, the 15-sharer
invalidation with its acknowledgments and the request, accept and memory
records around it.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Figure
   * - Accepted requests
     - One per cycle at ingress, one lookup per cycle in the pipeline.
   * - Tracker occupancy at 0.9 per cycle
     - A fill holds its tracker for about 12 cycles plus the memory latency,
       so 50-cycle memory needs about 60 of the 128 trackers.
   * - RAM accesses
     - One row read and one row write per lookup, spread over four banks.
   * - Port load, random filter-hit mix
     - About 0.35 per cycle on SNP, 0.45 on DAT out, 0.15 on DAT in, 0.3 on
       RSP out, and 1.35 on RSP in with CompAck, which is why RSP in carries
       two responses per beat.
   * - Timing
     - One 136-entry 42-bit CAM search, one 128-entry arbiter, or one 16-way
       SECDED decode per stage at 3.0 ns.
   * - ``MHN_SMALL`` size
     - The cell count is measured at the first synthesis. Past 40,000 cells
       the layout is run unit by unit from the same configuration.
