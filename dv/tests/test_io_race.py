import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import E, I, M, RandomWorkload
from mhn_tb.messages import ReqOp
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.directory import DirState
from mhn_tb.refmodel.transaction import FORCED, FWD_DIRTY, STAND_IN

SEEDS = [4211, 5297, 6833, 9011]
EXTRA_SEEDS = {"IoWritesMeetDirtyLines": [7004]}
LINE_BYTES = 64
IO_IDS = 4
CLUSTERS_USED = 8
STEER_IDS = 4


class LineHold:
    """Keeps the clusters' new operations off a line until a given cycle."""

    def __init__(self, clock):
        self.clock = clock
        self.until = {}

    def hold(self, line, cycles):
        self.until[line] = self.clock() + cycles

    def take(self, op, cluster=None):
        return self.until.get(op.line, 0) <= self.clock()


class IoRaceTest(BenchTest):
    """The I/O port and the clusters use the same lines. Every byte that the
    I/O master reads, and every value that a cluster reads, must have been
    newest in the line's golden history between the access's issue and its
    completion."""

    cycles = 3000
    mix = {"load": 50, "store": 25, "atomic": 5, "evict": 10, "silent": 10}
    cases = ["ReadOnce on E", "ReadOnce on M", "ReadOnce on S", "partial WriteUnique on M",
             "partial WriteUnique on S"]
    # I/O accesses at once on lines that a cluster holds in E, and in M
    steered = (0, 0)
    steer_hold = 40

    def configure(self):
        return busy_config(stall=0.1)

    def shared_lines(self):
        """Pairs of adjacent lines, so that a burst crossing out of one line
        lands on another line that the clusters use."""
        return [0x4F000 + 8 * pair + half for pair in range(3) for half in range(2)]

    def prepare(self):
        self.bench.io_enabled = True
        self.rng = random.Random(self.seed())
        self.shared = self.shared_lines()
        # a burst crossing out of a line with no neighbour in the list lands on a line of its own
        alone = [line + 1 for line in self.shared if line + 1 not in self.shared and line - 1 not in self.shared]
        self.bench.init_lines(self.shared + alone)
        self.steer_rng = random.Random(self.rng.getrandbits(32)) if any(self.steered) else None
        self.hold = LineHold(lambda: self.env.clock_reset.cycle)
        self.steered_reads = 0
        self.steered_writes = 0
        self.met = collections.Counter()
        self.bench.listeners.append(self._retired)

    def _retired(self, kind, cycle, txn):
        """Counts the meetings of I/O and cluster requests that the test is for."""
        if kind != "retire" or txn.io is None or txn.before is None:
            return
        state = txn.before.state
        answers = set(txn.answers.values())
        if txn.kind == Kind.READ_ONCE:
            if state == DirState.E:
                self.met["ReadOnce on M" if answers & {FWD_DIRTY, STAND_IN} else "ReadOnce on E"] += 1
            elif state == DirState.S:
                self.met["ReadOnce on S"] += 1
        elif txn.kind == Kind.WRITE_UNIQUE:
            size = "full" if txn.io.mask == (1 << LINE_BYTES) - 1 else "partial"
            if state == DirState.E and answers & {FORCED, STAND_IN}:
                self.met[f"{size} WriteUnique on M"] += 1
            elif state == DirState.S:
                self.met[f"{size} WriteUnique on S"] += 1

    def access(self, rng):
        """A whole line, a part of a line, or a burst that crosses into the
        next line, on the clusters' lines."""
        line = rng.choice(self.shared)
        shape = rng.choice(["full", "part", "cross"])
        if shape == "cross" and line - 1 in self.shared and line + 1 not in self.shared:
            line -= 1
        if shape == "full":
            return line * LINE_BYTES, LINE_BYTES
        if shape == "part":
            offset = rng.randrange(0, LINE_BYTES, 4)
            return line * LINE_BYTES + offset, rng.randrange(4, LINE_BYTES - offset + 1, 4)
        offset = rng.randrange(16, LINE_BYTES, 4)
        return line * LINE_BYTES + offset, rng.randrange(LINE_BYTES - offset + 4, LINE_BYTES + 1, 4)

    def survey(self):
        """(cluster, line, state) of the lines that a cluster holds in E with
        no request of any cluster outstanding on them, or in M with none of
        its own. A line that one cluster reads while no other cluster holds
        it or has a request on it is kept from the others for two cycles, so
        that the read can leave it in E."""
        found = set()
        for line in self.shared:
            states = {}
            busy = []
            for cluster in self.bench.clusters[:CLUSTERS_USED]:
                record = cluster.lines.get(line)
                if record is None:
                    continue
                if record.request is not None or record.writeback is not None or record.ops:
                    busy.append(record)
                elif record.state != I:
                    states[cluster.index] = record.state
            for index, state in states.items():
                if state == M or (state == E and not busy):
                    found.add((index, line, state))
            request = busy[0].request if len(busy) == 1 else None
            if request is not None and request.opcode == ReqOp.READ_SHARED and busy[0].state == I and not states:
                self.hold.hold(line, 2)
        return found

    async def steer(self, running):
        """Reads a line that a cluster has just read exclusively, or reads or
        partly writes one that it has modified, while it holds it. The
        clusters start nothing new on the line for steer_hold cycles, which
        covers the I/O request's way to ingress, and each holding is used
        once."""
        rng = self.steer_rng
        targeted = set()
        accesses = {E: [], M: []}
        count = 0
        while running[0]:
            held = self.survey()
            targeted &= held
            for state, limit in zip((E, M), self.steered):
                accesses[state] = [access for access in accesses[state] if not access.done()]
                fresh = sorted(holding for holding in held - targeted if holding[2] == state)
                if not fresh or len(accesses[state]) >= limit:
                    continue
                holding = rng.choice(fresh)
                targeted.add(holding)
                line = holding[1]
                self.hold.hold(line, self.steer_hold)
                axi_id = IO_IDS + count % STEER_IDS
                count += 1
                offset = rng.randrange(0, LINE_BYTES, 4)
                if state == E or rng.random() < 2 / 3:
                    self.steered_reads += 1
                    length = rng.randrange(4, LINE_BYTES - offset + 1, 4)
                    access = self.bench.io_read(line * LINE_BYTES + offset, length, axi_id)
                else:
                    # never the whole line, so that the write is partial
                    self.steered_writes += 1
                    length = rng.randrange(4, LINE_BYTES - max(offset, 4) + 1, 4)
                    data = bytes(rng.getrandbits(8) for _ in range(length))
                    access = self.bench.io_write(line * LINE_BYTES + offset, data, axi_id)
                accesses[state].append(cocotb.start_soon(access))
            await RisingEdge(self.env.dut.clk)
        for access in accesses[E] + accesses[M]:
            await access

    async def body(self):
        bench = self.bench
        running = [True]
        for cluster in bench.clusters[:CLUSTERS_USED]:
            cluster.workload = RandomWorkload(cluster.rng, self.shared, mix=self.mix, depth=2, rate=0.3,
                                              stop=lambda: not running[0], gate=self.hold)
        streams = [cocotb.start_soon(bench.io_stream(running, self.rng, self.access, axi_id, gap=20))
                   for axi_id in range(IO_IDS)]
        if any(self.steered):
            streams.append(cocotb.start_soon(self.steer(running)))
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        for stream in streams:
            await stream
        await self.finish(limit=40000)
        self.logger.info("%d I/O reads and %d I/O writes over %d cycles (%d and %d steered to lines held in E or M), "
                         "%d golden checks, met %s", bench.io_reads, bench.io_writes, self.cycles, self.steered_reads,
                         self.steered_writes, bench.golden.checked, dict(self.met))
        assert bench.io_reads and bench.io_writes, "the I/O master made no read or no write"
        missed = [case for case in self.cases if not self.met[case]]
        assert not missed, f"the traffic never made {missed}"


@pyuvm.test()
class IoRacesClusters(IoRaceTest):
    """ReadOnce and WriteUnique, full, partial and crossing into the next
    line, on lines that eight clusters load, store, update atomically and
    evict at the same time, so that I/O requests meet lines held in E, M and
    S and wait in the same chains as cluster requests. Further accesses are
    steered to lines at the moments a cluster holds them in E or M."""

    steered = (8, 3)


@pyuvm.test()
class IoWritesMeetDirtyLines(IoRaceTest):
    """Clusters mostly store, so the I/O master's partial writes often find
    the line in M and merge under a forced WriteBack's data, while its reads
    are forwarded to the owner."""

    mix = {"load": 15, "store": 70, "atomic": 5, "evict": 5, "silent": 5}
    cases = ["ReadOnce on M", "full WriteUnique on M", "partial WriteUnique on M"]


@pyuvm.test()
class IoRacesSpreadLines(IoRaceTest):
    """As IoRacesClusters with more stores, on six lines of their own sets,
    so that a burst crossing out of a cluster line lands on a line that only
    the I/O port uses."""

    mix = {"load": 40, "store": 35, "atomic": 5, "evict": 10, "silent": 10}
    cases = ["ReadOnce on M", "ReadOnce on S", "partial WriteUnique on M", "partial WriteUnique on S"]

    def shared_lines(self):
        return [0x4F000 + 5 * index for index in range(6)]
