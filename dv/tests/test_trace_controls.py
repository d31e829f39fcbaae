import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.refmodel.trace import (AGENT_IO, FILTER_AGENT, FILTER_PARTITION, T_ACCEPT, T_MARKER, T_MEM_AR, TRACE_CTRL,
                                   TRACE_POST, TRIGGER_ADDR_HI, TRIGGER_ADDR_LO, TraceFilter, compare_with_ports)
from mhn_tb.tracecheck import TraceCheck
from mhn_tb.tracereader import TraceReader

SEEDS = [5503]

IRQ_STATUS = 0x0008
IRQ_TRACE_TRIGGERED = 1 << 8
IRQ_TRACE_FROZEN = 1 << 9
IRQ_TRACE_OVERFLOW = 1 << 10
REQUESTER_CFG = 0x0100
REQ_TYPES = 0x3F
LOAD_MIX = {"load": 60, "store": 10, "evict": 15, "silent": 15}
READ_EXCLUSIVE = 1
DATA_E = 1
READ_ONCE = 8
WRITE_UNIQUE = 9
INVALIDATE_RECORD = 0x10
FWD_SHARED_RECORD = 0x11


class ControlTest(BenchTest):
    def configure(self):
        return busy_config(stall=0.05)

    def prepare(self):
        self.reader = TraceReader(self.env.apb, self.env.watchdog)

    async def capture(self, trace_filter, traffic, pre=2048, post=2048, during=None):
        """One capture from an idle slice: filter, start, traffic, drain,
        stop, readout. Returns (status, records, port log, window)."""
        await self.reader.set_filter(trace_filter)
        await self.reader.start(pre, post)
        await RisingEdge(self.env.dut.clk)
        self.bench.port_log = []
        start = self.env.clock_reset.cycle
        await traffic()
        if during is not None:
            await during()
        await self.bench.quiesce()
        end = self.env.clock_reset.cycle
        log = self.bench.port_log
        self.bench.port_log = None
        await self.reader.stop()
        status, records = await self.reader.read_all()
        return status, records, log, (start, end)

    async def arm_on_shared(self, line):
        """Clusters 1 to 3 share the line, and a capture of that line waits
        for a register trigger. Returns the directory entry at the start."""
        bench = self.bench
        bench.init_lines([line])
        for c in (1, 2, 3):
            await bench.load(c, line)
        await bench.quiesce()
        initial = bench.model.entry(line).copy()
        await self.reader.set_filter(TraceFilter.line(line))
        await self.reader.set_trigger(line, match=False)
        await self.reader.start()
        await RisingEdge(self.env.dut.clk)
        return initial

    async def store_with_waiters(self, line, value, waiters):
        """Cluster 1 keeps its copy, so cluster 4's store waits for its
        InvAck, and the waiters' ReadShareds queue behind the store."""
        released = [False]
        self.env.interconnect.hold("snp", 1, lambda: released[0])
        store = self.bench.start(4, Op("store", line, 0, value=value))
        await ClockCycles(self.env.dut.clk, 40)
        loads = [self.bench.start(c, Op("load", line, 8)) for c in waiters]
        return released, store, loads

    async def release(self, released, store, loads, tasks=()):
        released[0] = True
        await store.wait()
        for done in loads:
            await done.wait()
        for task in tasks:
            await task
        await self.bench.quiesce()

    async def valid_snapshot(self):
        for _ in range(50):
            if (await self.reader.status())["snap_valid"]:
                break
        return await self.reader.snapshot()

    @staticmethod
    def check_directory(snapshot, line, entry, way):
        assert snapshot["valid"] and snapshot["line"] == line, "snapshot not valid or of another line"
        assert snapshot["dir_hit"] and snapshot["state"] == int(entry.state) and \
            snapshot["presence"] == entry.presence, f"SNAP_DIR state {snapshot['state']} presence " \
            f"{snapshot['presence']:#x}, the model has {entry}"
        assert snapshot["way"] == way, f"SNAP_DIR way {snapshot['way']}, the model has way {way}"

    def random_traffic(self, groups, cycles=150, rate=0.15):
        """groups: (clusters, lines) pairs, each cluster working on its lines."""

        async def run():
            running = [True]
            for clusters, lines in groups:
                for c in clusters:
                    cluster = self.bench.clusters[c]
                    cluster.workload = RandomWorkload(cluster.rng, lines, mix=LOAD_MIX, depth=2, rate=rate,
                                                      stop=lambda: not running[0])
            await ClockCycles(self.env.dut.clk, cycles)
            running[0] = False

        return run

    async def loads(self, plan):
        """Loads one after another, each awaited: (cluster, line) pairs."""
        for cluster, line in plan:
            await self.bench.load(cluster, line)
            await ClockCycles(self.env.dut.clk, 4)


@pyuvm.test()
class TraceFilters(ControlTest):
    """Each filter alone (address with mask, agent, type, partition) on random
    traffic: every record passes the filter, every handshake that passes it
    has its record, and none that fails it does. A filter write while
    capture runs leaves one marker with no drops."""

    async def body(self):
        bench = self.bench
        lines = self.lines(16, base=0x40800)
        others = self.lines(16, base=0x40900, stride=3)
        bench.init_lines(lines + others)
        everyone = [(range(16), lines + others)]
        cases = [
            ("address", TraceFilter.line(lines[4], ignore_low_lines=3)),
            ("agent", TraceFilter(agents=1 << 3 | 1 << 7)),
            ("type", TraceFilter(types=REQ_TYPES | 1 << 0x18 | 1 << 0x29 | 1 << 0x2C | 1 << T_ACCEPT)),
        ]
        for name, trace_filter in cases:
            status, records, log, window = await self.capture(trace_filter, self.random_traffic(everyone))
            self.compare(name, trace_filter, status, records, log, window)
            if name == "address":
                assert {r.line for r in records if r.line} <= set(lines[4:8]), "records of lines outside the mask"

        # partition: clusters 0 to 7 in partition 2 work on their own lines
        for c in range(8):
            await bench.write_register(REQUESTER_CFG + 4 * c, 2)
        trace_filter = TraceFilter(partitions=1 << 2)
        own, rest = lines[:8], lines[8:]
        status, records, log, window = await self.capture(
            trace_filter, self.random_traffic([(range(8), own), (range(8, 16), rest)]))
        for event in log:
            if event.partition is None and event.line is not None:
                event.partition = 2 if event.line in own else 0
        self.compare("partition", trace_filter, status, records, log, window)
        assert {r.line for r in records if r.line} <= set(own), "records of another partition's lines"

        # marker on a filter write that changes nothing
        async def rewrite():
            await self.reader.set_filter(trace_filter, only=(FILTER_AGENT,))
            await self.reader.set_filter(trace_filter, only=(FILTER_PARTITION,))

        status, records, log, window = await self.capture(
            trace_filter, self.random_traffic([(range(8), own)], cycles=100), during=rewrite)
        markers = [r for r in records if r.type == T_MARKER]
        assert len(markers) == 2, f"{len(markers)} markers for two filter writes"
        for marker in markers:
            assert (marker.line, marker.error, marker.txn_id, marker.src, marker.dst, marker.point) == \
                (0, 0, 0, 17, 17, 2), f"marker fields {marker}"
        for c in range(8):
            await bench.write_register(REQUESTER_CFG + 4 * c, 0)
        await self.finish()

    def compare(self, name, trace_filter, status, records, log, window):
        self.logger.info("%s filter: %d records of %d handshakes", name, len(records), len(log))
        assert status["drops"] == 0, f"{name} filter: {status['drops']} records dropped"
        assert records, f"{name} filter: nothing captured"
        offset, problems = compare_with_ports(records, log, window, trace_filter)
        assert not problems, f"{name} filter (offset {offset}): " + "; ".join(problems[:5])
        markers = [r for r in records if r.type == T_MARKER]
        assert not markers, f"{name} filter: marker {markers[0]} with the filter written before the start"


@pyuvm.test()
class TraceTriggerCounts(ControlTest):
    """A match trigger waits for TRACE_PRE records, then TRACE_POST records
    are written from the trigger record on and capture freezes, with the
    records, indices, status and interrupt bits that this gives. A register
    trigger with TRACE_POST 0 freezes at once."""

    async def body(self):
        bench = self.bench
        lines = self.lines(24, base=0x40A00)
        hot = 0x40B00
        bench.init_lines(lines + [hot])
        pre, post = 6, 5
        await self.reader.set_trigger(hot, type_code=0)
        plan = [(c % 16, line) for c, line in enumerate(lines)]
        plan.insert(2, (9, hot))
        plan.insert(12, (10, hot))
        trace_filter = TraceFilter(types=REQ_TYPES)
        status, records, log, window = await self.capture(trace_filter, lambda: self.loads(plan), pre, post)

        requests = [e for e in log if e.type < 0x10]
        matches = [i for i, e in enumerate(requests) if e.line == hot and e.type == 0 and i >= pre]
        assert matches, "no ReadShared of the trigger line after TRACE_PRE records"
        trigger = matches[0]
        count = trigger + post
        self.logger.info("trigger record %d, %d requests in all, status %s", trigger, len(requests), status)
        assert status["triggered"] and status["frozen"] and not status["running"], f"status {status}"
        assert status["count"] == count, f"RECORD_COUNT {status['count']}, expected {count}"
        assert status["trigger_index"] == trigger, f"TRIGGER_INDEX {status['trigger_index']}, expected {trigger}"
        assert status["write_index"] == count, f"WRITE_INDEX {status['write_index']}, expected {count}"
        seen = [(r.type, r.src, r.txn_id, r.line) for r in records]
        wanted = [(e.type, e.src, e.txn_id, e.line) for e in requests[:count]]
        assert seen == wanted, f"records {seen[:4]}..., expected {wanted[:4]}..."
        irq = await self.reader.read(IRQ_STATUS)
        assert irq & IRQ_TRACE_TRIGGERED and irq & IRQ_TRACE_FROZEN, f"IRQ_STATUS {irq:#x}"
        snapshot = await self.reader.snapshot()
        assert snapshot["valid"] and snapshot["line"] == hot, f"snapshot {snapshot}"
        await self.reader.write(IRQ_STATUS, IRQ_TRACE_TRIGGERED | IRQ_TRACE_FROZEN)

        # register trigger, nothing after it
        await self.reader.set_trigger(match=False)
        more = [(c, line) for c, line in zip(range(4, 12), self.lines(8, base=0x40C00))]
        bench.init_lines([line for _, line in more])

        async def trigger_now():
            await self.loads(more[:4])
            await self.reader.trigger()
            await ClockCycles(self.env.dut.clk, 4)
            await self.loads(more[4:])

        status, records, log, window = await self.capture(trace_filter, trigger_now, pre=0, post=0)
        requests = [e for e in log if e.type < 0x10]
        assert status["triggered"] and status["frozen"], f"status {status}"
        assert status["count"] == 4 and status["trigger_index"] == 4, f"status {status}"
        assert [(r.src, r.line) for r in records] == [(e.src, e.line) for e in requests[:4]], \
            "records after a register trigger with TRACE_POST 0"
        await self.finish()


@pyuvm.test()
class TraceSnapshot(ControlTest):
    """A register trigger while one ReadExclusive waits for an InvAck and
    nine ReadShared requests wait behind it: the snapshot holds the
    directory entry as the ReadExclusive's lookup left it and every tracker
    of the line in home txn_id order."""

    async def body(self):
        bench = self.bench
        line = 0x40D00
        await self.arm_on_shared(line)
        waiters = list(range(5, 14))
        released, store, loads = await self.store_with_waiters(line, 0x5A5A, waiters)

        # every waiter's REQ has moved and none was refused
        for _ in range(400):
            sent = [c for c in waiters if any(r.line == line for r in bench.clusters[c].requests.values())
                    and bench.clusters[c].sent]
            if len(sent) == len(waiters) and not any(pipe.entries for pipe in bench.env.interconnect.pipes["req"]):
                break
            await RisingEdge(self.env.dut.clk)
        await ClockCycles(self.env.dut.clk, 16)
        refused = [c for c in waiters if bench.clusters[c].retries]
        assert len(sent) == len(waiters) and not refused, f"waiters sent {sent}, refused {refused}"
        await ClockCycles(self.env.dut.clk, 8)
        entry = bench.model.entry(line)
        way = bench.model.filter.way_of(line)
        record = bench.model.lines[line]
        self.logger.info("model: active %s, %d waiting", record.active.describe() if record.active else None,
                         len(record.chain))
        await self.reader.trigger()
        snapshot = await self.valid_snapshot()

        await self.release(released, store, loads)
        await self.reader.stop()
        _, records = await self.reader.read_all()
        home_ids = {}
        for record in records:
            if record.type == T_ACCEPT:
                request = [r for r in records if r.type < 0x10 and r.src == record.src and r.time <= record.time][-1]
                home_ids[record.src] = (record.txn_id, request.type, request.txn_id)

        self.logger.info("snapshot %s", snapshot)
        self.check_directory(snapshot, line, entry, way)
        holders = [4] + waiters
        assert snapshot["matches"] == len(holders), f"MATCHES {snapshot['matches']}, expected {len(holders)}"
        expected_match = sum(1 << home_ids[c][0] for c in holders)
        assert snapshot["match"] == expected_match, f"SNAP_MATCH {snapshot['match']:#x}, expected {expected_match:#x}"
        ordered = sorted(holders, key=lambda c: home_ids[c][0])
        assert snapshot["entries"] == len(ordered), f"ENTRIES {snapshot['entries']}"
        for got, c in zip(snapshot["entry_list"], ordered):
            home_id, opcode, txn_id = home_ids[c]
            wanted = {"home_id": home_id, "requester": c, "opcode": opcode, "txn_id": txn_id,
                      "active": int(c == 4), "looked_up": int(c == 4), "granted": 0}
            assert all(got[k] == v for k, v in wanted.items()), f"SNAP_ENTRY {got}, expected {wanted}"
        await self.finish()


@pyuvm.test()
class Sp10SnapshotManyWaiters(ControlTest):
    """A register trigger while a ReadExclusive waits for an InvAck, a
    ReadShared from every other cluster that lacks the line waits behind it,
    and 16 I/O reads and writes of the line with different IDs wait as well,
    so more trackers hold the line than there are clusters. MATCHES,
    SNAP_MATCH and every SNAP_ENTRY agree with the reference model's active
    transaction and waiters in the cycle of the trigger. The model cannot
    see which I/O line requests were refused, so those come from the trace,
    and each must be one that the model has not yet placed."""

    IO_WRITES = 16
    STEADY = 100

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True

    async def body(self):
        bench = self.bench
        env = self.env
        line = 0x40E00
        initial = {line: await self.arm_on_shared(line)}
        waiters = [c for c in range(16) if c not in (1, 4)]
        released, store, loads = await self.store_with_waiters(line, 0xC3C3, waiters)
        accesses = []
        for k in range(self.IO_WRITES):
            access = env.io.write((line << 6) + 4 * k, (0x5100 + k).to_bytes(4, "little"), awid=k)
            accesses.append(cocotb.start_soon(access))

        # wait until the waiters stop changing
        record = bench.model.lines[line]
        last, steady = None, 0
        for _ in range(3000):
            shape = self.model_state(record)
            steady = steady + 1 if shape == last else 0
            last = shape
            if steady >= self.STEADY and not env.req.busy():
                break
            await RisingEdge(env.dut.clk)
        assert steady >= self.STEADY, "the waiters of the line kept changing"
        holders, io_pending = self.model_state(record)
        trigger_time = await self.reader.time()
        await self.reader.trigger()
        assert self.model_state(record) == (holders, io_pending), "the model's holders changed at the trigger"
        entry = bench.model.entry(line).copy()
        way = bench.model.filter.way_of(line)
        snapshot = await self.valid_snapshot()

        await self.release(released, store, loads, accesses)
        await self.reader.stop()
        status, records = await self.reader.read_all()
        check = TraceCheck(records, status, initial=initial).run()
        assert not check.problems, "trace rebuild: " + "; ".join(check.problems[:6])

        # home txn_ids of the trackers accepted before the trigger
        accepted = {}
        for step in check.order[line]:
            if not step.is_slot and step.accept.time <= trigger_time:
                accepted[(step.requester, step.txn_id)] = step
        expected = []
        for txn in holders:
            step = accepted.get((txn.requester, txn.txn_id))
            assert step is not None, f"no accept record for the model's waiter {txn.describe()}"
            expected.append((step.home_id, txn.requester, int(txn.kind), txn.txn_id, txn is holders[0]))
        known = [home_id for home_id, *_ in expected]
        io_accepted = [step for step in accepted.values() if step.requester == AGENT_IO and step.home_id not in known]
        for step in io_accepted:
            assert step.txn_id in io_pending, \
                f"I/O line request of AXI ID {step.txn_id} accepted at {step.accept.time}, which the model has placed"
            expected.append((step.home_id, AGENT_IO, step.opcode, step.txn_id, False))
        expected.sort()

        self.logger.info("snapshot of %d holders (%d in the model's chain, %d I/O of %d unplaced), %d matches, "
                         "%d entries", len(expected), len(holders), len(io_accepted), len(io_pending),
                         snapshot["matches"], snapshot["entries"])
        self.check_directory(snapshot, line, entry, way)
        assert len(expected) > 16, f"only {len(expected)} holders, so the case did not run"
        assert snapshot["matches"] == len(expected), f"MATCHES {snapshot['matches']}, expected {len(expected)}"
        expected_match = sum(1 << home_id for home_id, *_ in expected)
        assert snapshot["match"] == expected_match, f"SNAP_MATCH {snapshot['match']:#x}, expected {expected_match:#x}"
        assert snapshot["entries"] == len(expected), f"ENTRIES {snapshot['entries']}, expected {len(expected)}"
        for index, (got, (home_id, requester, opcode, txn_id, active)) in \
                enumerate(zip(snapshot["entry_list"], expected)):
            wanted = {"home_id": home_id, "requester": requester, "opcode": opcode, "txn_id": txn_id,
                      "active": int(active), "looked_up": int(active), "granted": 0}
            assert all(got[k] == v for k, v in wanted.items()), f"SNAP_ENTRY[{index}] {got}, expected {wanted}"
        await self.finish()

    @staticmethod
    def model_state(record):
        """The line's active transaction and its cluster waiters in accept
        order, and the AXI IDs of its unserved I/O line requests."""
        active = [record.active] if record.active is not None and not record.active.retired else []
        slots = [txn for txn in record.chain if txn.is_slot]
        assert not slots, "a back-invalidation slot holds the line"
        waiting = [txn for txn in record.chain if txn.fate != "refused"]
        return active + waiting, sorted(request.axi_id for request in record.io_pending)


@pyuvm.test()
class SnapshotIoLineRequests(ControlTest):
    """A register trigger while an I/O ReadOnce and WriteUnique wait behind
    cluster 3's ReadExclusive, whose CompAck is held. Every SNAP_ENTRY field
    follows the interface, with the AXI ID in TXN_ID of each I/O entry, and
    both I/O requests complete with their IDs and data once the CompAck
    moves. The I/O home txn_ids are those of the snoops and memory reads
    that the requests make later."""

    READ_ID = 0x2B
    WRITE_ID = 0x5C

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True
        self.seen = {"req": [], "dat_out": [], "s_ar": [], "s_aw": [], "s_w": [], "s_r": [], "s_b": []}
        self.bench.message_hooks.append(self.keep)

    def keep(self, cycle, pending):
        for name, kept in self.seen.items():
            kept.extend(pending.get(name, ()))

    async def body(self):
        bench, env = self.bench, self.env
        line = 0x40F00
        initial = bench.rng.getrandbits(512)
        stored = 0x3C3C_0000_0000_0003
        written = bytes(range(0xA0, 0xB0))
        bench.init_lines([line], {line: initial})

        # cluster 3 takes the line and keeps its CompAck
        env.interconnect.hold("rsp_in", 3)
        await bench.store(3, line, stored, readexclusive=True)
        request = [m for m in self.seen["req"] if m.src == 3 and m.opcode == READ_EXCLUSIVE and m.addr >> 6 == line]
        grant = [m for m in self.seen["dat_out"] if m.dst == 3 and m.opcode == DATA_E]
        assert len(request) == 1 and len(grant) == 1, f"ReadExclusive {request}, DataE {grant}"

        # one beat of each I/O request, waiting behind the ReadExclusive
        read = cocotb.start_soon(bench.io_read(line << 6, 16, self.READ_ID))
        write = cocotb.start_soon(bench.io_write((line << 6) + 16, written, self.WRITE_ID))
        await self.until(lambda: self.seen["s_ar"] and self.seen["s_aw"] and self.seen["s_w"], limit=200,
                         what="the I/O address and data handshakes")
        await ClockCycles(env.dut.clk, 60)

        # register trigger on the line
        await self.reader.write(TRIGGER_ADDR_LO, line << 6 & 0xFFFFFFC0)
        await self.reader.write(TRIGGER_ADDR_HI, line >> 26 & 0xFFFF)
        await self.reader.write(TRACE_POST, 10)
        await self.reader.write(TRACE_CTRL, 1)
        await self.reader.write(TRACE_CTRL, 3)
        await ClockCycles(env.dut.clk, 90)
        snapshot = await self.reader.snapshot()
        self.logger.info("snapshot %s", snapshot)
        assert not self.seen["s_r"] and not self.seen["s_b"], "an I/O request completed before the CompAck"
        assert snapshot["valid"] and snapshot["matches"] == 3 and snapshot["entries"] == 3, \
            f"SNAP_STATUS valid {snapshot['valid']}, {snapshot['matches']} matches, {snapshot['entries']} entries"
        self.check_directory(snapshot, line, bench.model.entry(line), bench.model.filter.way_of(line))

        # a capture of the line shows the I/O home txn_ids once they act
        await self.reader.stop()
        await self.reader.set_filter(TraceFilter.line(line))
        await self.reader.start()
        env.interconnect.release("rsp_in", 3)
        await self.until(lambda: read.done() and write.done(), limit=1000, what="both I/O requests")
        await bench.quiesce()
        await self.reader.stop()
        _, records = await self.reader.read_all()
        reads = [r.txn_id for r in records if r.type in (FWD_SHARED_RECORD, T_MEM_AR)]
        invalidates = [r.txn_id for r in records if r.type == INVALIDATE_RECORD]
        assert len(reads) == 1 and len(invalidates) == 1, \
            f"home txn_ids of the ReadOnce's snoop or read {reads}, of the WriteUnique's Invalidate {invalidates}"

        # I/O responses
        beats, responses = self.seen["s_r"], self.seen["s_b"]
        assert [(b["id"], b["resp"], b["last"]) for b in beats] == [(self.READ_ID, 0, 1)], f"R beats {beats}"
        assert [(b["id"], b["resp"]) for b in responses] == [(self.WRITE_ID, 0)], f"B responses {responses}"
        line_value = (initial & ~((1 << 64) - 1) | stored).to_bytes(64, "little")
        data = bytes((await read).data)
        assert data == line_value[:16], f"ReadOnce read {data.hex()}, expected {line_value[:16].hex()}"
        await write
        memory = env.memory.read_line(line << 6).to_bytes(64, "little")
        assert memory == line_value[:16] + written + line_value[32:], f"memory holds {memory.hex()}"

        # every field of every entry
        expected = sorted([
            (grant[0].home_txn_id, 3, READ_EXCLUSIVE, request[0].txn_id, 1, 1, 1, 1),
            (reads[0], AGENT_IO, READ_ONCE, self.READ_ID, 0, 0, 0, 0),
            (invalidates[0], AGENT_IO, WRITE_UNIQUE, self.WRITE_ID, 0, 0, 0, 0),
        ])
        fields = ("home_id", "requester", "opcode", "txn_id", "active", "looked_up", "granted", "compack_pending")
        seen = [tuple(entry[name] for name in fields) for entry in snapshot["entry_list"]]
        expected_match = sum(1 << home_id for home_id, *_ in expected)
        assert snapshot["match"] == expected_match, f"SNAP_MATCH {snapshot['match']:#x}, expected {expected_match:#x}"
        wrong = [f"SNAP_ENTRY[{index}] {dict(zip(fields, got))}, expected {dict(zip(fields, wanted))}"
                 for index, (got, wanted) in enumerate(zip(seen, expected)) if got != wanted]
        assert not wrong, "; ".join(wrong)
        await self.finish()
