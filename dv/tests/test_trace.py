import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload, ReadSharedWorkload
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.trace import TraceReader, TraceRebuild, compare_with_ports

SEEDS = [6607]

REQ_KINDS = {Kind.READ_SHARED: 0, Kind.READ_EXCLUSIVE: 1, Kind.UPGRADE: 2, Kind.WRITE_BACK: 3,
             Kind.CLEAN_EVICT: 4, Kind.ATOMIC: 5, Kind.READ_ONCE: 8, Kind.WRITE_UNIQUE: 9}


class TraceTest(BenchTest):
    """Capture, freeze, read out through APB and rebuild with the three passes."""

    filter_line = None
    ignore_low_lines = 0

    async def start_capture(self):
        self.reader = TraceReader(self.env.apb)
        self.env.watchdog.add_progress(lambda: self.reader.accesses)
        await self.reader.set_filter(self.filter_line, ignore_low_lines=self.ignore_low_lines)
        await self.reader.start()
        await RisingEdge(self.env.dut.clk)
        self.bench.port_log = []
        self.window_start = self.env.clock_reset.cycle

    async def stop_capture(self):
        self.window_end = self.env.clock_reset.cycle
        log = self.bench.port_log
        self.bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all()
        self.logger.info("trace: %d records, %d dropped, overflow %s", status["count"], status["drops"],
                         status["overflow"])
        return status, records, log

    def model_serialization(self, line):
        entries = []
        for txn in self.bench.model.serial.get(line, []):
            if txn.is_slot or not self.window_start + 4 <= txn.cycle <= self.window_end - 4:
                continue
            entries.append((txn.requester, REQ_KINDS[txn.kind], txn.txn_id))
        return entries

    def check(self, status, records, log, lines):
        assert status["drops"] == 0 and not status["overflow"], f"{status['drops']} records dropped"
        assert records, "the trace holds no record"
        rebuild = TraceRebuild(records).rebuild()
        assert not rebuild.problems, "trace rebuild: " + "; ".join(rebuild.problems[:6])
        offset, problems = compare_with_ports(records, log, (self.window_start, self.window_end),
                                              self.filter_line, self.ignore_low_lines)
        assert not problems, f"trace against the ports (offset {offset}): " + "; ".join(problems[:6])
        for line in lines:
            inside = [e for e in rebuild.order.get(line, []) if e.kind != "back-invalidation"
                      and self.window_start + 4 <= e.time - offset <= self.window_end - 4]
            traced = [(e.requester, e.opcode, e.txn_id) for e in inside]
            modelled = self.model_serialization(line)
            assert traced[:len(modelled)] == modelled or modelled[:len(traced)] == traced, \
                f"line {line:#x}: trace order {traced[:8]} differs from the model's {modelled[:8]}"
        return rebuild


@pyuvm.test()
class TraceReadShared(TraceTest):
    """ReadShared traffic on four traced lines among untraced ones; the rebuilt
    serialization of each traced line matches the reference model."""

    ignore_low_lines = 3

    def configure(self):
        return busy_config(stall=0.1)

    def prepare(self):
        self.traced = self.lines(4, base=0x40100)
        self.filter_line = self.traced[0]
        self.others = self.lines(12, base=0x40200, stride=3)
        self.bench.init_lines(self.traced + self.others)

    async def body(self):
        await self.start_capture()
        running = [True]
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.traced + self.others,
                                              mix={"load": 60, "evict": 15, "silent": 25}, depth=2, rate=0.15,
                                              stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, 400)
        running[0] = False
        await self.bench.quiesce()
        status, records, log = await self.stop_capture()
        self.check(status, records, log, self.traced)
        await self.finish()


@pyuvm.test()
class TraceHotLineBurst(TraceTest):
    """A traced hot line that all 16 clusters read and one then writes, so
    that each write invalidates 15 sharers, on top of ReadShared traffic at
    full load: the single-line filter drops no record."""

    def prepare(self):
        self.hot = self.lines(1, base=0x40300)[0]
        self.filter_line = self.hot
        self.others = self.lines(48, base=0x40400, stride=3)
        self.bench.init_lines([self.hot] + self.others)

    async def body(self):
        bench = self.bench
        await self.start_capture()
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = ReadSharedWorkload(cluster.rng, self.others, depth=6, keep=8,
                                                  stop=lambda: not running[0])
        for round_index in range(4):
            loads = [bench.start(c, Op("load", self.hot, 8 * (c % 8))) for c in range(16)]
            for done in loads:
                await done.wait()
            writer = (5 * round_index + 3) % 16
            await bench.store(writer, self.hot, 0xC0DE_0000 + round_index, offset=0)
        running[0] = False
        await bench.quiesce()
        status, records, log = await self.stop_capture()
        invalidates = [r for r in records if r.type == 0x10]
        self.logger.info("%d Invalidate records on the hot line", len(invalidates))
        assert len(invalidates) >= 4 * 15, f"{len(invalidates)} Invalidate records, expected at least 60"
        self.check(status, records, log, [self.hot])
        await self.finish()
