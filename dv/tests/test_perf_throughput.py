import collections

import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb import perf
from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import MixWorkload

SEEDS = [8801]
TIMEOUT = 2400
TARGET = 0.9
DEPTH = 7


@pyuvm.test()
class Throughput(BenchTest):
    """Acceptances per cycle with the full request mix from 16 clusters of
    equal weight, reset register values, a working set that fits the filter
    and 50-cycle memory. Refusals are logged by reason, with the longest
    cascade of refusals that crossed an earlier Retry."""

    partitioned = False

    def configure(self):
        return perf.perf_config(50)

    def prepare(self):
        self.working_set = perf.working_set(self.env.build_config)
        self.bench.init_lines(self.working_set)

    async def setup_registers(self):
        pass

    async def body(self):
        bench = self.bench
        build = self.env.build_config
        await self.setup_registers()
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = MixWorkload(cluster.rng, self.working_set, perf.MIX, depth=DEPTH,
                                           stop=lambda: not running[0])
        start = self.env.clock_reset.cycle
        await ClockCycles(self.env.dut.clk, perf.WARM_UP + perf.MEASURED)
        end = self.env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()

        admission = bench.model.admission
        value, accepted, window = perf.rate(admission, start + perf.WARM_UP, end)
        longest, _ = perf.cascades(admission)
        kinds = {kind.name: count for kind, count in
                 collections.Counter(k for _, _, k in admission.acceptances).items()}
        self.logger.info("acceptances by type %s", kinds)
        self.logger.info("%d refusals by reason %s, longest cascade %d", len(admission.refusals),
                         dict(admission.refusal_reasons), longest)
        held_back = self.check_partitions(admission, start + perf.WARM_UP, end)
        name = "throughput_capped" if self.partitioned else "throughput"
        text = (f"{value:.3f} accepted requests per cycle over {window} cycles after a {perf.WARM_UP}-cycle "
                f"warm-up (target {TARGET}), {len(admission.refusals)} refusals, longest cascade {longest}; "
                f"make test, test_perf_throughput.{type(self).__name__}, {build.name} build")
        perf.report(name, build.name, text)
        self.logger.info(text)
        bench.final_checks()
        assert value >= TARGET, f"{value:.3f} accepted requests per cycle, target {TARGET}"
        assert not held_back, f"partition 0 refused as ahead while partition 1 waited for its cap: {held_back[:5]}"

    def check_partitions(self, admission, start, end):
        return []


@pyuvm.test()
class ThroughputCappedPartition(Throughput):
    """As Throughput, with clusters 8 to 15 in partition 1 and SHARED_CAP[1]
    at 4. Where the reference model can judge a lead, no cluster of
    partition 0 is refused for running ahead, because a requester held by
    its cap holds back no one."""

    partitioned = True

    async def setup_registers(self):
        for cluster in range(8, 16):
            await self.bench.write_register(0x0100 + 4 * cluster, 1)
        await self.bench.write_register(0x0220 + 4 * 1, 4)

    def check_partitions(self, admission, start, end):
        # The model judges a lead only where the decision cycle cannot change it.
        reasons = [(cycle, r, reason) for cycle, r, _, reason in admission.decisions
                   if r < 8 and reason in ("ahead", "ahead or not") and start <= cycle <= end]
        ahead = [(cycle, r) for cycle, r, reason in reasons if reason == "ahead"]
        capped, _, _ = perf.rate(admission, start, end, requesters=range(8, 16))
        self.logger.info("partition 1 (capped): %.3f accepted per cycle; partition 0 refused %d times as ahead "
                         "and %d times where the model cannot tell a lead from a waiting credit",
                         capped, len(ahead), len(reasons) - len(ahead))
        return ahead
