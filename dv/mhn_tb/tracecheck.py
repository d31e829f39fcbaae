import collections
from dataclasses import dataclass, field

from .refmodel.directory import DirState, Entry, bits
from .refmodel.protocol import MEM_NOW, MEM_ON_MISS, Grant, Kind, Snoop, decide
from .refmodel.trace import (AGENT_HOME, AGENT_IO, T_ACCEPT, T_BI_ACCEPT, T_DAT_IN, T_IO_BRESP, T_IO_CREDIT,
                             T_IO_DATA, T_IO_READ, T_IO_REFUSAL, T_IO_WRITE, T_MARKER, T_MEM_AR, T_MEM_AW, T_MEM_B,
                             T_MEM_R, T_PAD, T_SNP, snoop_targets, tap_rank)

NO_HID = 0xFF
SLOT_BASE = 0x80
SLOT_OPCODE = 10

REQ_CREDIT_RETURN = 0x06
REQ_WRITE_BACK = 0x03
RSP_INV_ACK, RSP_FWD_CLEAN, RSP_FWD_DIRTY, RSP_FWD_MISS, RSP_COMP_ACK = 0x14, 0x15, 0x16, 0x17, 0x18
OUT_RETRY, OUT_CREDIT, OUT_GRANT_M, OUT_NACK, OUT_WB_PULL, OUT_COMP = 0x20, 0x21, 0x22, 0x23, 0x24, 0x25
OUT_DATA_S, OUT_DATA_E, OUT_ATOMIC_DATA = 0x28, 0x29, 0x2A

GRANT_RECORDS = {
    Grant.DATA_S: OUT_DATA_S,
    Grant.DATA_E: OUT_DATA_E,
    Grant.GRANT_M: OUT_GRANT_M,
    Grant.NACK: OUT_NACK,
    Grant.COMP: OUT_COMP,
    Grant.WB_PULL_OWN: OUT_WB_PULL,
    Grant.WB_PULL_DISCARD: OUT_WB_PULL,
    Grant.ATOMIC_DATA: OUT_ATOMIC_DATA,
    Grant.IO_READ: T_IO_DATA,
}
COPY_GRANTS = (OUT_DATA_S, OUT_DATA_E, OUT_GRANT_M)
ACKS = (RSP_INV_ACK, RSP_FWD_CLEAN, RSP_FWD_DIRTY, RSP_FWD_MISS)
ACCEPT_DELAY = 3


def is_request(record):
    return record.type < 0x10 or record.type in (T_IO_READ, T_IO_WRITE)


def is_rsp_in(record):
    return 0x14 <= record.type <= 0x1B


def is_rsp_out(record):
    return 0x20 <= record.type <= 0x25


def is_dat_out(record):
    return 0x28 <= record.type <= 0x2A


@dataclass
class Step:
    """One transaction of a line's serialization, with the records chained to it."""

    line: int
    time: int
    requester: int
    opcode: int
    txn_id: int
    home_id: int
    accept: object
    request: object = None
    records: list = field(default_factory=list)
    before: Entry = None
    after: Entry = None

    @property
    def is_slot(self):
        return self.opcode == SLOT_OPCODE

    def key(self):
        return (self.requester, self.opcode, NO_HID if self.is_slot else self.txn_id)

    def __str__(self):
        who = "slot" if self.is_slot else f"requester {self.requester}"
        return f"{Kind(self.opcode).name} from {who} txn {self.txn_id:#04x} at t={self.time}"


class TraceCheck:
    """Rebuilds every traced line's serialization from a readout by the three
    passes of the trace-first method, after checking the capture itself.

    `records` are decoded records in buffer order. `complete` says that the
    capture started with every traced line idle and in I and ended after
    the traffic drained, so that every request, snoop and memory access must
    have its answer in the readout. `line_zero` says that the filter passes
    the records that carry line 0 (CreditGrant, and DAT in naming 0xFF).
    `accept_delay` is the cycles from a REQ to its tracker accept record, or
    None when the records come from a model that does not keep it. `status`
    is the reader's status dict."""

    def __init__(self, records, status=None, complete=True, initial=None, line_zero=True, accept_delay=ACCEPT_DELAY):
        self.all_records = list(records)
        self.status = status
        self.complete = complete
        self.line_zero = line_zero
        self.accept_delay = accept_delay
        self.initial = initial or {}
        self.records = [r for r in self.all_records if r.type not in (T_PAD, T_MARKER)]
        self.markers = [r for r in self.all_records if r.type == T_MARKER]
        self.problems = []
        self.order = collections.defaultdict(list)
        self.placed = set()
        self.refused = []
        self.unplaced = []

    def problem(self, text):
        self.problems.append(text)

    def run(self):
        self.check_capture()
        self.pass_order()
        self.pass_chains()
        self.pass_rules()
        return self

    def serialization(self, line):
        return [step.key() for step in self.order.get(line, [])]

    # capture

    def check_capture(self):
        status = self.status or {}
        if status.get("drops"):
            self.problem(f"capture dropped {status['drops']} records")
        if status.get("overflow"):
            self.problem("capture overflow flag is set")
        for marker in self.markers:
            if marker.line:
                self.problem(f"marker {marker} counts {marker.line} dropped records")
        previous = None
        for record in self.all_records:
            targets = snoop_targets(record)
            if targets is None and record.targets:
                self.problem(f"record {record} carries targets {record.targets:#06x}")
            if targets is not None and (not targets or record.dst != (targets & -targets).bit_length() - 1):
                self.problem(f"snoop {record} has destination {record.dst} and targets {targets:#06x}")
            if previous is not None:
                step = (record.time - previous.time) & 0xFFFFFFFF
                if step >= 1 << 31:
                    self.problem(f"record {record} is older than {previous} before it in the buffer")
                elif step == 0 and tap_rank(record) < tap_rank(previous):
                    self.problem(f"record {record} stands after {previous} of the same cycle, "
                                 f"against the tap order")
            previous = record

    # pass one: accept order

    def pass_order(self):
        accepts = sorted((r for r in self.records if r.type in (T_ACCEPT, T_BI_ACCEPT)),
                         key=lambda r: (r.time, r.index))
        requests = [r for r in self.records if is_request(r)]
        slots = []
        for accept in accepts:
            if accept.type == T_BI_ACCEPT:
                slots.append(Step(accept.line, accept.time, AGENT_HOME, SLOT_OPCODE, NO_HID, accept.txn_id, accept))
                continue
            request = None
            for candidate in reversed(requests):
                if id(candidate) in self.placed or candidate.time > accept.time:
                    continue
                if candidate.src == accept.src and candidate.line == accept.line \
                        and candidate.type not in (REQ_CREDIT_RETURN,):
                    delay = self.accept_delay or 0
                    if candidate.time == accept.time - delay or request is None:
                        request = candidate
                    if candidate.time <= accept.time - delay:
                        break
            if request is None:
                self.problem(f"accept {accept} has no request record before it")
                continue
            if self.accept_delay is not None and accept.src != AGENT_IO \
                    and request.time != accept.time - self.accept_delay:
                self.problem(f"accept {accept} stands {accept.time - request.time} cycles after its request "
                             f"{request}, not {self.accept_delay}")
            self.placed.add(id(request))
            self.placed.add(id(accept))
            opcode = request.type if request.type < 0x10 else (8 if request.type == T_IO_READ else 9)
            step = Step(accept.line, accept.time, accept.src, opcode, request.txn_id, accept.txn_id, accept, request)
            step.records = [request, accept]
            self.order[accept.line].append(step)
        for slot in slots:
            self.placed.add(id(slot.accept))
            slot.records = [slot.accept]
        self.slots = slots

    def _place_slot(self, slot):
        """A slot goes behind the transaction whose home txn_id its accept
        carries, or ahead of the line's waiters when it carries 0xFF."""
        entries = self.order[slot.line]
        if slot.home_id == NO_HID:
            position = 0
            for index, step in enumerate(entries):
                if step.is_slot or self._started(step, slot.time):
                    position = index + 1
        else:
            followed = [i for i, step in enumerate(entries) if step.home_id == slot.home_id and step.time <= slot.time]
            if not followed:
                self.problem(f"slot accept {slot.accept} follows home txn_id {slot.home_id:#04x}, which holds no "
                             f"request of line {slot.line:#x}")
                position = len(entries)
            else:
                position = followed[-1] + 1
        entries.insert(position, slot)

    @staticmethod
    def _started(step, time):
        return any(r.time <= time for r in step.records if r is not step.request and r is not step.accept)

    # pass two: chains by txn_id

    def pass_chains(self):
        holders = collections.defaultdict(list)
        by_requester = collections.defaultdict(list)
        for entries in self.order.values():
            for step in entries:
                if step.is_slot:
                    continue
                holders[step.home_id].append(step)
                by_requester[(step.requester, step.request.txn_id)].append(step)
        for steps in list(holders.values()) + list(by_requester.values()):
            steps.sort(key=lambda s: s.time)

        # a memory response goes to the oldest open access of its home txn_id,
        # because the id can be given again before the B of a write returns
        open_accesses = collections.defaultdict(collections.deque)
        for record in self.records:
            if id(record) in self.placed:
                continue
            owner = None
            if record.type in (T_MEM_R, T_MEM_B):
                queue = open_accesses[(record.type, record.txn_id)]
                owner = queue.popleft() if queue else self._holder(holders, record)
            elif record.type in T_SNP or is_rsp_in(record) or record.type in (T_MEM_AR, T_MEM_AW) \
                    or (record.type == T_DAT_IN and record.txn_id != NO_HID):
                owner = self._holder(holders, record)
                if owner is not None and record.type in (T_MEM_AR, T_MEM_AW):
                    open_accesses[(record.type + 1, record.txn_id)].append(owner)
            elif is_rsp_out(record) and record.type not in (OUT_RETRY, OUT_CREDIT) or is_dat_out(record) \
                    or record.type in (T_IO_DATA, T_IO_BRESP):
                owner = self._answered(by_requester, record)
            if owner is not None:
                owner.records.append(record)
                self.placed.add(id(record))
        self._chain_refusals()
        self._chain_writebacks()
        self._check_writebacks()
        for record in self.records:
            if id(record) not in self.placed:
                self.unplaced.append(record)
                self.problem(f"record {record} matches no open request")
        for entries in self.order.values():
            for step in entries:
                step.records.sort(key=lambda r: (r.time, r.index))
        for slot in self.slots:
            slot.records.sort(key=lambda r: (r.time, r.index))
            self._place_slot(slot)

    def _holder(self, holders, record):
        if SLOT_BASE <= record.txn_id < NO_HID:
            found = None
            for step in self.slots:
                if step.line == record.line and step.time <= record.time:
                    found = step
            return found
        found = None
        for step in holders.get(record.txn_id, []):
            if step.time <= record.time and step.line == record.line:
                found = step
        return found

    def _answered(self, by_requester, record):
        found = None
        for step in by_requester.get((record.dst, record.txn_id), []):
            if step.time <= record.time and step.line == record.line:
                found = step
        return found

    def _chain_writebacks(self):
        """A WriteBack that was not accepted answers an Invalidate: it goes to
        the transaction that sent that Invalidate, with its WbPull and a
        discarded DAT in."""
        for record in self.records:
            if id(record) in self.placed or record.type != REQ_WRITE_BACK:
                continue
            owner, latest = None, None
            for step in self.order.get(record.line, []) + [s for s in self.slots if s.line == record.line]:
                for snoop in step.records:
                    if snoop.type == 0x10 and targets_of(snoop) >> record.src & 1 and snoop.time <= record.time \
                            and (latest is None or snoop.time >= latest):
                        owner, latest = step, snoop.time
            if owner is None:
                continue
            self.placed.add(id(record))
            owner.records.append(record)
            owner.forced = getattr(owner, "forced", []) + [record]
            for pull in self.records:
                if id(pull) not in self.placed and pull.type == OUT_WB_PULL and pull.dst == record.src \
                        and pull.txn_id == record.txn_id and pull.time >= record.time:
                    self.placed.add(id(pull))
                    owner.records.append(pull)
                    break
        # data sent with 0xFF goes to the oldest WbPull to its source still without data
        pulls = collections.defaultdict(collections.deque)
        for step in [s for entries in self.order.values() for s in entries] + self.slots:
            for record in step.records:
                if record.type == OUT_WB_PULL:
                    pulls[record.dst].append((record.time, step))
        for key in pulls:
            pulls[key] = collections.deque(sorted(pulls[key], key=lambda item: item[0]))
        for record in self.records:
            if id(record) in self.placed or record.type != T_DAT_IN or record.txn_id != NO_HID:
                continue
            queue = pulls.get(record.src)
            while queue:
                time, step = queue.popleft()
                if time > record.time:
                    queue.appendleft((time, step))
                    break
                if not any(r.type == T_DAT_IN and r.src == record.src for r in step.records):
                    step.records.append(record)
                    self.placed.add(id(record))
                    break

    def _chain_refusals(self):
        """A request that was not accepted is answered by a Retry (or an I/O
        refusal), and each Retry is later answered by one CreditGrant."""
        retries = collections.defaultdict(int)
        grants = collections.defaultdict(int)
        for record in self.records:
            if id(record) in self.placed:
                continue
            if record.type == REQ_CREDIT_RETURN or (is_request(record) and record.error):
                self.placed.add(id(record))
                continue
            if is_request(record):
                answer = None
                for candidate in self.records:
                    if id(candidate) in self.placed or candidate.time < record.time:
                        continue
                    if record.type in (T_IO_READ, T_IO_WRITE):
                        if candidate.type == T_IO_REFUSAL and candidate.txn_id == record.txn_id:
                            answer = candidate
                            break
                    elif candidate.type in (OUT_RETRY, OUT_WB_PULL) and candidate.dst == record.src \
                            and candidate.txn_id == record.txn_id:
                        answer = candidate
                        break
                if answer is not None and answer.type != OUT_WB_PULL:
                    self.placed.add(id(record))
                    self.placed.add(id(answer))
                    self.refused.append((record, answer))
                    retries[AGENT_IO if record.src == AGENT_IO else record.src] += 1
        for record in self.records:
            if id(record) in self.placed:
                continue
            if record.type in (OUT_CREDIT, T_IO_CREDIT):
                self.placed.add(id(record))
                grants[AGENT_IO if record.type == T_IO_CREDIT else record.dst] += 1
        if self.complete and self.line_zero:
            for agent in sorted(set(retries) | set(grants)):
                if retries[agent] != grants[agent]:
                    self.problem(f"agent {agent}: {retries[agent]} refusals and {grants[agent]} credit grants")

    def _check_writebacks(self):
        """Every WriteBack that was not refused gets one WbPull, and with the
        records of line 0 captured, every WbPull gets one DAT in."""
        if not self.complete:
            return
        refused = {id(request) for request, _ in self.refused}
        pulls = [r for r in self.records if r.type == OUT_WB_PULL]
        used = set()
        for request in self.records:
            if request.type != REQ_WRITE_BACK or id(request) in refused or request.error:
                continue
            found = [p for p in pulls if id(p) not in used and p.dst == request.src and p.txn_id == request.txn_id
                     and p.time >= request.time]
            if not found:
                self.problem(f"WriteBack {request} has no WbPull")
                continue
            used.add(id(found[0]))
        for pull in pulls:
            if id(pull) not in used:
                self.problem(f"WbPull {pull} answers no WriteBack")
        if self.line_zero:
            home_copies = collections.Counter()
            for record in self.records:
                if record.type == T_DAT_IN:
                    home_copies[record.src] += 1
            for pull in pulls:
                home_copies[pull.dst] -= 1
            self.extra_data = home_copies

    # pass three: directory rules

    def pass_rules(self):
        self.home_copies = collections.Counter()
        self._rules()
        extra = getattr(self, "extra_data", None)
        if extra is not None:
            for cluster in sorted(set(extra) | set(self.home_copies)):
                if extra[cluster] != self.home_copies[cluster]:
                    self.problem(f"cluster {cluster}: {extra[cluster]} DAT in records beyond its WbPulls, "
                                 f"{self.home_copies[cluster]} forwarded copies for the home")

    def _rules(self):
        for line, entries in sorted(self.order.items()):
            entry = self.initial.get(line, Entry()).copy()
            for index, step in enumerate(entries):
                step.before = entry.copy()
                # voluntary WriteBacks waiting in the chain stand in for snoops to their source
                self.standing = {s.requester: s for s in entries[index + 1:]
                                 if s.opcode == REQ_WRITE_BACK and s.time <= self._last_time(step)}
                if step.is_slot:
                    entry = self._slot_rules(line, step, entry)
                elif getattr(step, "stood_in", False):
                    pass
                else:
                    entry = self._step_rules(line, step, entry)
                step.after = entry.copy()

    def _slot_rules(self, line, step, entry):
        if entry.state == DirState.I:
            self.problem(f"line {line:#x}: back-invalidation of a line the directory holds in I")
        self._check_snoops(line, step, Snoop.INVALIDATE, entry.presence)
        answers = self._check_answers(line, step, entry.presence)
        for cluster in [c for c, answer in answers.items() if answer == REQ_WRITE_BACK]:
            data = [r for r in step.records if r.type == T_DAT_IN and r.src == cluster]
            if self.complete and len(data) != 1:
                self.problem(f"line {line:#x}: {step}: {len(data)} DAT in records from cluster {cluster}")
        self._check_memory(line, step, reads=0, writes=None)
        self._check_states(line, step, entry, Entry())
        return Entry()

    def _step_rules(self, line, step, entry):
        kind = Kind(step.opcode)
        decision = decide(kind, step.requester, entry)
        where = f"line {line:#x}: {step}"
        self._check_snoops(line, step, decision.snoop, decision.targets)
        answers = self._check_answers(line, step, decision.targets if decision.snoop is not None else 0)
        grants = [r for r in step.records if r.type in GRANT_RECORDS.values() and r.dst == step.requester
                  and (r.type != OUT_WB_PULL or kind == Kind.WRITE_BACK)]
        outcome = None
        if decision.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE) and decision.owner in answers:
            outcome = answers[decision.owner]

        # grant
        expected = decision.grant
        if decision.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE) and kind != Kind.READ_ONCE:
            if outcome == RSP_FWD_MISS:
                expected = decision.grant_on_miss
            elif outcome == REQ_WRITE_BACK:
                expected = Grant.DATA_S if decision.snoop == Snoop.FWD_SHARED else Grant.DATA_E
            else:
                expected = Grant.NONE
        wanted = GRANT_RECORDS.get(expected)
        seen = [r.type for r in grants]
        if kind == Kind.WRITE_UNIQUE:
            pass
        elif wanted is None and seen:
            self.problem(f"{where} on {entry}: grant {grants[0]} where none is due")
        elif wanted is not None and self.complete and seen.count(wanted) != 1 and kind != Kind.READ_ONCE:
            self.problem(f"{where} on {entry}: {seen.count(wanted)} grants of type {wanted:#04x}, expected one")
        elif wanted is not None and any(t != wanted for t in seen):
            self.problem(f"{where} on {entry}: grant types {[hex(t) for t in seen]}, expected {wanted:#04x}")

        # no grant before the last acknowledgment
        acks = [r for r in step.records if r.type in ACKS or (r.type == REQ_WRITE_BACK and r is not step.request)]
        for grant in grants:
            early = [a for a in acks if a.time > grant.time]
            if early and grant.type != OUT_WB_PULL:
                self.problem(f"{where}: grant {grant} before acknowledgment {early[0]}")

        # CompAck for every grant of a copy
        gives_copy = any(r.type in COPY_GRANTS for r in grants) or (
            kind in (Kind.READ_SHARED, Kind.READ_EXCLUSIVE) and outcome in (RSP_FWD_CLEAN, RSP_FWD_DIRTY))
        compacks = [r for r in step.records if r.type == RSP_COMP_ACK]
        if self.complete and gives_copy and len(compacks) != 1:
            self.problem(f"{where}: {len(compacks)} CompAck records for its grant")
        if compacks and not gives_copy:
            self.problem(f"{where}: CompAck {compacks[0]} without a grant of a copy")
        for compack in compacks:
            if compack.src != step.requester:
                self.problem(f"{where}: CompAck {compack} from a cluster other than the requester")

        # memory
        reads = None
        if decision.memory_read == MEM_NOW:
            reads = 1
        elif decision.memory_read == MEM_ON_MISS and outcome is not None:
            reads = 1 if outcome in (RSP_FWD_MISS, RSP_INV_ACK) else 0
        writes = None
        if kind in (Kind.WRITE_BACK, Kind.ATOMIC):
            writes = 1 if decision.writes_line else 0
        elif kind == Kind.READ_SHARED and decision.snoop == Snoop.FWD_SHARED and outcome is not None:
            writes = 1 if outcome in (RSP_FWD_DIRTY, REQ_WRITE_BACK) else 0
        elif kind in (Kind.READ_EXCLUSIVE, Kind.UPGRADE, Kind.CLEAN_EVICT):
            writes = 0
        if kind == Kind.ATOMIC and decision.memory_read == MEM_ON_MISS:
            reads = None
        self._check_memory(line, step, reads, writes)

        # data from the owner or a forced WriteBack
        owners = []
        if kind in (Kind.ATOMIC,):
            owners = [c for c, answer in answers.items() if answer == REQ_WRITE_BACK]
        if decision.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE) and outcome is not None:
            if outcome == REQ_WRITE_BACK or (outcome == RSP_FWD_DIRTY and kind == Kind.READ_SHARED) \
                    or (outcome in (RSP_FWD_CLEAN, RSP_FWD_DIRTY) and kind == Kind.READ_ONCE):
                owners = [decision.owner]
            if outcome != REQ_WRITE_BACK and owners:
                self.home_copies[decision.owner] += 1
        for cluster in owners:
            data = [r for r in step.records if r.type == T_DAT_IN and r.src == cluster]
            if self.complete and len(data) != 1:
                self.problem(f"{where}: {len(data)} DAT in records from cluster {cluster}, expected one")

        # WriteBack data
        if kind == Kind.WRITE_BACK and self.complete and (decision.grant == Grant.WB_PULL_OWN or self.line_zero):
            data = [r for r in step.records if r.type == T_DAT_IN and r.src == step.requester]
            if len(data) != 1:
                self.problem(f"{where}: {len(data)} DAT in records for its WbPull")

        self._check_states(line, step, entry, decision.after)
        return decision.after.copy()

    def _check_snoops(self, line, step, snoop, targets):
        snoops = [r for r in step.records if r.type in T_SNP]
        sent = 0
        for record in snoops:
            if snoop is None or record.type != 0x10 + snoop:
                self.problem(f"line {line:#x}: {step} sent {record}, the directory rules send "
                             f"{snoop.name if snoop is not None else 'no snoop'}")
            sent |= targets_of(record)
        if snoop is None:
            return
        standing = 0
        for cluster in self.standing:
            standing |= 1 << cluster
        missing = targets & ~sent & ~standing
        extra = sent & ~targets
        if self.complete and missing:
            self.problem(f"line {line:#x}: {step} sent no snoop to clusters {bits(missing)}")
        if extra:
            self.problem(f"line {line:#x}: {step} snooped clusters {bits(extra)} that the directory does not name")

    def _check_answers(self, line, step, wanted=0):
        """Every snoop target answers once, or a WriteBack waiting in the
        chain answers for it. Returns the answer per cluster."""
        answers = {}
        targets = 0
        for record in step.records:
            if record.type in T_SNP:
                targets |= targets_of(record)
        for record in step.records:
            if record.type in ACKS or (record.type == REQ_WRITE_BACK and record is not step.request):
                if record.src in answers:
                    self.problem(f"line {line:#x}: {step} has a second answer {record} from cluster {record.src}")
                answers[record.src] = record.type
                if not targets >> record.src & 1 and record.type != REQ_WRITE_BACK:
                    self.problem(f"line {line:#x}: {step} has answer {record} with no snoop to its source")
        for cluster in bits(targets | wanted):
            if cluster in answers:
                continue
            if cluster in self.standing and not targets >> cluster & 1:
                answers[cluster] = REQ_WRITE_BACK
                self.standing[cluster].stood_in = True
            elif self.complete and targets >> cluster & 1:
                self.problem(f"line {line:#x}: {step} has no answer from cluster {cluster}")
        return answers

    def _check_memory(self, line, step, reads, writes):
        counts = collections.Counter(r.type for r in step.records)
        if counts[T_MEM_AR] != counts[T_MEM_R] and self.complete:
            self.problem(f"line {line:#x}: {step} has {counts[T_MEM_AR]} AR and {counts[T_MEM_R]} R records")
        if counts[T_MEM_AW] != counts[T_MEM_B] and self.complete:
            self.problem(f"line {line:#x}: {step} has {counts[T_MEM_AW]} AW and {counts[T_MEM_B]} B records")
        if reads is not None and counts[T_MEM_AR] != reads and (self.complete or counts[T_MEM_AR] > reads):
            self.problem(f"line {line:#x}: {step} read memory {counts[T_MEM_AR]} times, the rules read {reads}")
        if writes is not None and counts[T_MEM_AW] != writes and (self.complete or counts[T_MEM_AW] > writes):
            self.problem(f"line {line:#x}: {step} wrote memory {counts[T_MEM_AW]} times, the rules write {writes}")

    def _check_states(self, line, step, before, after):
        """Records of the transaction carry its partition and, once its
        lookup result is in, the entry's state before and after the lookup.
        The request, the tracker accept and the I/O responses carry 0, a
        slot's accept the victim's states, and an AR may leave before the
        result."""
        partition = step.accept.partition
        for record in step.records:
            if record.partition != partition and not is_request(record):
                self.problem(f"line {line:#x}: {step} record {record} carries partition {record.partition}, "
                             f"the transaction has {partition}")
            if record.before is None:
                continue
            states = (record.before, record.after)
            if is_request(record) or (record is step.accept and not step.is_slot) \
                    or record.type in (T_IO_DATA, T_IO_BRESP):
                if states != (0, 0):
                    self.problem(f"line {line:#x}: {record} carries states {states}, made before the lookup")
                continue
            if states == (0, 0) and record.type == T_MEM_AR:
                continue
            if states != (int(before.state), int(after.state)):
                self.problem(f"line {line:#x}: {step} record {record} carries states {record.before}/{record.after}, "
                             f"the rebuilt entry goes {before} to {after}")

    @staticmethod
    def _last_time(step):
        return max(r.time for r in step.records) if step.records else step.time


def targets_of(record):
    return snoop_targets(record) or 0


def mutations(records, rng, count):
    """Copies of a readout, each with one record deleted or moved. Yields
    (description, copy)."""
    # a CreditReturn has no answer, and an I/O B names only its burst's first
    # line, so the checker cannot tell that either one was deleted
    candidates = [i for i, r in enumerate(records) if r.type not in (T_PAD, T_MARKER, REQ_CREDIT_RETURN)]
    deletable = [i for i in candidates if records[i].type != T_IO_BRESP]
    for number in range(count):
        copy = list(records)
        if number % 2 == 0:
            index = rng.choice(deletable)
            removed = copy.pop(index)
            yield f"deleted {removed}", copy
            continue
        for _ in range(100):
            first = rng.choice(candidates)
            second = min(len(copy) - 1, first + rng.randint(1, 6))
            a, b = copy[first], copy[second]
            if (a.time, tap_rank(a)) != (b.time, tap_rank(b)):
                break
        copy[first], copy[second] = copy[second], copy[first]
        yield f"swapped {a} and {b}", copy
