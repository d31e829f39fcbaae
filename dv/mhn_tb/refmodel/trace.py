import collections
from dataclasses import dataclass

from .protocol import payload_hash

TRACE_CTRL = 0x1000
TRACE_STATUS = 0x1004
TRACE_POSITION = 0x1008
TRACE_DROPS = 0x100C
TRACE_TIME = 0x1010
TRACE_PRE = 0x1014
TRACE_POST = 0x1018
FILTER_ADDR_LO = 0x1020
FILTER_ADDR_HI = 0x1024
FILTER_MASK_LO = 0x1028
FILTER_MASK_HI = 0x102C
FILTER_AGENT = 0x1030
FILTER_TYPE_LO = 0x1034
FILTER_TYPE_HI = 0x1038
FILTER_PARTITION = 0x103C
TRIGGER_CTRL = 0x1040
TRIGGER_ADDR_LO = 0x1044
TRIGGER_ADDR_HI = 0x1048
TRIGGER_MASK_LO = 0x104C
TRIGGER_MASK_HI = 0x1050
READ_INDEX = 0x1060
READ_DATA = 0x1070
SNAP_STATUS = 0x1100
SNAP_ADDR_LO = 0x1104
SNAP_ADDR_HI = 0x1108
SNAP_DIR = 0x110C
SNAP_MATCH = 0x1110
SNAP_ENTRY = 0x1140

STATUS_RUNNING = 1 << 0
STATUS_TRIGGERED = 1 << 1
STATUS_FROZEN = 1 << 2
STATUS_OVERFLOW = 1 << 3
STATUS_SNAP_VALID = 1 << 4

IN, OUT, ACCEPT, MEMORY = 0, 1, 2, 3
AGENT_IO, AGENT_HOME, AGENT_MEMORY = 16, 17, 18

T_REQ = range(0x00, 0x10)
T_SNP = {0x10: "Invalidate", 0x11: "FwdShared", 0x12: "FwdExclusive"}
T_DAT_IN = 0x13
T_RSP_IN = 0x14
T_IO_READ = 0x1C
T_IO_WRITE = 0x1D
T_IO_DATA = 0x1E
T_IO_BRESP = 0x1F
T_RSP_OUT = 0x20
T_DAT_OUT = 0x28
T_MEM_AR, T_MEM_R, T_MEM_AW, T_MEM_B = 0x2C, 0x2D, 0x2E, 0x2F
T_ACCEPT, T_BI_ACCEPT, T_MARKER = 0x30, 0x31, 0x32
T_IO_REFUSAL, T_IO_CREDIT = 0x33, 0x34
T_PAD = 0x3F

RSP_OUT_NAMES = ["Retry", "CreditGrant", "GrantM", "Nack", "WbPull", "Comp"]
DAT_OUT_NAMES = ["DataS", "DataE", "AtomicData"]
RSP_IN_NAMES = ["InvAck", "FwdAck clean", "FwdAck dirty", "FwdAck miss", "CompAck"]
STATE_NAMES = ["I", "S", "E", "?"]


@dataclass
class Record:
    index: int
    line: int
    type: int
    point: int
    src: int
    dst: int
    txn_id: int
    partition: int
    error: int
    time: int
    before: int = None
    after: int = None
    hash: int = None

    def name(self):
        t = self.type
        if t < 0x10:
            return f"REQ {t}"
        if t in T_SNP:
            return T_SNP[t]
        if t == T_DAT_IN:
            return "DAT in"
        if 0x14 <= t <= 0x1B:
            return RSP_IN_NAMES[t - 0x14] if t - 0x14 < len(RSP_IN_NAMES) else f"RSP in {t:#x}"
        if 0x20 <= t <= 0x25:
            return RSP_OUT_NAMES[t - 0x20]
        if 0x28 <= t <= 0x2A:
            return DAT_OUT_NAMES[t - 0x28]
        return {T_MEM_AR: "AR", T_MEM_R: "R", T_MEM_AW: "AW", T_MEM_B: "B", T_ACCEPT: "accept",
                T_BI_ACCEPT: "back-invalidation accept", T_MARKER: "marker", T_PAD: "pad",
                T_IO_READ: "I/O ReadOnce", T_IO_WRITE: "I/O WriteUnique", T_IO_DATA: "I/O read data",
                T_IO_BRESP: "I/O B", T_IO_REFUSAL: "I/O refusal", T_IO_CREDIT: "I/O credit"}.get(t, f"{t:#x}")

    def __str__(self):
        return (f"#{self.index} t={self.time} {self.name()} pt{self.point} {self.src}->{self.dst} "
                f"txn {self.txn_id:#04x} line {self.line:#x}")


def decode(index, value, with_state=True, with_hash=True):
    record = Record(index, value & ((1 << 42) - 1), value >> 42 & 0x3F, value >> 48 & 3, value >> 50 & 0x1F,
                    value >> 55 & 0x1F, value >> 60 & 0xFF, value >> 68 & 7, value >> 71 & 1,
                    value >> 72 & 0xFFFFFFFF)
    position = 104
    if with_state:
        record.before = value >> 104 & 3
        record.after = value >> 106 & 3
        position = 108
    if with_hash:
        record.hash = value >> position & 0xFFFFFFFF
    return record


def record_words(with_state, with_hash):
    bits = 104 + (4 if with_state else 0) + (32 if with_hash else 0)
    return (bits + 31) // 32


class TraceReader:
    """Trace control and readout through the APB window. `accesses` counts
    APB accesses, for the watchdog's progress."""

    def __init__(self, apb):
        self.apb = apb
        self.accesses = 0

    async def _read(self, offset):
        self.accesses += 1
        return await self.apb.read(offset)

    async def _write(self, offset, value):
        self.accesses += 1
        await self.apb.write(offset, value)

    async def build_options(self):
        build = await self._read(0x0004)
        return bool(build >> 16 & 1), bool(build >> 17 & 1)

    async def set_filter(self, line=None, agents=0x7FFFF, types=(0xFFFFFFFF, 0xFFFFFFFF), partitions=0xFF,
                         ignore_low_lines=0):
        addr = (line or 0) << 6
        mask = ((1 << 48) - 1) & ~63 & ~(ignore_low_lines << 6) if line is not None else 0
        await self._write(FILTER_ADDR_LO, addr & 0xFFFFFFC0)
        await self._write(FILTER_ADDR_HI, addr >> 32 & 0xFFFF)
        await self._write(FILTER_MASK_LO, mask & 0xFFFFFFC0)
        await self._write(FILTER_MASK_HI, mask >> 32 & 0xFFFF)
        await self._write(FILTER_AGENT, agents)
        await self._write(FILTER_TYPE_LO, types[0])
        await self._write(FILTER_TYPE_HI, types[1])
        await self._write(FILTER_PARTITION, partitions)

    async def start(self, pre=2048, post=2048):
        await self._write(TRACE_CTRL, 0)
        await self._write(TRACE_PRE, pre)
        await self._write(TRACE_POST, post)
        await self._write(TRACE_CTRL, 1)

    async def stop(self, limit=200):
        await self._write(TRACE_CTRL, 0)
        for _ in range(limit):
            status = await self._read(TRACE_STATUS)
            if not status & STATUS_RUNNING:
                return status
        raise AssertionError("trace still running after ENABLE was written 0")

    async def trigger(self):
        await self._write(TRACE_CTRL, 1 | 2)

    async def status(self):
        status = await self._read(TRACE_STATUS)
        position = await self._read(TRACE_POSITION)
        drops = await self._read(TRACE_DROPS)
        return {
            "running": bool(status & STATUS_RUNNING),
            "triggered": bool(status & STATUS_TRIGGERED),
            "frozen": bool(status & STATUS_FROZEN),
            "overflow": bool(status & STATUS_OVERFLOW),
            "snap_valid": bool(status & STATUS_SNAP_VALID),
            "count": status >> 16 & 0x1FFF,
            "write_index": position & 0xFFF,
            "trigger_index": position >> 16 & 0xFFF,
            "drops": drops,
        }

    async def read_all(self):
        """The valid records, oldest first, as the RECORD_COUNT records that end
        just before WRITE_INDEX."""
        with_state, with_hash = await self.build_options()
        words = record_words(with_state, with_hash)
        status = await self.status()
        if status["running"]:
            raise AssertionError("trace read while capture runs")
        count = status["count"]
        start = (status["write_index"] - count) % 4096
        records = []
        for offset in range(count):
            index = (start + offset) % 4096
            await self._write(READ_INDEX, index)
            value = 0
            for word in range(words):
                value |= await self._read(READ_DATA + 4 * word) << (32 * word)
            for word in range(words, 5):
                extra = await self._read(READ_DATA + 4 * word)
                if extra:
                    raise AssertionError(f"READ_DATA[{word}] reads {extra:#x} past the record width")
            records.append(decode(index, value, with_state, with_hash))
        return status, records


@dataclass
class Serial:
    """One entry of a line's serialization as the trace shows it."""

    line: int
    time: int
    requester: int
    opcode: int
    txn_id: int
    home_id: int
    kind: str


class TraceRebuild:
    """The three passes of the trace-first method over the records of a capture.

    Pass one sorts the accept records by time into each line's serialization
    order. Pass two chains every record to its transaction: home-side records
    by home txn_id within the interval the tracker held it, requester-side
    records by requester and txn_id. Pass three applies the protocol rules to
    each chain.
    """

    def __init__(self, records):
        self.records = [r for r in records if r.type not in (T_PAD, T_MARKER)]
        self.markers = [r for r in records if r.type == T_MARKER]
        self.problems = []
        self.order = collections.defaultdict(list)
        self.chains = {}

    def problem(self, text):
        self.problems.append(text)

    def rebuild(self):
        self._pass_order()
        self._pass_chains()
        self._pass_rules()
        return self

    def _pass_order(self):
        accepts = sorted((r for r in self.records if r.type in (T_ACCEPT, T_BI_ACCEPT)), key=lambda r: (r.time, r.index))
        requests = [r for r in self.records if r.type in T_REQ or r.type in (T_IO_READ, T_IO_WRITE)]
        used = set()
        for accept in accepts:
            if accept.type == T_BI_ACCEPT:
                entry = Serial(accept.line, accept.time, AGENT_HOME, 10, accept.txn_id, None, "back-invalidation")
                self.order[accept.line].append(entry)
                entry.record = accept
                continue
            request = None
            for candidate in reversed(requests):
                if candidate.index in used or candidate.time > accept.time:
                    continue
                if candidate.src == accept.src and candidate.line == accept.line:
                    request = candidate
                    break
            if request is None:
                self.problem(f"accept record {accept} has no request record before it")
                continue
            used.add(request.index)
            opcode = request.type if request.type < 0x10 else (8 if request.type == T_IO_READ else 9)
            entry = Serial(accept.line, accept.time, accept.src, opcode, request.txn_id, accept.txn_id,
                           "io" if accept.src == AGENT_IO else "cluster")
            entry.record = accept
            entry.request = request
            self.order[accept.line].append(entry)
        self._place_slots()

    def _place_slots(self):
        """A slot follows the transaction whose home txn_id its accept record
        carries, or heads the waiters when it carries 0xFF."""
        for line, entries in self.order.items():
            slots = [e for e in entries if e.kind == "back-invalidation"]
            for slot in slots:
                entries.remove(slot)
                if slot.txn_id == 0xFF:
                    position = len([e for e in entries if e.time < slot.time and self._done_before(e, slot)])
                else:
                    followed = [i for i, e in enumerate(entries) if e.home_id == slot.txn_id and e.time <= slot.time]
                    if not followed:
                        self.problem(f"slot accept {slot.record} follows home txn_id {slot.txn_id:#x}, "
                                     f"which holds no request of line {line:#x}")
                        position = len(entries)
                    else:
                        position = followed[-1] + 1
                entries.insert(position, slot)

    def _done_before(self, entry, slot):
        chain = self.chains.get(id(entry))
        if chain is None:
            return True
        return chain and max(r.time for r in chain) <= slot.time

    def _pass_chains(self):
        by_hid = collections.defaultdict(list)
        for line, entries in self.order.items():
            for entry in entries:
                if entry.kind != "back-invalidation":
                    by_hid[entry.home_id].append(entry)
                else:
                    entry.home_id = None
        for entries in by_hid.values():
            entries.sort(key=lambda e: e.time)
        for line, entries in self.order.items():
            for entry in entries:
                self.chains[id(entry)] = [entry.record] + ([entry.request] if hasattr(entry, "request") else [])
        for record in self.records:
            if record.type in (T_ACCEPT, T_BI_ACCEPT) or record.type in T_REQ:
                continue
            owner = None
            if record.type in T_SNP or record.type == T_DAT_IN or 0x14 <= record.type <= 0x1B or \
                    record.type in (T_MEM_AR, T_MEM_R, T_MEM_AW, T_MEM_B):
                owner = self._holder(by_hid, record.txn_id, record.time, record.line)
            elif 0x20 <= record.type <= 0x2A or record.type in (T_IO_DATA, T_IO_BRESP):
                owner = self._requester_owner(record)
            if owner is not None:
                self.chains[id(owner)].append(record)

    def _holder(self, by_hid, hid, time, line):
        candidates = [e for e in by_hid.get(hid, []) if e.time <= time and e.line == line]
        return candidates[-1] if candidates else None

    def _requester_owner(self, record):
        for entry in reversed(self.order.get(record.line, [])):
            request = getattr(entry, "request", None)
            if request is not None and request.src == record.dst and request.txn_id == record.txn_id \
                    and entry.time <= record.time:
                return entry
        return None

    def _pass_rules(self):
        for line, entries in self.order.items():
            previous_after = None
            for entry in entries:
                if entry.kind == "back-invalidation":
                    previous_after = 0
                    continue
                chain = sorted(self.chains.get(id(entry), []), key=lambda r: (r.time, r.index))
                acks = [r for r in chain if 0x14 <= r.type <= 0x17]
                snoops = [r for r in chain if r.type in T_SNP]
                grants = [r for r in chain if r.type in (0x22, 0x28, 0x29, 0x2A)]
                for grant in grants:
                    late = [a for a in acks if a.time >= grant.time]
                    if late:
                        self.problem(f"line {line:#x}: grant {grant} before acknowledgment {late[0]}")
                for ack in acks:
                    if not any(s.time <= ack.time and s.dst == ack.src for s in snoops):
                        self.problem(f"line {line:#x}: acknowledgment {ack} with no snoop to its source")
                states = [(r.before, r.after) for r in chain if r.before is not None and r.type not in T_REQ
                          and r.type not in (T_ACCEPT, T_BI_ACCEPT) and (r.before or r.after)]
                if states:
                    before, after = states[0]
                    entry.before, entry.after = before, after
                    if previous_after is not None and before != previous_after:
                        self.problem(f"line {line:#x}: {entry.kind} {entry.txn_id:#x} found "
                                     f"{STATE_NAMES[before]}, the one before left {STATE_NAMES[previous_after]}")
                    previous_after = after

    def serialization(self, line):
        return [(e.requester, e.opcode, e.txn_id) for e in self.order.get(line, [])]


def passes(line, filter_line, ignore_low_lines):
    if filter_line is None:
        return True
    return (line ^ filter_line) & ~ignore_low_lines == 0


def compare_with_ports(records, port_log, window, filter_line=None, ignore_low_lines=0):
    """Every port event inside the window whose line passes the filter has its
    record, at its cycle plus one fixed offset, and every in, out and memory
    record of the window is such an event. Returns (offset, problems)."""
    problems = []
    first, last = window
    expected = [e for e in port_log if first <= e[0] <= last]
    requests = [e for e in expected if e[1] < 0x10 and e[6] is not None and passes(e[6], filter_line, ignore_low_lines)]
    offset = None
    for event in requests:
        for record in records:
            if record.type == event[1] and record.src == event[3] and record.txn_id == event[5] \
                    and record.line == event[6]:
                offset = record.time - event[0]
                break
        if offset is not None:
            break
    if offset is None:
        return None, ["no REQ record matches a REQ handshake of the window"]
    pool = collections.defaultdict(list)
    for record in records:
        if record.point in (IN, OUT, MEMORY) and record.type not in (T_PAD,):
            pool[(record.time - offset, record.type, record.src, record.dst)].append(record)
    matched = set()
    for cycle, type_code, point, src, dst, txn_id, line, hash_value in expected:
        if line is not None and not passes(line, filter_line, ignore_low_lines):
            continue
        candidates = pool.get((cycle, type_code, src, dst), [])
        found = None
        for record in candidates:
            if id(record) in matched:
                continue
            if txn_id is not None and record.txn_id != txn_id:
                continue
            if line is not None and record.line != line:
                continue
            if hash_value is not None and record.hash is not None and record.hash != hash_value:
                continue
            found = record
            break
        if found is None:
            if line is None:
                continue
            near = [str(r) for r in records if r.type == type_code and abs(r.time - offset - cycle) <= 4]
            problems.append(f"no record of {type_code:#04x} {src}->{dst} txn {txn_id} line "
                            f"{line:#x} at cycle {cycle} (time {cycle + offset}); near it: {near[:3]}")
            continue
        matched.add(id(found))
    for key, candidates in pool.items():
        cycle = key[0]
        if not first + 2 <= cycle <= last - 2:
            continue
        for record in candidates:
            if id(record) not in matched and record.type not in (T_MEM_R, T_MEM_B):
                problems.append(f"record {record} matches no port event")
    if problems:
        present = collections.Counter(f"{r.type:#04x}" for r in records)
        problems.insert(0, "record time minus handshake cycle, by record type: " + timing_summary(records, expected)
                        + f"; records by type: {dict(sorted(present.items()))}")
    return offset, problems


def timing_summary(records, expected):
    """How far each type's records sit from their handshakes, most common first."""
    by_type = collections.defaultdict(collections.Counter)
    index = collections.defaultdict(list)
    for record in records:
        index[(record.type, record.src, record.dst, record.txn_id)].append(record)
    for cycle, type_code, point, src, dst, txn_id, line, hash_value in expected:
        if txn_id is None or line is None:
            continue
        for record in index.get((type_code, src, dst, txn_id), []):
            if record.line == line and abs(record.time - cycle) < 64:
                by_type[type_code][record.time - cycle] += 1
    parts = []
    for type_code, counter in sorted(by_type.items()):
        common = ", ".join(f"{delta} ({count})" for delta, count in counter.most_common(2))
        parts.append(f"{type_code:#04x}: {common}")
    return "; ".join(parts)


def port_events(cycle, model, messages, direction):
    """The in and out records that the cluster channels' handshakes of one
    cycle must leave: (cycle, type, point, source, destination, txn_id, line,
    hash), with None where the port does not tell."""
    events = []
    sightings = model.sightings
    if direction == "in":
        for msg in messages.get("req", ()):
            operand = msg.operand if msg.opcode == 5 else 0
            events.append((cycle, msg.opcode, IN, msg.src, AGENT_HOME, msg.txn_id, msg.addr >> 6,
                           payload_hash(operand)))
        for msg in messages.get("rsp_in", ()):
            events.append((cycle, 0x14 + msg.opcode, IN, msg.src, AGENT_HOME, msg.txn_id,
                           sightings.get(msg.txn_id, 0), 0))
        for msg in messages.get("dat_in", ()):
            line = 0 if msg.txn_id == 0xFF else sightings.get(msg.txn_id, 0)
            events.append((cycle, T_DAT_IN, IN, msg.src, AGENT_HOME, msg.txn_id, line, payload_hash(msg.data)))
        return events
    for msg in messages.get("snp", ()):
        msg = msg[0] if isinstance(msg, tuple) else msg
        for target in msg.target_list():
            events.append((cycle, 0x10 + msg.opcode, OUT, AGENT_HOME, target, msg.txn_id, msg.addr >> 6, 0))
    for msg in messages.get("rsp_out", ()):
        txn = model._by_key(msg.dst, msg.txn_id, lambda t: True)
        line = 0 if msg.opcode == 1 else (txn.line if txn is not None else None)
        events.append((cycle, T_RSP_OUT + msg.opcode, OUT, AGENT_HOME, msg.dst, msg.txn_id, line, 0))
    for msg in messages.get("dat_out", ()):
        txn = model._by_key(msg.dst, msg.txn_id, lambda t: True)
        events.append((cycle, T_DAT_OUT + msg.opcode, OUT, AGENT_HOME, msg.dst, msg.txn_id,
                       txn.line if txn is not None else None, payload_hash(msg.data)))
    return events
