import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import ReadSharedWorkload, S
from mhn_tb.env import TbConfig
from mhn_tb.flows import REQUESTER_CFG, FlowTest
from mhn_tb.interconnect import InterconnectConfig
from mhn_tb.memory import MemoryConfig, merge_bytes
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.trace import AGENT_IO, T_ACCEPT, T_IO_READ, T_IO_REFUSAL, T_IO_WRITE, TraceFilter
from mhn_tb.regs import Irq
from mhn_tb.tracereader import TraceReader

SEEDS = [4417]

IRQ_STATUS = 0x0008
CLASS_WEIGHT = 0x0180
PROTO_STATUS = 0x0430
CFG_STATUS, CFG_INFO = 0x0440, 0x0444
LOG_PARTS = [0x0400, 0x0410, 0x0420, PROTO_STATUS, CFG_STATUS]
LOG_VALID = 1
LOG_CLEAR = 0x7
CONFIG_WEIGHT = 1
SHARED_CAP = 0x0220
ACCEPT_DELAY = 3


def short_transit_config(memory_latency, watchdog):
    config = TbConfig(memory=MemoryConfig(read_latency=memory_latency, write_latency=memory_latency),
                      watchdog_cycles=watchdog)
    config.interconnect = InterconnectConfig()
    config.interconnect.set_latency(0, 3)
    return config


async def clear_logs(env):
    for offset in LOG_PARTS:
        await env.apb.write(offset, LOG_CLEAR)
    await env.apb.write(IRQ_STATUS, 0x7FF)


async def logs_clear(env):
    return {offset: value for offset in LOG_PARTS + [IRQ_STATUS] if (value := await env.apb.read(offset))}


class IoTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.rng = random.Random(self.seed())
        self.memory_reads = []
        self.bench.message_hooks.append(self._memory_reads)

    def _memory_reads(self, cycle, pending):
        for beat in pending.get("m_ar", ()):
            self.memory_reads.append((cycle, beat["addr"] >> 6))

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))


@pyuvm.test()
class Dr12IoSameLineWrites(IoTest):
    """DR-12: two overlapping I/O writes with one AWID to one line, on a line
    that misses and on one shared by two clusters. No duplicate request is
    logged, B comes back in AW order, and the line ends with the second
    write over the first. Two writes with different AWIDs and a read of one
    line, which can wait in its chain together, log nothing either."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(4, base=0x6A000, stride=3)
        bench.init_lines(lines)
        await clear_logs(env)

        for index, line in enumerate(lines):
            if index % 2:
                await bench.load(1, line)
                await bench.load(2, line)
                assert bench.cluster(2).state(line) == S
            await bench.quiesce()
            base = env.memory.read_line(line << 6)
            first_offset, second_offset = self.rng.randrange(0, 24), self.rng.randrange(8, 40)
            first, second = self.payload(24), self.payload(24)
            done = []

            async def write(name, offset, data):
                response = await env.io.write((line << 6) + offset, data, awid=7)
                assert response.resp == AxiResp.OKAY, f"{name} write of line {line:#x}: BRESP {response.resp}"
                done.append(name)

            writes = [cocotb.start_soon(write("first", first_offset, first)),
                      cocotb.start_soon(write("second", second_offset, second))]
            for task in writes:
                await task
            await bench.quiesce()

            assert done == ["first", "second"], f"line {line:#x}: B order {done}"
            want = merge_bytes(merge_bytes(base, first_offset, first), second_offset, second)
            got = env.memory.read_line(line << 6)
            assert bench.model.memory[line] == want, f"line {line:#x}: model holds {bench.model.memory[line]:#x}"
            assert got == want, f"line {line:#x}: memory {got:#x}, expected {want:#x}"

        # different AWIDs and a read, so that the line requests meet in one chain
        line = self.lines(1, base=0x6A100)[0]
        bench.init_lines([line])
        base = env.memory.read_line(line << 6)
        first, second = self.payload(32), self.payload(32)
        tasks = [cocotb.start_soon(env.io.write((line << 6) + 8, first, awid=1)),
                 cocotb.start_soon(env.io.write((line << 6) + 16, second, awid=2)),
                 cocotb.start_soon(env.io.read(line << 6, 64, arid=3))]
        for task in tasks:
            assert (await task).resp == AxiResp.OKAY
        await bench.quiesce()
        got = env.memory.read_line(line << 6)
        orders = (merge_bytes(merge_bytes(base, 8, first), 16, second),
                  merge_bytes(merge_bytes(base, 16, second), 8, first))
        assert got in orders and got == bench.model.memory[line], f"line {line:#x}: memory {got:#x}"

        logged = await logs_clear(env)
        assert not logged, f"RAS log or IRQ_STATUS set by same-line I/O writes: " \
                           f"{ {hex(k): hex(v) for k, v in logged.items()} }"
        await self.finish()


@pyuvm.test()
class Dr14ZeroWeight(FlowTest):
    """DR-14: class 3's weight is written as 0 while clusters 0 to 7 keep
    REQ busy. The write logs one configuration error naming class 3, and a
    refused cluster of class 3 still gets its credits, as does a refused
    cluster of class 0 beside it."""

    def configure(self):
        return short_transit_config((30, 50), 4000)

    async def body(self):
        bench = self.bench
        env = self.env
        weighted, unweighted = 9, 10
        working_set = [0x48000 + 5 * k for k in range(256)]
        bench.init_lines(working_set)

        # both victims in partition 1 without shared trackers
        held = await self.exhaust(weighted)
        held += await self.exhaust(unweighted)
        await bench.write_register(REQUESTER_CFG + 4 * weighted, 1 | 3 << 4)

        running = [True]
        for index in range(8):
            bench.cluster(index).workload = ReadSharedWorkload(bench.cluster(index).rng, working_set, depth=6,
                                                              stop=lambda: not running[0])
        await ClockCycles(env.dut.clk, 200)

        await clear_logs(env)
        await bench.write_register(CLASS_WEIGHT, 0x0111)
        await ClockCycles(env.dut.clk, 4)
        got = [await env.apb.read(offset) for offset in (CFG_STATUS, CFG_INFO, IRQ_STATUS)]
        want = [LOG_VALID | 1 << 16, CONFIG_WEIGHT | 3 << 4, Irq.CONFIG]
        assert got == want, f"CFG_STATUS, CFG_INFO, IRQ_STATUS {[hex(v) for v in got]}, " \
                            f"expected {[hex(v) for v in want]}"
        assert await env.apb.read(CLASS_WEIGHT) == 0x0111

        # three refusals each, every one answered by a credit
        for round_index in range(3):
            lines = self.fresh(2)
            loads = [self.start(cluster, "load", line) for cluster, line in zip((weighted, unweighted), lines)]
            await self.until(lambda: all(bench.cluster(c).retries > round_index for c in (weighted, unweighted)),
                             what="Retries for both victims")
            env.interconnect.release("snp", 8)
            await self.until(lambda: all(done.is_set() for done in loads + held), limit=2000,
                             what=f"credited loads of round {round_index}")
            held = await self.refill(weighted, unweighted) if round_index < 2 else []

        running[0] = False
        await bench.quiesce()
        for cluster in (weighted, unweighted):
            model = bench.cluster(cluster)
            assert model.grants == model.retries == 3, \
                f"cluster {cluster}: {model.retries} Retries, {model.grants} CreditGrants"
        credited = self.messages("REQ", cluster=weighted, credited=1)
        assert len(credited) == 3, f"class 3 sent {len(credited)} credited requests"
        await self.finish()

    async def refill(self, *victims):
        """Takes every reserved tracker of each victim again, on forwards held at cluster 8."""
        bench = self.bench
        reserved = self.env.build_config.reserved_per_requester
        started = []
        lines = self.fresh(reserved * len(victims))
        lines = lines if isinstance(lines, list) else [lines]
        for line in lines:
            await bench.load(8, line)
        self.env.interconnect.hold("snp", 8)
        for index, victim in enumerate(victims):
            for line in lines[index * reserved:(index + 1) * reserved]:
                started.append(self.start(victim, "load", line))
        await self.until(lambda: all(sum(1 for t in bench.model.by_key_all(v) if t.kind == Kind.READ_SHARED)
                                     == reserved for v in victims), what="the victims' reads at the home")
        await ClockCycles(self.env.dut.clk, 10)
        return started


@pyuvm.test()
class Sp7IoUnderFullLoad(IoTest):
    """SP-7: all 16 clusters keep six ReadShared misses in flight while the
    I/O port sends two-line reads and writes on four IDs. Every burst must
    complete within the watchdog limit while the cluster load still runs,
    because the specification bounds only the wait at ingress."""

    LIMIT = 4000

    def busy_floor(self):
        return 0.7

    def configure(self):
        return short_transit_config((50, 50), self.LIMIT)

    async def body(self):
        bench = self.bench
        env = self.env
        sets = env.build_config.sf_sets
        working_set = [0x40000 + (index * 7919) % (8 * sets) for index in range(1024)]
        io_lines = self.lines(48, base=0x7C000, stride=2)
        bench.init_lines(working_set + [line + k for line in io_lines for k in (0, 1)])

        running = [True]
        for cluster in bench.clusters:
            cluster.workload = ReadSharedWorkload(cluster.rng, working_set, depth=6, stop=lambda: not running[0])
        req_cycles = [0]

        def count_req(cycle, pending):
            if pending.get("req"):
                req_cycles[0] += 1

        bench.message_hooks.append(count_req)
        await ClockCycles(env.dut.clk, 1000)

        # bursts of two lines, reads and writes interleaved
        start = env.clock_reset.cycle
        req_before = req_cycles[0]
        late = []
        longest = [0]
        written = {}

        async def burst(index, line):
            issued = env.clock_reset.cycle
            addr = line << 6
            if index % 2:
                data = self.payload(128)
                response = await env.io.write(addr, data, awid=index % 4)
                assert response.resp == AxiResp.OKAY, f"write of line {line:#x}: BRESP {response.resp}"
                written[line] = data
            else:
                response = await env.io.read(addr, 128, arid=index % 4)
                assert response.resp == AxiResp.OKAY, f"read of line {line:#x}: RRESP {response.resp}"
            took = env.clock_reset.cycle - issued
            longest[0] = max(longest[0], took)
            if took > self.LIMIT or not running[0]:
                late.append((index, line, took))

        tasks = []
        for index, line in enumerate(io_lines):
            tasks.append(cocotb.start_soon(burst(index, line)))
            await ClockCycles(env.dut.clk, self.rng.randrange(10, 40))
        for task in tasks:
            await task
        window = env.clock_reset.cycle - start
        busy = (req_cycles[0] - req_before) / window
        running[0] = False
        self.logger.info("I/O bursts done in %d cycles, REQ moved a message in %.2f of them, longest burst %d cycles",
                         window, busy, longest[0])
        assert not late, f"I/O bursts past {self.LIMIT} cycles: {late[:6]}"
        # refused clusters must hold off until their credit, so REQ is not busy in every cycle of the small build
        floor = self.busy_floor()
        assert busy >= floor, f"REQ moved a message in only {busy:.2f} of the cycles, so the load was not full"

        await bench.quiesce()
        for line, data in written.items():
            want = int.from_bytes(data, "little")
            got = env.memory.read_line(line << 6) | env.memory.read_line((line + 1) << 6) << 512
            assert got == want, f"write of line {line:#x} and the next did not land"
        await self.finish()


@pyuvm.test()
class Sp7IoAcceptLatency(Sp7IoUnderFullLoad):
    """SP-7 with the latency of each I/O line request. The I/O port has a
    partition of its own with a cap of 16 less its reserved trackers, and
    the clusters share partition 0 with the rest of the shared trackers, so
    a tracker is available to the I/O port in every cycle. Under the same
    load of all 16 clusters, a trace of the I/O port's records gives the
    cycle in which each line request first enters ingress and the cycle of
    its tracker accept record, after any refusals and credited re-sends.
    Every line request must be accepted within 14 cycles, none may be
    refused, and each is accepted three cycles after it enters ingress."""

    BOUND = 14
    IO_PARTITION = 7

    def busy_floor(self):
        # the reduced build leaves the clusters no shared tracker in this setting
        return 0.7 if self.env.build_config.name == "default" else 0.35

    async def body(self):
        bench = self.bench
        build = self.env.build_config
        reserved = build.reserved_per_requester
        shared = build.trackers - 17 * reserved
        io_cap = 16 - reserved
        await bench.write_register(REQUESTER_CFG + 4 * AGENT_IO, self.IO_PARTITION)
        await bench.write_register(SHARED_CAP + 4 * self.IO_PARTITION, io_cap)
        await bench.write_register(SHARED_CAP, shared - io_cap)
        reader = TraceReader(self.env.apb, self.env.watchdog)
        await reader.set_filter(TraceFilter(agents=1 << AGENT_IO))
        await reader.start()
        await super().body()
        await reader.stop()
        status, records = await reader.read_all()
        assert status["count"] < 4096 and status["drops"] == 0, f"trace status {status}"
        waits, refused = io_accept_waits(records)
        presented = sum(1 for r in records if r.type in (T_IO_READ, T_IO_WRITE))
        assert waits, "no I/O line request was accepted"
        worst = max(waits, key=lambda item: item[1])
        self.logger.info("I/O waits from first entry to acceptance (cycles: count): %s",
                         dict(sorted(collections.Counter(wait for _, wait, _ in waits).items())))
        over = [item for item in waits if item[1] > self.BOUND]
        self.logger.info("%d I/O line requests accepted, %d presentations, %d refused; worst wait %d cycles "
                         "(first presented at trace time %d), %d over %d", len(waits), presented, refused, worst[1],
                         worst[0], len(over), self.BOUND)
        assert not over, f"{len(over)} I/O line requests accepted more than {self.BOUND} cycles after they first " \
            f"entered ingress, worst {worst[1]} cycles, first presented at trace time {worst[0]}"
        assert not refused, f"{refused} I/O line requests refused although a tracker was available to the I/O port"
        direct = collections.Counter(wait for _, wait, first_time in waits if first_time)
        assert set(direct) <= {ACCEPT_DELAY}, f"I/O line requests accepted at their first presentation after " \
            f"{dict(direct)} cycles (cycles: count), decided {ACCEPT_DELAY} cycles after they enter ingress"


def io_accept_waits(records):
    """Pairs every presentation of an I/O line request with its outcome (a
    tracker accept record of the I/O port or an I/O refusal), in the order
    ingress decides them, and follows a refused request to its credited
    re-send. Returns [(first presentation time, cycles to acceptance,
    whether accepted at the first presentation)] and the number of
    refusals."""
    presentations = [r for r in records if r.type in (T_IO_READ, T_IO_WRITE)]
    outcomes = [r for r in records if (r.type == T_ACCEPT and r.src == AGENT_IO) or r.type == T_IO_REFUSAL]
    assert len(presentations) == len(outcomes), \
        f"{len(presentations)} I/O presentations and {len(outcomes)} accepts and refusals"
    first_seen = {}
    waits, refused = [], 0
    for request, outcome in zip(presentations, outcomes):
        key = (request.type, request.txn_id, request.line)
        first = first_seen.pop(key, request.time)
        assert outcome.time >= request.time, f"outcome {outcome} before its presentation {request}"
        if outcome.type == T_IO_REFUSAL:
            assert outcome.txn_id == request.txn_id, f"refusal {outcome} for presentation {request}"
            first_seen[key] = first
            refused += 1
            continue
        waits.append((first, outcome.time - first, first == request.time))
    assert not first_seen, f"refused I/O line requests never accepted: {sorted(first_seen)[:4]}"
    return waits, refused


@pyuvm.test()
class Dr10PartialWriteReadError(IoTest):
    """DR-10: a partial I/O write needs no memory read, since it writes only
    its strobed bytes (or merges a forced WriteBack). A read error set up on
    its line therefore changes nothing: B is OKAY, exactly the strobed bytes
    change, and the error is still there for the next read of the line."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(3, base=0x6C000, stride=4)
        bench.init_lines(lines)
        await bench.load(3, lines[1])
        await bench.store(4, lines[2], 0x5A5A, offset=8)
        await bench.quiesce()

        for line in lines:
            env.memory.inject_error("r", line << 6, AxiResp.SLVERR)
            base = bench.model.memory[line] if line != lines[2] else bench.cluster(4).line(line).data
            offset = self.rng.randrange(1, 40)
            data = self.payload(20)
            reads_before = len(self.memory_reads)
            response = await env.io.write((line << 6) + offset, data, awid=2)
            await bench.quiesce()
            reads = [read for read in self.memory_reads[reads_before:] if read[1] == line]
            assert not reads, f"line {line:#x}: the partial write read memory at cycles {[c for c, _ in reads]}"
            assert response.resp == AxiResp.OKAY, f"line {line:#x}: BRESP {response.resp}"
            want = merge_bytes(base, offset, data)
            got = env.memory.read_line(line << 6)
            assert got == want, f"line {line:#x}: memory {got:#x}, expected {want:#x}"

            response = await env.io.read(line << 6, 64, arid=2)
            assert response.resp == AxiResp.SLVERR, f"line {line:#x}: read after the write answered {response.resp}"
            bench.golden.init_line(line, env.memory.read_line(line << 6))
        await self.finish()
