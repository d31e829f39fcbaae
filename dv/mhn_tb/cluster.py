import collections
import logging
import random
from dataclasses import dataclass, field

from .messages import (DatInMsg, DatOp, PeerDatMsg, ReqMsg, ReqOp, RspInMsg, RspInOp,
                       RspOutOp, SnpOp)

FULL_LINE = (1 << 64) - 1
I, S, E, M = "I", "S", "E", "M"


class ClusterError(AssertionError):
    pass


@dataclass
class Op:
    """One program operation of a cluster; done is called with the result."""

    kind: str
    line: int
    offset: int = 0
    value: int = 0
    size: int = 1
    amo_op: int = 0
    operand: int = 0
    mode: str = ""
    done: object = None
    issue: int = 0
    result: object = None
    via: str = ""

    @property
    def byte_mask(self):
        width = 8 if self.size else 4
        return ((1 << width) - 1) << (self.offset & ~(width - 1))


@dataclass
class Request:
    opcode: int
    txn_id: int
    line: int
    op: Op = None
    credited: bool = False
    state: str = "sent"
    issue: int = 0
    sent_cycle: int = 0
    msg: ReqMsg = None
    forced: bool = False
    sequence: int = 0


@dataclass
class WriteBack:
    request: Request
    data: int
    invalidates: list = field(default_factory=list)
    refused: bool = False


@dataclass
class CachedLine:
    state: str = I
    data: int = 0
    poisoned: bool = False
    request: Request = None
    writeback: WriteBack = None
    dropped: set = field(default_factory=set)
    ops: collections.deque = field(default_factory=collections.deque)


class ClusterModel:
    """A MESI cluster that keeps the cluster's obligations of the interface.

    It answers every snoop at once from its current state, acknowledges every
    grant that gives it a copy, holds off after a Retry until each Retry has
    its CreditGrant and every request that crossed the Retry is answered, and
    spends every credit on exactly one REQ message.
    """

    def __init__(self, index, port, golden, clock, rng=None, checker=None, log=None):
        self.index = index
        self.port = port
        self.golden = golden
        self.clock = clock
        self.rng = rng or random.Random(index)
        self.checker = checker
        self.log = log or logging.getLogger(f"cluster{index}")
        self.errors = []
        self.workload = None
        self.reset()

    def reset(self):
        self.lines = {}
        self.requests = {}
        self.free_ids = collections.deque(range(256))
        self.retries = 0
        self.grants = 0
        self.credits = 0
        self.sequence = 0
        self.crossing = []
        self.refused = collections.deque()
        self.ops_waiting = collections.deque()
        self.completed = collections.Counter()
        self.sent = collections.Counter()
        self.outstanding_ops = 0
        self.stalled = set()

    def fail(self, text):
        message = f"cluster {self.index} @{self.clock()}: {text}"
        self.errors.append(message)
        self.log.error(message)
        raise ClusterError(message)

    def line(self, line):
        record = self.lines.get(line)
        if record is None:
            record = self.lines[line] = CachedLine()
        return record

    def state(self, line):
        record = self.lines.get(line)
        return record.state if record is not None else I

    def busy(self):
        return bool(self.requests) or bool(self.ops_waiting) or any(r.ops for r in self.lines.values())

    def held_off(self):
        self.crossing = [r for r in self.crossing if r.state == "sent" and not r.credited]
        return self.retries > self.grants or bool(self.crossing)

    # program operations

    def submit(self, op):
        op.issue = self.golden.now()
        self.outstanding_ops += 1
        self.line(op.line).ops.append(op)
        self._start_ops(op.line)

    def _complete(self, op, result=None):
        op.result = result
        self.outstanding_ops -= 1
        self.completed[op.kind] += 1
        if op.done is not None:
            op.done(op)

    def _start_ops(self, line):
        record = self.line(line)
        while record.ops:
            if record.request is not None or record.writeback is not None:
                return
            op = record.ops[0]
            if not self._try_op(record, op):
                self.stalled.add(line)
                return
            record.ops.popleft()

    def _try_op(self, record, op):
        """Perform op now or send its request. False leaves it waiting."""
        line = op.line
        if op.kind == "load":
            if record.state != I:
                self._read_check(record, op, op.byte_mask)
                self._complete(op, record.data)
                return True
            return self._request(record, ReqOp.READ_SHARED, op)
        if op.kind == "store":
            if record.state in (E, M):
                self._store(record, op)
                return True
            if record.state == S and op.mode != "readexclusive":
                return self._request(record, ReqOp.UPGRADE, op)
            if record.state == S:
                self._set_state(line, record, I)
            return self._request(record, ReqOp.READ_EXCLUSIVE, op)
        if op.kind == "atomic":
            return self._request(record, ReqOp.ATOMIC, op)
        if op.kind == "evict":
            if record.state == M:
                # the line stays in M while admission holds the cluster back, so that a snoop meanwhile
                # still finds its data
                if not self.can_request() or not self.free_ids:
                    return False
                data = record.data
                self._set_state(line, record, I)
                return self._request(record, ReqOp.WRITE_BACK, op, writeback_data=data)
            if record.state in (S, E) and op.mode != "silent":
                self._set_state(line, record, I)
                return self._request(record, ReqOp.CLEAN_EVICT, op)
            self._set_state(line, record, I)
            self._complete(op)
            return True
        if op.kind == "readshared":
            if record.state != I:
                self._complete(op)
                return True
            return self._request(record, ReqOp.READ_SHARED, op)
        if op.kind == "upgrade":
            if record.state != S:
                self._complete(op)
                return True
            return self._request(record, ReqOp.UPGRADE, op)
        if op.kind == "raw":
            # a request whatever the line's state, for lookups that change nothing
            return self._request(record, ReqOp(op.value), op)
        self.fail(f"unknown op {op.kind}")

    def _store(self, record, op):
        width = 8 if op.size else 4
        offset = op.offset & ~(width - 1)
        mask = ((1 << (8 * width)) - 1) << (8 * offset)
        record.data = (record.data & ~mask) | ((op.value << (8 * offset)) & mask)
        self._set_state(op.line, record, M)
        self.golden.write(op.line, record.data, op.byte_mask, f"store of cluster {self.index}")
        self._complete(op)

    def _read_check(self, record, op, byte_mask):
        if record.poisoned:
            return
        self.golden.check_read(op.line, record.data, byte_mask, op.issue, self.golden.now(),
                               f"cluster {self.index}")

    # requests

    def _request(self, record, opcode, op, writeback_data=None):
        credited = False
        if self.held_off():
            if self.credits <= 0:
                return False
        if self.credits > 0:
            credited = True
        if not self.free_ids:
            return False
        txn_id = self.free_ids.popleft()
        request = Request(opcode, txn_id, op.line, op, credited, issue=op.issue)
        record.request = request
        if opcode == ReqOp.WRITE_BACK:
            record.writeback = WriteBack(request, writeback_data)
            record.request = None
        self.requests[txn_id] = request
        if opcode == ReqOp.ATOMIC:
            addr = (op.line << 6) | (op.offset & ~((8 if op.size else 4) - 1))
            self.golden.register_atomic(self.index, txn_id, op.line, addr, op.amo_op, op.size, op.operand,
                                        op.issue)
        self._send(request)
        return True

    def _send(self, request, credited=None, forced=False):
        op = request.op
        if credited is None:
            credited = request.credited
        if credited:
            if self.credits <= 0:
                self.fail("credited REQ without a credit")
            self.credits -= 1
        request.credited = credited
        addr = request.line << 6
        amo_op = amo_size = operand = 0
        if request.opcode == ReqOp.ATOMIC:
            width = 8 if op.size else 4
            addr |= op.offset & ~(width - 1)
            amo_op, amo_size, operand = op.amo_op, op.size, op.operand
        msg = ReqMsg(int(request.opcode), self.index, request.txn_id, addr, int(credited), amo_op, amo_size, operand)
        request.msg = msg
        request.forced = forced
        request.sequence = self.sequence
        self.sequence += 1
        request.sent_cycle = self.clock()
        request.state = "sent"
        self.sent[ReqOp(request.opcode).name] += 1
        self.port.send_req(msg)

    def _free(self, request):
        request.state = "answered"
        self.requests.pop(request.txn_id, None)
        self.free_ids.append(request.txn_id)

    def _credit_return(self):
        self.credits -= 1
        self.sent["CREDIT_RETURN"] += 1
        self.port.send_req(ReqMsg(int(ReqOp.CREDIT_RETURN), self.index, 0, 0, 1))

    def _set_state(self, line, record, state):
        old = record.state
        record.state = state
        if state == I:
            record.poisoned = False
        if self.checker is not None and old != state:
            self.checker.state_changed(self.index, line, old, state)

    def tick(self):
        if self.stalled and self.can_request():
            for line in list(self.stalled):
                self.stalled.discard(line)
                self._start_ops(line)
        if self.workload is not None:
            self.workload.tick(self)

    def can_request(self):
        return not self.held_off() or self.credits > 0

    # snoops

    def receive_snp(self, msg):
        line = msg.addr >> 6
        record = self.line(line)
        hid = msg.txn_id
        if msg.opcode == SnpOp.INVALIDATE:
            if hid in record.dropped:
                record.dropped.discard(hid)
                return
            writeback = record.writeback
            if writeback is not None:
                if writeback.refused:
                    self._resend_forced(record, writeback)
                writeback.invalidates.append(hid)
                return
            if record.state == M:
                data = record.data
                self._set_state(line, record, I)
                self._forced_writeback(record, line, data, hid)
                return
            if record.state != I:
                self._set_state(line, record, I)
            self.port.send_rsp(RspInMsg(int(RspInOp.INV_ACK), self.index, hid))
            return

        writeback = record.writeback
        if writeback is not None:
            data, dirty = writeback.data, True
        elif record.state != I:
            data, dirty = record.data, record.state == M
        else:
            self.port.send_rsp(RspInMsg(int(RspInOp.FWD_ACK_MISS), self.index, hid))
            return
        if msg.opcode == SnpOp.FWD_SHARED:
            if msg.fwd_home:
                self.port.send_dat(DatInMsg(self.index, hid, data))
            else:
                self.port.send_peer(PeerDatMsg(int(DatOp.DATA_S), self.index, msg.fwd_cluster, msg.fwd_txn_id, hid,
                                               data, int(dirty)))
                if dirty:
                    self.port.send_dat(DatInMsg(self.index, hid, data))
            if writeback is None:
                self._set_state(line, record, S)
        else:
            self.port.send_peer(PeerDatMsg(int(DatOp.DATA_E), self.index, msg.fwd_cluster, msg.fwd_txn_id, hid,
                                           data, int(dirty)))
            if writeback is None:
                self._set_state(line, record, I)
        opcode = RspInOp.FWD_ACK_DIRTY if dirty else RspInOp.FWD_ACK_CLEAN
        self.port.send_rsp(RspInMsg(int(opcode), self.index, hid))

    def _forced_writeback(self, record, line, data, hid):
        if not self.free_ids:
            self.fail("no txn_id left for a forced WriteBack")
        txn_id = self.free_ids.popleft()
        request = Request(ReqOp.WRITE_BACK, txn_id, line, None, False)
        record.writeback = WriteBack(request, data, [hid])
        self.requests[txn_id] = request
        self._send(request, credited=False, forced=True)

    def _resend_forced(self, record, writeback):
        writeback.refused = False
        if writeback.request in self.refused:
            self.refused.remove(writeback.request)
        self._send(writeback.request, credited=False, forced=True)

    # responses

    def receive_rsp(self, msg):
        if msg.dst != self.index:
            self.fail(f"RSP out for cluster {msg.dst} delivered here")
        if msg.opcode == RspOutOp.CREDIT_GRANT:
            self.grants += 1
            self.credits += 1
            if self.grants > self.retries:
                self.fail(f"CreditGrant number {self.grants} after only {self.retries} Retries")
            self._spend_credit()
            return
        request = self.requests.get(msg.txn_id)
        if request is None or request.state not in ("sent",):
            self.fail(f"{RspOutOp(msg.opcode).name} for txn {msg.txn_id:#x}, which is not outstanding")
        record = self.line(request.line)
        if msg.opcode == RspOutOp.RETRY:
            if request.credited:
                self.fail(f"Retry for credited txn {msg.txn_id:#x}")
            self.retries += 1
            request.state = "refused"
            # the Retry answers a crossing request, even if it goes out again as a forced WriteBack
            self.crossing = [r for r in self.crossing if r is not request]
            # every uncredited request sent since this one will be refused as well
            self.crossing += [r for r in self.requests.values()
                              if r.state == "sent" and not r.credited and not r.forced
                              and r.sequence > request.sequence]
            writeback = record.writeback
            if writeback is not None and writeback.request is request:
                writeback.refused = True
                if writeback.invalidates:
                    self._resend_forced(record, writeback)
                    return
            self.refused.append(request)
            return
        if msg.opcode == RspOutOp.WB_PULL:
            writeback = record.writeback
            if writeback is None or writeback.request is not request:
                self.fail(f"WbPull for txn {msg.txn_id:#x}, which is not a WriteBack")
            self.port.send_dat(DatInMsg(self.index, msg.home_txn_id, writeback.data))
            if msg.inv_valid:
                if msg.inv_txn_id in writeback.invalidates:
                    writeback.invalidates.remove(msg.inv_txn_id)
                else:
                    record.dropped.add(msg.inv_txn_id)
            if writeback.invalidates:
                self.fail(f"WbPull for txn {msg.txn_id:#x} leaves Invalidate {writeback.invalidates} unanswered")
            record.writeback = None
            self._free(request)
            if request.op is not None:
                self._complete(request.op)
            self._start_ops(request.line)
            return
        if msg.opcode == RspOutOp.COMP:
            self._close(record, request, "Comp", ReqOp.CLEAN_EVICT)
            self._complete(request.op)
            self._start_ops(request.line)
            return
        if msg.opcode == RspOutOp.NACK:
            self._close(record, request, "Nack", ReqOp.UPGRADE, I)
            op = request.op
            if op.kind in ("upgrade", "raw"):
                self._complete(op)
            else:
                op.mode = "readexclusive"
                record.ops.appendleft(op)
            self._start_ops(request.line)
            return
        if msg.opcode == RspOutOp.GRANT_M:
            self._close(record, request, "GrantM", ReqOp.UPGRADE, S)
            self.port.send_rsp(RspInMsg(int(RspInOp.COMP_ACK), self.index, msg.home_txn_id))
            self._set_state(request.line, record, M)
            op = request.op
            if op.kind == "store":
                self._store(record, op)
            else:
                self._complete(op)
            self._start_ops(request.line)
            return
        self.fail(f"RSP out opcode {msg.opcode} is not defined")

    def _close(self, record, request, answer, opcode, state=None):
        if request.opcode != opcode:
            self.fail(f"{answer} for {ReqOp(request.opcode).name}")
        if state is not None and record.state != state:
            self.fail(f"{answer} for {ReqOp(request.opcode).name} while the line is {record.state}")
        record.request = None
        self._free(request)

    def _spend_credit(self):
        if self.refused:
            request = self.refused.popleft()
            writeback = self.line(request.line).writeback
            if writeback is not None and writeback.request is request:
                writeback.refused = False
            self._send(request, credited=True)
            return
        for record in self.lines.values():
            if record.ops and record.request is None and record.writeback is None:
                op = record.ops[0]
                if self._try_op(record, op):
                    record.ops.popleft()
                    if self.credits <= 0:
                        return
        if self.credits > 0 and self.workload is not None:
            self.workload.tick(self, credit=True)
        if self.credits > 0:
            self._credit_return()

    # data

    def receive_dat(self, msg):
        if isinstance(msg, PeerDatMsg):
            if msg.dst != self.index:
                self.fail(f"peer data for cluster {msg.dst} delivered here")
            request = self.requests.get(msg.txn_id)
            if request is None or request.opcode not in (ReqOp.READ_SHARED, ReqOp.READ_EXCLUSIVE):
                self.fail(f"data from owner {msg.src} for txn {msg.txn_id:#x}, which awaits none")
            if request.opcode == ReqOp.READ_SHARED and msg.opcode != DatOp.DATA_S:
                self.fail("forwarded exclusive data for a ReadShared")
            state = M if request.opcode == ReqOp.READ_EXCLUSIVE else S
            self._fill(request, msg.data, state, msg.home_txn_id, False, f"owner {msg.src}")
            return
        if msg.dst != self.index:
            self.fail(f"DAT out for cluster {msg.dst} delivered here")
        request = self.requests.get(msg.txn_id)
        if request is None or request.state != "sent":
            self.fail(f"DAT out opcode {msg.opcode} for txn {msg.txn_id:#x}, which is not outstanding")
        if msg.opcode == DatOp.ATOMIC_DATA:
            if request.opcode != ReqOp.ATOMIC:
                self.fail(f"AtomicData for {ReqOp(request.opcode).name}")
            record = self.line(request.line)
            record.request = None
            self._free(request)
            self._complete(request.op, (msg.data, msg.error))
            self._start_ops(request.line)
            return
        if request.opcode == ReqOp.READ_SHARED:
            state = S if msg.opcode == DatOp.DATA_S else E
        elif request.opcode == ReqOp.READ_EXCLUSIVE:
            state = M
        else:
            self.fail(f"data grant for {ReqOp(request.opcode).name}")
        self._fill(request, msg.data, state, msg.home_txn_id, bool(msg.error), "home")

    def _fill(self, request, data, state, home_txn_id, error, source):
        record = self.line(request.line)
        if record.state != I:
            self.fail(f"data for line {request.line:#x} while it is {record.state}")
        self.port.send_rsp(RspInMsg(int(RspInOp.COMP_ACK), self.index, home_txn_id))
        record.data = data
        record.poisoned = error
        record.request = None
        self._free(request)
        op = request.op
        if not error:
            self.golden.check_read(request.line, data, FULL_LINE, request.issue, self.golden.now(),
                                   f"cluster {self.index} fill from {source}")
        self._set_state(request.line, record, state)
        if op.kind == "store":
            self._store(record, op)
        elif op.kind == "load":
            self._complete(op, data)
        else:
            self._complete(op)
        self._start_ops(request.line)


class Workload:
    def may_issue(self, cluster, credit):
        """Draws the request rate only when no credit is to be spent."""
        if self.stop is not None and self.stop():
            return False
        if not credit and self.rng.random() >= self.rate:
            return False
        return len(cluster.requests) < self.depth and cluster.can_request()


class RandomWorkload(Workload):
    """Random loads, stores, atomics and evictions over a set of lines, with
    at most `depth` requests in flight."""

    def __init__(self, rng, lines, mix=None, depth=4, rate=0.5, stop=None, gate=None):
        self.rng = rng
        self.lines = list(lines)
        self.mix = mix or {"load": 50, "store": 25, "atomic": 5, "evict": 10, "silent": 10}
        self.depth = depth
        self.rate = rate
        self.stop = stop
        self.gate = gate
        self.issued = 0

    def tick(self, cluster, credit=False):
        if not self.may_issue(cluster, credit):
            return
        line = self.rng.choice(self.lines)
        record = cluster.line(line)
        if record.ops or record.request is not None or record.writeback is not None:
            return
        kind = self.rng.choices(list(self.mix), weights=list(self.mix.values()))[0]
        op = self.make(kind, line)
        if self.gate is not None and not self.gate.take(op, cluster):
            return
        self.issued += 1
        cluster.submit(op)

    def make(self, kind, line):
        rng = self.rng
        offset = rng.randrange(0, 64, 8)
        if kind == "load":
            return Op("load", line, offset)
        if kind == "store":
            return Op("store", line, offset, value=rng.getrandbits(64),
                      mode="readexclusive" if rng.random() < 0.3 else "")
        if kind == "atomic":
            size = 1 if rng.random() < 0.7 else 0
            offset = rng.randrange(0, 64, 8 if size else 4)
            return Op("atomic", line, offset, size=size, amo_op=rng.randrange(10), operand=rng.getrandbits(128))
        if kind == "silent":
            return Op("evict", line, mode="silent")
        return Op("evict", line)


class MixWorkload(Workload):
    """The performance mix: ReadShared, ReadExclusive, Upgrade, WriteBack and
    CleanEvict by weight, each where the line's state allows it."""

    def __init__(self, rng, lines, mix, depth=8, hold=(0, 20), stop=None, rate=1.0):
        self.rng = rng
        self.lines = list(lines)
        self.mix = mix
        self.depth = depth
        self.hold = hold
        self.stop = stop
        self.rate = rate

    def tick(self, cluster, credit=False):
        if not self.may_issue(cluster, credit):
            return
        kind = self.rng.choices(list(self.mix), weights=list(self.mix.values()))[0]
        wanted = {"readshared": (I,), "readexclusive": (I,), "upgrade": (S,), "writeback": (M,),
                  "cleanevict": (S, E), "silent": (S, E)}[kind]
        for _ in range(4):
            line = self.rng.choice(self.lines)
            record = cluster.line(line)
            if record.ops or record.request is not None or record.writeback is not None:
                continue
            if record.state not in wanted:
                continue
            cluster.submit(self.make(kind, line))
            return

    def make(self, kind, line):
        offset = self.rng.randrange(0, 64, 8)
        if kind == "readshared":
            return Op("load", line, offset)
        if kind == "readexclusive":
            return Op("store", line, offset, value=self.rng.getrandbits(64), mode="readexclusive")
        if kind == "upgrade":
            return Op("store", line, offset, value=self.rng.getrandbits(64))
        if kind == "writeback":
            return Op("evict", line)
        if kind == "silent":
            return Op("evict", line, mode="silent")
        return Op("evict", line)


class SetGate:
    """Lets one operation at a time touch each filter set, so that lookups of
    different lines in one set never overlap and the victims are known."""

    def __init__(self, sets):
        self.sets = sets
        self.busy = set()

    def take(self, op, cluster=None):
        index = op.line % self.sets
        if index in self.busy:
            return False
        self.busy.add(index)
        previous = op.done

        def release(done_op, previous=previous):
            self.busy.discard(index)
            if previous is not None:
                previous(done_op)

        op.done = release
        return True


class ReadSharedWorkload:
    """Keeps `depth` ReadShared misses in flight, each on a line the cluster
    does not hold, and drops lines silently once it holds more than `keep`,
    so that the lines come back as misses."""

    def __init__(self, rng, lines, depth=8, keep=32, stop=None):
        self.rng = rng
        self.lines = list(lines)
        self.depth = depth
        self.keep = keep
        self.stop = stop
        self.held = collections.deque()

    def tick(self, cluster, credit=False):
        if self.stop is not None and self.stop():
            return
        while len(self.held) > self.keep:
            line = self.held.popleft()
            record = cluster.line(line)
            if record.state in (S, E) and record.request is None and not record.ops:
                cluster.submit(Op("evict", line, mode="silent"))
        if len(cluster.requests) >= self.depth or not cluster.can_request():
            return
        for _ in range(4):
            line = self.rng.choice(self.lines)
            record = cluster.line(line)
            if record.state != I or record.ops or record.request is not None or record.writeback is not None:
                continue
            cluster.submit(Op("load", line, done=lambda op: self.held.append(op.line)))
            return
