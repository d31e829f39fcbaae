import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp
from test_cycles import CycleTest, stray_data, stray_response, unknown_request
from test_io_race import IoRaceTest
from test_trace import TraceTest

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import RandomWorkload
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import ReqOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.protocol import atomic_apply
from mhn_tb.refmodel.trace import READ_DATA, READ_INDEX, TRACE_CTRL, TRACE_STATUS, TraceFilter
from mhn_tb.regs import IRQ_ENABLE, IRQ_STATUS, Irq

SEEDS = [5821]
EXTRA_SEEDS = {"IoWritesMeetAtomics": [5822, 5823]}

MEM_STATUS, MEM_ADDR_LO, MEM_ADDR_HI, MEM_INFO = 0x0420, 0x0424, 0x0428, 0x042C
PROTO_STATUS, PROTO_INFO, PROTO_ADDR_LO, PROTO_ADDR_HI = 0x0430, 0x0434, 0x0438, 0x043C
VALID, OVERFLOW = 1 << 0, 1 << 1
UNKNOWN_OPCODE_KIND = 4
STATUS_RUNNING = 1 << 0
RECORDS = 4096
LINE_BYTES = 64
SLVERR, DECERR = 2, 3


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
        proto = await apb.read(PROTO_STATUS)
        assert proto == VALID | 1 << 16, f"PROTO_STATUS {proto:#x} after one protocol error"

        # W1C lanes
        await self.raw_write(IRQ_STATUS, 0xFFFFFFFF, 0x2)
        status = await apb.read(IRQ_STATUS)
        assert status & Irq.PROTOCOL, f"IRQ_STATUS {status:#x}: a write with strobe 0x2 cleared bit 5 of lane 0"
        assert not status & Irq.TRACE_TRIGGERED, f"IRQ_STATUS {status:#x}: strobe 0x2 did not clear bit 8"
        await self.raw_write(PROTO_STATUS, 0xFFFFFFFF, 0xC)
        proto = await apb.read(PROTO_STATUS)
        assert proto == VALID | 1 << 16, f"PROTO_STATUS {proto:#x} after a write to the COUNT lanes only"
        await self.raw_write(PROTO_STATUS, 0xFFFFFFFF, 0x1)
        proto = await apb.read(PROTO_STATUS)
        assert proto == 0, f"PROTO_STATUS {proto:#x} after VALID was written 1 on lane 0"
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
        self.stream(env.req, lambda i: unknown_request(3, i), cycles)
        self.stream(env.rsp_in, stray_response, 2 * cycles)
        self.stream(env.dat_in, stray_data, cycles)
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


class ProbeTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.rng = random.Random(self.seed())

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))


@pyuvm.test()
class MemoryErrorsOnBothChannels(ProbeTest):
    """An I/O read of 16 lines whose memory reads all fail and an I/O write
    of 8 lines whose memory writes all fail run at once, so R and B errors
    reach the log in the same cycles while MEM_STATUS is read back to back.
    The log counts all 24, keeps the first one's details, the read beats of
    every line carry SLVERR and the write ends with SLVERR."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(24, 24), write_latency=(4, 4)))

    async def body(self):
        env = self.env
        apb = env.apb
        read_lines = self.lines(16, base=0x5A000)
        write_lines = self.lines(8, base=0x5A100)
        self.bench.init_lines(read_lines + write_lines)
        errors = []
        original = env.memory._event

        def record(event):
            if event.kind in ("r", "b") and event.resp in (SLVERR, DECERR):
                errors.append(event)
            original(event)

        env.memory._event = record
        for line in read_lines:
            env.memory.inject_error("r", line << 6, AxiResp.SLVERR, 1)
        for index, line in enumerate(write_lines):
            env.memory.inject_error("b", line << 6, AxiResp.DECERR if index % 2 else AxiResp.SLVERR, 1)

        polls = []
        running = [True]

        async def poll():
            while running[0]:
                polls.append(await apb.read(MEM_STATUS))

        poller = cocotb.start_soon(poll())
        reader = cocotb.start_soon(env.io.read(read_lines[0] << 6, 16 * LINE_BYTES, arid=3))
        await ClockCycles(env.dut.clk, 10)
        written = self.payload(8 * LINE_BYTES)
        writer = cocotb.start_soon(env.io.write(write_lines[0] << 6, written, awid=5))
        read = await reader
        write = await writer
        await self.bench.quiesce()
        running[0] = False
        await poller

        assert len(errors) == 24, f"{len(errors)} memory error responses seen, 24 set up"
        assert read.resp == AxiResp.SLVERR, f"RRESP {read.resp} on a burst whose every line failed"
        assert write.resp == AxiResp.SLVERR, f"BRESP {write.resp} on a burst whose every line failed"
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
class TraceReadoutUnderTraffic(TraceTest):
    """Capture runs on two lines while four clusters and the I/O port keep
    every line busy. The window reads 0 while capture runs. ENABLE is then
    written 0 with the traffic still running, and two readouts of the
    stopped buffer agree record for record with the same RECORD_COUNT and
    WRITE_INDEX, and an index outside the valid records reads 0. The capture
    starts and ends in mid-traffic, so it is not rebuilt by the three
    passes."""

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
        first_status, first = await reader.read_all()
        await ClockCycles(env.dut.clk, 100)
        second_status, second = await reader.read_all(last=64)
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
