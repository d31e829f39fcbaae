import collections
import os

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb import perf
from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import Op
from mhn_tb.refmodel.admission import credit_order

SEEDS = [6403]
EXTRA_SEEDS = {"FloodBurst": [6404, 6405, 6406, 6407, 6408, 6409, 6410, 6411, 6412]}
TIMEOUT = 2400
FLOOD_BOUND = 64
VICTIM_RATE = 1 / 160


@pyuvm.test()
class Flood(BenchTest):
    """Cluster 0 always has a request ready and clusters 1 to 15 each offer one
    request in 160 cycles on average, all of equal weight with the full mix
    and 200-cycle memory. Every victim request is accepted within 64 cycles
    of its first refusal, both counted at the REQ handshake. The worst case
    of the run is reported, one request at a time."""

    burst = 1

    def configure(self):
        return perf.perf_config(200, watchdog=8000)

    def prepare(self):
        self.working_set = perf.working_set(self.env.build_config)
        self.bench.init_lines(self.working_set)

    async def body(self):
        bench = self.bench
        build = self.env.build_config
        running = [True]
        tally = perf.MixTally()
        for cluster in bench.clusters:
            flooder = cluster.index == 0
            cluster.workload = perf.MixTraffic(cluster.rng, self.working_set, tally,
                                               depth=128 if flooder else 8,
                                               rate=1.0 if flooder else VICTIM_RATE,
                                               burst=1 if flooder else self.burst,
                                               stop=lambda: not running[0])
        start = self.env.clock_reset.cycle
        await ClockCycles(self.env.dut.clk, perf.WARM_UP + perf.MEASURED)
        running[0] = False
        await bench.quiesce(limit=40000)

        admission = bench.model.admission
        victims = range(1, 16)
        delays, unanswered = perf.refusal_delays(admission, victims, start + perf.WARM_UP)
        flooder = sum(1 for _, r, _, reason in admission.decisions if r == 0 and reason is not None)
        sent = sum(1 for cycle, r, _, _ in admission.decisions
                   if r in victims and cycle >= start + perf.WARM_UP)
        per_cluster = collections.Counter(r for _, r, _, _ in delays)
        self.logger.info("flooder refused %d times; refusals by reason %s", flooder, dict(admission.refusal_reasons))
        self.logger.info("%d victim requests refused after the warm-up out of %d victim REQ messages, by cluster %s",
                         len(delays), sent, dict(sorted(per_cluster.items())))
        assert not unanswered, f"victim requests refused and never accepted: {list(unanswered)[:5]}"
        assert delays, "no victim request was refused after the warm-up, so the bound was not exercised"
        worst = max(delays)
        late = [d for d in delays if d[0] > FLOOD_BOUND]
        name = type(self).__name__
        seed = os.environ.get("COCOTB_RANDOM_SEED", "unknown")
        text = (f"worst victim request accepted {worst[0]} cycles after its first refusal "
                f"(cluster {worst[1]}, txn {worst[2]:#x}, refused at cycle {worst[3]}), "
                f"{len(delays)} victim requests refused, bound {FLOOD_BOUND}; "
                f"make test, test_perf_admission.{name}, {build.name} build, seed {seed}")
        perf.report(f"{name.lower()}_s{seed}", build.name, text)
        self.logger.info(text)
        bench.final_checks()
        assert not late, f"{len(late)} victim requests over {FLOOD_BOUND} cycles, worst {worst}"


@pyuvm.test()
class FloodBurst(Flood):
    """As Flood, with each victim sending its requests in bursts of four on
    consecutive cycles at the same average rate, so that a burst needs
    shared trackers beyond the victim's two reserved ones and is refused
    while the flooder holds them."""

    burst = 4


@pyuvm.test()
class CreditOrder(BenchTest):
    """Sixteen clusters in mixed classes (cluster c in class c mod 4, weights 3,
    2, 1 and 2) are refused one after another because partition 0 is held at
    a cap of one shared tracker, while slow reads hold every reserved tracker.
    That shared tracker then frees once per credit, so every credit is granted
    alone, and the CreditGrants leave in the order of weighted round-robin over
    the classes and age within a class, as the reference model gives it."""

    weights = (3, 2, 1, 2)

    def configure(self):
        return perf.perf_config(50, watchdog=8000)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"{what} not reached in {limit} cycles")

    async def body(self):
        bench = self.bench
        env = self.env
        admission = bench.model.admission
        reserved = env.build_config.reserved_per_requester
        own = [0x50000 + 64 * c for c in range(16)]
        held = [[0x60000 + 64 * (16 * k + c) for c in range(16)] for k in range(reserved)]
        hot = 0x70000
        bench.init_lines(own + [line for lines in held for line in lines] + [hot])

        # classes and weights
        for cluster in range(16):
            await bench.write_register(0x0100 + 4 * cluster, (cluster % 4) << 4)
        weights = self.weights
        await bench.write_register(0x0180, weights[0] | weights[1] << 4 | weights[2] << 8 | weights[3] << 12)

        # every cluster holds its own line, and cluster 15 owns the hot one
        done = [bench.start(c, Op("load", own[c])) for c in range(16)]
        done.append(bench.start(15, Op("store", hot, 0, value=1, mode="readexclusive")))
        for event in done:
            await event.wait()

        # slow reads take every reserved tracker
        env.memory.config.read_latency = (3000, 3000)
        for lines in held:
            for c in range(16):
                bench.start(c, Op("load", lines[c]))
        accepted = len(admission.acceptances)
        await self.until(lambda: len(admission.acceptances) >= accepted + 16 * reserved, 200, "slow reads accepted")

        # the one shared tracker of partition 0 waits on a held forward
        await bench.write_register(0x0220, 1)
        env.interconnect.hold("snp", 15)
        holder = bench.start(0, Op("load", hot))
        await self.until(lambda: len(admission.acceptances) > accepted + 16 * reserved, 200, "hot read accepted")

        # CleanEvicts refused in a mixed order
        order = [(5 * k + 3) % 16 for k in range(16)]
        refused = len(admission.refusals)
        evicts = []
        for c in order:
            evicts.append(bench.start(c, Op("evict", own[c])))
            await ClockCycles(env.dut.clk, 4)
        await self.until(lambda: len(admission.refusals) >= refused + 16, 200, "every CleanEvict refused")
        granted = sum(len(g) for g in admission.grants_sent)

        env.interconnect.release("snp", 15)
        for event in evicts + [holder]:
            await event.wait()
        await bench.quiesce(limit=10000)

        waiters = [r for _, r, _, reason in admission.decisions if reason is not None][-16:]
        grants = sorted((cycle, r) for r in range(16) for cycle in admission.grants_sent[r])[granted:]
        seen = [r for _, r in grants]
        expected = credit_order(waiters, [c % 4 for c in range(16)], weights)
        self.logger.info("refused in order %s, granted in order %s", waiters, seen)
        assert waiters == order, f"refusals in order {waiters}, CleanEvicts sent in order {order}"
        assert seen == expected, f"CreditGrants in order {seen}, model order {expected}"
        bench.final_checks()
