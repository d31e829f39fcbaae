import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.cluster import I
from mhn_tb.flows import FlowTest

SEEDS = [5531]

WAY_MASK = 0x0200
BI_SLOTS = 8


@pyuvm.test()
class EverySlotBusy(FlowTest):
    """With one way per set, one cluster holds a line in each of nine sets and
    its responses are held, while another cluster reads a second line of each
    set. Eight evictions take all eight back-invalidation slots, and the ninth
    lookup finds no free slot and waits until the Invalidates are answered."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.write_register(WAY_MASK, 0x0001)
        owner, reader = 6, 7
        victims, newcomers = await self.own_one_per_set(owner, range(40, 40 + BI_SLOTS + 1))

        env.interconnect.hold("rsp_in", owner)
        reads = [self.start(reader, "load", line) for line in newcomers]
        await self.until(lambda: len(self.seen("evict")) >= BI_SLOTS, what="eight evictions")
        await ClockCycles(env.dut.clk, 100)
        held = self.seen("evict")
        assert len(held) == BI_SLOTS, f"{len(held)} evictions while every slot waits for its Invalidate"

        env.interconnect.release("rsp_in", owner)
        for read in reads:
            await read.wait()
        await bench.quiesce()
        assert len(self.seen("evict")) == BI_SLOTS + 1
        assert all(self.state(owner, line) == I for line in victims)
        assert all(self.entry(line) == f"E{{{reader}}}" for line in newcomers)
        await self.finish()
