import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import hold_reset, pack, run_standalone, unpack

TOPLEVEL = "mhn_trace"

TAPS = 16
RECORDS = 4096
AGENTS = 19
HOME = 17

# tap numbering of the slice, and the order records of one cycle enter the buffer
TAP_REQ, TAP_RSP_IN0, TAP_RSP_IN1, TAP_DAT_IN, TAP_IO_REQ, TAP_SNP, TAP_RSP_OUT, TAP_DAT_OUT = range(8)
TAP_IO_RSP, TAP_ACCEPT, TAP_BI_ACCEPT, TAP_MEM_AR, TAP_MEM_AW, TAP_MEM_R, TAP_MEM_B, TAP_IO_B = range(8, 16)
BUFFER_ORDER = [TAP_REQ, TAP_RSP_IN0, TAP_RSP_IN1, TAP_DAT_IN, TAP_IO_REQ, TAP_ACCEPT, TAP_BI_ACCEPT,
                TAP_SNP, TAP_RSP_OUT, TAP_DAT_OUT, TAP_IO_RSP, TAP_IO_B, TAP_MEM_AR, TAP_MEM_AW,
                TAP_MEM_R, TAP_MEM_B]
TAP_POINT = {TAP_REQ: 0, TAP_RSP_IN0: 0, TAP_RSP_IN1: 0, TAP_DAT_IN: 0, TAP_IO_REQ: 0, TAP_SNP: 1,
             TAP_RSP_OUT: 1, TAP_DAT_OUT: 1, TAP_IO_RSP: 1, TAP_IO_B: 1, TAP_ACCEPT: 2, TAP_BI_ACCEPT: 2,
             TAP_MEM_AR: 3, TAP_MEM_AW: 3, TAP_MEM_R: 3, TAP_MEM_B: 3}
TYPE_MARKER = 0x32
TYPE_PAD = 0x3F

# register window offsets
CTRL, STATUS, POSITION, DROPS, TIME, PRE, POST = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018
FILTER_ADDR_LO, FILTER_ADDR_HI, FILTER_MASK_LO, FILTER_MASK_HI = 0x020, 0x024, 0x028, 0x02C
FILTER_AGENT, FILTER_TYPE_LO, FILTER_TYPE_HI, FILTER_PARTITION = 0x030, 0x034, 0x038, 0x03C
TRIGGER_CTRL, TRIGGER_ADDR_LO, TRIGGER_ADDR_HI, TRIGGER_MASK_LO, TRIGGER_MASK_HI = 0x040, 0x044, 0x048, 0x04C, 0x050
READ_INDEX, READ_DATA = 0x060, 0x070
SNAP_STATUS, SNAP_ADDR_LO, SNAP_ADDR_HI, SNAP_DIR, SNAP_MATCH, SNAP_ENTRY = 0x100, 0x104, 0x108, 0x10C, 0x110, 0x140


TAP = [("valid", 1), ("line_addr", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5),
       ("txn_id", 8), ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2), ("hash", 32),
       ("targets", 16), ("hid", 8)]
TAP_W = sum(width for _, width in TAP)
REG_REQ = [("valid", 1), ("write", 1), ("addr", 12), ("wdata", 32), ("strobe", 4)]
REG_RSP = [("ack", 1), ("rdata", 32), ("error", 1)]
LINE_REQ = [("valid", 1), ("line_addr", 42)]
SF_RSP = [("valid", 1), ("hit", 1), ("way", 4), ("tag", 30), ("state", 2), ("presence", 16)]
SNAP_ENTRY_FIELDS = [("valid", 1), ("hid", 8), ("requester", 5), ("opcode", 4), ("txn_id", 8), ("active", 1),
                     ("looked_up", 1), ("granted", 1), ("compack_pending", 1)]
SNAP_ENTRY_W = 30
REQ_ERROR = [("valid", 1), ("error", 1)]
QUERY = [("valid", 1), ("hid", 8)]
QUERIES = 5
QUERY_RSP_IN0, QUERY_RSP_IN1, QUERY_DAT_IN, QUERY_RSP_OUT, QUERY_DAT_OUT = range(5)
QUERY_TAP = {QUERY_RSP_IN0: TAP_RSP_IN0, QUERY_RSP_IN1: TAP_RSP_IN1, QUERY_DAT_IN: TAP_DAT_IN,
             QUERY_RSP_OUT: TAP_RSP_OUT, QUERY_DAT_OUT: TAP_DAT_OUT}
LOOKUP_RESULT = [("valid", 1), ("hid", 8), ("outcome", 2), ("slot", 3), ("decision", 28), ("state_before", 2),
                 ("state_after", 2), ("presence_before", 16), ("presence_after", 16)]
EVICT = [("valid", 1), ("slot", 3), ("line_addr", 42), ("state", 2), ("presence", 16), ("partition", 3)]
REQUESTERS = 17
INPUTS = ["trc_taps", "reg_trc_req", "sf_trc_debug_rsp", "trk_trc_snap", "ing_trc_req_error", "trc_queries",
          "sf_trc_result", "sf_trc_evict"]

# taps whose records are completed from the transaction their home txn_id names
KEYED_BY_TXN = (TAP_SNP, TAP_RSP_IN0, TAP_RSP_IN1, TAP_DAT_IN, TAP_MEM_AR, TAP_MEM_AW, TAP_MEM_R, TAP_MEM_B)
KEYED_BY_HID = (TAP_RSP_OUT, TAP_DAT_OUT, TAP_BI_ACCEPT)
# home txn_ids that name no tracker or slot at full size
UNKNOWN_IDS = list(range(0x88, 0x100))

# record layout of the interface, least significant first
RECORD_FIELDS = [("line_addr", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5), ("txn_id", 8),
                 ("partition", 3), ("error", 1), ("timestamp", 32), ("targets", 16), ("state_before", 2),
                 ("state_after", 2), ("hash", 32)]
RECORD_BITS = sum(width for _, width in RECORD_FIELDS)


def record_value(record):
    value = 0
    shift = 0
    for name, width in RECORD_FIELDS:
        value |= record.get(name, 0) << shift
        shift += width
    return value


def describe(value):
    fields = {}
    for name, width in RECORD_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


class Filters:
    def __init__(self):
        self.addr = 0
        self.mask = 0
        self.agents = (1 << AGENTS) - 1
        self.types = (1 << 64) - 1
        self.partitions = 0xFF

    def passes(self, record):
        return (((record["line_addr"] ^ self.addr) & self.mask) == 0
                and (self.types >> record["msg_type"]) & 1
                and (self.partitions >> record["partition"]) & 1
                and (self.agent(record["src"]) or self.agent(record["dst"])
                     or record.get("targets", 0) & self.agents & 0xFFFF))

    def agent(self, code):
        return code < AGENTS and (self.agents >> code) & 1


class Trigger:
    def __init__(self):
        self.match = False
        self.type_enable = False
        self.error_only = False
        self.type = 0
        self.addr = 0
        self.mask = 0

    def matches(self, record):
        return (self.match and ((record["line_addr"] ^ self.addr) & self.mask) == 0
                and (not self.type_enable or record["msg_type"] == self.type)
                and (not self.error_only or record["error"]))


def complete(tap, fields, partitions):
    """Fields of a record whose home txn_id names no transaction, as the trace completes them."""
    record = dict(fields)
    record.pop("hid", None)
    record.pop("late_error", None)
    if tap in (TAP_RSP_IN0, TAP_RSP_IN1, TAP_DAT_IN):
        record["line_addr"] = 0
        record["partition"] = partitions[fields["src"] & 0xF]
    elif tap == TAP_DAT_OUT:
        record["line_addr"] = 0
        record["partition"] = partitions[fields["dst"] & 0xF]
    elif tap in (TAP_IO_REQ, TAP_IO_RSP, TAP_IO_B):
        record["partition"] = partitions[16]
    if tap == TAP_REQ and "late_error" in fields:
        record["error"] = fields["late_error"]
    return record


def tap_records(cycle, taps, filters, partitions):
    """Records of the taps seen in one cycle that pass the filters, in buffer order. A tap is seen
    the cycle after its handshake, and its record carries the handshake cycle."""
    records = []
    for tap in BUFFER_ORDER:
        fields = taps.get(tap)
        if fields is None:
            continue
        record = complete(tap, fields, partitions)
        record["timestamp"] = cycle - 1
        if filters.passes(record):
            records.append(record)
    return records


class Bench:
    """One coroutine drives every input right after each edge and samples in the read-only phase,
    so every event has an exact cycle. Cycle n is the one in which TRACE_TIME reads n."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.taps = {}
        self.tap_log = {}
        self.events = []
        self.trigger = Trigger()
        self.irq_events = []
        self.debug_requests = []
        self.snap_requests = []
        self.sf_response = None
        self.snap_response = None
        self.pending_sf = []
        self.pending_snap = []
        self.request = 0
        self.response = None
        self.partitions = [self.rng.randrange(8) for _ in range(REQUESTERS)]
        self.late_errors = {}
        self.queries = {}
        self.result = None
        self.evict = None

    async def reset(self, start_clock=True):
        dut = self.dut
        if not start_clock:
            await RisingEdge(dut.clk)
        dut.reg_trc_partitions.value = sum(p << (3 * r) for r, p in enumerate(self.partitions))
        await hold_reset(dut, 6, INPUTS, clock=start_clock, check=self.check_quiet)
        self.cycle = 0

    def check_quiet(self):
        dut = self.dut
        assert not int(dut.trc_reg_irq.value), "interrupt event in reset"
        assert not unpack(REG_RSP, int(dut.trc_reg_rsp.value))["ack"], "register answer in reset"
        assert not unpack(LINE_REQ, int(dut.trc_sf_debug_req.value))["valid"], "debug read in reset"

    async def tick(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1

        # inputs of this cycle
        vector = 0
        for tap, fields in self.taps.items():
            tap_fields = {name: value for name, value in fields.items() if name != "late_error"}
            vector |= pack(TAP, dict(tap_fields, valid=1)) << (tap * TAP_W)
            if tap == TAP_REQ:
                self.late_errors[self.cycle + 3] = fields.setdefault("late_error", self.rng.randrange(2))
        dut.trc_taps.value = vector
        if self.taps:
            self.tap_log[self.cycle] = self.taps
        self.taps = {}
        late = self.late_errors.pop(self.cycle, None)
        dut.ing_trc_req_error.value = 0 if late is None else pack(REQ_ERROR, {"valid": 1, "error": late})
        queries = 0
        for query, hid in self.queries.items():
            queries |= pack(QUERY, {"valid": 1, "hid": hid}) << (9 * query)
        dut.trc_queries.value = queries
        self.queries = {}
        dut.sf_trc_result.value = 0 if self.result is None else pack(LOOKUP_RESULT, dict(self.result, valid=1))
        self.result = None
        dut.sf_trc_evict.value = 0 if self.evict is None else pack(EVICT, dict(self.evict, valid=1))
        self.evict = None
        dut.reg_trc_req.value = self.request
        response = 0
        if self.pending_sf and self.pending_sf[0][0] <= self.cycle:
            response = pack(SF_RSP, dict(self.pending_sf.pop(0)[1], valid=1))
        dut.sf_trc_debug_rsp.value = response
        stream = 0
        if self.pending_snap and self.pending_snap[0][0] <= self.cycle:
            start, entries = self.pending_snap[0]
            pair = entries[:2]
            for index, entry in enumerate(pair):
                stream |= pack(SNAP_ENTRY_FIELDS, dict(entry, valid=1)) << (index * SNAP_ENTRY_W)
            if len(entries) <= 2:
                stream |= 1 << (2 * SNAP_ENTRY_W)
                self.pending_snap.pop(0)
            else:
                self.pending_snap[0] = (start, entries[2:])
        dut.trk_trc_snap.value = stream

        # outputs of this cycle
        await ReadOnly()
        irq = int(dut.trc_reg_irq.value)
        if irq:
            self.irq_events.append((self.cycle, irq))
        debug = unpack(LINE_REQ, int(dut.trc_sf_debug_req.value))
        if debug["valid"]:
            self.debug_requests.append((self.cycle, debug["line_addr"]))
            if self.sf_response is not None:
                self.pending_sf.append((self.cycle + 3, self.sf_response))
        snap = unpack(LINE_REQ, int(dut.trc_trk_snap_req.value))
        if snap["valid"]:
            self.snap_requests.append((self.cycle, snap["line_addr"]))
            if self.snap_response is not None:
                self.pending_snap.append((self.cycle + 1, self.snap_response))
        self.response = unpack(REG_RSP, int(dut.trc_reg_rsp.value))

    async def clocks(self, count):
        for _ in range(count):
            await self.tick()

    async def access(self, offset, write=False, data=0, strobe=0xF):
        """One register access, returning (rdata, error, the cycle it takes effect)."""
        self.request = pack(REG_REQ, {"valid": 1, "write": int(write), "addr": offset, "wdata": data,
                                      "strobe": strobe if write else 0})
        for _ in range(6):
            await self.tick()
            if self.response["ack"]:
                break
        else:
            raise AssertionError(f"no acknowledge for {offset:#x}")
        self.request = 0
        return self.response["rdata"], self.response["error"], self.cycle + 1

    async def write(self, offset, data):
        _, error, effect = await self.access(offset, True, data)
        assert not error, f"write to {offset:#x} refused"
        self.events.append((effect, "write", offset, data))
        return effect

    async def read(self, offset):
        value, error, _ = await self.access(offset)
        assert not error, f"read of {offset:#x} refused"
        return value

    async def start(self):
        await self.write(CTRL, 1)

    async def stop(self):
        await self.write(CTRL, 0)
        for _ in range(100):
            if not (await self.read(STATUS)) & 1:
                return
        raise AssertionError("RUNNING did not fall after capture was stopped")

    def stream(self):
        """Records the model captures in the last capture, in buffer order, with markers."""
        filters = Filters()
        enable = False
        capturing = False
        records = []
        events = sorted(self.events, key=lambda event: event[0])
        index = 0
        last = max(list(self.tap_log) + [event[0] for event in events] + [0])
        for cycle in range(last + 1):
            while index < len(events) and events[index][0] == cycle:
                _, _, offset, data = events[index]
                index += 1
                if offset == CTRL:
                    if data & 1 and not enable:
                        capturing = True
                        records = []
                    elif not data & 1:
                        capturing = False
                    enable = bool(data & 1)
                elif FILTER_ADDR_LO <= offset <= FILTER_PARTITION:
                    if capturing:
                        records.append({"line_addr": 0, "msg_type": TYPE_MARKER, "point": 2, "src": HOME,
                                        "dst": HOME, "timestamp": cycle - 1})
                    apply_filter(filters, offset, data)
            if capturing and cycle in self.tap_log:
                records.extend(tap_records(cycle, self.tap_log[cycle], filters, self.partitions))
        return records

    async def read_buffer(self):
        """The valid records, oldest first, and the pad if there is one."""
        status = await self.read(STATUS)
        assert not status & 1, "buffer read while capture runs"
        count = (status >> 16) & 0x1FFF
        position = await self.read(POSITION)
        write_index = position & 0xFFF
        records = []
        for index in range(write_index - count, write_index + 1):
            await self.write(READ_INDEX, index % RECORDS)
            value = 0
            for word in range(5):
                value |= (await self.read(READ_DATA + 4 * word)) << (32 * word)
            records.append(value)
        return records[:-1], records[-1], count

    # taps, whose home txn_ids name no transaction
    def random_tap(self, tap, lines, partitions=8):
        rng = self.rng
        # the trace makes markers and pads itself, no tap carries those types
        msg_type = rng.choice([code for code in range(64) if code not in (TYPE_MARKER, TYPE_PAD)])
        fields = {"line_addr": rng.choice(lines), "msg_type": msg_type, "point": TAP_POINT[tap],
                  "src": rng.randrange(AGENTS), "dst": rng.randrange(AGENTS), "txn_id": rng.randrange(256),
                  "partition": rng.randrange(partitions), "error": int(rng.random() < 0.1),
                  "state_before": rng.randrange(3), "state_after": rng.randrange(3),
                  "hash": rng.getrandbits(32), "hid": rng.choice(UNKNOWN_IDS)}
        if tap in KEYED_BY_TXN:
            fields["txn_id"] = rng.choice(UNKNOWN_IDS)
        if tap == TAP_SNP:
            fields["msg_type"] = 0x10 + rng.randrange(3)
            fields["src"] = HOME
            fields["hash"] = 0
            targets = rng.getrandbits(16) | 1 << rng.randrange(16) if fields["msg_type"] == 0x10 \
                else 1 << rng.randrange(16)
            fields["targets"] = targets
            fields["dst"] = (targets & -targets).bit_length() - 1
        if tap == TAP_REQ:
            fields["late_error"] = int(rng.random() < 0.2)
        return fields

    def fire_random(self, chance, lines):
        for tap in range(TAPS):
            if self.rng.random() < chance:
                self.taps[tap] = self.random_tap(tap, lines)


def apply_filter(filters, offset, data):
    low = (1 << 26) - 1
    if offset == FILTER_ADDR_LO:
        filters.addr = (filters.addr & ~low) | (data >> 6)
    elif offset == FILTER_ADDR_HI:
        filters.addr = (filters.addr & low) | ((data & 0xFFFF) << 26)
    elif offset == FILTER_MASK_LO:
        filters.mask = (filters.mask & ~low) | (data >> 6)
    elif offset == FILTER_MASK_HI:
        filters.mask = (filters.mask & low) | ((data & 0xFFFF) << 26)
    elif offset == FILTER_AGENT:
        filters.agents = data & ((1 << AGENTS) - 1)
    elif offset == FILTER_TYPE_LO:
        filters.types = (filters.types & ~0xFFFFFFFF) | data
    elif offset == FILTER_TYPE_HI:
        filters.types = (filters.types & 0xFFFFFFFF) | (data << 32)
    elif offset == FILTER_PARTITION:
        filters.partitions = data & 0xFF


def expected_values(records):
    return [record_value(record) for record in records]


def check_records(actual, expected, label):
    for index, (got, want) in enumerate(zip(actual, expected)):
        assert got == want, f"{label} record {index}: got {describe(got)}, expected {describe(want)}"
    assert len(actual) == len(expected), f"{label}: {len(actual)} records, expected {len(expected)}"


def check_pad(pad, count):
    if count % 2:
        assert describe(pad)["msg_type"] == TYPE_PAD and pad == record_value({"msg_type": TYPE_PAD}), \
            f"record after an odd capture is not a pad: {describe(pad)}"


@cocotb.test()
async def reset_values(dut):
    """Registers read their reset values, unmapped and read-only writes are refused."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.reset()
    expected = {CTRL: 0, STATUS: 0, POSITION: 0, DROPS: 0, PRE: 2048, POST: 2048, FILTER_ADDR_LO: 0,
                FILTER_MASK_HI: 0, FILTER_AGENT: 0x7FFFF, FILTER_TYPE_LO: 0xFFFFFFFF, FILTER_TYPE_HI: 0xFFFFFFFF,
                FILTER_PARTITION: 0xFF, TRIGGER_CTRL: 0, READ_INDEX: 0, SNAP_STATUS: 0, SNAP_DIR: 0}
    for offset, value in expected.items():
        got = await bench.read(offset)
        assert got == value, f"{offset:#x} reads {got:#x} after reset, expected {value:#x}"
    for offset in (0x01C, 0x054, 0x0FC, 0x360, 0xFFC):
        _, error, _ = await bench.access(offset)
        assert error, f"unmapped offset {offset:#x} answered without an error"
    for offset in (STATUS, DROPS, TIME, READ_DATA, SNAP_STATUS):
        _, error, _ = await bench.access(offset, True, 0xFFFFFFFF)
        assert error, f"write to read-only {offset:#x} was not refused"
    assert await bench.read(STATUS) == 0
    for index in (0, 1, 4095):
        await bench.write(READ_INDEX, index)
        for word in range(5):
            got = await bench.read(READ_DATA + 4 * word)
            assert got == 0, f"record {index} word {word} reads {got:#x} before any capture"
    first = await bench.read(TIME)
    second = await bench.read(TIME)
    assert 0 < second - first < 10, "TRACE_TIME does not count cycles"


@cocotb.test()
async def capture_and_readout(dut):
    """Random taps at low load are captured exactly, with a pad after an odd count."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 1)
    await bench.reset()
    lines = [bench.rng.getrandbits(42) for _ in range(8)]
    await bench.start()
    for _ in range(600):
        bench.fire_random(0.06, lines)
        await bench.clocks(1)
    if len(bench.stream()) % 2 == 0:
        bench.taps[TAP_REQ] = bench.random_tap(TAP_REQ, lines)
        bench.taps[TAP_REQ]["src"] = 0
        await bench.clocks(1)
    await bench.clocks(2)
    await bench.stop()
    records, pad, count = await bench.read_buffer()
    assert count == len(bench.stream()), f"RECORD_COUNT {count}, expected {len(bench.stream())}"
    check_records(records, expected_values(bench.stream()), "capture")
    check_pad(pad, count)
    assert await bench.read(DROPS) == 0


@cocotb.test()
async def lone_record_keeps_time(dut):
    """A record that waits alone at the head for hundreds of cycles keeps its timestamp."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 8)
    await bench.reset()
    lines = [bench.rng.getrandbits(42) for _ in range(4)]
    await bench.start()
    for taps, gap in (((TAP_MEM_AR,), 700), ((TAP_SNP,), 3), ((TAP_DAT_IN,), 300),
                      ((TAP_MEM_R, TAP_RSP_OUT), 1000), ((TAP_IO_B,), 260), ((TAP_MEM_B,), 2)):
        for tap in taps:
            bench.taps[tap] = bench.random_tap(tap, lines)
        await bench.clocks(1 + gap)
    await bench.stop()
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(bench.stream()), "lone")
    check_pad(pad, count)


@cocotb.test()
async def filters_and_markers(dut):
    """Each filter alone and together, changed while capture runs, with markers in place."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 2)
    await bench.reset()
    rng = bench.rng
    lines = [rng.getrandbits(42) for _ in range(6)]
    await bench.start()
    changes = [
        (FILTER_MASK_LO, 0xFFFFFFC0),
        (FILTER_MASK_HI, 0xFFFF),
        (FILTER_ADDR_LO, (lines[0] & ((1 << 26) - 1)) << 6),
        (FILTER_ADDR_HI, lines[0] >> 26),
        (FILTER_MASK_LO, 0),
        (FILTER_MASK_HI, 0),
        (FILTER_AGENT, 1 << 3 | 1 << HOME),
        (FILTER_AGENT, 0x7FFFF),
        (FILTER_TYPE_LO, rng.getrandbits(32)),
        (FILTER_TYPE_HI, rng.getrandbits(32)),
        (FILTER_PARTITION, 0x5A),
        (FILTER_PARTITION, 0x5A),
    ]
    for offset, data in changes:
        for _ in range(40):
            bench.fire_random(0.05, lines)
            await bench.clocks(1)
        bench.fire_random(0.3, lines)
        await bench.write(offset, data)
    await bench.clocks(30)
    await bench.stop()
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(bench.stream()), "filters")
    check_pad(pad, count)
    markers = [describe(r) for r in records if describe(r)["msg_type"] == TYPE_MARKER]
    assert len(markers) == len(changes), f"{len(markers)} markers for {len(changes)} filter writes"


@cocotb.test()
async def single_line_burst(dut):
    """The worst burst of one line drops nothing: every tap at once with a 16-target snoop, then the
    acknowledgments two a cycle with new requests, Retries and accepts on the same line."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 3)
    await bench.reset()
    rng = bench.rng
    line = rng.getrandbits(42)
    await bench.write(FILTER_MASK_LO, 0xFFFFFFC0)
    await bench.write(FILTER_MASK_HI, 0xFFFF)
    await bench.write(FILTER_ADDR_LO, (line & ((1 << 26) - 1)) << 6)
    await bench.write(FILTER_ADDR_HI, line >> 26)
    await bench.start()
    for _ in range(3):
        for tap in range(TAPS):
            bench.taps[tap] = bench.random_tap(tap, [line])
        bench.taps[TAP_SNP].update(msg_type=0x10, targets=0xFFFF, dst=0, src=HOME)
        await bench.clocks(1)
        for _ in range(8):
            for tap in (TAP_REQ, TAP_RSP_IN0, TAP_RSP_IN1, TAP_RSP_OUT):
                bench.taps[tap] = bench.random_tap(tap, [line])
            await bench.clocks(1)
        await bench.clocks(40)
    await bench.stop()
    assert await bench.read(DROPS) == 0, "records dropped on a single-line burst"
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(bench.stream()), "burst")
    check_pad(pad, count)


@cocotb.test()
async def overflow_and_markers(dut):
    """Full load on every tap drops records: the kept ones are in order, and each marker counts the
    records lost since the one before."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 4)
    await bench.reset()
    rng = bench.rng
    lines = [rng.getrandbits(42) for _ in range(4)]
    await bench.start()
    for round_index in range(4):
        for _ in range(30):
            bench.fire_random(0.9, lines)
            await bench.clocks(1)
        bench.fire_random(0.9, lines)
        await bench.write(FILTER_PARTITION, 0xFF if round_index % 2 else 0xF7)
    await bench.clocks(60)
    await bench.stop()
    drops = await bench.read(DROPS)
    status = await bench.read(STATUS)
    assert status & 8, "OVERFLOW not set"
    records, pad, count = await bench.read_buffer()
    check_pad(pad, count)
    assert any(event & 4 for _, event in bench.irq_events), "no overflow interrupt event"

    # walk the model stream, the kept records must appear in order
    expected = expected_values(bench.stream())
    missing_since_marker = 0
    position = 0
    for value in records:
        fields = describe(value)
        if fields["msg_type"] == TYPE_MARKER and fields["src"] == HOME and fields["dst"] == HOME:
            while position < len(expected) and describe(expected[position])["msg_type"] != TYPE_MARKER:
                missing_since_marker += 1
                position += 1
            assert position < len(expected), "marker with no filter write"
            want = dict(describe(expected[position]), line_addr=missing_since_marker,
                        error=int(missing_since_marker != 0))
            assert fields == want, f"marker {fields}, expected {want}"
            missing_since_marker = 0
            position += 1
            continue
        while position < len(expected) and expected[position] != value:
            assert describe(expected[position])["msg_type"] != TYPE_MARKER, "a marker was dropped"
            missing_since_marker += 1
            position += 1
        assert position < len(expected), f"record {fields} is not in the model stream"
        position += 1
    total_missing = len(expected) - len(records)
    assert drops == total_missing, f"TRACE_DROPS {drops}, {total_missing} records missing"


@cocotb.test()
async def multicast_snoop(dut):
    """A snoop to several clusters is one record with its target vector, and the agent filter passes
    it on any one target."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 10)
    await bench.reset()
    rng = bench.rng
    line = rng.getrandbits(42)
    await bench.write(FILTER_AGENT, 1 << 9)
    await bench.start()
    for targets in (0x0200, 0x8201, 0x0001, 0xFFFF, 0x0400):
        bench.taps[TAP_SNP] = dict(bench.random_tap(TAP_SNP, [line]), msg_type=0x10, targets=targets,
                                   dst=(targets & -targets).bit_length() - 1)
        await bench.clocks(3)
    await bench.clocks(4)
    await bench.stop()
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(bench.stream()), "snoops")
    assert [describe(r)["targets"] for r in records] == [0x0200, 0x8201, 0xFFFF], \
        [hex(describe(r)["targets"]) for r in records]
    check_pad(pad, count)


@cocotb.test()
async def records_completed_by_home_id(dut):
    """Records that name a home txn_id take line, partition and states from its transaction: the
    acceptance gives line and partition, the lookup result the states, an eviction a slot's."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 11)
    await bench.reset()
    rng = bench.rng
    line, victim, other = rng.getrandbits(42), rng.getrandbits(42), rng.getrandbits(42)
    hid, slot = 5, 2
    slot_hid = 0x80 | slot
    await bench.start()

    bench.taps[TAP_ACCEPT] = dict(bench.random_tap(TAP_ACCEPT, [line]), hid=hid, txn_id=hid, partition=3,
                                  state_before=0, state_after=0, msg_type=0x30)
    await bench.clocks(2)

    # states 0 before the lookup result
    bench.queries[QUERY_RSP_OUT] = hid
    await bench.clocks(1)
    bench.taps[TAP_RSP_OUT] = dict(bench.random_tap(TAP_RSP_OUT, [other]), hid=hid, msg_type=0x22,
                                   state_before=2, state_after=2)
    await bench.clocks(2)

    bench.result = {"hid": hid, "outcome": 0, "state_before": 1, "state_after": 2}
    bench.evict = {"slot": slot, "line_addr": victim, "state": 2, "partition": 6}
    await bench.clocks(2)

    bench.queries[QUERY_RSP_IN0] = hid
    bench.queries[QUERY_DAT_OUT] = hid
    bench.queries[QUERY_DAT_IN] = slot_hid
    bench.queries[QUERY_RSP_IN1] = 0xFF
    await bench.clocks(1)
    bench.taps[TAP_RSP_IN0] = dict(bench.random_tap(TAP_RSP_IN0, [other]), txn_id=hid, src=4, msg_type=0x18)
    bench.taps[TAP_RSP_IN1] = dict(bench.random_tap(TAP_RSP_IN1, [other]), txn_id=0xFF, src=7, msg_type=0x14,
                                   state_before=0, state_after=0)
    bench.taps[TAP_DAT_OUT] = dict(bench.random_tap(TAP_DAT_OUT, [other]), hid=hid, dst=4, msg_type=0x29)
    bench.taps[TAP_DAT_IN] = dict(bench.random_tap(TAP_DAT_IN, [other]), txn_id=slot_hid, src=9, msg_type=0x13)
    bench.taps[TAP_SNP] = dict(bench.random_tap(TAP_SNP, [line]), txn_id=hid, partition=0)
    bench.taps[TAP_MEM_AR] = dict(bench.random_tap(TAP_MEM_AR, [line]), txn_id=hid, msg_type=0x2C)
    bench.taps[TAP_BI_ACCEPT] = dict(bench.random_tap(TAP_BI_ACCEPT, [victim]), hid=slot_hid, msg_type=0x31)
    await bench.clocks(6)
    await bench.stop()
    records, _, _ = await bench.read_buffer()
    got = {describe(r)["msg_type"]: describe(r) for r in records}

    def expect(code, line_addr, partition, before, after):
        record = got[code]
        seen = (record["line_addr"], record["partition"], record["state_before"], record["state_after"])
        assert seen == (line_addr, partition, before, after), f"type {code:#x}: {seen}"

    expect(0x30, line, 3, 0, 0)
    expect(0x22, line, 3, 0, 0)
    expect(0x18, line, 3, 1, 2)
    expect(0x29, line, 3, 1, 2)
    expect(0x13, victim, 6, 2, 0)
    expect(0x2C, got[0x2C]["line_addr"], 3, 1, 2)
    expect(0x31, victim, 6, 2, 0)
    snoop = next(describe(r) for r in records if 0x10 <= describe(r)["msg_type"] <= 0x12)
    assert (snoop["line_addr"], snoop["partition"], snoop["state_before"], snoop["state_after"]) == \
        (line, 3, 1, 2), f"snoop {snoop}"
    unknown = [describe(r) for r in records if describe(r)["msg_type"] == 0x14]
    assert len(unknown) == 1 and unknown[0]["line_addr"] == 0 and unknown[0]["partition"] == bench.partitions[7], \
        f"CompAck naming 0xFF: {unknown}"


@cocotb.test()
async def req_error_follows(dut):
    """A REQ record takes the error flag decided three cycles after its handshake, and a trigger on
    errors only fires on it."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 12)
    await bench.reset()
    rng = bench.rng
    lines = [rng.getrandbits(42) for _ in range(4)]
    await bench.write(TRIGGER_CTRL, 0b101)
    await bench.write(POST, 8)
    await bench.write(PRE, 0)
    await bench.start()
    flags = []
    for index in range(20):
        error = int(index == 5)
        bench.taps[TAP_REQ] = dict(bench.random_tap(TAP_REQ, lines), msg_type=index % 6, error=1 - error,
                                   late_error=error)
        bench.taps[TAP_ACCEPT] = dict(bench.random_tap(TAP_ACCEPT, lines), msg_type=0x30, error=0)
        flags.append(error)
        await bench.clocks(1 + index % 2)
    await bench.clocks(20)
    status = await bench.read(STATUS)
    assert status & 0b110 == 0b110, f"no trigger on the erroneous REQ record, status {status:#x}"
    stream = bench.stream()
    position = await bench.read(POSITION)
    trigger_at = (position >> 16) & 0xFFF
    assert stream[trigger_at]["msg_type"] < 0x10 and stream[trigger_at]["error"] == 1, stream[trigger_at]
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(stream[:trigger_at + 8]), "REQ errors")
    check_pad(pad, count)


@cocotb.test()
async def snapshot_every_entry(dut):
    """The snapshot holds every entry the tracker search streams, as many as the table has."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 13)
    await bench.reset()
    rng = bench.rng
    line = rng.getrandbits(42)
    hids = sorted(rng.sample(range(128), 21)) + [0x80, 0x85]
    entries = [{"hid": hid, "requester": rng.randrange(17), "opcode": rng.randrange(10), "txn_id": rng.randrange(256),
                "active": int(index == 0), "looked_up": rng.randrange(2), "granted": rng.randrange(2),
                "compack_pending": rng.randrange(2)} for index, hid in enumerate(hids)]
    bench.sf_response = {"hit": 0}
    bench.snap_response = entries
    await bench.write(TRIGGER_ADDR_LO, (line & ((1 << 26) - 1)) << 6)
    await bench.write(TRIGGER_ADDR_HI, line >> 26)
    await bench.start()
    await bench.write(CTRL, 3)
    await bench.clocks(30)
    snap = await bench.read(SNAP_STATUS)
    assert snap & 1 and (snap >> 8) & 0xFF == len(entries) and (snap >> 16) & 0xFF == len(entries), \
        f"SNAP_STATUS {snap:#x} for {len(entries)} entries"
    for index, entry in enumerate(entries):
        word = await bench.read(SNAP_ENTRY + 4 * index)
        want = (entry["hid"] | entry["requester"] << 8 | entry["opcode"] << 16 | entry["txn_id"] << 20
                | entry["active"] << 28 | entry["looked_up"] << 29 | entry["granted"] << 30
                | entry["compack_pending"] << 31)
        assert word == want, f"SNAP_ENTRY[{index}] {word:#x}, expected {want:#x}"
    for index in (len(entries), 135):
        assert await bench.read(SNAP_ENTRY + 4 * index) == 0, f"SNAP_ENTRY[{index}] past the count"
    match = 0
    for hid in hids:
        match |= 1 << (hid if hid < 0x80 else 128 + (hid & 7))
    for word in range(5):
        got = await bench.read(SNAP_MATCH + 4 * word)
        assert got == (match >> (32 * word)) & 0xFFFFFFFF, f"SNAP_MATCH[{word}] {got:#x}"


async def run_trigger(bench, pre, post, register=False, trigger_line=None, lines=None, cycles=900):
    await bench.write(PRE, pre)
    await bench.write(POST, post)
    if trigger_line is not None:
        await bench.write(TRIGGER_ADDR_LO, (trigger_line & ((1 << 26) - 1)) << 6)
        await bench.write(TRIGGER_ADDR_HI, trigger_line >> 26)
        await bench.write(TRIGGER_MASK_LO, 0xFFFFFFC0)
        await bench.write(TRIGGER_MASK_HI, 0xFFFF)
        await bench.write(TRIGGER_CTRL, 1)
        bench.trigger.match = True
        bench.trigger.addr = trigger_line
        bench.trigger.mask = (1 << 42) - 1
    await bench.start()
    trigger_cycle = None
    for cycle in range(cycles):
        bench.fire_random(0.05, lines)
        if trigger_line is not None:
            for fields in bench.taps.values():
                if fields["line_addr"] == trigger_line:
                    fields["line_addr"] = lines[0]
            if cycle == cycles // 2:
                bench.taps[TAP_ACCEPT] = bench.random_tap(TAP_ACCEPT, [trigger_line])
                bench.taps[TAP_ACCEPT]["src"] = 1
                trigger_cycle = bench.cycle + 1
        await bench.clocks(1)
        if register and cycle == cycles // 2:
            trigger_cycle = await bench.write(CTRL, 3)
    await bench.clocks(20)
    return trigger_cycle


@cocotb.test()
async def match_trigger_freezes(dut):
    """A matching record after TRACE_PRE records triggers, TRACE_POST more are written, then freeze."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 5)
    await bench.reset()
    rng = bench.rng
    lines = [rng.getrandbits(42) for _ in range(6)]
    trigger_line = rng.getrandbits(42)
    bench.sf_response = {"hit": 1, "way": 11, "tag": 0x1234, "state": 1, "presence": 0x00F1}
    bench.snap_response = [{"hid": 3, "requester": 2, "opcode": 1, "txn_id": 9, "active": 1, "looked_up": 1},
                           {"hid": 0x82, "requester": 17, "opcode": 10, "txn_id": 0xFF}]
    post = 37
    await run_trigger(bench, pre=16, post=post, trigger_line=trigger_line, lines=lines)
    status = await bench.read(STATUS)
    assert status & 0b110 == 0b110 and not status & 1, f"status {status:#x} after the trigger"
    stream = expected_values(bench.stream())
    trigger_at = next(i for i, r in enumerate(bench.stream()) if r["line_addr"] == trigger_line)
    position = await bench.read(POSITION)
    assert (position >> 16) & 0xFFF == trigger_at, "TRIGGER_INDEX"
    records, pad, count = await bench.read_buffer()
    end = trigger_at + post
    check_records(records, stream[end - count:end], "frozen")
    check_pad(pad, count)
    assert count == min(end, RECORDS) - (1 if end >= RECORDS and end % 2 else 0)
    assert [line for _, line in bench.debug_requests] == [trigger_line], "debug read of the trigger line"
    assert [line for _, line in bench.snap_requests] == [trigger_line], "tracker search of the trigger line"
    snap = await bench.read(SNAP_STATUS)
    assert snap & 1 and snap & 2 and (snap >> 8) & 0xFF == 2 and (snap >> 16) & 0xFF == 2, f"SNAP_STATUS {snap:#x}"
    assert await bench.read(SNAP_DIR) == (0x00F1 << 16) | (1 << 4) | 11
    low = await bench.read(SNAP_ADDR_LO)
    high = await bench.read(SNAP_ADDR_HI)
    assert ((high << 32) | low) >> 6 == trigger_line
    assert await bench.read(SNAP_MATCH) == 1 << 3
    assert await bench.read(SNAP_MATCH + 16) == 1 << 2
    entry = await bench.read(SNAP_ENTRY)
    assert entry == 3 | (2 << 8) | (1 << 16) | (9 << 20) | (1 << 28) | (1 << 29), f"SNAP_ENTRY[0] {entry:#x}"
    triggers = [cycle for cycle, event in bench.irq_events if event & 1]
    freezes = [cycle for cycle, event in bench.irq_events if event & 2]
    assert len(triggers) == 1 and len(freezes) == 1 and triggers[0] < freezes[0], bench.irq_events
    # a read while frozen still works after ENABLE goes to 0, and a restart clears the status
    await bench.write(CTRL, 0)
    assert (await bench.read(STATUS)) & 0b100
    await bench.start()
    assert (await bench.read(STATUS)) & 0x1F == 1


@cocotb.test()
async def trigger_after_count_limit(dut):
    """With TRACE_PRE at its largest value, a match still triggers after more records than the
    13-bit count holds have been written since the start."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 10)
    await bench.reset()
    rng = bench.rng
    lines = [rng.getrandbits(42) for _ in range(4)]
    trigger_line = rng.getrandbits(42)
    while trigger_line in lines:
        trigger_line = rng.getrandbits(42)
    await bench.write(PRE, 0x1FFF)
    await bench.write(POST, 20)
    await bench.write(TRIGGER_ADDR_LO, (trigger_line & ((1 << 26) - 1)) << 6)
    await bench.write(TRIGGER_ADDR_HI, trigger_line >> 26)
    await bench.write(TRIGGER_MASK_LO, 0xFFFFFFC0)
    await bench.write(TRIGGER_MASK_HI, 0xFFFF)
    await bench.write(TRIGGER_CTRL, 1)
    await bench.start()

    # two records a cycle, so the count passes 8,191 after about 4,100 cycles
    for cycle in range(4300):
        bench.taps[TAP_REQ] = bench.random_tap(TAP_REQ, lines)
        bench.taps[TAP_MEM_AR] = bench.random_tap(TAP_MEM_AR, lines)
        if cycle == 4200:
            bench.taps[TAP_MEM_AR]["line_addr"] = trigger_line
        await bench.clocks(1)
    await bench.clocks(20)

    assert await bench.read(DROPS) == 0, "records dropped at two a cycle"
    status = await bench.read(STATUS)
    assert status & 0b110 == 0b110, f"status {status:#x}: the match after the count limit did not trigger"
    trigger_at = next(i for i, r in enumerate(bench.stream()) if r["line_addr"] == trigger_line)
    assert trigger_at > 0x1FFF
    position = await bench.read(POSITION)
    assert (position >> 16) & 0xFFF == trigger_at % RECORDS, "TRIGGER_INDEX"


@cocotb.test()
async def register_trigger_and_zero_post(dut):
    """A TRIGGER write triggers at once, and a TRACE_POST of 0 freezes at the trigger."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 6)
    await bench.reset()
    lines = [bench.rng.getrandbits(42) for _ in range(6)]
    trigger_cycle = await run_trigger(bench, pre=0, post=20, register=True, lines=lines, cycles=400)
    stream = bench.stream()

    # the trigger index is that of the next record written, which was captured a few cycles earlier
    position = await bench.read(POSITION)
    trigger_at = (position >> 16) & 0xFFF
    earliest = next(i for i, r in enumerate(stream) if r["timestamp"] >= trigger_cycle - 6)
    latest = next(i for i, r in enumerate(stream) if r["timestamp"] >= trigger_cycle)
    assert earliest <= trigger_at <= latest, f"TRIGGER_INDEX {trigger_at}, expected {earliest} to {latest}"
    records, pad, count = await bench.read_buffer()
    check_records(records, expected_values(stream)[trigger_at + 20 - count:trigger_at + 20], "register trigger")
    check_pad(pad, count)

    await bench.write(CTRL, 0)
    await run_trigger(bench, pre=0, post=0, register=True, lines=lines, cycles=100)
    status = await bench.read(STATUS)
    assert status & 0b110 == 0b110, "POST 0 did not freeze at the trigger"


@cocotb.test()
async def partial_writes(dut):
    """A byte lane whose strobe is low keeps its bits, and CTRL without lane 0 neither starts nor triggers."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 5)
    await bench.reset()
    await bench.access(FILTER_TYPE_LO, True, 0x12345678, strobe=0b0101)
    assert await bench.read(FILTER_TYPE_LO) == 0xFF34FF78
    await bench.access(FILTER_ADDR_LO, True, 0xABCDEF40, strobe=0b1000)
    assert await bench.read(FILTER_ADDR_LO) == 0xAB000000
    await bench.access(PRE, True, 0x00000305, strobe=0b0010)
    assert await bench.read(PRE) == 0x300 | (2048 & 0xFF)
    await bench.access(CTRL, True, 0x3, strobe=0b1110)
    assert await bench.read(CTRL) == 0
    assert await bench.read(STATUS) == 0, "a write without lane 0 started or triggered the trace"


@cocotb.test()
async def window_reads_zero_while_running(dut):
    """READ_DATA reads as 0 while capture runs."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 7)
    await bench.reset()
    await bench.start()
    for _ in range(10):
        bench.fire_random(0.5, [1, 2, 3])
        await bench.clocks(1)
    for word in range(5):
        assert await bench.read(READ_DATA + 4 * word) == 0


@cocotb.test()
async def reset_during_capture(dut):
    """A reset in mid-capture clears the status, and a capture right after it works."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 8)
    await bench.reset()
    lines = [bench.rng.getrandbits(42) for _ in range(4)]
    await bench.write(FILTER_PARTITION, 0x3C)
    await bench.start()
    for _ in range(200):
        bench.fire_random(0.9, lines)
        await bench.clocks(1)
    after = Bench(dut, cocotb.RANDOM_SEED + 9)
    await after.reset(start_clock=False)
    for offset, value in ((STATUS, 0), (POSITION, 0), (DROPS, 0), (CTRL, 0), (FILTER_PARTITION, 0xFF)):
        got = await after.read(offset)
        assert got == value, f"{offset:#x} reads {got:#x} after a reset in mid-capture"
    await after.start()
    for _ in range(200):
        after.fire_random(0.05, lines)
        await after.clocks(1)
    await after.stop()
    records, pad, count = await after.read_buffer()
    check_records(records, expected_values(after.stream()), "after reset")
    check_pad(pad, count)


def test_trace():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/macros/sim.f", "rtl/trace/rtl.f",
                                        "rtl/trace/checkers.f"])
