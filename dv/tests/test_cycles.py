import collections

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.env import MhnEnv, MhnTest, TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import DatInMsg, DatOp, ReqMsg, ReqOp, RspInMsg, RspInOp, RspOutOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel.trace import (FILTER_PARTITION, FILTER_TYPE_LO, T_ACCEPT, T_DAT_IN, T_IO_READ, T_IO_REFUSAL,
                                   T_IO_WRITE, T_MARKER, T_PAD, TRACE_CTRL, TRACE_DROPS, TRACE_STATUS, TRACE_TIME,
                                   TraceFilter, compare_with_ports)
from mhn_tb.regs import IRQ_ENABLE, IRQ_STATUS, STATUS, STATUS_INIT_DONE, Irq
from mhn_tb.tracereader import TraceReader

SEEDS = [7301]
TIMEOUT = 2400

PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI = 0x0430, 0x0434, 0x0438, 0x043C
REQUESTER_CFG, SHARED_CAP = 0x0100, 0x0220
VALID, OVERFLOW = 1 << 0, 1 << 1
COUNT_LIMIT = 0xFFFF
UNKNOWN_OPCODE = 7
UNKNOWN_OPCODE_KIND = 4
TRACE_BLOCK = range(0x1000, 0x2000)
ACCEPT_DELAY = 3
SNAPSHOT_BOUND = 80
APB_TRACE_WAIT = 4
ALWAYS_READY = ("rsp_in_ready", "dat_in_ready", "m_axi_bready")
IO_READY = ("s_axi_awready", "s_axi_wready", "s_axi_arready")


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


class CycleCount:
    """Numbers cycles as the interface does: edge 1 is the first rising edge
    with rst_n high and cycle 0 starts at edge 2. After each edge `ended` is
    the cycle that the edge closed, and `samples` keeps the named outputs as
    they were in that cycle."""

    def __init__(self, env, watched=()):
        self.env = env
        self.dut = env.dut
        self.watched = [(name, getattr(self.dut, name)) for name in watched]
        self.edges_high = 0
        self.ended = None
        self.zero_edge = None
        self.samples = {}
        self.not_ready = []
        self.apb = []
        self._setup = None
        env.clock_reset.on_edge(self._edge, 0)

    def at(self, edge_count):
        """Interface cycle of a handshake that a monitor saw at clock_reset.cycle edge_count."""
        return edge_count - self.zero_edge - 1

    def _edge(self):
        dut = self.dut
        if not high(dut.rst_n):
            self.edges_high = 0
            self.ended = None
            self._setup = None
            return
        self.edges_high += 1
        self.ended = self.edges_high - 3
        if self.ended == -1:
            self.zero_edge = self.env.clock_reset.cycle
            self.samples = {}
        self.samples[self.ended] = {name: high(signal) for name, signal in self.watched}
        if self.ended >= 0 and not all(high(getattr(dut, name)) for name in ALWAYS_READY):
            self.not_ready.append(self.ended)
        self._apb(dut)

    def _apb(self, dut):
        if not high(dut.apb_psel):
            return
        if not high(dut.apb_penable):
            self._setup = self.ended
            return
        if high(dut.apb_pready) and self._setup is not None:
            self.apb.append({"setup": self._setup, "done": self.ended, "addr": int(dut.apb_paddr.value) & ~3,
                             "write": high(dut.apb_pwrite)})
            self._setup = None

    def last_access(self, addr, write=True):
        return [access for access in self.apb if access["addr"] == addr and access["write"] == write][-1]

    async def until(self, cycle):
        while self.ended is None or self.ended < cycle:
            await RisingEdge(self.dut.clk)


async def budget(clk, cycles, name):
    await ClockCycles(clk, cycles)
    raise AssertionError(f"{name} not done within {cycles} cycles")


class CycleTest(MhnTest):
    """Port-level test without the reference model. The expected values are
    computed by the test from the interface alone."""

    BUDGET = 20000
    WATCHED = ("req_ready", "irq")

    def configure(self):
        return TbConfig()

    async def run_phase(self):
        self.raise_objection()
        self.count = CycleCount(self.env, self.WATCHED)
        self.suppliers = [(source, source.supplier) for source in (self.env.req, self.env.rsp_in, self.env.dat_in)]
        guard = cocotb.start_soon(budget(self.env.dut.clk, self.BUDGET, type(self).__name__))
        await self.env.start()
        await self.env.wait_init()
        await self.body()
        guard.cancel()
        assert not self.count.not_ready, f"RSP in, DAT in or memory B not ready in cycle {self.count.not_ready[0]}"
        self.drop_objection()

    def stream(self, source, make, limit):
        """Feeds `source` with make(0), make(1) and so on, one message per
        offer (up to two on RSP in), until `limit` messages are sent."""
        sent = [0]
        lanes = source is self.env.rsp_in

        def supply(room=1):
            if sent[0] >= limit:
                return [] if lanes else None
            if lanes:
                batch = [make(sent[0] + lane) for lane in range(min(room, limit - sent[0]))]
                sent[0] += len(batch)
                return batch
            sent[0] += 1
            return make(sent[0] - 1)

        source.supplier = supply

    def quiet_inputs(self):
        for source, supplier in self.suppliers:
            source.supplier = supplier


def unknown_request(src, index, opcodes=9):
    return ReqMsg(UNKNOWN_OPCODE + index % opcodes, src, index & 0xFF, 0x12_3456_7000 + (index << 6))


def stray_response(index):
    return RspInMsg(RspInOp.INV_ACK, 8 + index % 2, 0x40)


def stray_data(index):
    return DatInMsg(10, 0x41, index)


@pyuvm.test()
class ResetReleaseCycles(CycleTest):
    """The release of rst_n, cycle by cycle. No port is ready before cycle 0.
    RSP in, DAT in and memory B are ready from cycle 0, and REQ and the I/O
    port are not ready until cycle SF_SETS / 4, when REQ becomes ready. APB
    completes from cycle 0 without wait states outside the trace block, and
    INIT_DONE and TRACE_TIME follow the cycle count. An asserted rst_n takes
    every ready output low before the next clock edge, and the second
    release follows the same cycles."""

    WATCHED = ("req_ready",) + ALWAYS_READY + IO_READY

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        dut = env.dut
        self.count = CycleCount(env, self.WATCHED)
        walk = env.build_config.init_walk_cycles
        guard = cocotb.start_soon(budget(dut.clk, 6 * walk + 2000, "ResetReleaseCycles"))

        await env.start()
        await self.check_release(walk)

        await env.cycles(20)
        await RisingEdge(dut.clk)
        reset = env.clock_reset.reset_soon(8, offset_ns=1.2)
        await Timer(1.5, "ns")
        raised = [name for name in ("req_ready",) + ALWAYS_READY + IO_READY if high(getattr(dut, name))]
        assert not raised, f"{raised} still high 0.3 ns after rst_n fell, before the next clock edge"
        await reset
        await self.check_release(walk)
        guard.cancel()
        assert not self.count.not_ready, f"RSP in, DAT in or memory B not ready in cycle {self.count.not_ready[0]}"
        self.drop_objection()

    async def check_release(self, walk):
        count = self.count
        apb = self.env.apb
        await count.until(-1)
        first_apb = len(count.apb)
        time_value = await apb.read(TRACE_TIME)
        polls = []
        while count.ended < walk + 6:
            value = await apb.read(STATUS)
            polls.append((count.apb[-1], value))
        await count.until(walk + 8)

        samples = count.samples
        early = [name for name in ALWAYS_READY + IO_READY + ("req_ready",) if samples[-1][name]]
        assert not early, f"{early} high in the cycle before cycle 0"
        for cycle in range(0, walk + 8):
            missing = [name for name in ALWAYS_READY if not samples[cycle][name]]
            assert not missing, f"{missing} low in cycle {cycle}"
        for cycle in range(0, walk):
            raised = [name for name in ("req_ready",) + IO_READY if samples[cycle][name]]
            assert not raised, f"{raised} high in cycle {cycle}, during the init walk of {walk} cycles"
        late = [cycle for cycle in range(walk, walk + 8) if not samples[cycle]["req_ready"]]
        assert not late, f"REQ not ready in cycles {late}, the walk ends at cycle {walk}"

        time_access = count.apb[first_apb]
        self.logger.info("TRACE_TIME read %d, setup in cycle %d, completed in cycle %d", time_value,
                         time_access["setup"], time_access["done"])
        assert time_access["setup"] <= time_value <= time_access["done"], \
            f"TRACE_TIME read {time_value} by an access from cycle {time_access['setup']} to {time_access['done']}"
        assert time_access["done"] - time_access["setup"] - 1 <= APB_TRACE_WAIT
        for access, value in polls:
            done = bool(value & STATUS_INIT_DONE)
            assert access["done"] == access["setup"] + 1, f"STATUS read with wait states: {access}"
            if access["done"] < walk:
                assert not done, f"INIT_DONE read 1 by an access completed in cycle {access['done']}"
            if access["setup"] >= walk:
                assert done, f"INIT_DONE read 0 by an access from cycle {access['setup']}"
        first_done = min(access["done"] for access, value in polls if value & STATUS_INIT_DONE)
        self.logger.info("INIT_DONE first read 1 by the access completed in cycle %d (walk %d)", first_done, walk)


REGISTERS_OUTSIDE = [0x0000, 0x0004, 0x0008, 0x000C, 0x0180, 0x0184] + [0x0100 + 4 * r for r in range(17)] \
    + [0x0200 + 4 * p for p in range(16)] + [0x0400, 0x0404, 0x0410, 0x0414, 0x0420, 0x0424, 0x0428, 0x042C,
                                               0x0430, 0x0434, 0x0438, 0x043C, 0x0440, 0x0444]
UNMAPPED_OUTSIDE = [0x0010, 0x0144, 0x0240, 0x0408, 0x0448, 0x0800, 0x2000, 0xFFFC]
REGISTERS_TRACE = [0x1000 + 4 * k for k in range(7)] + [0x1020 + 4 * k for k in range(13)] + [0x1060] \
    + [0x1070 + 4 * k for k in range(5)] + [0x1100 + 4 * k for k in range(9)] + [0x1140, 0x1344, 0x135C]
UNMAPPED_TRACE = [0x101C, 0x1054, 0x1064, 0x1084, 0x1124, 0x1360, 0x1FFC]
RW_WRITES = [(0x000C, 0), (0x0180, 0x1111), (0x0184, 0xFFFF), (0x0200, 0xFFFF), (0x0104, 0)]
TRACE_WRITES = [(0x1014, 2048), (0x1018, 2048), (0x1030, 0x7FFFF), (0x1040, 0), (0x1060, 0)]


@pyuvm.test()
class ApbWaitStates(CycleTest):
    """Every access outside the trace block, mapped or not, read or write,
    completes in its first access cycle. Accesses to the trace block hold
    PREADY low for at most four cycles."""

    async def body(self):
        apb = self.env.apb
        count = self.count
        start = len(count.apb)
        for offset in REGISTERS_OUTSIDE + REGISTERS_TRACE:
            await apb.read(offset)
        for offset in UNMAPPED_OUTSIDE + UNMAPPED_TRACE:
            await apb.read(offset, expect_error=True)
            await apb.write(offset, 0, expect_error=True)
        for offset, value in RW_WRITES + TRACE_WRITES:
            await apb.write(offset, value)
        await apb.write(0x0004, 0, expect_error=True)
        await apb.write(0x1004, 0, expect_error=True)
        accesses = count.apb[start:]
        expected = 2 * len(UNMAPPED_OUTSIDE + UNMAPPED_TRACE) + len(REGISTERS_OUTSIDE + REGISTERS_TRACE) \
            + len(RW_WRITES + TRACE_WRITES) + 2
        assert len(accesses) == expected, f"{len(accesses)} APB completions seen, {expected} made"
        worst = 0
        for access in accesses:
            waits = access["done"] - access["setup"] - 1
            if access["addr"] in TRACE_BLOCK:
                worst = max(worst, waits)
                assert waits <= APB_TRACE_WAIT, f"{waits} wait states at {access['addr']:#06x}, at most four"
            else:
                assert waits == 0, f"{waits} wait states at {access['addr']:#06x} outside the trace block"
        self.logger.info("worst wait in the trace block: %d cycles", worst)


@pyuvm.test()
class IrqCycles(CycleTest):
    """A write takes effect in the cycle after its access phase and irq is
    the registered AND of IRQ_STATUS and IRQ_ENABLE, so irq follows a write
    of IRQ_ENABLE or a clearing write of IRQ_STATUS exactly two cycles after
    the access phase, and not earlier."""

    async def irq_after(self, offset, value, level):
        count = self.count
        await self.env.apb.write(offset, value)
        done = count.last_access(offset)["done"]
        await count.until(done + 6)
        levels = [count.samples[cycle]["irq"] for cycle in range(done, done + 6)]
        wanted = [not level] * 2 + [level] * 4
        assert levels == wanted, f"irq in cycles {done} to {done + 5} after {value:#x} was written to " \
            f"{offset:#06x} in cycle {done}: {levels}"

    async def body(self):
        env = self.env
        count = self.count
        moved = []
        env.monitors["rsp_in"].listeners.append(lambda cycle, msg: moved.append(count.at(cycle)))
        env.rsp_in.put(RspInMsg(RspInOp.INV_ACK, 5, 0x33))
        await env.cycles(60)
        assert await env.apb.read(IRQ_STATUS) == Irq.PROTOCOL
        assert not any(sample["irq"] for sample in count.samples.values()), "irq high with IRQ_ENABLE 0"

        await self.irq_after(IRQ_ENABLE, Irq.PROTOCOL, True)
        await self.irq_after(IRQ_STATUS, Irq.PROTOCOL, False)
        env.rsp_in.put(RspInMsg(RspInOp.INV_ACK, 6, 0x34))
        await env.cycles(60)
        rise = next(cycle for cycle in range(moved[-1], count.ended) if count.samples[cycle]["irq"])
        self.logger.info("irq rose %d cycles after the cycle of the stray response", rise - moved[-1])
        await self.irq_after(IRQ_ENABLE, 0, False)
        await self.irq_after(IRQ_ENABLE, Irq.PROTOCOL, True)
        await self.irq_after(IRQ_STATUS, Irq.PROTOCOL, False)
        assert await env.apb.read(IRQ_STATUS) == 0


@pyuvm.test()
class RasCountSaturates(CycleTest):
    """Four protocol errors per cycle (an unknown REQ opcode, two stray
    responses on RSP in and stray data on DAT in) fill PROTO_STATUS.COUNT,
    which counts every error exactly up to 0xFFFF and stops there, with the
    details of the first error kept. A clearing write of IRQ_STATUS.PROTOCOL
    that meets an error in the same cycle leaves the bit set, so irq stays
    high for the whole stream. Writing VALID clears COUNT and the log counts
    again from 1."""

    BUDGET = 60000
    FIRST_PHASE = 65000

    async def settled(self):
        """PROTO_STATUS once two reads 200 cycles apart agree. The interface
        gives no time for an error to reach the log."""
        last = None
        while True:
            status = await self.env.apb.read(PROTO_STATUS)
            if status == last:
                return status
            last = status
            await self.env.cycles(200)

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        monitors = env.monitors
        await apb.write(IRQ_ENABLE, Irq.PROTOCOL)

        first = ReqMsg(UNKNOWN_OPCODE, 2, 0x21, 0x1234_5678_9AC0)
        await env.req.send(first)
        first_error = count.ended
        await env.cycles(30)
        assert await apb.read(PROTO_STATUS) == VALID | 1 << 16
        info = UNKNOWN_OPCODE_KIND | 0 << 4 | 2 << 8 | UNKNOWN_OPCODE << 12 | 0x21 << 16
        details = {PROTO_INFO: info, PROTO_ADDR_LO: 0x5678_9AC0, PROTO_ADDR_HI: 0x1234}
        for offset, value in details.items():
            assert await apb.read(offset) == value

        per_cycle = (self.FIRST_PHASE - 1) // 4
        base = {name: monitors[name].count for name in ("req", "rsp_in", "dat_in")}
        plan = {"req": per_cycle, "rsp_in": 2 * per_cycle, "dat_in": self.FIRST_PHASE - 1 - 3 * per_cycle}
        self.stream(env.req, lambda i: unknown_request(3, i), plan["req"])
        self.stream(env.rsp_in, stray_response, plan["rsp_in"])
        self.stream(env.dat_in, stray_data, plan["dat_in"])
        start = count.ended
        while any(monitors[name].count - base[name] < plan[name] for name in plan):
            await env.cycles(64)
        self.logger.info("%d errors in %d cycles", self.FIRST_PHASE, count.ended - start)
        stalls = [cycle for cycle in range(start + 4, count.ended - 64) if not count.samples[cycle]["req_ready"]]
        assert not stalls, f"req_ready low in cycle {stalls[0]} with nothing refused and no I/O request"
        status = await self.settled()
        assert status == VALID | OVERFLOW | self.FIRST_PHASE << 16, \
            f"PROTO_STATUS {status:#x} after {self.FIRST_PHASE} errors"

        extra = 1200
        self.stream(env.req, lambda i: unknown_request(3, i), extra)
        self.stream(env.rsp_in, stray_response, 2 * extra)
        self.stream(env.dat_in, stray_data, extra)
        await env.cycles(40)
        assert await apb.read(IRQ_STATUS) & Irq.PROTOCOL
        await apb.write(IRQ_STATUS, Irq.PROTOCOL)
        status_after = await apb.read(IRQ_STATUS)
        while monitors["req"].count - base["req"] < plan["req"] + extra:
            await env.cycles(32)
        stream_end = count.ended
        await env.cycles(30)
        assert status_after & Irq.PROTOCOL, "a clearing write cleared PROTOCOL while an error came every cycle"
        dropped = [cycle for cycle in range(first_error + 10, stream_end) if not count.samples[cycle]["irq"]]
        assert not dropped, f"irq low in cycle {dropped[0]} while errors came every cycle"
        status = await self.settled()
        assert status == VALID | OVERFLOW | COUNT_LIMIT << 16, f"PROTO_STATUS {status:#x}, COUNT stops at 0xFFFF"
        for offset, value in details.items():
            assert await apb.read(offset) == value, f"details at {offset:#06x} changed after the first error"

        self.quiet_inputs()
        while True:
            await apb.write(PROTO_STATUS, VALID | OVERFLOW)
            if await self.settled() == 0:
                break
        env.rsp_in.put(RspInMsg(RspInOp.INV_ACK, 11, 0x52))
        await env.cycles(10)
        env.dat_in.put(DatInMsg(12, 0x53, 0))
        env.req.put(ReqMsg(UNKNOWN_OPCODE, 13, 0x54, 0))
        await env.cycles(30)
        assert await apb.read(PROTO_STATUS) == VALID | OVERFLOW | 3 << 16, "COUNT after clearing and three errors"
        assert await apb.read(PROTO_INFO) == 0 | 1 << 4 | 11 << 8 | 0 << 12 | 0x52 << 16
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, 0x7FF)
        done = count.last_access(IRQ_STATUS)["done"]
        await count.until(done + 3)
        assert not count.samples[done + 2]["irq"], "irq high two cycles after IRQ_STATUS was cleared"


@pyuvm.test()
class RasCountAfterClear(CycleTest):
    """A thousand cycles of four protocol errors each, then a write that
    clears VALID and OVERFLOW: no error arrives after the clear, so the log
    stays empty and COUNT stays 0."""

    BUDGET = 12000

    async def body(self):
        env = self.env
        apb = env.apb
        cycles = 1000
        self.stream(env.req, lambda i: unknown_request(3, i), cycles)
        self.stream(env.rsp_in, stray_response, 2 * cycles)
        self.stream(env.dat_in, stray_data, cycles)
        await env.cycles(cycles + 40)
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await env.cycles(3000)
        status = await apb.read(PROTO_STATUS)
        assert status == 0, f"PROTO_STATUS {status:#x} with COUNT {status >> 16}, no error came after the clear"
        await apb.write(IRQ_STATUS, 0x7FF)


class RawIoEnv(MhnEnv):
    """The environment with the I/O port left to the test, which drives
    s_axi itself."""

    def build_phase(self):
        super().build_phase()
        self.io.build_phase = lambda: None


@pyuvm.test()
class IoWriteBeatWithoutStrobes(BenchTest):
    """W beats that strobe no byte, driven on s_axi by the test. A burst over
    two lines whose second line has no strobed byte writes only the first
    line, with exactly the strobed bytes. A one-beat burst and a two-beat
    burst with no strobe write nothing. Each burst gets B OKAY, in AWID
    order."""

    def build_phase(self):
        self.env = RawIoEnv("env", self, self.configure())

    def prepare(self):
        self.bench.io_enabled = True
        self.base = self.lines(4, base=0x49000)
        self.bench.init_lines(self.base)
        self.writes = collections.Counter()
        self.write_strobes = []
        self.bench.message_hooks.append(self.memory_writes)
        self.responses = []

    def memory_writes(self, cycle, pending):
        for beat in pending.get("m_aw", ()):
            self.writes[beat["addr"] >> 6] += 1
        for beat in pending.get("m_w", ()):
            self.write_strobes.append(beat["strb"])

    async def handshake(self, ready):
        while True:
            await RisingEdge(self.env.dut.clk)
            if high(ready):
                return

    async def write_burst(self, awid, addr, beats):
        dut = self.env.dut
        dut.s_axi_awid.value = awid
        dut.s_axi_awaddr.value = addr
        dut.s_axi_awlen.value = len(beats) - 1
        dut.s_axi_awsize.value = 4
        dut.s_axi_awburst.value = 1
        dut.s_axi_awvalid.value = 1
        await self.handshake(dut.s_axi_awready)
        dut.s_axi_awvalid.value = 0
        for index, (data, strobe) in enumerate(beats):
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strobe
            dut.s_axi_wlast.value = int(index == len(beats) - 1)
            dut.s_axi_wvalid.value = 1
            await self.handshake(dut.s_axi_wready)
        dut.s_axi_wvalid.value = 0

    async def collect_b(self, wanted):
        dut = self.env.dut
        dut.s_axi_bready.value = 1
        while len(self.responses) < wanted:
            await RisingEdge(dut.clk)
            if high(dut.s_axi_bvalid):
                self.responses.append((int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))

    async def body(self):
        env = self.env
        dut = env.dut
        guard = cocotb.start_soon(budget(dut.clk, 6000, "IoWriteBeatWithoutStrobes"))
        dut.s_axi_rready.value = 1
        first, second, third, fourth = self.base
        before = {line: env.memory.read_line(line << 6) for line in self.base}
        collector = cocotb.start_soon(self.collect_b(3))

        rng = self.bench.rng
        strobes = [0xFFFF, 0x0000, 0x00F0, 0x8001, 0, 0, 0, 0]
        beats = [(rng.getrandbits(128), strobe) for strobe in strobes]
        await self.write_burst(5, first << 6, beats)
        await self.write_burst(5, third << 6, [(rng.getrandbits(128), 0)])
        await self.write_burst(6, fourth << 6, [(rng.getrandbits(128), 0), (rng.getrandbits(128), 0)])
        await collector
        await self.finish()
        guard.cancel()

        expected = before[first]
        mask = 0
        for index, (data, strobe) in enumerate(beats[:4]):
            for byte in range(16):
                if strobe >> byte & 1:
                    position = 16 * index + byte
                    mask |= 1 << position
                    expected &= ~(0xFF << 8 * position)
                    expected |= (data >> 8 * byte & 0xFF) << 8 * position
        assert env.memory.read_line(first << 6) == expected, "the strobed bytes of the first line in memory"
        for line in (second, third, fourth):
            assert env.memory.read_line(line << 6) == before[line], f"line {line:#x} changed with no byte strobed"
        assert self.writes == {first: 1}, f"memory writes by line: {dict(self.writes)}"
        assert self.write_strobes == [mask], \
            f"memory WSTRB {[hex(strobe) for strobe in self.write_strobes]}, strobed bytes {mask:#x}"
        ordered = [response for response in self.responses if response[0] == 5]
        assert ordered == [(5, 0), (5, 0)] and (6, 0) in self.responses, f"B responses {self.responses}"


@pyuvm.test()
class TraceTimestamps(BenchTest):
    """Every in, out and memory record carries TRACE_TIME of its handshake,
    which counts cycles from cycle 0 after the release of reset, and the
    tracker accept record of an accepted REQ message is stamped exactly
    three cycles after the message moved."""

    def prepare(self):
        self.count = CycleCount(self.env)
        self.reader = TraceReader(self.env.apb)
        self.env.watchdog.add_progress(lambda: self.reader.accesses)

    async def body(self):
        env = self.env
        bench = self.bench
        guard = cocotb.start_soon(budget(env.dut.clk, 30000, "TraceTimestamps"))
        lines = self.lines(12, base=0x4A000)
        bench.init_lines(lines)
        await self.reader.set_filter(TraceFilter())
        await self.reader.start()
        await RisingEdge(env.dut.clk)
        bench.port_log = []
        start = env.clock_reset.cycle
        plan = [bench.start(c, Op("load", lines[c % len(lines)])) for c in range(16)]
        for done in plan:
            await done.wait()
        await bench.load(2, lines[5])
        await bench.store(7, lines[5], 0x77)
        await bench.atomic(9, lines[6], 16, 1, 5)
        await bench.quiesce()
        end = env.clock_reset.cycle
        log = bench.port_log
        bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all()
        assert not status["overflow"] and status["count"] == len(records)

        offset, problems = compare_with_ports(records, log, (start, end))
        assert not problems, f"trace against the ports: {problems[:4]}"
        wanted = -self.count.zero_edge - 1
        assert offset == wanted, f"records stamped {offset - wanted} cycles from the TRACE_TIME of their handshake"

        accepted = collections.Counter()
        for cycle, requester, txn_id, reason in bench.model.admission.decisions:
            if reason is None and start <= cycle <= end and requester < 16:
                accepted[(requester, self.count.at(cycle) + ACCEPT_DELAY)] += 1
        accepts = collections.Counter((r.src, r.time) for r in records if r.type == T_ACCEPT and r.src < 16)
        assert accepted, "no acceptance in the window"
        assert accepts == accepted, f"accept records (requester, time) {sorted(accepts - accepted)[:4]} " \
            f"not three cycles after an accepted REQ, missing {sorted(accepted - accepts)[:4]}"
        guard.cancel()
        await self.finish()


@pyuvm.test()
class TraceMarkerCycles(CycleTest):
    """With one REQ record in every cycle, a filter write inserts a marker
    stamped with the cycle of its access phase, the new filter selects the
    records of that cycle on and the old one those before it, and capture
    keeps every cycle between its start and its stop. The first and last
    cycles captured are logged against the ENABLE writes."""

    BUDGET = 30000

    async def body(self):
        env = self.env
        count = self.count
        reader = TraceReader(env.apb)
        env.watchdog.add_progress(lambda: reader.accesses)
        moved = []
        env.monitors["req"].listeners.append(lambda cycle, msg: moved.append(count.at(cycle)))
        self.stream(env.req, lambda i: unknown_request(3, i, opcodes=1), 1 << 30)
        await env.cycles(10)

        await reader.start()
        started = count.last_access(TRACE_CTRL)["done"]
        await env.cycles(30)
        await reader.write(FILTER_TYPE_LO, ~(1 << UNKNOWN_OPCODE) & 0xFFFFFFFF)
        narrowed = count.last_access(FILTER_TYPE_LO)["done"]
        await env.cycles(30)
        await reader.write(FILTER_TYPE_LO, 0xFFFFFFFF)
        widened = count.last_access(FILTER_TYPE_LO)["done"]
        await env.cycles(30)
        await reader.write(TRACE_CTRL, 0)
        stopped = count.last_access(TRACE_CTRL)["done"]
        await env.cycles(20)
        self.quiet_inputs()
        _, records = await reader.read_all()

        markers = [r for r in records if r.type == T_MARKER]
        assert [(m.time, m.line, m.error) for m in markers] == [(narrowed, 0, 0), (widened, 0, 0)], \
            f"markers {[str(m) for m in markers]}, filter writes completed in cycles {narrowed} and {widened}"
        stamps = [r.time for r in records if r.type == UNKNOWN_OPCODE and r.src == 3]
        first, last = stamps[0], stamps[-1]
        self.logger.info("ENABLE 1 completed in cycle %d, first record %d; ENABLE 0 completed in cycle %d, "
                         "last record %d", started, first, stopped, last)
        cycles = sorted(set(moved))
        expected = [c for c in cycles if first <= c < narrowed or widened <= c <= last]
        assert stamps == expected, f"REQ records stamped {stamps[:3]}..{stamps[-3:]}, messages moved in " \
            f"{expected[:3]}..{expected[-3:]}"
        position = records.index(markers[1])
        assert records[position + 1].time == widened, "the marker does not lead the records of its cycle"


@pyuvm.test()
class TraceDropOrder(CycleTest):
    """Four records per cycle (REQ, both RSP in lanes and DAT in) against a
    drain of two. The staging FIFO fills, and then in each cycle the records
    later in tap order are dropped and exactly two are kept. Every drop is
    counted, and a marker written during the overflow is kept and carries
    the drops stamped before it."""

    BUDGET = 40000
    BURST = 160

    async def body(self):
        env = self.env
        count = self.count
        reader = TraceReader(env.apb)
        env.watchdog.add_progress(lambda: reader.accesses)
        offered = collections.defaultdict(list)
        for name in ("req", "rsp_in", "dat_in"):
            env.monitors[name].listeners.append(
                lambda cycle, msg, name=name: offered[count.at(cycle)].append(self.tap_key(name, msg)))
        await reader.start()
        await env.cycles(10)
        limit = self.BURST + 60
        self.stream(env.req, lambda i: unknown_request(3, i), limit)
        self.stream(env.rsp_in, stray_response, 2 * limit)
        self.stream(env.dat_in, stray_data, limit)
        await env.cycles(self.BURST)
        await reader.write(FILTER_PARTITION, 0xFF)
        marked = count.last_access(FILTER_PARTITION)["done"]
        await env.cycles(80)
        self.quiet_inputs()
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(20)
        status, records = await reader.read_all()
        drops = await reader.read(TRACE_DROPS)
        irq = await reader.read(IRQ_STATUS)

        kept = collections.defaultdict(list)
        marker = None
        for record in records:
            if record.type == T_MARKER:
                marker = record
            elif record.type != T_PAD:
                kept[record.time].append((record.type, record.src))
        total = sum(len(keys) for keys in offered.values())
        assert sum(len(keys) for keys in kept.values()) + drops == total, \
            f"{drops} drops and {sum(map(len, kept.values()))} records kept of {total}"
        assert status["overflow"] and irq & Irq.TRACE_OVERFLOW, f"status {status}, IRQ_STATUS {irq:#x}"
        for cycle, keys in kept.items():
            assert keys == offered[cycle][:len(keys)], \
                f"cycle {cycle}: kept {keys} of {offered[cycle]}, not the first in tap order"
        lost = sorted(cycle for cycle, keys in offered.items() if len(kept.get(cycle, [])) < len(keys))
        first_drop = lost[0]
        before = sum(len(kept.get(cycle, [])) for cycle in offered if cycle <= first_drop)
        assert before >= 63, f"first drop in cycle {first_drop} after only {before} records"
        steady = range(first_drop + 16, marked - 4)
        written = sum(len(kept.get(cycle, [])) for cycle in steady)
        assert abs(written - 2 * len(steady)) <= 2, \
            f"{written} records kept in {len(steady)} cycles of overflow, two are written per cycle"
        assert marker is not None and marker.time == marked, f"marker {marker}, filter written in cycle {marked}"
        dropped_before = sum(len(offered[cycle]) - len(kept.get(cycle, [])) for cycle in offered if cycle < marked)
        assert marker.line == dropped_before and marker.error, \
            f"marker drop count {marker.line}, {dropped_before} records stamped before it were dropped"
        self.logger.info("first drop in cycle %d, %d records kept before it, %d kept in %d cycles of overflow",
                         first_drop, before, written, len(steady))
        await env.apb.write(IRQ_STATUS, 0x7FF)

    @staticmethod
    def tap_key(name, msg):
        if name == "req":
            return (msg.opcode, msg.src)
        if name == "rsp_in":
            return (0x14 + msg.opcode, msg.src)
        return (T_DAT_IN, msg.src)


class IoBesideRequests(CycleTest):
    """REQ carries a message in every cycle while I/O reads and writes run."""

    BUDGET = 20000
    IO_LIMIT = 6000

    def requests(self):
        pass

    async def body(self):
        env = self.env
        count = self.count
        io = env.io
        reader = TraceReader(env.apb)
        await reader.set_filter(TraceFilter(agents=1 << 16))
        await reader.start()
        lines = [0x4B000 + 2 * k for k in range(24)]
        for index, line in enumerate(lines):
            env.memory.write_line(line << 6, (index + 1) * 0x0101_0101_0101_0101)
        self.requests()
        await env.cycles(20)
        self.start = count.ended

        async def reads(axi_id, picks):
            for line in picks:
                response = await io.read((line << 6) + 8, 100, arid=axi_id)
                memory = b"".join(env.memory.read_line((line + k) << 6).to_bytes(64, "little") for k in range(2))
                assert bytes(response.data) == memory[8:108], f"I/O read of line {line:#x}"

        async def writes(axi_id, picks):
            for line in picks:
                await io.write((line << 6) + 4, bytes(range(40)), awid=axi_id)

        tasks = [cocotb.start_soon(reads(k, lines[k::3])) for k in range(2)]
        tasks.append(cocotb.start_soon(writes(7, [line + 1 for line in lines[2::3]])))
        for _ in range(self.IO_LIMIT):
            if all(task.done() for task in tasks):
                break
            await RisingEdge(env.dut.clk)
        self.end = count.ended
        self.quiet_inputs()
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(20)
        _, records = await reader.read_all()
        self.refusals = [record.time for record in records if record.type == T_IO_REFUSAL]
        self.presented = [record.time for record in records
                          if record.type in (T_IO_READ, T_IO_WRITE) and self.start <= record.time < self.end]
        self.io_done = all(task.done() for task in tasks)
        for task in tasks:
            if task.done():
                task.result()
            else:
                task.cancel()
        self.line_requests = 2 * len(lines[0::3]) + 2 * len(lines[1::3]) + len(lines[2::3])
        await env.apb.write(PROTO_STATUS, VALID | OVERFLOW)


@pyuvm.test()
class ReqHoldForIo(IoBesideRequests):
    """All 16 clusters keep REQ busy with CleanEvicts. REQ is held once for
    each I/O line request presented to admission, one cycle at a time and
    never two cycles in a row, and every I/O burst completes with the data
    of memory."""

    def requests(self):
        env = self.env
        self.stream(env.req, lambda i: ReqMsg(ReqOp.CLEAN_EVICT, i % 16, i // 16 & 0xFF, (0x60000 + i) << 6),
                    1 << 30)

        def credit(cycle, msg):
            if msg.opcode == RspOutOp.CREDIT_GRANT:
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))

        env.monitors["rsp_out"].listeners.append(credit)

    async def body(self):
        await super().body()
        count = self.count
        assert self.io_done, f"I/O bursts not done {self.IO_LIMIT} cycles after they started"
        held = [cycle for cycle in range(self.start, self.end) if not count.samples[cycle]["req_ready"]]
        twice = [cycle for cycle in held if cycle + 1 in held]
        self.logger.info("REQ held in %d of %d cycles for %d I/O line requests, %d I/O refusals", len(held),
                         self.end - self.start, self.line_requests, len(self.refusals))
        assert held, "REQ was never held for the I/O port"
        assert not twice, f"REQ held two cycles in a row, from cycle {twice[0]}"
        assert len(held) == len(self.presented), \
            f"REQ held in {len(held)} cycles for {len(self.presented)} I/O line requests presented"


@pyuvm.test()
class IoBesideDroppedRequests(IoBesideRequests):
    """One cluster sends only unknown opcodes, which are dropped and are
    neither accepted nor refused, so it never becomes active and the I/O
    port, the only requester that is accepted, is never ahead. No I/O line
    request is refused and every burst completes."""

    def requests(self):
        self.stream(self.env.req, lambda i: unknown_request(4, i), 1 << 30)

    async def body(self):
        await super().body()
        assert not self.refusals, f"I/O line requests refused in cycles {self.refusals[:4]}"
        assert self.io_done, f"I/O bursts not done {self.IO_LIMIT} cycles after they started"


@pyuvm.test()
class RetryQueueDepth(CycleTest):
    """With RSP out stalled, a cluster whose partition has a shared cap of 0
    and whose reserved trackers are busy is refused request after request.
    REQ keeps taking them until 16 Retries wait and then holds req_ready low
    until RSP out moves again. Every refused request gets its Retry and,
    once the trackers free, its CreditGrant."""

    BUDGET = 20000

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(1500, 1500)))

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        reserved = env.build_config.reserved_per_requester
        await apb.write(REQUESTER_CFG + 4 * 1, 1)
        await apb.write(SHARED_CAP + 4 * 1, 0)
        retries, grants, moved = [], [], []

        def on_rsp_out(cycle, msg):
            if msg.opcode == RspOutOp.RETRY:
                retries.append(msg.txn_id)
            elif msg.opcode == RspOutOp.CREDIT_GRANT:
                grants.append(count.at(cycle))
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, 1, 0, 0, credited=1))

        def on_dat_out(cycle, msg):
            if msg.opcode in (DatOp.DATA_S, DatOp.DATA_E):
                env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id))

        env.monitors["rsp_out"].listeners.append(on_rsp_out)
        env.monitors["dat_out"].listeners.append(on_dat_out)
        env.monitors["req"].listeners.append(lambda cycle, msg: moved.append((count.at(cycle), msg.txn_id)))
        for index in range(reserved):
            env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, index, (0x4C000 + index) << 6))
        await env.cycles(20)
        env.rsp_out.pacing = Pacing(stall=1.0)
        await env.cycles(4)
        refused = list(range(0x10, 0x40))
        for txn_id in refused:
            env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, txn_id, (0x4C100 + txn_id) << 6))
        await env.cycles(150)
        taken = [txn_id for _, txn_id in moved if txn_id >= 0x10]
        last_move = moved[-1][0]
        held = [cycle for cycle in range(last_move + 1, count.ended) if count.samples[cycle]["req_ready"]]
        self.logger.info("REQ took %d refused requests with RSP out stalled", len(taken))
        assert len(taken) >= 16, f"REQ held after {len(taken)} refused requests, the Retry queue holds 16"
        assert not held, f"req_ready high in cycle {held[0]} with the Retry queue full and nothing taken"
        assert not retries, "a Retry moved while RSP out was stalled"

        env.rsp_out.pacing = Pacing()
        for _ in range(4000):
            if len(grants) == len(refused) and not env.req.busy():
                break
            await RisingEdge(env.dut.clk)
        await env.cycles(40)
        assert retries == refused, f"Retries for {[hex(t) for t in retries]}, refused {len(refused)} requests"
        assert len(grants) == len(refused), f"{len(grants)} CreditGrants for {len(refused)} Retries"


@pyuvm.test()
class SnapshotCycles(BenchTest):
    """A register trigger while a ReadExclusive waits for an InvAck and
    every other cluster waits behind it on the line: SNAP_VALID reads 1 in
    every access that starts 80 cycles or more after the trigger."""

    def prepare(self):
        self.count = CycleCount(self.env)
        self.reader = TraceReader(self.env.apb)
        self.env.watchdog.add_progress(lambda: self.reader.accesses)

    async def body(self):
        env = self.env
        bench = self.bench
        count = self.count
        guard = cocotb.start_soon(budget(env.dut.clk, 20000, "SnapshotCycles"))
        line = 0x4D000
        bench.init_lines([line])
        for c in (1, 2, 3):
            await bench.load(c, line)
        await bench.quiesce()
        await self.reader.set_trigger(line, match=False)
        await self.reader.start()

        released = [False]
        env.interconnect.hold("snp", 1, lambda: released[0])
        store = bench.start(4, Op("store", line, 0, value=0x1234))
        await env.cycles(40)
        waiters = [c for c in range(16) if c not in (1, 4)]
        loads = [bench.start(c, Op("load", line, 8)) for c in waiters]
        await env.cycles(120)

        await self.reader.trigger()
        trigger = count.last_access(TRACE_CTRL)["done"] + 1
        polls = []
        while count.ended < trigger + SNAPSHOT_BOUND + 12:
            value = await self.reader.read(TRACE_STATUS)
            polls.append((count.apb[-1]["setup"], bool(value & 1 << 4)))
        snapshot = await self.reader.snapshot()
        released[0] = True
        await store.wait()
        for done in loads:
            await done.wait()
        await bench.quiesce()
        await self.reader.stop()
        guard.cancel()

        first = next((setup for setup, valid in polls if valid), None)
        self.logger.info("SNAP_VALID first read by an access from cycle %s, trigger in cycle %d, %d entries",
                         first, trigger, snapshot["entries"])
        assert snapshot["matches"] >= 2, f"snapshot of {snapshot['matches']} entries"
        late = [setup for setup, valid in polls if setup >= trigger + SNAPSHOT_BOUND and not valid]
        assert not late, f"SNAP_VALID 0 in an access from cycle {late[0]}, {late[0] - trigger} after the trigger"
        await self.finish()


@pyuvm.test()
class SnapshotLongChain(CycleTest):
    """A ReadShared forwarded to an owner that never answers holds a line
    while every tracker that the clusters can take waits behind it. A
    register trigger then snapshots the longest chain the clusters can
    build, and SNAP_VALID still reads 1 in every access that starts 80
    cycles or more after the trigger. The slice is reset to end the test."""

    BUDGET = 20000
    LINE = 0x4E000

    async def body(self):
        env = self.env
        count = self.count
        build = env.build_config
        shared = build.trackers - 17 * build.reserved_per_requester
        retries = []
        env.monitors["dat_out"].listeners.append(
            lambda cycle, msg: env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id)))
        env.monitors["rsp_out"].listeners.append(
            lambda cycle, msg: retries.append(msg) if msg.opcode == RspOutOp.RETRY else None)
        forwards = []
        env.monitors["snp"].listeners.append(lambda cycle, msg: forwards.append(msg))

        env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 1, self.LINE << 6))
        await env.cycles(100)
        env.req.put(ReqMsg(ReqOp.READ_SHARED, 2, 1, self.LINE << 6))
        await env.cycles(60)
        assert [(msg.opcode, msg.targets) for msg in forwards] == [(1, 1 << 1)], f"snoops {forwards}"

        waiters = 16 * build.reserved_per_requester + shared - 1
        for index in range(waiters):
            cluster = (2 + index) % 16
            env.req.put(ReqMsg(ReqOp.READ_SHARED, cluster, 0x20 + index // 16, self.LINE << 6))
        await env.cycles(waiters + 60)
        reader = TraceReader(env.apb)
        await reader.set_trigger(self.LINE, match=False)
        await reader.start()
        await reader.trigger()
        trigger = count.last_access(TRACE_CTRL)["done"] + 1
        polls = []
        while count.ended < trigger + SNAPSHOT_BOUND + 12:
            value = await reader.read(TRACE_STATUS)
            polls.append((count.apb[-1]["setup"], bool(value & 1 << 4)))
        snapshot = await reader.snapshot()

        first = next((setup for setup, valid in polls if valid), None)
        holders = 1 + waiters - len(retries)
        self.logger.info("SNAP_VALID first read by an access from cycle %s, trigger in cycle %d, %d entries, "
                         "%d refused", first, trigger, snapshot["entries"], len(retries))
        assert snapshot["matches"] == holders and snapshot["entries"] == holders, \
            f"MATCHES {snapshot['matches']}, ENTRIES {snapshot['entries']}, {holders} trackers hold the line"
        assert snapshot["dir_hit"] and snapshot["state"] == 1 and snapshot["presence"] == 0b110, \
            f"SNAP_DIR state {snapshot['state']} presence {snapshot['presence']:#x}, the lookup left S(1, 2)"
        late = [setup for setup, valid in polls if setup >= trigger + SNAPSHOT_BOUND and not valid]
        assert not late, f"SNAP_VALID 0 in an access from cycle {late[0]}, {late[0] - trigger} after the trigger"
        await env.clock_reset.reset(8)
        await env.wait_init()


@pyuvm.test()
class MemoryIdLimits(BenchTest):
    """Random traffic from every cluster against 300-cycle memory. At most
    four reads (two on the reduced build) are outstanding on one ARID and
    128 (64) in all, and a write is alone on its AWID until its B."""

    def configure(self):
        config = TbConfig(memory=MemoryConfig(read_latency=(300, 300), write_latency=(200, 200)))
        config.watchdog_cycles = 8000
        return config

    def prepare(self):
        self.working_set = self.lines(600, base=0x50000, stride=5)
        self.bench.init_lines(self.working_set)
        self.reads = collections.Counter()
        self.writes = collections.Counter()
        self.worst = {"per_arid": 0, "reads": 0, "per_awid": 0}
        self.bench.message_hooks.append(self.track)

    def track(self, cycle, pending):
        for beat in pending.get("m_ar", ()):
            self.reads[beat["id"]] += 1
        for beat in pending.get("m_aw", ()):
            self.writes[beat["id"]] += 1
        self.worst["per_arid"] = max(self.worst["per_arid"], max(self.reads.values(), default=0))
        self.worst["reads"] = max(self.worst["reads"], sum(self.reads.values()))
        self.worst["per_awid"] = max(self.worst["per_awid"], max(self.writes.values(), default=0))
        for beat in pending.get("m_r", ()):
            self.reads[beat["id"]] -= 1
        for beat in pending.get("m_b", ()):
            self.writes[beat["id"]] -= 1

    async def body(self):
        env = self.env
        guard = cocotb.start_soon(budget(env.dut.clk, 30000, "MemoryIdLimits"))
        running = [True]
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, depth=8, rate=0.6,
                                              stop=lambda: not running[0])
        await env.cycles(4000)
        running[0] = False
        await self.finish(limit=30000)
        guard.cancel()
        small = env.build_config.name == "small"
        per_arid, total = (2, 64) if small else (4, 128)
        self.logger.info("worst outstanding: %s", self.worst)
        assert self.worst["per_arid"] <= per_arid, f"{self.worst['per_arid']} reads on one ARID"
        assert self.worst["reads"] <= total, f"{self.worst['reads']} reads outstanding"
        assert self.worst["per_awid"] <= 1, f"{self.worst['per_awid']} writes on one AWID"
        assert self.worst["per_awid"] == 1, f"no write seen: {self.worst}"
        # the reduced build has fewer trackers than IDs, so its reads need not share an ARID
        assert small or self.worst["per_arid"] > 1, f"no ARID was shared: {self.worst}"


@pyuvm.test()
class TracePartitionCycles(CycleTest):
    """Cluster 3 sends a CleanEvict in every cycle while REQUESTER_CFG[3]
    moves it from partition 0 to partition 5. The write takes effect in the
    cycle after its access phase, so REQ records carry partition 0 up to
    that access phase and 5 after it, and each tracker accept record, three
    cycles after its REQ, carries the partition at its own cycle."""

    BUDGET = 30000

    async def body(self):
        env = self.env
        count = self.count
        reader = TraceReader(env.apb)
        env.watchdog.add_progress(lambda: reader.accesses)
        types = 1 << ReqOp.CLEAN_EVICT | 1 << T_ACCEPT
        await reader.set_filter(TraceFilter(types=types))
        await reader.start()
        self.stream(env.req, lambda i: ReqMsg(ReqOp.CLEAN_EVICT, 3, i & 0xFF, (0x70000 + i) << 6), 1 << 30)
        await env.cycles(40)
        await env.apb.write(REQUESTER_CFG + 4 * 3, 5)
        moved = count.last_access(REQUESTER_CFG + 4 * 3)["done"]
        await env.cycles(40)
        self.quiet_inputs()
        await env.cycles(20)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(20)
        _, records = await reader.read_all()
        requests = [r for r in records if r.type == ReqOp.CLEAN_EVICT]
        accepts = [r for r in records if r.type == T_ACCEPT]
        assert len(requests) > 60 and len(accepts) > 60, f"{len(requests)} REQ and {len(accepts)} accept records"
        wrong = [r for r in requests + accepts if r.partition != (5 if r.time > moved else 0)]
        assert not wrong, f"register written in cycle {moved}, records {[str(r) for r in wrong[:3]]} carry " \
            f"partitions {[r.partition for r in wrong[:3]]}"
        stamps = {r.time for r in requests}
        late = [r for r in accepts if r.time - ACCEPT_DELAY not in stamps]
        assert not late, f"accept records {[str(r) for r in late[:3]]} not three cycles after a REQ record"
        await env.apb.write(REQUESTER_CFG + 4 * 3, 0)


@pyuvm.test()
class MemoryReadAtOnce(BenchTest):
    """A ReadExclusive and an Atomic on a shared line read memory at once,
    while the Invalidates to the sharers are still unanswered, and grant
    only after the last acknowledgment."""

    def prepare(self):
        self.reads = []
        self.bench.message_hooks.append(
            lambda cycle, pending: self.reads.extend((cycle, beat["addr"] >> 6) for beat in pending.get("m_ar", ())))

    async def body(self):
        env = self.env
        bench = self.bench
        guard = cocotb.start_soon(budget(env.dut.clk, 20000, "MemoryReadAtOnce"))
        exclusive, atomic = self.lines(2, base=0x4F000, stride=7)
        bench.init_lines([exclusive, atomic])
        for line in (exclusive, atomic):
            for cluster in (1, 2):
                await bench.load(cluster, line)
        await bench.quiesce()

        for line, requester, op in ((exclusive, 3, Op("store", exclusive, 0, value=0x33)),
                                    (atomic, 4, Op("atomic", atomic, 8, size=1, amo_op=1, operand=9))):
            released = [False]
            for cluster in (1, 2):
                env.interconnect.hold("snp", cluster, lambda: released[0])
            start = env.clock_reset.cycle
            done = bench.start(requester, op)
            await env.cycles(400)
            reads = [cycle for cycle, read in self.reads if read == line and cycle >= start]
            assert reads, f"line {line:#x} not read from memory while its Invalidates were unanswered"
            assert not done.is_set(), f"cluster {requester} granted before the Invalidates were answered"
            released[0] = True
            await done.wait()
        guard.cancel()
        await self.finish()


VALID_OUTPUTS = ("snp_valid", "rsp_out_valid", "dat_out_valid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid",
                 "s_axi_rvalid", "s_axi_bvalid")


@pyuvm.test()
class ResetAssertionAtOnce(CycleTest):
    """rst_n falls in the middle of a cycle while a Comp waits on a stalled
    RSP out, a memory read waits on a stalled AR and irq is high. Every
    valid and ready output and irq are low before the next clock edge."""

    async def body(self):
        env = self.env
        dut = env.dut
        await env.apb.write(IRQ_ENABLE, Irq.PROTOCOL)
        env.rsp_in.put(RspInMsg(RspInOp.INV_ACK, 5, 0x35))
        env.memory.ar.pause = True
        env.rsp_out.pacing = Pacing(stall=1.0)
        env.req.put(ReqMsg(ReqOp.CLEAN_EVICT, 1, 1, 0x4F800 << 6))
        env.req.put(ReqMsg(ReqOp.READ_SHARED, 2, 1, 0x4F840 << 6))
        await env.cycles(80)
        busy = [name for name in VALID_OUTPUTS + ("irq",) if high(getattr(dut, name))]
        assert {"rsp_out_valid", "m_axi_arvalid", "irq"} <= set(busy), f"outputs high before the reset: {busy}"

        await RisingEdge(dut.clk)
        reset = env.clock_reset.reset_soon(8, offset_ns=1.2)
        await Timer(1.5, "ns")
        outputs = VALID_OUTPUTS + ("req_ready", "irq") + ALWAYS_READY + IO_READY + ("m_axi_rready",)
        raised = [name for name in outputs if high(getattr(dut, name))]
        assert not raised, f"{raised} still high 0.3 ns after rst_n fell, before the next clock edge"
        env.memory.ar.pause = False
        env.rsp_out.pacing = Pacing()
        await reset
        await env.wait_init()


@pyuvm.test()
class RspOutShares(CycleTest):
    """RSP out is stalled while CleanEvicts wait for their Comp and two
    clusters of capped partitions collect Retries. Once it moves, the
    completions, Retries and CreditGrants share it round-robin, so while
    Comps or Retries are owed no three messages in a row leave without
    one, and no CreditGrant leaves ahead of the Retry it answers."""

    async def body(self):
        env = self.env
        apb = env.apb
        reserved = env.build_config.reserved_per_requester
        sent = []
        env.monitors["rsp_out"].listeners.append(lambda cycle, msg: sent.append(msg))
        moved = collections.Counter()
        env.monitors["req"].listeners.append(lambda cycle, msg: moved.update([(msg.src, msg.credited)]))

        def credit(cycle, msg):
            if msg.opcode == RspOutOp.CREDIT_GRANT:
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))

        env.monitors["rsp_out"].listeners.append(credit)
        capped = (2, 3)
        for cluster in capped:
            await apb.write(REQUESTER_CFG + 4 * cluster, cluster)
            await apb.write(SHARED_CAP + 4 * cluster, 0)
        env.rsp_out.pacing = Pacing(stall=1.0)
        line = iter(range(0x71000, 0x72000))
        for cluster in capped:
            for index in range(reserved + 6):
                env.req.put(ReqMsg(ReqOp.CLEAN_EVICT, cluster, index, next(line) << 6))
        shared = env.build_config.trackers - 17 * reserved
        evicts = 6 * min(6, reserved + shared // 6)
        for index in range(evicts):
            env.req.put(ReqMsg(ReqOp.CLEAN_EVICT, 4 + index % 6, 0x40 + index // 6, next(line) << 6))
        await env.cycles(200)
        comps = evicts + len(capped) * reserved
        retries = len(capped) * 6
        assert not sent and sum(moved.values()) == comps + retries, f"{sum(moved.values())} REQ messages taken"

        env.rsp_out.pacing = Pacing()
        await env.cycles(400)
        kinds = [msg.opcode for msg in sent]
        assert kinds.count(RspOutOp.COMP) == comps and kinds.count(RspOutOp.RETRY) == retries, \
            f"RSP out carried {collections.Counter(kinds)}"
        assert kinds.count(RspOutOp.CREDIT_GRANT) == retries, f"RSP out carried {collections.Counter(kinds)}"
        self.logger.info("RSP out order: %s", "".join("RGMNWC"[kind] for kind in kinds))
        for kind in (RspOutOp.COMP, RspOutOp.RETRY):
            last = max(index for index, other in enumerate(kinds) if other == kind)
            gaps = [index for index in range(last) if kind not in kinds[index:index + 3]]
            assert not gaps, f"three messages without {kind.name} from message {gaps[0]} while more were owed: " \
                f"{kinds[gaps[0]:gaps[0] + 3]}"
        for cluster in capped:
            order = [msg.opcode for msg in sent if msg.dst == cluster and msg.opcode in (0, 1)]
            early = [index for index in range(len(order)) if order[:index + 1].count(1) > order[:index + 1].count(0)]
            assert not early, f"cluster {cluster} got {order}, a CreditGrant ahead of its Retry"
        for cluster in capped:
            await apb.write(REQUESTER_CFG + 4 * cluster, 0)


@pyuvm.test()
class AdmissionBackToBack(CycleTest):
    """Decisions in consecutive cycles see each other. Clusters 2 and 3
    share partition 2 with a cap of one shared tracker, and their reserved
    trackers wait behind a forward that is never answered. A CleanEvict of
    cluster 2 takes the shared tracker and one of cluster 3 in the next
    cycle is refused. Cluster 3 then spends its credit on a CreditReturn
    and sends a CleanEvict in the next cycle, which is accepted on the
    tracker that the CreditReturn freed. The slice is reset to end the
    test."""

    LINE = 0x4E800

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        reserved = env.build_config.reserved_per_requester
        answers, moved, snoops = [], [], []
        env.monitors["dat_out"].listeners.append(
            lambda cycle, msg: env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id)))
        env.monitors["rsp_out"].listeners.append(lambda cycle, msg: answers.append((count.at(cycle), msg)))
        env.monitors["req"].listeners.append(lambda cycle, msg: moved.append((count.at(cycle), msg)))
        env.monitors["snp"].listeners.append(lambda cycle, msg: snoops.append(msg))

        env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 1, self.LINE << 6))
        await env.cycles(100)
        for cluster in (2, 3):
            await apb.write(REQUESTER_CFG + 4 * cluster, 2)
        await apb.write(SHARED_CAP + 4 * 2, 1)
        for cluster in (2, 3):
            for index in range(reserved):
                env.req.put(ReqMsg(ReqOp.READ_SHARED, cluster, 0x10 + index, self.LINE << 6))
        await env.cycles(60)
        assert len(snoops) == 1 and not answers, f"snoops {snoops}, answers {answers}"

        first = ReqMsg(ReqOp.CLEAN_EVICT, 2, 0x20, 0x4E900 << 6)
        second = ReqMsg(ReqOp.CLEAN_EVICT, 3, 0x21, 0x4E901 << 6)
        env.req.put(first)
        env.req.put(second)
        await env.cycles(40)
        cycles = [cycle for cycle, msg in moved if msg in (first, second)]
        assert len(cycles) == 2 and cycles[1] == cycles[0] + 1, f"the two CleanEvicts moved in cycles {cycles}"
        replies = [(msg.dst, msg.opcode, msg.txn_id) for _, msg in answers]
        assert (2, RspOutOp.COMP, 0x20) in replies and (3, RspOutOp.RETRY, 0x21) in replies, \
            f"answers {replies}, the second CleanEvict finds the partition at its cap"

        for _ in range(400):
            if any(msg.opcode == RspOutOp.CREDIT_GRANT for _, msg in answers):
                break
            await RisingEdge(env.dut.clk)
        assert any(msg.opcode == RspOutOp.CREDIT_GRANT for _, msg in answers), "no CreditGrant for cluster 3"
        spend = ReqMsg(ReqOp.CREDIT_RETURN, 3, 0, 0, credited=1)
        third = ReqMsg(ReqOp.CLEAN_EVICT, 3, 0x22, 0x4E902 << 6)
        env.req.put(spend)
        env.req.put(third)
        await env.cycles(40)
        cycles = [cycle for cycle, msg in moved if msg in (spend, third)]
        assert len(cycles) == 2 and cycles[1] == cycles[0] + 1, f"CreditReturn and CleanEvict moved in {cycles}"
        replies = [(msg.dst, msg.opcode, msg.txn_id) for _, msg in answers]
        assert (3, RspOutOp.COMP, 0x22) in replies, \
            f"answers {replies[-3:]}, the CleanEvict after the CreditReturn finds its tracker freed"
        await env.clock_reset.reset(8)
        await env.wait_init()


@pyuvm.test()
class TraceBufferWraps(CycleTest):
    """One REQ record per cycle, each naming its own line. A capture of
    more than 4,096 records keeps the newest 4,096, or 4,095 and the pad,
    ending just before WRITE_INDEX. A capture with TRACE_PRE and TRACE_POST of 3,000 each,
    triggered by a register write after 3,500 records, freezes 3,000
    records after the trigger with the oldest pre-trigger records
    overwritten."""

    BUDGET = 40000
    BASE_LINE = 0x12_3456_7000 >> 6
    RECORDS = 4096

    async def body(self):
        env = self.env
        reader = TraceReader(env.apb)
        env.watchdog.add_progress(lambda: reader.accesses)
        await reader.set_filter(TraceFilter(types=1 << UNKNOWN_OPCODE))
        self.stream(env.req, lambda i: unknown_request(3, i, opcodes=1), 1 << 30)

        await reader.start()
        await env.cycles(5000)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(40)
        status = await reader.status()
        pad = (await reader.read_record(status["write_index"])).type == T_PAD
        valid = self.RECORDS - pad
        newest = await reader.read_record(status["write_index"] - 1)
        oldest = await reader.read_record(status["write_index"] - valid)
        self.logger.info("wrapped capture: %s, pad %s, oldest %s, newest %s", status, pad, oldest, newest)
        assert status["count"] == valid and not status["overflow"], f"status {status} with pad {pad}"
        assert newest.line - oldest.line + 1 == valid, f"oldest {oldest} and newest {newest}, {valid} records"

        await reader.start(pre=3000, post=3000)
        await env.cycles(3500)
        await reader.trigger()
        await env.cycles(3400)
        status = await reader.status()
        self.quiet_inputs()
        self.logger.info("triggered capture: %s", status)
        assert status["triggered"] and status["frozen"] and not status["running"], f"status {status}"
        assert status["count"] == self.RECORDS, f"RECORD_COUNT {status['count']}, 6,000 records written"
        assert status["write_index"] == (status["trigger_index"] + 3000) % self.RECORDS, f"status {status}"
        trigger = await reader.read_record(status["trigger_index"])
        before = await reader.read_record(status["trigger_index"] - 1)
        oldest = await reader.read_record(status["write_index"] - self.RECORDS)
        newest = await reader.read_record(status["write_index"] - 1)
        second = await reader.read_record(status["write_index"] + 1)
        self.logger.info("oldest %s, second oldest %s, newest %s", oldest, second, newest)
        assert trigger.line == before.line + 1, f"records {before} and {trigger} around the trigger"
        assert newest.line - trigger.line == 2999, f"trigger record {trigger}, newest {newest}"
        assert trigger.line - second.line == self.RECORDS - 3000 - 1, \
            f"second oldest {second}, trigger {trigger}: the oldest pre-trigger records are overwritten"
        assert oldest.type == UNKNOWN_OPCODE and oldest.line == second.line - 1, \
            f"record {oldest} at WRITE_INDEX with RECORD_COUNT 4096, the one before {second}"



@pyuvm.test()
class ActivityWindow(CycleTest):
    """With BURST_ALLOWANCE 0, cluster 6 is accepted once and nine clusters
    are accepted after it, so that each leads the system virtual time,
    which cluster 6 holds back while it is active. One probe from each of
    the nine, in consecutive cycles around the end of the window, finds the
    boundary. A request counts from the cycle after it
    moves to 32 cycles later, the system time follows the active set of the
    previous cycle, and the probe is decided three cycles after it moves
    with the times as they stood at the start of that cycle, so probes from
    32 cycles after the last request of cluster 6 on are accepted and the
    earlier ones are refused."""

    SLOWEST = 6
    FIRST_PROBE = 28
    BOUNDARY = 32

    async def body(self):
        env = self.env
        count = self.count
        apb = env.apb
        # nine probes keep RSP out free enough that every first Comp leaves before its probe is decided
        probes = [cluster for cluster in range(16) if cluster != self.SLOWEST][:9]
        moved, answers = {}, {}
        env.monitors["req"].listeners.append(
            lambda cycle, msg: moved.setdefault((msg.src, msg.txn_id, msg.opcode), count.at(cycle)))

        def answer(cycle, msg):
            answers[(msg.dst, msg.txn_id, msg.opcode)] = count.at(cycle)
            if msg.opcode == RspOutOp.CREDIT_GRANT:
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))

        env.monitors["rsp_out"].listeners.append(answer)
        await apb.write(0x0184, 0)
        await env.cycles(40)

        await env.req.send(ReqMsg(ReqOp.CLEAN_EVICT, self.SLOWEST, 1, 0x72000 << 6))
        last = moved[(self.SLOWEST, 1, ReqOp.CLEAN_EVICT)]
        await count.until(last + 6)
        for cluster in probes:
            env.req.put(ReqMsg(ReqOp.CLEAN_EVICT, cluster, 1, (0x72000 + cluster) << 6))
        await count.until(last + self.FIRST_PROBE - 2)
        for cluster in probes:
            env.req.put(ReqMsg(ReqOp.CLEAN_EVICT, cluster, 2, (0x72100 + cluster) << 6))
        await env.cycles(200)

        for cluster in probes:
            assert (cluster, 1, RspOutOp.COMP) in answers, f"cluster {cluster} not accepted at first"
        outcome = {}
        for cluster in probes:
            offset = moved[(cluster, 2, ReqOp.CLEAN_EVICT)] - last
            outcome[offset] = "refused" if (cluster, 2, RspOutOp.RETRY) in answers else "accepted"
        self.logger.info("probes by cycles after the last request of cluster %d: %s", self.SLOWEST,
                         dict(sorted(outcome.items())))
        assert min(outcome) < self.BOUNDARY <= max(outcome), f"probes do not span the boundary: {outcome}"
        wrong = {offset: result for offset, result in outcome.items()
                 if result != ("accepted" if offset >= self.BOUNDARY else "refused")}
        assert not wrong, f"probes {wrong} on the wrong side of {self.BOUNDARY} cycles: {outcome}"
        await apb.write(0x0184, 0xFFFF)


@pyuvm.test()
class AheadCreditWaits(CycleTest):
    """With BURST_ALLOWANCE 0, a cluster refused for running ahead of a
    slower active cluster gets its CreditGrant soon after a cycle in which
    REQ carried no message. While another cluster keeps REQ busy in every
    cycle, the grant waits until the slower cluster has been silent for the
    32 cycles of the activity window and the refused one is eligible."""

    SLOWEST = 6
    MARGIN = 5

    async def round(self, ahead, busy):
        env = self.env
        count = self.count
        self.grants.clear()
        slowest = ReqMsg(ReqOp.CLEAN_EVICT, self.SLOWEST, self.txn, (0x73000 + self.txn) << 6)
        await env.req.send(slowest)
        last = count.ended - 1
        await env.cycles(8)
        await env.req.send(ReqMsg(ReqOp.CLEAN_EVICT, ahead, self.txn, (0x73100 + self.txn) << 6))
        if busy:
            self.stream(env.req, lambda i: ReqMsg(ReqOp.CLEAN_EVICT, 7, (self.txn + i) & 0xFF,
                                                   (0x74000 + 64 * self.txn + i) << 6), 60)
        await count.until(last + 12)
        await env.req.send(ReqMsg(ReqOp.CLEAN_EVICT, ahead, self.txn + 1, (0x73200 + self.txn) << 6))
        await env.cycles(120)
        self.quiet_inputs()
        self.txn += 2
        assert self.grants.get(ahead), f"no CreditGrant for cluster {ahead}"
        return self.grants[ahead] - last

    async def body(self):
        env = self.env
        count = self.count
        self.txn = 1
        self.grants = {}

        def answer(cycle, msg):
            if msg.opcode == RspOutOp.CREDIT_GRANT:
                self.grants.setdefault(msg.dst, count.at(cycle))
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))

        env.monitors["rsp_out"].listeners.append(answer)
        await env.apb.write(0x0184, 0)
        await env.cycles(40)
        idle = await self.round(2, busy=False)
        busy = await self.round(3, busy=True)
        self.logger.info("CreditGrant %d cycles after the slowest cluster's message with REQ idle, %d with REQ "
                         "busy", idle, busy)
        assert idle <= 32 - self.MARGIN, f"grant {idle} cycles after, REQ was idle"
        assert busy >= 32, f"grant {busy} cycles after, while REQ was busy and the cluster ahead"
        await env.apb.write(0x0184, 0xFFFF)
