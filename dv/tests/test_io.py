import pyuvm
from cocotbext.axi import AxiBurstType, AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import M, S
from mhn_tb.refmodel import Kind, Snoop

SEEDS = [4409]


class IoTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.decisions = []
        self.bench.listeners.append(lambda kind, cycle, txn: self.decisions.append(txn) if kind == "active" else None)
        self.line = self.lines(1, stride=1)[0] + 0x100
        self.bench.init_lines([self.line])

    async def io_read(self, addr, length, **kwargs):
        """An I/O read whose bytes are checked against the golden history."""
        golden = self.bench.golden
        issue = golden.now()
        response = await self.env.io.read(addr, length, **kwargs)
        complete = golden.now()
        assert response.resp == AxiResp.OKAY, f"I/O read of {addr:#x} ended with {response.resp}"
        data = bytes(response.data)
        assert len(data) == length
        for offset, value in enumerate(data):
            byte = addr + offset
            line = byte >> 6
            golden.check_read(line, value << (8 * (byte & 63)), 1 << (byte & 63), issue, complete, "I/O read")
        return data

    def read_onces(self):
        return [t for t in self.decisions if t.kind == Kind.READ_ONCE]


@pyuvm.test()
class IoReadOnceFullLine(IoTest):
    """A 64-byte aligned read is one ReadOnce served from memory."""

    async def body(self):
        data = await self.io_read(self.line << 6, 64)
        assert int.from_bytes(data, "little") == self.env.memory.read_line(self.line << 6)
        assert len(self.read_onces()) == 1, f"{len(self.read_onces())} ReadOnce requests for one line"
        assert self.bench.model.entry(self.line).state == 0, "a ReadOnce allocated the line"
        await self.finish()


@pyuvm.test()
class IoReadOncePartial(IoTest):
    """Unaligned and narrow reads within one line and across two lines."""

    async def body(self):
        base = self.line << 6
        self.bench.init_lines([self.line + 1])
        await self.io_read(base + 13, 20)
        await self.io_read(base + 5, 3, size=0)
        await self.io_read(base + 40, 40)
        await self.io_read(base + 16, 16, burst=AxiBurstType.FIXED)
        lines = sorted({t.line for t in self.read_onces()})
        assert lines == [self.line, self.line + 1], f"ReadOnce lines {[hex(l) for l in lines]}"
        await self.finish()


@pyuvm.test()
class IoReadOnceForwardClean(IoTest):
    """On E{o} with o clean: FwdShared to o with the home as target, o's data
    goes to the I/O port, nothing is written, and the entry becomes S{o}."""

    async def body(self):
        await self.bench.load(2, self.line)
        await self.bench.quiesce()
        written = []
        self.bench.listeners.append(lambda kind, cycle, payload: written.append(payload) if kind == "write" else None)
        await self.io_read(self.line << 6, 64)
        await self.bench.quiesce()
        txn = self.read_onces()[-1]
        assert str(txn.decision.before) == "E{2}" and txn.decision.snoop == Snoop.FWD_SHARED
        assert txn.answers == {2: "FwdAck clean"}, txn.answers
        await self.bench.quiesce()
        assert not written, "a clean forward to the I/O port wrote memory"
        assert str(self.bench.model.entry(self.line)) == "S{2}"
        assert self.bench.cluster(2).state(self.line) == S
        await self.finish()


@pyuvm.test()
class IoReadOnceForwardDirty(IoTest):
    """On E{o} with o in M: o's dirty line reaches the I/O port and memory."""

    async def body(self):
        value = 0x5A5A_0000_1234_5678
        await self.bench.store(3, self.line, value, offset=24)
        assert self.bench.cluster(3).state(self.line) == M
        data = await self.io_read(self.line << 6, 64)
        assert int.from_bytes(data[24:32], "little") == value
        await self.bench.quiesce()
        txn = self.read_onces()[-1]
        assert txn.answers == {3: "FwdAck dirty"}, txn.answers
        await self.bench.quiesce()
        assert self.env.memory.read_line(self.line << 6) >> 192 & (2**64 - 1) == value, "dirty data not written"
        await self.finish()
