from cocotb.triggers import ClockCycles

from .benchtest import BenchTest
from .cases import MessageLog
from .cluster import Op
from .refmodel import Kind

WORD = (1 << 64) - 1
REQUESTER_CFG = 0x0100
SHARED_CAP = 0x0220


class FlowTest(BenchTest):
    """Directed flows of the cluster requests, checked against the decision
    that the reference model makes for every lookup."""

    base = 0x41000

    def prepare(self):
        self.events = []
        self.bench.listeners.append(lambda kind, cycle, payload: self.events.append((kind, cycle, payload)))
        self.ports = MessageLog(self.bench)
        self.next_line = self.base

    def fresh(self, count=1, data=None):
        """New lines with known memory values, kept apart so that each has a set of its own."""
        lines = [self.next_line + 3 * k for k in range(count)]
        self.next_line += 3 * count
        self.bench.init_lines(lines, {line: data for line in lines} if data is not None else None)
        return lines if count > 1 else lines[0]

    def state(self, cluster, line):
        return self.bench.cluster(cluster).state(line)

    def data(self, cluster, line):
        return self.bench.cluster(cluster).line(line).data

    def memory(self, line):
        return self.env.memory.read_line(line << 6)

    def entry(self, line):
        return str(self.bench.model.entry(line))

    def seen(self, kind, predicate=lambda payload: True, since=0):
        return [payload for k, cycle, payload in self.events if k == kind and cycle >= since and predicate(payload)]

    def lookups(self, line, kind=None, requester=None):
        return [t for t in self.seen("active", lambda t: t.line == line and not t.is_slot)
                if (kind is None or t.kind == kind) and (requester is None or t.requester == requester)]

    def last_lookup(self, line, kind=None, requester=None):
        found = self.lookups(line, kind, requester)
        assert found, f"no lookup of line {line:#x} by {kind.name if kind else 'any request'}"
        return found[-1]

    def messages(self, port, **fields):
        return [e for e in self.ports.entries if e["port"] == port and all(e.get(k) == v for k, v in fields.items())]

    def expect(self, txn, before, after, snoop=None, targets=0, grant=None):
        d = txn.decision
        assert str(d.before) == before, f"{txn.describe()} looked up {d.before}, the row needs {before}"
        assert str(d.after) == after, f"{d.describe()}, expected entry after {after}"
        assert d.snoop == snoop, f"{d.describe()}, expected snoop {snoop}"
        assert d.targets == targets, f"{d.describe()}, expected targets {targets:#06x}"
        if grant is not None:
            assert grant in (d.grant, d.grant_on_miss), f"{d.describe()}, expected grant {grant.name}"

    async def own_one_per_set(self, owner, sets, first_tag=1):
        """Two lines in each set, of which the owner loads the first. Returns
        the owned lines and the others."""
        victims, newcomers = [], []
        for set_index in sets:
            victim, newcomer = self.same_set(2, set_index=set_index, first_tag=first_tag)
            victims.append(victim)
            newcomers.append(newcomer)
        self.bench.init_lines(victims + newcomers)
        for line in victims:
            await self.bench.load(owner, line)
        await self.bench.quiesce()
        return victims, newcomers

    async def share(self, line, clusters):
        for cluster in clusters:
            await self.bench.load(cluster, line)
        await self.bench.quiesce()

    async def modify(self, cluster, line, value, offset=0):
        await self.bench.store(cluster, line, value, offset=offset, readexclusive=True)
        await self.bench.quiesce()

    def start(self, cluster, kind, line, **fields):
        return self.bench.start(cluster, Op(kind, line, **fields))

    async def hold_modified(self, owner, line, value, offset):
        """The owner stores to the line by ReadExclusive and keeps it while its CompAck is held."""
        self.env.interconnect.hold("rsp_in", owner)
        await self.bench.store(owner, line, value, offset=offset, readexclusive=True)

    async def send_held_writeback(self, owner, line):
        """The owner of a line kept by hold_modified writes it back, then its CompAck is let go."""
        writeback = self.start(owner, "evict", line)
        await self.until(lambda: self.messages("REQ", cluster=owner, message="WriteBack"), what="o's WriteBack")
        await ClockCycles(self.env.dut.clk, 8)
        self.env.interconnect.release("rsp_in", owner)
        await writeback.wait()

    async def exhaust(self, victim, holder=8):
        """Takes every tracker the victim can get: its partition gets no
        shared tracker, and its reserved trackers wait on forwards to a
        holder whose snoops are held. Returns the forwards' completions."""
        bench = self.bench
        await bench.write_register(REQUESTER_CFG + 4 * victim, 1)
        await bench.write_register(SHARED_CAP + 4 * 1, 0)
        held = self.fresh(self.env.build_config.reserved_per_requester)
        held = held if isinstance(held, list) else [held]
        for line in held:
            await bench.load(holder, line)
        self.env.interconnect.hold("snp", holder)
        reads = [self.start(victim, "load", line) for line in held]
        await self.until(lambda: sum(1 for t in bench.model.by_key_all(victim) if t.kind == Kind.READ_SHARED)
                         == len(held), what="the victim's reads at the home")
        await ClockCycles(self.env.dut.clk, 10)
        return reads
