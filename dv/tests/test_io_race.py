import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.directory import DirState
from mhn_tb.refmodel.transaction import FORCED, FWD_DIRTY, STAND_IN

SEEDS = [4211, 5297, 6833, 9011]
EXTRA_SEEDS = {"IoWritesMeetDirtyLines": [7004]}
LINE_BYTES = 64
IO_IDS = 4
PLACE_LIMIT = 4000


class IoRaceTest(BenchTest):
    """The I/O port and the clusters use the same lines. Every byte that the
    I/O master reads, and every value that a cluster reads, must have been
    newest in the line's golden history between the access's issue and its
    completion."""

    cycles = 3000
    mix = {"load": 50, "store": 25, "atomic": 5, "evict": 10, "silent": 10}
    cases = ["ReadOnce on E", "ReadOnce on M", "ReadOnce on S", "partial WriteUnique on M",
             "partial WriteUnique on S"]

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
        self.reads = 0
        self.writes = 0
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

    async def io_read(self, addr, length, arid):
        golden = self.bench.golden
        issue = golden.now()
        response = await self.env.io.read(addr, length, arid=arid)
        assert response.resp == AxiResp.OKAY, f"I/O read of {addr:#x} answered {response.resp}"
        # the read is checked once the model has placed it, so that every
        # I/O write served before it is in the golden history
        returned = self.env.clock_reset.cycle
        model = self.bench.model
        for _ in range(PLACE_LIMIT):
            if not any(kind == "r" and cycle <= returned for kind, cycle, _ in model.io_checks):
                break
            await RisingEdge(self.env.dut.clk)
        else:
            raise AssertionError(f"I/O read of {addr:#x} not placed by the model {PLACE_LIMIT} cycles after its data")
        complete = golden.now()
        data = bytes(response.data)
        for line in range(addr // LINE_BYTES, (addr + length - 1) // LINE_BYTES + 1):
            start = max(addr, line * LINE_BYTES)
            end = min(addr + length, (line + 1) * LINE_BYTES)
            value = int.from_bytes(data[start - addr:end - addr], "little") << (8 * (start % LINE_BYTES))
            mask = ((1 << (end - start)) - 1) << (start % LINE_BYTES)
            # the golden history checks whole 32-bit words, so only words read in full are checked
            words = 0
            for word in range(16):
                if mask >> (4 * word) & 0xF == 0xF:
                    words |= 0xF << (4 * word)
            if words:
                golden.check_read(line, value, words, issue, complete, f"I/O read of id {arid}")
        self.reads += 1

    async def io_write(self, addr, data, awid):
        response = await self.env.io.write(addr, data, awid=awid)
        assert response.resp == AxiResp.OKAY, f"I/O write of {addr:#x} answered {response.resp}"
        self.writes += 1

    def access(self):
        """One I/O access on the clusters' lines: a whole line, a part of a
        line, or a burst that crosses into the next line."""
        rng = self.rng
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

    async def io_stream(self, running, ident):
        rng = self.rng
        while running[0]:
            addr, length = self.access()
            if rng.random() < 0.5:
                await self.io_read(addr, length, ident)
            else:
                await self.io_write(addr, bytes(rng.getrandbits(8) for _ in range(length)), ident)
            await ClockCycles(self.env.dut.clk, rng.randrange(0, 20))

    async def body(self):
        bench = self.bench
        running = [True]
        for cluster in bench.clusters[:8]:
            cluster.workload = RandomWorkload(cluster.rng, self.shared, mix=self.mix, depth=2, rate=0.3,
                                              stop=lambda: not running[0])
        streams = [cocotb.start_soon(self.io_stream(running, ident)) for ident in range(IO_IDS)]
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        for stream in streams:
            await stream
        await self.finish(limit=40000)
        self.logger.info("%d I/O reads and %d I/O writes over %d cycles, %d golden checks, met %s", self.reads,
                         self.writes, self.cycles, bench.golden.checked, dict(self.met))
        assert self.reads and self.writes, "the I/O master made no read or no write"
        missed = [case for case in self.cases if not self.met[case]]
        assert not missed, f"the traffic never made {missed}"


@pyuvm.test()
class IoRacesClusters(IoRaceTest):
    """ReadOnce and WriteUnique, full, partial and crossing into the next
    line, on lines that eight clusters load, store, update atomically and
    evict at the same time, so that I/O requests meet lines held in E, M and
    S and wait in the same chains as cluster requests."""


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
