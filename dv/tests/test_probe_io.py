import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiLockType, AxiProt, AxiResp
from cocotbext.axi.axi_master import AxiReadCmd, AxiWriteCmd
from test_cycles import APB_TRACE_WAIT, TRACE_BLOCK, CycleTest, unknown_request
from test_io_race import IoRaceTest
from test_trace import TraceTest

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import DatOp, ReqMsg, ReqOp, RspInMsg, RspInOp, RspOutOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.protocol import atomic_apply
from mhn_tb.refmodel.trace import (FILTER_AGENT, FILTER_PARTITION, FILTER_TYPE_LO, READ_DATA, READ_INDEX,
                                   SNAP_ENTRY, SNAP_STATUS, TRACE_CTRL, TRACE_DROPS, TRACE_POSITION, TRACE_POST,
                                   TRACE_PRE, TRACE_STATUS, TRACE_TIME, TraceFilter)
from mhn_tb.regs import IRQ_ENABLE, IRQ_STATUS, Irq

SEEDS = [5821]
EXTRA_SEEDS = {"IoWritesMeetAtomics": [5822, 5823]}

MEM_STATUS, MEM_ADDR_LO, MEM_ADDR_HI, MEM_INFO = 0x0420, 0x0424, 0x0428, 0x042C
PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI = 0x0430, 0x0434, 0x0438, 0x043C
VALID, OVERFLOW = 1 << 0, 1 << 1
UNKNOWN_OPCODE_KIND = 4
REQUESTER_CFG, SHARED_CAP = 0x0100, 0x0220
UNKNOWN_AMO_OP = 12
STATUS_RUNNING, STATUS_TRIGGERED, STATUS_FROZEN = 1 << 0, 1 << 1, 1 << 2
RECORDS = 4096
LINE_BYTES = 64
SLVERR, DECERR = 2, 3
RESERVED_BURST = 3
EVICT_DELAY = 20


@pyuvm.test()
class ApbStrobesOnControl(CycleTest):
    """Byte strobes and the low address bits on registers that act when
    written. A W1C write whose strobe leaves out a lane clears nothing in
    that lane, a log status write on the COUNT lanes only clears nothing,
    TRACE_CTRL written without lane 0 starts no capture, and a read at an
    address with bits 1:0 set returns the register's bytes."""

    BUDGET = 6000

    async def raw_write(self, address, value, strobe):
        """One APB write with every pwdata bit driven, including the lanes
        whose strobe is low, which the APB master would leave at 0."""
        dut = self.env.dut
        clk = dut.clk
        while self.env.apb.busy():
            await RisingEdge(clk)
        await RisingEdge(clk)
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = 1
        dut.apb_pwdata.value = value
        dut.apb_pstrb.value = strobe
        dut.apb_psel.value = 1
        await RisingEdge(clk)
        dut.apb_penable.value = 1
        await RisingEdge(clk)
        while not int(dut.apb_pready.value):
            await RisingEdge(clk)
        error = int(dut.apb_pslverr.value)
        dut.apb_penable.value = 0
        dut.apb_psel.value = 0
        dut.apb_pstrb.value = 0
        assert not error, f"PSLVERR on a write of {value:#x} with strobe {strobe:#x} to {address:#06x}"

    async def body(self):
        env = self.env
        apb = env.apb

        # protocol error and a register trigger set bits in lanes 0 and 1
        env.req.put(unknown_request(3, 5))
        await apb.write(TRACE_CTRL, 1)
        await apb.write(TRACE_CTRL, 1 | 2)
        await env.cycles(40)
        both = Irq.PROTOCOL | Irq.TRACE_TRIGGERED
        status = await apb.read(IRQ_STATUS)
        assert status & both == both, f"IRQ_STATUS {status:#x} after a protocol error and a trigger"
        protocol_status = await apb.read(PROTO_STATUS)
        assert protocol_status == VALID | 1 << 16, f"PROTO_STATUS {protocol_status:#x} after one protocol error"

        # W1C lanes
        await self.raw_write(IRQ_STATUS, 0xFFFFFFFF, 0x2)
        status = await apb.read(IRQ_STATUS)
        assert status & Irq.PROTOCOL, f"IRQ_STATUS {status:#x}: a write with strobe 0x2 cleared bit 5 of lane 0"
        assert not status & Irq.TRACE_TRIGGERED, f"IRQ_STATUS {status:#x}: strobe 0x2 did not clear bit 8"
        await self.raw_write(PROTO_STATUS, 0xFFFFFFFF, 0xC)
        protocol_status = await apb.read(PROTO_STATUS)
        assert protocol_status == VALID | 1 << 16, \
            f"PROTO_STATUS {protocol_status:#x} after a write to the COUNT lanes only"
        await self.raw_write(PROTO_STATUS, 0xFFFFFFFF, 0x1)
        protocol_status = await apb.read(PROTO_STATUS)
        assert protocol_status == 0, f"PROTO_STATUS {protocol_status:#x} after VALID was written 1 on lane 0"
        await self.raw_write(IRQ_STATUS, 0xFFFFFFFF, 0x1)
        status = await apb.read(IRQ_STATUS)
        assert not status & Irq.PROTOCOL, f"IRQ_STATUS {status:#x}: PROTOCOL not cleared with strobe 0x1"

        # TRACE_CTRL without lane 0
        await apb.write(TRACE_CTRL, 0)
        await env.cycles(40)
        await self.raw_write(TRACE_CTRL, 0x3, 0x2)
        await env.cycles(4)
        running = await apb.read(TRACE_STATUS)
        assert not running & STATUS_RUNNING, f"TRACE_STATUS {running:#x}: capture started by a write without lane 0"
        await self.raw_write(TRACE_CTRL, 0x1, 0x1)
        await env.cycles(4)
        running = await apb.read(TRACE_STATUS)
        assert running & STATUS_RUNNING, f"TRACE_STATUS {running:#x}: lane 0 write of ENABLE started nothing"
        await apb.write(TRACE_CTRL, 0)

        # paddr[1:0] ignored on reads
        await apb.write(IRQ_ENABLE, 0x0000_0765)
        for low in (1, 2, 3):
            response = await apb.master.read(IRQ_ENABLE + low, 4 - low)
            got = int.from_bytes(bytes(response.data), "little")
            want = 0x0765 >> (8 * low)
            assert response.resp == AxiResp.OKAY and got == want, \
                f"IRQ_ENABLE read at offset +{low}: {got:#x} ({response.resp}), expected {want:#x}"
        await apb.write(IRQ_ENABLE, 0)
        await apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class RasClearMeetsErrors(CycleTest):
    """Four protocol errors in every cycle while software clears
    PROTO_STATUS. Errors keep coming in the cycle the clearing write takes
    effect, so VALID reads 1 afterwards, COUNT holds exactly the errors that
    arrived from about that cycle on, and the details are those of a REQ
    message sent around the clear, never of one sent long before it."""

    BUDGET = 12000

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        cycles = 1500
        sent = {}

        def note(cycle, msg):
            sent[msg.addr] = count.at(cycle)

        env.monitors["req"].listeners.append(note)
        self.protocol_errors(3, cycles)
        await env.cycles(300)

        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        done = count.last_access(PROTO_STATUS)["done"]
        await env.cycles(cycles)
        status = await apb.read(PROTO_STATUS)
        info = await apb.read(PROTO_INFO)
        addr = await apb.read(PROTO_ADDR_LO) | await apb.read(PROTO_ADDR_HI) << 32
        last = max(sent.values())
        assert status & VALID, f"PROTO_STATUS {status:#x}: VALID cleared while errors came in every cycle"
        assert info & 0x3F == UNKNOWN_OPCODE_KIND, f"PROTO_INFO {info:#x}: the first error after the clear is " \
                                                   "not the REQ error of its cycle"
        handshake = sent.get(addr)
        assert handshake is not None, f"PROTO_ADDR {addr:#x} names no REQ message that was sent"
        assert done - 8 <= handshake <= done + 2, \
            f"details of the REQ message of cycle {handshake}, the clear completed in cycle {done}"

        # a REQ error is logged about five cycles after its handshake and an RSP in or DAT in error about three
        low = 4 * len([c for c in sent.values() if c >= done + 2]) - 8
        high = 4 * len([c for c in sent.values() if c >= done - 8]) + 8
        got = status >> 16
        assert low <= got <= high, f"COUNT {got} after the clear, expected {low} to {high} ({last - done} cycles " \
                                   "of errors from the clear on)"
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class IrqWritesMeetErrors(CycleTest):
    """An unknown REQ opcode arrives from a few cycles before to a few cycles
    after a write of IRQ_ENABLE or a clearing write of IRQ_STATUS. irq
    follows the registered AND of both registers in every cycle: the enable
    acts two cycles after its access phase and the error six cycles after
    its handshake, and an error that sets PROTOCOL in the cycle the clear
    takes effect keeps it set."""

    BUDGET = 12000

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        handshakes = []
        env.monitors["req"].listeners.append(lambda cycle, msg: handshakes.append(count.at(cycle)))
        wrong = []
        met = set()

        async def error_near_write(delay, offset, value):
            env.req.put(unknown_request(4, delay))
            await env.cycles(delay)
            await apb.write(offset, value)
            done = count.last_access(offset)["done"]
            await count.until(done + 16)
            return handshakes[-1], done

        for delay in range(10):
            await apb.write(IRQ_ENABLE, 0)
            await apb.write(IRQ_STATUS, 0x7FF)
            await env.cycles(10)
            handshake, done = await error_near_write(delay, IRQ_ENABLE, Irq.PROTOCOL)
            rise = max(handshake + 6, done + 2)
            levels = [count.samples[c]["irq"] for c in range(done, done + 16)]
            wanted = [c >= rise for c in range(done, done + 16)]
            if levels != wanted:
                wrong.append(f"enable written in cycle {done}, error in cycle {handshake}: irq {levels}")

        for delay in range(10):
            await apb.write(IRQ_STATUS, 0x7FF)
            env.req.put(unknown_request(4, 100 + delay))
            await env.cycles(20)
            assert await apb.read(IRQ_STATUS) & Irq.PROTOCOL
            handshake, done = await error_near_write(delay, IRQ_STATUS, Irq.PROTOCOL)
            kept = handshake + 5 >= done + 1
            met.add(handshake + 5 - (done + 1))
            levels = [count.samples[c]["irq"] for c in range(done, done + 16)]
            wanted = [c <= done + 1 or (kept and c >= handshake + 6) for c in range(done, done + 16)]
            if levels != wanted:
                wrong.append(f"clear written in cycle {done}, error in cycle {handshake}: irq {levels}")

        await apb.write(IRQ_ENABLE, 0)
        await apb.write(IRQ_STATUS, 0x7FF)
        assert 0 in met, f"no error set PROTOCOL in the cycle of the clear (offsets {sorted(met)})"
        assert not wrong, "; ".join(wrong[:4])


@pyuvm.test()
class TraceControlRewrites(CycleTest):
    """TRACE_CTRL written again while it already holds the value. ENABLE
    written 1 while capture runs does not restart it, and written 1 again
    after the freeze changes nothing. TRIGGER written after the trace has
    triggered and frozen moves no index and sets no status bit. Only 0 and
    then 1 starts a new capture."""

    BUDGET = 8000

    async def state(self):
        apb = self.env.apb
        return (await apb.read(TRACE_STATUS), await apb.read(TRACE_POSITION), await apb.read(TRACE_DROPS))

    async def body(self):
        env = self.env
        apb = env.apb
        self.stream(env.req, lambda i: unknown_request(5, i), 1000)
        await apb.write(TRACE_PRE, 16)
        await apb.write(TRACE_POST, 40)
        await apb.write(TRACE_CTRL, 1)
        await env.cycles(100)

        before = (await apb.read(TRACE_STATUS)) >> 16 & 0x1FFF
        await apb.write(TRACE_CTRL, 1)
        after = (await apb.read(TRACE_STATUS)) >> 16 & 0x1FFF
        assert before >= 90 and after >= before, \
            f"RECORD_COUNT {before} before and {after} after ENABLE was written 1 again while capture ran"

        await apb.write(TRACE_CTRL, 1 | 2)
        await env.cycles(80)
        frozen = await self.state()
        assert frozen[0] & (STATUS_TRIGGERED | STATUS_FROZEN) == STATUS_TRIGGERED | STATUS_FROZEN, \
            f"TRACE_STATUS {frozen[0]:#x} after a register trigger with TRACE_POST 40"
        await apb.write(IRQ_STATUS, Irq.TRACE_TRIGGERED | Irq.TRACE_FROZEN)

        await apb.write(TRACE_CTRL, 1)
        await env.cycles(20)
        again = await self.state()
        assert again == frozen, f"ENABLE written 1 on a frozen trace: status, position and drops {again}, " \
                                f"before {frozen}"
        await apb.write(TRACE_CTRL, 1 | 2)
        await env.cycles(20)
        again = await self.state()
        assert again == frozen, f"TRIGGER written on a frozen trace: status, position and drops {again}, " \
                                f"before {frozen}"
        irq = await apb.read(IRQ_STATUS)
        assert not irq & (Irq.TRACE_TRIGGERED | Irq.TRACE_FROZEN), \
            f"IRQ_STATUS {irq:#x} after TRIGGER and ENABLE were written on a frozen trace"

        await apb.write(TRACE_CTRL, 0)
        await apb.write(TRACE_CTRL, 1)
        restarted = await apb.read(TRACE_STATUS)
        assert restarted & STATUS_RUNNING and not restarted & (STATUS_TRIGGERED | STATUS_FROZEN), \
            f"TRACE_STATUS {restarted:#x} after ENABLE was written 0 and then 1"
        assert restarted >> 16 & 0x1FFF < 20, f"RECORD_COUNT {restarted >> 16 & 0x1FFF} just after a restart"
        await apb.write(TRACE_CTRL, 0)
        await env.cycles(1000)
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class CreditedUnknownAtomic(CycleTest):
    """Cluster 1 sits in a partition with a shared cap of 0 and holds its
    reserved trackers on ReadShareds whose CompAck is kept back. A third
    request is refused, and the CompAck of one frees a tracker for the
    CreditGrant. The credited re-send is an Atomic with an unknown operation:
    it is dropped and logged, spends its credit and frees its tracker, so the
    next ReadShared of the cluster is accepted at once."""

    BUDGET = 6000

    async def answer(self, name, txn_id, opcode=None):
        for _ in range(400):
            for msg in self.seen[name]:
                if msg.dst == 1 and msg.txn_id == txn_id and (opcode is None or msg.opcode == opcode):
                    return msg
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"no {name} message for cluster 1 txn {txn_id:#x}")

    async def body(self):
        env = self.env
        apb = env.apb
        self.seen = {"rsp_out": [], "dat_out": []}
        for name, messages in self.seen.items():
            env.monitors[name].listeners.append(lambda cycle, msg, messages=messages: messages.append(msg))
        await apb.write(REQUESTER_CFG + 4 * 1, 3)
        await apb.write(SHARED_CAP + 4 * 3, 0)
        lines = [0x61000 + 7 * k for k in range(5)]

        held = []
        for index in range(env.build_config.reserved_per_requester):
            env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 0x10 + index, lines[index] << 6))
            held.append(await self.answer("dat_out", 0x10 + index))
        env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 0x12, lines[2] << 6))
        await self.answer("rsp_out", 0x12, RspOutOp.RETRY)

        env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, 1, held.pop(0).home_txn_id))
        for _ in range(400):
            if any(m.dst == 1 and m.opcode == RspOutOp.CREDIT_GRANT for m in self.seen["rsp_out"]):
                break
            await RisingEdge(env.dut.clk)
        else:
            raise AssertionError("no CreditGrant for cluster 1 after a reserved tracker freed")
        env.req.put(ReqMsg(ReqOp.ATOMIC, 1, 0x13, lines[3] << 6, credited=1, amo_op=UNKNOWN_AMO_OP, amo_size=1,
                           operand=5))
        await env.cycles(60)
        answered = [m for name in self.seen for m in self.seen[name] if m.dst == 1 and m.txn_id == 0x13]
        assert not answered, f"the dropped Atomic got {answered}"
        status = await apb.read(PROTO_STATUS)
        info = await apb.read(PROTO_INFO)
        want = UNKNOWN_OPCODE_KIND | 1 << 8 | int(ReqOp.ATOMIC) << 12 | 0x13 << 16
        assert status == VALID | 1 << 16 and info == want, \
            f"PROTO_STATUS {status:#x} and PROTO_INFO {info:#x}, expected {VALID | 1 << 16:#x} and {want:#x}"

        env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, 0x14, lines[4] << 6))
        for _ in range(400):
            replies = [m for name in self.seen for m in self.seen[name] if m.dst == 1 and m.txn_id == 0x14]
            if replies:
                break
            await RisingEdge(env.dut.clk)
        assert replies and replies[0].opcode == DatOp.DATA_E and replies[0] in self.seen["dat_out"], \
            f"the ReadShared after the dropped credited Atomic got {replies[:1]}, so its tracker was not freed"

        for grant in held + replies[:1]:
            env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, 1, grant.home_txn_id))
        await env.cycles(40)
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class TraceApbUnderFullCapture(CycleTest):
    """Four records in every cycle keep the staging FIFO full while software
    reads the trace status, position, time, window and snapshot registers
    and rewrites the filters, each write inserting a marker. Every access to
    the trace block completes within four wait states, and the window reads
    0."""

    BUDGET = 10000

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        cycles = 2500
        self.protocol_errors(7, cycles)
        await apb.write(TRACE_PRE, 4096)
        await apb.write(TRACE_POST, 4096)
        await apb.write(TRACE_CTRL, 1)
        await env.cycles(100)

        start = len(count.apb)
        reads = (TRACE_STATUS, TRACE_POSITION, TRACE_DROPS, TRACE_TIME, READ_DATA, READ_DATA + 16, SNAP_STATUS,
                 SNAP_ENTRY)
        writes = ((FILTER_AGENT, 0x7FFFF), (FILTER_TYPE_LO, 0xFFFFFFFF), (FILTER_PARTITION, 0xFF), (READ_INDEX, 7))
        window = []
        for round_index in range(40):
            for offset in reads:
                value = await apb.read(offset)
                if offset in (READ_DATA, READ_DATA + 16):
                    window.append(value)
            offset, value = writes[round_index % len(writes)]
            await apb.write(offset, value)
        drops = await apb.read(TRACE_DROPS)
        accesses = [a for a in count.apb[start:] if a["addr"] in TRACE_BLOCK]
        worst = max(a["done"] - a["setup"] - 1 for a in accesses)
        self.logger.info("%d trace block accesses under full capture, worst wait %d, %d drops", len(accesses),
                         worst, drops)
        assert drops, "the staging FIFO never filled"
        assert worst <= APB_TRACE_WAIT, f"a trace block access waited {worst} cycles"
        assert not any(window), "the window did not read 0 while capture ran"

        await apb.write(TRACE_CTRL, 0)
        await env.cycles(cycles)
        await apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, 0x7FF)


def merge_word(line_value, offset, data):
    width = 8 * len(data)
    value = int.from_bytes(data, "little")
    return line_value & ~(((1 << width) - 1) << (8 * offset)) | value << (8 * offset)


class ProbeTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.rng = random.Random(self.seed())

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))


@pyuvm.test()
class MemoryErrorsOnBothChannels(ProbeTest):
    """An I/O read of 16 lines whose memory reads all fail, and WriteBacks of
    8 modified lines whose memory writes all fail, are timed so that R and B
    errors reach the log in the same cycles while MEM_STATUS is read back to
    back. The log counts all 24 and keeps the first one's details, and the
    read beats of every line carry SLVERR."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(24, 24), write_latency=(4, 4)))

    async def body(self):
        env = self.env
        apb = env.apb
        bench = self.bench
        read_lines = self.lines(16, base=0x5A000)
        dirty_lines = self.lines(8, base=0x5A100)
        bench.init_lines(read_lines + dirty_lines)
        for cluster, line in enumerate(dirty_lines, start=1):
            await bench.store(cluster, line, 0xD1D1_0000 + cluster, offset=8)
        await bench.quiesce()

        errors = []
        original = env.memory._event

        def record(event):
            if event.kind in ("r", "b") and event.resp in (SLVERR, DECERR):
                errors.append(event)
            original(event)

        env.memory._event = record
        for line in read_lines:
            env.memory.inject_error("r", line << 6, AxiResp.SLVERR, 1)
        for index, line in enumerate(dirty_lines):
            env.memory.inject_error("b", line << 6, AxiResp.DECERR if index % 2 else AxiResp.SLVERR, 1)

        polls = []
        running = [True]

        async def poll():
            while running[0]:
                polls.append(await apb.read(MEM_STATUS))

        poller = cocotb.start_soon(poll())
        reader = cocotb.start_soon(env.io.read(read_lines[0] << 6, 16 * LINE_BYTES, arid=3))
        await ClockCycles(env.dut.clk, EVICT_DELAY)
        evictions = [bench.start(cluster, Op("evict", line)) for cluster, line in enumerate(dirty_lines, start=1)]
        read = await reader
        for done in evictions:
            await done.wait()
        await bench.quiesce()
        running[0] = False
        await poller

        shared = {event.cycle for event in errors if event.kind == "r"} & {e.cycle for e in errors if e.kind == "b"}
        self.logger.info("memory errors in cycles %s, R and B together in %d", sorted(e.cycle for e in errors),
                         len(shared))
        assert len(errors) == 24, f"{len(errors)} memory error responses seen, 24 set up"
        assert shared, "no cycle had an R and a B error"
        assert read.resp == AxiResp.SLVERR, f"RRESP {read.resp} on a burst whose every line failed"
        counts = [value >> 16 for value in polls]
        assert counts == sorted(counts), f"MEM_STATUS.COUNT went down while it was polled: {counts}"

        status = await apb.read(MEM_STATUS)
        assert status == VALID | OVERFLOW | 24 << 16, f"MEM_STATUS {status:#x}, expected 24 errors with OVERFLOW"
        first_cycle = min(event.cycle for event in errors)
        first = [event for event in errors if event.cycle <= first_cycle + 1]
        addr = await apb.read(MEM_ADDR_LO) | await apb.read(MEM_ADDR_HI) << 32
        info = await apb.read(MEM_INFO)
        match = [event for event in first if event.addr & ~63 == addr and event.resp == info & 3
                 and (event.kind == "b") == bool(info >> 4 & 1)]
        assert match, f"MEM details {addr:#x} {info:#x} are not the first error " \
                      f"({[(e.kind, hex(e.addr), e.resp) for e in first]})"
        irq = await apb.read(IRQ_STATUS)
        want = Irq.MEM_READ_ERROR | Irq.MEM_WRITE_ERROR
        assert irq & want == want, f"IRQ_STATUS {irq:#x}"
        await apb.write(MEM_STATUS, 0x7)
        await apb.write(IRQ_STATUS, 0x7FF)
        await self.finish()


@pyuvm.test()
class AtomicAddressLowBits(ProbeTest):
    """Atomics whose req_addr has bits below the operand size set. Those
    bits are ignored: the word is the naturally aligned one, at the first
    and the last word of the line, for both sizes and several operations."""

    async def body(self):
        bench = self.bench
        requester = 9
        low_bits = {}
        port = self.env.cluster(requester)
        send = port.send_req

        def misaligned(msg):
            if msg.opcode == ReqOp.ATOMIC:
                msg.addr |= low_bits.get(msg.addr >> 6, 0)
            send(msg)

        port.send_req = misaligned
        bench.cluster(requester).port.send_req = misaligned

        cases = [(0, 1, 1, 0), (56, 1, 7, 1), (60, 0, 3, 8), (0, 0, 2, 5), (24, 1, 5, 9), (44, 0, 1, 9)]
        lines = self.lines(len(cases), base=0x5B000, stride=3)
        bench.init_lines(lines)
        for line, (offset, size, low, code) in zip(lines, cases):
            width = 8 if size else 4
            low_bits[line] = low & (width - 1)
            base = self.env.memory.read_line(line << 6)
            old_word = base >> (8 * offset) & ((1 << (8 * width)) - 1)
            operand = self.rng.getrandbits(128)
            if code == 9:
                operand = (operand & ~((1 << (8 * width)) - 1)) | old_word
            old, error = await bench.atomic(requester, line, offset, code, operand, size=size)
            await bench.quiesce()
            case = f"op {code}, {8 * width}-bit at byte {offset} with address bits {low}"
            assert not error, f"{case}: error flag"
            assert old == old_word, f"{case}: AtomicData {old:#x}, expected {old_word:#x}"
            _, expected = atomic_apply(base, (line << 6) | offset, code, size, operand)
            got = self.env.memory.read_line(line << 6)
            assert got == expected, f"{case}: memory {got:#x}, expected {expected:#x}"
        await self.finish()


@pyuvm.test()
class ForwardNamesReusedTxnId(ProbeTest):
    """Cluster 7 answers an Atomic's Invalidate with a forced WriteBack and
    later sends a ReadShared of the same line with the WriteBack's txn_id,
    which is forwarded to the new owner. The forward's data target names the
    ReadShared, never the finished WriteBack."""

    async def body(self):
        bench = self.bench
        line = self.lines(1, base=0x5E000)[0]
        bench.init_lines([line])
        writebacks = []
        forwards = []

        def watch(cycle, msg):
            if msg.src == 7 and msg.opcode == ReqOp.WRITE_BACK:
                writebacks.append(msg.txn_id)

        self.env.monitors["req"].listeners.append(watch)
        self.env.monitors["snp"].listeners.append(lambda cycle, msg: forwards.append(msg) if msg.opcode else None)

        await bench.store(7, line, 0x0123_4567, offset=8)
        await bench.atomic(6, line, 0, 1, 3, size=1)
        await bench.quiesce()
        assert writebacks, "cluster 7 sent no WriteBack for the Atomic's Invalidate"
        await bench.load(4, line)
        await bench.quiesce()

        reused = writebacks[-1]
        cluster = bench.cluster(7)
        cluster.free_ids.remove(reused)
        cluster.free_ids.appendleft(reused)
        await bench.load(7, line)
        await bench.quiesce()
        assert any(msg.fwd_cluster == 7 and msg.fwd_txn_id == reused for msg in forwards), \
            f"no forward names cluster 7 txn {reused:#x}"
        await self.finish()


@pyuvm.test()
class IoWriteAtomicSweep(ProbeTest):
    """An I/O write of the 8 bytes of an Atomic's word starts from 14 cycles
    before the Atomic to the same cycle, one cycle at a time, on a line that
    cluster 3 holds in M, so both invalidate it and the second waits in the
    chain. The I/O path is longer, so the order turns over inside the sweep.
    Memory ends with one of the two orders, and the Atomic's old value is the
    one of that order."""

    async def body(self):
        bench = self.bench
        env = self.env
        offset = 24
        orders = {}
        for delay in range(-14, 1):
            line = 0x62000 + 5 * (delay + 14)
            bench.init_lines([line])
            await bench.store(3, line, 0x0BAD_F00D_0000_0000 | (delay & 0xFFFF), offset=offset)
            await bench.quiesce()
            held = bench.cluster(3).line(line).data
            written = self.payload(8)
            operand = self.rng.getrandbits(64)

            async def io_write():
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                response = await env.io.write((line << 6) + offset, written, awid=2)
                assert response.resp == AxiResp.OKAY, f"BRESP {response.resp}"

            async def atomic():
                if delay < 0:
                    await ClockCycles(env.dut.clk, -delay)
                return await bench.atomic(5, line, offset, 1, operand, size=1)

            writer = cocotb.start_soon(io_write())
            old, error = await atomic()
            await writer
            await bench.quiesce()

            assert not error, f"delay {delay}: AtomicData error flag"
            atomic_first = atomic_apply(held, (line << 6) | offset, 1, 1, operand)[1]
            atomic_first = merge_word(atomic_first, offset, written)
            write_first = merge_word(held, offset, written)
            write_first_old = write_first >> (8 * offset) & (1 << 64) - 1
            write_first = atomic_apply(write_first, (line << 6) | offset, 1, 1, operand)[1]
            got = env.memory.read_line(line << 6)
            held_old = held >> (8 * offset) & (1 << 64) - 1
            orders[delay] = "atomic" if got == atomic_first else "write"
            if got == atomic_first:
                assert old == held_old, f"delay {delay}: Atomic served first, old value {old:#x}, " \
                                        f"expected {held_old:#x}"
            else:
                assert got == write_first, f"delay {delay}: memory {got:#x} is neither order"
                assert old == write_first_old, f"delay {delay}: write served first, old value {old:#x}, " \
                                               f"expected {write_first_old:#x}"
        self.logger.info("first served by delay: %s", orders)
        assert set(orders.values()) == {"atomic", "write"}, f"the sweep served one order only: {orders}"
        await self.finish()


@pyuvm.test()
class IoReadMeetsReadShared(ProbeTest):
    """An I/O read of a line that clusters 2 and 3 share, and a ReadShared of
    it from cluster 5, start from 10 cycles apart with the read first to 10
    cycles apart with the ReadShared first, one cycle at a time, on a fresh
    line each. Both find the line in S and read memory, and their order is
    seen only in which memory read serves which. The sweep runs once on an
    idle line and once behind a ReadShared from cluster 6 that is still
    reading memory, so that both wait in the chain. Each returns the line as
    memory holds it, and the model must place both."""

    async def body(self):
        bench = self.bench
        env = self.env
        orders = {}
        for behind, delay in [(behind, delay) for behind in (False, True) for delay in range(-10, 11)]:
            line = 0x64000 + 5 * (delay + 10) + 0x200 * behind
            bench.init_lines([line])
            for cluster in (2, 3):
                await bench.load(cluster, line)
            await bench.quiesce()
            want = env.memory.read_line(line << 6)
            ahead = bench.start(6, Op("load", line)) if behind else None
            if behind:
                await self.until(lambda: any(txn.line == line and txn.state == "active"
                                             for txn in bench.model.by_key_all(6)),
                                 what="cluster 6's ReadShared at the home")

            async def io_read():
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                return await env.io.read(line << 6, LINE_BYTES, arid=delay & 7)

            async def read_shared():
                if delay < 0:
                    await ClockCycles(env.dut.clk, -delay)
                return await bench.load(5, line)

            reader = cocotb.start_soon(io_read())
            loaded = await read_shared()
            response = await reader
            if ahead is not None:
                await ahead.wait()
            await bench.quiesce()

            got = int.from_bytes(bytes(response.data), "little")
            case = f"{'behind a read, ' if behind else ''}delay {delay}"
            assert response.resp == AxiResp.OKAY and got == want, f"{case}: I/O read returned {got:#x}"
            assert loaded == want, f"{case}: cluster 5 loaded {loaded:#x}, memory holds {want:#x}"
            served = [txn for txn in bench.model.serial[line] if txn.kind in (Kind.READ_ONCE, Kind.READ_SHARED)
                      and (txn.is_io or txn.requester == 5)]
            assert len(served) == 2, f"{case}: the model placed {[txn.describe() for txn in served]}"
            orders[(behind, delay)] = "io" if served[0].is_io else "cluster"
        self.logger.info("first served by waiting and delay: %s", orders)
        await self.finish()


@pyuvm.test()
class IoSameIdReadsInOrder(ProbeTest):
    """Reads with one ARID: the first finds its line in M at cluster 3,
    whose snoops are held, and the later ones miss. No R beat of the later
    reads leaves before the first read's data, and each read returns its own
    line, the first one the owner's dirty data. A one-line read with another
    ARID, of a line that no cluster holds, meets no hazard, so it must not
    wait for the owner. All its beats must leave while the snoop is held, and
    its first beat within ACCEPT_BOUND, the memory read latency and
    STAGE_ALLOWANCE cycles of its AR handshake."""

    HOLD = 200
    # the interface bounds acceptance at 14 cycles from the line request's
    # first record, the memory answers after its read latency, and 40 cycles
    # are allowed for the stages the interface does not number (AR to the
    # line request, the memory read issue, the fill and the R register)
    ACCEPT_BOUND = 14
    STAGE_ALLOWANCE = 40

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(5, base=0x63000, stride=3)
        bench.init_lines(lines)
        await bench.store(3, lines[0], 0x5EED_0000_0000_0003, offset=16)
        await bench.quiesce()
        dirty = bench.cluster(3).line(lines[0]).data

        beats = []
        other_ar = []
        bench.message_hooks.append(
            lambda cycle, pending: beats.extend((cycle, beat["id"]) for beat in pending.get("s_r", ())))
        bench.message_hooks.append(
            lambda cycle, pending: other_ar.extend(cycle for beat in pending.get("s_ar", ()) if beat["id"] == 6))
        env.interconnect.hold("snp", 3)
        first = cocotb.start_soon(env.io.read(lines[0] << 6, 64, arid=5))
        await ClockCycles(env.dut.clk, 10)
        later = [cocotb.start_soon(env.io.read(line << 6, 64, arid=5)) for line in lines[1:3]]
        other = cocotb.start_soon(env.io.read(lines[3] << 6, 64, arid=6))
        await ClockCycles(env.dut.clk, self.HOLD)

        early = [cycle for cycle, axi_id in beats if axi_id == 5]
        assert not early, f"R beats of ARID 5 in cycles {early} while its first read waits for the owner"
        held_until = env.clock_reset.cycle
        passed = [cycle for cycle, axi_id in beats if axi_id == 6]
        bound = self.ACCEPT_BOUND + max(env.config.memory.read_latency) + self.STAGE_ALLOWANCE
        assert other_ar, "the ARID 6 read was not accepted on AR"
        assert len(passed) == 4, (f"ARID 6 returned {len(passed)} of its 4 beats in the {self.HOLD} cycles "
                                  f"that the owner of the ARID 5 line was held")
        latency = passed[0] - other_ar[0]
        assert latency <= bound, f"ARID 6 R began {latency} cycles after its AR, bound {bound}"
        self.logger.info("ARID 6 AR in cycle %d, R beats in cycles %s (%d cycles, bound %d), the owner's "
                         "snoop held until cycle %d", other_ar[0], passed, latency, bound, held_until)
        env.interconnect.release("snp", 3)

        response = await first
        got = int.from_bytes(bytes(response.data), "little")
        assert response.resp == AxiResp.OKAY and got == dirty, f"first read returned {got:#x}, owner held {dirty:#x}"
        for line, task in zip(lines[1:3], later):
            response = await task
            got = int.from_bytes(bytes(response.data), "little")
            want = env.memory.read_line(line << 6)
            assert response.resp == AxiResp.OKAY and got == want, f"read of line {line:#x} returned {got:#x}"
        response = await other
        got = int.from_bytes(bytes(response.data), "little")
        want = env.memory.read_line(lines[3] << 6)
        assert response.resp == AxiResp.OKAY and got == want, f"ARID 6 read returned {got:#x}"
        await self.finish()


@pyuvm.test()
class IoWritesMeetAtomics(IoRaceTest):
    """Clusters mostly run atomics on the lines that the I/O master reads
    and writes in part, so I/O writes and atomics meet in one line's chain
    and touch the same words. Every atomic's old value and every I/O read
    byte must have been newest in the golden history, and memory must end
    as the model has it."""

    mix = {"load": 20, "store": 10, "atomic": 55, "evict": 10, "silent": 5}
    cases = ["WriteUnique after Atomic", "Atomic after WriteUnique"]
    cycles = 1200

    def prepare(self):
        super().prepare()
        self.previous = {}
        self.bench.listeners.append(self._order)

    def _order(self, kind, cycle, txn):
        if kind != "retire" or txn.is_slot:
            return
        before = self.previous.get(txn.line)
        if before == Kind.ATOMIC and txn.kind == Kind.WRITE_UNIQUE:
            self.met["WriteUnique after Atomic"] += 1
        elif before == Kind.WRITE_UNIQUE and txn.kind == Kind.ATOMIC:
            self.met["Atomic after WriteUnique"] += 1
        self.previous[txn.line] = txn.kind


@pyuvm.test()
class IoLongBursts(ProbeTest):
    """A 256-beat INCR write of 4 KB and its read back, 64 line requests
    each, against the 16 data buffer lines that the I/O port may hold, with
    R and B ready paced. Three clusters hold lines inside the range in M, E
    and S. A second write with the same AWID follows at once, and the read
    must see both in order."""

    async def body(self):
        bench = self.bench
        env = self.env
        base = 0x5C000
        lines = self.lines(64, base=base)
        bench.init_lines(lines)
        await bench.store(2, lines[5], 0x1111_2222_3333_4444, offset=16)
        await bench.load(4, lines[40])
        await bench.load(6, lines[63])
        await bench.load(7, lines[63])
        await bench.quiesce()

        env.io.backpressure(r=Pacing(stall=0.3), b=Pacing(stall=0.3))
        first = self.payload(64 * LINE_BYTES)
        second = self.payload(96)
        second_addr = (lines[60] << 6) + 40
        writes = [cocotb.start_soon(env.io.write(base << 6, first, awid=9)),
                  cocotb.start_soon(env.io.write(second_addr, second, awid=9))]
        for write in writes:
            response = await write
            assert response.resp == AxiResp.OKAY, f"BRESP {response.resp}"
        read = await env.io.read(base << 6, 64 * LINE_BYTES, arid=4)
        env.io.backpressure()
        assert read.resp == AxiResp.OKAY, f"RRESP {read.resp}"

        image = bytearray(first)
        start = second_addr - (base << 6)
        image[start:start + len(second)] = second
        data = bytes(read.data)
        wrong = [index // LINE_BYTES for index in range(len(image)) if data[index] != image[index]]
        assert not wrong, f"4 KB read back differs in lines {sorted(set(wrong))[:8]}"
        for index, line in enumerate(lines):
            got = env.memory.read_line(line << 6)
            want = int.from_bytes(image[LINE_BYTES * index:LINE_BYTES * (index + 1)], "little")
            assert got == want, f"memory line {line:#x} is {got:#x}, expected {want:#x}"
        await self.finish()


@pyuvm.test()
class IoReservedBurstCode(ProbeTest):
    """Reads and writes with AxBURST 3, which the port treats as INCR:
    unaligned, crossing a line, and narrow. The commands go straight into
    the AXI master's queues, because its own calls accept only the three
    defined burst types."""

    async def command(self, channel, cmd):
        channel.in_flight_operations += 1
        channel._idle.clear()
        queue = channel.write_command_queue if isinstance(cmd, AxiWriteCmd) else channel.read_command_queue
        await queue.put(cmd)
        await cmd.event.wait()
        return cmd.event.data

    async def write(self, addr, data, size):
        cmd = AxiWriteCmd(addr, bytes(data), 6, RESERVED_BURST, size, AxiLockType.NORMAL, 0b0011,
                          AxiProt.NONSECURE, 0, 0, 0, 0, Event())
        return await self.command(self.env.io.master.write_if, cmd)

    async def read(self, addr, length, size):
        cmd = AxiReadCmd(addr, length, 7, RESERVED_BURST, size, AxiLockType.NORMAL, 0b0011,
                         AxiProt.NONSECURE, 0, 0, 0, Event())
        return await self.command(self.env.io.master.read_if, cmd)

    def prepare(self):
        super().prepare()
        self.bursts = []
        self.bench.message_hooks.append(
            lambda cycle, pending: self.bursts.extend(beat["burst"] for name in ("s_aw", "s_ar")
                                                      for beat in pending.get(name, ())))

    async def body(self):
        env = self.env
        lines = self.lines(4, base=0x5F000)
        self.bench.init_lines(lines)
        image = bytearray(b"".join(env.memory.read_line(line << 6).to_bytes(64, "little") for line in lines))
        base = lines[0] << 6

        for offset, length, size in ((20, 100, 4), (70, 24, 2), (130, 9, 0), (3, 61, 3)):
            data = self.payload(length)
            response = await self.write(base + offset, data, size)
            assert response.resp == AxiResp.OKAY, f"BRESP {response.resp} for AWBURST 3 at {offset}"
            image[offset:offset + length] = data
            await self.bench.quiesce()
            got = b"".join(env.memory.read_line(line << 6).to_bytes(64, "little") for line in lines)
            wrong = [index for index in range(len(image)) if got[index] != image[index]]
            assert not wrong, f"AWBURST 3 write of {length} bytes at offset {offset}, size {size}: memory " \
                              f"differs at bytes {wrong[:8]}"

        for offset, length, size in ((20, 100, 4), (60, 40, 1), (129, 5, 0)):
            response = await self.read(base + offset, length, size)
            assert response.resp == AxiResp.OKAY, f"RRESP {response.resp} for ARBURST 3 at {offset}"
            got = bytes(response.data)
            assert got == bytes(image[offset:offset + length]), \
                f"ARBURST 3 read of {length} bytes at offset {offset}, size {size} returned other bytes"
        assert len(self.bursts) >= 7 and set(self.bursts) == {RESERVED_BURST}, f"burst codes seen {self.bursts}"
        await self.finish()


@pyuvm.test()
class TraceReadoutUnderTraffic(TraceTest):
    """Capture runs on two lines while four clusters and the I/O port keep
    every line busy. The window reads 0 while capture runs. ENABLE is then
    written 0 with the traffic still running, and two readouts of the newest
    records of the stopped buffer agree record for record with the same
    RECORD_COUNT and WRITE_INDEX, and an index outside the valid records
    reads 0. The capture starts and ends in mid-traffic, so it is not
    rebuilt by the three passes."""

    def prepare(self):
        self.bench.io_enabled = True

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(8, base=0x5D000, stride=7)
        traced = lines[:2]
        bench.init_lines(lines)
        running = [True]
        mix = {"load": 40, "store": 25, "atomic": 10, "evict": 15, "silent": 10}
        for cluster in bench.clusters[:4]:
            cluster.workload = RandomWorkload(cluster.rng, lines, mix=mix, depth=2, rate=0.2,
                                              stop=lambda: not running[0])
        trace_filter = TraceFilter(addr=traced[0], mask=((1 << 42) - 1) & ~(traced[0] ^ traced[1]))
        await self.start_capture(trace_filter)
        io = cocotb.start_soon(self.io_traffic(lines, 30, running))
        reader = self.reader

        await ClockCycles(env.dut.clk, 300)
        for index in (0, 1, 5):
            await reader.write(READ_INDEX, index)
            words = [await reader.read(READ_DATA + 4 * word) for word in range(5)]
            assert not any(words), f"window reads {[hex(w) for w in words]} for record {index} while capture runs"
        await ClockCycles(env.dut.clk, 300)

        self.bench.port_log = None
        await reader.stop()
        first_status, first = await reader.read_all(last=96)
        await ClockCycles(env.dut.clk, 100)
        second_status, second = await reader.read_all(last=48)
        running[0] = False
        await io

        self.logger.info("%d records, %d dropped", first_status["count"], first_status["drops"])
        assert first, "the capture holds no record"
        for key in ("count", "write_index", "drops", "overflow"):
            assert first_status[key] == second_status[key], \
                f"{key} moved from {first_status[key]} to {second_status[key]} after capture stopped"
        changed = [a.index for a, b in zip(first[-len(second):], second) if a != b]
        assert not changed, f"records {changed[:6]} changed between two readouts of a stopped capture"
        if first_status["count"] < RECORDS - 2:
            outside = (first_status["write_index"] + 2) % RECORDS
            await reader.write(READ_INDEX, outside)
            words = [await reader.read(READ_DATA + 4 * word) for word in range(5)]
            assert not any(words), f"record {outside}, outside the valid records, reads {[hex(w) for w in words]}"

        await self.finish(limit=40000)
