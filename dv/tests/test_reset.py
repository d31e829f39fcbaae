import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.bench import Bench
from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import E, Op, RandomWorkload
from mhn_tb.ports import TOP_PORTS

SEEDS = [5501]


@pyuvm.test()
class ResetMidTraffic(BenchTest):
    """A reset in the middle of random traffic abandons every transaction;
    the models are reset with the slice, and traffic afterwards is served
    correctly from what memory holds."""

    def configure(self):
        return busy_config(stall=0.15)

    def prepare(self):
        self.working_set = self.lines(24, stride=3)
        self.bench.init_lines(self.working_set)

    async def traffic(self, cycles):
        running = [True]
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, depth=3, rate=0.5,
                                              stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, cycles)
        running[0] = False

    async def body(self):
        await self.traffic(700)
        resets = self.env.clock_reset.reset_count
        await self.env.clock_reset.reset(8, offset_ns=1.3)
        assert self.env.clock_reset.reset_count == resets + 1
        await self.env.wait_init()
        await self.traffic(1200)
        await self.finish()


class FirstCycleTest(BenchTest):
    """A request that meets the first cycle in which the slice may take it."""

    def prepare(self):
        self.line = self.lines(1)[0]
        self.bench.init_lines([self.line])

    def send_directly(self, cluster, op):
        """Send the op's REQ straight into the REQ source, not through the
        interconnect, so that it is driven from a known cycle."""
        model = self.bench.cluster(cluster)
        port = model.port
        source = self.env.req

        class Direct:
            def __getattr__(self, name):
                return getattr(port, name)

            def send_req(self, msg):
                source.put(msg)

        model.port = Direct()
        done = self.bench.start(cluster, op)
        model.port = port
        return done


@pyuvm.test()
class RequestAtResetRelease(FirstCycleTest):
    """A request driven from the first cycle after reset waits through the
    init walk and is accepted when REQ first becomes ready."""

    async def run_phase(self):
        self.raise_objection()
        self.bench = Bench(self.env, log=self.logger)
        self.prepare()
        env = self.env
        for name, _, direction in TOP_PORTS:
            if direction == "in" and name != "clk":
                getattr(env.dut, name).value = 0
        env.clock_reset.start()
        reset = env.clock_reset.reset_soon(8)
        await ClockCycles(env.dut.clk, 3)
        done = self.send_directly(4, Op("load", self.line))
        await reset
        ready_cycle = None
        for cycle in range(env.build_config.init_walk_cycles + 64):
            await RisingEdge(env.dut.clk)
            if int(env.dut.req_ready.value):
                ready_cycle = cycle
                break
        assert ready_cycle is not None, "REQ never became ready after reset"
        for _ in range(2000):
            if done.is_set():
                break
            await RisingEdge(env.dut.clk)
        assert done.is_set(), "the request waiting through the init walk was not served"
        assert self.bench.cluster(4).state(self.line) == E
        await self.finish()
        self.drop_objection()


@pyuvm.test()
class RequestAtInitEnd(FirstCycleTest):
    """REQ is ready from cycle SF_SETS / 4 after reset, and a request that
    meets that cycle is served. STATUS.INIT_DONE reads 1 from then on."""

    async def run_phase(self):
        self.raise_objection()
        self.bench = Bench(self.env, log=self.logger)
        self.prepare()
        env = self.env
        await env.start()
        walk = env.build_config.init_walk_cycles
        readiness = []
        for cycle in range(walk + 16):
            readiness.append(int(env.dut.req_ready.value))
            if cycle == walk - 3:
                done = self.send_directly(5, Op("load", self.line))
            await RisingEdge(env.dut.clk)
        first = readiness.index(1) if 1 in readiness else None
        self.logger.info("REQ first ready %s cycles after reset", first)
        assert first is not None, "REQ never became ready"
        assert abs(first - walk) <= 2, f"REQ ready {first} cycles after reset, the init walk takes {walk}"
        assert all(readiness[first:]), "REQ fell again after the init walk with nothing refused"
        for _ in range(2000):
            if done.is_set():
                break
            await RisingEdge(env.dut.clk)
        assert done.is_set(), "the request at the end of the init walk was not served"
        status = await env.apb.read(0x0000)
        assert status & (1 << 8), "STATUS.INIT_DONE is 0 after the walk"
        await self.finish()
        self.drop_objection()
