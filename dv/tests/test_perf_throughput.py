import collections

import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb import perf
from mhn_tb.benchtest import BenchTest

SEEDS = [8801]
TIMEOUT = 4800
TARGET = 0.9
DEPTH = 7
ISOLATION = 0.05


@pyuvm.test()
class Throughput(BenchTest):
    """Acceptances per cycle with the full request mix from 16 clusters of
    equal weight, reset register values, a working set that fits the filter
    and 50-cycle memory. The acceptances of each type stay within two points
    of the mix. Refusals are logged by reason, with the longest cascade of
    refusals that crossed an earlier Retry."""

    def configure(self):
        return perf.perf_config(50)

    def prepare(self):
        self.working_set = perf.working_set(self.env.build_config)
        self.bench.init_lines(self.working_set)

    async def setup_registers(self):
        pass

    async def run_traffic(self, clusters):
        """Mix traffic from the given clusters for the warm-up and the
        measured window. Returns the window's first and last cycle."""
        bench = self.bench
        running = [True]
        tally = perf.MixTally()
        for cluster in bench.clusters:
            cluster.workload = None
            if cluster.index in clusters:
                cluster.workload = perf.MixTraffic(cluster.rng, self.working_set, tally, depth=DEPTH,
                                                   stop=lambda: not running[0])
        start = self.env.clock_reset.cycle
        await ClockCycles(self.env.dut.clk, perf.WARM_UP + perf.MEASURED)
        end = self.env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()
        self.logger.info("requests issued by kind %s", dict(tally.count))
        return start + perf.WARM_UP, end

    def mix_problems(self, start, end, what):
        counts, shares = perf.mix_shares(self.bench.model.admission, start, end)
        self.logger.info("%s: acceptances by type %s, shares %s", what, dict(counts),
                         {name: round(share, 4) for name, share in shares.items()})
        wrong = perf.mix_errors(shares)
        return [f"{what}: shares outside {perf.MIX_TOLERANCE:.0%} of the mix {wrong}"] if wrong else []

    def log_refusals(self, start, end):
        admission = self.bench.model.admission
        decided = [reason for cycle, _, _, reason in admission.decisions if start <= cycle <= end]
        reasons = collections.Counter(reason for reason in decided if reason is not None)
        longest = perf.longest_cascade(admission)
        self.logger.info("%d requests decided, %d refusals in the window by reason %s, longest cascade %d",
                         len(decided), sum(reasons.values()), dict(reasons), longest)
        return sum(reasons.values()), longest

    async def body(self):
        bench = self.bench
        build = self.env.build_config
        await self.setup_registers()
        start, end = await self.run_traffic(range(16))
        problems = self.mix_problems(start, end, "all clusters")
        value, _, window = perf.rate(bench.model.admission, start, end)
        refusals, longest = self.log_refusals(start, end)
        text = (f"{value:.3f} accepted requests per cycle over {window} cycles after a {perf.WARM_UP}-cycle "
                f"warm-up (target {TARGET}), {refusals} refusals, longest cascade {longest}; "
                f"make test, test_perf_throughput.Throughput, {build.name} build")
        perf.report("throughput", build.name, text)
        self.logger.info(text)
        bench.final_checks()
        assert not problems, "; ".join(problems)
        assert value >= TARGET, f"{value:.3f} accepted requests per cycle, target {TARGET}"


@pyuvm.test()
class ThroughputCappedPartition(Throughput):
    """Clusters 8 to 15 in partition 1 with SHARED_CAP[1] at 4. The mix runs
    first from partition 0 alone and then from all 16 clusters. With
    partition 1 at full load, partition 0's acceptance rate is at least 95%
    of its rate alone, and no request of partition 0 is refused for running
    ahead, because a requester held by its cap holds back no one."""

    async def setup_registers(self):
        for cluster in range(8, 16):
            await self.bench.write_register(0x0100 + 4 * cluster, 1)
        await self.bench.write_register(0x0220 + 4 * 1, 4)

    async def body(self):
        bench = self.bench
        build = self.env.build_config
        admission = bench.model.admission
        await self.setup_registers()
        partition0 = range(8)
        alone_start, alone_end = await self.run_traffic(partition0)
        problems = self.mix_problems(alone_start, alone_end, "partition 0 alone")
        alone, _, _ = perf.rate(admission, alone_start, alone_end, requesters=partition0)
        self.log_refusals(alone_start, alone_end)

        start, end = await self.run_traffic(range(16))
        problems += self.mix_problems(start, end, "both partitions")
        loaded, _, _ = perf.rate(admission, start, end, requesters=partition0)
        capped, _, _ = perf.rate(admission, start, end, requesters=range(8, 16))
        total, _, window = perf.rate(admission, start, end)
        self.log_refusals(start, end)

        # partition 0 refusals by the rule that made them
        reasons = collections.Counter(reason for cycle, r, _, reason in admission.decisions
                                      if r in partition0 and reason is not None and start <= cycle <= end)
        ahead = [(cycle, r) for cycle, r, _, reason in admission.decisions
                 if r in partition0 and reason == "ahead" and start <= cycle <= end]
        open_leads = [(cycle, r) for cycle, r in admission.lead_open if r in partition0 and start <= cycle <= end]
        slots = collections.Counter((r in partition0, reason is None) for cycle, r, _, reason in admission.decisions
                                    if start <= cycle <= end)
        self.logger.info("REQ messages decided in the window: partition 0 %d accepted and %d refused, partition 1 %d "
                         "accepted and %d refused", slots[True, True], slots[True, False], slots[False, True],
                         slots[False, False])
        waited_on = collections.Counter()
        for r in partition0:
            waited_on.update(admission.waiter_partitions[r])
        self.logger.info("partition 0 refusals by reason %s; %d explained by a waiter or the pool while a lead "
                         "stays open; partitions of the eligible waiters %s", dict(reasons), len(open_leads),
                         dict(waited_on))

        ratio = loaded / alone if alone else 0.0
        text = (f"partition 0 {loaded:.3f} accepted requests per cycle with partition 1 capped and at full load, "
                f"{alone:.3f} alone ({ratio:.3f} of it, limit {1 - ISOLATION:.2f}), partition 1 {capped:.3f}, "
                f"all {total:.3f} over {window} cycles; {len(ahead)} partition 0 refusals for running ahead; "
                f"make test, test_perf_throughput.ThroughputCappedPartition, {build.name} build")
        perf.report("throughput_capped", build.name, text)
        self.logger.info(text)
        bench.final_checks()
        assert not problems, "; ".join(problems)
        assert ratio >= 1 - ISOLATION, (f"partition 0 accepted {loaded:.3f} per cycle beside the capped partition, "
                                        f"{ratio:.3f} of its {alone:.3f} alone")
        assert not ahead, f"{len(ahead)} partition 0 requests refused for running ahead: {ahead[:5]}"
