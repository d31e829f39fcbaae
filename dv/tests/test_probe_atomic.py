import collections
import itertools
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb import perf
from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import E, I, M, S, Op, RandomWorkload, SetGate
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.directory import DirState
from mhn_tb.refmodel.transaction import FORCED, INV_ACK, STAND_IN

SEEDS = [3301, 3302, 3303]
TIMEOUT = 2400

WAY_MASK = 0x0200
LINE_BYTES = 64
OPERATIONS = 10
CAS = 9
IO_IDS = 4
HOT_MIX = {"load": 25, "store": 20, "atomic": 35, "evict": 15, "silent": 5}
SWEEP = [-2, 0, 1, 2, 3, 4, 12, 30]
OWNED_MIX = {"load": 25, "store": 30, "atomic": 30, "evict": 15}


def word_at(data, offset, size):
    width = 64 if size else 32
    return data >> (8 * offset) & ((1 << width) - 1)


class AtomicStream:
    """Operation and size of each Atomic, taken in turn from a shuffled cycle
    of every pair to send each one early in every run. Compare-and-swap comes
    three times as often as the others, because on a hot line other writes
    often change its word before it runs."""

    def __init__(self, rng):
        pairs = [(op, size) for op in range(OPERATIONS) for size in (0, 1)] + [(CAS, 0), (CAS, 1)] * 2
        rng.shuffle(pairs)
        self.pairs = itertools.cycle(pairs)


class AtomicWorkload(RandomWorkload):
    """Three in four compare-and-swaps compare with the newest value of the
    golden history, to make both outcomes frequent. Operand bits that the
    size does not use are random."""

    def __init__(self, rng, lines, stream, golden, results, **kwargs):
        super().__init__(rng, lines, **kwargs)
        self.stream = stream
        self.golden = golden
        self.results = results

    def make(self, kind, line):
        if kind != "atomic":
            return super().make(kind, line)
        rng = self.rng
        amo_op, size = next(self.stream.pairs)
        width = 8 if size else 4
        offset = rng.randrange(0, LINE_BYTES, width)
        operand = rng.getrandbits(128)
        if amo_op == CAS and rng.random() < 0.75:
            compare = word_at(self.golden.newest(line), offset, size)
            operand = operand & ~((1 << (8 * width)) - 1) | compare
        op = Op("atomic", line, offset, size=size, amo_op=amo_op, operand=operand)
        op.done = self.finished
        return op

    def finished(self, op):
        old, error = op.result
        hit = op.amo_op == CAS and not error and old == op.operand & ((1 << (64 if op.size else 32)) - 1)
        self.results[(op.amo_op, op.size)] += 1
        if hit:
            self.results["cas hit"] += 1


class AtomicProbe(BenchTest):
    """Random traffic heavy in Atomics, checked by the golden history and the
    reference model, with the four invariants swept every cycle."""

    mix = HOT_MIX
    cycles = 3000
    depth = 2
    rate = 0.3
    stall = 0.2
    way_mask = None
    gated = False
    io_streams = 0
    memory_latency = (20, 60)

    def configure(self):
        config = busy_config(memory_latency=self.memory_latency, stall=self.stall)
        config.memory.write_latency = (10, 30)
        return config

    def working_lines(self):
        return self.lines(4, base=0x48000, stride=5)

    def prepare(self):
        self.working_set = self.working_lines()
        self.bench.init_lines(sorted(set(self.working_set)))
        self.bench.check_every_cycle()
        self.bench.io_enabled = bool(self.io_streams)
        self.rng = random.Random(self.seed())
        self.results = collections.Counter()
        self.met = collections.Counter()
        self.evicted = collections.defaultdict(list)
        self.served = collections.Counter()
        self.bench.listeners.append(self.follow)

    def follow(self, kind, cycle, txn):
        if kind == "evict":
            self.evicted[txn.line].append(cycle)
            self.met["eviction"] += 1
            return
        if kind == "retire":
            self.served[txn.kind.name] += 1
        if kind in ("forced", "standin"):
            self.served[Kind.WRITE_BACK.name] += 1
        if kind != "retire" or txn.kind != Kind.ATOMIC or txn.decision is None:
            return
        before = txn.decision.before.state
        answers = set(txn.answers.values())
        if before == DirState.I:
            self.met["atomic on I"] += 1
        elif before == DirState.S:
            self.met["atomic on S"] += 1
        elif FORCED in answers:
            self.met["atomic on M, forced WriteBack"] += 1
        elif STAND_IN in answers:
            self.met["atomic on M, WriteBack in the chain"] += 1
        elif INV_ACK in answers:
            self.met["atomic on E"] += 1
        if any(txn.cycle <= evicted <= cycle for evicted in self.evicted[txn.line]):
            self.met["atomic meets eviction of its line"] += 1

    def io_access(self, rng):
        line = rng.choice(self.working_set)
        if rng.random() < 0.4:
            return line * LINE_BYTES, LINE_BYTES
        offset = rng.randrange(0, LINE_BYTES, 4)
        return line * LINE_BYTES + offset, rng.randrange(4, LINE_BYTES - offset + 1, 4)

    async def body(self):
        bench = self.bench
        await self.directed()
        if self.way_mask is not None:
            await bench.write_register(WAY_MASK, self.way_mask)
        running = [True]
        stream = AtomicStream(random.Random(self.rng.getrandbits(32)))
        gate = SetGate(self.env.build_config.sf_sets) if self.gated else None
        for cluster in bench.clusters:
            cluster.workload = AtomicWorkload(cluster.rng, self.working_set, stream, bench.golden, self.results,
                                              mix=self.mix, depth=self.depth, rate=self.rate,
                                              stop=lambda: not running[0], gate=gate)
        streams = [cocotb.start_soon(bench.io_stream(running, random.Random(self.rng.getrandbits(32)),
                                                     self.io_access, axi_id))
                   for axi_id in range(self.io_streams)]
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        for task in streams:
            await task
        await self.finish(limit=40000)

        accepted = len(bench.model.admission.acceptances)
        atomics = sum(count for key, count in self.results.items() if isinstance(key, tuple))
        self.logger.info("%d acceptances, %d refusals, %d Atomics (%d compare-and-swap hits), %d reads checked, "
                         "%d I/O reads, %d I/O writes, met %s, checks %s", accepted,
                         len(bench.model.admission.refusals), atomics, self.results["cas hit"],
                         bench.golden.checked, bench.io_reads, bench.io_writes, dict(self.met),
                         dict(bench.checker.checks) | dict(bench.port_checker.checks))

        missing = [(op, size) for op in range(OPERATIONS) for size in (0, 1) if not self.results[(op, size)]]
        assert not missing, f"no Atomic completed for (operation, size) {missing}"
        assert self.results["cas hit"], "no compare-and-swap found its compare value"
        assert atomics > accepted // 8, f"only {atomics} Atomics in {accepted} acceptances"
        if self.io_streams:
            assert bench.io_reads and bench.io_writes, "the I/O master made no read or no write"
        unmet = [case for case in self.cases() if not self.met[case]]
        assert not unmet, f"the traffic never made {unmet}"

        self.logger.info("served by kind %s", dict(self.served))
        absent = [kind.name for kind in self.kinds() if not self.served[kind.name]]
        assert not absent, f"no {absent} was served"

    async def directed(self):
        pass

    def cases(self):
        return ["atomic on I", "atomic on S", "atomic on E", "atomic on M, forced WriteBack"]

    def kinds(self):
        kinds = [Kind.READ_SHARED, Kind.READ_EXCLUSIVE, Kind.WRITE_BACK, Kind.CLEAN_EVICT, Kind.ATOMIC]
        return kinds + ([Kind.READ_ONCE, Kind.WRITE_UNIQUE] if self.io_streams else [])


@pyuvm.test()
class AtomicsHotLines(AtomicProbe):
    """Sixteen clusters send Atomics of every operation and size to four hot
    lines, among loads, stores and evictions of the same lines, so that
    ReadShared, ReadExclusive, Upgrade, WriteBack and CleanEvict meet them in
    the chains. Four I/O streams read and write the same lines, whole and
    in part."""

    io_streams = IO_IDS

    def kinds(self):
        # CleanEvict is counted but not required, because a hot line is seldom clean in its holder
        return [kind for kind in super().kinds() if kind != Kind.CLEAN_EVICT]


@pyuvm.test()
class AtomicsUnderEviction(AtomicProbe):
    """Atomics to lines of one set that evict each other, with two ways
    allowed, so that back-invalidations meet Atomics waiting on their line.
    Then Atomics race forwards and WriteBacks on lines that another cluster
    holds in M or E, with an eviction of the line timed against each."""

    mix = OWNED_MIX
    way_mask = 0x0003
    cycles = 2500

    def working_lines(self):
        return self.same_set(8, set_index=13)

    def cases(self):
        return super().cases() + ["eviction", "atomic meets eviction of its line",
                                  "atomic on M, WriteBack in the chain"]

    async def directed(self):
        """The owner holds the line in M, in E, or in S with the other
        cluster. An Atomic and a request of the line are sent in either order,
        from the request two cycles ahead to the Atomic 30 cycles ahead: the
        owner's WriteBack (M), the other cluster's ReadShared (E) or the
        owner's Upgrade (S). With them the evictor fills the next line of the
        set, which has one way, so the line is evicted before, between or
        after them."""
        bench = self.bench
        env = self.env
        victims = self.same_set(len(SWEEP) * 3, set_index=41, first_tag=3)
        bench.init_lines(victims)
        await bench.write_register(WAY_MASK, 0x0001)
        owner, atomic_user, other, evictor = 2, 5, 9, 14
        for index, line in enumerate(victims):
            state = (M, E, S)[index % 3]
            word = 8 * (index % 8)
            if state == M:
                await bench.store(owner, line, 0x7000 + index, offset=word, readexclusive=True)
            else:
                await bench.load(owner, line)
            if state == S:
                await bench.load(other, line)
            await bench.quiesce()
            assert bench.cluster(owner).state(line) == state, f"o holds {bench.cluster(owner).state(line)}"

            offset = SWEEP[index // 3]
            atomic = (atomic_user, Op("atomic", line, word, size=index % 2, amo_op=index % OPERATIONS,
                                      operand=self.rng.getrandbits(128)))
            if state == M:
                request = (owner, Op("evict", line))
            elif state == E:
                request = (other, Op("load", line))
            else:
                request = (owner, Op("store", line, word ^ 8, value=0x5000 + index))
            first, second = (atomic, request) if offset >= 0 else (request, atomic)
            done = [bench.start(*first)]
            await ClockCycles(env.dut.clk, abs(offset))
            done.append(bench.start(*second))
            newcomer = victims[(index + 1) % len(victims)]
            done.append(bench.start(evictor, Op("load", newcomer)))
            for event in done:
                await event.wait()
            await bench.quiesce()
            for cluster in (owner, other, evictor):
                for held in (line, newcomer):
                    if bench.cluster(cluster).state(held) != I:
                        await bench.evict(cluster, held)
        await bench.quiesce()


@pyuvm.test()
class AtomicsUnderEvictionGated(AtomicsUnderEviction):
    """As AtomicsUnderEviction, with the random traffic on four lines in each
    of twelve sets with two ways, let into each set one operation at a time,
    so that the model knows every victim. Atomics meet evictions of their
    line only in the directed sweep."""

    gated = True
    cycles = 4000

    def working_lines(self):
        return [line for index in range(12) for line in self.same_set(4, set_index=3 + 17 * index)]


class AtomicMixTraffic(perf.MixTraffic):
    """The performance mix with Atomics of every operation and size on any
    line, whatever the cluster holds."""

    WANTED = dict(perf.MixTraffic.WANTED, atomic=(I, S, E, M))

    def make(self, kind, line):
        if kind != "atomic":
            return super().make(kind, line)
        rng = self.rng
        amo_op, size = rng.randrange(OPERATIONS), rng.randrange(2)
        offset = rng.randrange(0, LINE_BYTES, 8 if size else 4)
        return Op("atomic", line, offset, size=size, amo_op=amo_op, operand=rng.getrandbits(128))


THROUGHPUT_MIX = {"atomic": 50, "readshared": 25, "readexclusive": 10, "upgrade": 5, "writeback": 5,
                  "cleanevict": 5}
KIND_NAMES = dict(perf.KIND_NAMES, atomic="ATOMIC")
THROUGHPUT_WARM_UP = 1000
THROUGHPUT_MEASURED = 6000
THROUGHPUT_DEPTH = 7


@pyuvm.test()
class AtomicsThroughput(BenchTest):
    """Acceptances per cycle and Atomic latency with half the requests
    Atomics, from 16 clusters at full load on a working set that fits the
    filter, with 50-cycle memory. The requirements set no target for this
    mix, so the figures are reported and only the checks can fail."""

    def configure(self):
        return perf.perf_config(50)

    def prepare(self):
        self.working_set = perf.working_set(self.env.build_config)
        self.bench.init_lines(self.working_set)
        self.bench.check_every_cycle()
        self.sent = {}
        self.latencies = []
        self.held = []
        self.bench.listeners.append(self.retired)
        self.reads = collections.Counter()
        self.writes = collections.Counter()
        self.window = None
        self.port_samples = collections.Counter()
        self.bench.message_hooks.append(self.memory_ids)
        self.bench.cycle_hooks.append(self.sample_ids)
        self.env.monitors["req"].listeners.append(self.request_sent)
        self.env.monitors["dat_out"].listeners.append(self.atomic_answered)

    def request_sent(self, cycle, msg):
        if msg.opcode == Kind.ATOMIC:
            self.sent[(msg.src, msg.txn_id)] = cycle

    def retired(self, kind, cycle, txn):
        if kind == "retire" and not txn.is_slot:
            self.held.append((txn.kind.name, txn.cycle, cycle))

    def memory_ids(self, cycle, pending):
        for channel, table, step in (("m_ar", self.reads, 1), ("m_r", self.reads, -1), ("m_aw", self.writes, 1),
                                     ("m_b", self.writes, -1)):
            for beat in pending.get(channel, ()):
                table[beat["id"]] += step
        if self.window is not None and self.window[0] <= cycle <= self.window[1]:
            self.port_samples["lines out"] += len(pending.get("dat_out", ())) + len(pending.get("m_w", ()))

    def sample_ids(self, cycle):
        if self.window is None or not self.window[0] <= cycle <= self.window[1]:
            return
        idle = sum(1 for axi_id in range(32) if not self.reads[axi_id] and not self.writes[axi_id])
        self.port_samples["cycles"] += 1
        self.port_samples["reads"] += sum(self.reads.values())
        self.port_samples["writes"] += sum(self.writes.values())
        self.port_samples["idle"] += idle
        self.port_samples["none idle"] += not idle

    def atomic_answered(self, cycle, msg):
        if msg.opcode == 2:
            sent = self.sent.pop((msg.dst, msg.txn_id), None)
            if sent is not None:
                self.latencies.append((sent, cycle - sent))

    async def body(self):
        bench = self.bench
        build = self.env.build_config

        running = [True]
        tally = perf.MixTally(THROUGHPUT_MIX)
        for cluster in bench.clusters:
            cluster.workload = AtomicMixTraffic(cluster.rng, self.working_set, tally, depth=THROUGHPUT_DEPTH,
                                                stop=lambda: not running[0])
        start = self.env.clock_reset.cycle + THROUGHPUT_WARM_UP
        self.window = (start, start + THROUGHPUT_MEASURED)
        await ClockCycles(self.env.dut.clk, THROUGHPUT_WARM_UP + THROUGHPUT_MEASURED)
        end = self.env.clock_reset.cycle
        running[0] = False
        await self.finish()

        admission = bench.model.admission
        value, accepted, window = perf.rate(admission, start, end)
        counts = collections.Counter(kind.name for cycle, _, kind in admission.acceptances if start <= cycle <= end)
        total = sum(counts.values()) or 1
        shares = {name: round(counts[name] / total, 4) for name in KIND_NAMES.values()}

        reasons = collections.Counter(reason for cycle, _, _, reason in admission.decisions
                                      if reason is not None and start <= cycle <= end)
        refusals = sum(reasons.values())

        held = collections.defaultdict(list)
        for name, accepted_at, retired_at in self.held:
            if start <= accepted_at <= end:
                held[name].append(retired_at - accepted_at)
        in_use = sum(min(retired_at, end) - max(accepted_at, start) for _, accepted_at, retired_at in self.held
                     if accepted_at <= end and retired_at >= start) / window
        steps = sorted([(accepted_at, 1) for _, accepted_at, _ in self.held] +
                       [(retired_at, -1) for _, _, retired_at in self.held])
        peak = max(itertools.accumulate(step for _, step in steps))
        self.logger.info("refusals by reason %s; %.1f trackers in use on average, %d at most; mean cycles from "
                         "acceptance to retirement by type %s", dict(reasons), in_use, peak,
                         {name: round(sum(values) / len(values), 1) for name, values in held.items()})

        samples = self.port_samples
        cycles = samples["cycles"] or 1
        self.logger.info("memory port over the window: %.1f reads and %.1f writes outstanding on average, %.1f of 32 "
                         "IDs with neither, none such in %.1f%% of the cycles; %.3f lines per cycle left the data "
                         "buffer on DAT out and memory W", samples["reads"] / cycles, samples["writes"] / cycles,
                         samples["idle"] / cycles, 100 * samples["none idle"] / cycles, samples["lines out"] / cycles)

        latency = sorted(delay for sent, delay in self.latencies if start <= sent <= end)
        assert latency, "no Atomic was answered in the window"
        mean = sum(latency) / len(latency)
        median = latency[len(latency) // 2]
        tail = latency[min(len(latency) - 1, int(0.99 * len(latency)))]
        text = (f"{value:.3f} accepted requests per cycle over {window} cycles after a {THROUGHPUT_WARM_UP}-cycle "
                f"warm-up with {shares['ATOMIC']:.1%} Atomics (no target), {refusals} refusals; Atomic latency "
                f"from REQ to AtomicData {mean:.1f} cycles mean, {median} median, {tail} at the 99th percentile, "
                f"{latency[-1]} worst over {len(latency)} Atomics; make test, "
                f"test_probe_atomic.AtomicsThroughput, {build.name} build")
        self.logger.info("requests issued by kind %s, acceptances by type %s, shares %s", dict(tally.count),
                         dict(counts), shares)
        self.logger.info(text)
        perf.report("atomic_throughput", build.name, text)
        assert abs(shares["ATOMIC"] - THROUGHPUT_MIX["atomic"] / sum(THROUGHPUT_MIX.values())) <= 0.05, \
            f"Atomics are {shares['ATOMIC']:.1%} of the acceptances, not about half"
