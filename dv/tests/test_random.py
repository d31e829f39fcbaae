import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload, SetGate

SEEDS = [2203, 3917, 5641, 7723]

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
    least_rate = 10

    def configure(self):
        return busy_config()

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
        assert accepted > self.cycles // self.least_rate, f"only {accepted} acceptances in {self.cycles} cycles"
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

    def configure(self):
        return busy_config(stall=0.4)


@pyuvm.test()
class RandomHotLines(RandomTraffic):
    """The full mix on four lines, so that nearly every request waits in a
    chain, races a snoop or crosses a WriteBack."""

    mix = FULL_MIX
    line_count = 4
    depth = 2
    rate = 0.3
    least_rate = 15


@pyuvm.test()
class RandomSlowWrites(RandomTraffic):
    """The full mix on sixteen lines with memory writes that take 100 to 250
    cycles to their B, so that reads and writes of one line often wait for
    an earlier write."""

    mix = FULL_MIX
    line_count = 16

    def configure(self):
        config = busy_config()
        config.memory.write_latency = (100, 250)
        return config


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
    least_rate = 30


@pyuvm.test()
class RandomPartitioned(RandomEvicting):
    """As RandomEvicting, with clusters 8 to 15 in partition 1 on ways 2 and
    3. Lines are shared across partitions, and every eviction must take a
    line that the evicting partition placed."""

    second_partition_mask = 0x000C
