import bisect
import collections

REQUESTERS = 17
IO_REQUESTER = 16
VT_BITS = 24
VT_MASK = (1 << VT_BITS) - 1
VT_LAG_LIMIT = 1 << 22
ALLOWANCE_RESET = 65535
STEP = [4096] + [4096 // w for w in range(1, 16)]
ACTIVE_WINDOW = 32

# ingress takes a few cycles from the REQ handshake to its decision, and a
# retirement reaches the counters some cycles after its last port event. The
# specification fixes neither, so a tracker counts as certainly held from
# SLACK cycles before its decision, and as possibly held until RETIRE_SLACK
# cycles after its last port event, which allows for retirements that queue
# behind each other under load
SLACK = 6
RETIRE_SLACK = 64

# a REQ message is decided this many cycles after its handshake. Admission
# sees a register write up to REGISTER_LAG cycles after the testbench has
# applied it, and a cycle either side is allowed for the testbench's stamp
DECISION_DELAY = 3
REGISTER_LAG = 2

# BURST_ALLOWANCE reaches the ahead flags one cycle after the other
# admission registers
ALLOWANCE_LAG = 3


def vt_diff(a, b):
    value = (a - b) & VT_MASK
    return value - (1 << VT_BITS) if value >> (VT_BITS - 1) else value


class TrackerUse:
    """A tracker held by a transaction or set aside for a credit.

    It is certainly held from `held_from` and possibly from `possible_from`,
    and freed between the bounds its owner reports (None while unknown). It
    counts in one of `partitions`, more than one when a REQUESTER_CFG write
    came too close to its decision to tell.
    """

    def __init__(self, requester, partitions, pool, possible_from, held_from, owner=None):
        self.requester = requester
        self.partitions = frozenset(partitions)
        self.pool = pool
        self.possible_from = possible_from
        self.held_from = held_from
        self.owner = owner
        self.freed_low = None
        self.freed_high = None

    def bounds(self):
        if self.owner is not None:
            return getattr(self.owner, "free_low", None), getattr(self.owner, "free_high", None)
        return self.freed_low, self.freed_high

    def certainly_used(self, cycle):
        low, _ = self.bounds()
        return self.held_from is not None and self.held_from < cycle and (low is None or low >= cycle + SLACK)

    def possibly_used(self, cycle):
        _, high = self.bounds()
        return self.possible_from <= cycle + SLACK and (high is None or high + RETIRE_SLACK >= cycle)


class Admission:
    """Virtual time, Retries, credits and bounds on the tracker counts."""

    def __init__(self, build, fail):
        self.build = build
        self.fail = fail
        self.register_lag = REGISTER_LAG
        self.reserved = build.reserved_per_requester
        self.shared = build.trackers - REQUESTERS * build.reserved_per_requester
        self.reset()

    def reset(self):
        self.partition = [0] * REQUESTERS
        self.klass = [0] * REQUESTERS
        self.weights = [1] * 4
        self.allowance = ALLOWANCE_RESET
        self.caps = [self.shared] * 8
        # (cycle the write takes effect, index, value before, value after)
        self.cap_writes = []
        self.partition_writes = []
        self.class_writes = []
        self.weight_writes = []
        self.allowance_writes = []
        self.vt = [0] * REQUESTERS
        self.vt_sys = 0
        self.vt_high = [0] * REQUESTERS
        self.vt_sys_high = 0
        self.retries_given = [0] * REQUESTERS
        self.spent = [0] * REQUESTERS
        self.retries_sent = [[] for _ in range(REQUESTERS)]
        self.grants_sent = [[] for _ in range(REQUESTERS)]
        self.credit_uses = [[] for _ in range(REQUESTERS)]
        self.uses = []
        self.acceptances = []
        self.refusals = []
        # (cycle, requester, txn_id, reason or None for an acceptance), in REQ order
        self.decisions = []
        self.io_outstanding = 0
        self.messages = [[] for _ in range(REQUESTERS)]
        self.refusal_reasons = collections.Counter()
        # refusals that a waiter or the pool explains while a lead stays open
        self.lead_open = []
        self.waiter_partitions = collections.defaultdict(collections.Counter)
        self.vt_cycle = None
        self.vt_jump = None

    def set_partition(self, requester, partition, cycle):
        self.partition_writes.append((cycle, requester, self.partition[requester], partition))
        self.partition[requester] = partition

    def set_cap(self, partition, cap, cycle):
        self.cap_writes.append((cycle, partition, self.caps[partition], cap))
        self.caps[partition] = cap

    def set_class(self, requester, klass, cycle):
        self.class_writes.append((cycle, requester, self.klass[requester], klass))
        self.klass[requester] = klass

    def set_weights(self, weights, cycle):
        for index, weight in enumerate(weights):
            self.weight_writes.append((cycle, index, self.weights[index], weight))
        self.weights = list(weights)

    def set_allowance(self, allowance, cycle):
        self.allowance_writes.append((cycle, 0, self.allowance, allowance))
        self.allowance = allowance

    @staticmethod
    def _values(writes, index, now, first, last):
        """Values of one register in effect at some cycle of [first, last]."""
        value = now
        for cycle, which, old, _ in reversed(writes):
            if which == index and cycle > first:
                value = old
        values = {value}
        for cycle, which, _, new in writes:
            if which == index and first < cycle <= last:
                values.add(new)
        return values

    @staticmethod
    def register_window(cycle):
        """Cycles whose register writes may decide an admission or grant made in the cycle."""
        return cycle - REGISTER_LAG - 1, cycle + 1

    def partition_seen(self, requester, cycle):
        """The partition that admission uses in the cycle, taking each write
        to act REGISTER_LAG cycles after the testbench's stamp."""
        value = self.partition[requester]
        for stamp, which, old, _ in reversed(self.partition_writes):
            if which == requester and stamp + REGISTER_LAG > cycle:
                value = old
        return value

    def partitions_at(self, requester, first, last=None):
        return self._values(self.partition_writes, requester, self.partition[requester], first,
                            first if last is None else last)

    def caps_at(self, partition, first, last=None):
        return self._values(self.cap_writes, partition, self.caps[partition], first, first if last is None else last)

    def step(self, requester):
        return STEP[self.weights[self.klass[requester]] or 1]

    def steps_at(self, requester, cycle):
        """Steps that the class and weight registers give the requester's
        acceptance in the cycle, under the register writes close to it."""
        first, last = self.register_window(cycle)
        return {STEP[weight or 1]
                for klass in self._values(self.class_writes, requester, self.klass[requester], first, last)
                for weight in self._values(self.weight_writes, klass, self.weights[klass], first, last)}

    def allowances_at(self, cycle):
        return self._values(self.allowance_writes, 0, self.allowance, cycle - ALLOWANCE_LAG - 1, cycle + 1)

    def ahead(self, requester):
        return vt_diff(self.vt[requester], self.vt_sys) > self.allowance

    def accept_time(self, requester, cycle=None):
        """The acceptance's step moves the low pair by the smallest step that
        the registers allow and the high pair by the largest."""
        steps = {self.step(requester)} if cycle is None else self.steps_at(requester, cycle)
        for vt, vt_sys, step in ((self.vt, self.vt_sys, min(steps)), (self.vt_high, self.vt_sys_high, max(steps))):
            start = vt[requester] if vt_diff(vt[requester], vt_sys) > 0 else vt_sys
            vt[requester] = (start + step) & VT_MASK

    def message(self, requester, cycle):
        """A REQ message from the requester, accepted or not, makes it active."""
        self.messages[requester].append(cycle)

    def _recent(self, requester, cycle):
        cycles = self.messages[requester]
        index = bisect.bisect_left(cycles, cycle - ACTIVE_WINDOW)
        if index < len(cycles) and cycles[index] < cycle:
            return True
        granted = bisect.bisect_left(self.grants_sent[requester], cycle)
        return self.retries_given[requester] > granted

    def _active(self, requester, cycle):
        return self._recent(requester, cycle) and self._cap_held(requester, cycle) is False

    def _cap_held(self, requester, cycle):
        """Whether the requester uses its reserved trackers and its partition
        is at a cap below the shared pool: True, False, or None when the
        bounds on the tracker counts cannot tell."""
        outcomes = set()
        first, last = self.register_window(cycle)
        for partition in self.partitions_at(requester, first, last):
            for cap in self.caps_at(partition, first, last):
                if cap >= self.shared:
                    outcomes.add(False)
                    continue
                reserved_low, reserved_high, _, _, part_low, part_high = self._counts(cycle, requester, partition)
                if reserved_low >= self.reserved and part_low >= cap:
                    outcomes.add(True)
                elif reserved_high < self.reserved or part_high < cap:
                    outcomes.add(False)
                else:
                    outcomes.add(None)
        return outcomes.pop() if len(outcomes) == 1 else None

    def advance(self, cycle):
        """The system virtual time up to the given cycle: it follows the
        smallest vt of the active requesters and never decreases.

        Two times are kept because the ports bound the tracker counts but do
        not give them. In the low pair only the requesters certainly held by
        their cap are held, and in the high pair every requester that may be
        held is. Holding more requesters raises the minimum, unless it leaves
        none active and vt_sys holds. So the low pair moves only while some
        requester is certainly active, and the high pair, while none is,
        moves to the largest vt that may be active. The slice's times lie
        between the two pairs.
        """
        first = cycle if self.vt_cycle is None else self.vt_cycle + 1
        for now in range(first, cycle + 1):
            held = [self._cap_held(r, now) for r in range(REQUESTERS)]
            recent = [self._recent(r, now) for r in range(REQUESTERS)]
            certain = any(recent[r] and held[r] is False for r in range(REQUESTERS))
            worlds = ((self.vt, "vt_sys", lambda h: h is True), (self.vt_high, "vt_sys_high", lambda h: h is not False))
            for vt, name, is_held in worlds:
                vt_sys = getattr(self, name)
                leads = [vt_diff(vt[r], vt_sys) for r in range(REQUESTERS) if recent[r] and not is_held(held[r])]
                if name == "vt_sys":
                    lead = min(leads) if certain else None
                elif leads:
                    lead = min(leads)
                else:
                    # none certainly active: any that may be bounds the minimum from above
                    possible = [vt_diff(vt[r], vt_sys) for r in range(REQUESTERS) if recent[r] and held[r] is None]
                    lead = max(possible) if possible else None
                if lead is not None and lead > 0:
                    if lead > STEP[1]:
                        self.vt_jump = now
                    vt_sys = (vt_sys + lead) & VT_MASK
                    setattr(self, name, vt_sys)
                for other in range(REQUESTERS):
                    if vt_diff(vt_sys, vt[other]) > 0 and is_held(held[other]):
                        vt[other] = vt_sys
                    elif vt_diff(vt_sys, vt[other]) > VT_LAG_LIMIT:
                        vt[other] = (vt_sys - VT_LAG_LIMIT) & VT_MASK
        self.vt_cycle = max(cycle, self.vt_cycle or cycle)

    def lead_bounds(self, requester):
        """The lowest and highest lead over vt_sys that the two pairs allow."""
        low = vt_diff(self.vt[requester], self.vt_sys_high)
        high = vt_diff(self.vt_high[requester], self.vt_sys)
        return min(low, high), max(low, high)

    def ahead_at(self, requester, cycle):
        """True or False when the lead over vt_sys decides it over the whole
        decision window, None when the decision cycle matters."""
        low, high = self.lead_bounds(requester)
        allowances = self.allowances_at(cycle + DECISION_DELAY)
        # a requester may be accepted in every cycle of the decision window
        margin = (SLACK + 2) * max(self.steps_at(requester, cycle + DECISION_DELAY))
        if self.vt_jump is not None and cycle - self.vt_jump <= 2 * SLACK:
            return None
        if self._activity_moves(requester, cycle):
            return None
        if low - max(allowances) > margin:
            return True
        if high - min(allowances) <= -margin:
            return False
        return None

    def _activity_moves(self, requester, cycle):
        """Whether another requester starts or ends a window of activity
        within SLACK cycles of the decision, which can move vt_sys at once."""
        for other in range(REQUESTERS):
            if other == requester:
                continue
            cycles = self.messages[other]
            states = set()
            for now in range(cycle - SLACK, cycle + SLACK + 1):
                index = bisect.bisect_left(cycles, now - ACTIVE_WINDOW)
                states.add(index < len(cycles) and cycles[index] < now)
            if len(states) > 1:
                return True
        return False

    def retry_sent(self, requester, cycle):
        self.retries_sent[requester].append(cycle)

    def grant_sent(self, requester, cycle):
        grants = self.grants_sent[requester]
        if len(grants) >= len(self.retries_sent[requester]):
            self.fail(f"CreditGrant to {requester} at {cycle} without an unanswered Retry")
            return
        retry_cycle = self.retries_sent[requester][len(grants)]
        grants.append(cycle)
        # the grant was made after its Retry left RSP out and at least two cycles before the CreditGrant
        first, last = retry_cycle + 1, max(retry_cycle + 1, cycle - 2)
        use = TrackerUse(requester, self.partitions_at(requester, self.register_window(first)[0],
                                                       self.register_window(last)[1]), "?", retry_cycle, cycle)
        self.credit_uses[requester].append(use)
        self.uses.append(use)

    def _available(self, requester, cycle, decided=None):
        """Whether a tracker may have been available to the requester, under
        any partition and cap that a register write near the decision leaves
        open. The counts are those of `cycle`, the registers those of the
        decision cycle."""
        first, last = self.register_window(cycle if decided is None else decided)
        reserved_low, _, shared_low, _, _, _ = self._counts(cycle, requester)
        if reserved_low < self.reserved:
            return True
        if shared_low >= self.shared:
            return False
        return any(self._counts(cycle, requester, partition)[4] < max(self.caps_at(partition, first, last))
                   for partition in self.partitions_at(requester, first, last))

    def _counts(self, cycle, requester, partition=None):
        reserved_low = reserved_high = shared_low = shared_high = part_low = part_high = 0
        if partition is None:
            partition = self.partition[requester]
        for use in self.uses:
            if not use.possibly_used(cycle):
                continue
            certain = use.certainly_used(cycle)
            if use.requester == requester and use.pool in ("R", "?"):
                reserved_high += 1
                reserved_low += certain and use.pool == "R"
            if use.pool in ("S", "?"):
                shared_high += 1
                shared_low += certain and use.pool == "S"
                if partition in use.partitions:
                    part_high += 1
                    part_low += certain and use.pool == "S" and len(use.partitions) == 1
        shared_high += self.io_outstanding
        if partition in self.partitions_at(IO_REQUESTER, cycle - SLACK, cycle + SLACK):
            part_high += self.io_outstanding
        return reserved_low, reserved_high, shared_low, shared_high, part_low, part_high

    def _waiting(self, requester):
        return self.retries_given[requester] > self.spent[requester]

    def decide(self, txn, fate, cycle):
        """Check one REQ decision, taken in REQ order, against the admission rules."""
        r = txn.requester
        where = f"{txn.describe()} at {cycle}"
        self.advance(cycle)
        if txn.credited:
            if fate in ("accepted", "forced", "credit_return", "dropped_spent"):
                self.spent[r] += 1
                use = self.credit_uses[r].pop(0) if self.credit_uses[r] else None
                if fate == "accepted":
                    if use is None:
                        use = TrackerUse(r, self.partitions_at(r, *self.register_window(cycle + DECISION_DELAY)),
                                         "?", cycle, cycle)
                        self.uses.append(use)
                    use.owner = txn
                    self.accept_time(r, cycle + DECISION_DELAY)
                    self.acceptances.append((cycle, r, txn.kind))
                    self.decisions.append((cycle, r, txn.txn_id, None))
                elif use is not None:
                    use.freed_low = use.freed_high = cycle
            return
        if fate in ("forced", "dropped"):
            return
        self.advance(cycle)
        waiting = self._waiting(r)
        ahead = self.ahead_at(r, cycle)
        reserved_low, reserved_high, _, _, _, _ = self._counts(cycle, r)
        if fate == "refused":
            self.retries_given[r] += 1
            self.refusals.append((cycle, r))
            reason = self._refusal_reason(r, cycle, waiting, ahead, where)
            self.refusal_reasons[reason] += 1
            self.decisions.append((cycle, r, txn.txn_id, reason))
            return
        if waiting:
            self.fail(f"{where}: accepted while the requester waited for a credit")
        elif ahead:
            self.fail(f"{where}: accepted while the requester was ahead of the system time ({self._times(cycle)})")
        elif not self._available(r, cycle, cycle + DECISION_DELAY):
            self.fail(f"{where}: accepted with no tracker available")
        if reserved_high < self.reserved:
            pool = "R"
        elif reserved_low >= self.reserved:
            pool = "S"
        else:
            pool = "?"
        partitions = self.partitions_at(r, *self.register_window(cycle + DECISION_DELAY))
        self.uses.append(TrackerUse(r, partitions, pool, cycle, cycle, owner=txn))
        self.accept_time(r, cycle + DECISION_DELAY)
        self.acceptances.append((cycle, r, txn.kind))
        self.decisions.append((cycle, r, txn.txn_id, None))

    def _times(self, cycle):
        leads = {r: (vt_diff(self.vt[r], self.vt_sys), [c for c in self.messages[r] if cycle - 64 <= c < cycle],
                     self._waiting(r))
                 for r in range(REQUESTERS) if self._active(r, cycle)}
        return f"lead, last message and wait of the active requesters {leads}, allowance {self.allowance}"

    def _refusal_reason(self, r, cycle, waiting, ahead, where):
        """The rule that refused an uncredited request. A lead that the
        virtual times cannot decide is settled by the other rules: when its
        own reserved tracker was free, or a shared tracker was free with no
        requester that could be eligible, only a lead refuses. Otherwise a
        waiter or the pool explains the refusal with or without a lead, and
        the refusal is counted in lead_open."""
        if waiting:
            return "waiting"
        if ahead:
            return "ahead"
        _, reserved_high, shared_low, shared_high, _, _ = self._counts(cycle, r)
        # the partition counts and caps that make a refusal most likely
        first, last = self.register_window(cycle + DECISION_DELAY)
        partitions = self.partitions_at(r, first, last)
        capped = any(self._counts(cycle, r, partition)[5] >= min(self.caps_at(partition, first, last))
                     for partition in partitions)
        certainly_capped = all(self._counts(cycle, r, partition)[4] >= min(self.caps_at(partition, first, last))
                               for partition in partitions)
        if reserved_high < self.reserved:
            if ahead is None:
                return "ahead"
            self.fail(f"{where}: refused while its own reserved tracker was free")
            return "no tracker"
        if shared_low >= self.shared or certainly_capped:
            return "no tracker"
        waiters = self._eligible_waiters(cycle, r)
        if waiters or shared_high >= self.shared or capped:
            if ahead is None:
                self.lead_open.append((cycle, r))
            if waiters:
                self.waiter_partitions[r].update(self.partition[w] for w in waiters)
                return "eligible waiter"
            return "no tracker"
        if ahead is None:
            return "ahead"
        self.fail(f"{where}: refused while a shared tracker was free and no requester waited "
                  f"({self._times(cycle)})")
        return "no tracker"

    def _eligible_waiters(self, cycle, requester):
        """Requesters that may have been eligible at the decision: a Retry
        sent and not yet answered, a tracker that may be free for them, and
        no certain lead."""
        waiters = []
        for w in range(REQUESTERS):
            if w == requester:
                continue
            if w == IO_REQUESTER and self.io_outstanding > 0:
                waiters.append(w)
                continue
            sent = bisect.bisect_right(self.retries_sent[w], cycle + SLACK)
            granted = bisect.bisect_left(self.grants_sent[w], cycle - SLACK)
            if not sent or self.retries_given[w] <= granted:
                continue
            if not self._available(w, cycle, cycle + DECISION_DELAY):
                continue
            low, _ = self.lead_bounds(w)
            if low - max(self.allowances_at(cycle + DECISION_DELAY)) > \
                    (SLACK + 2) * max(self.steps_at(w, cycle + DECISION_DELAY)):
                continue
            waiters.append(w)
        return waiters

    def prune(self, cycle):
        horizon = cycle - 2 * RETIRE_SLACK
        kept = []
        for use in self.uses:
            _, high = use.bounds()
            if high is None or high >= horizon:
                kept.append(use)
        self.uses = kept

    def unanswered_retries(self):
        return {r: len(self.retries_sent[r]) - len(self.grants_sent[r])
                for r in range(IO_REQUESTER) if len(self.retries_sent[r]) != len(self.grants_sent[r])}


def credit_order(waiters, classes, weights, turn=0, turn_grants=0):
    """Requesters in the order the credit arbiter grants them one credit each,
    from waiters given oldest first, when every waiter stays a candidate."""
    waiting = list(waiters)
    order = []
    while waiting:
        present = {classes[r] for r in waiting}
        if turn in present and turn_grants < (weights[turn] or 1):
            turn_grants += 1
        else:
            turn = next((turn + k) % 4 for k in range(1, 5) if (turn + k) % 4 in present)
            turn_grants = 1
        chosen = next(r for r in waiting if classes[r] == turn)
        waiting.remove(chosen)
        order.append(chosen)
    return order
