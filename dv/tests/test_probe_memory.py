import collections
import itertools
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import E, M, Op, RandomWorkload
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.pacing import Pacing
from mhn_tb.regs import IRQ_STATUS, Irq

SEEDS = [8311]
EXTRA_SEEDS = {"BimodalLatencyHotLines": [8312, 8313]}
TIMEOUT = 1800

LINE_BYTES = 64
WORD = (1 << 64) - 1
DATA_BUFFER_LINES = 64
AXI_IDS = 32
POISON_ENTRIES = 8
OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)

MEM_STATUS = 0x0420
MEM_ADDR_LO = 0x0424
MEM_ADDR_HI = 0x0428
MEM_INFO = 0x042C
VALID = 1 << 0
OVERFLOW = 1 << 1
POISON_LOST = 1 << 2
MEMORY_IRQ = Irq.MEM_READ_ERROR | Irq.MEM_WRITE_ERROR | Irq.POISON_FULL
ALWAYS_READY = ("rsp_in_ready", "dat_in_ready", "m_axi_bready")


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def both_valids(dut):
    """Pause pattern of a memory that raises AWREADY and WREADY only while
    AWVALID and WVALID are both high, which AXI4 allows a slave to do."""
    while True:
        yield not (high(dut.m_axi_awvalid) and high(dut.m_axi_wvalid))


class MemoryProbe(BenchTest):
    """Memory port probes. Every test checks the ID limits, the per-line
    write and read order, and the inputs that must stay ready, in every
    cycle, beside the reference model and the golden history."""

    write_latency = (10, 30)
    read_latency = (20, 40)

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=self.read_latency, write_latency=self.write_latency))

    def prepare(self):
        build = self.env.build_config
        self.per_arid = 2 if build.name == "small" else 4
        self.rng = random.Random(self.seed())
        self.bench.check_every_cycle()
        self.bench.message_hooks.append(self.observe)
        self.bench.cycle_hooks.append(self.sample)
        self.violations = []
        self.ar_open = collections.defaultdict(collections.deque)
        self.aw_open = collections.defaultdict(collections.deque)
        self.line_written = {}
        self.counts = collections.Counter()
        self.peak = collections.Counter()
        self.events = []
        self.r_waits = 0
        self.started = False
        self.rsp_in_log = []

    def violation(self, text):
        if len(self.violations) < 20:
            self.logger.error(text)
        self.violations.append(text)

    def observe(self, cycle, pending):
        for beat in pending.get("m_ar", ()):
            line = beat["addr"] >> 6
            if line in self.line_written:
                self.violation(f"@{cycle}: read of line {line:#x} while its write from cycle "
                               f"{self.line_written[line]} has no B")
            self.ar_open[beat["id"]].append(line)
            self.events.append((cycle, "ar", line, OKAY))
        for beat in pending.get("m_aw", ()):
            line = beat["addr"] >> 6
            if line in self.line_written:
                self.violation(f"@{cycle}: second write of line {line:#x} while the write from cycle "
                               f"{self.line_written[line]} has no B")
            if self.aw_open[beat["id"]]:
                self.violation(f"@{cycle}: AWID {beat['id']} reused before the B of line "
                               f"{self.aw_open[beat['id']][0]:#x}")
            self.line_written[line] = cycle
            self.aw_open[beat["id"]].append(line)
            self.events.append((cycle, "aw", line, OKAY))
        for beat in pending.get("m_r", ()):
            line = self.ar_open[beat["id"]].popleft()
            self.counts["r"] += 1
            self.events.append((cycle, "r", line, beat["resp"]))
        for beat in pending.get("m_b", ()):
            line = self.aw_open[beat["id"]].popleft()
            self.line_written.pop(line, None)
            self.counts["b"] += 1
            self.events.append((cycle, "b", line, beat["resp"]))
        for _, _ in pending.get("snp", ()):
            self.counts["snp"] += 1
        self.counts["dat_out"] += len(pending.get("dat_out", ()))
        self.rsp_in_log.extend((cycle, msg) for msg in pending.get("rsp_in", ()))

        reads = sum(len(queue) for queue in self.ar_open.values())
        arid = max((len(queue) for queue in self.ar_open.values()), default=0)
        writes = sum(len(queue) for queue in self.aw_open.values())
        self.peak["reads"] = max(self.peak["reads"], reads)
        self.peak["per_arid"] = max(self.peak["per_arid"], arid)
        self.peak["writes"] = max(self.peak["writes"], writes)
        if arid > self.per_arid:
            self.violation(f"@{cycle}: {arid} reads outstanding on one ARID, the limit is {self.per_arid}")
        if reads > self.per_arid * AXI_IDS:
            self.violation(f"@{cycle}: {reads} reads outstanding, the limit is {self.per_arid * AXI_IDS}")

    def sample(self, cycle):
        dut = self.env.dut
        self.started = self.started or high(dut.req_ready)
        if not self.started:
            return
        for name in ALWAYS_READY:
            if not high(getattr(dut, name)):
                self.violation(f"@{cycle}: {name} low out of reset")
        if high(dut.m_axi_rvalid) and not high(dut.m_axi_rready):
            self.r_waits += 1

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    def of_kind(self, kind, since=0, resp=None):
        return [(cycle, line) for cycle, name, line, answer in self.events
                if name == kind and cycle >= since and (resp is None or (answer != OKAY) == resp)]

    def check_port_rules(self):
        assert not self.violations, f"{len(self.violations)} memory port violations, first: {self.violations[0]}"
        self.logger.info("peak outstanding: %s, cycles with R waiting for RREADY: %d", dict(self.peak),
                         self.r_waits)

    async def finish(self, limit=20000):
        await super().finish(limit)
        self.check_port_rules()

    async def dirty(self, lines, first=0, offset=8):
        """Each line is modified by a cluster of its own, in turn from first, and left in M."""
        done = [self.bench.start((first + index) % 16,
                                 Op("store", line, offset, value=0xD0D0_0000_0000 | line, mode="readexclusive"))
                for index, line in enumerate(lines)]
        for event in done:
            await event.wait()
        await self.bench.quiesce()
        for index, line in enumerate(lines):
            assert self.bench.cluster((first + index) % 16).state(line) == M

    async def fill(self, cluster, line, stamp):
        """Stores to every word, so that the line is known whatever its fill carried."""
        for offset in range(0, LINE_BYTES, 8):
            await self.bench.store(cluster, line, stamp << 8 | offset, offset=offset)

    async def mem_status(self):
        return await self.env.apb.read(MEM_STATUS)

    async def clear_log(self):
        await self.env.apb.write(MEM_STATUS, VALID | OVERFLOW | POISON_LOST)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)

    def forget_lost_writes(self, lines):
        """Lines whose failed write was not recorded read the value memory kept."""
        for line in lines:
            if line not in self.bench.model.poison:
                self.bench.golden.init_line(line, self.env.memory.read_line(line << 6))


@pyuvm.test()
class WritesToBothValidsMemory(MemoryProbe):
    """Rule: W may move before, with or after its AW, so a memory that raises AWREADY and WREADY only while both valids are high takes every write."""

    def configure(self):
        config = super().configure()
        config.watchdog_cycles = 2000
        return config

    async def body(self):
        bench, env = self.bench, self.env
        env.memory.aw.set_pause_generator(both_valids(env.dut))
        env.memory.w.set_pause_generator(both_valids(env.dut))
        bench.io_enabled = True

        lines = self.lines(40, base=0x61000, stride=5)
        bench.init_lines(lines)
        dirty, atomic, partial = lines[:24], lines[24:32], lines[32:]
        await self.dirty(dirty + atomic)

        # WriteBacks, Atomics on M lines and partial I/O writes at once
        done = [bench.start(index % 16, Op("evict", line)) for index, line in enumerate(dirty)]
        done += [bench.start((index + 9) % 16, Op("atomic", line, 16, size=1, amo_op=1, operand=3))
                 for index, line in enumerate(atomic)]
        writes = [cocotb.start_soon(bench.io_write((line << 6) + 4, self.rng.randbytes(20), awid=index))
                  for index, line in enumerate(partial)]
        for event in done:
            await event.wait()
        for write in writes:
            await write
        await bench.quiesce()
        assert len(self.of_kind("b")) >= len(lines), f"only {len(self.of_kind('b'))} writes completed"

        # random stores, evictions and Atomics behind the same memory
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, lines, mix={"load": 30, "store": 30, "atomic": 15,
                                                                       "evict": 25},
                                              depth=2, rate=0.5, stop=lambda: not running[0])
        await ClockCycles(env.dut.clk, 2000)
        running[0] = False
        await self.finish()
        self.logger.info("%d memory writes through the both-valids memory", len(self.of_kind("b")))


@pyuvm.test()
class WriteIdsUnderSlowReorderedB(MemoryProbe):
    """Rule: a write holds its AWID alone until its B, B order across AWIDs is free, and a failed B poisons its own line only."""

    write_latency = (300, 700)
    read_latency = [(5, 10), (200, 600)]
    count = 48
    failing = 6

    async def body(self):
        bench, env, apb = self.bench, self.env, self.env.apb
        lines = self.lines(self.count, base=0x62000, stride=5)
        reads = self.lines(40, base=0x63000, stride=5)
        bench.init_lines(lines + reads)
        await self.dirty(lines)

        failed = self.rng.sample(lines, self.failing)
        for index, line in enumerate(failed):
            env.memory.inject_error("b", line << 6, DECERR if index % 2 else SLVERR)
        mark = self.cycle
        done = [bench.start(index % 16, Op("evict", line)) for index, line in enumerate(lines)]
        done += [bench.start((index + 5) % 16, Op("load", line)) for index, line in enumerate(reads)]
        for event in done:
            await event.wait()
        await bench.quiesce()

        responses = self.of_kind("b", mark)
        order = [line for _, line in responses]
        issued = [line for _, line in self.of_kind("aw", mark)]
        assert sorted(order) == sorted(lines) == sorted(issued), \
            f"{len(issued)} writes and {len(order)} B responses for {len(lines)} WriteBacks"
        assert order != issued, "B came back in AW order, so no reordering was seen"
        assert {line for line in order if line in failed} == set(failed)
        status = await self.mem_status()
        assert status == VALID | OVERFLOW | self.failing << 16, \
            f"MEM_STATUS {status:#x}, expected {self.failing} errors with OVERFLOW"
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEMORY_IRQ == Irq.MEM_WRITE_ERROR, f"IRQ_STATUS {irq:#x}"

        # only the failed lines read back flagged
        done = [bench.start((index + 7) % 16, Op("load", line)) for index, line in enumerate(lines)]
        for event in done:
            await event.wait()
        flagged = [line for index, line in enumerate(lines) if bench.cluster((index + 7) % 16).line(line).poisoned]
        assert sorted(flagged) == sorted(failed), \
            f"reads flagged {[hex(line) for line in flagged]}, writes failed {[hex(line) for line in failed]}"

        # a full-line I/O write clears each failed line
        bench.io_enabled = True
        for index, line in enumerate(lines):
            await bench.evict((index + 7) % 16, line, silent=True)
        for index, line in enumerate(failed):
            await bench.io_write(line << 6, self.rng.randbytes(LINE_BYTES), awid=index)
        await bench.quiesce()
        for line in failed:
            await bench.load(12, line)
            assert not bench.cluster(12).line(line).poisoned, f"line {line:#x} still flagged after a full write"
        await self.clear_log()
        self.logger.info("peak writes outstanding %d over %d AWIDs", self.peak["writes"], AXI_IDS)
        await self.finish()


@pyuvm.test()
class PoisonEntryReused(MemoryProbe):
    """Rule: a full-line write that ends OKAY frees its poison entry, which the next failed write takes, and only a ninth line is lost."""

    async def fail_write(self, cluster, line):
        await self.bench.store(cluster, line, 0xFA11_0000 | cluster, offset=16, readexclusive=True)
        self.env.memory.inject_error("b", line << 6, SLVERR)
        await self.bench.evict(cluster, line)
        await self.bench.quiesce()

    async def flagged(self, cluster, line):
        bench = self.bench
        await bench.load(cluster, line)
        flag = bench.cluster(cluster).line(line).poisoned
        await bench.evict(cluster, line, silent=True)
        return flag

    async def body(self):
        bench, apb = self.bench, self.env.apb
        table = self.lines(POISON_ENTRIES, base=0x64000, stride=7)
        later = self.lines(2, base=0x64100, stride=7)
        bench.init_lines(table + later)
        for index, line in enumerate(table):
            await self.fail_write(index, line)
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEMORY_IRQ == Irq.MEM_WRITE_ERROR, f"IRQ_STATUS {irq:#x} after eight failed writes"
        await self.clear_log()

        # a home copy of a forward is the full-line write that clears the third line
        cleared = table[3]
        await self.fill(9, cleared, 0x93)
        await bench.load(10, cleared)
        await bench.quiesce()
        stamps = sum((0x93 << 8 | offset) << (8 * offset) for offset in range(0, LINE_BYTES, 8))
        assert self.env.memory.read_line(cleared << 6) == stamps, "no home copy reached memory"
        assert not await self.flagged(11, cleared), "the home copy's full-line write left the line poisoned"

        # the freed entry takes the next failure
        await self.fail_write(12, later[0])
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEMORY_IRQ == Irq.MEM_WRITE_ERROR, \
            f"IRQ_STATUS {irq:#x}: a failed write found the table full after an entry was freed"
        status = await self.mem_status()
        assert status == VALID | 1 << 16, f"MEM_STATUS {status:#x}"
        assert await self.flagged(13, later[0]), "the failed write into the freed entry was not recorded"

        # the table is full again
        await self.fail_write(14, later[1])
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEMORY_IRQ == Irq.MEM_WRITE_ERROR | Irq.POISON_FULL, f"IRQ_STATUS {irq:#x}"
        status = await self.mem_status()
        assert status == VALID | OVERFLOW | POISON_LOST | 2 << 16, f"MEM_STATUS {status:#x}"
        self.forget_lost_writes([later[1]])
        assert not await self.flagged(13, later[1]), "a line lost to a full table reads flagged"
        for index, line in enumerate(table):
            if line != cleared:
                assert await self.flagged(15, line), f"poisoned line {index} reads without the flag"
        await self.clear_log()
        await self.finish()


@pyuvm.test()
class ErrorsTwoPerCycle(MemoryProbe):
    """Rule: MEM_STATUS.COUNT counts every error of a burst in which R and B each bring one error per cycle as fast as the port takes them."""

    writes = 32

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(10, 10), write_latency=(10, 10)))

    async def body(self):
        bench, env, apb = self.bench, self.env, self.env.apb
        memory = env.memory
        reads = 48 if env.build_config.name == "default" else 16
        dirty = self.lines(self.writes, base=0x65000, stride=5)
        misses = self.lines(reads, base=0x66000, stride=5)
        bench.init_lines(dirty + misses)
        await self.dirty(dirty)

        for index, line in enumerate(dirty):
            memory.inject_error("b", line << 6, DECERR if index % 3 == 0 else SLVERR)
        for index, line in enumerate(misses):
            memory.inject_error("r", line << 6, DECERR if index % 3 == 1 else SLVERR)
        memory.r.set_pause_generator(itertools.repeat(True))
        memory.b.set_pause_generator(itertools.repeat(True))
        mark = self.cycle
        done = [bench.start(index % 16, Op("evict", line)) for index, line in enumerate(dirty)]
        done += [bench.start((index + 3) % 16, Op("load", line)) for index, line in enumerate(misses)]
        await self.until(lambda: len(self.of_kind("aw", mark)) == self.writes and len(self.of_kind("ar", mark)) == reads,
                         limit=4000, what="every write and read at the memory")
        await ClockCycles(env.dut.clk, 20)
        for channel in (memory.r, memory.b):
            channel.clear_pause_generator()
            channel.pause = False
        for event in done:
            await event.wait()
        await bench.quiesce()

        errors = self.of_kind("r", mark, resp=True) + self.of_kind("b", mark, resp=True)
        both = {cycle for cycle, _ in self.of_kind("r", mark, resp=True)} & \
            {cycle for cycle, _ in self.of_kind("b", mark, resp=True)}
        span = max(cycle for cycle, _ in errors) - min(cycle for cycle, _ in errors) + 1
        self.logger.info("%d errors in %d cycles, R and B together in %d; R errors in cycles %s, B errors in %s",
                         len(errors), span, len(both), [c for c, _ in self.of_kind("r", mark, resp=True)],
                         [c for c, _ in self.of_kind("b", mark, resp=True)])
        assert len(errors) == self.writes + reads
        assert both, "no R and B error in one cycle"
        status = await self.mem_status()
        assert status >> 16 == len(errors), f"MEM_STATUS.COUNT is {status >> 16} after {len(errors)} errors"
        assert status & 0xFFFF == VALID | OVERFLOW | POISON_LOST, f"MEM_STATUS {status:#x}"
        irq = await apb.read(IRQ_STATUS)
        assert irq & MEMORY_IRQ == MEMORY_IRQ, f"IRQ_STATUS {irq:#x}"

        # the first error's details; the order of an R and a B in one cycle is not given
        first = min(cycle for cycle, _ in errors)
        candidates = {(line, kind) for cycle, kind, line, resp in self.events
                      if cycle == first and kind in ("r", "b") and resp != OKAY}
        addr = await apb.read(MEM_ADDR_LO) | await apb.read(MEM_ADDR_HI) << 32
        info = await apb.read(MEM_INFO)
        kind = "b" if info >> 4 & 1 else "r"
        assert (addr >> 6, kind) in candidates, f"MEM details {addr:#x} {info:#x}, first errors {candidates}"

        # the first eight failed lines in B order are poisoned, the rest are lost
        order = [line for _, line in self.of_kind("b", mark, resp=True)]
        assert sorted(bench.model.poison) == sorted(order[:POISON_ENTRIES])
        self.forget_lost_writes(dirty)
        for index, line in enumerate(dirty):
            await bench.load(index % 16, line)
            flag = bench.cluster(index % 16).line(line).poisoned
            assert flag == (line in order[:POISON_ENTRIES]), \
                f"line {line:#x}, failed B number {order.index(line)}, reads with flag {flag}"
        await self.clear_log()
        await self.finish()


@pyuvm.test()
class ReadsFillBufferWithDatOutHeld(MemoryProbe):
    """Rule: RREADY is low only while the data buffer has no line for the data, so with DAT out held the fills take every line."""

    async def body(self):
        bench, env = self.bench, self.env
        build = env.build_config
        count = min(DATA_BUFFER_LINES, build.trackers - 8)
        lines = self.lines(count, base=0x6A000, stride=3)
        bench.init_lines(lines)
        env.dat_out.pacing = Pacing(stall=1.0)
        await ClockCycles(env.dut.clk, 2)
        mark = self.cycle
        loads = [bench.start(index % 16, Op("load", line)) for index, line in enumerate(lines)]
        try:
            await self.until(lambda: len(self.of_kind("r", mark)) == count, limit=2000,
                             what=f"{count} fills taken while DAT out is held")
        finally:
            self.logger.info("%d AR and %d R of %d fills, RVALID %s RREADY %s", len(self.of_kind("ar", mark)),
                             len(self.of_kind("r", mark)), count, env.dut.m_axi_rvalid.value,
                             env.dut.m_axi_rready.value)
        assert self.counts["dat_out"] == 0, "DAT out moved while it was held"
        env.dat_out.pacing = Pacing()
        for event in loads:
            await event.wait()
        await self.finish()


@pyuvm.test()
class ForwardReservationsTakeTheirReads(MemoryProbe):
    """Rule: memory read data uses the buffer line its transaction already holds, so R is taken while every other line is full."""

    def configure(self):
        config = super().configure()
        config.watchdog_cycles = 3000
        return config

    async def body(self):
        bench, env = self.bench, self.env
        build = env.build_config
        owners = (0, 1)
        count = min(DATA_BUFFER_LINES + 8, build.trackers - 24)
        lines = self.lines(count, base=0x67000, stride=3)
        spare = self.lines(DATA_BUFFER_LINES, base=0x68000, stride=3)
        bench.init_lines(lines + spare)

        # owners take the lines in E and drop them silently
        for index, line in enumerate(lines):
            owner = owners[index % 2]
            await bench.load(owner, line)
            assert bench.cluster(owner).state(line) == E
            await bench.evict(owner, line, silent=True)
        await bench.quiesce()

        # every forward reserves a line, and the owners' snoops are held
        for owner in owners:
            env.interconnect.hold("snp", owner)
        mark = self.cycle
        loads = [bench.start(2 + index % 14, Op("load", line)) for index, line in enumerate(lines)]
        last = -1
        while self.counts["snp"] != last:
            last = self.counts["snp"]
            await ClockCycles(env.dut.clk, 200)
        reserved = self.counts["snp"]
        self.logger.info("%d FwdShared sent for %d ReadShared", reserved, count)
        assert 0 < reserved <= DATA_BUFFER_LINES, f"{reserved} FwdShared in flight with {DATA_BUFFER_LINES} lines"
        assert not self.of_kind("ar", mark), "a forward read memory before its owner answered"

        # the remaining lines fill with read data while DAT out is held
        env.dat_out.pacing = Pacing(stall=1.0)
        await ClockCycles(env.dut.clk, 2)
        held = self.counts["dat_out"]
        free = DATA_BUFFER_LINES - reserved
        room = build.trackers - count - 8
        fills = spare[:max(0, min(free, room))]
        filled = self.counts["r"]
        asked = self.cycle
        misses = [bench.start(2 + index % 14, Op("load", line)) for index, line in enumerate(fills)]
        try:
            await self.until(lambda: self.counts["r"] - filled == len(fills), limit=1500,
                             what=f"{len(fills)} fills into free buffer lines while DAT out is held")
        finally:
            self.logger.info("fills: %d AR and %d R since cycle %d, RVALID %s RREADY %s, %d REQ accepted",
                             len(self.of_kind("ar", asked)), len(self.of_kind("r", asked)), asked,
                             env.dut.m_axi_rvalid.value, env.dut.m_axi_rready.value,
                             len(bench.model.admission.acceptances))
        full = reserved + len(fills) == DATA_BUFFER_LINES
        self.logger.info("%d lines reserved, %d filled: the buffer is %s", reserved, len(fills),
                         "full" if full else "not full on this build")
        assert full or build.name == "small", "the default build did not fill its data buffer"

        # the owners miss, and each read lands in its own reserved line
        before = self.counts["r"]
        for owner in owners:
            env.interconnect.release("snp", owner)
        released = self.cycle
        try:
            await self.until(lambda: self.counts["r"] - before == reserved, limit=1500,
                             what=f"{reserved} reads after FwdAck miss taken with DAT out held")
        finally:
            dut = env.dut
            waiting = None
            if high(dut.m_axi_rvalid) and not high(dut.m_axi_rready):
                queue = self.ar_open[int(dut.m_axi_rid.value)]
                waiting = f"line {queue[0]:#x} ({'forwarded' if queue[0] in lines else 'fill'})" if queue else "?"
            self.logger.info("after the owners' release in cycle %d: %d FwdAck miss, %d AR, %d R taken, "
                             "R waiting for RREADY: %s", released,
                             sum(1 for cycle, msg in self.rsp_in_log if cycle >= released and msg.opcode == 3),
                             len(self.of_kind("ar", released)), self.counts["r"] - before, waiting)
        assert self.counts["dat_out"] == held, "DAT out moved while it was held"
        env.dat_out.pacing = Pacing()
        for event in loads + misses:
            await event.wait()
        await self.finish()


@pyuvm.test()
class BimodalLatencyHotLines(MemoryProbe):
    """Rule: reads and writes of one line keep their order at the memory port under bimodal latencies, reordering and stalls on every channel."""

    cycles = 4000

    def configure(self):
        config = busy_config(stall=0.3, transit=(0, 2))
        config.memory.read_latency = [(1, 4), (250, 700)]
        config.memory.write_latency = [(1, 4), (250, 700)]
        return config

    async def body(self):
        bench, env = self.bench, self.env
        bench.io_enabled = True
        bench.model.ambiguity_limit = 1200
        lines = self.lines(24, base=0x69000, stride=5)
        bench.init_lines(lines)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, lines, mix={"load": 40, "store": 25, "atomic": 10,
                                                                       "evict": 20, "silent": 5},
                                              depth=4, rate=0.5, stop=lambda: not running[0])

        def access(rng):
            line = rng.choice(lines)
            offset = rng.randrange(0, LINE_BYTES, 4)
            return (line << 6) + offset, rng.randrange(4, LINE_BYTES - offset + 1, 4)

        streams = [cocotb.start_soon(bench.io_stream(running, random.Random(self.rng.getrandbits(32)), access, axi_id))
                   for axi_id in (1, 2)]
        await ClockCycles(env.dut.clk, self.cycles)
        running[0] = False
        for stream in streams:
            await stream
        await self.finish(limit=40000)

        reads, writes = self.of_kind("ar"), self.of_kind("aw")
        done = {}
        behind = 0
        for cycle, kind, line, _ in self.events:
            if kind == "b":
                done[line] = cycle
            elif kind in ("ar", "aw") and line in done and cycle - done.pop(line) <= 4:
                behind += 1
        self.logger.info("%d reads, %d writes, %d accesses within 4 cycles of their line's B", len(reads),
                         len(writes), behind)
        assert len(reads) > 50 and len(writes) > 50, f"only {len(reads)} reads and {len(writes)} writes"
        assert behind, "no access followed its line's B closely, so no access waited for one"
