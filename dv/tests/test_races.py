import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import I, M, Op, S
from mhn_tb.refmodel import Kind

SEEDS = [7703]


class RaceTest(BenchTest):
    def prepare(self):
        self.line, self.second, self.third = self.lines(3, base=0x40500, stride=9)
        self.bench.init_lines([self.line, self.second, self.third])
        self.events = []
        self.bench.listeners.append(lambda kind, cycle, payload: self.events.append((kind, cycle, payload)))

    def state(self, cluster, line=None):
        return self.bench.cluster(cluster).state(self.line if line is None else line)

    def seen(self, kind, predicate=lambda payload: True):
        return any(k == kind and predicate(p) for k, _, p in self.events)


@pyuvm.test()
class UpgradeRace(RaceTest):
    """DR-1: two Upgrades on S{A, B}. The first invalidates the other, which
    answers at once; the second is Nacked and retried as ReadExclusive."""

    async def body(self):
        bench = self.bench
        await bench.load(1, self.line)
        await bench.load(2, self.line)
        await bench.quiesce()
        assert self.state(1) == S and self.state(2) == S
        first = bench.start(1, Op("store", self.line, 0, value=0x1111))
        second = bench.start(2, Op("store", self.line, 8, value=0x2222))
        await first.wait()
        await second.wait()
        await bench.quiesce()
        kinds = [p.kind for k, _, p in self.events if k == "active" and p.line == self.line]
        assert kinds.count(Kind.UPGRADE) == 2 and Kind.READ_EXCLUSIVE in kinds, [k.name for k in kinds]
        data = await bench.load(3, self.line)
        assert data & 0xFFFF == 0x1111 and data >> 64 & 0xFFFF == 0x2222
        await self.finish()


@pyuvm.test()
class ReadExclusiveBehindSelfInvalidate(RaceTest):
    """DR-1: a ReadExclusive waits behind a transaction that invalidates its
    own requester; the requester answers the Invalidate at once."""

    async def body(self):
        bench = self.bench
        await bench.load(1, self.line)
        await bench.load(2, self.line)
        await bench.quiesce()
        upgrade = bench.start(2, Op("store", self.line, 0, value=0xAAAA))
        readex = bench.start(1, Op("store", self.line, 8, value=0xBBBB, mode="readexclusive"))
        await upgrade.wait()
        await readex.wait()
        await bench.quiesce()
        data = await bench.load(3, self.line)
        assert data & 0xFFFF == 0xAAAA and data >> 64 & 0xFFFF == 0xBBBB
        await self.finish()


@pyuvm.test()
class AtomicOnOwnModified(RaceTest):
    """DR-1: an Atomic on a line its requester holds in M invalidates the
    requester, which answers with a forced WriteBack; the ALU uses that data."""

    async def body(self):
        bench = self.bench
        await bench.store(4, self.line, 0x7000_0000_0000_0005, offset=16)
        assert self.state(4) == M
        old, error = await bench.atomic(4, self.line, 16, 1, 3)
        assert not error and old == 0x7000_0000_0000_0005, f"AtomicData {old:#x}"
        assert self.state(4) == I
        assert self.seen("forced"), "no forced WriteBack answered the Atomic's Invalidate"
        await bench.quiesce()
        assert self.env.memory.read_line(self.line << 6) >> 128 & (2**64 - 1) == 0x7000_0000_0000_0008
        await self.finish()


@pyuvm.test()
class ForcedWritebackNowhere(RaceTest):
    """DR-2: o holds M and its voluntary WriteBack is held back; r's
    ReadShared is forwarded to o, which answers from the held data; then x's
    ReadExclusive invalidates {o, r} while the WriteBack reaches the home."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.store(1, self.line, 0x0D0D_0D0D)
        env.interconnect.hold("req", 1)
        writeback = bench.start(1, Op("evict", self.line))
        await ClockCycles(env.dut.clk, 4)
        await bench.load(2, self.line)
        assert self.state(2) == S
        readex = bench.start(3, Op("store", self.line, 8, value=0xE0E0, mode="readexclusive"))
        await self.until(lambda: any(t.requester == 3 and t.line == self.line for t in
                                     bench.model.lines[self.line].chain) or
                         self.seen("active", lambda t: t.requester == 3 and t.line == self.line),
                         what="x's ReadExclusive at the home")
        env.interconnect.release("req", 1)
        await writeback.wait()
        await readex.wait()
        await bench.quiesce()
        data = await bench.load(4, self.line)
        assert data & (2**32 - 1) == 0x0D0D_0D0D and data >> 64 & 0xFFFF == 0xE0E0
        await self.finish()


@pyuvm.test()
class TailRetireSweep(RaceTest):
    """DR-4: a same-line request arrives at offsets from -4 to +8 cycles
    around the arrival of the CompAck that retires the tail of the line's
    chain. Every request must be served."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(13, base=0x40600, stride=2)
        bench.init_lines(lines)
        for offset, line in zip(range(-4, 9), lines):
            env.interconnect.hold("rsp_in", 1)
            env.interconnect.hold("req", 2)
            first = bench.start(1, Op("load", line))
            second = bench.start(2, Op("load", line))
            await self.until(lambda: any(env.interconnect.pipes["rsp_in"][1].entries) and
                             any(env.interconnect.pipes["req"][2].entries), what="CompAck and request held")
            if offset < 0:
                env.interconnect.release("req", 2)
                await ClockCycles(env.dut.clk, -offset)
                env.interconnect.release("rsp_in", 1)
            else:
                env.interconnect.release("rsp_in", 1)
                await ClockCycles(env.dut.clk, offset)
                env.interconnect.release("req", 2)
            await first.wait()
            await self.until(second.is_set, limit=2000, what=f"request at offset {offset} served")
            await bench.quiesce()
        await self.finish()


@pyuvm.test()
class WbPullOvertakesInvalidate(RaceTest):
    """DR-5: o's voluntary WriteBack crosses the Invalidate of an Atomic; the
    Invalidate is held in the interconnect until the WbPull naming it has
    reached o, which then drops it."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.store(6, self.line, 0x6666)
        env.interconnect.hold_behind("snp", "rsp_out", 6)
        atomic = bench.start(7, Op("atomic", self.line, 0, size=1, amo_op=1, operand=1))
        await self.until(lambda: self.seen("snp", lambda p: p[1].targets >> 6 & 1), what="Invalidate to o")
        evict = bench.start(6, Op("evict", self.line))
        await evict.wait()
        await atomic.wait()
        await bench.quiesce()
        assert self.seen("forced"), "the crossing WriteBack was not taken as the Invalidate's answer"
        assert not bench.cluster(6).line(self.line).dropped, "o did not drop the Invalidate its WbPull named"
        await self.finish()


@pyuvm.test()
class RefusedWritebackInvalidate(RaceTest):
    """SR-1: o's WriteBack is refused; an Invalidate of the line reaches o,
    which re-sends the WriteBack uncredited as the answer. The pending Retry
    still gets its CreditGrant, which o spends."""

    async def body(self):
        bench = self.bench
        env = self.env
        owner, victim, other = 8, 9, 10
        await bench.write_register(0x0100 + 4 * victim, 1)
        await bench.write_register(0x0220 + 4 * 1, 0)
        await bench.store(victim, self.line, 0x9999)
        await bench.load(owner, self.second)
        await bench.load(owner, self.third)
        env.interconnect.hold("snp", owner)
        held = [self.second, self.third][:env.build_config.reserved_per_requester]
        reads = [bench.start(victim, Op("load", line)) for line in held]
        await self.until(lambda: sum(1 for t in bench.model.by_key_all(victim)
                                     if t.kind == Kind.READ_SHARED) == len(held),
                         what="the victim's reads at the home")
        await ClockCycles(env.dut.clk, 10)
        writeback = bench.start(victim, Op("evict", self.line))
        await self.until(lambda: bench.cluster(victim).retries > 0, what="Retry for the WriteBack")
        assert bench.cluster(victim).line(self.line).writeback.refused, "the refused request is not the WriteBack"
        atomic = bench.start(other, Op("atomic", self.line, 0, size=1, amo_op=1, operand=2))
        await atomic.wait()
        await writeback.wait()
        env.interconnect.release("snp", owner)
        for done in reads:
            await done.wait()
        await bench.quiesce()
        cluster = bench.cluster(victim)
        assert cluster.grants == cluster.retries, f"{cluster.retries} Retries, {cluster.grants} CreditGrants"
        assert self.seen("forced"), "the re-sent WriteBack was not forced"
        await self.finish()
