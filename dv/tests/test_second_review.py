import collections

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from mhn_tb import perf
from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import M, Op, RandomWorkload, ReadSharedWorkload
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.trace import TraceFilter
from mhn_tb.tracecheck import TraceCheck
from mhn_tb.tracereader import TraceReader

SEEDS = [9901]


class ReviewTest(BenchTest):
    def prepare(self):
        self.bench.io_enabled = True
        self.events = []
        self.bench.listeners.append(lambda kind, cycle, payload: self.events.append((kind, cycle, payload)))


@pyuvm.test()
class SameIdWriteOrder(ReviewTest):
    """SR-2: two I/O writes with one AWID, the first to a line held up by an
    owner that does not yet answer its Invalidate. A cluster that sees the
    second write's data must also see the first's."""

    async def body(self):
        bench = self.bench
        env = self.env
        first, second = self.lines(2, base=0x40700, stride=5)
        bench.init_lines([first, second])
        await bench.store(1, first, 0x1)
        env.interconnect.hold("snp", 1)
        older = bytes([0xA1] * 64)
        newer = bytes([0xB2] * 64)
        write_first = cocotb.start_soon(env.io.write(first << 6, older, awid=3))
        await ClockCycles(env.dut.clk, 20)
        write_second = cocotb.start_soon(env.io.write(second << 6, newer, awid=3))
        for _ in range(6):
            data = await bench.load(2, second)
            assert data & 0xFF != 0xB2, "the later same-ID write is visible while the earlier one waits"
            await bench.evict(2, second, silent=True)
            await ClockCycles(env.dut.clk, 40)
        env.interconnect.release("snp", 1)
        await write_first
        await write_second
        seen = 0
        for _ in range(50):
            data = await bench.load(2, second)
            await bench.evict(2, second, silent=True)
            if data & 0xFF == 0xB2:
                seen = 1
                break
        assert seen, "the second write never became visible"
        data = await bench.load(2, first)
        assert data & 0xFF == 0xA1, "the earlier same-ID write is not visible after the later one"
        await self.finish()


@pyuvm.test()
class ReadExclusiveInstallsModified(ReviewTest):
    """SR-3: a line received for a ReadExclusive, from memory or from a dirty
    owner, is installed in M, so its eviction writes it back to memory."""

    async def body(self):
        bench = self.bench
        line = self.lines(1, base=0x40800)[0]
        bench.init_lines([line])
        await bench.store(1, line, 0x3131, offset=0, readexclusive=True)
        await bench.store(2, line, 0x3232, offset=8, readexclusive=True)
        assert bench.cluster(2).state(line) == M
        await bench.evict(2, line)
        await bench.quiesce()
        value = self.env.memory.read_line(line << 6)
        assert value & 0xFFFF == 0x3131 and value >> 64 & 0xFFFF == 0x3232, \
            "the dirty line taken by ReadExclusive did not reach memory on its WriteBack"
        pulls = [p for k, _, p in self.events if k == "active" and p.kind == Kind.WRITE_BACK]
        assert pulls and str(pulls[-1].decision.before) == "E{2}"
        await self.finish()


@pyuvm.test()
class IoReadsAgainstDataBuffer(ReviewTest):
    """SR-4: many I/O reads in flight while R is back-pressured hold at most
    16 data buffer lines, so cluster traffic keeps moving and every read
    returns in order per ID."""

    async def body(self):
        bench = self.bench
        env = self.env
        io_lines = self.lines(64, base=0x40900)
        others = self.lines(32, base=0x40A00, stride=3)
        bench.init_lines(io_lines + others)
        env.io.backpressure(r=Pacing(stall=0.95))
        reads = [cocotb.start_soon(env.io.read(io_lines[k] << 6, 128, arid=k % 4))
                 for k in range(0, 64, 2)]
        await ClockCycles(env.dut.clk, 50)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, others, mix={"load": 70, "silent": 30}, depth=2,
                                              rate=0.3, stop=lambda: not running[0])
        before = sum(sum(c.completed.values()) for c in bench.clusters)
        await ClockCycles(env.dut.clk, 600)
        progress = sum(sum(c.completed.values()) for c in bench.clusters) - before
        running[0] = False
        assert progress > 50, f"cluster traffic nearly stopped behind the I/O reads ({progress} operations)"
        env.io.backpressure()
        for read in reads:
            response = await read
            assert response.resp == AxiResp.OKAY
        await self.finish()


@pyuvm.test()
class BackInvalidationInAcceptOrder(ReviewTest):
    """SR-5: with one way in the partition every allocation in the set evicts.
    The victim line has an active transaction and waiters; the slot's accept
    record names the transaction it follows, and the rebuilt order of the
    line matches the model."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = self.same_set(2, set_index=9)
        bench.init_lines([victim, newcomer])
        await bench.write_register(0x0200, 0x0001)
        reader = TraceReader(env.apb, env.watchdog)
        await reader.set_filter(TraceFilter.line(victim))
        await reader.start()
        await bench.store(1, victim, 0x55)
        env.interconnect.hold("snp", 1)
        waiters = [bench.start(c, Op("load", victim)) for c in (2, 3, 4)]
        await ClockCycles(env.dut.clk, 30)
        evicting = bench.start(9, Op("load", newcomer))
        await ClockCycles(env.dut.clk, 30)
        env.interconnect.release("snp", 1)
        for done in waiters + [evicting]:
            await done.wait()
        await bench.quiesce()
        await reader.stop()
        status, records = await reader.read_all()
        assert status["drops"] == 0
        slots = [r for r in records if r.type == 0x31]
        assert slots, "no back-invalidation accept record for the victim line"
        rebuild = TraceCheck(records, status, line_zero=False).run()
        assert not rebuild.problems, "; ".join(rebuild.problems[:5])
        traced = [(e.requester, e.opcode) for e in rebuild.order[victim]]
        modelled = [(t.requester, 10 if t.is_slot else int(t.kind)) for t in bench.model.serial[victim]]
        assert traced == modelled[-len(traced):], f"trace order {traced}, model order {modelled}"
        await self.finish()


@pyuvm.test()
class SharesUnderWeights(ReviewTest):
    """Classes 0 to 3 with weights 8, 4, 2 and 1 and four clusters each, every
    cluster always having a request ready, reset values otherwise: each
    cluster's share of the acceptances over 20,000 cycles after a 1,000-cycle
    warm-up is within 10% of w / 60."""

    def configure(self):
        return perf.perf_config(50)

    async def body(self):
        bench = self.bench
        env = self.env
        for cluster in range(16):
            await bench.write_register(0x0100 + 4 * cluster, (cluster // 4) << 4)
        await bench.write_register(0x0180, 8 | 4 << 4 | 2 << 8 | 1 << 12)
        lines = [0x41000 + (k * 131) % 8192 for k in range(1024)]
        bench.init_lines(lines)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = ReadSharedWorkload(cluster.rng, lines, depth=12, stop=lambda: not running[0])
        start = env.clock_reset.cycle
        await ClockCycles(env.dut.clk, perf.WARM_UP + perf.MEASURED)
        end = env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()
        counts = collections.Counter(r for cycle, r, _ in bench.model.admission.acceptances
                                     if start + perf.WARM_UP <= cycle <= end)
        total = sum(counts.values())
        weights = [8, 4, 2, 1]
        shares = {c: counts[c] / total for c in range(16)}
        errors = {c: shares[c] * 60 / weights[c // 4] - 1 for c in range(16)}
        worst = max(range(16), key=lambda c: abs(errors[c]))
        self.logger.info("shares x 60 %s", {c: round(s * 60, 2) for c, s in shares.items()})
        text = (f"{total} acceptances, worst share cluster {worst} at {shares[worst] * 60:.2f}/60 against "
                f"{weights[worst // 4]}/60 ({errors[worst] * 100:+.1f}%), limit 10%; "
                f"make test, test_second_review.SharesUnderWeights, {env.build_config.name} build")
        perf.report("shares", env.build_config.name, text)
        self.logger.info(text)
        self.capacity(start + perf.WARM_UP, end, total)
        wrong = {c: round(shares[c] * 60, 2) for c in range(16) if abs(errors[c]) > 0.1}
        assert not wrong, f"clusters outside 10% of their weight (share x 60): {wrong}"
        bench.final_checks()

    def capacity(self, start, end, accepted):
        """Where the acceptance rate goes, from the port messages and the
        model: trackers in use per cycle (accepted and not yet past their last
        port event), their hold time split into the wait behind an earlier
        request for the same line and the rest, credits set aside before
        their request arrives, and refusals by reason. A tracker frees some
        cycles after its last port event, so the counts are lower bounds."""
        model = self.bench.model
        admission = model.admission
        trackers = self.env.build_config.trackers
        window = end - start
        in_use = [0] * (window + 2)
        holds = []
        chain_waits = []
        for serial in model.serial.values():
            previous = None
            for txn in serial:
                if txn.is_slot or txn.is_io or not txn.retired:
                    previous = txn
                    continue
                first, last = max(txn.cycle, start), min(txn.last_event, end + 1)
                if first < last:
                    in_use[first - start] += 1
                    in_use[last - start] -= 1
                if start <= txn.cycle <= end:
                    holds.append(txn.last_event - txn.cycle)
                    behind = previous.last_event - txn.cycle if previous is not None else 0
                    chain_waits.append(min(max(behind, 0), holds[-1]))
                previous = txn
        level = 0
        total_use = 0
        peak = 0
        full = 0
        histogram = collections.Counter()
        for cycle in range(window):
            level += in_use[cycle]
            total_use += level
            peak = max(peak, level)
            full += level >= trackers - 8
            histogram[16 * (level // 16)] += 1
        mean_use = total_use / window

        # credits set aside from the grant to the credited request
        earmarks = []
        for r in range(16):
            credited = sorted(t.cycle for t in model.retired if t.requester == r and t.credited and not t.is_slot)
            grants = admission.grants_sent[r]
            for grant, used in zip(grants, credited):
                if start <= grant <= end and used >= grant:
                    earmarks.append(used - grant)
        decided = [reason for cycle, _, _, reason in admission.decisions if start <= cycle <= end]
        reasons = collections.Counter(reason for reason in decided if reason is not None)
        mean_hold = sum(holds) / len(holds) if holds else 0.0
        mean_chain = sum(chain_waits) / len(chain_waits) if chain_waits else 0.0
        chained = sum(1 for wait in chain_waits if wait > 0)
        mean_earmark = sum(earmarks) / len(earmarks) if earmarks else 0.0
        text = (f"{accepted / window:.3f} accepted per cycle, {len(decided) / window:.3f} requests decided per cycle "
                f"at REQ; trackers in use {mean_use:.1f} on average of {trackers} "
                f"(peak {peak}, {full / window:.1%} of cycles within 8 of all); hold {mean_hold:.1f} cycles from "
                f"acceptance to the last port event, of which {mean_chain:.1f} behind an earlier request for the "
                f"line ({chained} of {len(holds)} requests waited in a chain); {len(earmarks)} credits set aside "
                f"{mean_earmark:.1f} cycles on average before their request; refusals by reason {dict(reasons)}; "
                f"make test, test_second_review.SharesUnderWeights, {self.env.build_config.name} build")
        self.logger.info("capacity: %s", text)
        self.logger.info("cycles by trackers in use, in bands of 16 from the key: %s", dict(sorted(histogram.items())))
        perf.report("shares_capacity", self.env.build_config.name, text)
