import itertools

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import busy_config
from mhn_tb.cluster import I, M, Op
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [6607]

WAY_MASK = 0x0200


class CornerTest(FlowTest):
    async def one_way_pair(self, set_index):
        """Two fresh lines of one set, with partition 0 kept to way 0, so the
        second allocation evicts the first."""
        await self.bench.write_register(WAY_MASK, 0x0001)
        lines = self.same_set(2, set_index=set_index)
        self.bench.init_lines(lines)
        return lines


class CrossingWriteback(FlowTest):
    """o's voluntary WriteBack crosses an Atomic's Invalidate: it is held in
    the interconnect until the Invalidate has left SNP, so it reaches the
    home while the Invalidate is outstanding and is its forced answer. The
    WbPull names the Invalidate, and o never answers that Invalidate."""

    wbpull_first = False

    async def body(self):
        bench = self.bench
        env = self.env
        owner, requester = 4, 5
        line = self.fresh()
        await self.modify(owner, line, 0x4444_0000_0000_4444, offset=8)
        env.interconnect.hold("req", owner)
        if self.wbpull_first:
            env.interconnect.hold("snp", owner)
        atomic = self.start(requester, "atomic", line, offset=8, size=1, amo_op=4, operand=0xFFFF)
        writeback = self.start(owner, "evict", line)
        await self.until(lambda: self.messages("SNP", cluster=owner, message="Invalidate", line=line),
                         what="the Invalidate to o")
        env.interconnect.release("req", owner)
        if self.wbpull_first:
            await self.until(lambda: self.messages("RSP_OUT", cluster=owner, message="WbPull"), what="WbPull")
            await ClockCycles(env.dut.clk, 10)
            env.interconnect.release("snp", owner)
        await writeback.wait()
        await atomic.wait()
        await bench.quiesce()

        txn = self.last_lookup(line, Kind.ATOMIC)
        self.expect(txn, f"E{{{owner}}}", "I", Snoop.INVALIDATE, 1 << owner, Grant.ATOMIC_DATA)
        assert txn.answers == {owner: "forced WriteBack"}, txn.answers
        assert not self.lookups(line, Kind.WRITE_BACK), "the crossing WriteBack took a tracker"
        pull = self.messages("RSP_OUT", cluster=owner, message="WbPull")
        assert len(pull) == 1 and pull[0]["inv_valid"] == 1 and pull[0]["inv_txn_id"] == txn.hid, pull
        assert pull[0]["home_txn_id"] == txn.hid, "the owner's data must be used"
        assert not self.messages("RSP_IN", cluster=owner, message="InvAck"), "o answered the Invalidate"
        assert bench.cluster(owner).line(line).dropped == set()
        assert self.messages("DAT_OUT", cluster=requester, message="AtomicData")[-1]["value"] == \
            0x4444_0000_0000_4444
        assert self.memory(line) >> 64 & WORD == 0x4444_0000_0000_BBBB
        await self.finish()


@pyuvm.test()
class CrossingWritebackInvalidateFirst(CrossingWriteback):
    wbpull_first = False


@pyuvm.test()
class CrossingWritebackWbPullFirst(CrossingWriteback):
    """DR-5: SNP to o is also held until the WbPull has reached o, which
    then drops the Invalidate that the WbPull named."""

    wbpull_first = True


@pyuvm.test()
class EvictionStandsInWriteback(CornerTest):
    """A line is evicted while its ReadExclusive keeps it (CompAck held) and
    the new owner's WriteBack of it waits in the chain. The slot follows the
    ReadExclusive, sends no Invalidate to the owner, and takes the
    WriteBack's data as the answer, which goes to memory."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = await self.one_way_pair(9)
        owner, other = 6, 7

        env.interconnect.hold("rsp_in", owner)
        await bench.store(owner, victim, 0x0606_0606, offset=0, readexclusive=True)
        writeback = self.start(owner, "evict", victim)
        await self.until(lambda: self.messages("REQ", cluster=owner, message="WriteBack"), what="the WriteBack")
        await bench.load(other, newcomer)
        evictions = self.seen("evict")
        assert len(evictions) == 1 and evictions[0].line == victim, [s.describe() for s in evictions]
        await ClockCycles(env.dut.clk, 20)
        env.interconnect.release("rsp_in", owner)
        await writeback.wait()
        await bench.quiesce()

        slot = evictions[0]
        assert slot.answers == {owner: "WriteBack in the chain"}, slot.answers
        assert not self.messages("SNP", cluster=owner, line=victim), "the slot snooped the writer"
        pull = self.messages("RSP_OUT", cluster=owner, message="WbPull")
        assert len(pull) == 1 and pull[0]["inv_valid"] == 0 and pull[0]["home_txn_id"] == slot.hid, pull
        assert not self.lookups(victim, Kind.WRITE_BACK)
        assert self.memory(victim) & 0xFFFF_FFFF == 0x0606_0606
        assert self.state(owner, victim) == I and self.entry(victim) == "I"
        await self.finish()


@pyuvm.test()
class AtomicOnModifiedLines(FlowTest):
    """Atomics on lines held in M, by another cluster and by the requester
    itself, back to back on one line: each takes the line with a forced
    WriteBack or from memory, and the values chain through."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.modify(8, line, 100, offset=32)
        old, _ = await bench.atomic(9, line, 32, 1, 5)
        assert old == 100
        await self.modify(9, line, 200, offset=32)
        old, _ = await bench.atomic(9, line, 32, 1, 5)
        assert old == 200
        old, _ = await bench.atomic(8, line, 32, 9, 205 | 300 << 64)
        assert old == 205
        await bench.quiesce()
        assert self.memory(line) >> 256 & WORD == 300
        answers = [t.answers for t in self.lookups(line, Kind.ATOMIC)]
        assert answers == [{8: "forced WriteBack"}, {9: "forced WriteBack"}, {}], answers
        assert self.state(8, line) == I and self.state(9, line) == I
        await self.finish()


@pyuvm.test()
class RequestsCrossingRetry(FlowTest):
    """SP-1: two requests of one cluster reach the home before the Retry of
    the first reaches the cluster. Both are refused, each Retry gets its own
    CreditGrant after the Retries, and both credited re-sends are served."""

    async def body(self):
        bench = self.bench
        victim = 9
        cluster = bench.cluster(victim)
        first, second = self.fresh(2)
        reads = await self.exhaust(victim)
        loads = [self.start(victim, "load", line) for line in (first, second)]
        await self.until(lambda: cluster.retries == 2, what="two Retries")
        self.env.interconnect.release("snp", 8)
        for done in reads + loads:
            await done.wait()
        await bench.quiesce()
        answers = [e["message"] for e in self.messages("RSP_OUT", cluster=victim)
                   if e["message"] in ("Retry", "CreditGrant")]
        assert answers == ["Retry", "Retry", "CreditGrant", "CreditGrant"], answers
        sent = [(e["line"], e["credited"]) for e in self.messages("REQ", cluster=victim, message="ReadShared")
                if e["line"] in (first, second)]
        assert sorted(sent) == sorted([(first, 0), (second, 0), (first, 1), (second, 1)]), sent
        assert cluster.grants == cluster.retries == 2
        await self.finish()


@pyuvm.test()
class ChainInAcceptOrder(FlowTest):
    """Five requests of different kinds wait on one line while a
    ReadExclusive keeps it (CompAck held): a ReadShared, the owner's
    WriteBack, an Atomic, a ReadExclusive and an Upgrade from a cluster that
    holds nothing. They are served one at a time in accept order, the
    WriteBack stands in for the ReadShared's forward and then retires without
    a lookup, and each value follows from the one before."""

    async def body(self):
        bench = self.bench
        env = self.env
        line = self.fresh()
        env.interconnect.hold("rsp_in", 1)
        await bench.store(1, line, 0x1111_0000_0000_0001, offset=0, readexclusive=True)

        steps = [
            (2, Op("load", line)),
            (1, Op("evict", line)),
            (3, Op("atomic", line, 0, size=1, amo_op=1, operand=0x10)),
            (4, Op("store", line, 8, value=0x4444, mode="readexclusive")),
            (5, Op("raw", line, value=int(Kind.UPGRADE))),
        ]
        done = []
        for cluster, op in steps:
            seen = len(self.messages("REQ", line=line))
            done.append(bench.start(cluster, op))
            await self.until(lambda: len(self.messages("REQ", line=line)) > seen, what=f"cluster {cluster}'s request")
        await ClockCycles(env.dut.clk, 10)
        env.interconnect.release("rsp_in", 1)
        for event in done:
            await event.wait()
        await bench.quiesce()

        order = [(t.requester, t.kind) for t in self.lookups(line)]
        assert order == [(1, Kind.READ_EXCLUSIVE), (2, Kind.READ_SHARED), (3, Kind.ATOMIC),
                         (4, Kind.READ_EXCLUSIVE), (5, Kind.UPGRADE)], order
        shared, atomic, exclusive, upgrade = [self.last_lookup(line, kind, requester) for requester, kind in order[1:]]
        self.expect(shared, "E{1}", "S{1,2}", Snoop.FWD_SHARED, 1 << 1, Grant.DATA_S)
        assert shared.answers == {1: "WriteBack in the chain"}, shared.answers
        assert not self.lookups(line, Kind.WRITE_BACK)
        self.expect(atomic, "S{1,2}", "I", Snoop.INVALIDATE, 0b110, Grant.ATOMIC_DATA)
        assert atomic.answers == {1: "InvAck", 2: "InvAck"}, atomic.answers
        self.expect(exclusive, "I", "E{4}", grant=Grant.DATA_E)
        self.expect(upgrade, "E{4}", "E{4}", grant=Grant.NACK)
        assert self.messages("DAT_OUT", cluster=2, message="DataS")[-1]["value"] == 0x1111_0000_0000_0001
        assert self.messages("DAT_OUT", cluster=3, message="AtomicData")[-1]["value"] == 0x1111_0000_0000_0001
        assert self.data(4, line) & WORD == 0x1111_0000_0000_0011 and self.data(4, line) >> 64 & WORD == 0x4444
        await self.finish()


@pyuvm.test()
class EvictionVictimStates(CornerTest):
    """Partition 0 has one way. A shared victim gets one Invalidate to every
    recorded sharer, one of which dropped the line silently, and a clean
    exclusive victim gets one to its owner. Both answer InvAck and nothing
    is written to memory."""

    async def body(self):
        bench = self.bench
        first, second = await self.one_way_pair(11)
        await self.share(first, [1, 2, 3])
        await bench.evict(3, first, silent=True)
        await self.share(second, [4])
        await self.share(first, [5])

        slots = self.seen("evict")
        assert [slot.line for slot in slots] == [first, second], [slot.describe() for slot in slots]
        shared, exclusive = slots
        assert str(shared.before) == "S{1,2,3}" and shared.answers == {1: "InvAck", 2: "InvAck", 3: "InvAck"}, \
            shared.answers
        assert str(exclusive.before) == "E{4}" and exclusive.answers == {4: "InvAck"}, exclusive.answers
        assert not self.seen("write"), "a clean victim was written to memory"
        assert [self.state(c, first) for c in (1, 2, 3)] == [I, I, I] and self.state(4, second) == I
        self.expect(self.last_lookup(first, Kind.READ_SHARED, 5), "I", "E{5}", grant=Grant.DATA_E)
        await self.finish()


@pyuvm.test()
class CrossingWritebackUnderBackpressure(CrossingWritebackWbPullFirst):
    """As CrossingWritebackWbPullFirst, with random stalls and transit on
    every port."""

    def configure(self):
        return busy_config()


@pyuvm.test()
class CrossingWritebackEviction(CornerTest):
    """o's voluntary WriteBack is held in the interconnect until the
    back-invalidation of its line has sent the Invalidate to o. It is forced
    for the slot, its WbPull names the slot's home txn_id, and the slot
    writes o's data to memory."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = await self.one_way_pair(13)
        owner = 6
        await self.modify(owner, victim, 0x0606_6060, offset=16)
        env.interconnect.hold("req", owner)
        writeback = self.start(owner, "evict", victim)
        read = self.start(7, "load", newcomer)
        await self.until(lambda: self.messages("SNP", cluster=owner, message="Invalidate", line=victim),
                         what="the slot's Invalidate")
        env.interconnect.release("req", owner)
        await writeback.wait()
        await read.wait()
        await bench.quiesce()

        slot, = self.seen("evict")
        assert slot.answers == {owner: "forced WriteBack"}, slot.answers
        pull = self.messages("RSP_OUT", cluster=owner, message="WbPull")
        assert len(pull) == 1 and pull[0]["inv_valid"] == 1, pull
        assert pull[0]["inv_txn_id"] == slot.hid and pull[0]["home_txn_id"] == slot.hid and slot.hid >= 0x80, pull
        assert not self.lookups(victim, Kind.WRITE_BACK)
        assert self.memory(victim) >> 128 & WORD == 0x0606_6060
        await self.finish()


@pyuvm.test()
class UpgradeLosesToEviction(CornerTest):
    """r's Upgrade is held in the interconnect while a back-invalidation of
    its line invalidates every sharer. r answers InvAck at once, and its
    Upgrade then finds the line absent, is Nacked and retried as
    ReadExclusive."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = await self.one_way_pair(15)
        await self.share(victim, [1, 2])
        env.interconnect.hold("req", 1)
        upgrade = self.start(1, "store", victim, offset=0, value=0x0101)
        await bench.load(3, newcomer)
        await self.until(lambda: len(self.messages("RSP_IN", message="InvAck", line=victim)) == 2,
                         what="the InvAcks of both sharers")
        env.interconnect.release("req", 1)
        await upgrade.wait()
        await bench.quiesce()

        slot = self.seen("evict")[0]
        assert slot.line == victim and slot.answers == {1: "InvAck", 2: "InvAck"}, slot.answers
        nacked = self.last_lookup(victim, Kind.UPGRADE, 1)
        self.expect(nacked, "I", "I", grant=Grant.NACK)
        retry = self.last_lookup(victim, Kind.READ_EXCLUSIVE, 1)
        assert retry.decision.grant == Grant.DATA_E and str(retry.decision.after) == "E{1}"
        assert self.state(1, victim) == M and self.data(1, victim) & 0xFFFF == 0x0101
        await self.finish()


class WritebackSweep(FlowTest):
    """o's voluntary WriteBack reaches REQ from one cycle before to 14
    cycles after r's request, which snoops o. Depending on where it lands it
    is looked up first, stands in for the snoop from the chain, or meets the
    snoop outstanding. Every pass must take one of these, with exactly one
    WbPull, and the sweep must see the stand-in and the late WriteBack."""

    request = None
    late = None

    async def body(self):
        bench = self.bench
        env = self.env
        owner, requester = 10, 11
        outcomes = {}
        for offset in range(-1, 15):
            line = self.fresh()
            await self.modify(owner, line, 0x1010 + offset, offset=0)
            env.interconnect.hold("req", owner)
            env.interconnect.hold("req", requester)
            if self.request == Kind.ATOMIC:
                request = self.start(requester, "atomic", line, offset=0, size=1, amo_op=1, operand=1)
            else:
                request = self.start(requester, "load", line)
            writeback = self.start(owner, "evict", line)
            first, second = ("req", owner), ("req", requester)
            if offset >= 0:
                first, second = second, first
            env.interconnect.release(*first)
            await ClockCycles(env.dut.clk, abs(offset))
            env.interconnect.release(*second)
            await request.wait()
            await writeback.wait()
            await bench.quiesce()

            txn = self.last_lookup(line, self.request)
            pulls = self.messages("RSP_OUT", cluster=owner, message="WbPull", line=line)
            assert len(pulls) == 1, f"offset {offset}: {pulls}"
            looked_up = self.lookups(line, Kind.WRITE_BACK)
            if looked_up and looked_up[0].seq < txn.seq:
                outcome = "looked up first"
                assert str(txn.decision.before) == "I"
            elif txn.answers == {owner: "WriteBack in the chain"}:
                outcome = "stood in"
                assert pulls[0]["inv_valid"] == 0 and pulls[0]["home_txn_id"] == txn.hid
            else:
                outcome = self.late
                self.check_late(txn, looked_up, pulls[0], offset)
            outcomes[offset] = outcome
            assert self.memory(line) & WORD == self.expected_memory(offset), \
                f"offset {offset}: memory {self.memory(line):#x}"
        self.logger.info("outcomes by offset: %s", outcomes)
        assert {"stood in", self.late} <= set(outcomes.values()), outcomes
        await self.finish()


@pyuvm.test()
class WritebackAgainstInvalidateSweep(WritebackSweep):
    """The snoop is an Atomic's Invalidate, and a late WriteBack is its
    forced answer."""

    request = Kind.ATOMIC
    late = "forced"

    def check_late(self, txn, looked_up, pull, offset):
        assert txn.answers == {10: "forced WriteBack"}, f"offset {offset}: {txn.answers}"
        assert pull["inv_valid"] == 1 and pull["inv_txn_id"] == txn.hid and not looked_up

    def expected_memory(self, offset):
        return 0x1011 + offset


@pyuvm.test()
class WritebackAgainstForwardSweep(WritebackSweep):
    """The snoop is a ReadShared's FwdShared. A late WriteBack leaves the
    owner to answer from the held data, and it is looked up afterwards as a
    stale one."""

    request = Kind.READ_SHARED
    late = "stale"

    def check_late(self, txn, looked_up, pull, offset):
        assert txn.answers == {10: "FwdAck dirty"}, f"offset {offset}: {txn.answers}"
        assert looked_up and looked_up[0].decision.grant == Grant.WB_PULL_DISCARD
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == 0xFF

    def expected_memory(self, offset):
        return 0x1010 + offset


class TailRetireSweep(FlowTest):
    """A ReadExclusive keeps the line until its CompAck, which is held and
    then let through from four cycles before to eight cycles after a second
    request of the line reaches REQ. Every second request must be served,
    after the ReadExclusive and on the entry it left."""

    async def body(self):
        bench = self.bench
        env = self.env
        owner, other = 12, 13
        for offset in range(-4, 9):
            line = self.fresh()
            env.interconnect.hold("rsp_in", owner)
            await bench.store(owner, line, 0x1200 + offset, offset=0, readexclusive=True)
            env.interconnect.hold("req", self.sender(owner, other))
            second = self.second(owner, other, line)
            await self.until(lambda: env.interconnect.pipes["req"][self.sender(owner, other)].entries,
                             what="the second request held")
            first, later = ("rsp_in", owner), ("req", self.sender(owner, other))
            if offset < 0:
                first, later = later, first
            env.interconnect.release(*first)
            await ClockCycles(env.dut.clk, abs(offset))
            env.interconnect.release(*later)
            await self.until(second.is_set, limit=1500, what=f"the second request at offset {offset}")
            await bench.quiesce()
            self.check(line, offset)
        await self.finish()


@pyuvm.test()
class AtomicAcrossTailRetire(TailRetireSweep):
    def sender(self, owner, other):
        return other

    def second(self, owner, other, line):
        return self.start(other, "atomic", line, offset=0, size=1, amo_op=1, operand=0x100)

    def check(self, line, offset):
        txn = self.last_lookup(line, Kind.ATOMIC)
        assert str(txn.decision.before) == "E{12}" and txn.answers == {12: "forced WriteBack"}, \
            f"offset {offset}: {txn.decision.describe()} {txn.answers}"
        assert self.memory(line) & WORD == 0x1300 + offset


@pyuvm.test()
class WritebackAcrossTailRetire(TailRetireSweep):
    """The second request is the ReadExclusive's own requester writing the
    line back, which must be looked up on E{r} and written to memory."""

    def sender(self, owner, other):
        return owner

    def second(self, owner, other, line):
        return self.start(owner, "evict", line)

    def check(self, line, offset):
        txn = self.last_lookup(line, Kind.WRITE_BACK)
        assert str(txn.decision.before) == "E{12}" and txn.decision.grant == Grant.WB_PULL_OWN, \
            f"offset {offset}: {txn.decision.describe()}"
        assert self.memory(line) & WORD == 0x1200 + offset


@pyuvm.test()
class ManyFlowsAtOnce(FlowTest):
    """Every cluster holds four lines in M. With memory read data held back,
    each line gets an Atomic from the next cluster, whose Invalidate needs a
    data buffer line for the forced WriteBack, while 32 ReadShared misses
    wait for their fills. More lines are asked for than the data buffer
    holds, and every request must complete once the reads are let go."""

    async def body(self):
        bench = self.bench
        env = self.env
        owned = {cluster: self.fresh(4) for cluster in range(16)}
        misses = self.fresh(32)
        done = [self.start(cluster, "store", line, offset=8, value=cluster << 8 | index, mode="readexclusive")
                for cluster, lines in owned.items() for index, line in enumerate(lines)]
        await self.until(lambda: all(event.is_set() for event in done), limit=6000, what="the owners' stores")
        await bench.quiesce()

        env.memory.r.set_pause_generator(itertools.repeat(True))
        done = [self.start((cluster + 1) % 16, "atomic", line, offset=8, size=1, amo_op=1, operand=0x10000)
                for cluster, lines in owned.items() for line in lines]
        done += [self.start(index % 16, "load", line) for index, line in enumerate(misses)]
        await ClockCycles(env.dut.clk, 300)
        env.memory.r.clear_pause_generator()
        env.memory.r.pause = False
        await self.until(lambda: all(event.is_set() for event in done), limit=8000, what="every request")
        await bench.quiesce()

        for cluster, lines in owned.items():
            for index, line in enumerate(lines):
                assert self.memory(line) >> 64 & WORD == 0x10000 | cluster << 8 | index, f"line {line:#x}"
                assert self.lookups(line, Kind.ATOMIC)[-1].answers == {cluster: "forced WriteBack"}
        await self.finish()


@pyuvm.test()
class HomeCopyAfterIoReadLine(FlowTest):
    """ReadOnce lines are held in the data buffer after their trackers
    retire, because R is held and only three lines fit in the read stream.
    ReadShared requests that reuse those trackers are forwarded to owners in
    M, and each home copy must be written to memory from its own line, not
    caught by the held ReadOnce line with the same home id."""

    count = 8

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True

    async def body(self):
        bench = self.bench
        env = self.env
        read_lines = self.fresh(self.count)
        owned = self.fresh(self.count)
        for index, line in enumerate(owned):
            await self.modify(index, line, 0x5A00 | index, offset=8)

        env.io.backpressure(r=Pacing(stall=1.0))
        reads = [cocotb.start_soon(env.io.read(line << 6, 64, arid=index)) for index, line in enumerate(read_lines)]
        await self.until(lambda: len(self.seen("retire", lambda t: t.kind == Kind.READ_ONCE)) == self.count,
                         what="the ReadOnce retirements")

        loads = [self.start(8 + index, "load", line) for index, line in enumerate(owned)]
        await self.until(lambda: all(event.is_set() for event in loads), what="the forwarded loads")
        await self.until(lambda: len(self.seen("retire", lambda t: t.kind == Kind.READ_SHARED)) == self.count,
                         what="the home copies")

        env.io.backpressure()
        for line, read in zip(read_lines, reads):
            response = await read
            assert bytes(response.data) == env.memory.read_line(line << 6).to_bytes(64, "little"), \
                f"I/O read of {line:#x}"
        await bench.quiesce()
        for index, line in enumerate(owned):
            assert self.memory(line) >> 64 & WORD == 0x5A00 | index, f"line {line:#x}"
            txn = self.last_lookup(line, Kind.READ_SHARED)
            assert txn.decision.snoop == Snoop.FWD_SHARED, txn.decision.describe()
        await self.finish()
