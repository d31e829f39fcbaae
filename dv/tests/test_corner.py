import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import busy_config
from mhn_tb.cluster import I, M, Op
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [6607]

WAY_MASK = 0x0200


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
class EvictionStandsInWriteback(FlowTest):
    """A line is evicted while its ReadExclusive keeps it (CompAck held) and
    the new owner's WriteBack of it waits in the chain. The slot follows the
    ReadExclusive, sends no Invalidate to the owner, and takes the
    WriteBack's data as the answer, which goes to memory."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=9)
        bench.init_lines([victim, newcomer])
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
class EvictionVictimStates(FlowTest):
    """Partition 0 has one way. A shared victim gets one Invalidate to every
    recorded sharer, one of which dropped the line silently, and a clean
    exclusive victim gets one to its owner. Both answer InvAck and nothing
    is written to memory."""

    async def body(self):
        bench = self.bench
        await bench.write_register(WAY_MASK, 0x0001)
        first, second = self.same_set(2, set_index=11)
        bench.init_lines([first, second])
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
class CrossingWritebackEviction(FlowTest):
    """o's voluntary WriteBack is held in the interconnect until the
    back-invalidation of its line has sent the Invalidate to o. It is forced
    for the slot, its WbPull names the slot's home txn_id, and the slot
    writes o's data to memory."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=13)
        bench.init_lines([victim, newcomer])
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
class UpgradeLosesToEviction(FlowTest):
    """r's Upgrade is held in the interconnect while a back-invalidation of
    its line invalidates every sharer. r answers InvAck at once, and its
    Upgrade then finds the line absent, is Nacked and retried as
    ReadExclusive."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=15)
        bench.init_lines([victim, newcomer])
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
