import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import I, S, Op, RandomWorkload, SetGate

SEEDS = [3301]

IRQ_STATUS = 0x0008
REQUESTER_CFG = 0x0100
SHARED_CAP = 0x0220
WAY_MASK = 0x0200
CFG_STATUS = 0x0440
CFG_INFO = 0x0444
CONFIG_IRQ = 1 << 6
SLOT_BASE = 0x80
SLOTS = 8


class PartitionTest(BenchTest):
    def prepare(self):
        self.snoops = []
        self.responses = []
        self.bench.message_hooks.append(self.observe)
        self.bench.check_every_cycle()

    def observe(self, cycle, pending):
        for msg, _ in pending.get("snp", ()):
            self.snoops.append((cycle, msg))
        for msg in pending.get("rsp_in", ()):
            self.responses.append((cycle, msg))

    def slot_victims(self, since=0):
        return [msg.addr >> 6 for cycle, msg in self.snoops if cycle >= since and msg.txn_id >= SLOT_BASE]

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    async def assign(self, clusters, partition):
        for cluster in clusters:
            await self.bench.write_register(REQUESTER_CFG + 4 * cluster, partition)


@pyuvm.test()
class PartitionWaysIsolated(PartitionTest):
    """Partitions 0 and 1 split the ways of one set. Misses of either
    partition evict only its own lines, and a lookup from partition 0 still
    hits a line held in partition 1's ways."""

    def prepare(self):
        super().prepare()
        lines = self.same_set(25, set_index=9)
        self.own, self.other, self.late = lines[:8], lines[8:24], lines[24]
        self.bench.init_lines(lines)

    async def body(self):
        bench = self.bench
        await self.assign(range(8, 16), 1)
        await bench.write_register(WAY_MASK, 0x00FF)
        await bench.write_register(WAY_MASK + 4, 0xFF00)

        for line in self.own:
            await bench.load(9, line)
            await bench.load(10, line)
        start = self.cycle
        for line in self.other[:8]:
            await bench.load(1, line)
        await bench.quiesce()
        assert not self.slot_victims(), f"evictions before any way was full: {self.slot_victims()}"

        # a hit in the other partition's ways allocates nothing
        mark = self.cycle
        await bench.load(2, self.own[0])
        await bench.quiesce()
        assert not self.slot_victims(mark), "a lookup that hits in partition 1's ways evicted a line"

        for line in self.other[8:]:
            await bench.load(1, line)
        await bench.quiesce()
        victims = self.slot_victims(mark)
        assert len(victims) == 8, f"16 misses into 8 ways gave {len(victims)} evictions"
        assert set(victims) <= set(self.other), \
            f"partition 0 evicted lines outside its own: {[hex(v) for v in set(victims) - set(self.other)]}"
        hit = [(cycle, msg) for cycle, msg in self.snoops if cycle >= start and msg.targets & 0xFF00]
        assert not hit, f"a partition 1 cluster was snooped: {hit[0]}"
        for line in self.own:
            assert bench.cluster(9).state(line) == S and bench.cluster(10).state(line) == S

        mark = self.cycle
        await bench.load(11, self.late)
        await bench.quiesce()
        victims = self.slot_victims(mark)
        assert len(victims) == 1 and victims[0] in self.own, \
            f"partition 1's miss evicted {[hex(v) for v in victims]}, not one of its own lines"
        await self.finish()


class AllocationGate:
    """One op per filter set at a time, and while closed, no op that can
    send ReadShared or ReadExclusive (a Nacked Upgrade comes back as one)."""

    def __init__(self, sets):
        self.sets = SetGate(sets)
        self.closed = False
        self.allocating = 0

    def take(self, op, cluster):
        state = cluster.state(op.line)
        may_allocate = op.kind in ("load", "store") and (state == I or (op.kind == "store" and state == S))
        if may_allocate and self.closed:
            return False
        if not self.sets.take(op):
            return False
        if may_allocate:
            self.allocating += 1
            release = op.done

            def done(finished, release=release):
                self.allocating -= 1
                release(finished)

            op.done = done
        return True


@pyuvm.test()
class WayMaskChangeUnderTraffic(PartitionTest):
    """Random traffic on four sets of ten lines while partition 0's mask
    moves from ways 0-3 to ways 4-7. Lines already placed stay where they
    are and are never chosen as victims, and later misses evict only lines
    placed under the new mask."""

    def configure(self):
        return busy_config()

    def prepare(self):
        super().prepare()
        self.working_set = [line for index in range(4)
                            for line in self.same_set(10, set_index=21 + 40 * index, first_tag=3 + 11 * index)]
        self.bench.init_lines(self.working_set)
        self.pinned = None
        self.bench.listeners.append(self.allocation_seen)
        self.bench.message_hooks.append(self.victim_check)

    def allocation_seen(self, kind, cycle, txn):
        if kind == "active" and self.pinned is not None and txn.decision is not None and txn.decision.allocate:
            self.pinned.discard(txn.line)

    def victim_check(self, cycle, pending):
        if self.pinned is None:
            return
        for msg, _ in pending.get("snp", ()):
            if msg.txn_id >= SLOT_BASE and msg.addr >> 6 in self.pinned:
                raise AssertionError(f"@{cycle}: line {msg.addr >> 6:#x}, placed before the mask change, "
                                     f"was evicted by slot {msg.txn_id:#04x}")

    async def body(self):
        bench = self.bench
        await bench.write_register(WAY_MASK, 0x000F)
        gate = AllocationGate(self.env.build_config.sf_sets)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, depth=2, rate=0.3,
                                              stop=lambda: not running[0], gate=gate)
        await ClockCycles(self.env.dut.clk, 1200)
        before = len(self.slot_victims())

        # no miss spans the change, because the victim of a lookup that meets it is not known
        gate.closed = True
        await self.until(lambda: gate.allocating == 0, what="in-flight misses done")
        placed = {line: bench.model.filter.way_of(line) for line in self.working_set}
        self.pinned = {line for line, way in placed.items() if way is not None}
        assert all(placed[line] < 4 for line in self.pinned), placed
        await bench.write_register(WAY_MASK, 0x00F0)
        await ClockCycles(self.env.dut.clk, 50)
        gate.closed = False
        mark = self.cycle

        await ClockCycles(self.env.dut.clk, 1500)
        running[0] = False
        await self.finish()
        after = len(self.slot_victims(mark))
        self.logger.info("%d evictions before the change, %d after; %d lines still pinned", before, after,
                         len(self.pinned))
        assert before and after, f"{before} evictions before the change and {after} after"
        for line in self.working_set:
            way = bench.model.filter.way_of(line)
            if way is not None and line not in self.pinned:
                assert 4 <= way < 8, f"line {line:#x} placed after the change in way {way}"


@pyuvm.test()
class EmptyWayMask(PartitionTest):
    """A write that leaves a way mask at 0 is logged as a configuration
    error, and the partition then allocates in all 16 ways."""

    def prepare(self):
        super().prepare()
        self.set_lines = self.same_set(17, set_index=30)
        self.bench.init_lines(self.set_lines)

    async def body(self):
        bench, apb = self.bench, self.env.apb
        await self.assign([5], 3)
        assert not await apb.read(CFG_STATUS) & 1

        await bench.write_register(WAY_MASK + 4 * 3, 0)
        status = await apb.read(CFG_STATUS)
        info = await apb.read(CFG_INFO)
        assert status & 1 and status >> 16 == 1, f"CFG_STATUS {status:#x} after an empty mask"
        assert info & 3 == 0 and info >> 4 & 7 == 3, f"CFG_INFO {info:#x}: expected kind 0, index 3"
        assert await apb.read(IRQ_STATUS) & CONFIG_IRQ
        assert await apb.read(WAY_MASK + 4 * 3) == 0

        # a mask that is not empty logs nothing
        await bench.write_register(WAY_MASK + 4 * 2, 0x0100)
        assert (await apb.read(CFG_STATUS)) >> 16 == 1

        for line in self.set_lines[:16]:
            await bench.load(5, line)
        await bench.quiesce()
        assert not self.slot_victims(), "an empty mask did not give the partition all 16 ways"
        await bench.load(5, self.set_lines[16])
        await bench.quiesce()
        assert len(self.slot_victims()) == 1, f"the 17th line gave {len(self.slot_victims())} evictions"

        # a second error keeps the first one's details
        await bench.write_register(WAY_MASK + 4 * 6, 0)
        status = await apb.read(CFG_STATUS)
        info = await apb.read(CFG_INFO)
        assert status & 3 == 3 and status >> 16 == 2, f"CFG_STATUS {status:#x} after a second empty mask"
        assert info >> 4 & 7 == 3, f"CFG_INFO {info:#x} lost the first error"
        await apb.write(CFG_STATUS, 3)
        await apb.write(IRQ_STATUS, CONFIG_IRQ)
        status = await apb.read(CFG_STATUS)
        assert status == 0, f"CFG_STATUS {status:#x} after clearing VALID"
        assert not await apb.read(IRQ_STATUS) & CONFIG_IRQ
        await self.finish()


@pyuvm.test()
class EightBackInvalidations(PartitionTest):
    """Nine misses, each evicting a line held by cluster 1, whose snoops are
    held in the interconnect. Eight slots fill, the ninth miss waits without
    a grant, and it completes once the Invalidates are answered."""

    def prepare(self):
        super().prepare()
        self.victims = [self.same_set(2, set_index=40 + 3 * k, first_tag=5)[0] for k in range(SLOTS + 1)]
        self.misses = [self.same_set(2, set_index=40 + 3 * k, first_tag=5)[1] for k in range(SLOTS + 1)]
        self.bench.init_lines(self.victims + self.misses)

    async def body(self):
        bench, env = self.bench, self.env
        await bench.write_register(WAY_MASK, 0x0001)
        for line in self.victims:
            await bench.store(1, line, 0xC0DE_0000 + (line & 0xFFFF))
        await bench.quiesce()

        env.interconnect.hold("snp", 1)
        mark = self.cycle
        done = [bench.start(2, Op("load", line)) for line in self.misses]
        await self.until(lambda: sum(event.is_set() for event in done) == SLOTS, what="eight misses granted")
        await ClockCycles(env.dut.clk, 200)
        outstanding = {msg.txn_id for cycle, msg in self.snoops if cycle >= mark and msg.txn_id >= SLOT_BASE}
        answered = {msg.txn_id for cycle, msg in self.responses if msg.txn_id >= SLOT_BASE}
        assert outstanding == set(range(SLOT_BASE, SLOT_BASE + SLOTS)) and not answered, \
            f"slot Invalidates sent {sorted(outstanding)}, answered {sorted(answered)}"
        assert sum(event.is_set() for event in done) == SLOTS, "the ninth miss was granted with no slot free"

        env.interconnect.release("snp", 1)
        for event in done:
            await event.wait()
        await bench.quiesce()
        assert sorted(self.slot_victims(mark)) == sorted(self.victims)
        for line in self.victims:
            assert bench.cluster(1).state(line) == I
            data = await bench.load(3, line)
            assert data & 0xFFFF_FFFF == 0xC0DE_0000 + (line & 0xFFFF), f"line {line:#x} lost its dirty data"
        await self.finish()


@pyuvm.test()
class WayMaskWriteMeetsLookups(PartitionTest):
    """Two clusters hold the lines of partition 0's two ways in one set, and
    two ReadShared misses of that set follow each other through the filter
    pipeline while WAY_MASK[0] moves to two empty ways. The write is swept
    over the cycles around the lookups, so each miss either evicts a held line
    under the old mask or allocates a free way under the new one, and the
    reference model must follow whichever the slice did. A third ReadShared of
    every held line then checks that the filter and the model agree on which
    lines are still recorded."""

    offsets = range(0, 18)

    def prepare(self):
        super().prepare()
        self.passes = [self.same_set(4, set_index=60 + 2 * k, first_tag=9) for k in range(len(self.offsets))]
        self.bench.init_lines([line for lines in self.passes for line in lines])

    async def body(self):
        bench = self.bench
        clock = self.env.dut.clk

        async def write_mask(delay, value):
            await ClockCycles(clock, delay)
            await bench.write_register(WAY_MASK, value)

        evicted = 0
        for offset, (first, second, first_miss, second_miss) in zip(self.offsets, self.passes):
            await bench.write_register(WAY_MASK, 0x0003)
            await bench.load(1, first)
            await bench.load(2, second)
            mark = self.cycle

            writer = cocotb.start_soon(write_mask(offset, 0x000C))
            misses = [bench.start(3, Op("load", first_miss)), bench.start(4, Op("load", second_miss))]
            for done in misses:
                await done.wait()
            await writer
            await bench.quiesce()
            evicted += len(self.slot_victims(mark))

            # every line is read once more, which forwards to a recorded holder
            await bench.load(5, first)
            await bench.load(5, second)
            await bench.quiesce()

        self.logger.info("%d evictions over %d passes", evicted, len(self.offsets))
        assert evicted, "no pass evicted a line, so the old mask never met a lookup"
        assert evicted < 2 * len(self.offsets), "every miss evicted a line, so the new mask never met a lookup"
        await self.finish()


class SharedCapTest(PartitionTest):
    """Directed cap and partition writes on clusters 1 to 3, whose requests
    are held open by forwards to holder clusters with held snoops, while
    clusters 12 to 15 of partition 0 run random traffic. The reference model
    checks every acceptance and every grant against the caps and partitions
    in effect, and the test checks the refusals and grants that the
    specification fixes."""

    settle = 150

    def prepare(self):
        super().prepare()
        build = self.env.build_config
        self.reserved = build.reserved_per_requester
        self.shared = build.trackers - 17 * self.reserved
        self.rsp_out = []
        self.bench.message_hooks.append(self.observe_rsp_out)
        self.next_line = 0x52000
        self.background = self.lines(64, base=0x53000, stride=3)
        self.bench.init_lines(self.background)
        self.holders = {}

    def observe_rsp_out(self, cycle, pending):
        for msg in pending.get("rsp_out", ()):
            self.rsp_out.append((cycle, msg))

    def fresh(self):
        line = self.next_line
        self.next_line += 3
        self.bench.init_lines([line])
        return line

    def retries(self, cluster, since=0):
        return [cycle for cycle, msg in self.rsp_out if cycle >= since and msg.opcode == 0 and msg.dst == cluster]

    def grants(self, cluster, since=0):
        return [cycle for cycle, msg in self.rsp_out if cycle >= since and msg.opcode == 1 and msg.dst == cluster]

    def forwards(self, cluster, line, since=0):
        return [cycle for cycle, msg in self.snoops
                if cycle >= since and msg.opcode == 1 and msg.fwd_cluster == cluster and msg.addr >> 6 == line]

    async def start_background(self):
        await self.bench.write_register(SHARED_CAP, self.shared - 8)
        self.running = [True]
        for cluster in range(12, 16):
            self.bench.cluster(cluster).workload = RandomWorkload(
                self.bench.cluster(cluster).rng, self.background, depth=2, rate=0.3, stop=lambda: not self.running[0])

    async def holder_line(self, holder):
        """A line that the holder takes in E; its later snoops wait in the interconnect."""
        line = self.fresh()
        await self.bench.load(holder, line)
        self.holders.setdefault(holder, []).append(line)
        return line

    async def answered_read(self, cluster, holder):
        """A ReadShared of a holder's line, once it is forwarded or refused."""
        line = await self.holder_line(holder)
        self.env.interconnect.hold("snp", holder)
        mark = self.cycle
        done = self.bench.start(cluster, Op("load", line))
        await self.until(lambda: self.forwards(cluster, line, mark) or self.retries(cluster, mark),
                         what=f"cluster {cluster}'s ReadShared of {line:#x} answered")
        return line, mark, done

    async def park(self, cluster, holder):
        """A ReadShared of a holder's line, accepted and left open on its held forward."""
        line, mark, done = await self.answered_read(cluster, holder)
        assert not self.retries(cluster, mark), f"cluster {cluster}'s ReadShared of {line:#x} was refused"
        return done

    async def refused(self, cluster, holder):
        """A ReadShared that must be refused; returns its line and completion."""
        line, mark, done = await self.answered_read(cluster, holder)
        if not self.retries(cluster, mark):
            # the reference model judges the acceptance first, once the requests before it are decided
            await ClockCycles(self.env.dut.clk, self.settle)
        assert self.retries(cluster, mark), \
            f"cluster {cluster}'s ReadShared of {line:#x} was accepted although its partition was at its cap"
        return line, done

    async def accepted_at_once(self, cluster):
        """A ReadShared of a line that no one holds, which must be accepted at its first attempt."""
        line = self.fresh()
        mark = self.cycle
        await self.bench.load(cluster, line)
        assert not self.retries(cluster, mark), \
            f"cluster {cluster}'s ReadShared of {line:#x} was refused while its partition had a shared tracker free"

    async def release(self, holder, parked):
        self.env.interconnect.release("snp", holder)
        for done in parked:
            await done.wait()
        await ClockCycles(self.env.dut.clk, self.settle)

    def compack_cycle(self, cluster):
        return max(cycle for cycle, msg in self.responses if msg.src == cluster and msg.opcode == 4)

    async def refuse_cluster_one(self):
        """Clusters 1 and 2 in partition 1 and cluster 3 in partition 2, each
        partition capped at one shared tracker. Every reserved tracker and
        partition 1's shared one are parked, and cluster 1 is refused."""
        bench = self.bench
        await self.start_background()
        await self.assign([1, 2], 1)
        await self.assign([3], 2)
        await bench.write_register(SHARED_CAP + 4, 1)
        await bench.write_register(SHARED_CAP + 8, 1)

        reserved = [await self.park(cluster, 4) for cluster in (1, 2, 3) for _ in range(self.reserved)]
        partition_one = [await self.park(2, 5)]
        line, credited = await self.refused(1, 6)
        return reserved, partition_one, line, credited

    async def grant_after_credited(self, cluster, mark, credited):
        await self.release(6, [credited])
        grant = self.grants(cluster, mark)
        assert grant and grant[0] > self.compack_cycle(1), \
            f"cluster {cluster}'s CreditGrant {grant} came before cluster 1's credited request completed"

    async def wind_up(self):
        for holder in self.holders:
            self.env.interconnect.release("snp", holder)
        self.running[0] = False
        await self.finish()


@pyuvm.test()
class PartitionWriteBeforeCreditGrant(SharedCapTest):
    """Cluster 1 is refused because partition 1 is at its cap of one, and is
    moved to partition 2 before its credit. The grant is made in partition 2,
    so cluster 3 of partition 2 is refused while cluster 1's credited request
    is open, and partition 1 gets its tracker back for cluster 2."""

    async def body(self):
        bench = self.bench
        reserved, partition_one, line, credited = await self.refuse_cluster_one()
        await ClockCycles(self.env.dut.clk, self.settle)
        assert not self.grants(1), "cluster 1 was granted a credit while partition 1 was at its cap"

        moved = self.cycle
        await bench.write_register(REQUESTER_CFG + 4, 2)
        await self.until(lambda: self.forwards(1, line, moved), what="cluster 1's credited ReadShared accepted")
        assert self.grants(1, moved), "cluster 1's credited request was accepted without a CreditGrant"

        # the credit was set aside in partition 2
        _, waiting = await self.refused(3, 7)
        mark = self.cycle
        await self.release(5, partition_one)
        await self.accepted_at_once(2)
        assert not self.grants(3, mark), "cluster 3 was granted while cluster 1's credit held partition 2's cap"

        await self.grant_after_credited(3, mark, credited)
        await self.release(7, [waiting])
        await self.release(4, reserved)
        await self.wind_up()


@pyuvm.test()
class PartitionWriteAfterCreditGrant(SharedCapTest):
    """Cluster 1 is moved from partition 1 to partition 2 after its
    CreditGrant and before its credited request, which its held REQ channel
    keeps back. The credited request is accepted, and its tracker counts in
    partition 1, where the credit was set aside: cluster 2 of partition 1 is
    refused until it completes, and cluster 3 of partition 2 is accepted."""

    async def body(self):
        bench = self.bench
        reserved, partition_one, line, credited = await self.refuse_cluster_one()

        self.env.interconnect.hold("req", 1)
        mark = self.cycle
        self.env.interconnect.release("snp", 5)
        await self.until(lambda: self.grants(1, mark), what="cluster 1's CreditGrant")
        await bench.write_register(REQUESTER_CFG + 4, 2)
        moved = self.cycle
        self.env.interconnect.release("req", 1)
        await self.until(lambda: self.forwards(1, line, moved), what="cluster 1's credited ReadShared accepted")
        for done in partition_one:
            await done.wait()
        await ClockCycles(self.env.dut.clk, self.settle)

        _, waiting = await self.refused(2, 7)
        await self.accepted_at_once(3)
        mark = self.cycle
        await ClockCycles(self.env.dut.clk, self.settle)
        assert not self.grants(2, mark), "cluster 2 was granted while cluster 1's credited tracker held partition 1"

        await self.grant_after_credited(2, mark, credited)
        await self.release(7, [waiting])
        await self.release(4, reserved)
        await self.wind_up()


@pyuvm.test()
class CapWriteBelowUse(SharedCapTest):
    """Partition 1 holds three shared trackers at its cap of three when the
    cap is written to one. The trackers are not taken back, and cluster 2 of
    partition 1 is refused and granted only once all three are free."""

    async def body(self):
        bench = self.bench
        await self.start_background()
        await self.assign([1, 2], 1)
        await bench.write_register(SHARED_CAP + 4, 3)

        reserved = [await self.park(cluster, 4) for cluster in (1, 2) for _ in range(self.reserved)]
        shared = [(await self.park(1, 5), 5), (await self.park(1, 6), 6), (await self.park(2, 7), 7)]
        await bench.write_register(SHARED_CAP + 4, 1)
        _, waiting = await self.refused(2, 8)
        mark = self.cycle

        for done, holder in shared[:2]:
            await self.release(holder, [done])
            assert not self.grants(2, mark), "cluster 2 was granted while partition 1 was still at its cap of one"
        await self.release(7, [shared[2][0]])
        grant = self.grants(2, mark)
        assert grant, "cluster 2 was not granted after partition 1's shared trackers were freed"
        assert grant[0] > self.compack_cycle(2), \
            f"cluster 2's CreditGrant at {grant[0]} came before partition 1's last shared tracker was freed"
        await self.release(8, [waiting])
        await self.release(4, reserved)
        await self.wind_up()
