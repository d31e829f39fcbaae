import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.memory import MemoryConfig

SEEDS = [3307]


@pyuvm.test()
class RetryAndCredit(BenchTest):
    """Slow memory and deep request queues exhaust the trackers: refused
    requests get a Retry, each Retry a CreditGrant, and each credit one
    credited REQ message, which is accepted. Afterwards the counts are idle
    again, so every cluster's next request is accepted at once."""

    def configure(self):
        config = busy_config(memory_latency=(200, 200), stall=0.1)
        config.memory = MemoryConfig(read_latency=(200, 200), write_latency=(20, 20))
        config.watchdog_cycles = 20000
        return config

    def prepare(self):
        self.working_set = self.lines(256, stride=3)
        self.bench.init_lines(self.working_set)

    async def body(self):
        bench = self.bench
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix={"load": 80, "silent": 20},
                                              depth=12, rate=1.0, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, 2500)
        running[0] = False
        await self.finish(limit=40000)
        admission = bench.model.admission
        retries = sum(len(sent) for sent in admission.retries_sent)
        grants = sum(len(sent) for sent in admission.grants_sent)
        self.logger.info("%d acceptances, %d Retries, %d CreditGrants", len(admission.acceptances), retries, grants)
        assert retries > 0, "the trackers never ran out; no Retry was seen"
        assert retries == grants, f"{retries} Retries but {grants} CreditGrants"

        refused_before = len(admission.refusals)
        fresh = self.lines(16, base=self.working_set[-1] + 0x1000)
        bench.init_lines(fresh)
        for cluster in range(16):
            bench.start(cluster, Op("load", fresh[cluster]))
        await self.finish()
        assert len(admission.refusals) == refused_before, \
            "a first request after the slice went idle was refused; a tracker or credit was not returned"
