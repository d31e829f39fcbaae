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


# memory responses carry no address, and the I/O taps sit behind the AXI slave
UNSEEN_AT_PORTS = (T_MEM_R, T_MEM_B, T_IO_READ, T_IO_WRITE, T_IO_DATA, T_IO_BRESP, T_IO_REFUSAL, T_IO_CREDIT)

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
    targets: int = None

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
                    value >> 72 & 0xFFFFFFFF, targets=value >> 104 & 0xFFFF)
    position = 120
    if with_state:
        record.before = value >> 120 & 3
        record.after = value >> 122 & 3
        position = 124
    if with_hash:
        record.hash = value >> position & 0xFFFFFFFF
    return record


def record_words(with_state, with_hash):
    bits = 120 + (4 if with_state else 0) + (32 if with_hash else 0)
    return (bits + 31) // 32


def snoop_targets(record):
    """The target vector of a snoop record, None on other records."""
    return record.targets if record.type in T_SNP else None


TAP_ORDER = [
    (T_MARKER,), tuple(T_REQ), tuple(range(0x14, 0x1C)), (T_DAT_IN,), (T_IO_READ, T_IO_WRITE), (T_ACCEPT,),
    (T_BI_ACCEPT,), tuple(T_SNP), tuple(range(0x20, 0x26)), tuple(range(0x28, 0x2B)), (T_IO_DATA,),
    (T_IO_BRESP,), (T_IO_REFUSAL,), (T_IO_CREDIT,), (T_MEM_AR,), (T_MEM_AW,), (T_MEM_R,), (T_MEM_B,),
]
TAP_RANKS = {code: rank for rank, codes in enumerate(TAP_ORDER) for code in codes}


def tap_rank(record):
    """Position of a record among the records of one timestamp."""
    return TAP_RANKS.get(record.type, len(TAP_ORDER))


@dataclass
class TraceFilter:
    """The four capture filters, with the register values."""

    addr: int = 0
    mask: int = 0
    agents: int = 0x7FFFF
    types: int = (1 << 64) - 1
    partitions: int = 0xFF

    @classmethod
    def line(cls, line, ignore_low_lines=0):
        return cls(addr=line, mask=((1 << 42) - 1) & ~ignore_low_lines)

    def passes(self, line, type_code, src, dst, partition, targets=None):
        if type_code in (T_MARKER, T_PAD):
            return True
        if line is not None and (line ^ self.addr) & self.mask:
            return False
        agents = 1 << src | (1 << dst if type_code not in T_SNP or targets is None else targets)
        if not agents & self.agents:
            return False
        if not self.types >> type_code & 1:
            return False
        if partition is not None and not self.partitions >> partition & 1:
            return False
        return True

    def registers(self):
        addr = self.addr << 6
        mask = self.mask << 6
        return {
            FILTER_ADDR_LO: addr & 0xFFFFFFC0,
            FILTER_ADDR_HI: addr >> 32 & 0xFFFF,
            FILTER_MASK_LO: mask & 0xFFFFFFC0,
            FILTER_MASK_HI: mask >> 32 & 0xFFFF,
            FILTER_AGENT: self.agents,
            FILTER_TYPE_LO: self.types & 0xFFFFFFFF,
            FILTER_TYPE_HI: self.types >> 32,
            FILTER_PARTITION: self.partitions,
        }

    @classmethod
    def from_registers(cls, values):
        return cls(addr=(values[FILTER_ADDR_HI] << 32 | values[FILTER_ADDR_LO]) >> 6,
                   mask=(values[FILTER_MASK_HI] << 32 | values[FILTER_MASK_LO]) >> 6,
                   agents=values[FILTER_AGENT], types=values[FILTER_TYPE_HI] << 32 | values[FILTER_TYPE_LO],
                   partitions=values[FILTER_PARTITION])

    def passes_record(self, record):
        return self.passes(record.line, record.type, record.src, record.dst, record.partition,
                           snoop_targets(record))


def find_offset(records, port_log):
    """Record time minus port cycle, from the first REQ handshake that has its
    record."""
    for event in port_log:
        if event.type >= 0x10:
            continue
        for record in records:
            if record.type == event.type and record.src == event.src and record.txn_id == event.txn_id \
                    and record.line == event.line and abs(record.time - event.cycle) < 1 << 20:
                return record.time - event.cycle
    return None


def records_of(event, trace_filter):
    """Whether a port event makes a record under a filter, as 0 or 1."""
    return int(trace_filter.passes(event.line, event.type, event.src, event.dst, event.partition, event.targets))


@dataclass
class PortEvent:
    """A handshake at the ports as the in, out and memory taps must record it.
    None stands for a field that the ports do not tell."""

    cycle: int
    type: int
    point: int
    src: int
    dst: int
    txn_id: int = None
    line: int = None
    hash: int = None
    partition: int = None
    targets: int = None


def compare_with_ports(records, port_log, window, trace_filter=None, offset=None):
    """Every port event inside the window that passes the filter has its
    record, at its cycle plus one fixed offset, no record stands for an event
    that the filter refuses, and every in, out and memory record of the window
    is such an event. The offset is found from a REQ record unless it is
    given. Returns (offset, problems)."""
    trace_filter = trace_filter or TraceFilter()
    problems = []
    first, last = window
    expected = [e for e in port_log if first <= e.cycle <= last]

    def verdict(event):
        if event.line is None:
            return None
        if event.partition is None and trace_filter.partitions != 0xFF:
            return None
        return trace_filter.passes(event.line, event.type, event.src, event.dst, event.partition, event.targets)

    for event in expected if offset is None else ():
        if event.type >= 0x10 or not verdict(event):
            continue
        for record in records:
            if record.type == event.type and record.src == event.src and record.txn_id == event.txn_id \
                    and record.line == event.line:
                offset = record.time - event.cycle
                break
        if offset is not None:
            break
    if offset is None:
        if any(verdict(e) for e in expected):
            return None, ["no REQ record matches a REQ handshake of the window"]
        offset = 0

    for record in records:
        if record.type not in (T_MARKER, T_PAD) and not trace_filter.passes_record(record):
            problems.append(f"record {record} does not pass the filter")
    pool = collections.defaultdict(list)
    for record in records:
        if record.point in (IN, OUT, MEMORY) and record.type != T_PAD:
            pool[(record.time - offset, record.type, record.src, record.dst)].append(record)
    matched = set()
    for event in expected:
        wanted = verdict(event)
        key = (event.cycle, event.type, event.src, event.dst)
        found = None
        for record in pool.get(key, []):
            if id(record) in matched:
                continue
            if event.txn_id is not None and record.txn_id != event.txn_id:
                continue
            if event.line is not None and record.line != event.line:
                continue
            if event.targets is not None and snoop_targets(record) != event.targets:
                continue
            if event.hash is not None and record.hash is not None and record.hash != event.hash:
                continue
            found = record
            break
        if found is not None:
            matched.add(id(found))
            if wanted is False:
                problems.append(f"record {found} stands for a handshake that the filter refuses")
            continue
        if wanted:
            near = [str(r) for r in records if r.type == event.type and abs(r.time - offset - event.cycle) <= 4]
            problems.append(f"no record of {event.type:#04x} {event.src}->{event.dst} txn {event.txn_id} line "
                            f"{event.line:#x} at cycle {event.cycle} (time {event.cycle + offset}); "
                            f"near it: {near[:3]}")
    for key, candidates in pool.items():
        if not first + 2 <= key[0] <= last - 2:
            continue
        for record in candidates:
            if id(record) not in matched and record.type not in UNSEEN_AT_PORTS:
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
        index[(record.type, record.src, record.txn_id)].append(record)
    for event in expected:
        if event.txn_id is None or event.line is None:
            continue
        for record in index.get((event.type, event.src, event.txn_id), []):
            if record.line == event.line and abs(record.time - event.cycle) < 64:
                by_type[event.type][record.time - event.cycle] += 1
    parts = []
    for type_code, counter in sorted(by_type.items()):
        common = ", ".join(f"{delta} ({count})" for delta, count in counter.most_common(2))
        parts.append(f"{type_code:#04x}: {common}")
    return "; ".join(parts)


def answered_by(model, msg):
    """The transaction that an RSP out or DAT out message answers. A cluster
    may reuse a txn_id once it has its grant or its forwarded data, while the
    home still waits for the CompAck of the older request, so a transaction
    that still waits for its answer is taken first."""
    txn = model._by_key(msg.dst, msg.txn_id, lambda t: not t.granted and model._awaits_response(t))
    return txn if txn is not None else model._by_key(msg.dst, msg.txn_id, lambda t: True)


def port_events(cycle, model, messages, memory_ids=None):
    """The in, out and memory records that the handshakes of one cycle must
    leave."""
    events = []
    sightings = model.sightings
    partition = model.admission.partition
    for msg in messages.get("req", ()):
        operand = msg.operand if msg.opcode == 5 else 0
        events.append(PortEvent(cycle, msg.opcode, IN, msg.src, AGENT_HOME, msg.txn_id, msg.addr >> 6,
                                payload_hash(operand), partition[msg.src]))
    # a response that names no transaction takes its cluster's partition
    for msg in messages.get("rsp_in", ()):
        known = msg.txn_id != 0xFF and msg.txn_id in sightings
        events.append(PortEvent(cycle, 0x14 + msg.opcode, IN, msg.src, AGENT_HOME, msg.txn_id,
                                sightings[msg.txn_id] if known else 0, 0, None if known else partition[msg.src]))
    for msg in messages.get("dat_in", ()):
        known = msg.txn_id != 0xFF and msg.txn_id in sightings
        events.append(PortEvent(cycle, T_DAT_IN, IN, msg.src, AGENT_HOME, msg.txn_id,
                                sightings[msg.txn_id] if known else 0, payload_hash(msg.data),
                                None if known else partition[msg.src]))
    for msg in messages.get("snp", ()):
        msg = msg[0] if isinstance(msg, tuple) else msg
        targets = 0
        for target in msg.target_list():
            targets |= 1 << target
        events.append(PortEvent(cycle, 0x10 + msg.opcode, OUT, AGENT_HOME, min(msg.target_list(), default=0),
                                msg.txn_id, msg.addr >> 6, 0, targets=targets))
    for msg in messages.get("rsp_out", ()):
        txn = answered_by(model, msg)
        line = 0 if msg.opcode == 1 else (txn.line if txn is not None else None)
        part = partition[msg.dst] if msg.opcode in (0, 1) else (txn.partition if txn is not None else None)
        events.append(PortEvent(cycle, T_RSP_OUT + msg.opcode, OUT, AGENT_HOME, msg.dst, msg.txn_id, line, 0, part))
    for msg in messages.get("dat_out", ()):
        txn = answered_by(model, msg)
        events.append(PortEvent(cycle, T_DAT_OUT + msg.opcode, OUT, AGENT_HOME, msg.dst, msg.txn_id,
                                txn.line if txn is not None else None, payload_hash(msg.data),
                                txn.partition if txn is not None else None))
    # memory responses take the line of the oldest access of their ID
    if memory_ids is None:
        memory_ids = collections.defaultdict(collections.deque)
    for beat in messages.get("m_ar", ()):
        memory_ids[("r", beat["id"])].append(beat["addr"] >> 6)
        events.append(PortEvent(cycle, T_MEM_AR, MEMORY, AGENT_HOME, AGENT_MEMORY, None, beat["addr"] >> 6, 0))
    for beat in messages.get("m_aw", ()):
        memory_ids[("b", beat["id"])].append(beat["addr"] >> 6)
        events.append(PortEvent(cycle, T_MEM_AW, MEMORY, AGENT_HOME, AGENT_MEMORY, None, beat["addr"] >> 6))
        memory_ids["aw"].append(events[-1])
    # the AW record hashes the W data, which may move before or after it
    for beat in messages.get("m_w", ()):
        mask = 0
        for byte in range(64):
            if beat["strb"] >> byte & 1:
                mask |= 0xFF << (8 * byte)
        memory_ids["w"].append(beat["data"] & mask)
    while memory_ids["aw"] and memory_ids["w"]:
        memory_ids["aw"].popleft().hash = payload_hash(memory_ids["w"].popleft())
    for beat in messages.get("m_r", ()):
        pending = memory_ids[("r", beat["id"])]
        events.append(PortEvent(cycle, T_MEM_R, MEMORY, AGENT_MEMORY, AGENT_HOME, None,
                                pending.popleft() if pending else None, payload_hash(beat["data"])))
    for beat in messages.get("m_b", ()):
        pending = memory_ids[("b", beat["id"])]
        events.append(PortEvent(cycle, T_MEM_B, MEMORY, AGENT_MEMORY, AGENT_HOME, None,
                                pending.popleft() if pending else None, 0))
    return events


def reference_records(port_log, model, first_cycle=None, writes=()):
    """The records that the reference model expects of the taps at the
    cluster and memory ports, with accept records three cycles after their
    REQ, unfiltered and in tap order, time equal to the port cycle. `writes`
    lists the transactions of the model's memory writes in order. Home
    txn_ids that never appeared at a port are numbered from 0x100, which no
    record can carry, so they chain but cannot be confused with real ones."""
    txns = []
    for line, serial in model.serial.items():
        txns += [t for t in serial if not t.is_slot and (first_cycle is None or t.cycle >= first_cycle)]
    fake = iter(range(0x100, 1 << 20))
    home_ids = {id(t): (t.hid if t.hid is not None else next(fake)) for t in txns}
    accepts = {}
    for txn in txns:
        time = txn.cycle + 3
        if txn.first_output is not None:
            time = min(time, txn.first_output)
        accepts[id(txn)] = time

    def holder(line, time):
        """The line's transaction that is active at time: accepted by then
        and not retired before."""
        for txn in model.serial.get(line, []):
            if txn.is_slot or id(txn) not in accepts or accepts[id(txn)] > time:
                continue
            if not txn.retired or txn.retire_cycle >= time:
                return txn
        return None

    def answered(event):
        found = None
        for txn in model.serial.get(event.line, []):
            if not txn.is_slot and id(txn) in accepts and accepts[id(txn)] <= event.cycle \
                    and txn.requester == event.dst and txn.txn_id == event.txn_id:
                found = txn
        return found

    memory = collections.defaultdict(collections.deque)
    writers = collections.defaultdict(collections.deque)
    for txn in writes:
        writers[txn.line].append(txn)

    def states(txn):
        if txn is None or txn.before is None or txn.decision is None:
            return 0, 0
        return int(txn.before.state), int(txn.decision.after.state)

    records = []
    for event in port_log:
        record = Record(0, event.line or 0, event.type, event.point, event.src, event.dst,
                        event.txn_id if event.txn_id is not None else 0, event.partition or 0, 0, event.cycle,
                        0, 0, event.hash or 0, event.targets if event.type in T_SNP else 0)
        if event.type >= 0x10:
            if event.type in (T_MEM_R, T_MEM_B):
                queue = memory[(event.type, record.line)]
                txn = queue.popleft() if queue else None
            elif event.type == T_MEM_AW:
                # a write can leave after its transaction retired
                queue = writers[record.line]
                txn = queue.popleft() if queue else None
                if txn is not None and id(txn) in accepts:
                    accepts[id(txn)] = min(accepts[id(txn)], event.cycle)
            elif T_RSP_OUT <= event.type <= 0x2A:
                txn = answered(event) or holder(record.line, record.time)
            else:
                txn = holder(record.line, record.time)
            if event.type in (T_MEM_AR, T_MEM_AW):
                memory[(event.type + 1, record.line)].append(txn)
            if txn is not None and record.type != T_RSP_OUT and record.type != T_RSP_OUT + 1:
                record.before, record.after = states(txn)
                record.partition = txn.partition
                if event.txn_id is None:
                    record.txn_id = home_ids[id(txn)]
        records.append(record)
    for txn in txns:
        line = txn.line
        if txn.is_io:
            records.append(Record(0, line, T_IO_READ if txn.kind == 8 else T_IO_WRITE, IN, AGENT_IO, AGENT_HOME,
                                  txn.txn_id, txn.partition, 0, accepts[id(txn)] - 3, 0, 0, 0, 0))
        records.append(Record(0, line, T_ACCEPT, ACCEPT, txn.requester, AGENT_HOME, home_ids[id(txn)],
                              txn.partition, 0, accepts[id(txn)], 0, 0, 0, 0))
    records.sort(key=lambda r: (r.time, tap_rank(r)))
    for index, record in enumerate(records):
        record.index = index
    return records
