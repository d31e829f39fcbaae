import collections
import random

from ..messages import DatOutMsg, RspOutMsg, SnpMsg
from .admission import ACTIVE_WINDOW, STEP, vt_diff, VT_MASK, VT_LAG_LIMIT
from .directory import DirState, SnoopFilter, bits
from .protocol import Grant, Kind, MEM_NOW, Snoop, atomic_apply, back_invalidation, decide

NO_HID = 0xFF
SLOT_BASE = 0x80
FULL = (1 << 64) - 1


class Tracker:
    def __init__(self, hid, msg, cycle, partition):
        self.hid = hid
        self.msg = msg
        self.kind = Kind(msg.opcode) if msg is not None else Kind.BACK_INVALIDATE
        self.requester = msg.src if msg is not None else 17
        self.line = msg.addr >> 6 if msg is not None else None
        self.cycle = cycle
        self.partition = partition
        self.decision = None
        self.pending = set()
        self.snoop_sent = False
        self.data = {}
        self.awaiting = set()
        self.memory_data = None
        self.memory_error = False
        self.memory_state = None
        self.granted = False
        self.compack_wanted = False
        self.compack = False
        self.answers = {}
        self.owner_delivered = False
        self.write_done = False
        self.standins = {}
        self.pulled = False
        self.retired = False
        self.credited = bool(msg.credited) if msg is not None else False
        self.pool = None
        self.unsent = 0


class PySlice:
    """A straightforward implementation of the interface, one event at a time.

    It is not cycle-accurate and has none of the pipelining of the design.
    It exists so that the cluster models, the reference model and the
    checkers can be run against a slice before the RTL is there.
    """

    def __init__(self, build, memory, rng=None, memory_latency=12, stall=0.0):
        self.build = build
        self.memory = memory
        self.rng = rng or random.Random(1)
        self.memory_latency = memory_latency
        self.stall = stall
        self.filter = SnoopFilter(build.sf_sets)
        self.reserved = build.reserved_per_requester
        self.shared = build.trackers - 17 * build.reserved_per_requester
        self.free_hids = collections.deque(range(build.trackers))
        self.trackers = {}
        self.slots = [None] * 8
        self.chains = collections.defaultdict(collections.deque)
        self.active = {}
        self.snp_q = collections.deque()
        self.completions = collections.deque()
        self.retry_q = collections.deque()
        self.credit_q = collections.deque()
        self.dat_q = collections.deque()
        self.rr = 0
        self.mem_reads = []
        self.mem_writes = []
        self.write_busy = {}
        self.read_waiting = collections.deque()
        self.events = []
        self.reserved_used = [0] * 17
        self.shared_used = 0
        self.vt = [0] * 17
        self.vt_sys = 0
        self.retries = [0] * 17
        self.retry_left = [0] * 17
        self.grants = [0] * 17
        self.spent = [0] * 17
        self.waiting_since = {}
        self.earmarks = collections.defaultdict(list)
        self.weights = [1, 1, 1, 1]
        self.klass = [0] * 17
        self.allowance = 65535
        self.cycle = 0
        self.req_idle = True
        self.req_seen = False
        self.turn = 0
        self.turn_grants = 0
        self.discard_hids = set()
        self.replay = collections.deque()
        self.accepts = []
        self.last_message = [None] * 17

    # inputs

    def req(self, msg):
        r = msg.src
        self.last_message[r] = self.cycle
        self.req_seen = True
        if msg.opcode == Kind.CREDIT_RETURN:
            self.spent[r] += 1
            self._release_earmark(r)
            return
        line = msg.addr >> 6
        if msg.opcode == Kind.WRITE_BACK:
            owner = self._outstanding_invalidate(line, r)
            if owner is not None:
                if msg.credited:
                    self.spent[r] += 1
                    self._release_earmark(r)
                owner.pending.discard(r)
                used = owner.decision.before.state == DirState.E and owner.decision.before.owner == r
                if used:
                    owner.awaiting.add(r)
                self.completions.append(RspOutMsg(4, r, msg.txn_id, owner.hid if used else NO_HID, 1, owner.hid))
                self._progress(owner)
                return
        if msg.credited:
            self.spent[r] += 1
            pool = self.earmarks[r].pop(0)
            self._accept(msg, pool, counted=True)
            return
        if self.retries[r] > self.spent[r] or vt_diff(self.vt[r], self.vt_sys) > self.allowance:
            self._refuse(msg)
            return
        if self.reserved_used[r] < self.reserved:
            self._accept(msg, "R")
        elif self.shared_used < self.shared and not self._eligible_waiter():
            self._accept(msg, "S")
        else:
            self._refuse(msg)

    def rsp_in(self, msg):
        tracker = self._hid(msg.txn_id)
        if tracker is None:
            raise AssertionError(f"pyslice: response for unknown hid {msg}")
        if msg.opcode == 4:
            tracker.compack = True
        else:
            tracker.pending.discard(msg.src)
            tracker.answers[msg.src] = msg.opcode
            d = tracker.decision
            if msg.opcode == 3 or (msg.opcode == 0 and tracker.kind == Kind.ATOMIC and d.owner == msg.src):
                self._read_memory(tracker)
            if msg.opcode in (1, 2):
                if d.fwd_home:
                    tracker.awaiting.add(msg.src)
                else:
                    tracker.owner_delivered = True
                    tracker.compack_wanted = True
                    if msg.opcode == 2 and d.snoop == Snoop.FWD_SHARED:
                        tracker.awaiting.add(msg.src)
        self._progress(tracker)

    def dat_in(self, msg):
        if msg.txn_id == NO_HID:
            return
        tracker = self._hid(msg.txn_id)
        tracker.data[msg.src] = msg.data
        self._progress(tracker)

    # admission

    def _available(self, r):
        return self.reserved_used[r] < self.reserved or self.shared_used < self.shared

    def _ahead(self, r):
        return vt_diff(self.vt[r], self.vt_sys) > self.allowance

    def _eligible_waiter(self):
        return any(self.retries[w] > self.grants[w] and self.retry_left[w] > self.grants[w]
                   and self._available(w) and not self._ahead(w) for w in range(17))

    def _refuse(self, msg):
        r = msg.src
        if self.retries[r] == self.grants[r]:
            self.waiting_since.setdefault(r, self.cycle)
        self.retries[r] += 1
        self.retry_q.append(RspOutMsg(0, r, msg.txn_id, NO_HID))

    def _accept(self, msg, pool, counted=False):
        r = msg.src
        hid = self.free_hids.popleft()
        tracker = Tracker(hid, msg, self.cycle, 0)
        tracker.pool = pool
        if counted:
            pass
        elif pool == "R":
            self.reserved_used[r] += 1
        else:
            self.shared_used += 1
        self.trackers[hid] = tracker
        self.accepts.append((self.cycle, r, hid, msg.addr >> 6))
        start = self.vt[r] if vt_diff(self.vt[r], self.vt_sys) > 0 else self.vt_sys
        self.vt[r] = (start + STEP[self.weights[self.klass[r]] or 1]) & VT_MASK
        self.chains[tracker.line].append(tracker)
        self._advance(tracker.line)

    def _release_earmark(self, r):
        if self.earmarks[r]:
            pool = self.earmarks[r].pop(0)
            self._free_pool(r, pool)

    def _free_pool(self, r, pool):
        if pool == "R":
            self.reserved_used[r] -= 1
        else:
            self.shared_used -= 1

    def _credit_arbiter(self):
        self.req_idle = not self.req_seen
        self.req_seen = False
        candidates = [w for w in range(16) if self.retries[w] > self.grants[w] and self.retry_left[w] > self.grants[w]
                      and self._available(w) and (not self._ahead(w) or self.req_idle)]
        if not candidates:
            return

        # weighted round-robin over the classes, then the longest waiter
        present = {self.klass[w] for w in candidates}
        keep = self.turn in present and self.turn_grants < (self.weights[self.turn] or 1)
        chosen = self.turn if keep else next((self.turn + k) % 4 for k in range(1, 5) if (self.turn + k) % 4 in present)
        self.turn_grants = self.turn_grants + 1 if keep else 1
        self.turn = chosen
        w = min((w for w in candidates if self.klass[w] == chosen), key=lambda w: self.waiting_since.get(w, 0))

        pool = "R" if self.reserved_used[w] < self.reserved else "S"
        if pool == "R":
            self.reserved_used[w] += 1
        else:
            self.shared_used += 1
        self.earmarks[w].append(pool)
        self.grants[w] += 1
        if self.retries[w] > self.grants[w]:
            self.waiting_since[w] = self.cycle
        else:
            self.waiting_since.pop(w, None)
        self.credit_q.append(RspOutMsg(1, w, 0, NO_HID))

    # chains and lookups

    def _hid(self, hid):
        if hid >= SLOT_BASE:
            return self.slots[hid - SLOT_BASE]
        return self.trackers.get(hid)

    def _outstanding_invalidate(self, line, cluster):
        candidates = [self.active.get(line)] + [s for s in self.slots if s is not None and s.line == line]
        for tracker in candidates:
            if tracker is not None and tracker.decision is not None and tracker.decision.snoop == Snoop.INVALIDATE \
                    and tracker.snoop_sent and cluster in tracker.pending:
                return tracker
        return None

    def _advance(self, line):
        while line not in self.active and self.chains[line]:
            tracker = self.chains[line].popleft()
            if tracker.pulled:
                self._retire(tracker)
                continue
            self.active[line] = tracker
            self._lookup(tracker)

    def _lookup(self, tracker):
        line = tracker.line
        if tracker.kind == Kind.BACK_INVALIDATE:
            d = back_invalidation(tracker.victim)
        else:
            entry = self.filter.entry(line)
            d = decide(tracker.kind, tracker.requester, entry)
            if d.allocate and self.filter.needs_victim(line, tracker.partition) is not None:
                free = [s for s in range(8) if self.slots[s] is None]
                if not free:
                    self.replay.append(tracker)
                    return
                _, victim = self.filter.lookup(line, tracker.partition, d.after, True)
                self._make_slot(free[0], victim)
            else:
                self.filter.lookup(line, tracker.partition, d.after, d.allocate)
        tracker.decision = d
        tracker.pending = set(bits(d.targets)) if d.snoop is not None else set()
        if d.memory_read == MEM_NOW:
            self._read_memory(tracker)
        self._dispatch_snoop(tracker)
        self._progress(tracker)

    def _make_slot(self, slot, victim):
        line, entry = victim
        tracker = Tracker(SLOT_BASE + slot, None, self.cycle, 0)
        tracker.line = line
        tracker.victim = entry
        self.slots[slot] = tracker
        active = self.active.get(line)
        if active is not None and active.decision is not None:
            self.chains[line].appendleft(tracker)
        else:
            if active is not None:
                del self.active[line]
                self.chains[line].appendleft(active)
            self.chains[line].appendleft(tracker)
            self._advance(line)

    def _dispatch_snoop(self, tracker):
        d = tracker.decision
        if d.snoop is None:
            return
        targets = 0
        for c in bits(d.targets):
            wb = next((t for t in self.chains[tracker.line]
                       if t.kind == Kind.WRITE_BACK and t.requester == c and not t.pulled), None)
            if wb is not None:
                wb.pulled = True
                used = d.before.state == DirState.E and d.before.owner == c
                tracker.pending.discard(c)
                tracker.standins[c] = True
                if used:
                    tracker.awaiting.add(c)
                self.completions.append(RspOutMsg(4, c, wb.msg.txn_id, tracker.hid if used else NO_HID))
            else:
                targets |= 1 << c
        tracker.snoop_sent = True
        if targets:
            fwd_home = int(d.fwd_home)
            msg = tracker.msg
            self.snp_q.append(SnpMsg(int(d.snoop), targets, tracker.hid, tracker.line << 6, fwd_home,
                                     0 if fwd_home or d.snoop == Snoop.INVALIDATE else msg.src,
                                     0 if fwd_home or d.snoop == Snoop.INVALIDATE else msg.txn_id))

    def _read_memory(self, tracker):
        if tracker.memory_state is None:
            tracker.memory_state = "wanted"
            self.read_waiting.append(tracker)

    def _source(self, tracker):
        d = tracker.decision
        if d.owner is not None and d.owner in tracker.data:
            return tracker.data[d.owner], False
        if tracker.memory_data is not None:
            return tracker.memory_data, tracker.memory_error
        return None

    def _progress(self, tracker):
        d = tracker.decision
        if d is None or tracker.retired or tracker.pending:
            return
        if any(c not in tracker.data for c in tracker.awaiting):
            return
        kind = tracker.kind
        msg = tracker.msg
        if not tracker.granted:
            if kind in (Kind.READ_SHARED, Kind.READ_EXCLUSIVE):
                if tracker.owner_delivered:
                    tracker.granted = True
                    tracker.unsent = 0
                else:
                    grant = d.grant
                    data = None
                    if d.snoop in (Snoop.FWD_SHARED, Snoop.FWD_EXCLUSIVE):
                        if d.owner in tracker.standins:
                            grant = Grant.DATA_S if kind == Kind.READ_SHARED else Grant.DATA_E
                            data, error = tracker.data[d.owner], False
                            if kind == Kind.READ_SHARED:
                                self._write(tracker, data)
                        else:
                            grant = d.grant_on_miss
                    if data is None:
                        if tracker.memory_data is None:
                            return
                        data, error = tracker.memory_data, tracker.memory_error
                    opcode = 0 if grant == Grant.DATA_S else 1
                    self._send(self.dat_q, DatOutMsg(opcode, msg.src, msg.txn_id, tracker.hid, data, int(error)), tracker)
                    tracker.granted = True
                    tracker.compack_wanted = True
                if d.snoop == Snoop.FWD_SHARED and tracker.answers.get(d.owner) == 2:
                    self._write(tracker, tracker.data[d.owner])
            elif kind == Kind.UPGRADE:
                if d.grant == Grant.GRANT_M:
                    self._send(self.completions, RspOutMsg(2, msg.src, msg.txn_id, tracker.hid), tracker)
                    tracker.compack_wanted = True
                else:
                    self._send(self.completions, RspOutMsg(3, msg.src, msg.txn_id, NO_HID), tracker)
                tracker.granted = True
            elif kind == Kind.CLEAN_EVICT:
                self._send(self.completions, RspOutMsg(5, msg.src, msg.txn_id, NO_HID), tracker)
                tracker.granted = True
            elif kind == Kind.WRITE_BACK:
                own = d.grant == Grant.WB_PULL_OWN
                self._send(self.completions, RspOutMsg(4, msg.src, msg.txn_id, tracker.hid if own else NO_HID), tracker)
                if own:
                    tracker.awaiting.add(msg.src)
                tracker.granted = True
            elif kind == Kind.ATOMIC:
                source = self._source(tracker)
                if source is None:
                    return
                data, error = source
                _, new = atomic_apply(data, msg.addr, msg.amo_op, msg.amo_size, msg.operand)
                old, _ = atomic_apply(data, msg.addr, msg.amo_op, msg.amo_size, msg.operand)
                if not error:
                    self._write(tracker, new)
                self._send(self.dat_q, DatOutMsg(2, msg.src, msg.txn_id, NO_HID, old, int(error)), tracker)
                tracker.granted = True
            elif kind == Kind.BACK_INVALIDATE:
                if d.owner is not None and d.owner in tracker.data:
                    self._write(tracker, tracker.data[d.owner])
                tracker.granted = True
                tracker.unsent = 0
        if any(c not in tracker.data for c in tracker.awaiting):
            return
        if kind == Kind.WRITE_BACK and tracker.requester in tracker.awaiting and not tracker.write_done:
            self._write(tracker, tracker.data[tracker.requester])
        if tracker.compack_wanted and not tracker.compack:
            return
        if tracker.unsent:
            return
        self._retire(tracker)

    def _send(self, queue, msg, tracker):
        tracker.unsent += 1
        queue.append((msg, tracker))

    def _pop(self, queue):
        item = queue.popleft()
        if isinstance(item, tuple):
            msg, tracker = item
            tracker.unsent -= 1
            self._progress(tracker)
            return msg
        return item

    def _write(self, tracker, data, strobe=FULL):
        if tracker.write_done:
            return
        tracker.write_done = True
        self.mem_writes.append((tracker.line, data, strobe))

    def _retire(self, tracker):
        tracker.retired = True
        line = tracker.line
        if tracker.kind == Kind.BACK_INVALIDATE:
            self.slots[tracker.hid - SLOT_BASE] = None
            while self.replay:
                waiting = self.replay.popleft()
                self._lookup(waiting)
        else:
            del self.trackers[tracker.hid]
            self.free_hids.append(tracker.hid)
            self._free_pool(tracker.requester, tracker.pool)
        if self.active.get(line) is tracker:
            del self.active[line]
            self._advance(line)

    def busy(self):
        return bool(self.mem_writes or self.write_busy or self.mem_reads or self.snp_q or self.completions
                    or self.retry_q or self.credit_q or self.dat_q)

    # outputs and memory, once per cycle

    def tick(self, cycle, out):
        self.cycle = cycle
        active = [r for r in range(17)
                  if (self.last_message[r] is not None and cycle - self.last_message[r] <= ACTIVE_WINDOW)
                  or self.retries[r] > self.grants[r]]
        if active:
            lead = min(vt_diff(self.vt[r], self.vt_sys) for r in active)
            if lead > 0:
                self.vt_sys = (self.vt_sys + lead) & VT_MASK
        for other in range(17):
            if vt_diff(self.vt_sys, self.vt[other]) > VT_LAG_LIMIT:
                self.vt[other] = (self.vt_sys - VT_LAG_LIMIT) & VT_MASK
        if self.snp_q and self.rng.random() >= self.stall:
            out("snp", self.snp_q.popleft())
        sources = [self.completions, self.retry_q, self.credit_q]
        if self.rng.random() >= self.stall:
            for step in range(3):
                queue = sources[(self.rr + step) % 3]
                if queue:
                    msg = self._pop(queue)
                    if msg.opcode == 0:
                        self.retry_left[msg.dst] += 1
                    out("rsp_out", msg)
                    self.rr = (self.rr + step + 1) % 3
                    break
        if self.dat_q and self.rng.random() >= self.stall:
            out("dat_out", self._pop(self.dat_q))
        self._credit_arbiter()
        self._memory(cycle, out)

    def _memory(self, cycle, out):
        self._memory_requests(cycle, out)
        for entry in list(self.mem_reads):
            due, tracker, axi_id = entry
            if due <= cycle:
                self.mem_reads.remove(entry)
                data = self.memory.get(tracker.line, 0)
                out("r", (axi_id, data, 0))
                tracker.memory_data, tracker.memory_error = data, False
                self._progress(tracker)
                break
        for line, due in list(self.write_busy.items()):
            if due <= cycle:
                del self.write_busy[line]
                out("b", (0, 0))
                break

    def _memory_requests(self, cycle, out):
        if self.mem_writes:
            line, data, strobe = self.mem_writes[0]
            if line not in self.write_busy:
                self.mem_writes.pop(0)
                self.memory[line] = data
                self.write_busy[line] = cycle + self.memory_latency
                out("aw", (0, line << 6))
                out("w", (data, strobe))
                return
        for tracker in list(self.read_waiting):
            if tracker.line in self.write_busy or any(w[0] == tracker.line for w in self.mem_writes):
                continue
            self.read_waiting.remove(tracker)
            axi_id = 1 + tracker.hid % 31
            tracker.memory_state = "issued"
            self.mem_reads.append((cycle + self.memory_latency, tracker, axi_id))
            out("ar", (axi_id, tracker.line << 6))
            return
