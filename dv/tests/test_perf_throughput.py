import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, results_dir
from mhn_tb.cluster import ReadSharedWorkload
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
        reads = {"open": 0, "peak": 0, "issued": 0, "sum": 0, "cycles": 0}

        def count():
            pending = bench.pending
            reads["open"] += len(pending.get("m_ar", ())) - len(pending.get("m_r", ()))
            reads["issued"] += len(pending.get("m_ar", ()))
            reads["peak"] = max(reads["peak"], reads["open"])
            reads["sum"] += reads["open"]
            reads["cycles"] += 1

        bench.clock_reset.on_edge(count, 4)
        start = self.env.clock_reset.cycle
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = ReadSharedWorkload(cluster.rng, self.working_set, depth=6,
                                                  stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, RUN)
        end = self.env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()
        accepted = sorted(cycle for cycle, requester, kind in bench.model.admission.acceptances
                          if kind == Kind.READ_SHARED and start + WARM_UP <= cycle <= end)
        assert accepted, "no ReadShared was accepted after the warm-up"
        window = end - accepted[0]
        rate = len(accepted) / window
        self.logger.info("%d ReadShared accepted, %d refusals in the run (%s)", len(accepted),
                         len(bench.model.admission.refusals), dict(bench.model.admission.refusal_reasons))
        self.logger.info("memory reads: %.3f per cycle, %.1f in flight on average, %d at most",
                         reads["issued"] / reads["cycles"], reads["sum"] / reads["cycles"], reads["peak"])
        text = (f"Throughput on ReadShared traffic only, a first figure before the full request mix: "
                f"{rate:.3f} accepted requests per cycle over {window} cycles after a {WARM_UP}-cycle warm-up "
                f"(target {TARGET}); measured by make test, test_perf_throughput.ThroughputReadShared, "
                f"default build.\n")
        (results_dir() / "throughput.txt").write_text(text)
        self.logger.info(text.strip())
        bench.final_checks()
        assert rate >= TARGET, f"{rate:.3f} accepted ReadShared per cycle, target {TARGET}"
