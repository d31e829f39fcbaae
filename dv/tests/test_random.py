import os
import random

import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload, SetGate

SEEDS = [2203, 3917, 5641, 7723]
EXTRA_SEEDS = {"RandomHotLines": [1000007]}

# a seed of this value or above also draws the traffic settings, so that a
# soak over such seeds varies pacing, latency and mix, and any one of them
# can be listed above and run again as it failed
VARIED_SEED = 1000000

READ_SHARED_MIX = {"load": 60, "evict": 15, "silent": 25}
FULL_MIX = {"load": 45, "store": 25, "atomic": 5, "evict": 15, "silent": 10}
REQUESTER_CFG = 0x0100
WAY_MASK = 0x0200


class RandomTraffic(BenchTest):
    mix = READ_SHARED_MIX
    cycles = 3000
    line_count = 40
    depth = 4
    rate = 0.4
    way_mask = None
    second_partition_mask = None
    sets = 0
    cycles_per_acceptance = 10
    stall = 0.25
    transit = (0, 8)
    read_latency = (20, 60)
    write_latency = (10, 30)

    def configure(self):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "0"))
        if seed >= VARIED_SEED:
            self.vary(random.Random(f"{type(self).__name__}.{seed}"))
        config = busy_config(memory_latency=self.read_latency, stall=self.stall, transit=self.transit)
        config.memory.write_latency = self.write_latency
        return config

    def vary(self, rng):
        self.stall = rng.choice([0.0, 0.1, 0.25, 0.4, 0.6])
        self.transit = rng.choice([(0, 0), (0, 8), (0, 24), (4, 40)])
        self.read_latency = rng.choice([(2, 8), (20, 60), (40, 150)])
        self.write_latency = rng.choice([(2, 8), (10, 30), (100, 250)])
        self.depth = rng.randint(1, 2 * self.depth)
        self.rate = rng.choice([0.2, 0.4, 0.7, 0.9])
        self.mix = dict(self.mix)
        self.mix["evict"] = rng.choice([5, 15, 35])
        self.mix["silent"] = rng.choice([0, 10, 25])
        if "atomic" in self.mix:
            self.mix["atomic"] = rng.choice([0, 5, 15, 30])
        if self.second_partition_mask is not None:
            self.way_mask, self.second_partition_mask = rng.choice([(0x0001, 0x0002), (0x0003, 0x000C)])
        elif self.way_mask is not None:
            self.way_mask = rng.choice([0x0001, 0x0003, 0x0007])

        # slow pacing lowers the acceptance floor, not the checks
        self.cycles_per_acceptance *= 3
        self.logger.info("varied settings: stall %s, transit %s, read %s, write %s, depth %d, rate %s, mix %s, "
                         "way masks %s %s", self.stall, self.transit, self.read_latency, self.write_latency,
                         self.depth, self.rate, self.mix, self.way_mask, self.second_partition_mask)

    def prepare(self):
        self.working_set = self.working_lines()
        self.bench.init_lines(self.working_set)
        self.bench.check_every_cycle()
        self.evictions = 0
        self.allocated_by = {}
        self.bench.listeners.append(self.follow_allocations)

    def follow_allocations(self, kind, cycle, payload):
        if kind == "active" and payload.decision is not None and payload.decision.allocate:
            self.allocated_by[payload.line] = payload.partition
        if kind == "evict":
            self.evictions += 1
            owner = self.allocated_by.get(payload.line)
            if owner is not None and owner != payload.slot_for.partition:
                raise AssertionError(f"@{cycle}: a miss of partition {payload.slot_for.partition} evicts line "
                                     f"{payload.line:#x} of partition {owner}")

    def working_lines(self):
        if not self.sets:
            return self.lines(self.line_count, stride=5)
        per_set = self.line_count // self.sets
        return [line for index in range(self.sets)
                for line in self.same_set(per_set, set_index=3 + 17 * index, first_tag=1 + 7 * index)]

    async def body(self):
        bench = self.bench
        gate = None
        if self.second_partition_mask is not None:
            for cluster in range(8, 16):
                await bench.write_register(REQUESTER_CFG + 4 * cluster, 1)
            await bench.write_register(WAY_MASK + 4, self.second_partition_mask)
        if self.way_mask is not None:
            await bench.write_register(WAY_MASK, self.way_mask)
            # the model predicts victims from its own lookup order, so one op at a time per set
            gate = SetGate(self.env.build_config.sf_sets)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix=self.mix, depth=self.depth,
                                              rate=self.rate, stop=lambda: not running[0], gate=gate)
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        await self.finish()
        accepted = len(bench.model.admission.acceptances)
        self.logger.info("%d acceptances, %d refusals, %d evictions, %d reads checked, checks %s", accepted,
                         len(bench.model.admission.refusals), self.evictions, bench.golden.checked,
                         dict(bench.checker.checks) | dict(bench.port_checker.checks))
        assert accepted > self.cycles // self.cycles_per_acceptance, \
            f"only {accepted} acceptances in {self.cycles} cycles"
        assert bench.golden.checked > accepted // 8, f"only {bench.golden.checked} reads checked"
        if self.way_mask is not None:
            assert self.evictions > accepted // 10, f"only {self.evictions} evictions"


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


@pyuvm.test()
class RandomBusy(RandomTraffic):
    """The full mix with eight requests in flight per cluster and heavy
    backpressure, so that admission refuses and credits often while lines
    move between clusters."""

    mix = FULL_MIX
    line_count = 32
    depth = 8
    rate = 0.9
    stall = 0.4


@pyuvm.test()
class RandomHotLines(RandomTraffic):
    """The full mix on four lines, so that nearly every request waits in a
    chain, races a snoop or crosses a WriteBack."""

    mix = FULL_MIX
    line_count = 4
    depth = 2
    rate = 0.3
    cycles_per_acceptance = 15


@pyuvm.test()
class RandomSlowWrites(RandomTraffic):
    """The full mix on sixteen lines with memory writes that take 100 to 250
    cycles to their B, so that reads and writes of one line often wait for
    an earlier write."""

    mix = FULL_MIX
    line_count = 16
    write_latency = (100, 250)


@pyuvm.test()
class RandomEvicting(RandomTraffic):
    """The full mix on six sets of five lines with two ways allowed, so that
    most misses evict a line that other clusters still hold."""

    mix = FULL_MIX
    line_count = 30
    sets = 6
    way_mask = 0x0003
    depth = 2
    rate = 0.3
    cycles_per_acceptance = 30


@pyuvm.test()
class RandomPartitioned(RandomEvicting):
    """As RandomEvicting, with clusters 8 to 15 in partition 1 on ways 2 and
    3. Lines are shared across partitions, and every eviction must take a
    line that the evicting partition placed."""

    second_partition_mask = 0x000C
