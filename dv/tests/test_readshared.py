import pyuvm

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import E, I, M, S
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [1101]


class ReadSharedTest(BenchTest):
    """Directed rows of the ReadShared decision table, one line at a time."""

    def prepare(self):
        self.decisions = []
        self.bench.listeners.append(self._record)
        self.line, self.other, self.third = self.lines(3, stride=7)
        self.bench.init_lines([self.line, self.other, self.third])

    def _record(self, kind, cycle, txn):
        if kind == "active":
            self.decisions.append(txn)

    def last(self, line=None, kind=Kind.READ_SHARED):
        line = self.line if line is None else line
        found = [t for t in self.decisions if t.line == line and t.kind == kind]
        assert found, f"no {kind.name} reached the line {line:#x}"
        return found[-1]

    def expect(self, txn, before, grant, after, snoop=None):
        d = txn.decision
        assert str(d.before) == before, f"row needs entry {before}, the line had {d.before}"
        assert d.grant == grant or d.grant_on_miss == grant, f"{d.describe()}, expected grant {grant.name}"
        assert str(d.after) == after, f"{d.describe()}, expected entry after {after}"
        assert d.snoop == snoop, f"{d.describe()}, expected snoop {snoop}"

    def state(self, cluster, line=None):
        return self.bench.cluster(cluster).state(self.line if line is None else line)


@pyuvm.test()
class ReadSharedMiss(ReadSharedTest):
    """I: memory read, DataE, entry E{r} allocated."""

    async def body(self):
        await self.bench.load(3, self.line)
        self.expect(self.last(), "I", Grant.DATA_E, "E{3}")
        assert self.state(3) == E
        assert self.bench.model.filter.way_of(self.line) == 0, "the first line of a set goes to way 0"
        await self.finish()


@pyuvm.test()
class ReadSharedMissEvicts(ReadSharedTest):
    """I with every way of the partition valid: the pseudo-LRU victim is
    back-invalidated, its dirty owner writes it back, and the new line takes
    its way."""

    async def body(self):
        bench = self.bench
        await bench.write_register(0x0200, 0x0003)
        first, second, third = self.same_set(3)
        bench.init_lines([first, second, third])
        await bench.store(1, first, 0x1111_2222_3333_4444)
        await bench.load(2, second)
        await bench.quiesce()
        evictions = []
        bench.listeners.append(lambda kind, cycle, txn: evictions.append(txn) if kind == "evict" else None)
        await bench.load(3, third)
        await bench.quiesce()
        assert len(evictions) == 1, f"{len(evictions)} evictions, expected one"
        assert evictions[0].line == first, f"victim {evictions[0].line:#x}, the pseudo-LRU victim is {first:#x}"
        assert self.state(1, first) == I
        assert self.env.memory.read_line(first << 6) & (2**64 - 1) == 0x1111_2222_3333_4444, \
            "the owner's dirty line did not reach memory"
        assert bench.model.filter.way_of(third) == 0
        await self.finish()


@pyuvm.test()
class ReadSharedSharedDataS(ReadSharedTest):
    """S{P} with others in P: memory read, DataS, r added."""

    async def body(self):
        await self.bench.load(1, self.line)
        await self.bench.load(2, self.line)
        await self.bench.quiesce()
        await self.bench.load(3, self.line)
        self.expect(self.last(), "S{1,2}", Grant.DATA_S, "S{1,2,3}")
        assert [self.state(c) for c in (1, 2, 3)] == [S, S, S]
        await self.finish()


@pyuvm.test()
class ReadSharedSharedDataE(ReadSharedTest):
    """S{r} only (r dropped its copy silently): memory read, DataE, E{r}."""

    async def body(self):
        bench = self.bench
        await bench.load(1, self.line)
        await bench.load(2, self.line)
        await bench.evict(1, self.line)
        await bench.evict(2, self.line, silent=True)
        await bench.quiesce()
        await bench.load(2, self.line)
        self.expect(self.last(), "S{2}", Grant.DATA_E, "E{2}")
        assert self.state(2) == E
        await self.finish()


@pyuvm.test()
class ReadSharedOwnExclusive(ReadSharedTest):
    """E{r} after a silent drop of E: memory read, DataE, E{r} kept."""

    async def body(self):
        await self.bench.load(4, self.line)
        await self.bench.evict(4, self.line, silent=True)
        await self.bench.load(4, self.line)
        self.expect(self.last(), "E{4}", Grant.DATA_E, "E{4}")
        assert self.state(4) == E
        await self.finish()


@pyuvm.test()
class ReadSharedForwardClean(ReadSharedTest):
    """E{o} with o clean: FwdShared, o sends the line to r, FwdAck clean, S{o,r}."""

    async def body(self):
        await self.bench.load(5, self.line)
        await self.bench.load(6, self.line)
        await self.bench.quiesce()
        txn = self.last()
        self.expect(txn, "E{5}", Grant.DATA_S, "S{5,6}", Snoop.FWD_SHARED)
        assert txn.answers == {5: "FwdAck clean"}, txn.answers
        assert [self.state(5), self.state(6)] == [S, S]
        await self.finish()


@pyuvm.test()
class ReadSharedForwardDirty(ReadSharedTest):
    """E{o} with o in M: FwdShared, o sends the line to r and the home copy,
    which is written to memory."""

    async def body(self):
        value = 0x0123_4567_89AB_CDEF
        await self.bench.store(7, self.line, value, offset=8)
        assert self.state(7) == M
        await self.bench.load(8, self.line)
        await self.bench.quiesce()
        txn = self.last()
        self.expect(txn, "E{7}", Grant.DATA_S, "S{7,8}", Snoop.FWD_SHARED)
        assert txn.answers == {7: "FwdAck dirty"}, txn.answers
        assert self.env.memory.read_line(self.line << 6) >> 64 & (2**64 - 1) == value, \
            "the home copy was not written to memory"
        await self.finish()


@pyuvm.test()
class ReadSharedForwardMiss(ReadSharedTest):
    """E{o} after o dropped the line: FwdAck miss, memory read, DataS."""

    async def body(self):
        await self.bench.load(9, self.line)
        await self.bench.evict(9, self.line, silent=True)
        await self.bench.load(10, self.line)
        await self.bench.quiesce()
        txn = self.last()
        self.expect(txn, "E{9}", Grant.DATA_S, "S{9,10}", Snoop.FWD_SHARED)
        assert txn.answers == {9: "FwdAck miss"}, txn.answers
        assert self.state(10) == S
        await self.finish()
