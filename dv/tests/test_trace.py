import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload
from mhn_tb.refmodel.trace import TraceFilter, compare_with_ports, reference_records
from mhn_tb.tracecheck import TraceCheck, mutations
from mhn_tb.tracereader import TraceReader

SEEDS = [6607]

READ_SHARED_MIX = {"load": 60, "evict": 15, "silent": 25}
FULL_MIX = {"load": 40, "store": 25, "atomic": 10, "evict": 15, "silent": 10}


class TraceTest(BenchTest):
    """Capture from an idle slice, freeze or stop, read out through APB and
    rebuild with the three passes."""

    trace_filter = TraceFilter()

    async def start_capture(self, trace_filter=None, pre=2048, post=2048):
        self.reader = TraceReader(self.env.apb, self.env.watchdog)
        self.trace_filter = trace_filter or self.trace_filter
        await self.reader.set_filter(self.trace_filter)
        await self.reader.start(pre, post)
        await RisingEdge(self.env.dut.clk)
        self.bench.port_log = []
        self.window_start = self.env.clock_reset.cycle
        self.writes = []
        self.bench.listeners.append(lambda kind, cycle, payload: self.writes.append(payload[0])
                                    if kind == "write" and self.bench.port_log is not None else None)

    async def stop_capture(self, last=None):
        self.window_end = self.env.clock_reset.cycle
        log = self.bench.port_log
        self.bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all(last)
        self.logger.info("trace: %d records, %d dropped, overflow %s", status["count"], status["drops"],
                         status["overflow"])
        return status, records, log

    def model_serialization(self, line):
        return [(txn.requester, int(txn.kind), 0xFF if txn.is_slot else txn.txn_id)
                for txn in self.bench.model.serial.get(line, [])]

    def check(self, status, records, log, lines):
        reference = [r for r in reference_records(log, self.bench.model, self.window_start, self.writes)
                     if self.trace_filter.passes_record(r)]
        line_zero = self.trace_filter.passes(0, 0x21, 17, 0, None)
        own = TraceCheck(reference, line_zero=line_zero).run()
        assert not own.problems, "rebuild of the reference model's records: " + "; ".join(own.problems[:6])
        for line in lines:
            assert own.serialization(line) == self.model_serialization(line), \
                f"line {line:#x}: the reference records rebuild as {own.serialization(line)[:8]}"

        assert records, "the trace holds no record"
        check = TraceCheck(records, status, line_zero=line_zero).run()
        assert not check.problems, "trace rebuild: " + "; ".join(check.problems[:6])
        offset, problems = compare_with_ports(records, log, (self.window_start, self.window_end), self.trace_filter)
        assert not problems, f"trace against the ports (offset {offset}): " + "; ".join(problems[:6])
        for line in lines:
            traced = check.serialization(line)
            modelled = self.model_serialization(line)
            assert traced == modelled, \
                f"line {line:#x}: trace order {traced[:8]} differs from the model's {modelled[:8]}"
            for step, txn in zip(check.order[line], self.bench.model.serial[line]):
                before = txn.before if txn.before is not None else None
                if before is not None:
                    assert str(step.before) == str(before), \
                        f"line {line:#x}: {step} rebuilt on {step.before}, the model looked up {before}"
        return check

    async def io_traffic(self, lines, count, running):
        """I/O reads and writes of whole and partial lines, checked against
        the golden history."""
        rng = random.Random(self.bench.rng.getrandbits(32))
        golden = self.bench.golden
        done = [0]

        async def one(index):
            line = rng.choice(lines)
            offset = rng.choice([0, 0, 8, 24])
            length = 64 - offset if rng.random() < 0.5 else 8
            addr = (line << 6) + offset
            if rng.random() < 0.5:
                issue = golden.now()
                response = await self.env.io.read(addr, length, arid=index % 4)
                complete = golden.now()
                for position, value in enumerate(bytes(response.data)):
                    byte = addr + position
                    golden.check_read(byte >> 6, value << (8 * (byte & 63)), 1 << (byte & 63), issue, complete,
                                      "I/O read")
            else:
                await self.env.io.write(addr, rng.getrandbits(8 * length).to_bytes(length, "little"),
                                        awid=index % 4)
            done[0] += 1

        for index in range(count):
            if not running[0]:
                break
            cocotb.start_soon(one(index))
            await ClockCycles(self.env.dut.clk, rng.randint(20, 60))
        for _ in range(20000):
            if done[0] >= index + 1:
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError("I/O accesses not complete")


@pyuvm.test()
class TraceReadShared(TraceTest):
    """ReadShared traffic on four traced lines among untraced ones; the rebuilt
    serialization of each traced line matches the reference model."""

    def configure(self):
        return busy_config(stall=0.1)

    def prepare(self):
        self.traced = self.lines(4, base=0x40100)
        self.others = self.lines(12, base=0x40200, stride=3)
        self.bench.init_lines(self.traced + self.others)

    async def body(self):
        await self.start_capture(TraceFilter.line(self.traced[0], ignore_low_lines=3))
        running = [True]
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.traced + self.others, mix=READ_SHARED_MIX, depth=2,
                                              rate=0.15, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, 400)
        running[0] = False
        await self.bench.quiesce()
        status, records, log = await self.stop_capture()
        self.check(status, records, log, self.traced)
        await self.finish()


@pyuvm.test()
class TraceMixed(TraceTest):
    """Loads, stores, atomics, evictions and I/O reads and writes on eight
    traced lines among untraced ones. The three passes rebuild every traced
    line's serialization as the reference model has it, and every mutated
    copy of the readout (one record deleted or moved) is reported."""

    def configure(self):
        return busy_config(stall=0.1)

    def prepare(self):
        self.bench.io_enabled = True
        self.traced = self.lines(8, base=0x40500)
        self.others = self.lines(8, base=0x40600, stride=3)
        self.bench.init_lines(self.traced + self.others)

    async def body(self):
        await self.start_capture(TraceFilter.line(self.traced[0], ignore_low_lines=7))
        running = [True]
        # the I/O port keeps to two of the traced lines, because the model
        # cannot tell the order of I/O and cluster requests to one line
        shared, io_lines = self.traced[:6], self.traced[6:]
        for cluster in self.bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, shared + self.others, mix=FULL_MIX, depth=2,
                                              rate=0.1, stop=lambda: not running[0])
        await self.io_traffic(io_lines, 12, running)
        await ClockCycles(self.env.dut.clk, 100)
        running[0] = False
        await self.bench.quiesce()
        status, records, log = await self.stop_capture()
        check = self.check(status, records, log, self.traced)
        kinds = sorted({step.opcode for entries in check.order.values() for step in entries})
        self.logger.info("%d records, %d serialized transactions, request kinds %s", len(records),
                         sum(len(entries) for entries in check.order.values()), kinds)
        assert {0, 1, 5, 8, 9} <= set(kinds), f"the traffic made only request kinds {kinds}"

        rng = random.Random(self.bench.rng.getrandbits(32))
        for description, copy in mutations(records, rng, 16):
            mutated = TraceCheck(copy, status, line_zero=False).run()
            assert mutated.problems, f"the checker found nothing wrong with a readout where it {description}"
            self.logger.info("%s: %s", description, mutated.problems[0])
        await self.finish()
