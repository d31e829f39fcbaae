import collections

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.env import MhnEnv, MhnTest, TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import DatInMsg, DatOp, ReqMsg, ReqOp, RspInMsg, RspInOp, RspOutOp, SnpOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel.trace import (FILTER_PARTITION, FILTER_TYPE_LO, T_ACCEPT, T_DAT_IN, T_IO_READ, T_IO_REFUSAL,
                                   T_IO_WRITE, T_MARKER, T_PAD, TRACE_CTRL, TRACE_DROPS, TRACE_STATUS, TRACE_TIME,
                                   TraceFilter, compare_with_ports)
from mhn_tb.regs import IRQ_ENABLE, IRQ_STATUS, STATUS, STATUS_INIT_DONE, Irq
from mhn_tb.tracereader import TraceReader

SEEDS = [7301]
TIMEOUT = 2400

PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI = 0x0430, 0x0434, 0x0438, 0x043C
MEM_STATUS = 0x0420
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


async def trigger_and_poll(reader, count):
    """Register trigger, then TRACE_STATUS reads until SNAPSHOT_BOUND cycles
    have passed and the snapshot. Returns the trigger cycle, the setup cycle
    and SNAP_VALID of every read, and the snapshot."""
    await reader.trigger()
    trigger = count.last_access(TRACE_CTRL)["done"] + 1
    polls = []
    while count.ended < trigger + SNAPSHOT_BOUND + 12:
        value = await reader.read(TRACE_STATUS)
        polls.append((count.apb[-1]["setup"], bool(value & 1 << 4)))
    return trigger, polls, await reader.snapshot()


def check_snap_valid(trigger, polls):
    late = [setup for setup, valid in polls if setup >= trigger + SNAPSHOT_BOUND and not valid]
    assert not late, f"SNAP_VALID 0 in an access from cycle {late[0]}, {late[0] - trigger} after the trigger"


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

    def protocol_errors(self, src, count):
        """Four protocol errors a cycle for about `count` cycles: an unknown REQ
        opcode from `src`, two stray RSP in messages and a stray DAT in beat."""
        env = self.env
        self.stream(env.req, lambda index: unknown_request(src, index), count)
        self.stream(env.rsp_in, stray_response, 2 * count)
        self.stream(env.dat_in, stray_data, count)

    def quiet_inputs(self):
        for source, supplier in self.suppliers:
            source.supplier = supplier

    def timed(self, channel):
        """Messages of one channel with the interface cycle of their handshake."""
        moved = []
        self.env.monitors[channel].listeners.append(lambda cycle, msg: moved.append((self.count.at(cycle), msg)))
        return moved

    def collect(self, channel):
        seen = []
        self.env.monitors[channel].listeners.append(lambda cycle, msg: seen.append(msg))
        return seen

    def acknowledge_grants(self):
        env = self.env
        env.monitors["dat_out"].listeners.append(
            lambda cycle, msg: env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id)))

    async def hold_io_partition(self, line, partition):
        """Puts the I/O port in a partition with a shared cap of 0 and
        forwards a ReadShared of line from cluster 2 to cluster 1, which does
        not answer. Returns the list that collects the snoops."""
        env = self.env
        snoops = self.collect("snp")
        self.acknowledge_grants()
        await env.apb.write(REQUESTER_CFG + 4 * 16, partition)
        await env.apb.write(SHARED_CAP + 4 * partition, 0)
        env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 1, line << 6))
        await env.cycles(100)
        env.req.put(ReqMsg(ReqOp.READ_SHARED, 2, 1, line << 6))
        await env.cycles(60)
        return snoops

    async def refuse_io_reads(self, reader, line, others):
        """Starts the capture, fills the I/O port's reserved trackers with
        reads of the held line and presents reads of others behind them."""
        env = self.env
        await reader.start()
        reserved = env.build_config.reserved_per_requester
        blocked = [cocotb.start_soon(env.io.read(line << 6, 8, arid=k)) for k in range(reserved)]
        await env.cycles(60)
        reads = [cocotb.start_soon(env.io.read(other << 6, 8, arid=0x10 + k)) for k, other in enumerate(others)]
        await env.cycles(200)
        return blocked, reads

    async def release_io_reads(self, reader, forward, tasks):
        """Answers the held forward, waits for the I/O reads and reads the capture back."""
        env = self.env
        env.rsp_in.put(RspInMsg(RspInOp.FWD_ACK_CLEAN, 1, forward.txn_id))
        env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, 2, forward.txn_id))
        for task in tasks:
            await task
        await env.cycles(40)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(40)
        return await reader.read_all()


async def end_capture(test):
    """Closes the test's port log, stops its capture and reads the records back."""
    end = test.env.clock_reset.cycle
    log = test.bench.port_log
    test.bench.port_log = None
    await test.reader.stop()
    status, records = await test.reader.read_all()
    return end, log, status, records


class TraceBenchTest(BenchTest):

    def prepare(self):
        self.count = CycleCount(self.env)
        self.reader = TraceReader(self.env.apb, self.env.watchdog)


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
        self.protocol_errors(3, extra)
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
        self.protocol_errors(3, cycles)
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
class TraceTimestamps(TraceBenchTest):
    """Every in, out and memory record carries TRACE_TIME of its handshake,
    which counts cycles from cycle 0 after the release of reset, and the
    tracker accept record of an accepted REQ message is stamped exactly
    three cycles after the message moved."""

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
        end, log, status, records = await end_capture(self)
        assert not status["overflow"] and status["count"] == len(records)

        offset, problems = compare_with_ports(records, log, (start, end))
        assert not problems, f"trace against the ports: {problems[:4]}"
        wanted = -self.count.zero_edge - 1
        assert offset == wanted, f"records stamped {offset - wanted} cycles from the TRACE_TIME of their handshake"

        accepted = collections.Counter()
        for cycle, requester, _, reason in bench.model.admission.decisions:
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
        reader = TraceReader(env.apb, env.watchdog)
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
        reader = TraceReader(env.apb, env.watchdog)
        offered = collections.defaultdict(list)
        for name in ("req", "rsp_in", "dat_in"):
            env.monitors[name].listeners.append(
                lambda cycle, msg, name=name: offered[count.at(cycle)].append(self.tap_key(name, msg)))
        await reader.start()
        await env.cycles(10)
        limit = self.BURST + 60
        self.protocol_errors(3, limit)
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
    REQ keeps taking them until 16 Retries wait, with one more when a Retry
    is already presented, and then holds req_ready low until RSP out moves
    again. Every refused request gets its Retry and, once the trackers
    free, its CreditGrant."""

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
        assert len(taken) in (16, 17), f"REQ held after {len(taken)} refused requests, the Retry queue holds 16 " \
            "and one more Retry can be presented"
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
class SnapshotCycles(TraceBenchTest):
    """A register trigger while a ReadExclusive waits for an InvAck and
    every other cluster waits behind it on the line: SNAP_VALID reads 1 in
    every access that starts 80 cycles or more after the trigger."""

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

        trigger, polls, snapshot = await trigger_and_poll(self.reader, count)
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
        check_snap_valid(trigger, polls)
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
        self.acknowledge_grants()
        env.monitors["rsp_out"].listeners.append(
            lambda cycle, msg: retries.append(msg) if msg.opcode == RspOutOp.RETRY else None)
        forwards = self.collect("snp")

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
        trigger, polls, snapshot = await trigger_and_poll(reader, count)

        first = next((setup for setup, valid in polls if valid), None)
        holders = 1 + waiters - len(retries)
        self.logger.info("SNAP_VALID first read by an access from cycle %s, trigger in cycle %d, %d entries, "
                         "%d refused", first, trigger, snapshot["entries"], len(retries))
        assert snapshot["matches"] == holders and snapshot["entries"] == holders, \
            f"MATCHES {snapshot['matches']}, ENTRIES {snapshot['entries']}, {holders} trackers hold the line"
        assert snapshot["dir_hit"] and snapshot["state"] == 1 and snapshot["presence"] == 0b110, \
            f"SNAP_DIR state {snapshot['state']} presence {snapshot['presence']:#x}, the lookup left S(1, 2)"
        check_snap_valid(trigger, polls)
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
    that access phase and 5 after it. Admission sees the register one cycle
    later, so each tracker accept record, three cycles after its REQ,
    carries the register of the cycle before its own. Around the write the
    cluster also sends DAT in with home txn_id 0xFF in every cycle, whose
    records take the cluster's partition register in their handshake cycle
    and so change in the same cycle as the REQ records."""

    BUDGET = 30000

    async def body(self):
        env = self.env
        count = self.count
        reader = TraceReader(env.apb, env.watchdog)
        types = 1 << ReqOp.CLEAN_EVICT | 1 << T_ACCEPT | 1 << T_DAT_IN
        await reader.set_filter(TraceFilter(types=types))
        await reader.start()
        self.stream(env.req, lambda i: ReqMsg(ReqOp.CLEAN_EVICT, 3, i & 0xFF, (0x70000 + i) << 6), 1 << 30)
        await env.cycles(40)
        # three records a cycle outrun the drain, so DAT in runs only around the write
        self.stream(env.dat_in, lambda i: DatInMsg(3, 0xFF, i), 1 << 30)
        await env.apb.write(REQUESTER_CFG + 4 * 3, 5)
        moved = count.last_access(REQUESTER_CFG + 4 * 3)["done"]
        await env.cycles(12)
        env.dat_in.supplier = dict(self.suppliers)[env.dat_in]
        await env.cycles(28)
        self.quiet_inputs()
        await env.cycles(20)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(20)
        dropped = await reader.read(TRACE_DROPS)
        _, records = await reader.read_all()
        requests = [r for r in records if r.type == ReqOp.CLEAN_EVICT]
        accepts = [r for r in records if r.type == T_ACCEPT]
        data = [r for r in records if r.type == T_DAT_IN]
        assert dropped == 0, f"{dropped} records dropped"
        assert len(requests) > 60 and len(accepts) > 60, f"{len(requests)} REQ and {len(accepts)} accept records"
        assert any(r.time == moved for r in data) and any(r.time == moved + 1 for r in data), \
            f"no DAT in record in cycle {moved} or {moved + 1}: {sorted(r.time for r in data)}"
        wrong = [r for r in requests + data if r.partition != (5 if r.time > moved else 0)]
        wrong += [r for r in accepts if r.partition != (5 if r.time > moved + 1 else 0)]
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
        reserved = env.build_config.reserved_per_requester
        self.acknowledge_grants()
        answers = self.timed("rsp_out")
        moved = self.timed("req")
        snoops = self.collect("snp")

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
        reader = TraceReader(env.apb, env.watchdog)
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


RETRY_ALONE = 5
RETRY_BOUND = 52
WBPULL_ALONE = 5
WBPULL_BOUND = 52
CREDIT_AFTER_RETRY = 3
CREDIT_AFTER_RETRY_BOUND = 50


class CappedRequesterTest(CycleTest):
    """Cluster 1 sits in partition 1 with a shared cap of 0, so once its
    reserved trackers are held by ReadShareds whose CompAck is kept back,
    each further request of it is refused."""

    CAPPED = 1

    def watch(self):
        self.moved = self.timed("req")
        self.answers = self.timed("rsp_out")
        self.granted = self.collect("dat_out")

    async def cap(self):
        await self.env.apb.write(REQUESTER_CFG + 4 * self.CAPPED, 1)
        await self.env.apb.write(SHARED_CAP + 4 * 1, 0)

    async def hold_reserved(self, lines):
        """ReadShareds that take every reserved tracker of the capped cluster.
        Returns the CompAcks that free them."""
        env = self.env
        before = len(self.granted)
        for index, line in enumerate(lines):
            env.req.put(ReqMsg(ReqOp.READ_SHARED, self.CAPPED, 0x80 + index, line << 6))
        for _ in range(400):
            if len(self.granted) - before == len(lines):
                break
            await RisingEdge(env.dut.clk)
        grants = self.granted[before:]
        assert len(grants) == len(lines), f"{len(grants)} grants for {len(lines)} ReadShareds"
        return [RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id) for msg in grants]

    def moved_cycle(self, msg):
        return next(cycle for cycle, other in self.moved if other == msg)

    def answer_to(self, msg, opcode, after=None):
        found = [cycle for cycle, other in self.answers if other.opcode == opcode and other.dst == msg.src
                 and (opcode == RspOutOp.CREDIT_GRANT or other.txn_id == msg.txn_id)
                 and (after is None or cycle > after)]
        return found[0] if found else None

    async def until_answer(self, msg, opcode, after=None, limit=2000):
        for _ in range(limit):
            if self.answer_to(msg, opcode, after) is not None:
                return self.answer_to(msg, opcode, after)
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"no {opcode.name} for {msg} within {limit} cycles")

    async def spend(self, msg):
        """Sends the refused request again with its credit and frees what it takes."""
        env = self.env
        before = len(self.granted)
        env.req.put(ReqMsg(msg.opcode, msg.src, msg.txn_id, msg.addr, credited=1))
        for _ in range(400):
            if len(self.granted) > before:
                break
            await RisingEdge(env.dut.clk)
        assert len(self.granted) > before, f"no grant for the credited re-send of {msg}"
        grant = self.granted[before]
        env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, grant.dst, grant.home_txn_id))


@pyuvm.test()
class RetryAndCreditCycles(CappedRequesterTest):
    """The Retry of a refused ReadShared moves on RSP out five cycles after
    the REQ handshake when RSP out carries nothing else. A Retry held on a
    stalled RSP out, for a cluster whose reserved tracker freed meanwhile,
    makes the cluster eligible from the next cycle, and its CreditGrant
    moves three cycles after the Retry."""

    async def body(self):
        env = self.env
        reserved = env.build_config.reserved_per_requester
        self.watch()
        await self.cap()

        # a Retry alone on RSP out
        compacks = await self.hold_reserved([0x4F000 + k for k in range(reserved)])
        await env.cycles(20)
        refused = ReqMsg(ReqOp.READ_SHARED, self.CAPPED, 0x10, 0x4F100 << 6)
        env.req.put(refused)
        retry = await self.until_answer(refused, RspOutOp.RETRY)
        sent = self.moved_cycle(refused)
        self.logger.info("Retry %d cycles after its ReadShared", retry - sent)
        assert retry - sent == RETRY_ALONE, \
            f"Retry in cycle {retry}, {retry - sent} cycles after the ReadShared moved in cycle {sent}"
        for msg in compacks:
            env.rsp_in.put(msg)
        await self.until_answer(refused, RspOutOp.CREDIT_GRANT, after=retry)
        await self.spend(refused)
        await env.cycles(60)

        # the CreditGrant after a Retry that was held back
        compacks = await self.hold_reserved([0x4F200 + k for k in range(reserved)])
        await env.cycles(20)
        env.rsp_out.pacing = Pacing(stall=1.0)
        refused = ReqMsg(ReqOp.READ_SHARED, self.CAPPED, 0x11, 0x4F300 << 6)
        env.req.put(refused)
        await env.cycles(30)
        for msg in compacks:
            env.rsp_in.put(msg)
        await env.cycles(100)
        assert self.answer_to(refused, RspOutOp.RETRY) is None, "a Retry moved while RSP out was stalled"
        env.rsp_out.pacing = Pacing()
        retry = await self.until_answer(refused, RspOutOp.RETRY)
        grant = await self.until_answer(refused, RspOutOp.CREDIT_GRANT, after=retry)
        self.logger.info("CreditGrant %d cycles after the Retry", grant - retry)
        assert grant - retry == CREDIT_AFTER_RETRY, \
            f"CreditGrant in cycle {grant}, {grant - retry} cycles after the Retry in cycle {retry}"
        await self.spend(refused)
        await env.cycles(60)
        await env.apb.write(REQUESTER_CFG + 4 * self.CAPPED, 0)


@pyuvm.test()
class ForcedWbPullCycles(CycleTest):
    """Forced WriteBacks answer the Invalidates of I/O writes to lines that
    clusters hold in E. The WbPull of a lone one moves on RSP out five
    cycles after the WriteBack. With RSP out stalled, REQ takes WriteBacks
    until the WbPull queue of eight is full, plus one whose WbPull is
    already presented, and then holds req_ready low, while an I/O read still
    enters admission and completes. Once RSP out moves, every WbPull leaves
    within 52 cycles of its WriteBack, plus one cycle for each cycle in which
    RSP out was valid and not ready."""

    WATCHED = ("req_ready", "irq", "rsp_out_valid", "rsp_out_ready")
    QUEUE = 8
    OWNERS = 12
    BASE = 0x4F400

    async def body(self):
        env = self.env
        count = self.count
        pulls = []
        moved = self.timed("req")
        snoops = self.collect("snp")
        grants = self.collect("dat_out")

        def on_rsp_out(cycle, msg):
            if msg.opcode == RspOutOp.WB_PULL:
                pulls.append((count.at(cycle), msg))
                env.dat_in.put(DatInMsg(msg.dst, msg.home_txn_id, 0x5A5A0000 + msg.dst))

        env.monitors["rsp_out"].listeners.append(on_rsp_out)

        async def own(lines):
            """Cluster 2 + k takes line k in E."""
            before = len(grants)
            for k, line in enumerate(lines):
                env.req.put(ReqMsg(ReqOp.READ_SHARED, 2 + k, 0x01, line << 6))
            for _ in range(600):
                if len(grants) - before == len(lines):
                    break
                await RisingEdge(env.dut.clk)
            assert len(grants) - before == len(lines), "ReadShareds of the owners not granted"
            for msg in grants[before:]:
                assert msg.opcode == DatOp.DATA_E, f"grant {msg} on a line that was I"
                env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id))
            await env.cycles(40)

        async def invalidated(lines):
            before = len(snoops)
            write = cocotb.start_soon(env.io.write(lines[0] << 6, bytes(range(64)) * len(lines), awid=3))
            for _ in range(600):
                if len(snoops) - before == len(lines):
                    break
                await RisingEdge(env.dut.clk)
            sent = [(msg.opcode, msg.targets, msg.addr >> 6) for msg in snoops[before:]]
            wanted = [(SnpOp.INVALIDATE, 1 << (2 + k), line) for k, line in enumerate(lines)]
            assert sorted(sent) == sorted(wanted), f"snoops {sent}, expected {wanted}"
            return write

        def writeback(k, line):
            return ReqMsg(ReqOp.WRITE_BACK, 2 + k, 0x40 + k, line << 6)

        # a lone forced WriteBack
        line = self.BASE
        await own([line])
        write = await invalidated([line])
        lone = writeback(0, line)
        env.req.put(lone)
        await env.cycles(60)
        sent = next(cycle for cycle, msg in moved if msg == lone)
        assert len(pulls) == 1 and pulls[0][1].inv_valid, f"WbPulls {pulls}"
        self.logger.info("WbPull %d cycles after its forced WriteBack", pulls[0][0] - sent)
        assert pulls[0][0] - sent == WBPULL_ALONE, \
            f"WbPull in cycle {pulls[0][0]}, {pulls[0][0] - sent} cycles after the WriteBack in cycle {sent}"
        response = await write
        assert response.resp == 0, f"I/O write ended with BRESP {response.resp}"

        # a full WbPull queue
        lines = [self.BASE + 0x40 + k for k in range(self.OWNERS)]
        await own(lines)
        write = await invalidated(lines)
        pulls.clear()
        env.rsp_out.pacing = Pacing(stall=1.0)
        await env.cycles(4)
        backs = [writeback(k, line) for k, line in enumerate(lines)]
        for msg in backs:
            env.req.put(msg)
        await env.cycles(100)
        taken = [(cycle, msg) for cycle, msg in moved if msg in backs]
        last = taken[-1][0]
        held = [cycle for cycle in range(last + 1, count.ended) if count.samples[cycle]["req_ready"]]
        self.logger.info("REQ took %d forced WriteBacks with RSP out stalled", len(taken))
        assert not pulls, "a WbPull moved while RSP out was stalled"
        assert len(taken) in (self.QUEUE, self.QUEUE + 1), \
            f"REQ took {len(taken)} forced WriteBacks with RSP out stalled, the WbPull queue holds {self.QUEUE}"
        assert not held, f"req_ready high in cycle {held[0]} with the WbPull queue full"
        env.memory.write_line((self.BASE + 0x80) << 6, 0x77)
        read = cocotb.start_soon(env.io.read((self.BASE + 0x80) << 6, 8, arid=5))
        for _ in range(400):
            if read.done():
                break
            await RisingEdge(env.dut.clk)
        assert read.done(), "an I/O read did not enter admission while REQ was held for the WbPull queue"
        assert bytes(read.result().data) == (0x77).to_bytes(8, "little"), "I/O read data"
        assert not pulls and not [c for c in range(last + 1, count.ended) if count.samples[c]["req_ready"]], \
            "RSP out or REQ moved during the I/O read"

        env.rsp_out.pacing = Pacing()
        for _ in range(600):
            if len(pulls) == len(backs):
                break
            await RisingEdge(env.dut.clk)
        await env.cycles(4)
        assert len(pulls) == len(backs), f"{len(pulls)} WbPulls for {len(backs)} forced WriteBacks"
        for msg in backs:
            sent = next(cycle for cycle, other in moved if other == msg)
            pulled = next(cycle for cycle, pull in pulls if pull.dst == msg.src and pull.txn_id == msg.txn_id)
            stalled = sum(1 for cycle in range(sent, pulled)
                          if count.samples[cycle]["rsp_out_valid"] and not count.samples[cycle]["rsp_out_ready"])
            assert pulled - sent <= WBPULL_BOUND + stalled, \
                f"WbPull of cluster {msg.src} {pulled - sent} cycles after its WriteBack, {stalled} of them stalled"
        response = await write
        assert response.resp == 0, f"I/O write ended with BRESP {response.resp}"


@pyuvm.test()
class RetryBoundUnderLoad(CycleTest):
    """Clusters 1 to 3 sit in a partition with a shared cap of 0 and their
    reserved trackers wait for CompAcks that are kept back, so each of their
    requests is refused, while clusters 4 to 15 send CleanEvicts whose Comps
    compete for RSP out. RSP out is stalled for a while so that the Retry
    queue fills. Every Retry moves within 52 cycles of its REQ handshake,
    plus one cycle for each cycle in which RSP out was valid and not ready,
    and every REQ message gets exactly one answer. Cluster 0, alone in a
    capped partition of its own, is refused once during the stall and its
    reserved tracker is freed before RSP out moves again, so it is the only
    eligible requester from the cycle after its Retry, and its CreditGrant
    moves within 50 cycles of the Retry."""

    WATCHED = ("req_ready", "irq", "rsp_out_valid", "rsp_out_ready")
    CAPPED = (1, 2, 3)
    MEASURED = 0
    MESSAGES = 600

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        reserved = env.build_config.reserved_per_requester
        moved = self.timed("req")
        answers = self.timed("rsp_out")
        grants = self.collect("dat_out")
        env.monitors["rsp_out"].listeners.append(
            lambda cycle, msg: env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))
            if msg.opcode == RspOutOp.CREDIT_GRANT else None)
        for cluster in self.CAPPED:
            await apb.write(REQUESTER_CFG + 4 * cluster, 1)
        await apb.write(SHARED_CAP + 4 * 1, 0)
        await apb.write(REQUESTER_CFG + 4 * self.MEASURED, 2)
        await apb.write(SHARED_CAP + 4 * 2, 0)
        for cluster in self.CAPPED + (self.MEASURED,):
            for index in range(reserved):
                env.req.put(ReqMsg(ReqOp.READ_SHARED, cluster, 0xF0 + index, (0x4F800 + 4 * cluster + index) << 6))
        await env.cycles(200)
        assert len(grants) == (len(self.CAPPED) + 1) * reserved, f"{len(grants)} grants to the capped clusters"
        held = [RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id) for msg in grants if msg.dst != self.MEASURED]
        freed = [RspInMsg(RspInOp.COMP_ACK, msg.dst, msg.home_txn_id) for msg in grants if msg.dst == self.MEASURED]
        start = len(moved)

        def make(index):
            if index % 2:
                return ReqMsg(ReqOp.CLEAN_EVICT, 4 + (index // 2) % 12, (index // 24) & 0x7F, (0x50000 + index) << 6)
            cluster = self.CAPPED[(index // 2) % len(self.CAPPED)]
            return ReqMsg(ReqOp.READ_SHARED, cluster, (index // 6) & 0x7F, (0x51000 + index) << 6)

        env.rsp_out.pacing = Pacing(stall=1.0)
        self.stream(env.req, make, self.MESSAGES)
        await env.cycles(20)
        measured = ReqMsg(ReqOp.READ_SHARED, self.MEASURED, 0x10, 0x4FA00 << 6)
        env.req.put(measured)
        await env.cycles(20)
        for msg in freed:
            env.rsp_in.put(msg)
        await env.cycles(80)
        env.rsp_out.pacing = Pacing()
        for _ in range(4000):
            if len(moved) - start == self.MESSAGES + 2 and len(answers) >= self.MESSAGES + 2:
                break
            await RisingEdge(env.dut.clk)
        await env.cycles(60)
        self.quiet_inputs()

        sent = [(cycle, msg) for cycle, msg in moved[start:] if msg.opcode != ReqOp.CREDIT_RETURN]
        assert len(sent) == self.MESSAGES + 1, f"{len(sent)} of {self.MESSAGES + 1} REQ messages moved"
        retry = [cycle for cycle, msg in answers if msg.dst == self.MEASURED and msg.opcode == RspOutOp.RETRY]
        credit = [cycle for cycle, msg in answers if msg.dst == self.MEASURED and msg.opcode == RspOutOp.CREDIT_GRANT]
        assert len(retry) == 1 and len(credit) == 1, f"cluster {self.MEASURED}: Retries {retry}, CreditGrants {credit}"
        self.logger.info("CreditGrant of cluster %d %d cycles after its Retry", self.MEASURED, credit[0] - retry[0])
        assert 0 < credit[0] - retry[0] <= CREDIT_AFTER_RETRY_BOUND, \
            f"CreditGrant {credit[0] - retry[0]} cycles after its Retry"
        pending = collections.defaultdict(collections.deque)
        for cycle, msg in sent:
            pending[(msg.src, msg.txn_id)].append((cycle, msg))
        worst = 0
        for cycle, answer in answers:
            if answer.opcode not in (RspOutOp.RETRY, RspOutOp.COMP):
                continue
            queue = pending.get((answer.dst, answer.txn_id))
            assert queue, f"answer {answer} in cycle {cycle} to no REQ message"
            request_cycle, request = queue.popleft()
            wanted = (RspOutOp.RETRY,) if request.opcode == ReqOp.READ_SHARED else (RspOutOp.RETRY, RspOutOp.COMP)
            assert answer.opcode in wanted, f"{answer} for {request}"
            if answer.opcode == RspOutOp.RETRY:
                stalled = sum(1 for c in range(request_cycle, cycle)
                              if count.samples[c]["rsp_out_valid"] and not count.samples[c]["rsp_out_ready"])
                worst = max(worst, cycle - request_cycle - stalled)
                assert cycle - request_cycle <= RETRY_BOUND + stalled, \
                    f"Retry in cycle {cycle} for the REQ message of cycle {request_cycle}, {stalled} cycles stalled"
        left = [queue[0][1] for queue in pending.values() if queue]
        assert not left, f"{len(left)} REQ messages without an answer, first {left[0]}"
        self.logger.info("worst Retry %d cycles after its REQ message, not counting stalled cycles", worst)
        for msg in held:
            env.rsp_in.put(msg)
        await env.cycles(300)
        for cluster in self.CAPPED + (self.MEASURED,):
            await apb.write(REQUESTER_CFG + 4 * cluster, 0)


IRQ_REQ_ERROR = 6
IRQ_RSP_ERROR = 4
IRQ_MEMORY_ERROR = 5
MEMORY_QUEUE_EXTRA = 3


@pyuvm.test()
class IrqErrorCycles(CycleTest):
    """irq with every error bit enabled rises a fixed number of cycles after
    the handshake that carries the error: six after a REQ message with an
    unknown opcode or a credit it does not hold, four after an RSP in or DAT
    in message that nothing awaits, and five after a memory R or B response
    with SLVERR, or at most three more when other memory errors are queued
    ahead of it. IRQ_STATUS, read back to back meanwhile, shows the bit from
    one cycle earlier. Each error is cleared before the next."""

    WATCHED = ("req_ready", "irq", "m_axi_rvalid", "m_axi_rready", "m_axi_bvalid", "m_axi_bready")
    ERRORS = Irq.MEM_READ_ERROR | Irq.MEM_WRITE_ERROR | Irq.PROTOCOL

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        moved = {name: [] for name in ("req", "rsp_in", "dat_in")}
        for name, cycles in moved.items():
            env.monitors[name].listeners.append(lambda cycle, msg, cycles=cycles: cycles.append(count.at(cycle)))
        self.acknowledge_grants()
        await apb.write(IRQ_ENABLE, self.ERRORS)
        results = []

        async def measure(name, handshakes, send, wanted, extra=0):
            await self.clear()
            before = count.ended
            polls, polling = [], [True]

            async def poll():
                while polling[0]:
                    value = await apb.read(IRQ_STATUS)
                    polls.append((count.apb[-1]["setup"], count.apb[-1]["done"], bool(value & self.ERRORS)))

            poller = cocotb.start_soon(poll())
            await send()
            for _ in range(300):
                if [c for c in handshakes() if c > before]:
                    break
                await RisingEdge(env.dut.clk)
            await env.cycles(30)
            polling[0] = False
            await poller
            handshake = [c for c in handshakes() if c > before][0]
            rise = next((c for c in range(before, count.ended) if count.samples[c]["irq"]), None)
            assert rise is not None, f"{name}: irq never rose"
            results.append(f"{name} {rise - handshake}")
            assert wanted <= rise - handshake <= wanted + extra, \
                f"{name}: irq rose in cycle {rise}, {rise - handshake} cycles after the handshake in cycle " \
                f"{handshake}, expected {wanted}" + (f" to {wanted + extra}" if extra else "")

            # IRQ_STATUS is set one cycle ahead of irq. The interface does not
            # say in which cycle of its access a read samples the register, so
            # any cycle from setup to completion is allowed
            status = wanted - 1
            early = [done - handshake for setup, done, value in polls if value and done < handshake + status]
            late = [setup - handshake for setup, done, value in polls
                    if not value and setup >= handshake + status + extra]
            assert not early and not late, f"{name}: IRQ_STATUS read 1 at offsets {early} and 0 at offsets {late} " \
                f"from the handshake, expected 1 from offset {status}"

        def port(name):
            return lambda: moved[name]

        def memory(channel):
            return lambda: [c for c, sample in count.samples.items()
                            if sample[f"m_axi_{channel}valid"] and sample[f"m_axi_{channel}ready"]]

        async def put(source, msg):
            source.put(msg)

        await measure("unknown opcode", port("req"), lambda: put(env.req, unknown_request(4, 1)), IRQ_REQ_ERROR)
        await measure("credit not held", port("req"),
                      lambda: put(env.req, ReqMsg(ReqOp.CLEAN_EVICT, 5, 0x11, 0x52000 << 6, credited=1)),
                      IRQ_REQ_ERROR)
        await measure("stray RSP in", port("rsp_in"), lambda: put(env.rsp_in, stray_response(1)), IRQ_RSP_ERROR)
        await measure("stray DAT in", port("dat_in"), lambda: put(env.dat_in, stray_data(2)), IRQ_RSP_ERROR)

        line = 0x52100
        env.memory.inject_error("r", line << 6, AxiResp.SLVERR)
        await measure("memory R error", memory("r"),
                      lambda: put(env.req, ReqMsg(ReqOp.READ_SHARED, 6, 0x12, line << 6)), IRQ_MEMORY_ERROR)
        env.memory.inject_error("b", (line + 1) << 6, AxiResp.SLVERR)

        async def io_write():
            self.write = cocotb.start_soon(env.io.write((line + 1) << 6, bytes(64), awid=2))

        await measure("memory B error", memory("b"), io_write, IRQ_MEMORY_ERROR)
        response = await self.write
        assert response.resp == AxiResp.SLVERR, f"I/O write over a failed memory write ended with {response.resp}"
        self.logger.info("irq rise after the handshake: %s", ", ".join(results))
        await self.clear()
        await apb.write(IRQ_ENABLE, 0)

    async def clear(self):
        env = self.env
        for offset in (PROTO_STATUS, MEM_STATUS):
            await env.apb.write(offset, VALID | OVERFLOW)
        await env.apb.write(IRQ_STATUS, self.ERRORS)
        for _ in range(20):
            if not high(env.dut.irq):
                break
            await RisingEdge(env.dut.clk)
        assert not high(env.dut.irq), "irq still high after IRQ_STATUS was cleared"
        await env.cycles(4)


RETIRE_AFTER_COMPACK = 3


@pyuvm.test()
class RetirementCycles(CappedRequesterTest):
    """A transaction whose last condition is its CompAck retires three
    cycles after the CompAck moves on RSP in, and its tracker is available
    to admission from the next cycle. A REQ message is decided three cycles
    after it moves, so a request of the capped cluster, whose reserved
    trackers wait for their CompAcks, is refused when it moves in the cycle
    of a CompAck or earlier and accepted from the cycle after. The offset
    between the two handshakes is swept from three cycles before to three
    after."""

    async def body(self):
        env = self.env
        reserved = env.build_config.reserved_per_requester
        self.watch()
        await self.cap()
        seen = {}
        line = iter(range(0x52200, 0x53000))
        for index, lead in enumerate(range(-4, 5)):
            compacks = await self.hold_reserved([next(line) for _ in range(reserved)])
            await env.cycles(20)
            request = ReqMsg(ReqOp.READ_SHARED, self.CAPPED, 0x20 + index, next(line) << 6)
            before = len(self.granted)
            if lead >= 0:
                env.rsp_in.put(compacks[0])
                await env.cycles(lead)
                env.req.put(request)
            else:
                env.req.put(request)
                await env.cycles(-lead)
                env.rsp_in.put(compacks[0])
            for _ in range(1000):
                accepted = any(msg.dst == request.src and msg.txn_id == request.txn_id
                               for msg in self.granted[before:])
                refused = self.answer_to(request, RspOutOp.RETRY) is not None
                if accepted or refused:
                    break
                await RisingEdge(env.dut.clk)
            await env.cycles(10)
            freed = self.compack_cycle(compacks[0])
            offset = self.moved_cycle(request) - freed
            assert accepted != refused, f"ReadShared {offset} cycles after the CompAck: accepted {accepted}, " \
                f"refused {refused}"
            seen[offset] = accepted
            for msg in compacks[1:]:
                env.rsp_in.put(msg)
            if refused:
                await self.until_answer(request, RspOutOp.CREDIT_GRANT)
                await self.spend(request)
            else:
                grant = [msg for msg in self.granted[before:] if msg.dst == request.src][0]
                env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, grant.dst, grant.home_txn_id))
            await env.cycles(60)
        self.logger.info("accepted by offset from the CompAck: %s", dict(sorted(seen.items())))
        wrong = {offset: accepted for offset, accepted in seen.items()
                 if accepted != (offset + ACCEPT_DELAY > RETIRE_AFTER_COMPACK)}
        assert not wrong, f"ReadShareds accepted (True) or refused (False) at these offsets from the CompAck: {wrong}"
        assert any(seen.get(offset) is not None for offset in (0, 1)), f"offsets 0 and 1 not reached: {seen}"
        await env.apb.write(REQUESTER_CFG + 4 * self.CAPPED, 0)

    def compack_cycle(self, msg):
        return [cycle for cycle, other in self.rsp_in_moved if other == msg][-1]

    def watch(self):
        super().watch()
        self.rsp_in_moved = self.timed("rsp_in")


RUNNING_AFTER_STOP = 34
RUNNING_EARLIEST = 2


@pyuvm.test()
class TraceStopRunning(TraceBenchTest):
    """Capture with every record passing the filters under random traffic
    from all 16 clusters keeps the staging FIFO full. ENABLE is then written
    0, and TRACE_STATUS is read back to back: every read whose access starts
    34 cycles or more after the write takes effect shows RUNNING 0, and
    every read that completes within 2 cycles of it shows RUNNING 1. The
    stop is repeated on several restarts of the capture."""

    STOPS = 6

    async def body(self):
        env = self.env
        bench = self.bench
        count = self.count
        guard = cocotb.start_soon(budget(env.dut.clk, 40000, "TraceStopRunning"))
        lines = self.lines(64, base=0x53000)
        bench.init_lines(lines)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, lines, depth=4, rate=0.8, stop=lambda: not running[0])
        await self.reader.set_filter(TraceFilter())
        falls = []
        for _ in range(self.STOPS):
            await self.reader.start()
            await env.cycles(300)
            await self.reader.write(TRACE_CTRL, 0)
            effect = count.last_access(TRACE_CTRL)["done"] + 1
            polls = []
            while True:
                value = await self.reader.read(TRACE_STATUS)
                access = count.apb[-1]
                polls.append((access["setup"] - effect, access["done"] - effect, bool(value & 1)))
                if not value & 1 or access["setup"] > effect + 2 * RUNNING_AFTER_STOP:
                    break
            drops = await self.reader.read(TRACE_DROPS)
            late = [poll for poll in polls if poll[0] >= RUNNING_AFTER_STOP and poll[2]]
            early = [poll for poll in polls if poll[1] < RUNNING_EARLIEST and not poll[2]]
            first = next(poll for poll in polls if not poll[2]) if not polls[-1][2] else None
            falls.append((first[0], first[1]) if first else None)
            assert drops, "no record was dropped, so the FIFO was not full at the stop"
            assert not late, f"RUNNING 1 in a read from {late[0][0]} cycles after the stop took effect"
            assert not early, f"RUNNING 0 in a read done {early[0][1]} cycles after the stop took effect"
        running[0] = False
        self.logger.info("RUNNING first read 0 by reads from (setup, done) cycles after the stop: %s", falls)
        await self.finish()
        guard.cancel()


@pyuvm.test()
class IoRefusalOrder(CycleTest):
    """The I/O port sits in a partition with a shared cap of 0, and its
    reserved trackers hold ReadOnce requests that wait behind a ReadShared
    forwarded to an owner that does not answer yet. Further I/O reads are
    refused: the first refusal and at most three line requests that entered
    ingress before it was decided. Nothing new is presented until every
    refused line request has been presented again with its credit, in the
    order of the refusals, and each of those is accepted."""

    LINE = 0x53800
    IO_PARTITION = 7
    READS = 6

    async def body(self):
        env = self.env
        apb = env.apb
        snoops = await self.hold_io_partition(self.LINE, self.IO_PARTITION)
        assert [(msg.opcode, msg.targets) for msg in snoops] == [(SnpOp.FWD_SHARED, 1 << 1)], f"snoops {snoops}"
        forward = snoops[0]

        reader = TraceReader(apb)
        await reader.set_filter(TraceFilter(agents=1 << 16))
        others = [0x53900 + 2 * k for k in range(self.READS)]
        for line in others:
            env.memory.write_line(line << 6, line)
        blocked, reads = await self.refuse_io_reads(reader, self.LINE, others)
        assert not any(task.done() for task in reads), "an I/O read completed while no tracker was available"

        _, records = await self.release_io_reads(reader, forward, blocked + reads)
        for k, line in enumerate(others):
            data = bytes(reads[k].result().data)
            assert data == line.to_bytes(8, "little"), f"I/O read of line {line:#x} returned {data.hex()}"

        presented = [r for r in records if r.type in (T_IO_READ, T_IO_WRITE)]
        outcomes = [r for r in records if (r.type == T_ACCEPT and r.src == 16) or r.type == T_IO_REFUSAL]
        assert len(presented) == len(outcomes), f"{len(presented)} presentations, {len(outcomes)} outcomes"
        sequence = [(request.txn_id, request.line, outcome.type == T_IO_REFUSAL, request.time, outcome.time)
                    for request, outcome in zip(presented, outcomes)]
        self.logger.info("I/O presentations (ID, line, refused, entry, decision): %s",
                         [(i, hex(line), r, t, d) for i, line, r, t, d in sequence])
        episodes = 0
        index = 0
        while index < len(sequence):
            if not sequence[index][2]:
                index += 1
                continue
            decided = sequence[index][4]
            end = index + 1
            while end < len(sequence) and sequence[end][3] <= decided:
                assert sequence[end][2], f"presentation {end} entered at {sequence[end][3]}, before the refusal " \
                    f"decided at {decided}, and was not refused"
                end += 1
            refused = sequence[index:end]
            assert len(refused) <= 4, f"{len(refused) - 1} line requests refused in turn after the refusal at {decided}"
            again = sequence[end:end + len(refused)]
            assert [item[:2] for item in again] == [item[:2] for item in refused], \
                f"presented after the refusals {[item[:2] for item in refused]}: {[item[:2] for item in again]}"
            assert not any(item[2] for item in again), "a credited re-send was refused"
            episodes += 1
            index = end + len(refused)
        assert episodes, "no I/O line request was refused"
        await apb.write(REQUESTER_CFG + 4 * 16, 0)
