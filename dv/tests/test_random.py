import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload

SEEDS = [2203]

READ_SHARED_MIX = {"load": 60, "evict": 15, "silent": 25}
FULL_MIX = {"load": 45, "store": 25, "atomic": 5, "evict": 15, "silent": 10}


class RandomTraffic(BenchTest):
    mix = READ_SHARED_MIX
    cycles = 3000
    line_count = 40
    depth = 4
    rate = 0.4

    def configure(self):
        return busy_config()

    def prepare(self):
        self.working_set = self.lines(self.line_count, stride=5)
        self.bench.init_lines(self.working_set)

    async def body(self):
        bench = self.bench
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix=self.mix, depth=self.depth,
                                              rate=self.rate, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        await self.finish()
        accepted = len(bench.model.admission.acceptances)
        self.logger.info("%d acceptances, %d refusals, %d reads checked", accepted,
                         len(bench.model.admission.refusals), bench.golden.checked)
        assert accepted > self.cycles // 10, f"only {accepted} acceptances in {self.cycles} cycles"


@pyuvm.test()
class RandomReadShared(RandomTraffic):
    """ReadShared traffic from 16 clusters, with clean and silent evictions to
    keep lines moving, backpressure on every port and random transit times."""


@pyuvm.test()
class RandomMixed(RandomTraffic):
    """Loads, stores, atomics and evictions from 16 clusters on a small set of
    lines, with backpressure on every port."""

    mix = FULL_MIX
    line_count = 24
