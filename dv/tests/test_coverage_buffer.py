import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.cluster import I
from mhn_tb.flows import WORD, FlowTest

SEEDS = [7193]

CLUSTERS = 16
DB_LINES = 64


@pyuvm.test()
class DataBufferReserved(FlowTest):
    """The clusters write back more modified lines than the data buffer holds
    while their WriteBack data is held in the interconnect, so every line but
    the ones kept for memory fills is reserved for data that has not arrived
    and the last WbPulls wait for a free line. Every WriteBack completes and
    reaches memory once the data moves again."""

    async def body(self):
        bench = self.bench
        env = self.env
        count = min(DB_LINES + 16, env.build_config.trackers - 4)
        lines = self.fresh(count)
        values = {line: 0x5A00_0000_0000_0000 | line for line in lines}
        for index, line in enumerate(lines):
            await bench.store(index % CLUSTERS, line, values[line], readexclusive=True)
        await bench.quiesce()

        for cluster in range(CLUSTERS):
            env.interconnect.hold("dat_in", cluster)
        writebacks = [self.start(index % CLUSTERS, "evict", line) for index, line in enumerate(lines)]
        await ClockCycles(env.dut.clk, 1500)
        for cluster in range(CLUSTERS):
            env.interconnect.release("dat_in", cluster)
        for writeback in writebacks:
            await writeback.wait()
        await bench.quiesce()
        for index, line in enumerate(lines):
            assert self.state(index % CLUSTERS, line) == I
            assert self.memory(line) & WORD == values[line], f"line {line:#x} did not reach memory"
        await self.finish()
