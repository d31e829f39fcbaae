import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from mhn_tb.bench import Bench
from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import E, Op, RandomWorkload
from mhn_tb.messages import DatInMsg, RspInMsg
from mhn_tb.pacing import Pacing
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
        await self.until(done.is_set, 2000, "the service of the request waiting through the init walk")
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
        await self.until(done.is_set, 2000, "the service of the request at the end of the init walk")
        status = await env.apb.read(0x0000)
        assert status & (1 << 8), "STATUS.INIT_DONE is 0 after the walk"
        await self.finish()
        self.drop_objection()


HANDSHAKES = [("req_valid", "req_ready"), ("snp_valid", "snp_ready"), ("rsp_in0_valid", "rsp_in_ready"),
              ("rsp_in1_valid", "rsp_in_ready"), ("dat_in_valid", "dat_in_ready"),
              ("rsp_out_valid", "rsp_out_ready"), ("dat_out_valid", "dat_out_ready")]
HANDSHAKES += [(f"{prefix}_{channel}valid", f"{prefix}_{channel}ready")
               for prefix in ("m_axi", "s_axi") for channel in ("aw", "w", "ar", "r", "b")]
IO_READY = ["s_axi_awready", "s_axi_wready", "s_axi_arready"]
ALWAYS_READY = ["rsp_in_ready", "dat_in_ready", "m_axi_bready"]


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


class PortWatch:
    """Every handshake of the slice's ports, sampled at each clock edge, and
    the ones that happened while rst_n was low."""

    def __init__(self, dut):
        self.dut = dut
        self.pairs = [(name, getattr(dut, valid), getattr(dut, ready)) for valid, ready in HANDSHAKES
                      for name in [valid[:-len("valid")].rstrip("_")]]
        self.in_reset = []
        self.reset_cycles = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if high(dut.rst_n):
                continue
            self.reset_cycles += 1
            for name, valid, ready in self.pairs:
                if high(valid) and high(ready):
                    self.in_reset.append(name)
            if high(dut.apb_psel) and high(dut.apb_penable) and high(dut.apb_pready):
                self.in_reset.append("apb")


class PortTraffic:
    """Random cluster requests over working_set, I/O bursts over io_set and
    APB accesses, while running[0] holds."""

    def start_traffic(self, running, rate):
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, depth=3, rate=rate,
                                              stop=lambda: not running[0])
        tasks = [cocotb.start_soon(self.io_traffic(running, axi_id)) for axi_id in (1, 2, 3)]
        tasks.append(cocotb.start_soon(self.apb_traffic(running)))
        return tasks

    async def io_traffic(self, running, axi_id):
        rng = self.bench.rng
        while running[0]:
            line = rng.choice(self.io_set)
            offset = rng.randrange(64)
            length = rng.randint(1, 64 - offset)
            if rng.random() < 0.5:
                await self.env.io.write((line << 6) + offset, bytes(rng.getrandbits(8) for _ in range(length)),
                                        awid=axi_id)
            else:
                await self.env.io.read((line << 6) + offset, length, arid=axi_id)

    async def apb_traffic(self, running):
        master = self.env.apb.master
        while running[0]:
            await master.read(0x0000, 4)
            await master.write(0x000C, (0x7F).to_bytes(4, "little"))


@pyuvm.test()
class ResetEveryPort(PortTraffic, BenchTest):
    """Reset lands while clusters, memory, the I/O port and APB all have
    transfers open. No port completes a transfer while rst_n is low, the
    registers and the RAS log are back at their reset values, and traffic on
    every port is served afterwards."""

    def configure(self):
        return busy_config(stall=0.15)

    def prepare(self):
        self.bench.io_enabled = True
        self.working_set = self.lines(16, stride=3)
        self.io_set = self.lines(8, base=0x48000, stride=2)
        self.bench.init_lines(self.working_set + self.io_set)
        self.watch = PortWatch(self.env.dut)

    async def traffic(self, cycles):
        running = [True]
        tasks = self.start_traffic(running, rate=0.4)
        await ClockCycles(self.env.dut.clk, cycles)
        running[0] = False
        return tasks

    async def body(self):
        env = self.env
        tasks = await self.traffic(600)
        env.cluster(5).send_rsp(RspInMsg(6, 5, 0x12))
        await ClockCycles(env.dut.clk, 30)
        await env.clock_reset.reset(8, offset_ns=1.7)
        for task in tasks:
            task.cancel()
        await env.wait_init()
        assert self.watch.reset_cycles >= 8
        assert not self.watch.in_reset, f"transfers while rst_n was low: {sorted(set(self.watch.in_reset))}"
        for offset, want in ((0x000C, 0), (0x0008, 0), (0x0430, 0), (0x0180, 0x1111)):
            value = await env.apb.read(offset)
            assert value == want, f"register {offset:#06x} reads {value:#x} after reset, reset value {want:#x}"
        tasks = await self.traffic(800)
        for task in tasks:
            await task
        await self.finish()


class ReleaseTest(FirstCycleTest):
    """Counts cycles as the interface does: cycle 0 starts at the second
    rising edge of clk with rst_n high."""

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True
        self.io_line, self.read_line = self.lines(2, base=0x48800)
        self.bench.init_lines([self.io_line, self.read_line])
        self.read_data = self.env.memory.read_line(self.read_line << 6).to_bytes(64, "little")[8:24]
        self.cycle = None
        self.seen = {}
        self.offered = {}
        self.ready_log = []

    async def count_cycles(self):
        dut = self.env.dut
        edges_high = 0
        while True:
            await RisingEdge(dut.clk)
            if not high(dut.rst_n):
                edges_high = 0
                self.cycle = None
                self.seen = {}
                self.offered = {}
                self.ready_log = []
                continue
            edges_high += 1
            # the values sampled at this edge are those of the cycle before it
            sampled = edges_high - 3
            for name, valid, _ in self.pairs + [("apb", dut.apb_psel, None)]:
                if high(valid) and name not in self.offered:
                    self.offered[name] = sampled
            if edges_high < 2:
                continue
            self.cycle = edges_high - 2
            if self.cycle >= 1:
                self.ready_log.append(all(high(getattr(dut, name)) for name in ALWAYS_READY))
            for name, valid, ready in self.pairs:
                if high(valid) and high(ready) and name not in self.seen:
                    self.seen[name] = self.cycle - 1
            if high(dut.apb_psel) and high(dut.apb_penable) and high(dut.apb_pready) and "apb" not in self.seen:
                self.seen["apb"] = self.cycle - 1
            if self.cycle is not None and self.cycle <= self.env.build_config.init_walk_cycles:
                raised = [name for name in IO_READY if high(getattr(dut, name))]
                assert not raised or self.cycle - 1 >= self.env.build_config.init_walk_cycles, \
                    f"{raised} high in cycle {self.cycle - 1}, during the init walk"

    async def start_slice(self):
        env = self.env
        self.bench = Bench(env, log=self.logger)
        self.prepare()
        self.pairs = [(name, getattr(env.dut, valid), getattr(env.dut, ready)) for valid, ready in HANDSHAKES
                      for name in [valid[:-len("valid")].rstrip("_")]]
        cocotb.start_soon(self.count_cycles())
        await env.start()
        await RisingEdge(env.dut.clk)
        await Timer(1, "ns")
        assert self.cycle == 0

    async def io_accesses(self):
        env = self.env
        data = bytes(range(64))
        write = cocotb.start_soon(env.io.write(self.io_line << 6, data, awid=7))
        read = cocotb.start_soon(env.io.read((self.read_line << 6) + 8, 16, arid=7))
        return write, read


FIRST_CYCLE_PORTS = ("req", "rsp_in0", "dat_in", "s_axi_aw", "s_axi_w", "s_axi_ar", "apb")


@pyuvm.test()
class AccessesAtResetRelease(PortTraffic, ReleaseTest):
    """Reset lands while clusters, memory, the I/O port and APB have transfers
    open, and every input port that can start a transfer offers one in cycle 0
    after the release. APB completes during the init walk and reads
    INIT_DONE 0, RSP in and DAT in take their messages in cycle 0 (here
    unexpected ones, which are logged), and REQ and the I/O port hold theirs
    through the walk, after which the request and both bursts are served as
    the model expects."""

    def configure(self):
        return busy_config(stall=0.15)

    def prepare(self):
        super().prepare()
        self.working_set = self.lines(16, base=0x44000, stride=3)
        self.io_set = self.lines(8, base=0x48000, stride=2)
        self.bench.init_lines(self.working_set + self.io_set)
        self.watch = PortWatch(self.env.dut)

    async def reset_in_traffic(self, cycles):
        env = self.env
        running = [True]
        tasks = self.start_traffic(running, rate=0.5)
        await ClockCycles(env.dut.clk, cycles)

        # stop every source of new work before rst_n falls, because a
        # command queued during reset would be offered at edge 1, before cycle 0
        running[0] = False
        for task in tasks:
            task.cancel()
        for cluster in self.bench.clusters:
            cluster.workload = None
        busy = env.io.busy() or env.apb.busy() or env.memory.busy() or self.bench.model.outstanding()
        assert busy, "nothing was in flight when reset was asserted"
        await env.clock_reset.reset(8, offset_ns=1.3)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        await self.start_slice()
        await env.wait_init()
        walk = env.build_config.init_walk_cycles
        await self.reset_in_traffic(700)
        assert not self.watch.in_reset, f"transfers while rst_n was low: {sorted(set(self.watch.in_reset))}"

        # edge 1 has passed, so what is queued now is driven from edge 2,
        # the start of cycle 0
        await Timer(1, "ns")
        for source in (env.req, env.rsp_in, env.dat_in):
            source.pacing = Pacing()
        self.read_data = env.memory.read_line(self.read_line << 6).to_bytes(64, "little")[8:24]
        done = self.send_directly(4, Op("load", self.line))
        write, read = await self.io_accesses()
        status = cocotb.start_soon(env.apb.read_raw(0x0000))
        self.bench.model.inject("rsp_in", 3, 0x05)
        self.bench.model.inject("dat_in", 3, 0x06)
        env.rsp_in.put(RspInMsg(0, 3, 0x05))
        env.dat_in.put(DatInMsg(3, 0x06, 0x1234))

        value, error = await status
        assert not error and value & (1 << 8) == 0, f"STATUS {value:#x} (PSLVERR {int(error)}) during the init walk"
        assert self.cycle < walk, f"APB read from cycle 0 completed in cycle {self.cycle}"
        await write
        response = await read
        assert response.resp == 0 and bytes(response.data) == self.read_data, "I/O read after reset"
        await self.until(done.is_set, 2000, "the service of the request offered in cycle 0")
        assert self.bench.cluster(4).state(self.line) == E

        self.logger.info("first offers after release: %s", self.offered)
        self.logger.info("first transfers after release: %s", self.seen)
        late = {name: self.offered.get(name) for name in FIRST_CYCLE_PORTS if self.offered.get(name) != 0}
        assert not late, f"ports not offering in cycle 0: {late}"
        assert self.ready_log[0] and all(self.ready_log), "RSP in, DAT in or memory B not ready from cycle 0 on"
        for name in ("rsp_in0", "dat_in"):
            assert self.seen.get(name) == 0, f"{name} taken in cycle {self.seen.get(name)}, ready from 0"
        assert self.seen.get("apb", walk) < walk, f"APB completed in cycle {self.seen.get('apb')}"
        assert self.seen.get("req") == walk, f"REQ taken in cycle {self.seen.get('req')}, walk {walk}"
        for name in ("s_axi_aw", "s_axi_w", "s_axi_ar"):
            assert self.seen.get(name, -1) >= walk, f"{name} taken in cycle {self.seen.get(name)}, walk {walk}"

        proto = await env.apb.read(0x0430)
        info = await env.apb.read(0x0434)
        assert proto == (1 | 2 | 2 << 16) and info == (0 | 1 << 4 | 3 << 8 | 0 << 12 | 0x05 << 16), \
            f"PROTO_STATUS {proto:#x}, PROTO_INFO {info:#x} after the two unexpected messages"
        await env.apb.write(0x0430, 3)
        await env.apb.write(0x0008, 0x7FF)
        await self.finish()
        self.drop_objection()


@pyuvm.test()
class AccessesAtInitEnd(ReleaseTest):
    """Accesses that meet the end of the init walk: STATUS.INIT_DONE turns
    from 0 to 1 at cycle SF_SETS / 4, REQ takes a request from that cycle,
    the I/O port takes bursts presented then, and DAT in takes a message at
    once, here an unexpected one that is logged."""

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        dut = env.dut
        await self.start_slice()
        walk = env.build_config.init_walk_cycles
        polls = []

        async def poll():
            while self.cycle < walk + 6:
                value, error = await env.apb.read_raw(0x0000)
                assert not error
                polls.append((self.cycle - 1, value >> 8 & 1))

        while self.cycle < walk - 12:
            await RisingEdge(dut.clk)
        poller = cocotb.start_soon(poll())
        while self.cycle < walk - 3:
            await RisingEdge(dut.clk)
        done = self.send_directly(6, Op("load", self.line))
        write, read = await self.io_accesses()
        self.bench.model.inject("dat_in", 4, 0x07)
        env.dat_in.put(DatInMsg(4, 0x07, 0x5678))
        await poller
        self.logger.info("INIT_DONE by completion cycle: %s", polls)
        values = [done_bit for _, done_bit in polls]
        assert values == sorted(values) and values[0] == 0 and values[-1] == 1, f"INIT_DONE polls {polls}"
        first_one = next(cycle for cycle, done_bit in polls if done_bit)
        assert walk <= first_one <= walk + 3, f"INIT_DONE first read 1 in cycle {first_one}, walk ends at {walk}"
        await write
        response = await read
        assert response.resp == 0 and bytes(response.data) == self.read_data, "I/O read after the walk"
        await self.until(done.is_set, 2000, "the service of the request at the end of the init walk")
        self.logger.info("first transfers after release: %s", self.seen)
        assert self.seen.get("req", walk) >= walk and self.seen.get("s_axi_ar", walk) >= walk
        assert walk - 4 <= self.seen.get("dat_in", 0) <= walk, f"DAT in taken in cycle {self.seen.get('dat_in')}"
        assert await env.apb.read(0x0430) & 1, "the unexpected DAT in message was not logged"
        await env.apb.write(0x0430, 3)
        await env.apb.write(0x0008, 0x7FF)
        await self.finish()
        self.drop_objection()
