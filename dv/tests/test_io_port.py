import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType, AxiLockType, AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import E, I, M, Op, S
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig, merge_bytes
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.transaction import FORCED, INV_ACK

SEEDS = [8123]
BUS_BYTES = 16
IO_LINE_LIMIT = 16
R_STAGED_LINES = 3


class IoPortTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.active = []
        self.io_b = []
        self.bench.listeners.append(self._event)
        self.rng = random.Random(self.seed())

    def _event(self, kind, cycle, payload):
        if kind == "active":
            self.active.append(payload)
        elif kind == "io_b":
            self.io_b.append((cycle, payload))

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    async def write(self, addr, data, **kwargs):
        response = await self.env.io.write(addr, data, **kwargs)
        return response.resp

    async def read(self, addr, length, **kwargs):
        response = await self.env.io.read(addr, length, **kwargs)
        return response.resp, bytes(response.data)


@pyuvm.test()
class IoWriteUniqueMerge(IoPortTest):
    """Full and partial WriteUnique to a line that misses, to one shared by
    two clusters, to one held clean in E and to one held in M. Memory ends
    with the merge of the decision table: a partial write over a forced
    WriteBack merges under the written bytes, after an InvAck or on I or S
    only the written bytes change, and a full line replaces everything."""

    async def case(self, name, line, setup, offset, length):
        bench = self.bench
        original = self.env.memory.read_line(line << 6)
        dirty = await setup(line)
        await bench.quiesce()
        base = self.env.memory.read_line(line << 6) if dirty is None else dirty
        data = self.payload(length)
        resp = await self.write((line << 6) + offset, data)
        assert resp == AxiResp.OKAY, f"{name}: BRESP {resp}"
        await bench.quiesce()
        got = self.env.memory.read_line(line << 6)
        want = merge_bytes(base, offset, data)
        assert got == want, f"{name}: memory {got:#x}, expected {want:#x} (line before {original:#x})"
        txn = [t for t in self.active if t.kind == Kind.WRITE_UNIQUE and t.line == line][-1]
        for cluster in bench.clusters:
            assert cluster.state(line) == I, f"{name}: cluster {cluster.index} still holds the line"
        return txn

    async def body(self):
        bench = self.bench
        lines = self.lines(8, base=0x60000, stride=5)
        bench.init_lines(lines)

        async def untouched(line):
            return None

        async def shared(line):
            await bench.load(1, line)
            await bench.load(2, line)
            assert bench.cluster(1).state(line) == S
            return None

        async def clean(line):
            await bench.load(3, line)
            assert bench.cluster(3).state(line) == E
            return None

        async def modified(line):
            await bench.store(4, line, 0x0123_4567_89AB_CDEF, offset=8)
            assert bench.cluster(4).state(line) == M
            return bench.cluster(4).line(line).data

        await self.case("miss, full", lines[0], untouched, 0, 64)
        await self.case("miss, partial", lines[1], untouched, 13, 22)
        txn = await self.case("shared, full", lines[2], shared, 0, 64)
        assert str(txn.decision.before) == "S{1,2}", str(txn.decision.before)
        await self.case("shared, partial", lines[3], shared, 40, 9)
        txn = await self.case("clean owner, partial", lines[4], clean, 1, 30)
        assert txn.answers == {3: INV_ACK}, txn.answers
        txn = await self.case("dirty owner, partial", lines[5], modified, 32, 16)
        assert txn.answers == {4: FORCED}, txn.answers
        await self.case("dirty owner, overlapping partial", lines[6], modified, 4, 8)
        dirty_full = lines[7]
        await modified(dirty_full)
        await bench.quiesce()
        data = self.payload(64)
        assert await self.write(dirty_full << 6, data) == AxiResp.OKAY
        await bench.quiesce()
        assert self.env.memory.read_line(dirty_full << 6) == int.from_bytes(data, "little"), \
            "a full-line write over a dirty owner did not replace the whole line"
        await self.finish()


def random_burst(rng, base_line, lines):
    """A legal burst inside lines [base_line, base_line + lines), as
    (address, length in bytes, burst type, size)."""
    kind = rng.choice([AxiBurstType.INCR] * 3 + [AxiBurstType.WRAP, AxiBurstType.FIXED])
    size = rng.choice([4, 4, 3, 2, 1, 0])
    step = 1 << size
    span = lines * 64
    if kind == AxiBurstType.WRAP:
        beats = rng.choice([2, 4, 8, 16])
        total = beats * step
        region = rng.randrange(span // total) * total
        start = region + rng.randrange(beats) * step
        return (base_line << 6) + start, total, kind, size
    if kind == AxiBurstType.FIXED:
        beats = rng.randint(1, 16)
        start = rng.randrange(span // BUS_BYTES) * BUS_BYTES if size == 4 else rng.randrange(span - step)
        start &= ~(step - 1)
        return (base_line << 6) + start, beats * step if size == 4 else step, kind, size
    start = rng.randrange(span - 2)
    length = rng.randint(1, min(span - start, 4 * 64))
    return (base_line << 6) + start, length, kind, size


@pyuvm.test()
class IoBurstsManyIds(IoPortTest):
    """INCR, WRAP and FIXED reads and writes of every size, unaligned and
    crossing lines, on 12 IDs of each channel at once, next to cluster loads
    and stores. The reference model checks every R beat, the order per ID and
    each memory write."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(10, 60), write_latency=(5, 40)))

    async def body(self):
        bench = self.bench
        lines = self.lines(24, base=0x61000)
        bench.init_lines(lines)
        windows = [lines[k:k + 4] for k in range(0, 24, 4)]

        async def stream(channel, axi_id, count):
            for _ in range(count):
                window = self.rng.choice(windows)
                addr, length, kind, size = random_burst(self.rng, window[0], len(window))
                if channel == "w":
                    resp = await self.write(addr, self.payload(length), awid=axi_id, burst=kind, size=size)
                else:
                    resp, _ = await self.read(addr, length, arid=axi_id, burst=kind, size=size)
                assert resp == AxiResp.OKAY, f"{channel} id {axi_id} burst at {addr:#x} ended with {resp}"

        tasks = [cocotb.start_soon(stream("w", 0x10 + k, 6)) for k in range(12)]
        tasks += [cocotb.start_soon(stream("r", 0x80 + k, 6)) for k in range(12)]
        # cluster traffic stays off the I/O lines, because the model cannot
        # tell which of a cluster read and an I/O read arriving together made
        # the line's memory read
        cluster_lines = self.lines(12, base=0x61400)
        bench.init_lines(cluster_lines)
        for cluster in (2, 7, 11):
            for line in cluster_lines[cluster % 4::4]:
                op = Op("load", line) if self.rng.random() < 0.5 else Op("store", line, 8, value=cluster)
                bench.start(cluster, op)
        for task in tasks:
            await task
        kinds = {t.kind for t in self.active}
        assert Kind.READ_ONCE in kinds and Kind.WRITE_UNIQUE in kinds
        await self.finish()


@pyuvm.test()
class IoBackpressure(IoPortTest):
    """Random gaps on AW, W and AR valid and on R and B ready, with reads and
    writes on 8 IDs: every burst completes with the right data, and no W beat
    is taken before the AW of its burst, although AW is held back more than W."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(12, base=0x62000, stride=3)
        bench.init_lines(lines)
        env.io.pace(aw=Pacing(stall=0.6, delay=(0, 6)), w=Pacing(stall=0.2, delay=(0, 2)),
                    ar=Pacing(stall=0.4, delay=(0, 3)))
        counts = {"aw": 0, "wlast": 0, "ahead": 0}

        def w_behind_aw(cycle, pending):
            counts["aw"] += len(pending.get("s_aw", ()))
            for beat in pending.get("s_w", ()):
                if counts["wlast"] >= counts["aw"]:
                    counts["ahead"] += 1
                counts["wlast"] += beat["last"]

        bench.message_hooks.append(w_behind_aw)
        env.io.backpressure(r=Pacing(stall=0.6, delay=(0, 4)), b=Pacing(stall=0.6, delay=(0, 6)))

        async def one(index):
            line = lines[index % len(lines)]
            offset = self.rng.randrange(64)
            length = self.rng.randint(1, 150)
            if index % 2:
                assert await self.write((line << 6) + offset, self.payload(length), awid=index % 8) == AxiResp.OKAY
            else:
                resp, _ = await self.read((line << 6) + offset, length, arid=index % 8)
                assert resp == AxiResp.OKAY

        tasks = [cocotb.start_soon(one(k)) for k in range(40)]
        for task in tasks:
            await task
        assert counts["ahead"] == 0, f"{counts['ahead']} W beats taken before the AW of their burst"
        env.io.pace()
        env.io.backpressure()
        await self.finish()


@pyuvm.test()
class IoReadLineLimit(IoPortTest):
    """With R held off, no more than 16 I/O line reads hold data buffer lines
    and three more wait for R outside the buffer, so memory sees at most 19
    reads of I/O lines; when R runs again every read returns in order per
    ID."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(40, base=0x63000)
        bench.init_lines(lines)
        io_lines = set(lines)
        reads_seen = []
        bench.message_hooks.append(
            lambda cycle, pending: reads_seen.extend(b["addr"] >> 6 for b in pending.get("m_ar", ())
                                                     if b["addr"] >> 6 in io_lines))
        env.io.backpressure(r=Pacing(stall=1.0))
        tasks = [cocotb.start_soon(self.read(line << 6, 64, arid=index % 5)) for index, line in enumerate(lines)]
        await ClockCycles(env.dut.clk, 600)
        self.logger.info("%d I/O lines read from memory with R held off", len(reads_seen))
        assert 0 < len(reads_seen) <= IO_LINE_LIMIT + R_STAGED_LINES, \
            f"{len(reads_seen)} I/O line reads reached memory while R was held off"
        others = self.lines(8, base=0x63800)
        bench.init_lines(others)
        for index, line in enumerate(others):
            await bench.load(index, line)
        env.io.backpressure()
        for task in tasks:
            resp, _ = await task
            assert resp == AxiResp.OKAY
        await self.finish()


@pyuvm.test()
class IoWriteResponse(IoPortTest):
    """B comes only after every line of the burst has its memory B, in order
    per AWID, with SLVERR when a line's memory write failed (SLVERR or
    DECERR) and OKAY otherwise."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(20, 20), write_latency=(60, 120)))

    async def body(self):
        bench = self.bench
        env = self.env
        starts = self.lines(6, base=0x64000, stride=4)
        bench.init_lines(starts + [line + 1 for line in starts])
        env.memory.inject_error("b", (starts[1] + 1) << 6, AxiResp.SLVERR)
        env.memory.inject_error("b", starts[4] << 6, AxiResp.DECERR)
        writes = [cocotb.start_soon(self.write((line << 6) + 32, self.payload(96), awid=index % 2))
                  for index, line in enumerate(starts)]
        results = [await write for write in writes]
        want = [AxiResp.OKAY, AxiResp.SLVERR, AxiResp.OKAY, AxiResp.OKAY, AxiResp.SLVERR, AxiResp.OKAY]
        assert results == want, f"BRESP {[int(r) for r in results]}, expected {[int(w) for w in want]}"
        await self.finish()


@pyuvm.test()
class IoErrors(IoPortTest):
    """A failed memory read gives RRESP SLVERR on the beats of that line only,
    a read of a poisoned line does too, and an exclusive access is done as a
    normal one and answered OKAY."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(6, base=0x65000, stride=3)
        bench.init_lines(lines)

        env.memory.inject_error("r", lines[0] << 6, AxiResp.DECERR)
        resp, _ = await self.read((lines[0] << 6) + 48, 32, arid=3)
        assert resp == AxiResp.SLVERR, f"read over a failed line ended with {resp}"

        await bench.store(2, lines[1], 0x42)
        env.memory.inject_error("b", lines[1] << 6, AxiResp.SLVERR)
        await bench.evict(2, lines[1])
        await bench.quiesce()
        assert lines[1] in bench.model.poison
        resp, _ = await self.read(lines[1] << 6, 16, arid=4)
        assert resp == AxiResp.SLVERR, f"read of a poisoned line ended with {resp}"
        bench.golden.init_line(lines[1], env.memory.read_line(lines[1] << 6))

        resp = await self.write(lines[2] << 6, self.payload(64), lock=AxiLockType.EXCLUSIVE)
        assert resp == AxiResp.OKAY, f"exclusive write answered {resp}"
        resp, _ = await self.read(lines[2] << 6, 64, lock=AxiLockType.EXCLUSIVE)
        assert resp == AxiResp.OKAY, f"exclusive read answered {resp}"

        await self.finish()


@pyuvm.test()
class IoWrapRevisit(IoPortTest):
    """A WRAP read and a WRAP write of 256 bytes that start in the middle of a
    line visit that line at their first beat and again at their last beats.
    Each visit is a line request of its own, so the read makes five memory
    reads, and the beats come back in wrap order."""

    async def body(self):
        bench = self.bench
        lines = self.lines(4, base=0x66000)
        bench.init_lines(lines)
        reads = []
        bench.message_hooks.append(lambda cycle, pending: reads.extend(b["addr"] >> 6 for b in pending.get("m_ar", ())))
        start = (lines[0] << 6) + 0x70
        resp, _ = await self.read(start, 256, arid=9, burst=AxiBurstType.WRAP, size=4)
        assert resp == AxiResp.OKAY
        await bench.quiesce(2000)
        assert sorted(reads) == sorted(lines + [lines[1]]), f"memory reads of lines {[hex(line) for line in reads]}"
        await bench.store(5, lines[1], 0x55, offset=8)
        await bench.load(6, lines[2])
        resp = await self.write(start, self.payload(256), awid=9, burst=AxiBurstType.WRAP, size=4)
        assert resp == AxiResp.OKAY
        await bench.quiesce(2000)
        await self.finish()


@pyuvm.test()
class IoSameIdObserver(IoPortTest):
    """Two writes with one AWID, each over two lines, the first held up by an
    owner whose Invalidate is not answered yet, and a write with another AWID
    beside them. The second burst's B follows the first's, and a cluster
    that reads the second burst's data then reads the first burst's data
    too."""

    async def body(self):
        bench = self.bench
        env = self.env
        held, later = self.lines(2, base=0x67000, stride=8)
        other = self.lines(1, base=0x67100)[0]
        bench.init_lines([held, held + 1, later, later + 1, other])
        await bench.store(1, held, 0x11)
        env.interconnect.hold("snp", 1)
        first_data = bytes([0xA1] * 128)
        second_data = bytes([0xB2] * 128)
        done = []

        async def write(name, addr, data, awid):
            assert await self.write(addr, data, awid=awid) == AxiResp.OKAY
            done.append(name)

        tasks = [cocotb.start_soon(write("first", held << 6, first_data, 5))]
        await ClockCycles(env.dut.clk, 10)
        tasks.append(cocotb.start_soon(write("second", later << 6, second_data, 5)))
        tasks.append(cocotb.start_soon(write("other", other << 6, bytes([0xC3] * 64), 6)))
        for _ in range(4):
            data = await bench.load(2, later + 1)
            assert data & 0xFF != 0xB2, "the later same-ID write is visible while the earlier one waits"
            await bench.evict(2, later + 1, silent=True)
            await ClockCycles(env.dut.clk, 30)
        assert "first" not in done and "second" not in done
        env.interconnect.release("snp", 1)
        for _ in range(60):
            data = await bench.load(2, later + 1)
            await bench.evict(2, later + 1, silent=True)
            if data & 0xFF == 0xB2:
                break
        else:
            raise AssertionError("the later write never became visible")
        for line in (held, held + 1):
            assert await bench.load(2, line) & 0xFF == 0xA1, f"line {line:#x} of the earlier write is not visible"
        for task in tasks:
            await task
        assert done.index("first") < done.index("second"), f"B order {done}"
        await self.finish()


@pyuvm.test()
class IoWritesDifferentIds(IoPortTest):
    """Writes of one line from two AWIDs at once, overlapping in some bytes,
    on a line that misses and on one shared by two clusters. Their order is
    free, so memory must end with the merge in one order or the other."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(6, base=0x68000, stride=2)
        bench.init_lines(lines)
        for index, line in enumerate(lines):
            if index % 2:
                await bench.load(1, line)
                await bench.load(2, line)
            await bench.quiesce()
            base = env.memory.read_line(line << 6)
            first_offset, second_offset = self.rng.randrange(32), self.rng.randrange(32)
            first, second = self.payload(32), self.payload(32)
            writes = [cocotb.start_soon(self.write((line << 6) + first_offset, first, awid=1)),
                      cocotb.start_soon(self.write((line << 6) + second_offset, second, awid=2))]
            for write in writes:
                assert await write == AxiResp.OKAY
            await bench.quiesce()
            got = env.memory.read_line(line << 6)
            one_then_two = merge_bytes(merge_bytes(base, first_offset, first), second_offset, second)
            two_then_one = merge_bytes(merge_bytes(base, second_offset, second), first_offset, first)
            assert got in (one_then_two, two_then_one), f"line {line:#x}: {got:#x} is neither order of the writes"
        await self.finish()
