Morganite-HN design review
==========================

Every finding against the slice's design is kept below with the case that
fails, its severity, the fix in the interface specification (or the reason
for none), and the test or run that covers it. A serious finding can hang
the slice, lose or corrupt data, break an invariant or miss a performance
target. A minor one makes a case undefined or untraceable without such an
effect.

A row is identified by a prefix for its source and a number.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Prefix
     - Source
   * - DR
     - The design review of the architecture.
   * - SR
     - The second review of the plan.
   * - SP
     - Points found while the interface specification was written, where the
       architecture or an earlier decision was wrong or incomplete.
   * - MC
     - Counterexamples found by the protocol models.

The Covered by column names the test or run. Top-level tests are in
``dv/tests``. ``make test`` runs them on the default build, except the runs of
``CI_LONG`` in the ``Makefile``, and ``make regress`` runs them on both
builds. Unit testbenches are in ``dv/unit`` and run by ``make test``, and the
directed cases in ``dv/tests/cases`` are run by ``test_cases``. A covering
test that fails is said to be listed as a known issue, and its line in
``dv/known_issues.txt`` gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 7 31 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A cluster that held a snoop until its own grant arrived could
       deadlock. On S{A, B}, A's Upgrade waits behind B's, and B's Invalidate
       to A is held by A. The same hang follows from an over-approximated
       re-read, a back-invalidation, and an Atomic that invalidates its own
       requester.
     - Serious
     - A grant that gives a copy is answered with CompAck, and the line is
       held until it arrives. Clusters answer every snoop at once from their
       current state. RSP in carries two responses per beat for the added
       load.
     - ``make model`` (coherence), ``make -C model replay_dr1``,
       ``test_cases`` Dr1UpgradeRace, Dr1ReadexBehindSelfInvalidate and
       Dr1AtomicOnOwnM, ``test_exclusive`` UpgradeRaceNacked and
       UpgradeLosesToReadExclusive, and ``test_atomic`` AtomicOwnModified.
   * - DR-2
     - E{o} with o in M and its voluntary WriteBack unpulled. A ReadShared
       from r forwards to o and the entry becomes S{o, r}. A ReadExclusive
       then invalidates {o, r} with no buffer line reserved, o answers with a
       second WriteBack, and its data can arrive after the tracker has
       retired and been reused.
     - Serious
     - A WbPull names a reserved line or discard. A home txn_id is not
       reused until all its WbPull data has arrived. No snoop goes to a
       cluster whose WriteBack waits in the chain, which stands in for its
       answer.
     - ``make -C model replay_dr2``, and ``test_cases`` Dr2ForcedWbNowhere.
   * - DR-3
     - o's WriteBack is retried, an Invalidate to o goes out, and o's
       credited re-send arrives while the Invalidate is outstanding. It is
       forced and takes no tracker, so the tracker set aside by the credit
       is never returned.
     - Serious
     - A forced WriteBack gives its credit back.
     - ``test_writeback`` WritebackForcedCredited, which then takes every
       reserved tracker of the cluster again without a Retry, and
       ``test_cases`` Sr1RefusedWritebackInvalidate.
   * - DR-4
     - Request B hits tail A in the CAM at I1, A retires in the same cycle
       with no successor, and B is appended to a retired entry at I2, so the
       line hangs. Two WriteBacks one cycle apart can likewise both be
       classified against one Invalidate.
     - Serious
     - Retirement, acknowledgment clears and snoop-dispatch searches are
       forwarded into I2.
     - ``make model`` (pipeline), the four ``replay_dr4`` runs of ``make -C
       model replay`` (each with one I2 forward switched off), ``test_cases``
       Dr4TailRetireSweep, ``dv/unit/tracker`` tail_retires_around_i2, and
       ``test_corner``
       WritebackAgainstInvalidateSweep and WritebackAgainstForwardSweep (a
       snoop dispatch against a WriteBack being linked), AtomicAcrossTailRetire
       and WritebackAcrossTailRetire.
   * - DR-5
     - A crossing WriteBack is taken as the implicit acknowledgment and its
       WbPull reaches the cluster before the Invalidate. The cluster answers
       the Invalidate with InvAck, which is counted for the transaction that
       now owns that txn_id, so a grant can leave while a copy survives.
     - Serious
     - The WbPull names the Invalidate it answered, and the cluster drops
       that Invalidate when it arrives.
     - ``make -C model replay_dr5``, ``test_cases``
       Dr5WbpullOvertakesInvalidateTimed
       (the WriteBack is held until the Invalidate has left SNP), and
       ``test_corner`` CrossingWritebackWbPullFirst.
       ``test_cases`` Dr5WbpullOvertakesInvalidate expects a forced
       WriteBack, which the specification does not give for its timing.
       Its WriteBack reaches the home before the Atomic's Invalidate is
       dispatched, so by WriteBack classification it waits in the chain and
       stands in (WbPull with ``rsp_out_inv_valid`` low), and the reference
       model accepts that. The case stays listed as a known issue, and the
       timed variant covers the finding.
   * - DR-6
     - Reserved trackers gave every cluster a throughput floor and the
       weights acted only on credits, while the REQ port is the bottleneck,
       so weights 8, 4, 2 and 1 gave equal shares.
     - Serious
     - Weights are enforced at admission by per-requester virtual time.
       Reserved trackers guarantee availability, not rate.
     - ``test_second_review`` SharesUnderWeights over 20,000 cycles:
       passes on the default build, listed as a known issue on the reduced
       build.
   * - DR-7
     - Refusing every new request while anyone waited, with a small
       partition cap, made each acceptance cost two REQ slots and over two
       RSP out messages, capping throughput near 0.43 per cycle.
     - Serious
     - Only eligible waiters hold back first-time requests, and a refused
       requester sends nothing new until its credit.
     - ``test_perf_throughput`` ThroughputCappedPartition (clusters 8 to 15
       in a partition capped below the shared pool). Partition 0 keeps 58.5%
       of its rate alone on the default build in ``make test`` and 69.4% on
       the reduced build in ``make regress`` against 95% (recorded at commit
       11a1a3e), with no partition 0 request refused on the default build,
       so it is listed as a known issue.
   * - DR-8
     - Retry had the lowest priority on RSP out and one shared queue, and REQ
       went not-ready when it filled, so a victim's Retry could wait over 64
       cycles.
     - Serious
     - RSP out is round-robin among completions, Retries and CreditGrants,
       and a requester's Retry leaves before its CreditGrant.
     - ``test_perf_admission`` FloodBurst passes on the default build
       (worst 38 cycles over 375 refused victim requests in the ten seeds of
       ``make regress``, recorded at commit 11a1a3e). Flood refuses no
       victim on the default build, so its own check that the bound was
       exercised fails and is listed. Both are listed on the reduced build.
   * - DR-9
     - Only four records per cycle entered staging, while one line can fire
       five or more taps in a cycle and a 15-sharer invalidation keeps three
       records per cycle coming for 15 cycles.
     - Serious
     - Every matching tap is captured in its cycle, and the staging FIFO is
       sized for the worst single-line burst.
     - ``dv/unit/trace`` single_line_burst (no drops in the worst single-line
       burst), and ``test_trace_drops`` TraceZeroDropHotLine (no record
       dropped with a single-line filter on a hot line at full load over
       20,000 cycles, on both builds).
   * - DR-10
     - An Atomic's fill returns SLVERR and the ALU result is written back
       with full strobes, or a WriteBack's write fails and later reads get
       the old data with OKAY.
     - Serious
     - A flagged source writes nothing, and a poison table flags reads of
       lines whose write failed.
     - ``dv/unit/memory`` (SLVERR on R and on B, poison table set, cleared
       and full), ``test_atomic`` AtomicReadError, ``test_writeback``
       WritebackWriteError, and ``test_memory`` ReadErrorSlverr and
       ReadErrorDecerr (an Atomic whose read fails), WriteErrorSlverr and
       WriteErrorDecerr (an Atomic on a poisoned line), PoisonTableOverflow
       and PoisonedLinePartialWrite (a partial write leaves the line
       poisoned). ``test_review_directed`` Dr10PartialWriteReadError checks
       that a partial I/O write reads no memory, so a read error on its line
       cannot reach it.
   * - DR-11
     - ReadShared on E{r}, after a silent drop of E, had no row.
     - Minor
     - The row is in the decision table.
     - ``test_readshared`` ReadSharedOwnExclusive.
   * - DR-12
     - Two I/O writes to one line raised duplicate-request errors.
     - Minor
     - The I/O port is exempt from the one-request-per-line check.
     - ``test_review_directed`` Dr12IoSameLineWrites (two overlapping writes
       with one AWID to one line, then writes with two AWIDs and a read, with
       the RAS log clear), and ``test_ras`` RasDuplicateRequest (three I/O
       reads of one line).
   * - DR-13
     - Drops during a trace filter change could not be placed.
     - Minor
     - A marker record carries the drop count at each change.
     - ``dv/unit/trace`` overflow_and_markers, and ``test_trace_drops``
       TraceOverflowFilterChange (the drop count of each marker at the top
       level).
   * - DR-14
     - A class weight of 0 stopped all credits.
     - Minor
     - A weight of 0 is used as 1 and logged as a configuration error.
     - ``test_review_directed`` Dr14ZeroWeight (the weight written under
       traffic, and a refused cluster of that class still gets its
       credits), and ``test_ras`` RasConfigErrors.
   * - DR-15
     - A back-invalidation had no place in the traced order.
     - Minor
     - Its creation is traced as an accept record.
     - ``test_second_review`` BackInvalidationInAcceptOrder.
   * - DR-16
     - The reduced layout build kept large flop arrays.
     - Minor
     - The operand store maps onto ``fakeregfile_32x46``, and the cell count
       is measured by synthesis.
     - ``make synth-small`` (534,532 cells at commit e362dcc, not rerun
       on the current RTL), so ``make pnr`` lays out the reduced build unit
       by unit. The layout results are in the microarchitecture document
       (Layout).
   * - SR-1
     - A WriteBack refused with Retry is not at the home, so it cannot answer
       an Invalidate of its line. The cluster waits for the WbPull that never
       comes, and the invalidating transaction waits for an answer that never
       comes.
     - Serious
     - The cluster re-sends the WriteBack at once, uncredited, as the answer,
       and it is classified as forced. The Retry still gets one CreditGrant,
       spent on a re-send of a refused request that still exists, on the
       next request, or on the opcode CreditReturn, which frees the
       tracker and gets no answer. Every Retry is matched by one CreditGrant
       and one credited REQ message, so a cancellation cannot race a grant.
     - ``make model`` (capacity), ``make -C model replay_sr1``, and
       ``test_cases`` Sr1RefusedWritebackInvalidate.
   * - SR-2
     - Two I/O writes with the same AWID to different lines. The earlier
       one's line waits behind a transaction while the later one's line is
       free, so the later write becomes visible first and a reader can see it
       without the earlier one.
     - Serious
     - A write line is presented to admission only after every earlier
       write with the same AWID has collected all its acknowledgments and
       handed its data to the memory master. The tracker table reports that
       commit point to the I/O slave.
     - ``test_second_review`` SameIdWriteOrder, and ``dv/unit/io``
       random_bursts.
   * - SR-3
     - A ReadExclusive gets dirty data (from a pulled WriteBack or an owner)
       while memory is stale. If the cluster installs it as E and later drops
       it silently, the data is lost.
     - Serious
     - A line received for a ReadExclusive is always installed in M, so its
       eviction always writes back.
     - ``make -C model replay_sr3``, ``test_second_review``
       ReadExclusiveInstallsModified, and ``test_cases``
       Sr3ReadexclusiveDirtyEvict.
   * - SR-4
     - I/O reads take data buffer lines as their fills arrive, out of AXI
       order. When the lines run out, the read that R must return next can
       find no line, and the buffer fills with data that cannot leave.
     - Serious
     - The I/O slave reserves a buffer line for each ReadOnce in AXI order
       before presenting it, and the I/O port holds at most 16 of the 64
       lines.
     - ``test_second_review`` IoReadsAgainstDataBuffer, and ``dv/unit/io``
       reads_against_buffer.
   * - SR-5
     - A slot linked only behind the active transaction has no defined place
       when the line has waiters but no transaction that has looked it up,
       and a released waiter whose lookup is in the pipeline can look up a
       line that is being evicted. The trace cannot place the slot among the
       line's transactions.
     - Serious
     - A new slot goes directly behind the active transaction when that one
       has looked the line up, else at the head of the chain, and a lookup
       already in the pipeline is made again behind it. The slot's accept
       record carries the home txn_id of the transaction it follows, or 0xFF.
     - ``make model`` (both models), ``make -C model replay_sr5`` and
       ``replay_sr5_pipeline``, ``test_second_review``
       BackInvalidationInAcceptOrder, ``test_cases`` Sr5EvictWithWaiters,
       Sr5EvictWithWaitersServed, Sr5EvictLookupInPipeline and
       Sr5EvictLookupInPipelineSweep, and ``test_corner``
       EvictionStandsInWriteback.
   * - SR-6
     - The work-conserving credit arbiter grants a requester that is ahead
       whenever no eligible requester waits in that cycle, so a requester
       with a small weight keeps more than its share.
     - Serious
     - The credit of a requester that is ahead by more than the burst
       allowance is withheld until it is back within it. It is granted
       earlier only in a cycle after REQ was idle, so the arbiter stays
       work-conserving.
     - ``test_second_review`` SharesUnderWeights, and ``dv/unit/ingress``
       shares_follow_weights.
   * - SP-1
     - A cluster sends requests A and B in consecutive cycles. A is refused,
       and B reaches the home before the cluster has seen the Retry. With one
       pending retry per requester, B's refusal cannot be counted. If B got a
       second Retry with no CreditGrant of its own, the cluster could receive
       Retry, CreditGrant, Retry and then wait forever.
     - Serious
     - The home counts unanswered Retries per requester and gives one
       CreditGrant per Retry. While a requester has unanswered Retries or an
       unspent credit, its uncredited requests are refused. The cluster's
       hold-off lasts until it has received one CreditGrant per Retry.
     - ``test_corner`` RequestsCrossingRetry, and ``make model``
       (capacity).
   * - SP-2
     - A cluster's WriteBack is refused, and the Invalidate of its line
       reaches the cluster before the Retry does. The cluster takes its
       WriteBack to be at the home and sends nothing. When the Retry arrives
       no answer to the Invalidate exists, so the line hangs.
     - Serious
     - The cluster re-sends the refused WriteBack uncredited as soon as it
       both holds a refused WriteBack and has an Invalidate of the line to
       answer, whichever arrived first.
     - ``test_writeback`` WritebackRefusedBeforeInvalidate, in which the
       interconnect model delays RSP out behind SNP, and ``make model``
       (capacity).
   * - SP-3
     - A cluster gets a CreditGrant when it has nothing to send. Kept
       unspent, the credit holds a tracker aside for as long as the cluster
       stays idle.
     - Minor
     - The cluster sends CreditReturn as its next REQ message.
     - ``test_writeback`` WritebackRefusedBeforeInvalidate, whose CreditGrant
       finds nothing left to re-send.
   * - SP-4
     - A cluster sends CompAck and then a new request for the same line. The
       request, on REQ, overtakes the CompAck, on RSP in, and finds the
       previous tracker still on the line. A check against every tracker
       would log a legal request as a duplicate.
     - Minor
     - The duplicate check compares only with trackers of the same cluster
       whose response has not been sent.
     - ``test_exclusive`` UpgradeOvertakesCompAck.
   * - SP-5
     - In a cycle after REQ was idle, the credit arbiter grants a waiter that
       is ahead while I2 admits a first-time request. Both see the last
       shared tracker free, and shared use then exceeds the pool or the cap,
       eating into another requester's reserved trackers.
     - Serious
     - In such a cycle only one of the two takes the tracker. The grant
       takes it and a cluster's request is refused (SP-15), and an I/O line
       request takes it and the grant waits.
     - Assertions ``a_shared_within_pool`` and ``a_shared_within_cap`` in
       the ingress checker, the ingress unit test ``sp5_grant_and_admit``,
       and the ``pool`` proof of ``make formal``.
   * - SP-6
     - A WriteBack waiting in the chain stands in for the answer to a
       FwdShared. Had r then been given DataE with memory stale, a silent
       drop of r's copy would lose the data.
     - Serious
     - In place of a FwdShared to r the stand-in counts as FwdAck dirty. The
       home sends DataS and writes memory. In place of a FwdExclusive it
       sends DataE (installed in M), and in place of a FwdShared to the
       home it sends the data to the I/O port and to memory.
     - ``test_writeback`` StandInForFwdShared, StandInForFwdExclusive and
       StandInForIoReadOnce (the I/O port's ReadOnce).
   * - SP-7
     - The I/O port shares ingress with REQ. If REQ is ready in every
       cycle, I/O line requests starve under full cluster load.
     - Serious
     - When an I/O request waited in a cycle in which REQ moved a message,
       req_ready falls for one cycle and the I/O request enters. REQ is never
       held two cycles in a row for it.
     - ``test_review_directed`` Sp7IoUnderFullLoad. The specification bounds
       only the wait at ingress, so each I/O burst must complete within the
       test's watchdog limit of 4,000 cycles while all 16 clusters keep
       their load. ``test_cycles`` ReqHoldForIo checks that REQ is held one
       cycle at a time and never two cycles in a row.
   * - SP-8
     - A memory write error on a line of an I/O write burst was not
       reported to the I/O master.
     - Minor
     - B is returned once every line of the burst has its memory B, with
       SLVERR when any failed.
     - ``test_memory`` PoisonedLinePartialWrite, and ``dv/unit/io``
       random_bursts and errors (memory B before and after the commit,
       SLVERR on B).
   * - SP-9
     - A multicast Invalidate recorded as one message has no single
       destination, so a missing Invalidate to one cluster cannot be told
       from one sent to another (Trace-First Coherence Debug, field table).
     - Minor
     - The snoop record carries the 16-bit target vector, one record per
       message.
     - ``test_trace_drops`` PerfTraceHotLine, which checks the target vector
       of every Invalidate record of a hot traced line against the reference
       model and rebuilds the line with the trace checker.
   * - SP-10
     - Up to 136 trackers and slots can hold one line, more than the
       snapshot registers can describe.
     - Minor
     - The snapshot shows every holder in a match vector and describes each
       of them in SNAP_ENTRY.
     - ``test_trace_controls`` Sp10SnapshotManyWaiters (trackers of 15
       clusters and the I/O port on one line, SNAP_MATCH and every
       SNAP_ENTRY against the reference model), and ``test_cycles``
       SnapshotLongChain (the longest chain, counts only).
   * - SP-11
     - The cluster matches a late Invalidate against a WbPull, and a
       CreditGrant against its Retry, by order. A channel that reordered the
       messages between one cluster and the slice would break both.
     - Minor
     - The interface requires in-order delivery per channel between one
       cluster and the slice. Different channels stay unordered.
     - The interconnect model fails a pipe that delivers a message ahead of
       an earlier one, checked by ``test_testbench``
       interconnect_keeps_pipe_order.
   * - MC-1
     - A slot made for line Y in the cycle in which the head of Y's chain
       retires is linked behind an entry freed in that cycle, so the slot is
       orphaned and Y hangs.
     - Serious
     - No retirement in a cycle that creates a slot.
     - ``make -C model replay_slot_retirement``, and ``test_cases``
       Mc1SlotBehindRetiringHead.
   * - MC-2
     - A request's I1 search misses a slot inserted behind the active
       transaction in the same cycle, so at I2 it links behind that
       transaction and cuts the slot out of the chain.
     - Serious
     - Slot insertion is among the events forwarded into I2.
     - ``make -C model replay_slot_forward``, and ``test_cases``
       Mc2SlotInsertedBeforeLink.
   * - MC-3
     - On back-to-back lookups of one set, the second skips its bank read
       while the first is still in S2, so S1 has no row but the one S2
       writes in that cycle, and a stale row can allocate over a recorded
       copy.
     - Serious
     - The later-stage bypass includes the row S2 writes in the same cycle.
     - ``make -C model replay_decision_bypass``, ``test_cases``
       Mc3BackToBackSameSet, and ``dv/unit/filter`` same_set_back_to_back.
   * - MC-4
     - S0 skips a read because the write queue holds the set, and that
       entry drains into the idle bank in the same cycle, leaving S1 with no
       source for the row.
     - Serious
     - The drained row stays an S1 source for one cycle.
     - ``make -C model replay_drain_capture``, and ``test_cases``
       Mc4DrainDuringSkippedRead.
   * - SP-12
     - If vt_sys moves to the start time of every acceptance, a requester
       never leads vt_sys by more than its own step (4,096 at most), which
       is below the default allowance of 8,192. No request is then refused
       for running ahead, and weights 8, 4, 2 and 1 give equal shares.
     - Serious
     - vt_sys follows the smallest vt among the requesters active in the
       last 64 cycles or waiting for a credit, and an acceptance does not
       move it.
     - ``test_second_review`` SharesUnderWeights (passes on the default
       build, listed as a known issue on the reduced build).
   * - SP-13
     - With the SP-12 fix alone, a cluster refused once for running ahead
       keeps being refused. The requests it sent before its Retry arrived
       are refused for the unanswered Retry, and each of their Retries holds
       it again after its CreditGrant. ReadShared traffic from 16 clusters
       gave 0.503 accepted requests per cycle, and 9,327 of 9,573 refusals
       were of requests that had crossed a Retry (recorded at commit
       18452df).
     - Serious
     - Cluster obligation 10 and rule 1 of Admission of a request refuse
       only the requests sent before the cluster received its Retry, so one
       refusal costs at most the requests already in flight. The activity
       window is 32 cycles, a requester held only by its partition's cap
       does not hold vt_sys back, and BURST_ALLOWANCE resets to 65535.
     - ``test_perf_throughput`` Throughput (full request mix, 0.978 accepted
       requests per cycle on the default build in ``make test``, recorded at
       commit 81e35c6), ``test_admission`` RetryAndCredit, ``test_cycles``
       ActivityWindow (the 32-cycle window), ``ingress/test_ingress``
       capped_requester_holds_back_no_one, and
       ``test_registers`` RegistersAtReset (BURST_ALLOWANCE reset value).
   * - SP-14
     - Under full cluster load an I/O port that sent more than an equal
       share ran ahead of vt_sys. Its line requests were refused as ahead,
       its credit waited until the clusters caught up, and the I/O slave
       held every later line behind the refused one, so a burst of two
       lines took up to 2,003 cycles on the default build and 2,665 on the
       reduced build (recorded at commit 1ee1ba0).
     - Serious
     - The I/O port takes no part in virtual time, it is granted ahead of
       the clusters, and it takes a shared tracker even when the grant of
       the cycle needs the last one. Its demand stays bounded by its 16
       data buffer lines. An I/O line request is accepted within 14 cycles
       of entering ingress while a tracker is available to the I/O port.
     - ``test_review_directed`` Sp7IoAcceptLatency (every I/O line request
       accepted within 14 cycles under full cluster load), and
       ``test_review_directed`` Sp7IoUnderFullLoad (longest burst 131 cycles
       on the default build in ``make test``, recorded at commit 940c50e, and
       117 on the reduced build in ``make regress``, recorded at commit
       ca44431).
   * - SP-15
     - Rule 4 of admission refused a cluster's request whenever any
       requester was eligible for a credit, although the grant takes at
       most one shared tracker per cycle, so shared trackers stayed idle
       while requests were refused and each refusal held its cluster until
       a CreditGrant.
     - Serious
     - A cluster's request leaves a shared tracker only to the grant of the
       same cycle, and only when that grant takes the last one of the pool
       or of the request's partition.
     - The ingress checker's a_no_idle_shared_refusal, which fires in
       ``test_second_review`` SharesUnderWeights and ``test_perf_throughput``
       Throughput when rule 4 refuses for any eligible requester, and
       ``ingress/test_ingress`` grant_yields_to_admission.
   * - SP-16
     - A cluster of partition 0 is refused and granted a shared credit,
       which is counted in partition 0. REQUESTER_CFG then moves the cluster
       to partition 1 before its credited re-send. The credit's count moved
       to partition 1 at the re-send, which is accepted without a check, so
       partition 1 could hold more shared trackers than its cap, and
       partition 1's requesters were refused for trackers that partition 0
       had set aside.
     - Serious
     - A shared credit and the tracker that spends it stay counted in the
       partition of the grant until the tracker is freed. Ingress records
       that partition per tracker and frees the tracker there. A requester
       that holds a shared credit counted in another partition is granted
       only a reserved tracker. REQUESTER_CFG and SHARED_CAP reach
       admission through one flop stage, and the free flags follow the
       registered caps.
     - ``ingress/test_ingress`` partition_and_cap_writes, the ingress
       checker's a_shared_within_cap, a_shared_above_cap_shrinks and
       a_partition_count_exact, and the ``pool`` proof of ``make formal``
       (k-induction), and ``test_partitions``
       PartitionWriteBeforeCreditGrant, PartitionWriteAfterCreditGrant and
       CapWriteBelowUse.
   * - SP-17
     - BURST_ALLOWANCE is written from 65535 to 0 while cluster 0 leads
       vt_sys by several steps and sends in every cycle. A register map
       that lets the write decide admission from the second cycle after its
       access phase requires cluster 0's request decided in that cycle to
       be refused as ahead, and a microarchitecture that states one cycle
       after the register changes agrees with it. Ingress accepts that
       request and refuses from the third cycle on, because the allowance
       passes the threshold register of virtual time and then the
       registered ahead flags.
     - Minor
     - The register map gives the third cycle after the access phase for
       BURST_ALLOWANCE, and the microarchitecture says the same. Taking the
       allowance into the ahead flags without the threshold register would
       lengthen the path that the flop stage cuts.
     - ``ingress/test_ingress`` allowance_write_takes_effect.
   * - SP-18
     - Cluster 2 of partition 0 is refused three times while one of its
       reserved trackers is free (for running ahead, then while waiting).
       Its first grant is a reserved credit and its second a shared credit
       counted in partition 0. REQUESTER_CFG then moves it to partition 1,
       and it re-sends one credited request. The interface does not say
       which credit the request spends. Ingress spends the shared one, so
       the third grant can follow at once as a shared credit of partition
       1. Spent in grant order, the reserved credit goes first, the shared
       credit still counts in partition 0, and the third grant must wait
       for the next re-send. The CreditGrant can therefore come at
       different cycles under two readings of the interface.
     - Minor
     - Tracker accounting states that a credited request or a CreditReturn
       spends a shared credit of its requester before a reserved one.
     - ``ingress/test_ingress`` partition_and_cap_writes, whose model spends
       shared credits first.
   * - SP-19
     - A pulled WriteBack waits at the head of line Y's chain and asks to
       retire when a back-invalidation slot for Y is created. The slot is
       linked in the next cycle, ahead of the WriteBack because it has not
       looked Y up. The retirement arbiter picks the WriteBack in that
       linking cycle, and it is removed from behind the slot one cycle
       later. Its successor is released as a second head of Y, or the slot
       keeps a link to the freed tracker.
     - Serious
     - The retirement arbiter picks no tracker in the linking cycle either,
       so the WriteBack is no longer at the head when picks resume and
       retires only after the slot completes.
     - ``make formal`` trk_chain_prove (removal_from_head, one head per
       line) and trk_chain_walk (each entry reached once), ``test_cases``
       PulledWritebackEvictedAtHead on both builds.
