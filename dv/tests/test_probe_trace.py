import dataclasses
import random

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp
from test_cycles import CycleCount, CycleTest, end_capture, stray_data, stray_response, unknown_request

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.flows import FlowTest
from mhn_tb.messages import DatInMsg, ReqMsg, ReqOp, RspInMsg, RspInOp, RspOutOp, SnpOp
from mhn_tb.refmodel.trace import (AGENT_HOME, AGENT_IO, AGENT_MEMORY, FILTER_ADDR_HI, FILTER_ADDR_LO,
                                   FILTER_AGENT, FILTER_MASK_HI, FILTER_MASK_LO, FILTER_PARTITION, FILTER_TYPE_HI,
                                   FILTER_TYPE_LO, READ_DATA, READ_INDEX, T_ACCEPT, T_BI_ACCEPT, T_DAT_IN,
                                   T_IO_BRESP, T_IO_CREDIT, T_IO_DATA, T_IO_READ, T_IO_REFUSAL, T_IO_WRITE,
                                   T_MARKER, T_MEM_AR, T_MEM_AW, T_MEM_B, T_MEM_R, T_PAD, T_SNP, TRACE_CTRL,
                                   TRACE_POST, TRACE_PRE, TRIGGER_ADDR_HI, TRIGGER_ADDR_LO, TRIGGER_CTRL,
                                   TRIGGER_MASK_HI, TRIGGER_MASK_LO, TraceFilter, compare_with_ports)
from mhn_tb.regs import IRQ_ENABLE, IRQ_STATUS, Irq
from mhn_tb.tracecheck import TraceCheck
from mhn_tb.tracereader import TraceReader

SEEDS = [8311]
EXTRA_SEEDS = {"TraceFilterChurn": [8312, 8313, 8314], "TraceRestartClearsOldCapture": [8312]}
TIMEOUT = 1800

IN, OUT, ACCEPT, MEMORY = 0, 1, 2, 3
RECORDS = 4096
LINE_MASK = (1 << 42) - 1
REQ_TYPES = 0x3F
UNKNOWN_REQ = 9
UNKNOWN_AMO_OP = 12
UNKNOWN_RSP = 5
SLOT_REQUESTER = 17
SLOT_OPCODE = 10
REQUESTER_CFG, WAY_MASK, SHARED_CAP = 0x0100, 0x0200, 0x0220
MEM_STATUS, PROTO_STATUS = 0x0420, 0x0430
LOG_CLEAR = 0x7
SNAPSHOT_POLLS = 50
NOTHING = TraceFilter(addr=0x3F_FFFF_FFFF, mask=LINE_MASK, agents=0, types=0, partitions=0)
LOAD_MIX = {"load": 50, "store": 20, "evict": 15, "silent": 15}

# capture point of every record type that the slice can write
POINTS = {code: IN for code in list(range(0x00, 0x10)) + [T_DAT_IN] + list(range(0x14, 0x1C)) + [T_IO_READ,
                                                                                                  T_IO_WRITE]}
POINTS.update({code: OUT for code in list(T_SNP) + [T_IO_DATA, T_IO_BRESP, T_IO_REFUSAL, T_IO_CREDIT]
               + list(range(0x20, 0x26)) + list(range(0x28, 0x2B))})
POINTS.update({T_MEM_AR: MEMORY, T_MEM_R: MEMORY, T_MEM_AW: MEMORY, T_MEM_B: MEMORY, T_ACCEPT: ACCEPT,
               T_BI_ACCEPT: ACCEPT, T_MARKER: ACCEPT, T_PAD: IN})
WANTED_KINDS = set(range(0x00, 0x07)) | {UNKNOWN_REQ} | set(T_SNP) | {T_DAT_IN} | set(range(0x14, 0x19)) \
    | {0x14 + UNKNOWN_RSP, T_IO_READ, T_IO_WRITE, T_IO_DATA, T_IO_BRESP} | set(range(0x20, 0x26)) \
    | set(range(0x28, 0x2B)) | {T_MEM_AR, T_MEM_R, T_MEM_AW, T_MEM_B, T_ACCEPT, T_BI_ACCEPT}


def agents_problem(record):
    """Source and destination of a record against the type table, or None."""
    t, src, dst = record.type, record.src, record.dst
    if t < 0x10 or t == T_DAT_IN or 0x14 <= t <= 0x1B:
        good = src < 16 and dst == AGENT_HOME
    elif t in (T_IO_READ, T_IO_WRITE):
        good = (src, dst) == (AGENT_IO, AGENT_HOME)
    elif t in T_SNP:
        good = src == AGENT_HOME and record.targets and dst == (record.targets & -record.targets).bit_length() - 1
    elif t in (T_IO_DATA, T_IO_BRESP, T_IO_REFUSAL, T_IO_CREDIT):
        good = (src, dst) == (AGENT_HOME, AGENT_IO)
    elif 0x20 <= t <= 0x2A:
        good = src == AGENT_HOME and dst < 16
    elif t in (T_MEM_AR, T_MEM_AW):
        good = (src, dst) == (AGENT_HOME, AGENT_MEMORY)
    elif t in (T_MEM_R, T_MEM_B):
        good = (src, dst) == (AGENT_MEMORY, AGENT_HOME)
    elif t == T_ACCEPT:
        good = src <= AGENT_IO and dst == AGENT_HOME
    else:
        good = (src, dst) == (AGENT_HOME, AGENT_HOME)
    return None if good else f"record {record} runs from agent {src} to {dst}"


def empty_record(record):
    """Every field but the type and the index is 0."""
    return (record.line, record.point, record.src, record.dst, record.txn_id, record.partition, record.error,
            record.time, record.targets or 0, record.before or 0, record.after or 0, record.hash or 0) == (0,) * 12


async def window_words(reader, index):
    await reader.write(READ_INDEX, index % RECORDS)
    return [await reader.read(READ_DATA + 4 * word) for word in range(5)]


async def check_after_end(reader, status, what):
    """The record at WRITE_INDEX is the pad or reads 0, and the next one reads 0."""
    assert status["count"] < RECORDS - 2, f"{what}: the capture wrapped, so no index lies past its records"
    at_end = await reader.read_record(status["write_index"])
    words = await window_words(reader, status["write_index"] + 1)
    blank = not any(await window_words(reader, status["write_index"]))
    pad = status["count"] % 2 and at_end.type == T_PAD and empty_record(at_end)
    assert blank or pad, \
        f"{what}: record {at_end} at WRITE_INDEX {status['write_index']} with RECORD_COUNT {status['count']}"
    assert not any(words), f"{what}: index {status['write_index'] + 1} past the pad reads {[hex(w) for w in words]}"


class ProbeTraceTest(BenchTest):
    def configure(self):
        return busy_config(stall=0.05)

    def prepare(self):
        self.count = CycleCount(self.env)
        self.reader = TraceReader(self.env.apb, self.env.watchdog)

    def traffic(self, clusters, lines, running, rate=0.1, depth=2, mix=None):
        for c in clusters:
            cluster = self.bench.clusters[c]
            cluster.workload = RandomWorkload(cluster.rng, lines, mix=mix or LOAD_MIX, depth=depth, rate=rate,
                                              stop=lambda: not running[0])

    def done_cycle(self, offset):
        return self.count.last_access(offset)["done"]

    async def loads(self, plan, between=None):
        for index, (cluster, line) in enumerate(plan):
            await self.bench.load(cluster, line)
            await ClockCycles(self.env.dut.clk, 4)
            if between is not None:
                await between(index)

    async def valid_snapshot(self):
        for _ in range(SNAPSHOT_POLLS):
            if (await self.reader.status())["snap_valid"]:
                break
        return await self.reader.snapshot()


@pyuvm.test()
class TraceFilterChurn(ProbeTraceTest):
    """A filter write applies the new filter from its marker's cycle on and the old one to records stamped before."""

    WRITES = 24

    async def body(self):
        bench = self.bench
        env = self.env
        rng = random.Random(self.seed())
        own = self.lines(8, base=0x5E100)
        rest = self.lines(8, base=0x5E200, stride=3)
        bench.init_lines(own + rest)
        for c in range(8):
            await bench.write_register(REQUESTER_CFG + 4 * c, 2)
        registers = TraceFilter.line(own[0], ignore_low_lines=7).registers()
        for offset, value in registers.items():
            await self.reader.write(offset, value)
        filters = [TraceFilter.from_registers(registers)]
        await self.reader.start()
        await RisingEdge(env.dut.clk)
        bench.port_log = []
        start = env.clock_reset.cycle
        running = [True]
        self.traffic(range(8), own, running, rate=0.12)
        self.traffic(range(8, 16), rest, running, rate=0.12)

        # one filter register at a time, window and trigger registers between them
        choices = {
            FILTER_ADDR_LO: lambda: (rng.choice(own + rest) << 6) & 0xFFFFFFC0,
            FILTER_ADDR_HI: lambda: rng.choice([0, 0, rng.getrandbits(16)]),
            FILTER_MASK_LO: lambda: (LINE_MASK & ~rng.choice([0, 1, 3, 7, 0xF, 0x1FF, LINE_MASK])) << 6
            & 0xFFFFFFC0,
            FILTER_MASK_HI: lambda: rng.choice([0, 0xFFFF]),
            FILTER_AGENT: lambda: rng.choice([rng.getrandbits(19), 1 << rng.randrange(16)]),
            FILTER_TYPE_LO: lambda: rng.getrandbits(32),
            FILTER_TYPE_HI: lambda: rng.getrandbits(32),
            FILTER_PARTITION: lambda: rng.choice([1 << 2, 1, 0xFF, rng.getrandbits(8)]),
        }
        quiet_writes = 0
        for _ in range(self.WRITES):
            await ClockCycles(env.dut.clk, rng.randint(15, 60))
            offset = rng.choice(list(choices))
            value = choices[offset]()
            strobe = rng.choice([0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE])
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            registers[offset] = registers[offset] & ~lanes | value & lanes
            await env.apb.write(offset, value, strobe=strobe)
            filters.append(TraceFilter.from_registers(registers))
            if rng.random() < 0.5:
                quiet = rng.choice([(READ_INDEX, rng.getrandbits(12)), (TRIGGER_ADDR_LO, rng.getrandbits(32)),
                                    (TRIGGER_MASK_HI, rng.getrandbits(16)), (TRIGGER_CTRL, 0)])
                await self.reader.write(*quiet)
                quiet_writes += 1
        await ClockCycles(env.dut.clk, 60)
        running[0] = False
        await bench.quiesce()
        end, log, status, records = await end_capture(self)
        assert status["count"] < RECORDS, "the capture wrapped"
        assert status["drops"] == 0, f"{status['drops']} records dropped, so the intervals cannot be compared"

        # every event gets a partition from its line, and records are moved to port cycles
        for event in log:
            if event.partition is None and event.line is not None:
                event.partition = 2 if event.line in own else 0
        offset = -self.count.zero_edge - 1
        shifted = [dataclasses.replace(r, time=r.time - offset) for r in records]
        markers = [i for i, r in enumerate(shifted) if r.type == T_MARKER]
        self.logger.info("%d records, %d markers for %d filter writes and %d other writes", len(records),
                         len(markers), self.WRITES, quiet_writes)
        assert len(markers) == self.WRITES, f"{len(markers)} markers for {self.WRITES} filter writes"
        edges = [-1] + markers + [len(shifted)]
        bounds = [start] + [shifted[i].time for i in markers] + [end + 1]
        for number, trace_filter in enumerate(filters):
            marker = shifted[edges[number]] if number else None
            assert marker is None or (marker.line, marker.error) == (0, 0), f"marker {marker} counts drops"
            chunk = shifted[edges[number] + 1:edges[number + 1]]
            window = (bounds[number], bounds[number + 1] - 1)
            _, problems = compare_with_ports(chunk, log, window, trace_filter, offset=0)
            assert not problems, f"interval {number} {window} with filter {trace_filter}: " + \
                "; ".join(problems[:4])
        for c in range(8):
            await bench.write_register(REQUESTER_CFG + 4 * c, 0)
        await self.finish()


@pyuvm.test()
class TraceRecordKinds(FlowTest):
    """Every message and event leaves one record with its type's capture point, agents and error flag."""

    def configure(self):
        return busy_config(stall=0.05)

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True
        self.count = CycleCount(self.env)
        self.reader = TraceReader(self.env.apb, self.env.watchdog)
        self.errors = []

    def protocol_error(self, send, key):
        send()
        self.errors.append(key)

    async def body(self):
        bench = self.bench
        env = self.env
        await self.reader.set_filter(TraceFilter())
        await self.reader.start()
        await RisingEdge(env.dut.clk)
        bench.port_log = []
        start = env.clock_reset.cycle

        # reads, forwards clean, dirty and missed, invalidation
        a, b, c, d = self.fresh(4)
        await bench.load(1, a)
        await bench.store(1, a, 0x11)
        await bench.load(2, a)
        await bench.store(3, a, 0x33, readexclusive=True)
        await bench.store(4, a, 0x44, readexclusive=True)
        await bench.load(5, b)
        await bench.evict(5, b, silent=True)
        await bench.load(6, b)
        await bench.load(7, c)
        await bench.load(8, c)

        # two Upgrades of one shared line, one of them Nacked
        await self.share(d, (9, 10))
        upgrades = [self.start(cluster, "store", d, value=0x900 + cluster) for cluster in (9, 10)]
        for done in upgrades:
            await done.wait()

        # WriteBack, CleanEvict, Atomic
        await bench.evict(4, a)
        await bench.evict(8, c)
        await bench.atomic(11, c, 8, 1, 5)
        await bench.quiesce()

        # Retry and CreditGrant
        reads = await self.exhaust(12, holder=13)
        blocked = self.start(12, "load", self.fresh())
        await ClockCycles(env.dut.clk, 60)
        env.interconnect.release("snp", 13)
        for done in reads + [blocked]:
            await done.wait()
        await bench.quiesce()
        await bench.write_register(REQUESTER_CFG + 4 * 12, 0)
        await bench.write_register(SHARED_CAP + 4 * 1, env.build_config.trackers
                                   - 17 * env.build_config.reserved_per_requester)

        # I/O line requests
        e = self.fresh()
        await bench.io_write((e << 6) + 8, bytes(range(24)), awid=2)
        await bench.io_read(e << 6, 64, arid=3)

        # an eviction into a back-invalidation slot
        victim, newcomer = self.same_set(2, set_index=250)
        bench.init_lines([victim, newcomer])
        await bench.write_register(WAY_MASK, 1)
        await bench.load(14, victim)
        await bench.load(15, newcomer)
        await bench.quiesce()
        await bench.write_register(WAY_MASK, 0xFFFF)

        # failed memory read and write, and reads of the poisoned line
        f, g = self.fresh(2)
        env.memory.inject_error("r", f << 6, AxiResp.SLVERR)
        await bench.load(2, f)
        await bench.evict(2, f)
        await bench.store(3, g, 0x77, readexclusive=True)
        env.memory.inject_error("b", g << 6, AxiResp.DECERR)
        await bench.evict(3, g)
        await bench.quiesce()
        await bench.load(5, g)
        await bench.evict(5, g)
        await bench.quiesce()
        response = await env.io.read(g << 6, 16, arid=4)
        assert response.resp == AxiResp.SLVERR, f"I/O read of a poisoned line answered {response.resp}"
        await bench.quiesce()

        # protocol errors, each of them dropped
        h = self.fresh()
        port = env.cluster(6)
        errors_from = await self.reader.time()
        self.protocol_error(lambda: port.send_req(ReqMsg(UNKNOWN_REQ, 6, 0x61, h << 6)), (UNKNOWN_REQ, 6, 0x61))
        self.protocol_error(lambda: port.send_req(ReqMsg(int(ReqOp.ATOMIC), 6, 0x62, h << 6, amo_op=UNKNOWN_AMO_OP,
                                                         amo_size=1)), (int(ReqOp.ATOMIC), 6, 0x62))
        self.protocol_error(lambda: port.send_req(ReqMsg(int(ReqOp.READ_SHARED), 6, 0x63, h << 6, credited=1)),
                            (int(ReqOp.READ_SHARED), 6, 0x63))
        self.protocol_error(lambda: port.send_req(ReqMsg(int(ReqOp.CREDIT_RETURN), 6, 0x64, 0)),
                            (int(ReqOp.CREDIT_RETURN), 6, 0x64))
        await ClockCycles(env.dut.clk, 20)
        self.protocol_error(lambda: port.send_rsp(RspInMsg(UNKNOWN_RSP, 6, 0x31)), (0x14 + UNKNOWN_RSP, 6, 0x31))
        await ClockCycles(env.dut.clk, 20)
        bench.model.inject("rsp_in", 6, 0x32)
        self.protocol_error(lambda: port.send_rsp(RspInMsg(0, 6, 0x32)), (0x14, 6, 0x32))
        await ClockCycles(env.dut.clk, 20)
        bench.model.inject("dat_in", 6, 0x34)
        self.protocol_error(lambda: port.send_dat(DatInMsg(6, 0x34, 0x5A5A)), (T_DAT_IN, 6, 0x34))
        await ClockCycles(env.dut.clk, 40)
        await bench.quiesce()

        end, log, status, records = await end_capture(self)
        assert status["count"] < RECORDS and status["drops"] == 0, f"status {status}"

        # point, agents and error flag of every record
        def refused(record):
            return record.time >= errors_from and (record.type, record.src, record.txn_id) in self.errors

        failed = {(T_MEM_R, f, AGENT_HOME), (0x29, f, 2), (T_MEM_B, g, AGENT_HOME), (0x29, g, 5),
                  (T_IO_DATA, g, AGENT_IO)}
        wrong = []
        kinds = set()
        flagged = 0
        for record in records:
            kinds.add(record.type)
            if POINTS.get(record.type) != record.point:
                wrong.append(f"record {record} at capture point {record.point}")
            problem = agents_problem(record)
            if problem:
                wrong.append(problem)
            error = refused(record) or (record.type, record.line, record.dst) in failed
            if record.error != int(error):
                wrong.append(f"record {record} has error flag {record.error}")
            if record.type in (0x20, 0x21) and record.partition != int(record.dst == 12):
                wrong.append(f"record {record} carries partition {record.partition}, its cluster's register "
                             f"{int(record.dst == 12)}")
            flagged += record.error
        self.logger.info("%d records of %d types, %d with the error flag", len(records), len(kinds), flagged)
        assert not wrong, "; ".join(wrong[:6])
        missing = sorted(WANTED_KINDS - kinds)
        assert not missing, f"no record of types {[hex(t) for t in missing]}"

        # the handshakes, and the rebuild of the records that are not protocol errors
        offset, problems = compare_with_ports(records, log, (start, end))
        assert not problems, f"trace against the ports (offset {offset}): " + "; ".join(problems[:6])
        kept = [r for r in records if not refused(r)]
        check = TraceCheck(kept, status).run()
        assert not check.problems, "trace rebuild: " + "; ".join(check.problems[:6])

        for offset in (MEM_STATUS, PROTO_STATUS):
            await env.apb.write(offset, LOG_CLEAR)
        await env.apb.write(IRQ_STATUS, 0x7FF)
        await self.finish()


@pyuvm.test()
class TraceMatchTrigger(ProbeTraceTest):
    """A match after TRACE_PRE records triggers on the masked line, type or error flag and snapshots its line."""

    async def capture(self, plan, pre, post, between=None):
        await self.reader.set_filter(TraceFilter(types=REQ_TYPES | 1 << UNKNOWN_REQ))
        await self.reader.start(pre, post)
        await self.loads(plan, between)
        await self.bench.quiesce()
        status = await self.reader.status()
        if status["running"]:
            status = await self.reader.stop()
            status = await self.reader.status()
        _, records = await self.reader.read_all()
        return status, records

    async def body(self):
        bench = self.bench
        others = self.lines(24, base=0x5E400)
        group = 0x5E500
        bench.init_lines(others + [group + k for k in range(4)])
        plan = [(c % 16, line) for c, line in enumerate(others[:16])]
        plan.insert(1, (12, group + 2))
        plan.insert(9, (13, group + 3))
        plan.insert(14, (14, group + 1))

        # masked line, and a register trigger before the freeze that changes nothing
        await self.reader.set_trigger(group, mask=LINE_MASK & ~3)
        seen = {}

        async def retrigger(index):
            state = await self.reader.status()
            if state["triggered"] and not state["frozen"] and "before" not in seen:
                seen["before"] = (state["trigger_index"], (await self.reader.snapshot())["line"])
                await self.reader.trigger()
                state = await self.reader.status()
                seen["after"] = (state["trigger_index"], (await self.reader.snapshot())["line"])

        status, records = await self.capture(plan, 6, 6, retrigger)
        self.logger.info("masked trigger: status %s, retrigger %s", status, seen)
        assert status["triggered"] and status["frozen"], f"status {status}"
        assert status["trigger_index"] == 9 and status["count"] == 15 and status["write_index"] == 15, \
            f"TRIGGER_INDEX {status['trigger_index']}, RECORD_COUNT {status['count']}, the request of line " \
            f"{group + 3:#x} is record 9 and six records are written from it"
        assert records[9].line == group + 3, f"record 9 is {records[9]}"
        snapshot = await self.valid_snapshot()
        assert snapshot["valid"] and snapshot["line"] == group + 3, \
            f"snapshot of line {snapshot['line']:#x}, the trigger record has line {group + 3:#x}"
        assert seen.get("before") == seen.get("after") == (9, group + 3), \
            f"TRIGGER written after the match trigger: index and snapshot line {seen}"
        await check_after_end(self.reader, status, "frozen capture")

        # a TRACE_POST of 0 writes no trigger record
        target = others[20]
        await self.reader.set_trigger(target, type_code=int(ReqOp.READ_SHARED))
        plan = [(c, line) for c, line in zip(range(3, 9), others[16:20] + [target, others[21]])]
        status, records = await self.capture(plan, 2, 0)
        self.logger.info("TRACE_POST 0: status %s", status)
        assert status["triggered"] and status["frozen"], f"status {status}"
        assert (status["trigger_index"], status["count"], status["write_index"]) == (4, 4, 4), \
            f"TRIGGER_INDEX, RECORD_COUNT and WRITE_INDEX {status}, the trigger request is record 4"
        assert [r.line for r in records] == others[16:20], f"records {[str(r) for r in records]}"
        assert (await self.valid_snapshot())["line"] == target, "snapshot line"
        await check_after_end(self.reader, status, "TRACE_POST 0")

        # TRIGGER written while capture is off does nothing
        await self.reader.write(TRACE_CTRL, 0)
        await self.reader.write(TRACE_CTRL, 2)
        await self.reader.set_trigger(match=False)
        await self.reader.start()
        state = await self.reader.status()
        assert not state["triggered"], f"TRIGGER written with ENABLE 0 triggered a later capture: {state}"

        # error flag only: the unknown opcode is decided three cycles after it moves
        await self.reader.set_trigger(mask=0, error_only=True)
        error_line = others[22]
        port = self.env.cluster(3)

        async def send_error(index):
            if index == 2:
                port.send_req(ReqMsg(UNKNOWN_REQ, 3, 0x2E, (error_line << 6) | 0x18))
                await ClockCycles(self.env.dut.clk, 20)

        plan = [(c, line) for c, line in zip(range(5, 11), others[:6])]
        status, records = await self.capture(plan, 2, 3, send_error)
        self.logger.info("error trigger: status %s", status)
        assert status["triggered"] and status["trigger_index"] == 3 and status["count"] == 6, f"status {status}"
        assert records[3].type == UNKNOWN_REQ and records[3].error, f"record 3 is {records[3]}"
        assert (await self.valid_snapshot())["line"] == error_line, "snapshot line of the error record"
        await self.env.apb.write(PROTO_STATUS, LOG_CLEAR)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)
        await self.finish()


@pyuvm.test()
class TraceSnapshotSlotAndCompAck(ProbeTraceTest):
    """The snapshot lists a slot after the trackers, and GRANTED and COMPACK_PENDING of a held CompAck."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = self.same_set(2, set_index=77)
        bench.init_lines([victim, newcomer])
        await bench.write_register(WAY_MASK, 1)
        await self.reader.set_filter(TraceFilter.line(victim))
        await self.reader.set_trigger(victim, match=False)
        await self.reader.start()

        env.interconnect.hold("rsp_in", 1)
        await bench.load(1, victim)
        waiters = [bench.start(c, Op("load", victim)) for c in (2, 3)]
        await ClockCycles(env.dut.clk, 60)
        await bench.load(9, newcomer)
        record = bench.model.lines[victim]
        await self.until(lambda: any(t.is_slot for t in record.chain), what="the slot in the victim's chain")
        await ClockCycles(env.dut.clk, 20)
        slots = [t for t in record.chain if t.is_slot]
        entry = bench.model.entry(victim)
        await self.reader.trigger()
        snapshot = await self.valid_snapshot()

        env.interconnect.release("rsp_in", 1)
        for done in waiters:
            await done.wait()
        await bench.quiesce()
        await self.reader.stop()
        _, records = await self.reader.read_all()
        await bench.write_register(WAY_MASK, 0xFFFF)

        home_ids = {}
        for trace in records:
            if trace.type == T_ACCEPT and trace.src not in home_ids:
                request = [r for r in records if r.type < 0x10 and r.src == trace.src and r.time <= trace.time][-1]
                home_ids[trace.src] = (trace.txn_id, request.type, request.txn_id)
        self.logger.info("snapshot %s, model entry %s, slots %s", snapshot, entry,
                         [hex(t.hid) for t in slots])
        assert len(slots) == 1 and slots[0].hid is not None, "the model holds no single slot for the victim"
        placed = [r for r in records if r.type == T_BI_ACCEPT]
        assert [(r.txn_id, r.before, r.after, r.partition) for r in placed] == [(home_ids[1][0], 2, 0, 0)], \
            f"back-invalidation accept records {[str(r) for r in placed]}, the slot follows home txn_id " \
            f"{home_ids[1][0]:#04x} and the victim goes from E to I"
        assert snapshot["valid"] and snapshot["line"] == victim, "snapshot not valid or of another line"
        assert not snapshot["dir_hit"] and int(entry.state) == 0, \
            f"DIR_HIT {snapshot['dir_hit']}, the victim's entry moved into the slot (model: {entry})"
        wanted = []
        for cluster in sorted((1, 2, 3), key=lambda c: home_ids[c][0]):
            home_id, opcode, txn_id = home_ids[cluster]
            first = int(cluster == 1)
            wanted.append({"home_id": home_id, "requester": cluster, "opcode": opcode, "txn_id": txn_id,
                           "active": first, "looked_up": first, "granted": first, "compack_pending": first})
        wanted.append({"home_id": slots[0].hid, "requester": SLOT_REQUESTER, "opcode": SLOT_OPCODE,
                       "txn_id": 0xFF, "active": 0})
        match = sum(1 << item["home_id"] for item in wanted[:3]) | 1 << (128 + slots[0].hid - 0x80)
        assert snapshot["matches"] == snapshot["entries"] == 4, \
            f"MATCHES {snapshot['matches']} and ENTRIES {snapshot['entries']}, three trackers and a slot"
        assert snapshot["match"] == match, f"SNAP_MATCH {snapshot['match']:#x}, expected {match:#x}"
        for index, (got, want) in enumerate(zip(snapshot["entry_list"], wanted)):
            assert all(got[k] == v for k, v in want.items()), f"SNAP_ENTRY[{index}] {got}, expected {want}"
        await self.finish()


@pyuvm.test()
class TraceMarkersPassFilters(ProbeTraceTest):
    """Markers and the pad pass every filter, and only filter writes while capture runs insert markers."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(16, base=0x5E700)
        bench.init_lines(lines)
        await self.reader.set_filter(NOTHING)
        await self.reader.start()
        running = [True]
        self.traffic(range(16), lines, running, rate=0.2)
        await ClockCycles(env.dut.clk, 50)

        others = [(TRIGGER_CTRL, 0), (TRIGGER_ADDR_LO, 0x1240), (TRIGGER_ADDR_HI, 3), (TRIGGER_MASK_LO, 0xFFC0),
                  (TRIGGER_MASK_HI, 0), (TRACE_PRE, 100), (TRACE_POST, 300), (READ_INDEX, 5), (IRQ_ENABLE, 0)]
        filters = [FILTER_ADDR_LO, FILTER_ADDR_HI, FILTER_MASK_LO, FILTER_MASK_HI, FILTER_AGENT, FILTER_TYPE_LO,
                   FILTER_PARTITION]
        values = NOTHING.registers()
        marked = []
        for index, offset in enumerate(filters):
            offset_other, value = others[index]
            await self.reader.write(offset_other, value)
            await ClockCycles(env.dut.clk, 10)
            await self.reader.write(offset, values[offset])
            marked.append(self.done_cycle(offset))
            await ClockCycles(env.dut.clk, 10)
        for offset_other, value in others[len(filters):]:
            await self.reader.write(offset_other, value)
        await ClockCycles(env.dut.clk, 30)
        status = await self.reader.stop()
        await self.reader.write(FILTER_TYPE_HI, 0)
        await self.reader.write(FILTER_AGENT, 0)
        status, records = await self.reader.read_all()
        running[0] = False

        self.logger.info("status %s, markers %s, filter writes done in cycles %s", status,
                         [str(r) for r in records], marked)
        assert status["count"] == len(filters) and status["write_index"] == len(filters), \
            f"RECORD_COUNT {status['count']}, WRITE_INDEX {status['write_index']} for {len(filters)} filter writes"
        assert [r.type for r in records] == [T_MARKER] * len(filters), f"records {[str(r) for r in records]}"
        for record, cycle in zip(records, marked):
            assert (record.time, record.line, record.point, record.src, record.dst, record.txn_id, record.partition,
                    record.error, record.targets, record.hash or 0) == \
                (cycle, 0, ACCEPT, AGENT_HOME, AGENT_HOME, 0, 0, 0, 0, 0), \
                f"marker {record} for the write done in cycle {cycle}"
        pad = await self.reader.read_record(status["write_index"])
        assert pad.type == T_PAD and empty_record(pad), f"record {pad} at WRITE_INDEX after seven markers"
        await bench.quiesce()
        await self.finish()


@pyuvm.test()
class TraceRestartClearsOldCapture(ProbeTraceTest):
    """A start clears the next marker's drop count, and the window shows nothing of an earlier capture."""

    def configure(self):
        config = busy_config(stall=0.02)
        config.watchdog_cycles = 8000
        return config

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(64, base=0x5F000)
        bench.init_lines(lines)
        running = [True]
        self.traffic(range(16), lines, running, rate=0.8, depth=4)
        await self.reader.set_filter(TraceFilter())
        await self.reader.start()
        await ClockCycles(env.dut.clk, 600)
        first = await self.reader.stop()
        first = await self.reader.status()
        old = [(await self.reader.read_record(first["write_index"] - k)) for k in (1, 2, 100)]
        self.logger.info("first capture %s, newest %s", first, [str(r) for r in old])
        assert first["drops"] and first["overflow"], "the first capture dropped nothing"
        assert first["count"] > 100 and all(r.type != T_PAD for r in old[1:]), "the first capture holds no records"

        await self.reader.set_filter(NOTHING)
        await self.reader.write(TRACE_CTRL, 1)
        restarted = await self.reader.status()
        assert (restarted["count"], restarted["write_index"], restarted["drops"], restarted["overflow"]) == \
            (0, 0, 0, False), f"status after the restart {restarted}"
        await ClockCycles(env.dut.clk, 40)
        await self.reader.write(FILTER_AGENT, 0)
        for index in (0, 1, first["write_index"] - 1, first["write_index"] - 100):
            words = await window_words(self.reader, index)
            assert not any(words), f"window reads {[hex(w) for w in words]} at {index} while capture runs"
        await ClockCycles(env.dut.clk, 40)
        status = await self.reader.stop()
        status, records = await self.reader.read_all()
        running[0] = False
        self.logger.info("second capture %s: %s", status, [str(r) for r in records])
        assert [(r.type, r.line, r.error) for r in records] == [(T_MARKER, 0, 0)], \
            f"records {[str(r) for r in records]}, one marker without drops after the restart"
        await check_after_end(self.reader, status, "restarted capture")
        stale = sorted({2, 3, 64, first["write_index"] - 1, first["write_index"] - 2, first["write_index"] - 100,
                        RECORDS - 1} - {0, 1})
        for index in stale:
            words = await window_words(self.reader, index)
            assert not any(words), f"index {index} reads {[hex(w) for w in words]}, a record of the earlier capture"
        await env.apb.write(IRQ_STATUS, 0x7FF)
        await self.finish(limit=40000)


@pyuvm.test()
class TraceDroppedRecordNoTrigger(CycleTest):
    """A record dropped at the full staging FIFO cannot trigger, and the first matching record written does."""

    BUDGET = 60000
    FILL = 120
    BURST = 80

    async def body(self):
        env = self.env
        reader = TraceReader(env.apb, env.watchdog)
        await reader.write(TRIGGER_MASK_LO, 0)
        await reader.write(TRIGGER_MASK_HI, 0)
        await reader.write(TRIGGER_CTRL, 1 | 2 | T_DAT_IN << 8)
        await reader.start(0, RECORDS)
        self.stream(env.req, lambda i: unknown_request(3, i), 1 << 30)
        self.stream(env.rsp_in, stray_response, 1 << 30)
        await env.cycles(self.FILL)
        self.stream(env.dat_in, stray_data, self.BURST)
        await env.cycles(self.BURST + 20)
        during = await reader.status()
        self.quiet_inputs()
        await env.cycles(60)
        quiet = await reader.status()
        env.dat_in.put(DatInMsg(10, 0x41, 0x77))
        await env.cycles(40)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(40)
        status, records = await reader.read_all()

        data = [r for r in records if r.type == T_DAT_IN]
        self.logger.info("during the burst %s; %d drops, %d DAT in records kept, trigger index %d", during,
                         status["drops"], len(data), status["trigger_index"])
        assert status["drops"] >= self.BURST, f"{status['drops']} drops, the DAT in burst was not dropped"
        assert status["triggered"] and data, f"status {status}, DAT in records {len(data)}"
        assert len(data) == 1, f"{len(data) - 1} DAT in records of the burst were kept, so the case did not run"
        assert not during["triggered"] and not quiet["triggered"], \
            f"triggered with every DAT in record of the burst dropped: {during}, {quiet}"
        first = records.index(data[0])
        assert status["trigger_index"] == first, \
            f"TRIGGER_INDEX {status['trigger_index']}, the DAT in record written is record {first}"
        await env.apb.write(PROTO_STATUS, LOG_CLEAR)
        await env.apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class TraceMarkersCountAsRecords(ProbeTraceTest):
    """Markers are written records, so they count toward TRACE_PRE, TRACE_POST and TRIGGER_INDEX and can trigger."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(14, base=0x5E900)
        target = lines[13]
        bench.init_lines(lines)
        reader = self.reader
        await reader.set_filter(TraceFilter(types=REQ_TYPES))

        async def mark():
            await reader.write(FILTER_PARTITION, 0xFF)
            await ClockCycles(env.dut.clk, 4)

        # two markers among the TRACE_PRE records, one among the TRACE_POST records
        await reader.set_trigger(target, type_code=int(ReqOp.READ_SHARED))
        await reader.start(4, 4)
        await self.loads([(1, lines[0])])
        await mark()
        await self.loads([(2, lines[1])])
        await mark()
        await self.loads([(3, target)])
        await mark()
        await self.loads([(4, lines[2]), (5, lines[3]), (6, lines[4])])
        status, records = await reader.read_all()
        kinds = [r.type for r in records]
        self.logger.info("markers among TRACE_PRE and TRACE_POST: %s, %s", status, [str(r) for r in records])
        assert status["triggered"] and status["frozen"], f"status {status}"
        assert (status["trigger_index"], status["count"]) == (4, 8), \
            f"TRIGGER_INDEX {status['trigger_index']} and RECORD_COUNT {status['count']}, with two markers among " \
            "the four records before the trigger request and one among the four from it"
        assert kinds == [0, T_MARKER, 0, T_MARKER, 0, T_MARKER, 0, 0], f"record types {kinds}"

        # a marker as the trigger record, and a register trigger whose next record is a marker
        await reader.write(TRIGGER_MASK_LO, 0)
        await reader.write(TRIGGER_MASK_HI, 0)
        await reader.write(TRIGGER_CTRL, 1 | 2 | T_MARKER << 8)
        await reader.start(2, 2)
        await self.loads([(7, lines[5]), (8, lines[6])])
        await mark()
        await self.loads([(9, lines[7]), (10, lines[8])])
        status, records = await reader.read_all()
        snapshot = await self.valid_snapshot()
        self.logger.info("marker trigger: %s, %s, snapshot line %#x", status, [str(r) for r in records],
                         snapshot["line"])
        assert (status["triggered"], status["trigger_index"], status["count"]) == (True, 2, 4), f"status {status}"
        assert records[2].type == T_MARKER, f"record 2 is {records[2]}"
        assert snapshot["valid"] and snapshot["line"] == 0, \
            f"snapshot of line {snapshot['line']:#x}, the trigger marker carries a drop count of 0"

        await reader.set_trigger(match=False)
        await reader.start(0, 1)
        await self.loads([(11, lines[9]), (12, lines[10])])
        await reader.trigger()
        await ClockCycles(env.dut.clk, 20)
        await mark()
        await self.loads([(13, lines[11])])
        status, records = await reader.read_all()
        self.logger.info("register trigger before a marker: %s, %s", status, [str(r) for r in records])
        assert (status["trigger_index"], status["count"], status["frozen"]) == (2, 3, True), f"status {status}"
        assert [r.type for r in records] == [0, 0, T_MARKER], f"records {[str(r) for r in records]}"
        await self.finish()


@pyuvm.test()
class TraceNoDropsAfterCapture(CycleTest):
    """After a freeze or a stop nothing is captured, so no drop, overflow or interrupt is added under full load."""

    BUDGET = 20000

    async def body(self):
        env = self.env
        apb = env.apb
        reader = TraceReader(apb, env.watchdog)
        self.stream(env.req, lambda i: unknown_request(3, i), 1 << 30)
        self.stream(env.rsp_in, stray_response, 1 << 30)
        self.stream(env.dat_in, stray_data, 1 << 30)
        results = []
        for how in ("freeze", "stop"):
            await reader.set_trigger(match=False)
            await reader.start(0, 40)
            await env.cycles(150)
            if how == "freeze":
                await reader.trigger()
            else:
                await reader.write(TRACE_CTRL, 0)
            await env.cycles(60)
            first = await reader.status()
            await apb.write(IRQ_STATUS, Irq.TRACE_OVERFLOW | Irq.TRACE_TRIGGERED | Irq.TRACE_FROZEN)
            await env.cycles(300)
            second = await reader.status()
            irq = await apb.read(IRQ_STATUS)
            results.append((how, first, second, irq))
            self.logger.info("%s: %s, then %s, IRQ_STATUS %#x", how, first, second, irq)
        self.quiet_inputs()
        await env.cycles(40)
        for how, first, second, irq in results:
            assert first["drops"] and first["overflow"], f"{how}: nothing was dropped before it, {first}"
            assert not first["running"] and first["frozen"] == (how == "freeze"), f"{how}: status {first}"
            assert second == first, f"{how}: status {first} changed to {second} after capture ended"
            assert not irq & Irq.TRACE_OVERFLOW, f"{how}: IRQ_STATUS {irq:#x} set again after capture ended"
        await apb.write(PROTO_STATUS, LOG_CLEAR)
        await apb.write(IRQ_STATUS, 0x7FF)


@pyuvm.test()
class TracePartitionOfRetries(CycleTest):
    """Retry and CreditGrant records carry their cluster's partition register of their handshake cycle."""

    BUDGET = 30000
    REFUSED = 40

    async def body(self):
        env = self.env
        apb = env.apb
        count = self.count
        reserved = env.build_config.reserved_per_requester
        reader = TraceReader(apb, env.watchdog)
        grants = self.timed("rsp_out")
        held = self.collect("dat_out")

        def spend(cycle, msg):
            if msg.opcode == RspOutOp.CREDIT_GRANT:
                env.req.put(ReqMsg(ReqOp.CREDIT_RETURN, msg.dst, 0, 0, credited=1))

        env.monitors["rsp_out"].listeners.append(spend)
        await apb.write(REQUESTER_CFG + 4 * 1, 1)
        for partition in (1, 2):
            await apb.write(SHARED_CAP + 4 * partition, 0)
        for index in range(reserved):
            env.req.put(ReqMsg(ReqOp.READ_SHARED, 1, index, (0x7A000 + index) << 6))
        await env.cycles(200)
        assert len(held) == reserved, f"{len(held)} grants for the reserved trackers"

        await reader.set_filter(TraceFilter(types=1 << 0x20 | 1 << 0x21))
        await reader.start()
        self.stream(env.req, lambda i: ReqMsg(ReqOp.CLEAN_EVICT, 1, 0x40 + i, (0x7A100 + i) << 6), self.REFUSED)
        await env.cycles(20)
        await apb.write(REQUESTER_CFG + 4 * 1, 2)
        first = count.last_access(REQUESTER_CFG + 4 * 1)["done"]
        await env.cycles(150)
        self.quiet_inputs()

        for msg in held:
            env.rsp_in.put(RspInMsg(RspInOp.COMP_ACK, 1, msg.home_txn_id))
        for _ in range(2000):
            if sum(1 for _, msg in grants if msg.opcode == RspOutOp.CREDIT_GRANT) >= self.REFUSED // 2:
                break
            await RisingEdge(env.dut.clk)
        await apb.write(REQUESTER_CFG + 4 * 1, 3)
        second = count.last_access(REQUESTER_CFG + 4 * 1)["done"]
        for _ in range(4000):
            if sum(1 for _, msg in grants if msg.opcode == RspOutOp.CREDIT_GRANT) >= self.REFUSED:
                break
            await RisingEdge(env.dut.clk)
        await env.cycles(40)
        await reader.write(TRACE_CTRL, 0)
        await env.cycles(40)
        status, records = await reader.read_all()

        def register(time):
            return 1 if time <= first else 2 if time <= second else 3

        kinds = [(r.type, register(r.time)) for r in records]
        near = [(r.type, r.time) for r in records if abs(r.time - first) <= 3 or abs(r.time - second) <= 3]
        self.logger.info("writes done in cycles %d and %d, records (type, time) near them %s", first, second, near)
        assert status["drops"] == 0 and len(records) == 2 * self.REFUSED, \
            f"{len(records)} Retry and CreditGrant records for {self.REFUSED} refusals, status {status}"
        retried = {r.time for r in records if r.type == 0x20}
        assert {first, first + 1} <= retried, f"no Retry in cycle {first} or {first + 1}, around the first write"
        for wanted in ((0x20, 1), (0x20, 2), (0x21, 2), (0x21, 3)):
            assert wanted in kinds, f"no record of type {wanted[0]:#x} with the register at {wanted[1]}"
        wrong = [f"{r} partition {r.partition}" for r in records if r.partition != register(r.time)]
        assert not wrong, f"register written in cycles {first} and {second}: " + "; ".join(wrong[:4])
        await apb.write(REQUESTER_CFG + 4 * 1, 0)
        shared = env.build_config.trackers - 17 * reserved
        for partition in (1, 2):
            await apb.write(SHARED_CAP + 4 * partition, shared)


@pyuvm.test()
class TraceIoRefusalRecords(CycleTest):
    """I/O refusal and credit records run from home to the I/O port with the refused ID, line and partition."""

    BUDGET = 20000
    LINE = 0x7B000
    IO_PARTITION = 7
    READS = 6

    async def body(self):
        env = self.env
        apb = env.apb
        reserved = env.build_config.reserved_per_requester
        snoops = await self.hold_io_partition(self.LINE, self.IO_PARTITION)
        assert [msg.opcode for msg in snoops] == [SnpOp.FWD_SHARED], f"snoops {snoops}"

        reader = TraceReader(apb, env.watchdog)
        await reader.set_filter(TraceFilter(agents=1 << AGENT_IO))
        others = [0x7B100 + 2 * k for k in range(self.READS)]
        blocked, reads = await self.refuse_io_reads(reader, self.LINE, others)
        status, records = await self.release_io_reads(reader, snoops[0], blocked + reads)

        presented = [r for r in records if r.type in (T_IO_READ, T_IO_WRITE)]
        outcomes = [r for r in records if (r.type == T_ACCEPT and r.src == AGENT_IO) or r.type == T_IO_REFUSAL]
        credits = [r for r in records if r.type == T_IO_CREDIT]
        refusals = [r for r in records if r.type == T_IO_REFUSAL]
        self.logger.info("%d presentations, %d refusals, %d credit grants", len(presented), len(refusals),
                         len(credits))
        assert refusals and len(credits) == len(refusals), f"{len(refusals)} refusals, {len(credits)} credit grants"
        assert len(presented) == len(outcomes), f"{len(presented)} presentations, {len(outcomes)} outcomes"
        wrong = []
        for request, outcome in zip(presented, outcomes):
            if outcome.type != T_IO_REFUSAL:
                continue
            fields = (outcome.point, outcome.src, outcome.dst, outcome.txn_id, outcome.line, outcome.partition,
                      outcome.error, outcome.targets)
            wanted = (OUT, AGENT_HOME, AGENT_IO, request.txn_id, request.line, self.IO_PARTITION, 0, 0)
            if fields != wanted:
                wrong.append(f"refusal {outcome} of {request}: fields {fields}, expected {wanted}")
        for credit in credits:
            fields = (credit.point, credit.src, credit.dst, credit.txn_id, credit.partition, credit.error)
            if fields != (OUT, AGENT_HOME, AGENT_IO, 0, self.IO_PARTITION, 0):
                wrong.append(f"credit grant {credit}: point, agents, txn_id, partition and error {fields}")
        assert not wrong, "; ".join(wrong[:4])
        await apb.write(REQUESTER_CFG + 4 * 16, 0)
        await apb.write(SHARED_CAP + 4 * self.IO_PARTITION, env.build_config.trackers - 17 * reserved)
