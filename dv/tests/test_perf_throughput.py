import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, results_dir
from mhn_tb.cluster import RandomWorkload
from mhn_tb.env import TbConfig
from mhn_tb.interconnect import InterconnectConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.refmodel import Kind

BUILDS = ("default",)
SEEDS = [8801]
TIMEOUT = 1800
RUN = 20000
WARM_UP = 1000
TARGET = 0.9


@pyuvm.test()
class ThroughputReadShared(BenchTest):
    """Acceptances per cycle over 20,000 cycles with the throughput target's
    setup and ReadShared as the only request: 16 clusters in one class with
    enough requests in flight, a working set that fits in the filter, memory
    answering in 50 cycles without backpressure, snoops answered within 8
    cycles and REQ served round-robin."""

    def configure(self):
        config = TbConfig(memory=MemoryConfig(read_latency=(50, 50), write_latency=(50, 50)), watchdog_cycles=4000)
        config.interconnect = InterconnectConfig()
        config.interconnect.set_latency(0, 3)
        return config

    def prepare(self):
        sets = self.env.build_config.sf_sets
        self.working_set = [0x40000 + (index * 7919) % (8 * sets) for index in range(2048)]
        self.bench.init_lines(self.working_set)

    async def body(self):
        bench = self.bench
        start = self.env.clock_reset.cycle
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix={"load": 75, "silent": 25},
                                              depth=16, rate=1.0, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, RUN)
        end = self.env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()
        accepted = sorted(cycle for cycle, requester, kind in bench.model.admission.acceptances
                          if kind == Kind.READ_SHARED and start + WARM_UP <= cycle <= end)
        assert accepted, "no ReadShared was accepted after the warm-up"
        window = end - accepted[0]
        rate = len(accepted) / window
        text = (f"Throughput on ReadShared traffic only, a first figure before the full request mix: "
                f"{rate:.3f} accepted requests per cycle over {window} cycles after a {WARM_UP}-cycle warm-up "
                f"(target {TARGET}); measured by make test, test_perf_throughput.ThroughputReadShared, "
                f"default build.\n")
        (results_dir() / "throughput.txt").write_text(text)
        self.logger.info(text.strip())
        bench.final_checks()
        assert rate >= TARGET, f"{rate:.3f} accepted ReadShared per cycle, target {TARGET}"
