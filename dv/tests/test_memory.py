import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import E, M, Op, S
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import CLUSTERS
from mhn_tb.pacing import Pacing

SEEDS = [4507]

IRQ_STATUS = 0x0008
MEM_STATUS = 0x0420
MEM_ADDR_LO = 0x0424
MEM_ADDR_HI = 0x0428
MEM_INFO = 0x042C
MEM_READ_ERROR = 1 << 2
MEM_WRITE_ERROR = 1 << 3
POISON_FULL = 1 << 4
POISON_ENTRIES = 8
CHANNEL_R = 0
CHANNEL_B = 1
SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)


class MemoryTest(BenchTest):
    write_latency = (10, 30)

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(20, 40), write_latency=self.write_latency))

    def prepare(self):
        self.reads = []
        self.writes = []
        self.responses = []
        self.aw_line = {}
        self.in_flight = {}
        self.order_errors = []
        self.bench.message_hooks.append(self.observe)
        self.bench.check_every_cycle()

    def observe(self, cycle, pending):
        for beat in pending.get("m_ar", ()):
            line = beat["addr"] >> 6
            self.reads.append((cycle, line))
            if line in self.in_flight:
                self.order_errors.append(f"@{cycle}: read of line {line:#x} while the write from "
                                         f"{self.in_flight[line]} has no B")
        for beat in pending.get("m_aw", ()):
            line = beat["addr"] >> 6
            self.writes.append((cycle, line))
            if line in self.in_flight:
                self.order_errors.append(f"@{cycle}: second write of line {line:#x} while the write from "
                                         f"{self.in_flight[line]} has no B")
            self.in_flight[line] = cycle
            self.aw_line.setdefault(beat["id"], []).append(line)
        for beat in pending.get("m_b", ()):
            line = self.aw_line[beat["id"]].pop(0)
            self.in_flight.pop(line, None)
            self.responses.append((cycle, line, beat["resp"]))

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    def writes_of(self, line, since=0):
        return [cycle for cycle, written in self.writes if written == line and cycle >= since]

    def reads_of(self, line, since=0):
        return [cycle for cycle, read in self.reads if read == line and cycle >= since]

    def assert_ordered(self):
        assert not self.order_errors, self.order_errors[0]

    async def expect_log(self, line, resp, channel, count=1, overflow=False, lost=False):
        apb = self.env.apb
        status = await apb.read(MEM_STATUS)
        assert status & 1, f"MEM_STATUS {status:#x}: no memory error logged"
        assert status >> 16 == count, f"MEM_STATUS {status:#x}: count is not {count}"
        assert bool(status >> 1 & 1) == overflow and bool(status >> 2 & 1) == lost, f"MEM_STATUS {status:#x}"
        low = await apb.read(MEM_ADDR_LO)
        high = await apb.read(MEM_ADDR_HI)
        addr = high << 32 | low
        assert addr == line << 6, f"MEM_ADDR {addr:#x}, expected {line << 6:#x}"
        info = await apb.read(MEM_INFO)
        assert info & 3 == resp and info >> 4 & 1 == channel, \
            f"MEM_INFO {info:#x}, expected RESP {resp} CHANNEL {channel}"

    async def clear_log(self):
        await self.env.apb.write(MEM_STATUS, 0x7)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)

    async def fill(self, cluster, line, stamp):
        """Store to every word of the line, so that the cluster's copy is
        defined whatever its fill carried."""
        for offset in range(0, 64, 8):
            await self.bench.store(cluster, line, stamp << 8 | offset, offset=offset)


@pyuvm.test()
class ReadBehindWriteback(MemoryTest):
    """A ReadShared looks the line up while the WriteBack's memory write
    waits for a slow B. Its read is issued only after that B and returns the
    written line."""

    write_latency = (150, 150)

    def prepare(self):
        super().prepare()
        self.line = self.lines(1, base=0x40900)[0]
        self.bench.init_lines([self.line])

    async def body(self):
        bench = self.bench
        await bench.store(1, self.line, 0x5EED_0001, offset=24)
        mark = self.cycle
        await bench.evict(1, self.line)
        data = await bench.load(2, self.line)
        assert data >> 192 & 0xFFFF_FFFF == 0x5EED_0001, f"read {data:#x} lacks the written word"
        await self.finish()
        [written] = self.writes_of(self.line, mark)
        [read] = self.reads_of(self.line, mark)
        [done] = [cycle for cycle, line, _ in self.responses if line == self.line and cycle >= mark]
        assert read > done, f"read at {read}, write at {written}, its B at {done}"
        self.assert_ordered()


@pyuvm.test()
class SameLineWritesInOrder(MemoryTest):
    """The home copy of a dirty forward and a later WriteBack write one line
    with no read between them. The second write waits for the first's B, and
    memory ends with the second line."""

    write_latency = (120, 160)

    def prepare(self):
        super().prepare()
        self.line = self.lines(1, base=0x40940)[0]
        self.bench.init_lines([self.line])

    async def body(self):
        bench = self.bench
        await bench.store(1, self.line, 0x1111, offset=0)
        mark = self.cycle
        await bench.load(2, self.line)
        assert bench.cluster(1).state(self.line) == S and bench.cluster(2).state(self.line) == S
        await bench.store(2, self.line, 0x2222, offset=8)
        await bench.evict(2, self.line)
        await bench.atomic(3, self.line, 16, 1, 0x33)
        await self.finish()
        writes = self.writes_of(self.line, mark)
        assert len(writes) == 3, f"expected the home copy, the WriteBack and the Atomic, saw writes at {writes}"
        self.assert_ordered()
        final = self.env.memory.read_line(self.line << 6)
        assert final & 0xFFFF == 0x1111 and final >> 64 & 0xFFFF == 0x2222, f"memory holds {final:#x}"
        assert final == bench.golden.newest(self.line), "memory differs from the last value written"


class ReadError(MemoryTest):
    """The read of a miss ends with an error response. The requester gets
    the grant with dat_out_error and still acknowledges it, an Atomic on a
    failed read writes nothing, and a later good read carries no flag."""

    resp = SLVERR

    def prepare(self):
        super().prepare()
        self.line, self.other = self.lines(2, base=0x40980, stride=3)
        self.bench.init_lines([self.line, self.other])

    async def body(self):
        bench, memory = self.bench, self.env.memory
        memory.inject_error("r", self.line << 6, self.resp)
        await bench.load(3, self.line)
        record = bench.cluster(3).line(self.line)
        assert record.state == E and record.poisoned, "the failed read did not reach cluster 3 with the error flag"
        await self.expect_log(self.line, self.resp, CHANNEL_R)
        irq = await self.env.apb.read(IRQ_STATUS)
        assert irq & MEM_READ_ERROR and not irq & MEM_WRITE_ERROR, f"IRQ_STATUS {irq:#x}"

        await bench.evict(3, self.line)
        await bench.load(4, self.line)
        assert not bench.cluster(4).line(self.line).poisoned, "a good read after a failed one carries the flag"
        await bench.evict(4, self.line)

        before = memory.read_line(self.other << 6)
        mark = self.cycle
        memory.inject_error("r", self.other << 6, self.resp)
        old, error = await bench.atomic(5, self.other, 8, 1, 7)
        assert error, "AtomicData after a failed read has no error flag"
        await bench.quiesce()
        assert not self.writes_of(self.other, mark), "an Atomic whose read failed wrote memory"
        assert memory.read_line(self.other << 6) == before
        await self.expect_log(self.line, self.resp, CHANNEL_R, count=2, overflow=True)
        await self.finish()


@pyuvm.test()
class ReadErrorSlverr(ReadError):
    __doc__ = ReadError.__doc__


@pyuvm.test()
class ReadErrorDecerr(ReadError):
    __doc__ = ReadError.__doc__
    resp = DECERR


class WriteError(MemoryTest):
    """A WriteBack's write ends with an error response. The line enters the
    poison table, later reads and an Atomic get the error flag although
    memory answers OKAY, and a full-line write that succeeds takes it out."""

    resp = SLVERR

    def prepare(self):
        super().prepare()
        self.line = self.lines(1, base=0x409C0)[0]
        self.bench.init_lines([self.line])

    async def body(self):
        bench, memory = self.bench, self.env.memory
        await bench.store(1, self.line, 0xBAD0_0001, offset=40)
        memory.inject_error("b", self.line << 6, self.resp)
        await bench.evict(1, self.line)
        await bench.quiesce()
        await self.expect_log(self.line, self.resp, CHANNEL_B)
        irq = await self.env.apb.read(IRQ_STATUS)
        assert irq & MEM_WRITE_ERROR and not irq & POISON_FULL, f"IRQ_STATUS {irq:#x}"

        await bench.load(2, self.line)
        assert bench.cluster(2).line(self.line).poisoned, "a read of a poisoned line has no error flag"
        mark = self.cycle
        old, error = await bench.atomic(3, self.line, 0, 1, 1)
        assert error, "an Atomic on a poisoned line has no error flag"
        await bench.quiesce()
        assert not self.writes_of(self.line, mark), "an Atomic on a poisoned line wrote memory"
        await self.expect_log(self.line, self.resp, CHANNEL_B)

        # every word is stored, so the line is defined again after its write
        await self.fill(4, self.line, 0x44)
        assert bench.cluster(4).state(self.line) == M
        await bench.evict(4, self.line)
        await bench.load(5, self.line)
        assert not bench.cluster(5).line(self.line).poisoned, "a full-line write did not clear the poison"
        await self.expect_log(self.line, self.resp, CHANNEL_B)
        await self.finish()


@pyuvm.test()
class WriteErrorSlverr(WriteError):
    __doc__ = WriteError.__doc__


@pyuvm.test()
class WriteErrorDecerr(WriteError):
    __doc__ = WriteError.__doc__
    resp = DECERR


@pyuvm.test()
class PoisonTableOverflow(MemoryTest):
    """Nine lines fail their write. The first eight are poisoned; the ninth
    finds the table full, is logged as lost, and later reads of it are not
    flagged. A repeated failure of a poisoned line does not overflow."""

    def prepare(self):
        super().prepare()
        self.set_lines = self.lines(POISON_ENTRIES + 1, base=0x40A00, stride=7)
        self.bench.init_lines(self.set_lines)

    async def body(self):
        bench, memory, apb = self.bench, self.env.memory, self.env.apb
        for index, line in enumerate(self.set_lines):
            await bench.store(1 + index, line, 0xD00D_0000 + index, offset=16)
            memory.inject_error("b", line << 6, SLVERR)
            await bench.evict(1 + index, line)
            await bench.quiesce()
            irq = await apb.read(IRQ_STATUS)
            full = index == POISON_ENTRIES
            assert bool(irq & POISON_FULL) == full, f"IRQ_STATUS {irq:#x} after {index + 1} failed writes"
        await self.expect_log(self.set_lines[0], SLVERR, CHANNEL_B, count=POISON_ENTRIES + 1, overflow=True,
                              lost=True)

        # the lost line keeps the value memory had before the failed write
        lost = self.set_lines[-1]
        bench.golden.init_line(lost, memory.read_line(lost << 6))
        for index, line in enumerate(self.set_lines):
            await bench.load(10, line)
            poisoned = bench.cluster(10).line(line).poisoned
            assert poisoned == (line != lost), f"line {index}: read flagged {poisoned}"
            await bench.evict(10, line, silent=True)

        await self.clear_log()
        await bench.store(11, self.set_lines[0], 0xE, offset=0)
        memory.inject_error("b", self.set_lines[0] << 6, SLVERR)
        await bench.evict(11, self.set_lines[0])
        await bench.quiesce()
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEM_WRITE_ERROR and not irq & POISON_FULL, f"IRQ_STATUS {irq:#x}"
        await self.expect_log(self.set_lines[0], SLVERR, CHANNEL_B)
        await self.finish()


@pyuvm.test()
class PoisonedLinePartialWrite(MemoryTest):
    """I/O writes to a poisoned line. A partial write leaves it in the table,
    a partial write whose memory write fails ends with BRESP SLVERR, and a
    full-line write takes it out."""

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True
        self.line = self.lines(1, base=0x40A80)[0]
        self.bench.init_lines([self.line])

    async def io_write(self, offset, data):
        response = await self.env.io.write((self.line << 6) + offset, data, awid=2)
        await self.bench.quiesce()
        return response.resp

    async def body(self):
        bench, memory = self.bench, self.env.memory
        await bench.store(1, self.line, 0xAB, offset=8)
        memory.inject_error("b", self.line << 6, SLVERR)
        await bench.evict(1, self.line)
        await bench.quiesce()

        assert await self.io_write(0, bytes(range(16))) == AxiResp.OKAY
        await bench.load(2, self.line)
        assert bench.cluster(2).line(self.line).poisoned, "a partial write took the line out of the poison table"
        await bench.evict(2, self.line)

        memory.inject_error("b", self.line << 6, SLVERR)
        resp = await self.io_write(32, bytes(range(100, 108)))
        await self.expect_log(self.line, SLVERR, CHANNEL_B, count=2, overflow=True)
        assert resp == AxiResp.SLVERR, f"an I/O write whose memory write failed ended with BRESP {resp}"

        assert await self.io_write(0, bytes(range(200, 255)) + bytes(9)) == AxiResp.OKAY
        await bench.load(3, self.line)
        assert not bench.cluster(3).line(self.line).poisoned, "a full-line write did not clear the poison"
        await self.finish()


@pyuvm.test()
class ReadDataTakenWithDatOutHeld(MemoryTest):
    """DAT out is held from reset while ReadShared misses, one per cycle from
    clusters 0 to 15 in turn, fill from a memory that answers in 10 cycles.
    Each fill has a free data buffer line, so every R beat is taken while
    DAT out is still held, and each requester gets its line once it moves."""

    def configure(self):
        return TbConfig(dat_out=Pacing(stall=1.0),
                        memory=MemoryConfig(read_latency=(10, 10), write_latency=self.write_latency))

    def prepare(self):
        super().prepare()
        self.taken = 0
        self.bench.message_hooks.append(self.count_taken)

    def count_taken(self, cycle, pending):
        self.taken += len(pending.get("m_r", ()))

    async def body(self):
        bench, env = self.bench, self.env
        build = env.build_config

        # as many misses as the clusters' trackers hold at once, at most 40
        count = min(40, build.trackers - build.reserved_per_requester)
        lines = self.lines(count, base=0x40B00, stride=3)
        bench.init_lines(lines)
        values = {line: env.memory.read_line(line << 6) for line in lines}
        mark = self.cycle
        loads = [self.send_directly(index % CLUSTERS, Op("load", line)) for index, line in enumerate(lines)]
        await ClockCycles(env.dut.clk, 400)

        refused = [c for c in range(CLUSTERS) if bench.cluster(c).retries]
        issued = [line for cycle, line in self.reads if cycle >= mark]
        self.logger.info("%d misses, %d reads issued, %d R beats taken while DAT out is held", count, len(issued),
                         self.taken)
        assert not refused, f"clusters {refused} were refused"
        assert sorted(issued) == sorted(lines), f"{len(issued)} reads issued for {count} misses"
        assert self.taken == len(issued), \
            f"{self.taken} of {len(issued)} issued reads had their R beat taken 400 cycles after the first REQ"

        env.dat_out.pacing = Pacing()
        for done in loads:
            await done.wait()
        for index, line in enumerate(lines):
            data = bench.cluster(index % CLUSTERS).line(line).data
            assert data == values[line], f"cluster {index % CLUSTERS} read {data:#x} from line {line:#x}"
        await self.finish()
