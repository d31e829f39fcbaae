import collections
import copy
import logging

from .admission import Admission, IO_REQUESTER
from .directory import ALL_WAYS, DirState, SnoopFilter, bits
from .iosplit import apply_write, beats, split
from .protocol import Grant, Kind, MEM_NOW, Snoop, atomic_apply, back_invalidation, decide
from .transaction import (FORCED, FWD_CLEAN, FWD_DIRTY, FWD_MISS, INV_ACK, NO_HID, PENDING, SLOT_BASE,
                          STAND_IN, Txn)

LINE_MASK = (1 << 512) - 1
FULL_STROBE = (1 << 64) - 1
SLOTS = 8
POISON_ENTRIES = 8
REQ_OPCODES = 7
AMO_OPS = 10
OKAY = 0

# a WriteBack that moves on REQ at most this many cycles before a snoop is
# first presented is too late for that snoop's search of the chain
# (interface, WriteBacks waiting in the chain)
CROSSING = 4

# a request is accepted, and a WriteBack classified, this many cycles after it
# moves on REQ (interface, WriteBack classification)
ACCEPT_DELAY = 3

# cycles after which a line whose next transaction still has more than one
# fitting candidate takes the first
AMBIGUITY_LIMIT = 400

# nested choices that a trial of one choice may make in turn
TRIAL_DEPTH = 3

# cycles after its REQ handshake in which a request's lookup may still meet a
# register write that the model learns after placing the lookup
OPEN_LOOKUP = 8

TRIAL_LOG = logging.getLogger("refmodel.trial")
TRIAL_LOG.propagate = False
TRIAL_LOG.setLevel(logging.CRITICAL + 1)


class ModelError(AssertionError):
    pass


class IoBurst:
    def __init__(self, requests, length):
        self.requests = requests
        self.length = length
        self.beat = 0


class Line:
    def __init__(self, line):
        self.line = line
        self.chain = collections.deque()
        self.active = None
        self.queue = collections.deque()
        self.io_pending = collections.deque()
        self.writes = collections.deque()
        self.write_outstanding = None
        self.presented = []
        self.hids = {}
        self.serial = []
        self.replay = None
        self.ambiguous_since = None


class SliceModel:
    """Transaction-level model of the slice, driven by what its ports carry.

    Events of one cycle are given outputs first (SNP, RSP out, DAT out, AR,
    AW, W) and inputs after (REQ, RSP in, DAT in, R, B), because an output
    taken at an edge cannot depend on an input taken at the same edge.
    Events of one line are handled in that order; an event that the model
    cannot yet place (the owner of a response still unknown) holds the
    line's later events until the owner is known.
    """

    def __init__(self, build, memory_reader=None, log=None, raise_errors=True):
        self.build = build
        self.memory_reader = memory_reader or (lambda line: 0)
        self.log = log or logging.getLogger("refmodel")
        self.raise_errors = raise_errors
        self.errors = []
        # longer than the slowest memory read, whose R decides most ambiguities
        self.ambiguity_limit = AMBIGUITY_LIMIT
        self.filter = SnoopFilter(build.sf_sets)
        self.admission = Admission(build, self.fail)
        self.listeners = []
        self.reset()

    # state

    def reset(self):
        self.filter.reset()
        self.admission.reset()
        self.lines = {}
        self.set_lines = collections.defaultdict(set)
        self.by_key = collections.defaultdict(list)
        self.sightings = {}
        self.hid_users = {}
        self.seq = 0
        self.order = collections.deque()
        self.memory = {}
        self.poison = []
        self.ar_ids = collections.defaultdict(collections.deque)
        self.b_ids = collections.defaultdict(collections.deque)
        self.aw_waiting = collections.deque()
        self.w_waiting = collections.deque()
        self.discards = collections.Counter()
        self.slots = {}
        self.slots_busy = 0
        self.replays = collections.deque()
        self.serial = collections.defaultdict(list)
        self.retired = []
        self.protocol_errors = []
        self.injected = []
        self.io_reads = collections.defaultdict(collections.deque)
        self.last_grant = {}
        self.io_writes = collections.defaultdict(collections.deque)
        self.io_aw_pending = collections.deque()
        self.io_w = []
        self.io_order = 0
        self.cycle = 0
        self.counts = collections.Counter()
        self.credited_seen = collections.Counter()
        self.presented = {}
        self.mask_changes = []
        self.unsettled = {}
        self.trial_pick = None
        self.in_trial = False
        self.trial_depth = 0
        self.io_hint = None
        self.io_checks = []

    def fail(self, text):
        message = f"model @{self.cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)
        if self.raise_errors:
            raise ModelError(message)

    def note(self, text):
        self.log.debug(f"model @{self.cycle}: {text}")

    def _line(self, line):
        record = self.lines.get(line)
        if record is None:
            record = self.lines[line] = Line(line)
            self.set_lines[self.filter.set_index(line)].add(line)
            if line not in self.memory:
                self.memory[line] = self.memory_reader(line << 6) & LINE_MASK
        return record

    def preload(self, addr, data):
        self.memory[addr >> 6] = data & LINE_MASK

    # configuration, applied in the cycle a register write takes effect

    def set_requester(self, requester, partition, klass, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        self.admission.set_partition(requester, partition, cycle)
        self.admission.set_class(requester, klass, cycle)
        # a lookup placed before the write can belong to a request that admission takes after it
        for step in self._open_lookups():
            txn = step["txn"]
            if txn.requester != requester or txn.is_io:
                continue
            if cycle <= txn.cycle + ACCEPT_DELAY - self.admission.register_lag:
                txn.partition = partition
            if txn.cycle + ACCEPT_DELAY >= cycle and step["allocate"]:
                self._add_mask(step, self.filter.mask(partition))

    def _open_lookups(self):
        """Kept lookups of requests accepted in the last few cycles that
        have sent nothing yet, so that a register write can still meet the
        lookup. The model takes a credited request as looked up at its REQ
        handshake, ahead of the acceptance, and only such a lookup needs the
        later write. Older ones are left out because each added mask
        multiplies the orders that a settling search tries."""
        return [step for pending in self.unsettled.values() for step in pending["steps"]
                if step["txn"].first_output is None and step["txn"].cycle + OPEN_LOOKUP >= self.cycle]

    def _add_mask(self, step, mask):
        """A mask that the lookup may also have used. While the slot of the
        lookup has not acted, the model takes an order and masks that keep
        the slot's line, as it takes the mask that evicts nothing at the
        lookup, and the slot is not made when one is found."""
        if mask in step["masks"]:
            return
        step["masks"].append(mask)
        slot = step["slot"]
        if slot is not None and not slot.retired and not self._slot_acted(slot):
            self._settle_masks(slot.line, self.cycle, evicted=False)

    def set_weights(self, weights, cycle=None):
        self.admission.set_weights(weights, self.cycle if cycle is None else cycle)

    def set_allowance(self, allowance, cycle=None):
        self.admission.set_allowance(allowance, self.cycle if cycle is None else cycle)

    def set_way_mask(self, partition, mask, cycle=None):
        self.mask_changes.append((self.cycle if cycle is None else cycle, partition, self.filter.way_masks[partition]))
        self.filter.way_masks[partition] = mask
        for step in self._open_lookups():
            if step["allocate"] and partition in self._partitions_of(step["txn"]):
                self._add_mask(step, mask or ALL_WAYS)

    def set_cap(self, partition, cap, cycle=None):
        self.admission.set_cap(partition, cap, self.cycle if cycle is None else cycle)

    # views for the checkers

    def recorded(self, line):
        """Clusters whose copy of the line the slice records: the entry, the
        pending acknowledgments of the active transaction and of every slot."""
        mask = self.filter.entry(line).presence if self.filter.entry(line).state != DirState.I else 0
        record = self.lines.get(line)
        if record is None:
            return mask
        for txn in [record.active] + list(record.chain):
            if txn is None or txn.retired:
                continue
            if txn.state == "active" or txn.is_slot:
                mask |= txn.pending_mask()
                if txn.is_slot and txn.state != "active":
                    mask |= txn.victim_entry.presence
            if txn.ambiguous_with is not None:
                mask |= txn.alternative_victim.presence
        return mask

    def entry(self, line):
        return self.filter.entry(line)

    def outstanding(self):
        busy = []
        for record in self.lines.values():
            if record.active is not None and not record.active.retired:
                busy.append(record.active)
            busy += [txn for txn in record.chain if not txn.retired]
            busy += [request.txn or request for request in record.io_pending]
        return busy

    # entry points, one per port event

    def req(self, cycle, msg):
        self.cycle = cycle
        r = msg.src
        self.counts["req"] += 1
        # a CreditReturn or an unknown opcode does not make its requester active
        if msg.opcode != Kind.CREDIT_RETURN and msg.opcode < REQ_OPCODES and not (
                msg.opcode == Kind.ATOMIC and msg.amo_op >= AMO_OPS):
            self.admission.message(r, cycle)
        if msg.opcode >= REQ_OPCODES or (msg.opcode == Kind.ATOMIC and msg.amo_op >= AMO_OPS):
            self._protocol("unknown opcode", msg)
            if msg.credited:
                self._order_only(cycle, r, msg, "dropped_spent")
            return
        if msg.credited:
            if len(self.admission.grants_sent[r]) - self.credited_seen[r] <= 0:
                self._protocol("credited message without a credit", msg)
                return
            self.credited_seen[r] += 1
        if msg.opcode == Kind.CREDIT_RETURN:
            if not msg.credited:
                self._protocol("uncredited CreditReturn", msg)
                return
            self._order_only(cycle, r, msg, "credit_return")
            return
        txn = Txn(self.seq, Kind(msg.opcode), r, msg.txn_id, msg.addr, cycle, bool(msg.credited))
        self.seq += 1
        txn.partition = self.admission.partition[r]
        if txn.kind == Kind.ATOMIC:
            txn.amo = (msg.amo_op, msg.amo_size, msg.operand)
        if msg.credited and txn.kind != Kind.WRITE_BACK:
            txn.fate = "accepted"
        self.by_key[(r, msg.txn_id)].append(txn)
        self.order.append(txn)
        self._enqueue(txn.line, cycle, "req", txn)
        self._run_order()

    def snp(self, cycle, msg, presented=None):
        self.cycle = cycle
        self.counts["snp"] += 1
        line = msg.addr >> 6
        if msg.addr & 63:
            self.fail(f"snoop address {msg.addr:#x} is not line aligned")
        if msg.opcode != Snoop.INVALIDATE and not msg.fwd_home:
            # a finished WriteBack stays keyed after its WbPull, and its
            # txn_id may come back on a later request of the same line
            txn = self._by_key(msg.fwd_cluster, msg.fwd_txn_id,
                               lambda t: t.line == line and t.kind != Kind.WRITE_BACK)
            if txn is None:
                self.fail(f"forward names cluster {msg.fwd_cluster} txn {msg.fwd_txn_id:#x} with no request on line {line:#x}")
            self._resolve(txn, "accepted")
        self.sightings[msg.txn_id] = line
        self._enqueue(line, cycle, "snp", (msg, presented if presented is not None else cycle))

    def snp_presented(self, cycle, msg):
        self.cycle = cycle
        self._enqueue(msg.addr >> 6, cycle, "presented", msg)

    def rsp_out(self, cycle, msg):
        self.cycle = cycle
        self.counts["rsp_out"] += 1
        if msg.opcode == 0:
            txn = self._by_key(msg.dst, msg.txn_id, lambda t: t.fate is None and not t.credited)
            if txn is None:
                self.fail(f"Retry to {msg.dst} txn {msg.txn_id:#x} matches no undecided request")
            if msg.home_txn_id != NO_HID:
                self.fail(f"Retry carries home txn_id {msg.home_txn_id:#x}, not 0xFF")
            self.admission.retry_sent(msg.dst, cycle)
            self._resolve(txn, "refused")
            self._emit("retry", cycle, txn)
            return
        if msg.opcode == 1:
            if msg.home_txn_id != NO_HID or msg.txn_id != 0:
                self.fail(f"CreditGrant fields txn {msg.txn_id:#x} home {msg.home_txn_id:#x} are not 0 and 0xFF")
            self.admission.grant_sent(msg.dst, cycle)
            self._emit("credit", cycle, msg.dst)
            return
        if msg.opcode > 5:
            self.fail(f"RSP out opcode {msg.opcode} is not defined")
        txn = self._by_key(msg.dst, msg.txn_id, self._awaits_response)
        if txn is None:
            self.fail(f"RSP out {msg} answers no outstanding request")
        if msg.opcode == 4:
            if txn.kind != Kind.WRITE_BACK:
                self.fail(f"WbPull answers {txn.describe()}")
            if msg.home_txn_id == NO_HID:
                self.discards[msg.dst] += 1
            self._resolve(txn, "forced" if msg.inv_valid else "accepted")
        else:
            self._resolve(txn, "accepted")
        if msg.home_txn_id != NO_HID:
            self.sightings[msg.home_txn_id] = txn.line
        if msg.inv_valid:
            self.sightings[msg.inv_txn_id] = txn.line
        txn.answered = True
        self._enqueue(txn.line, cycle, "rsp_out", (msg, txn))

    def dat_out(self, cycle, msg):
        self.cycle = cycle
        self.counts["dat_out"] += 1
        txn = self._by_key(msg.dst, msg.txn_id, self._awaits_response)
        if txn is None:
            self.fail(f"DAT out {self._short(msg)} answers no outstanding request")
        self._resolve(txn, "accepted")
        txn.answered = True
        if msg.home_txn_id != NO_HID:
            self.sightings[msg.home_txn_id] = txn.line
        self._enqueue(txn.line, cycle, "dat_out", (msg, txn))

    def rsp_in(self, cycle, msg):
        self.cycle = cycle
        self.counts["rsp_in"] += 1
        if msg.opcode > 4:
            self._protocol("unknown RSP in opcode", msg)
            return
        if self._injected("rsp_in", msg):
            self._protocol("unexpected response", msg)
            return
        line = self._line_of_hid(msg.txn_id)
        if line is None:
            self.fail(f"RSP in {msg} names home txn_id {msg.txn_id:#x}, which no transaction holds")
        self._enqueue(line, cycle, "rsp_in", msg)

    def dat_in(self, cycle, msg):
        self.cycle = cycle
        self.counts["dat_in"] += 1
        if self._injected("dat_in", msg):
            self._protocol("unexpected data", msg)
            return
        if msg.txn_id == NO_HID:
            if self.discards[msg.src] <= 0:
                self.fail(f"DAT in from {msg.src} with 0xFF while no WbPull named discard")
            self.discards[msg.src] -= 1
            self._emit("discard", cycle, msg.src)
            return
        line = self._line_of_hid(msg.txn_id)
        if line is None:
            self.fail(f"DAT in from {msg.src} names home txn_id {msg.txn_id:#x}, which no transaction holds")
        self._enqueue(line, cycle, "dat_in", msg)

    def mem_ar(self, cycle, axi_id, addr):
        self.cycle = cycle
        line = addr >> 6
        self.ar_ids[axi_id].append(line)
        self._enqueue(line, cycle, "ar", axi_id)

    def mem_r(self, cycle, axi_id, data, resp):
        self.cycle = cycle
        if not self.ar_ids[axi_id]:
            self.fail(f"memory R with id {axi_id} and no read outstanding")
        line = self.ar_ids[axi_id].popleft()
        self._enqueue(line, cycle, "r", (data, resp))

    def mem_aw(self, cycle, axi_id, addr):
        self.cycle = cycle
        self.aw_waiting.append((cycle, axi_id, addr >> 6))
        self._pair_writes()

    def mem_w(self, cycle, data, strobe):
        self.cycle = cycle
        self.w_waiting.append((cycle, data, strobe))
        self._pair_writes()

    def mem_b(self, cycle, axi_id, resp):
        self.cycle = cycle
        if not self.b_ids[axi_id]:
            self.fail(f"memory B with id {axi_id} and no write outstanding")
        line = self.b_ids[axi_id].popleft()
        self._enqueue(line, cycle, "b", resp)

    def io_ar(self, cycle, axi_id, addr, length, size, burst):
        self.cycle = cycle
        requests = split(addr, length, size, burst, Kind.READ_ONCE, axi_id, self.io_order)
        self.io_order += 1
        self.io_reads[axi_id].append(IoBurst(requests, length + 1))
        for request in requests:
            self._io_request(cycle, request)

    def io_aw(self, cycle, axi_id, addr, length, size, burst):
        self.cycle = cycle
        requests = split(addr, length, size, burst, Kind.WRITE_UNIQUE, axi_id, self.io_order)
        self.io_order += 1
        self.io_aw_pending.append((axi_id, requests, beats(addr, length, size, burst)))
        self._io_writes_ready(cycle)

    def io_wbeat(self, cycle, data, strobe, last):
        self.cycle = cycle
        self.io_w.append((data, strobe))
        self._io_writes_ready(cycle)

    def io_rbeat(self, cycle, axi_id, data, resp, last):
        self.cycle = cycle
        bursts = self.io_reads[axi_id]
        if not bursts:
            self.fail(f"I/O R beat with id {axi_id} and no read outstanding")
        burst = bursts[0]
        index = burst.beat
        burst.beat += 1
        for request in burst.requests:
            beat = next((b for b in request.beats if b.index == index), None)
            if beat is None:
                continue
            self._io_served(request)
            self.io_checks.append(("r", cycle, (request, beat, index, axi_id, data, resp)))
        if last != (burst.beat == burst.length):
            self.fail(f"I/O R beat {index} of id {axi_id} has RLAST {int(last)}")
        if last:
            bursts.popleft()
        self._io_check_ready()

    def io_b(self, cycle, axi_id, resp):
        self.cycle = cycle
        bursts = self.io_writes[axi_id]
        if not bursts:
            self.fail(f"I/O B with id {axi_id} and no write outstanding")
        requests = bursts.popleft()
        for request in requests:
            self._io_served(request)
        self.io_checks.append(("b", cycle, (requests, axi_id, resp)))
        self._emit("io_b", cycle, (axi_id, resp, requests))
        self._io_check_ready()

    def _io_check_ready(self):
        """I/O R beats and B responses are checked once the model has placed
        their line requests, which can be after the port showed them while a
        line's order with cluster requests is still open."""
        waiting = []
        for kind, cycle, payload in self.io_checks:
            requests = [payload[0]] if kind == "r" else payload[0]
            if any(request.txn is None or not request.txn.retired for request in requests) or (
                    kind == "b" and any(getattr(request.txn, "write_done_cycle", None) is None for request in requests)):
                waiting.append((kind, cycle, payload))
            elif kind == "r":
                self._check_rbeat(cycle, *payload)
            else:
                self._check_b(cycle, *payload)
        self.io_checks = waiting

    def _check_rbeat(self, cycle, request, beat, index, axi_id, data, resp):
        txn = request.txn
        if txn.last_event > cycle:
            self.fail(f"I/O R beat {index} of id {axi_id} at {cycle} before line {request.line:#x} was read "
                      f"(last event at {txn.last_event})")
        if bool(resp) != txn.io_error:
            self.fail(f"I/O R beat for line {request.line:#x} has RRESP {resp}, expected error {int(txn.io_error)}")
        if txn.io_error:
            return
        for byte in beat.lanes:
            if byte // 64 != request.line:
                continue
            got = data >> (8 * (byte % 16)) & 0xFF
            want = txn.io_data >> (8 * (byte % 64)) & 0xFF
            if got != want:
                self.fail(f"I/O R beat for line {request.line:#x} byte {byte % 64}: {got:#04x}, expected {want:#04x}")

    def _check_b(self, cycle, requests, axi_id, resp):
        error = False
        for request in requests:
            done = getattr(request.txn, "write_done_cycle", None)
            if done is None or done > cycle:
                self.fail(f"I/O B for id {axi_id} at {cycle} before the memory B of line {request.line:#x}")
            error |= getattr(request.txn, "io_error", False)
        if bool(resp) != error:
            self.fail(f"I/O B for id {axi_id} has BRESP {resp}, expected {'SLVERR' if error else 'OKAY'}")

    def _io_served(self, request):
        """The I/O port shows that a line request was served, which settles
        a line whose next transaction is still open between it and a
        cluster request."""
        if request.txn is not None and request.txn.retired:
            return
        record = self.lines.get(request.line)
        if record is None or record.ambiguous_since is None:
            return
        request.hinted = True
        self.io_hint = request
        try:
            self._run(record)
        finally:
            self.io_hint = None
            request.hinted = False

    def end_cycle(self, cycle):
        self.cycle = cycle
        self._run_order()
        if cycle % 64 == 0:
            for record in [record for record in self.lines.values() if record.ambiguous_since is not None]:
                self._run(record)
        if cycle % 256 == 0:
            oldest = self.order[0].cycle if self.order else cycle
            self.admission.prune(min(oldest, cycle))

    # helpers for the entry points

    def _short(self, msg):
        fields = dict(vars(msg))
        if "data" in fields:
            fields["data"] = f"...{fields['data'] & 0xFFFFFFFF:08x}"
        return f"{type(msg).__name__}({fields})"

    def inject(self, channel, src, txn_id):
        """A test is about to send a message that no transaction waits for."""
        self.injected.append((channel, src, txn_id))

    def _injected(self, channel, msg):
        key = (channel, msg.src, msg.txn_id)
        if key in self.injected:
            self.injected.remove(key)
            return True
        return False

    def _protocol(self, kind, msg):
        self.protocol_errors.append((self.cycle, kind, msg))
        self.note(f"protocol error {kind}: {msg}")

    def _order_only(self, cycle, r, msg, fate):
        txn = Txn(self.seq, Kind.CREDIT_RETURN, r, msg.txn_id, 0, cycle, bool(msg.credited))
        self.seq += 1
        txn.fate = fate
        txn.retired = True
        self.order.append(txn)
        self._run_order()

    def _awaits_response(self, txn):
        if getattr(txn, "answered", False) or txn.fate == "refused":
            return False
        if txn.owner_delivered:
            return False
        return True

    def _by_key(self, cluster, txn_id, predicate):
        for txn in self.by_key.get((cluster, txn_id), []):
            if predicate(txn):
                return txn
        return None

    def _line_of_hid(self, hid):
        return self.sightings.get(hid)

    def _resolve(self, txn, fate):
        if txn.fate == fate:
            return
        if txn.fate is not None:
            self.fail(f"{txn.describe()} decided as {txn.fate} and then seen as {fate}")
        txn.fate = fate
        if fate == "refused" and getattr(txn, "assumed_forced", None) is not None:
            self.fail(f"{txn.assumed_forced.describe()} was granted before the answer of cluster "
                      f"{txn.requester}, whose WriteBack {txn.txn_id:#x} was refused")
        if fate == "accepted" and getattr(txn, "maybe_forced", None) is not None:
            self.fail(f"{txn.describe()} was taken as voluntary although the Invalidate of "
                      f"{txn.maybe_forced.describe()} named its source")
        record = self._line(txn.line)
        if fate in ("refused", "forced") and txn in record.chain:
            record.chain.remove(txn)
        if fate == "refused":
            self._forget(txn)
        self._run_order()
        self._run(record)

    def _forget(self, txn):
        entries = self.by_key.get((txn.requester, txn.txn_id))
        if entries and txn in entries:
            entries.remove(txn)
            if not entries:
                del self.by_key[(txn.requester, txn.txn_id)]

    def _run_order(self):
        while self.order and self.order[0].fate is not None:
            txn = self.order.popleft()
            self.admission.decide(txn, txn.fate, txn.cycle)

    def _enqueue(self, line, cycle, kind, payload):
        record = self._line(line)
        record.queue.append((kind, cycle, payload))
        self._run(record)

    def _pair_writes(self):
        while self.aw_waiting and self.w_waiting:
            aw_cycle, axi_id, line = self.aw_waiting.popleft()
            w_cycle, data, strobe = self.w_waiting.popleft()
            self.b_ids[axi_id].append(line)
            self._io_write_seen(line, max(aw_cycle, w_cycle), data, strobe)
            self._enqueue(line, max(aw_cycle, w_cycle), "write", (data, strobe, axi_id))

    def _io_write_seen(self, line, cycle, data, strobe):
        """The memory write of an I/O write that the model has not yet placed
        is told to the listeners by its data, so that the golden history
        takes it when memory does."""
        record = self.lines.get(line)
        if record is None:
            return
        requests = [request for request in record.io_pending if request.kind == Kind.WRITE_UNIQUE]
        requests += [txn.io for txn in [record.active] + list(record.chain)
                     if txn is not None and txn.io is not None and txn.kind == Kind.WRITE_UNIQUE]
        for request in requests:
            if getattr(request, "seen", False) or request.mask & ~strobe:
                continue
            mask = 0
            for byte in range(64):
                if request.mask >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            if data & mask == request.data & mask:
                request.seen = True
                self._emit("io_write", cycle, request)
                return

    def _emit(self, kind, cycle, payload):
        for listener in self.listeners:
            listener(kind, cycle, payload)

    # I/O line requests

    def _io_request(self, cycle, request):
        record = self._line(request.line)
        request.arrived = cycle
        record.io_pending.append(request)
        self.admission.io_outstanding += 1
        self._run(record)

    def _io_writes_ready(self, cycle):
        """Fold W beats into the oldest write bursts. A line request may be
        presented once its own beats are in and every line before it in AW
        order has been released."""
        while self.io_aw_pending and self.io_w:
            burst = self.io_aw_pending[0]
            axi_id, requests, beat_list = burst[:3]
            taken = burst[3] if len(burst) > 3 else 0
            released = burst[4] if len(burst) > 4 else 0
            beat = beat_list[taken]
            apply_write(requests, [beat], [self.io_w.pop(0)])
            taken += 1
            while released < len(requests) and all(b.index < taken for b in requests[released].beats):
                if requests[released].mask:
                    self._io_request(cycle, requests[released])
                released += 1
            if taken < len(beat_list):
                self.io_aw_pending[0] = (axi_id, requests, beat_list, taken, released)
                continue
            self.io_aw_pending.popleft()
            self.io_writes[axi_id].append([request for request in requests if request.mask])

    # line processing

    def _run_victim(self, record):
        """Runs a victim's line, unless the lookup of its active transaction
        is itself still being placed further up, which runs the line when it
        ends."""
        active = record.active
        if active is not None and active.state == "active" and active.decision is None and not active.is_slot:
            self._advance(record, self.cycle)
            return
        self._run(record)

    def _run(self, record):
        # a handler can run its own line again through an eviction, and the
        # event it is handling must not be taken a second time
        if getattr(record, "running", False):
            self._advance(record, self.cycle)
            return
        record.running = True
        try:
            while record.queue:
                kind, cycle, payload = record.queue[0]
                handler = getattr(self, f"_on_{kind}")
                if not handler(record, cycle, payload):
                    break
                record.queue.popleft()
        finally:
            record.running = False
        self._advance(record, self.cycle)

    def _advance(self, record, cycle):
        """Activate the next transaction when the line is free and the next is known."""
        while record.active is None or record.active.retired:
            record.active = None
            if record.chain:
                head = record.chain[0]
                if head.fate is None:
                    return
                if head.pulled_by is not None:
                    record.chain.popleft()
                    self.serial[record.line].append(head)
                    self._finish_standin(head, cycle)
                    continue
                if record.io_pending and not head.is_slot:
                    return
                record.chain.popleft()
                self._activate(record, head, cycle)
                continue
            if record.io_pending:
                return
            return

    def _choose(self, record, event):
        """Pick the next transaction of a line for an event when the chain head
        and I/O line requests compete; None holds the event."""
        candidates = []
        head = record.chain[0] if record.chain else None
        if head is not None and head.fate != "refused" and head.pulled_by is None:
            candidates.append(head)
        for request in record.io_pending:
            if not any(c.io is not None and c.io.kind == request.kind and c.io.axi_id == request.axi_id
                       for c in candidates):
                candidates.append(self._io_txn(request))
        picked = self.trial_pick is not None and self.trial_pick[0] == record.line
        if picked:
            matching = [candidates[self.trial_pick[1]]]
            self.trial_pick = None
        else:
            matching = [c for c in candidates if self._explains(c, record, event)]
        if self.in_trial and not matching and event[0] in ("snp", "ar", "rsp_out", "dat_out"):
            # a trial fails on an output that no request of the line can make
            others = [txn for txn in record.chain if txn.fate != "refused" and txn.pulled_by is None]
            others += [self._io_txn(request) for request in record.io_pending]
            if not any(self._explains(txn, record, event) for txn in others):
                self.fail(f"{event[0]} at {event[1]} fits no request of line {record.line:#x}")
        io_matching = [c for c in matching if c.io is not None]
        if len(io_matching) > 1 and all(c.kind == io_matching[0].kind for c in io_matching):
            # I/O line requests of different IDs may be served in either
            # order; a memory write tells writes apart, else the oldest is taken
            if event[0] == "write":
                fitting = [c for c in io_matching if self._write_fits(c.io, event[2])]
                keep = fitting[:1] or io_matching[:1]
            elif io_matching[0].kind == Kind.WRITE_UNIQUE:
                # writes of different AWIDs leave different lines, so the
                # choice is left to the trials until the memory write shows it
                keep = io_matching
            else:
                keep = io_matching[:1]
            matching = [c for c in matching if c.io is None or c in keep]
        # an undecided head may own the event only when no request behind it could
        if not picked and matching == [head] and head.fate is None and len(record.chain) > 1:
            return None
        if len(matching) > 1:
            matching = self._trial_choice(record, candidates, matching)
        if len(matching) == 1:
            choice = matching[0]
            if choice.fate is None:
                choice.fate = "accepted"
                self._run_order()
            return choice
        if len(candidates) == 1 and not matching and candidates[0].io is None and candidates[0].fate is not None:
            return candidates[0]
        return None

    def _trial_choice(self, record, candidates, matching):
        """The cluster request at the head of the chain and an I/O line
        request both fit the event, and their accept order is not seen at
        the ports. Each is tried on a copy of the model against the line's
        queued events, and the one that fits alone is taken. While more than
        one fits, the event is held until an I/O R beat or B shows which was
        served, or for at most ambiguity_limit cycles."""
        if self.trial_depth >= TRIAL_DEPTH:
            return []
        trials = [(candidate, self._fits_first(record.line, candidates.index(candidate))) for candidate in matching]
        survivors = [candidate for candidate, trial in trials if trial is not None]
        if len(survivors) > 1 and self.io_hint is not None and self.io_hint.line == record.line:
            # the I/O port has already returned this request's data or B
            served = [candidate for candidate, trial in trials if trial is not None and any(
                txn.io is not None and getattr(txn.io, "hinted", False) and txn.retired
                for txn in trial.serial[record.line])]
            survivors = served or survivors
        if len(survivors) == 1:
            record.ambiguous_since = None
            return survivors
        if not survivors:
            if self.in_trial:
                self.fail(f"no request of line {record.line:#x} fits its events")
            record.ambiguous_since = None
            return matching[:1]
        if record.ambiguous_since is None:
            record.ambiguous_since = self.cycle
        if self.cycle - record.ambiguous_since >= self.ambiguity_limit:
            record.ambiguous_since = None
            return survivors[:1]
        return []

    def _fits_first(self, line, index):
        kept = (self.listeners, self.log, self.memory_reader, self.retired, self.serial,
                self.admission.acceptances, self.admission.refusals, self.admission.decisions)
        self.listeners, self.log, self.memory_reader, self.retired = [], None, None, []
        self.serial = collections.defaultdict(list, {key: txns[-8:] for key, txns in kept[4].items()})
        self.admission.acceptances, self.admission.refusals, self.admission.decisions = [], [], []
        try:
            trial = copy.deepcopy(self)
        finally:
            (self.listeners, self.log, self.memory_reader, self.retired, self.serial,
             self.admission.acceptances, self.admission.refusals, self.admission.decisions) = kept
        trial.log = TRIAL_LOG
        trial.memory_reader = self.memory_reader
        trial.raise_errors = True
        trial.in_trial = True
        trial.trial_depth = self.trial_depth + 1
        trial.trial_pick = (line, index)
        # the copy is taken while a handler of this model runs, and the trial runs its lines from the start
        for record in trial.lines.values():
            record.running = False
        try:
            trial._run(trial.lines[line])
        except ModelError:
            return None
        return trial

    @staticmethod
    def _write_fits(request, payload):
        data, strobe, _ = payload
        want = FULL_STROBE if request.mask == FULL_STROBE else request.mask
        if strobe != want:
            return False
        mask = 0
        for byte in range(64):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return data & mask == request.data & mask

    def _io_txn(self, request):
        if request.txn is None:
            kind = Kind(request.kind)
            txn = Txn(self.seq, kind, IO_REQUESTER, request.axi_id, request.line << 6, self.cycle)
            self.seq += 1
            txn.io = request
            txn.fate = "accepted"
            txn.partition = self.admission.partition[IO_REQUESTER]
            request.txn = txn
        return request.txn

    def _explains(self, txn, record, event, entry=None):
        kind, _, payload = event
        decision = decide(txn.kind, txn.requester, entry or self.filter.entry(record.line))
        if kind == "snp":
            msg = payload[0]
            if decision.snoop is None or int(decision.snoop) != msg.opcode:
                return False
            if msg.opcode != Snoop.INVALIDATE:
                return bool(msg.fwd_home) == decision.fwd_home and (
                    msg.fwd_home or (msg.fwd_cluster == txn.requester and msg.fwd_txn_id == txn.txn_id))
            return msg.targets & ~decision.targets == 0
        if kind in ("rsp_out", "dat_out"):
            msg, owner = payload
            if owner is txn:
                return True
            if kind != "rsp_out" or msg.opcode != 4 or owner.kind != Kind.WRITE_BACK or decision.snoop is None:
                return False
            if msg.inv_valid:
                # forced WriteBack pulled ahead of the Invalidate it answers
                return decision.snoop == Snoop.INVALIDATE and bool(decision.targets >> owner.requester & 1)
            # a WriteBack waiting in the chain stands in for the snoop of the next transaction
            return bool(decision.targets >> owner.requester & 1)
        if kind == "ar":
            return decision.memory_read == MEM_NOW
        if kind == "write":
            return decision.writes_line
        return False

    def _current(self, record, event):
        """The transaction an event of this line belongs to, or None to hold it."""
        self._advance(record, self.cycle)
        txn = record.active
        if txn is not None and txn.is_slot and not self._slot_acted(txn) and not self._names_slot(event):
            head = next((t for t in record.chain if not t.is_slot), None)
            if head is not None and head.fate != "refused" and \
                    self._explains(head, record, event, txn.victim_entry) and \
                    self._place_before_eviction(record, txn, head, event[1]):
                return head
        if txn is not None and txn.is_slot and not txn.retired and not self._slot_acted(txn) \
                and event[0] != "write" and not self._names_slot(event) \
                and self._settle_masks(record.line, self.cycle, evicted=False):
            return self._current(record, event)
        if txn is not None and not txn.retired:
            return txn
        if not record.io_pending and not (record.chain and record.chain[0].fate is None):
            return None
        choice = self._choose(record, event)
        if choice is None:
            return None
        if choice.io is not None:
            record.io_pending.remove(choice.io)
            self.admission.io_outstanding -= 1
        else:
            record.chain.remove(choice)
        self._activate(record, choice, self.cycle)
        return choice if record.active is choice else None

    @staticmethod
    def _read_queued(record, ceiling):
        """A memory read or data grant of the line, held in its queue from
        before the evicting lookup's first message. Only the active
        transaction can have sent it, so that transaction looked the line up
        before the eviction."""
        if ceiling is None:
            return False
        return any(kind in ("ar", "dat_out") and cycle < ceiling for kind, cycle, _ in record.queue)

    @staticmethod
    def _names_slot(event):
        """A WbPull whose data goes to a slot is that slot's own action, not
        another transaction's."""
        if event[0] != "rsp_out":
            return False
        msg = event[2][0]
        return msg.opcode == 4 and SLOT_BASE <= msg.home_txn_id < NO_HID

    def _activate(self, record, txn, cycle):
        record.active = txn
        txn.state = "active"
        if txn.is_slot:
            decision = back_invalidation(txn.victim_entry)
            txn.before = txn.victim_entry.copy()
        else:
            if not txn.is_io:
                txn.partition = self.admission.partition_seen(txn.requester, txn.cycle + ACCEPT_DELAY)
            before = self.filter.entry(record.line)
            decision = decide(txn.kind, txn.requester, before)
            if decision.allocate:
                victim = self.filter.needs_victim(record.line, txn.partition)
                if victim is not None and self.slots_busy >= SLOTS:
                    txn.state = "replay"
                    self.replays.append(txn)
                    return
            txn.before = before
            if getattr(txn, "lookup_floor", None) is None:
                txn.lookup_floor = self._earliest_lookup(record, txn)
            self._filter_lookup(record, txn, decision, cycle)
        txn.decision = decision
        if decision.snoop is not None:
            txn.answers = {c: PENDING for c in bits(decision.targets)}
        txn.memory_wanted = decision.memory_read == MEM_NOW
        self.serial[record.line].append(txn)
        self.note(f"active {txn.describe()}: {decision.describe()}")
        self._emit("active", cycle, txn)
        self._try_retire(record, txn, cycle)

    def _earliest_lookup(self, record, txn):
        """A lookup comes after its request is accepted (an I/O line request
        after its address or data arrived) and after the line's previous
        transaction received its last message."""
        accepted = txn.io.arrived if txn.is_io else txn.cycle + ACCEPT_DELAY
        return max(self.last_grant.get(record.line, 0), accepted)

    def _evict(self, txn, evicted, cycle, run=True):
        victim_line, victim_entry = evicted
        slot = Txn(self.seq, Kind.BACK_INVALIDATE, 17, NO_HID, victim_line << 6, cycle)
        self.seq += 1
        slot.fate = "accepted"
        slot.last_event = 0
        slot.victim_entry = victim_entry
        slot.slot_for = txn
        slot.partition = txn.partition
        self.slots_busy += 1
        victim = self._line(victim_line)
        active = victim.active
        if active is not None and not active.retired and active.state == "active":
            slot.follows = active
            if active.outputs == 0 and not active.granted and not self._read_queued(victim, txn.first_output):
                slot.ambiguous_with = active
                slot.alternative_victim = active.before.copy()
        else:
            # an eviction placed after the line's last transaction retired still
            # follows it when that retirement came after the evicting lookup's
            # first message, so the next waiter cannot have looked up first
            placed = self.serial[victim_line]
            previous = placed[-1] if placed else None
            ceiling = txn.first_output
            if previous is not None and previous.retired and ceiling is not None and \
                    previous.retire_cycle is not None and previous.retire_cycle >= ceiling:
                slot.follows = previous
        slot.swappable = True
        victim.chain.appendleft(slot)
        self.note(f"eviction of line {victim_line:#x} ({victim_entry}) by {txn.describe()}")
        self._emit("evict", cycle, slot)
        if run:
            self._run_victim(victim)
        else:
            self._advance(victim, cycle)
        return slot

    # way mask writes that meet a lookup

    def _masks_for(self, txn):
        """Way masks that the lookup of an allocating request may have used:
        the one in effect now and the one before every write of its
        partition's mask since the request moved on REQ (interface, Other
        shared resources, a WAY_MASK write and an allocation)."""
        partitions = self._partitions_of(txn)
        masks = [self.filter.mask(txn.partition)]
        masks += [self.filter.mask(partition) for partition in sorted(partitions)
                  if self.filter.mask(partition) not in masks]
        for cycle, partition, old in reversed(self.mask_changes):
            if cycle <= txn.cycle:
                break
            if partition in partitions and (old or ALL_WAYS) not in masks:
                masks.append(old or ALL_WAYS)
        return masks

    def _partitions_of(self, txn):
        """Partitions that admission may have given the request, when a
        REQUESTER_CFG write came close to its acceptance."""
        if txn.is_io or txn.is_slot:
            return {txn.partition}
        window = self.admission.register_window(txn.cycle + ACCEPT_DELAY)
        return self.admission.partitions_at(txn.requester, *window) | {txn.partition}

    def _filter_lookup(self, record, txn, decision, cycle):
        """Apply the lookup to the filter. The set keeps its row from before
        its last few lookups, with the mask each may have used, so that a
        later event can settle their order and masks."""
        index = self.filter.set_index(record.line)
        row = self.filter.row(record.line)
        masks = self._masks_for(txn) if decision.allocate else [None]
        outcomes = [row.copy().apply(record.line, decision.after, decision.allocate, mask)[1]
                    for mask in masks if mask is not None]
        hit = row.find(record.line) is not None
        pending = self.unsettled.get(index)
        if pending is None:
            pending = self.unsettled[index] = {"rows": [row.copy()], "steps": []}
        # no eviction first, because a slot that the slice made shows itself on SNP
        choice = next((k for k, victim in enumerate(outcomes) if victim is None), 0)
        # a lookup made again behind a slot comes after the slot completed
        floor = getattr(txn, "lookup_floor", None)
        if getattr(txn, "looked_up", False) and floor is not None:
            floor = max(floor, cycle)
        txn.looked_up = True
        step = {"txn": txn, "line": record.line, "after": decision.after, "allocate": decision.allocate,
                "masks": masks, "choice": choice, "slot": None, "hit": hit, "floor": floor}
        if (hit or decision.allocate) and self._insert_in_accept_order(pending, step, record.line, cycle):
            self._fold_lookups(pending, index)
            return
        mask = masks[choice] if masks[choice] is not None else self.filter.mask(txn.partition)
        _, evicted = row.apply(record.line, decision.after, decision.allocate, mask)
        if not hit and evicted is None and not decision.allocate:
            return
        # the step is kept before the victim's line runs, because that can look up the same set
        pending["steps"].append(step)
        if evicted is not None:
            step["slot"] = self._evict(txn, evicted, cycle, run=False)
            self._run_victim(self._line(evicted[0]))
        self._fold_lookups(pending, index)

    def _insert_in_accept_order(self, pending, step, line, cycle):
        """The model activates a transaction when the ports show it, which
        can be well after lookups of other lines that were accepted later.
        The lookup is placed before those, as the slice takes lookups of
        free lines in accept order, when every kept lookup then keeps its hit
        or miss and every slot that has acted is still made."""
        steps = pending["steps"]
        floor = self._floor(step)
        if floor is None:
            return False
        position = len(steps)
        while position > 0:
            before = steps[position - 1]
            other = self._floor(before)
            if before["line"] == line or other is None or other <= floor:
                break
            position -= 1
        if position == len(steps):
            return False
        order = steps[:position] + [step] + steps[position:]
        row = pending["rows"][0].copy()
        victims = []
        for item in order:
            if (row.find(item["line"]) is not None) != item["hit"]:
                return False
            victims.append(self._apply_step(row, item, item["choice"]))
        evictions = collections.Counter(victim[0] for victim in victims if victim is not None)
        if any(evictions[victim_line] < count for victim_line, count in self._acted_slots(steps).items()):
            return False
        self.note(f"lookup of line {line:#x} placed in accept order before later lookups of its set")
        self._adopt_order(pending, row, [(item, item["choice"]) for item in order], victims, line, cycle)
        return True

    def _fold_lookups(self, pending, index):
        """Fold the oldest kept lookups into the rows they can leave, once
        no other lookup of the set, kept or still to be made, can have
        entered the pipeline ahead of any of them and each slot they made
        has acted. Every lookup that can still move belongs to a tracker or
        slot in flight, so the kept lookups are bounded by those. Each order
        of the folded lookups that makes the same slots leaves a row that
        stays a candidate until a later search finds no order from it."""
        steps = pending["steps"]
        unplaced = self._unplaced_floors(index)
        while steps:
            for size in range(1, len(steps) + 1):
                ceilings = [self._ceiling(step) for step in steps[:size]]
                if None in ceilings:
                    return
                later = [self._floor(step) for step in steps[size:]] + unplaced
                if all(floor is not None and floor > max(ceilings) for floor in later):
                    break
            else:
                return
            group = steps[:size]
            if any(step["slot"] is not None and not step["slot"].retired and not self._slot_acted(step["slot"])
                   for step in group):
                return
            rows = self._group_outcomes(pending["rows"], group)
            if not rows:
                return
            pending["rows"] = rows
            del steps[:size]

    def _group_outcomes(self, rows, group):
        """Rows left by every order of a group of lookups, from every
        candidate row, that makes the slots the group has made; the row of
        the current order comes first."""
        wanted = collections.Counter(step["slot"].line for step in group if step["slot"] is not None)
        rank = {id(step): position for position, step in enumerate(group)}
        current = rows[0].copy()
        for step in group:
            self._apply_step(current, step, step["choice"])
        outcomes = {self._row_key(current): current}

        def goal(row, victims):
            if collections.Counter(victim[0] for victim in victims if victim is not None) == wanted:
                outcomes.setdefault(self._row_key(row), row.copy())
            return False

        for base in rows:
            self._search_order(group, rank, base.copy(), set(), [], [], goal, set())
        return list(outcomes.values())

    def _search_rows(self, pending, steps, goal):
        """Search every candidate row for an order of the steps that meets
        the goal. The row it starts from becomes the first candidate."""
        rank = {id(step): position for position, step in enumerate(steps)}
        limit = self._slot_room(steps)
        for position, base in enumerate(pending["rows"]):
            row = base.copy()
            trial, victims = [], []
            if self._search_order(steps, rank, row, set(), trial, victims, goal, set(), limit):
                pending["rows"].insert(0, pending["rows"].pop(position))
                return row, trial, victims
        return None

    def _slot_room(self, steps):
        """Slots that an order of the steps may hold at once: the slice has
        SLOTS back-invalidation slots, and every slot that another set holds
        now is held alongside any slot of the order that has not completed.
        A victim of the order on a line whose slot has completed is that
        slot, so it holds none now."""
        own = {id(step["slot"]): step["slot"] for step in steps if step["slot"] is not None}
        held_elsewhere = self.slots_busy - sum(1 for slot in own.values() if not slot.retired)
        completed = collections.Counter(slot.line for slot in own.values() if slot.retired)
        return SLOTS - held_elsewhere, completed

    @staticmethod
    def _slots_held(victims, completed):
        made = collections.Counter(victim[0] for victim in victims if victim is not None)
        return sum(max(0, count - completed[line]) for line, count in made.items())

    @staticmethod
    def _floor(step):
        return step.get("floor", getattr(step["txn"], "lookup_floor", None))

    @staticmethod
    def _ceiling(step):
        """The cycle before which the lookup has certainly been made: its
        transaction's first output, the event that proved it, or the
        transaction's retirement."""
        txn = step["txn"]
        if txn.first_output is not None:
            return txn.first_output
        if step.get("ceiling") is not None:
            return step["ceiling"]
        return txn.retire_cycle if txn.retired else None

    def _unplaced_floors(self, index):
        """Earliest cycles of the lookups of a set that the model has not
        placed yet: waiters, replays and I/O line requests of its lines.
        A waiter looks its line up only after every transaction ahead of it
        has retired, so not before the last retirement of the line that the
        model has placed. A waiter behind a transaction or slot that has not
        retired, or behind another waiter, can look the line up only from
        the first event of the line that the model has not yet placed, or
        from the current cycle when every event is placed."""
        floors = []
        for line in self.set_lines.get(index, ()):
            record = self.lines[line]
            active = record.active
            busy = active is not None and not active.retired and active.state == "active"
            held = record.queue[0][1] if record.queue else self.cycle
            released = self.last_grant.get(line, 0)
            waiters = [txn for txn in [active] + list(record.chain)
                       if txn is not None and not txn.is_slot and not txn.retired and txn.decision is None
                       and txn.fate not in ("refused", "forced") and txn.pulled_by is None]
            for position, txn in enumerate(waiters):
                floor = max(txn.cycle + ACCEPT_DELAY, released)
                behind = position > 0 or (busy and txn is not active)
                floors.append(max(floor, held) if behind else floor)
            floors += [max(request.arrived, held) if busy else request.arrived for request in record.io_pending]
        floors += [txn.cycle + ACCEPT_DELAY for txn in self.replays
                   if self.filter.set_index(txn.line) == index]
        return floors

    def _apply_step(self, row, step, choice):
        mask = step["masks"][choice]
        if mask is None:
            mask = self.filter.mask(step["txn"].partition)
        return row.apply(step["line"], step["after"], step["allocate"], mask)[1]

    @staticmethod
    def _row_key(row):
        return row.plru, tuple(None if way is None else (way.line, way.entry.state, way.entry.presence)
                               for way in row.ways)

    def _search_order(self, steps, rank, row, placed, trial, victims, goal, failed, limit=None):
        """Depth-first search for an order and mask choices of the kept
        lookups that meets the goal. Lookups of one line keep their order,
        no lookup goes before one whose first port message came before its
        own acceptance, and with a limit no order holds more slots than are
        free (a lookup that finds none writes nothing and comes later)."""
        if len(trial) == len(steps):
            return goal(row, victims)
        held = self._slots_held(victims, limit[1]) if limit is not None else 0
        key = (frozenset(placed), self._row_key(row), held)
        if key in failed:
            return False
        for step in steps:
            if id(step) in placed:
                continue
            floor = self._floor(step)
            blocked = False
            for other in steps:
                if other is step or id(other) in placed:
                    continue
                if other["line"] == step["line"] and rank[id(other)] < rank[id(step)]:
                    blocked = True
                    break
                ceiling = self._ceiling(other)
                if floor is not None and ceiling is not None and floor > ceiling:
                    blocked = True
                    break
            if blocked or (row.find(step["line"]) is not None) != step["hit"]:
                continue
            choices = [step["choice"]] + [k for k in range(len(step["masks"])) if k != step["choice"]]
            for choice in choices:
                trial_row = row.copy()
                victim = self._apply_step(trial_row, step, choice)
                if victim is not None and limit is not None and \
                        self._slots_held(victims + [victim], limit[1]) > limit[0]:
                    continue
                placed.add(id(step))
                trial.append((step, choice))
                victims.append(victim)
                if self._search_order(steps, rank, trial_row, placed, trial, victims, goal, failed, limit):
                    row.__dict__.update(trial_row.__dict__)
                    return True
                placed.discard(id(step))
                trial.pop()
                victims.pop()
        failed.add(key)
        return False

    def _settle_masks(self, line, cycle, evicted=True):
        """An event shows that the line was evicted (a slot event that no slot
        holds) or was not (an event of another transaction while the line's
        unsent slot holds it). Take an order of the set's kept lookups (free
        among lines, Other shared resources) and mask choices under which
        that holds, keeping every slot that has already acted and every
        lookup's hit or miss. Returns whether anything changed."""
        index = self.filter.set_index(line)
        pending = self.unsettled.get(index)
        if pending is None or not pending["steps"]:
            return False
        steps = pending["steps"]
        acted = self._acted_slots(steps)

        def goal(row, victims):
            evictions = collections.Counter(victim[0] for victim in victims if victim is not None)
            if any(evictions[victim_line] < count for victim_line, count in acted.items()):
                return False
            if evicted:
                return evictions[line] > acted[line]
            return evictions[line] == acted[line] and row.find(line) is not None

        # a slot acts only once the transaction it follows has retired, so
        # while the line's active transaction has not, its lookup came behind
        # the eviction and the only orders left are those without it
        active = self._line(line).active
        ahead = evicted and active is not None and not active.is_slot and not active.retired and \
            active.state == "active"
        found = None if ahead else self._search_rows(pending, steps, goal)
        unsent = self._unsent_lookup(line, steps) if evicted and found is None else None
        if unsent is not None:
            found = self._search_rows(pending, [step for step in steps if step is not unsent], goal)
            if found is None:
                return False
            self._lookup_again(self._line(line), unsent["txn"])
        if found is None:
            return False
        row, trial, victims = found
        self.note(f"lookups of set {index:#x} taken in another order or under another way mask")
        self._adopt_order(pending, row, trial, victims, line, cycle)
        return True

    def _unsent_lookup(self, line, steps):
        """The kept lookup of the line's active transaction while it has sent
        nothing, which may still have been behind the eviction."""
        active = self._line(line).active
        if active is None or active.is_slot or active.retired or active.state != "active" or \
                active.outputs or active.granted or active.hid is not None:
            return None
        own = [step for step in steps if step["line"] == line]
        return own[-1] if own and own[-1]["txn"] is active else None

    def _lookup_again(self, record, txn):
        """The active transaction's lookup came behind an eviction of its
        line, so it wrote nothing and is made again behind the slot."""
        self.note(f"{txn.describe()} looks the line up again behind its eviction")
        if txn in self.serial[record.line]:
            self.serial[record.line].remove(txn)
        txn.state = "waiting"
        txn.decision = None
        txn.answers = {}
        txn.memory_wanted = False
        record.active = None
        record.chain.appendleft(txn)

    def _adopt_order(self, pending, row, trial, victims, line, cycle):
        """Take a new order of a set's kept lookups: its row, and a slot for
        every victim, keeping the slots that are made in both orders."""
        self.filter.sets[self.filter.set_index(line)] = row
        slots = collections.defaultdict(list)
        for step in pending["steps"]:
            if step["slot"] is not None:
                slots[step["slot"].line].append(step["slot"])
        pending["steps"] = [step for step, _ in trial]
        touched = []
        for (step, choice), victim in zip(trial, victims):
            step["choice"] = choice
            step["slot"] = None
            if victim is None:
                continue
            kept = slots[victim[0]].pop(0) if slots[victim[0]] else None
            if kept is not None:
                kept.slot_for = step["txn"]
                kept.partition = step["txn"].partition
                if not self._slot_acted(kept):
                    kept.victim_entry = victim[1].copy()
                step["slot"] = kept
            else:
                step["slot"] = self._evict(step["txn"], victim, cycle, run=False)
                touched.append(victim[0])
        for old in [slot for unused in slots.values() for slot in unused]:
            self._drop_slot(old, run=False)
            touched.append(old.line)
        # the victims' lines run once the set is consistent, because they can look it up again
        for victim_line in touched:
            if victim_line != line:
                self._run_victim(self._line(victim_line))

    def _acted_slots(self, steps):
        return collections.Counter(step["slot"].line for step in steps if self._slot_acted(step["slot"]))

    @staticmethod
    def _slot_acted(slot):
        return slot is not None and (slot.hid is not None or slot.outputs > 0)

    def _drop_slot(self, slot, run=True):
        record = self._line(slot.line)
        if record.active is slot:
            record.active = None
        if slot in record.chain:
            record.chain.remove(slot)
        if slot in self.serial[slot.line]:
            self.serial[slot.line].remove(slot)
        slot.retired = True
        self.slots_busy -= 1
        self.note(f"slot for line {slot.line:#x} was not made")
        if run:
            self._run(record)
        else:
            self._advance(record, self.cycle)

    def _slot_event(self, record, hid, cycle, settled=False):
        """The slot that an event with a slot home txn_id belongs to, or None to hold it."""
        slot = record.hids.get(hid)
        if slot is not None and not slot.retired:
            return slot
        self._advance(record, self.cycle)
        active = record.active
        if active is not None and active.is_slot and not active.retired:
            self._bind(active, hid, cycle)
            return active
        slot = next((txn for txn in record.chain if txn.is_slot), None)
        if slot is None:
            if not settled and self._settle_masks(record.line, cycle):
                return self._slot_event(record, hid, cycle, settled=True)
            return None
        if active is not None and not active.retired and slot.ambiguous_with is active:
            self._replay_behind(record, slot)
            self._advance(record, self.cycle)
            if record.active is slot:
                self._bind(slot, hid, cycle)
                return slot
            return None
        if active is not None and not active.retired:
            self.fail(f"slot {hid:#04x} acts on line {record.line:#x} before {active.describe()} retired")
        return None

    def _place_before_eviction(self, record, slot, head, cycle):
        """The waiter at the head of the chain has acted while the line's
        slot has sent nothing, so the waiter looked the line up ahead of the
        eviction, or the eviction took another line. Its lookup joins the
        set's kept lookups, and an order of them is taken in which it finds
        the line, keeping every slot that has acted and every other lookup's
        hit or miss. The slot then follows the waiter, or is not made."""
        index = self.filter.set_index(record.line)
        pending = self.unsettled.get(index)
        if pending is None:
            return False
        entry = slot.victim_entry
        decision = decide(head.kind, head.requester, entry)
        floor = self._earliest_lookup(record, head)
        previous = slot.follows
        if previous is not None and previous.retired and not previous.is_io:
            floor = max(floor, previous.retire_cycle + 1)
        masks = self._masks_for(head) if decision.allocate else [None]
        step = {"txn": head, "line": record.line, "after": decision.after, "allocate": decision.allocate,
                "masks": masks, "choice": 0, "slot": None, "hit": True, "ceiling": cycle, "floor": floor}
        head.looked_up = True
        kept_floor = getattr(head, "lookup_floor", None)
        head.lookup_floor = floor
        steps = pending["steps"] + [step]
        acted = self._acted_slots(pending["steps"])

        def goal(row, victims):
            evictions = collections.Counter(victim[0] for victim in victims if victim is not None)
            return all(evictions[victim_line] >= count for victim_line, count in acted.items())

        found = self._search_rows(pending, steps, goal)
        if found is None:
            head.lookup_floor = kept_floor
            return False
        row, trial, victims = found
        self.note(f"{head.describe()} looked the line up ahead of its eviction")

        # the waiter takes the line ahead of the slot
        record.active = None
        slot.state = "waiting"
        slot.follows = head
        slot.ambiguous_with = None
        slot.alternative_victim = None
        if slot in self.serial[record.line]:
            self.serial[record.line].remove(slot)
        record.chain.remove(head)
        if slot in record.chain:
            record.chain.remove(slot)
        record.chain.appendleft(slot)
        if head.fate is None:
            head.fate = "accepted"
            self._run_order()
        record.active = head
        head.state = "active"
        head.before = entry.copy()
        head.decision = decision
        if decision.snoop is not None:
            head.answers = {c: PENDING for c in bits(decision.targets)}
        head.memory_wanted = decision.memory_read == MEM_NOW
        self.serial[record.line].append(head)
        self._emit("active", self.cycle, head)

        self._adopt_order(pending, row, trial, victims, record.line, self.cycle)
        self._fold_lookups(pending, index)
        return True

    def _replay_behind(self, record, slot):
        """The lookup of the active transaction came after the eviction, so it
        writes nothing and is made again behind the slot."""
        active = record.active
        self.note(f"{active.describe()} replays behind the slot")
        self._forget_lookup(active, slot)
        slot.victim_entry = slot.alternative_victim
        slot.ambiguous_with = None
        slot.follows = None
        self.serial[record.line].remove(active)
        active.state = "waiting"
        active.decision = None
        active.answers = {}
        active.memory_wanted = False
        record.active = None
        record.chain.remove(slot)
        record.chain.appendleft(active)
        record.chain.appendleft(slot)

    def _forget_lookup(self, txn, slot):
        """A lookup that came behind the eviction of its own line wrote
        nothing, so it leaves the set's kept lookups together with any slot
        it made. The others are then taken in an order that still makes this
        slot and every slot that has acted."""
        index = self.filter.set_index(txn.line)
        pending = self.unsettled.get(index)
        if pending is None:
            return
        own = [step for step in pending["steps"] if step["txn"] is txn]
        if not own:
            return
        pending["steps"] = [step for step in pending["steps"] if step["txn"] is not txn]
        for step in own:
            if step["slot"] is not None and not step["slot"].retired and not self._slot_acted(step["slot"]):
                self._drop_slot(step["slot"], run=False)
        wanted = self._acted_slots(pending["steps"])
        if not self._slot_acted(slot):
            wanted[slot.line] += 1

        def goal(row, victims):
            evictions = collections.Counter(victim[0] for victim in victims if victim is not None)
            return all(evictions[victim_line] >= count for victim_line, count in wanted.items())

        found = self._search_rows(pending, pending["steps"], goal)
        if found is not None:
            row, trial, victims = found
            self._adopt_order(pending, row, trial, victims, txn.line, self.cycle)

    def _check_reuse(self, previous, txn):
        """A home txn_id goes to a new transaction only after the last one retired."""
        first = txn.bound_cycle
        if first <= previous.last_event:
            self.fail(f"home txn_id {txn.hid:#04x} named for {txn.describe()} at {first}, before "
                      f"{previous.describe()} had its last event at {previous.last_event}")

    def _finish_standin(self, wb, cycle):
        wb.retired = True
        wb.retire_cycle = cycle
        wb.free_low = wb.free_high = max(cycle, wb.last_event)

    # event handlers; each returns False to hold the line's queue

    def _on_req(self, record, cycle, txn):
        if txn.fate == "refused":
            return True
        if txn.fate != "forced":
            record.chain.append(txn)
        if txn.kind == Kind.WRITE_BACK:
            self._classify_writeback(record, txn, cycle)
        self._duplicate_check(record, txn)
        return True

    def _duplicate_check(self, record, txn):
        if txn.is_io or txn.kind == Kind.WRITE_BACK:
            return
        for other in [record.active] + list(record.chain):
            if other is None or other is txn or other.requester != txn.requester or other.retired:
                continue
            if other.fate in ("refused", "forced"):
                continue
            if not getattr(other, "answered", False) and not other.owner_delivered:
                self.note(f"duplicate request {txn.describe()} behind {other.describe()}")

    def _crossing_writebacks(self, txn, cluster):
        return [wb for wb in self.by_key_all(cluster)
                if getattr(wb, "maybe_forced", None) is txn and wb.fate in (None, "forced")]

    def by_key_all(self, cluster):
        return [t for (c, _), entries in self.by_key.items() if c == cluster for t in entries]

    def _outstanding_invalidate(self, record, cluster):
        for txn in [record.active] + [t for t in record.chain if t.is_slot]:
            if txn is None or txn.retired or txn.decision is None:
                continue
            if txn.decision.snoop == Snoop.INVALIDATE and txn.answers.get(cluster, 0) is PENDING:
                return txn
        return None

    def _classify_writeback(self, record, wb, cycle):
        """A WriteBack that meets a dispatched Invalidate to its source is that
        Invalidate's answer; one that arrives before the dispatch waits in the
        chain, unless the two cross inside ingress."""
        c = wb.requester
        target = self._outstanding_invalidate(record, c)
        if target is None:
            return
        dispatched = target.snooped >> c & 1 or any(
            msg.opcode == Snoop.INVALIDATE and msg.targets >> c & 1 for _, msg in record.presented)
        if dispatched:
            target.answers[c] = FORCED
            target.touch(cycle)
            wb.forced_for = target
            if wb in record.chain:
                record.chain.remove(wb)
        else:
            wb.crossing = target

    def _on_presented(self, record, cycle, msg):
        record.presented.append((cycle, msg))
        if msg.opcode == Snoop.INVALIDATE:
            for c in bits(msg.targets):
                self._forced_by_snoop(record, c, cycle)
        return True

    def _on_snp(self, record, cycle, payload):
        msg, presented = payload
        late = self._late_invalidate(record, msg)
        if late is not None:
            late.forced_unsent = getattr(late, "forced_unsent", 0) & ~msg.targets
            late.snooped |= msg.targets
            record.presented = [(c, m) for c, m in record.presented if m != msg]
            self._emit("snp", cycle, (late, msg))
            return True
        if msg.txn_id >= SLOT_BASE:
            txn = self._slot_event(record, msg.txn_id, cycle)
        else:
            txn = self._current(record, ("snp", cycle, payload))
        if txn is None:
            return False
        d = txn.decision
        if d is None or d.snoop is None or int(d.snoop) != msg.opcode:
            self.fail(f"SNP opcode {msg.opcode} targets {msg.targets:#06x} for {txn.describe()}, expected "
                      f"{d.describe() if d else 'no decision yet'}")
        self._bind(txn, msg.txn_id, cycle)
        if txn.ambiguous_with is None:
            self._settle_slot_behind(record, txn)
        extra = msg.targets & ~d.targets
        again = msg.targets & txn.snooped
        if not msg.targets or extra or again:
            self.fail(f"SNP targets {msg.targets:#06x} for {txn.describe()}: expected a part of {d.targets:#06x}"
                      f" not yet snooped ({txn.snooped:#06x})")
        for c in bits(msg.targets):
            if txn.answers.get(c) is PENDING or self._crossed_presented(txn, c, presented):
                continue
            self.fail(f"SNP to {c} for {txn.describe()} after its answer {txn.answers.get(c)}")
        if msg.opcode != Snoop.INVALIDATE:
            if bool(msg.fwd_home) != d.fwd_home:
                self.fail(f"forward for {txn.describe()} with fwd_home {msg.fwd_home}")
            if not msg.fwd_home and (msg.fwd_cluster != txn.requester or msg.fwd_txn_id != txn.txn_id):
                self.fail(f"forward for {txn.describe()} names cluster {msg.fwd_cluster} txn {msg.fwd_txn_id:#x}")
        unsent = getattr(txn, "forced_unsent", 0) & ~msg.targets
        if unsent:
            self.fail(f"SNP {msg.targets:#06x} of {txn.describe()} leaves out {unsent:#06x}, "
                      f"whose WriteBack was pulled as forced")
        txn.forced_unsent = 0
        txn.snooped |= msg.targets
        txn.snoop_cycle = cycle
        txn.snoop_presented = presented
        if txn.first_presented is None:
            txn.first_presented = presented
        txn.outputs += 1
        if txn.first_output is None:
            txn.first_output = cycle
        txn.touch(cycle)
        record.presented = [(c, m) for c, m in record.presented if m != msg]
        if msg.opcode == Snoop.INVALIDATE:
            for c in bits(msg.targets):
                self._forced_by_snoop(record, c, presented)
        self._emit("snp", cycle, (txn, msg))
        return True

    def _late_invalidate(self, record, msg):
        """The retired transaction or slot whose Invalidate is only now taken
        on SNP. Each target it names answered with a forced WriteBack whose
        WbPull left first, so the transaction could retire while the
        Invalidate waited for snp_ready (interface, WriteBack classification)."""
        if msg.opcode != Snoop.INVALIDATE:
            return None
        for txn in self.hid_users.get(msg.txn_id, ()):
            if txn.line != record.line or not txn.retired or msg.targets & txn.snooped:
                continue
            if all(txn.answers.get(c) == FORCED for c in bits(msg.targets)):
                return txn
        return None

    def _crossed_presented(self, txn, cluster, presented):
        """A WriteBack that arrived while this Invalidate waited on SNP, or
        that crossed its dispatch, is already its forced answer, and the
        cluster drops the Invalidate."""
        if txn.answers.get(cluster) != FORCED:
            return False
        return any(wb.kind == Kind.WRITE_BACK and wb.line == txn.line and wb.fate != "refused"
                   and (wb.cycle >= presented or wb.forced_for is txn)
                   for wb in self.by_key_all(cluster))

    @staticmethod
    def _first_presented(record, txn):
        if txn.first_presented is not None:
            return txn.first_presented
        cycles = [cycle for cycle, msg in record.presented if txn.hid is not None and msg.txn_id == txn.hid]
        return min(cycles, default=None)

    @staticmethod
    def _invalidate_presented(record, txn, cluster):
        return any(msg.opcode == Snoop.INVALIDATE and msg.targets >> cluster & 1 and msg.txn_id == txn.hid
                   for _, msg in record.presented)

    def _settle_slot_behind(self, record, txn):
        for other in record.chain:
            if other.is_slot and other.ambiguous_with is txn:
                other.ambiguous_with = None

    def _forced_by_snoop(self, record, cluster, presented):
        """A WriteBack waiting for the Invalidate now presented to its source
        was either refused (its re-send will answer) or is the forced answer,
        however long before the presentation it moved on REQ (interface,
        WriteBack classification)."""
        for wb in list(record.chain):
            target = getattr(wb, "crossing", None)
            if wb.kind != Kind.WRITE_BACK or wb.requester != cluster or target is None:
                continue
            record.chain.remove(wb)
            wb.maybe_forced = target
            if wb.fate == "accepted":
                self.fail(f"{wb.describe()} was taken as voluntary although the Invalidate of "
                          f"{target.describe()} presented at {presented} names {cluster}")

    def _bind(self, txn, hid, cycle=None):
        if hid == NO_HID:
            return
        if txn.hid is None:
            record = self._line(txn.line)
            holder = record.hids.get(hid)
            if holder is not None and holder is not txn and not holder.retired:
                self.fail(f"home txn_id {hid:#04x} used by {txn.describe()} while {holder.describe()} holds it")
            txn.hid = hid
            txn.bound_cycle = self.cycle if cycle is None else cycle
            record.hids[hid] = txn
            users = self.hid_users.setdefault(hid, [])
            users.append(txn)
            users.sort(key=lambda t: t.bound_cycle)
            del users[:-4]
            index = users.index(txn) if txn in users else -1
            if index > 0 and users[index - 1].retired:
                self._check_reuse(users[index - 1], txn)
            if 0 <= index < len(users) - 1 and txn.retired:
                self._check_reuse(txn, users[index + 1])
            if hid >= SLOT_BASE and not txn.is_slot:
                self.fail(f"slot home txn_id {hid:#04x} on {txn.describe()}")
            if hid < SLOT_BASE and (txn.is_slot or hid >= self.build.trackers):
                self.fail(f"home txn_id {hid:#04x} on {txn.describe()} is out of range")
        elif txn.hid != hid:
            self.fail(f"{txn.describe()} seen with home txn_id {hid:#04x}")

    def _on_rsp_out(self, record, cycle, payload):
        msg, txn = payload
        if msg.opcode == 4:
            return self._on_wbpull(record, cycle, msg, txn)
        current = self._current(record, ("rsp_out", cycle, payload))
        if current is None:
            return False
        if current is not txn:
            self.fail(f"RSP out {msg} for {txn.describe()} while {current.describe()} holds the line")
        d = txn.decision
        expected = {2: Grant.GRANT_M, 3: Grant.NACK, 5: Grant.COMP}[msg.opcode]
        if d.grant != expected:
            self.fail(f"RSP out opcode {msg.opcode} for {txn.describe()}, expected {d.describe()}")
        self._grant_ready(txn)
        if expected == Grant.GRANT_M:
            self._bind(txn, msg.home_txn_id, cycle)
            if msg.home_txn_id == NO_HID:
                self.fail(f"GrantM for {txn.describe()} without a home txn_id")
            txn.compack_wanted = True
        elif msg.home_txn_id != NO_HID:
            self.fail(f"{expected.name} for {txn.describe()} carries home txn_id {msg.home_txn_id:#x}")
        if msg.inv_valid:
            self.fail(f"{expected.name} with inv_valid set")
        self._granted(txn, cycle)
        self._try_retire(record, txn, cycle)
        return True

    def _on_wbpull(self, record, cycle, msg, wb):
        c = wb.requester
        if msg.inv_valid:
            target = (getattr(wb, "forced_for", None) or getattr(wb, "assumed_forced", None)
                      or getattr(wb, "maybe_forced", None))
            if target is not None and not target.retired and target.decision is None:
                # its lookup was made again behind a slot, so the Invalidate it answers is the slot's
                target = None
            if target is None:
                target = record.hids.get(msg.inv_txn_id)
                if target is not None and target.retired:
                    target = None
            if target is None:
                target = self._outstanding_invalidate(record, c)
            if target is None and (record.active is None or record.active.retired):
                # the WbPull may leave before the Invalidate it names is on SNP, so it can be
                # the first output of the line's next transaction
                self._current(record, ("rsp_out", cycle, (msg, wb)))
                target = self._outstanding_invalidate(record, c)
            if target is not None and target.hid is None and (msg.inv_txn_id >= SLOT_BASE) == target.is_slot:
                self._bind(target, msg.inv_txn_id, cycle)
            if target is None:
                return False
            if target.hid != msg.inv_txn_id:
                self.fail(f"WbPull for {wb.describe()} names Invalidate {msg.inv_txn_id:#x}, "
                          f"held by {target.describe()}")
            already = target.answers.get(c, 0) == FORCED and (
                getattr(wb, "forced_for", None) is target or getattr(wb, "assumed_forced", None) is target)
            sent = target.snooped >> c & 1 or self._invalidate_presented(record, target, c)
            d = target.decision
            queued = d is not None and d.snoop == Snoop.INVALIDATE and d.targets >> c & 1
            if not already and (target.answers.get(c, 0) is not PENDING or not (sent or queued)):
                self.fail(f"forced {wb.describe()} answers {target.describe()}, which has no Invalidate outstanding to {c}")
            if not already and not sent:
                target.forced_unsent = getattr(target, "forced_unsent", 0) | 1 << c
            floor = getattr(target, "lookup_floor", None)
            if not target.is_slot and floor is not None and wb.cycle + ACCEPT_DELAY <= floor:
                self.fail(f"forced {wb.describe()} moved on REQ at {wb.cycle}, before {target.describe()} could look "
                          f"the line up (not before {floor}), so it was voluntary and had to stand in")
            target.answers[c] = FORCED
            target.touch(wb.cycle)
            wb.forced_for = target
            if wb in record.chain:
                record.chain.remove(wb)
            self._expect_wb_data(target, c, msg.home_txn_id, True, cycle)
            wb.retired = True
            self._emit("forced", cycle, (wb, target))
            self._try_retire(record, target, cycle)
            return True
        if SLOT_BASE <= msg.home_txn_id < NO_HID:
            return self._slot_standin(record, cycle, msg, wb)
        current = self._current(record, ("rsp_out", cycle, (msg, wb)))
        if current is wb:
            d = wb.decision
            if d.grant == Grant.WB_PULL_OWN:
                self._bind(wb, msg.home_txn_id, cycle)
                if msg.home_txn_id == NO_HID:
                    self.fail(f"WbPull for {wb.describe()} on {d.before} names discard; the line must be pulled")
                wb.awaiting[c] = "writeback"
            else:
                if msg.home_txn_id != NO_HID:
                    self.fail(f"WbPull for stale {wb.describe()} on {d.before} names {msg.home_txn_id:#x}, not discard")
            self._granted(wb, cycle)
            self._try_retire(record, wb, cycle)
            return True
        target = current
        if target is None or target.decision is None or wb not in record.chain:
            if target is None and wb in record.chain:
                return False
            self.fail(f"WbPull for {wb.describe()} with no transaction it can stand in for")
        if target.answers.get(c, 0) is not PENDING or target.snooped >> c & 1:
            slot = next((t for t in record.chain if t.is_slot and t.answers.get(c, 0) is PENDING), None)
            if slot is None:
                self.fail(f"WbPull for {wb.describe()} while {target.describe()} needs no answer from {c}")
            target = slot
        return self._stand_in(record, cycle, msg, wb, target)

    def _slot_standin(self, record, cycle, msg, wb):
        """A WbPull without inv_valid whose data goes to a slot: the WriteBack
        waits in the chain and stands in for that slot's Invalidate, so its
        own lookup, if the model made one, came behind the eviction."""
        slot = self._slot_event(record, msg.home_txn_id, cycle)
        if slot is None:
            return False
        if wb not in record.chain or slot.decision is None or slot.answers.get(wb.requester, 0) is not PENDING:
            self.fail(f"WbPull for {wb.describe()} names slot {msg.home_txn_id:#04x}, which it cannot stand in for")
        return self._stand_in(record, cycle, msg, wb, slot)

    def _stand_in(self, record, cycle, msg, wb, target):
        c = wb.requester
        presented = self._first_presented(record, target)
        if presented is not None and wb.cycle + CROSSING >= presented:
            self.fail(f"{wb.describe()} moved on REQ {presented - wb.cycle} cycles before the snoop of "
                      f"{target.describe()} was presented and stood in for it")
        target.answers[c] = STAND_IN
        wb.pulled_by = target
        self._emit("standin", cycle, (wb, target))
        self._expect_wb_data(target, c, msg.home_txn_id, False, cycle)
        self._try_retire(record, target, cycle)
        return True

    def _expect_wb_data(self, target, c, home, forced, cycle):
        d = target.decision
        used = d.before.state == DirState.E and d.before.owner == c
        full_write = target.kind == Kind.WRITE_UNIQUE and target.io is not None and target.io.mask == (1 << 64) - 1
        if home == NO_HID:
            if used and not full_write:
                self.fail(f"WbPull from {c} for {target.describe()} names discard, but {c} is the recorded owner")
            return
        if not used:
            self.fail(f"WbPull from {c} for {target.describe()} pulls the data of a cluster recorded only as sharer")
        self._bind(target, home, cycle)
        target.awaiting[c] = "forced" if forced else "stand-in"

    def _grant_ready(self, txn):
        for c in txn.pending_answers():
            for wb in self._crossing_writebacks(txn, c):
                txn.answers[c] = FORCED
                wb.assumed_forced = txn
                break
        pending = txn.pending_answers()
        if pending:
            self.fail(f"grant for {txn.describe()} before the answers of {pending}")

    def _granted(self, txn, cycle):
        if txn.granted:
            self.fail(f"second grant or completion for {txn.describe()}")
        txn.granted = True
        txn.grant_cycle = cycle
        txn.outputs += 1
        if txn.first_output is None:
            txn.first_output = cycle
        txn.touch(cycle)
        self._settle_slot_behind(self._line(txn.line), txn)
        self._emit("grant", cycle, txn)

    def _on_dat_out(self, record, cycle, payload):
        msg, txn = payload
        current = self._current(record, ("dat_out", cycle, payload))
        if current is None:
            return False
        if current is not txn:
            self.fail(f"DAT out to {msg.dst} txn {msg.txn_id:#x} for {txn.describe()} while "
                      f"{current.describe()} holds the line")
        self._grant_ready(txn)
        grant, data, error = self._expected_data_grant(txn)
        names = {0: Grant.DATA_S, 1: Grant.DATA_E, 2: Grant.ATOMIC_DATA}
        if names.get(msg.opcode) != grant:
            self.fail(f"DAT out opcode {msg.opcode} for {txn.describe()}, expected {grant.name if grant else None}")
        if bool(msg.error) != error:
            self.fail(f"DAT out for {txn.describe()} has error {msg.error}, expected {int(error)}")
        if not error and msg.data != data:
            self.fail(f"DAT out data for {txn.describe()}: {msg.data:#x}, expected {data:#x}")
        if grant == Grant.ATOMIC_DATA:
            if msg.home_txn_id != NO_HID:
                self.fail(f"AtomicData carries home txn_id {msg.home_txn_id:#x}")
        else:
            if msg.home_txn_id == NO_HID:
                self.fail(f"{grant.name} for {txn.describe()} without a home txn_id")
            self._bind(txn, msg.home_txn_id, cycle)
            txn.compack_wanted = True
        self._granted(txn, cycle)
        self._try_retire(record, txn, cycle)
        return True

    def _source(self, txn):
        """(data, error) the transaction's grant or write is made from, None while unknown."""
        d = txn.decision
        owner = d.owner
        if owner is not None and owner in txn.arrived and txn.answers.get(owner) in (FORCED, STAND_IN, FWD_DIRTY,
                                                                                    FWD_CLEAN):
            return txn.arrived[owner], False
        if txn.memory_data is not None:
            return txn.memory_data, txn.memory_error
        return None

    def _expected_data_grant(self, txn):
        d = txn.decision
        if txn.kind == Kind.ATOMIC:
            source = self._source(txn)
            if source is None:
                self.fail(f"AtomicData for {txn.describe()} before its line arrived")
            data, error = source
            op, size, operand = txn.amo
            old, _ = atomic_apply(data, txn.addr, op, size, operand)
            return Grant.ATOMIC_DATA, old, error
        grant = d.grant
        if d.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE):
            answer = txn.answers.get(d.owner)
            if answer == FWD_MISS:
                grant = d.grant_on_miss
            elif answer == STAND_IN:
                grant = Grant.DATA_S if txn.kind == Kind.READ_SHARED else Grant.DATA_E
                if d.owner not in txn.arrived:
                    self.fail(f"{grant.name} for {txn.describe()} before the pulled WriteBack data arrived")
                return grant, txn.arrived[d.owner], False
            else:
                self.fail(f"home sends data for {txn.describe()} after the owner answered {answer}")
        if grant not in (Grant.DATA_S, Grant.DATA_E):
            self.fail(f"data grant for {txn.describe()}, expected {d.describe()}")
        if txn.memory_data is None:
            self.fail(f"{grant.name} for {txn.describe()} before its memory data arrived")
        return grant, txn.memory_data, txn.memory_error

    def _named_txn(self, record, channel, cycle, msg):
        """The transaction that a RSP in or DAT in message names by home
        txn_id, or None while the line's events cannot place it yet."""
        txn = record.hids.get(msg.txn_id)
        if txn is not None and txn.line == record.line:
            return txn
        if msg.txn_id >= SLOT_BASE:
            return self._slot_event(record, msg.txn_id, cycle)
        current = self._current(record, (channel, cycle, msg))
        if current is None or current.hid not in (None, msg.txn_id):
            return None
        self._bind(current, msg.txn_id, cycle)
        return current

    def _on_rsp_in(self, record, cycle, msg):
        txn = self._named_txn(record, "rsp_in", cycle, msg)
        if txn is None:
            return False
        c = msg.src
        txn.touch(cycle)
        txn.last_input = cycle
        if msg.opcode == 4:
            if txn.requester != c or txn.kind not in (Kind.READ_SHARED, Kind.READ_EXCLUSIVE, Kind.UPGRADE):
                self.fail(f"CompAck from {c} for {txn.describe()}")
            if not (txn.granted or txn.snooped) or txn.compack:
                self.fail(f"CompAck from {c} for {txn.describe()} before a grant or twice")
            txn.compack = True
            txn.compack_wanted = True
            self._try_retire(record, txn, cycle)
            return True
        answer = {0: INV_ACK, 1: FWD_CLEAN, 2: FWD_DIRTY, 3: FWD_MISS}[msg.opcode]
        d = txn.decision
        if txn.answers.get(c, 0) is not PENDING or not txn.snooped >> c & 1:
            self.fail(f"{answer} from {c} for {txn.describe()}, which awaits no answer from it")
        is_forward = d.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE)
        if is_forward == (answer == INV_ACK):
            self.fail(f"{answer} from {c} answers a {d.snoop.name} of {txn.describe()}")
        txn.answers[c] = answer
        if answer == INV_ACK and txn.kind == Kind.ATOMIC and d.owner == c:
            txn.memory_wanted = True
        if answer == FWD_MISS:
            txn.memory_wanted = True
        if answer in (FWD_CLEAN, FWD_DIRTY):
            if d.fwd_home:
                txn.awaiting[c] = "forward data"
            else:
                txn.owner_delivered = True
                txn.compack_wanted = True
                if answer == FWD_DIRTY and d.snoop == Snoop.FWD_SHARED:
                    txn.awaiting[c] = "home copy"
                elif c in txn.arrived:
                    self.fail(f"home copy from {c} for {txn.describe()} after a {answer}")
        self._try_retire(record, txn, cycle)
        return True

    def _on_dat_in(self, record, cycle, msg):
        txn = self._named_txn(record, "dat_in", cycle, msg)
        if txn is None:
            return False
        c = msg.src
        if c in txn.arrived:
            self.fail(f"second data from {c} for {txn.describe()}")
        d = txn.decision
        forward_home = d is not None and d.snoop == Snoop.FWD_SHARED and d.owner == c
        if c not in txn.awaiting and not forward_home:
            self.fail(f"DAT in from {c} for {txn.describe()}, which awaits no data from it")
        txn.arrived[c] = msg.data
        txn.touch(cycle)
        txn.last_input = cycle
        self._emit("dat_in", cycle, (txn, msg))
        self._try_retire(record, txn, cycle)
        return True

    def _on_ar(self, record, cycle, axi_id):
        txn = self._current(record, ("ar", cycle, axi_id))
        if txn is None:
            return False
        if record.write_outstanding is not None:
            self.fail(f"memory read of line {record.line:#x} while a write to it is outstanding")
        if not txn.memory_wanted or txn.memory_issued:
            self.fail(f"memory read for {txn.describe()}, which {'already read' if txn.memory_issued else 'needs none now'}")
        txn.memory_issued = True
        txn.outputs += 1
        if txn.first_output is None:
            txn.first_output = cycle
        txn.touch(cycle)
        return True

    def _on_r(self, record, cycle, payload):
        data, resp = payload
        txn = record.active
        if txn is None or not txn.memory_issued or txn.memory_data is not None:
            self.fail(f"memory R for line {record.line:#x} with no read of it outstanding")
        error = resp != OKAY or record.line in self.poison
        if resp == OKAY and data != self.memory[record.line]:
            self.fail(f"memory returned {data:#x} for line {record.line:#x}, expected {self.memory[record.line]:#x}; "
                      f"a read passed a write")
        txn.memory_data = data
        txn.memory_error = error
        txn.touch(cycle)
        txn.last_input = cycle
        self._try_retire(record, txn, cycle)
        return True

    def _on_write(self, record, cycle, payload):
        data, strobe, _ = payload
        if not record.writes:
            active = self._current(record, ("write", cycle, payload))
            if active is not None and not active.retired:
                self._try_retire(record, active, cycle)
            if not record.writes:
                if active is None and (record.chain or record.io_pending):
                    return False
                self.fail(f"memory write to line {record.line:#x} that no transaction makes")
        if record.write_outstanding is not None:
            self.fail(f"second write to line {record.line:#x} before the B of the first")
        txn, want_data, want_strobe = record.writes.popleft()
        if strobe != want_strobe:
            self.fail(f"memory write strobes {strobe:#x} for {txn.describe()}, expected {want_strobe:#x}")
        mask = 0
        for byte in range(64):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        if data & mask != want_data & mask:
            self.fail(f"memory write data for {txn.describe()}: {data & mask:#x}, expected {want_data & mask:#x}")
        previous = self.memory[record.line]
        self.memory[record.line] = (previous & ~mask) | (data & mask)
        record.write_outstanding = (previous, strobe == FULL_STROBE, txn)
        txn.write_cycle = cycle
        if txn.retired and getattr(txn, "free_high", 0) is None:
            txn.free_high = cycle
        self._emit("write", cycle, (txn, data, strobe))
        return True

    def _on_b(self, record, cycle, resp):
        if record.write_outstanding is None:
            self.fail(f"memory B for line {record.line:#x} with no write outstanding")
        previous, full, txn = record.write_outstanding
        record.write_outstanding = None
        txn.write_done = True
        txn.write_done_cycle = cycle
        if txn.io is not None and self.io_checks and not self.in_trial:
            self._io_check_ready()
        if resp != OKAY:
            self.memory[record.line] = previous
            if record.line not in self.poison:
                if len(self.poison) < POISON_ENTRIES:
                    self.poison.append(record.line)
                else:
                    self.counts["poison_lost"] += 1
            txn.io_error = True
        elif full and record.line in self.poison:
            self.poison.remove(record.line)
        return True

    # writes and retirement

    def _queue_write(self, txn, data, strobe=FULL_STROBE):
        record = self._line(txn.line)
        record.writes.append((txn, data & LINE_MASK, strobe))
        txn.write_known = True

    def _write_plan(self, txn):
        """Creates the expected memory write once its data is known. Returns
        False while the transaction still waits for it."""
        if txn.write_known:
            return True
        d = txn.decision
        kind = txn.kind
        if kind == Kind.BACK_INVALIDATE:
            owner = d.owner
            if owner is not None and owner in txn.arrived:
                self._queue_write(txn, txn.arrived[owner])
            elif owner is not None and owner in txn.awaiting:
                return False
            txn.write_known = True
            return True
        if kind == Kind.WRITE_BACK:
            if d.grant == Grant.WB_PULL_OWN:
                if txn.requester not in txn.arrived:
                    return False
                self._queue_write(txn, txn.arrived[txn.requester])
            txn.write_known = True
            return True
        if kind in (Kind.READ_SHARED, Kind.READ_ONCE) and d.snoop == Snoop.FWD_SHARED:
            answer = txn.answers.get(d.owner)
            if answer is PENDING:
                return False
            if answer in (FWD_DIRTY, STAND_IN):
                if d.owner not in txn.arrived:
                    return False
                self._queue_write(txn, txn.arrived[d.owner])
            txn.write_known = True
            return True
        if kind == Kind.ATOMIC:
            if txn.pending_answers():
                return False
            source = self._source(txn)
            if source is None:
                return False
            data, error = source
            if not error:
                op, size, operand = txn.amo
                _, new = atomic_apply(data, txn.addr, op, size, operand)
                self._queue_write(txn, new)
                txn.atomic_new = new
            txn.write_known = True
            return True
        if kind == Kind.WRITE_UNIQUE:
            if txn.pending_answers():
                return False
            request = txn.io
            owner = d.owner
            if request.mask == FULL_STROBE:
                self._queue_write(txn, request.data)
            elif owner is not None and txn.answers.get(owner) in (FORCED, STAND_IN):
                if owner not in txn.arrived:
                    return False
                merged = self._merge(txn.arrived[owner], request.data, request.mask)
                self._queue_write(txn, merged)
            else:
                self._queue_write(txn, request.data, request.mask)
            txn.write_known = True
            return True
        txn.write_known = True
        return True

    @staticmethod
    def _merge(base, data, byte_mask):
        mask = 0
        for byte in range(64):
            if byte_mask >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return (base & ~mask) | (data & mask)

    def _try_retire(self, record, txn, cycle):
        if txn.retired or txn.state != "active" or txn.decision is None:
            return
        d = txn.decision
        if txn.pending_answers():
            return
        if any(c not in txn.arrived for c in txn.awaiting):
            return
        if txn.memory_wanted and txn.memory_data is None:
            return
        if not self._write_plan(txn):
            return
        kind = txn.kind
        if kind in (Kind.READ_SHARED, Kind.READ_EXCLUSIVE):
            if not (txn.granted or txn.owner_delivered):
                return
            if not txn.compack:
                return
        elif kind == Kind.UPGRADE:
            if not txn.granted or (d.grant == Grant.GRANT_M and not txn.compack):
                return
        elif kind in (Kind.WRITE_BACK, Kind.CLEAN_EVICT, Kind.ATOMIC):
            if not txn.granted:
                return
        elif kind == Kind.READ_ONCE:
            source = self._source(txn)
            if source is None:
                return
            txn.io_data, txn.io_error = source
        elif kind == Kind.WRITE_UNIQUE:
            txn.io_error = False
        self._retire(record, txn, cycle)

    def _retire(self, record, txn, cycle):
        # a later lookup of the line comes after a grant that its CompAck
        # answered, after an AtomicData, and after every message that the
        # transaction received, because it retires only once it has sent its
        # grant and has them. Other grants may still wait for RSP out after
        # retirement, and I/O requests are placed in the line's order late
        if not txn.is_io:
            floor = getattr(txn, "last_input", 0)
            if (txn.compack_wanted or txn.kind == Kind.ATOMIC) and txn.grant_cycle is not None:
                floor = max(floor, txn.grant_cycle)
            self.last_grant[record.line] = max(self.last_grant.get(record.line, 0), floor)
        txn.retired = True
        txn.state = "retired"
        txn.retire_cycle = cycle
        users = self.hid_users.get(txn.hid, []) if txn.hid is not None else []
        if txn in users and users.index(txn) < len(users) - 1:
            self._check_reuse(txn, users[users.index(txn) + 1])
        self._forget(txn)
        pending_write = any(entry[0] is txn for entry in record.writes)
        txn.free_low = txn.last_event
        txn.free_high = None if pending_write else txn.last_event
        self.retired.append(txn)
        self.note(f"retired {txn.describe()}")
        self._emit("retire", cycle, txn)
        if txn.is_slot:
            self.slots_busy -= 1
            self._wake_replays(cycle)
        record.active = None
        self._advance(record, cycle)
        if txn.io is not None and self.io_checks and not self.in_trial:
            self._io_check_ready()

    def _wake_replays(self, cycle):
        while self.replays and self.slots_busy < SLOTS:
            txn = self.replays.popleft()
            record = self._line(txn.line)
            record.active = None
            self._activate(record, txn, cycle)
            self._run(record)

    # end of test

    def drain_report(self):
        """Everything still open; empty when the slice is idle and consistent."""
        problems = []
        for record in self.lines.values():
            if record.queue:
                problems.append(f"line {record.line:#x}: {len(record.queue)} events not placed, first "
                                f"{record.queue[0][0]} at {record.queue[0][1]}")
            if record.active is not None and not record.active.retired:
                txn = record.active
                problems.append(f"line {record.line:#x}: {txn.describe()} active, answers {txn.answers}, "
                                f"granted {txn.granted}, compack {txn.compack}, awaiting {txn.awaiting}, "
                                f"arrived {list(txn.arrived)}")
            for txn in record.chain:
                problems.append(f"line {record.line:#x}: {txn.describe()} still waits ({txn.fate})")
            for request in record.io_pending:
                problems.append(f"line {record.line:#x}: I/O line request id {request.axi_id} never served")
            if record.writes:
                problems.append(f"line {record.line:#x}: {len(record.writes)} memory writes never made")
            if record.write_outstanding is not None:
                problems.append(f"line {record.line:#x}: memory write without B")
        for txn in self.order:
            problems.append(f"{txn.describe()} from REQ at {txn.cycle} never decided")
        for kind, cycle, _ in self.io_checks:
            problems.append(f"I/O {'R beat' if kind == 'r' else 'B'} at {cycle} for a line request never served")
        for r, count in self.admission.unanswered_retries().items():
            problems.append(f"cluster {r}: {count} Retries without a CreditGrant")
        credited = self.credited_seen
        for r in range(IO_REQUESTER):
            grants = len(self.admission.grants_sent[r])
            if grants != credited[r]:
                problems.append(f"cluster {r}: {grants} CreditGrants but {credited[r]} credited messages")
        for c, count in self.discards.items():
            if count:
                problems.append(f"cluster {c}: {count} WbPulls naming discard without their data")
        return problems
