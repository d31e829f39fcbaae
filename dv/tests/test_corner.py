import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.cluster import I, M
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
