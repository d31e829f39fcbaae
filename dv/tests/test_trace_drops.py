import collections

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.benchtest import BenchTest, results_dir
from mhn_tb.env import TbConfig
from mhn_tb.interconnect import InterconnectConfig
from mhn_tb.memory import MemoryConfig
from mhn_tb.refmodel.directory import bits
from mhn_tb.refmodel.protocol import Snoop
from mhn_tb.refmodel.trace import (FILTER_ADDR_HI, FILTER_ADDR_LO, FILTER_MASK_HI, FILTER_MASK_LO, T_ACCEPT,
                                   T_BI_ACCEPT, T_MARKER, TraceFilter, compare_with_ports, find_offset, records_of,
                                   reference_records)
from mhn_tb.refmodel.transaction import STAND_IN
from mhn_tb.tracecheck import TraceCheck
from mhn_tb.tracereader import TraceReader
from mhn_tb.tracetraffic import HotLineWorkload, background

SEEDS = [7717]
IRQ_STATUS = 0x0008
IRQ_TRACE_OVERFLOW = 1 << 10
TIMEOUT = 1800
RUN = 20000


def throughput_config():
    config = TbConfig(memory=MemoryConfig(read_latency=(50, 50), write_latency=(50, 50)), watchdog_cycles=4000)
    config.interconnect = InterconnectConfig()
    config.interconnect.set_latency(0, 3)
    return config


class HotLineTest(BenchTest):
    def configure(self):
        return throughput_config()

    def prepare(self):
        sets = self.env.build_config.sf_sets
        self.hot = 0x47777
        self.working_set = [0x40000 + (index * 7919) % (8 * sets) for index in range(512)]
        self.working_set = [line for line in self.working_set if line != self.hot]
        self.bench.init_lines([self.hot] + self.working_set)

    def start_traffic(self, running, depth=6, store_share=0.06):
        self.workloads = []
        for cluster in self.bench.clusters:
            stop = lambda: not running[0]
            workload = HotLineWorkload(cluster.rng, self.hot, stop=stop, store_share=store_share,
                                       background=background(cluster.rng, self.working_set, stop, depth))
            cluster.workload = workload
            self.workloads.append(workload)

    async def start_capture(self, trace_filter):
        self.reader = TraceReader(self.env.apb, self.env.watchdog)
        await self.reader.set_filter(trace_filter)
        await self.reader.start()
        await RisingEdge(self.env.dut.clk)
        self.bench.port_log = []


@pyuvm.test()
class TraceZeroDropHotLine(HotLineTest):
    """The zero-drop target: one hot line that every cluster requests as
    often as its serialization allows, with the throughput target's request
    mix on other lines at full load, traced by a single-line filter for
    20,000 cycles."""

    async def body(self):
        bench = self.bench
        await self.start_capture(TraceFilter.line(self.hot))
        self.bench.port_log = None
        running = [True]
        self.start_traffic(running)
        start = self.env.clock_reset.cycle
        await ClockCycles(self.env.dut.clk, RUN)
        end = self.env.clock_reset.cycle
        running[0] = False
        await bench.quiesce()
        await self.reader.stop()
        status = await self.reader.status()
        hot = [txn for txn in bench.model.serial.get(self.hot, []) if start <= txn.cycle <= end]
        invalidations = [txn for txn in hot if txn.decision is not None and txn.decision.snoop == 0
                         and bin(txn.decision.targets).count("1") >= 8]
        text = (f"Trace records dropped with a single-line filter at full load: {status['drops']} over {end - start} "
                f"cycles, {len(hot)} transactions on the hot line, {len(invalidations)} of them invalidating 8 or "
                f"more sharers (target 0); measured by make test, test_trace_drops.TraceZeroDropHotLine, "
                f"{self.env.build_config.name} build.\n")
        (results_dir() / f"trace_drops_{self.env.build_config.name}.txt").write_text(text)
        self.logger.info(text.strip())
        accepted = len(bench.model.admission.acceptances)
        self.logger.info("%d acceptances in all, %.3f per cycle", accepted, accepted / (end - start))

        _, records = await self.reader.read_all(last=64)
        assert all(r.line == self.hot or r.type == T_MARKER for r in records), \
            f"records of other lines: {[str(r) for r in records if r.line != self.hot][:4]}"
        assert invalidations, "no transaction on the hot line invalidated 8 or more sharers"
        assert status["drops"] == 0 and not status["overflow"], f"{status['drops']} trace records dropped"
        bench.final_checks()


@pyuvm.test()
class TraceOverflowFilterChange(HotLineTest):
    """A trace that overflows with every line traced has its filter narrowed
    to the hot line in mid-traffic. Each filter write leaves a marker at the
    cycle it takes effect, ahead of that cycle's records, with the exact
    count of records dropped since the previous marker, and no record from
    before a change stands after its marker."""

    async def body(self):
        bench = self.bench
        types = ((1 << 64) - 1) & ~(1 << T_ACCEPT) & ~(1 << T_BI_ACCEPT)
        first = TraceFilter(types=types)
        await self.start_capture(first)
        running = [True]
        self.start_traffic(running, depth=6)
        await ClockCycles(self.env.dut.clk, 400)

        # narrow the filter one register at a time
        final = TraceFilter.line(self.hot)
        final.types = types
        registers = first.registers()
        self.filters = [first]
        writes = []
        for offset in (FILTER_ADDR_LO, FILTER_ADDR_HI, FILTER_MASK_LO, FILTER_MASK_HI):
            await self.reader.set_filter(final, only=(offset,))
            writes.append(self.env.clock_reset.cycle)
            registers[offset] = final.registers()[offset]
            self.filters.append(TraceFilter.from_registers(registers))
        await ClockCycles(self.env.dut.clk, 400)
        running[0] = False
        await bench.quiesce()
        log = bench.port_log
        bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all()
        self.logger.info("trace: %d records, %d dropped, write index %d", status["count"], status["drops"],
                         status["write_index"])
        assert status["count"] < 4096, "the capture wrapped, so the counts cannot be checked"
        assert status["overflow"] and status["drops"], "the open filter dropped nothing, so the case did not run"

        markers = [i for i, r in enumerate(records) if r.type == T_MARKER]
        assert len(markers) == len(writes), f"{len(markers)} markers for {len(writes)} filter writes"
        offset = find_offset(records, log)
        assert offset is not None, "no REQ record matches a REQ handshake"

        # each marker at the end of its write, ahead of the records of its cycle
        for number, (index, cycle) in enumerate(zip(markers, writes)):
            marker = records[index]
            self.logger.info("marker %s at cycle %d, write returned at cycle %d", marker, marker.time - offset, cycle)
            assert -2 <= marker.time - offset - cycle <= 0, \
                f"marker {marker} at cycle {marker.time - offset}, its write returned at cycle {cycle}"
            before = [r for r in records[:index] if r.time >= marker.time]
            after = [r for r in records[index + 1:] if r.time < marker.time]
            assert not before, f"record {before[0]} of the marker's cycle or later stands ahead of {marker}"
            assert not after, f"record {after[0]} from before the change stands after {marker}"

        # drops per interval between markers
        bounds = [records[i].time for i in markers]
        edges = [-1] + markers + [len(records)]
        expected_total = 0
        for number in range(len(markers) + 1):
            trace_filter = self.filters[number]
            low = bounds[number - 1] if number else None
            high = bounds[number] if number < len(bounds) else None
            expected = sum(records_of(event, trace_filter) for event in log
                           if (low is None or event.cycle + offset >= low)
                           and (high is None or event.cycle + offset < high))
            captured = sum(1 for r in records[edges[number] + 1:edges[number + 1]] if r.type != T_MARKER)
            dropped = expected - captured
            expected_total += dropped
            counted = records[markers[number]].line if number < len(markers) else \
                status["drops"] - sum(records[i].line for i in markers)
            self.logger.info("interval %d: %d records expected, %d captured, %d counted as dropped", number,
                             expected, captured, counted)
            assert counted == dropped, f"interval {number}: {dropped} records missing, {counted} counted as dropped"
            if number < len(markers):
                assert records[markers[number]].error == int(counted != 0), "marker error flag"
        assert status["drops"] == expected_total, f"TRACE_DROPS {status['drops']}, {expected_total} missing"
        late = [r for r in records[markers[-1] + 1:] if not final.passes_record(r)]
        assert not late, f"record {late[0]} after the last marker does not pass the new filter"

        # the interrupt bit, and a restart clears the counter and the flag
        irq = await self.reader.read(IRQ_STATUS)
        assert irq & IRQ_TRACE_OVERFLOW, f"IRQ_STATUS {irq:#x} without TRACE_OVERFLOW"
        await self.reader.start()
        restarted = await self.reader.status()
        await self.reader.stop()
        assert restarted["drops"] == 0 and not restarted["overflow"], f"after a restart: {restarted}"
        bench.final_checks()


@pyuvm.test()
class PerfTraceHotLine(HotLineTest):
    """The hot line of the zero-drop target, with more stores, traced by a
    single-line filter from an idle slice until the traffic drains. Each
    transaction that invalidates sends one Invalidate, whose record carries
    the target vector that the reference model's directory gives the
    transaction, less the clusters whose waiting WriteBack stood in, with
    the lowest target as destination.
    The three-pass rebuild of the readout, and of the records that the model
    expects, give the model's serialization of the line."""

    RUN = 12000
    STORE_SHARE = 0.08
    WIDE = 8
    WIDE_COUNT = 3

    async def body(self):
        bench = self.bench
        trace_filter = TraceFilter.line(self.hot)
        await self.start_capture(trace_filter)
        start = self.env.clock_reset.cycle
        writes = []
        bench.listeners.append(lambda kind, cycle, payload: writes.append(payload[0])
                               if kind == "write" and bench.port_log is not None else None)
        running = [True]
        self.start_traffic(running, store_share=self.STORE_SHARE)
        await ClockCycles(self.env.dut.clk, self.RUN)
        running[0] = False
        await bench.quiesce()
        end = self.env.clock_reset.cycle
        log = bench.port_log
        bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all()
        serial = bench.model.serial.get(self.hot, [])
        modelled = [(txn.requester, int(txn.kind), 0xFF if txn.is_slot else txn.txn_id) for txn in serial]
        self.logger.info("trace: %d records, %d dropped, %d transactions on the hot line", status["count"],
                         status["drops"], len(serial))
        assert status["count"] < 4096, "the capture wrapped, so the rebuild has no start"
        assert status["drops"] == 0 and not status["overflow"], f"{status['drops']} trace records dropped"

        # the model's own records rebuild to its order
        reference = [r for r in reference_records(log, bench.model, start, writes) if trace_filter.passes_record(r)]
        own = TraceCheck(reference, line_zero=False).run()
        assert not own.problems, "rebuild of the reference model's records: " + "; ".join(own.problems[:6])
        assert own.serialization(self.hot) == modelled, \
            f"the reference records rebuild as {own.serialization(self.hot)[:8]}"

        # the readout
        check = TraceCheck(records, status, line_zero=False).run()
        assert not check.problems, "trace rebuild: " + "; ".join(check.problems[:6])
        offset, problems = compare_with_ports(records, log, (start, end), trace_filter)
        assert not problems, f"trace against the ports (offset {offset}): " + "; ".join(problems[:6])
        traced = check.serialization(self.hot)
        mismatch = next((i for i, (a, b) in enumerate(zip(traced, modelled)) if a != b), None)
        assert traced == modelled, f"trace order differs from the model's at step {mismatch}: " \
            f"{traced[mismatch:mismatch + 4] if mismatch is not None else traced[len(modelled):][:4]}"

        # target vectors
        invalidations, wide, messages = 0, 0, 0
        widths = collections.Counter()
        for step, txn in zip(check.order[self.hot], serial):
            sent = [r for r in step.records if r.type == 0x10 + Snoop.INVALIDATE]
            decision = txn.decision
            if decision is None or decision.snoop != Snoop.INVALIDATE:
                assert not sent, f"{step}: Invalidate {sent[0]} where the model sends {decision}"
                continue
            expected = 0
            for cluster in bits(decision.targets):
                if txn.answers.get(cluster) != STAND_IN:
                    expected |= 1 << cluster
            union = 0
            for record in sent:
                lowest = (record.targets & -record.targets).bit_length() - 1
                assert record.dst == lowest, f"{step}: Invalidate {record} names {record.dst}, lowest target {lowest}"
                assert not record.targets & union, f"{step}: Invalidate {record} repeats targets"
                union |= record.targets
            assert union == expected, f"{step}: Invalidate targets {union:#06x}, the model's directory gives " \
                f"{expected:#06x} ({decision.targets:#06x} less stand-ins)"
            assert len(sent) == (1 if expected else 0), f"{step}: {len(sent)} Invalidate messages"
            invalidations += 1
            messages += len(sent)
            wide += bin(expected).count("1") >= self.WIDE
            widths[bin(expected).count("1")] += 1
        self.logger.info("%d Invalidates of the hot line in %d messages, by number of targets %s", invalidations,
                         messages, dict(sorted(widths.items())))
        assert wide >= self.WIDE_COUNT, \
            f"only {wide} Invalidates reached {self.WIDE} or more clusters, so the case did not run"
        bench.final_checks()
