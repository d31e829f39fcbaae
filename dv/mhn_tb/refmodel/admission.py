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

# Ingress takes a few cycles from the REQ handshake to its decision, and a
# retirement reaches the counters some cycles after its last port event. The
# specification fixes neither, so a tracker counts as certainly held from
# SLACK cycles before its decision, and as possibly held until RETIRE_SLACK
# cycles after its last port event, which allows for retirements that queue
# behind each other under load.
SLACK = 6
RETIRE_SLACK = 64


def vt_diff(a, b):
    value = (a - b) & VT_MASK
    return value - (1 << VT_BITS) if value >> (VT_BITS - 1) else value


class TrackerUse:
    """A tracker held by a transaction or set aside for a credit.

    It is certainly held from `held_from` and possibly from `possible_from`,
    and freed between the bounds its owner reports (None while unknown).
    """

    def __init__(self, requester, partition, pool, possible_from, held_from, owner=None):
        self.requester = requester
        self.partition = partition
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
        self.reserved = build.reserved_per_requester
        self.shared = build.trackers - REQUESTERS * build.reserved_per_requester
        self.reset()

    def reset(self):
        self.partition = [0] * REQUESTERS
        self.klass = [0] * REQUESTERS
        self.weights = [1] * 4
        self.allowance = ALLOWANCE_RESET
        self.caps = [self.shared] * 8
        self.vt = [0] * REQUESTERS
        self.vt_sys = 0
        self.vt_exact = True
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
        self.vt_cycle = None
        self.vt_jump = None

    def step(self, requester):
        return STEP[self.weights[self.klass[requester]] or 1]

    def ahead(self, requester):
        return vt_diff(self.vt[requester], self.vt_sys) > self.allowance

    def accept_time(self, requester):
        start = self.vt[requester] if vt_diff(self.vt[requester], self.vt_sys) > 0 else self.vt_sys
        self.vt[requester] = (start + self.step(requester)) & VT_MASK

    def message(self, requester, cycle):
        """A REQ message from the requester, accepted or not, makes it active."""
        self.messages[requester].append(cycle)

    def _active(self, requester, cycle):
        cycles = self.messages[requester]
        index = bisect.bisect_left(cycles, cycle - ACTIVE_WINDOW)
        recent = index < len(cycles) and cycles[index] < cycle
        if not recent:
            granted = bisect.bisect_left(self.grants_sent[requester], cycle)
            if self.retries_given[requester] <= granted:
                return False
        return not self._cap_held(requester, cycle)

    def _cap_held(self, requester, cycle):
        """Whether the requester uses its reserved trackers and its partition
        is at a cap below the shared pool. When the bounds cannot tell, the
        system time is taken as uncertain."""
        cap = self.caps[self.partition[requester]]
        if cap >= self.shared:
            return False
        reserved_low, reserved_high, shared_low, shared_high, part_low, part_high = self._counts(cycle, requester)
        if reserved_low >= self.reserved and part_low >= cap:
            return True
        if reserved_high < self.reserved or part_high < cap:
            return False
        self.vt_jump = cycle
        return False

    def advance(self, cycle):
        """The system virtual time up to the given cycle: it follows the
        smallest vt of the active requesters and never decreases."""
        first = cycle if self.vt_cycle is None else self.vt_cycle + 1
        for now in range(first, cycle + 1):
            leads = [vt_diff(self.vt[r], self.vt_sys) for r in range(REQUESTERS) if self._active(r, now)]
            if leads and min(leads) > 0:
                if min(leads) > STEP[1]:
                    self.vt_jump = now
                self.vt_sys = (self.vt_sys + min(leads)) & VT_MASK
            for other in range(REQUESTERS):
                if vt_diff(self.vt_sys, self.vt[other]) > 0 and self._cap_held(other, now):
                    self.vt[other] = self.vt_sys
                elif vt_diff(self.vt_sys, self.vt[other]) > VT_LAG_LIMIT:
                    self.vt[other] = (self.vt_sys - VT_LAG_LIMIT) & VT_MASK
        self.vt_cycle = max(cycle, self.vt_cycle or cycle)

    def ahead_at(self, requester, cycle):
        """True or False when the lead over vt_sys decides it over the whole
        decision window, None when the decision cycle matters."""
        if not self.vt_exact:
            return None
        lead = vt_diff(self.vt[requester], self.vt_sys) - self.allowance
        # a requester may be accepted in every cycle of the decision window
        margin = (SLACK + 2) * self.step(requester)
        if self.vt_jump is not None and cycle - self.vt_jump <= 2 * SLACK:
            return None
        if self._activity_moves(requester, cycle):
            return None
        if lead > margin:
            return True
        if lead <= -margin:
            return False
        return None

    def _activity_moves(self, requester, cycle):
        """Whether another requester starts or ends a window of activity
        within SLACK cycles of the decision, which can move vt_sys at once."""
        for other in range(REQUESTERS):
            if other == requester:
                continue
            cycles = self.messages[other]
            index = bisect.bisect_left(cycles, cycle - ACTIVE_WINDOW - SLACK)
            if index < len(cycles) and cycles[index] < cycle + SLACK:
                last = cycles[bisect.bisect_left(cycles, cycle + SLACK) - 1]
                if last >= cycle - SLACK or abs(last + ACTIVE_WINDOW - cycle) <= SLACK:
                    return True
        return False

    def io_accepted(self):
        # an I/O acceptance is not seen at the ports, so later virtual times are unknown
        self.vt_exact = False

    def retry_sent(self, requester, cycle):
        self.retries_sent[requester].append(cycle)

    def grant_sent(self, requester, cycle):
        grants = self.grants_sent[requester]
        if len(grants) >= len(self.retries_sent[requester]):
            self.fail(f"CreditGrant to {requester} at {cycle} without an unanswered Retry")
            return
        retry_cycle = self.retries_sent[requester][len(grants)]
        grants.append(cycle)
        use = TrackerUse(requester, self.partition[requester], "?", retry_cycle, cycle)
        self.credit_uses[requester].append(use)
        self.uses.append(use)

    def _counts(self, cycle, requester):
        reserved_low = reserved_high = shared_low = shared_high = part_low = part_high = 0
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
                if use.partition == partition:
                    part_high += 1
                    part_low += certain and use.pool == "S"
        shared_high += self.io_outstanding
        if self.partition[IO_REQUESTER] == partition:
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
                        use = TrackerUse(r, self.partition[r], "?", cycle, cycle)
                        self.uses.append(use)
                    use.owner = txn
                    self.accept_time(r)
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
        reserved_low, reserved_high, shared_low, shared_high, part_low, part_high = self._counts(cycle, r)
        cap = self.caps[self.partition[r]]
        if fate == "refused":
            self.retries_given[r] += 1
            self.refusals.append((cycle, r))
            reason = "waiting" if waiting else {True: "ahead", None: "ahead or not"}.get(ahead, "no tracker")
            self.refusal_reasons[reason] += 1
            self.decisions.append((cycle, r, txn.txn_id, reason))
            if waiting or ahead is not False:
                return
            if reserved_high < self.reserved:
                self.fail(f"{where}: refused while its own reserved tracker was free")
            elif shared_high < self.shared and part_high < cap and not self._possible_waiter(cycle, r):
                self.fail(f"{where}: refused while a shared tracker was free and no requester waited "
                          f"({self._times(cycle)})")
            return
        if waiting:
            self.fail(f"{where}: accepted while the requester waited for a credit")
        elif ahead:
            self.fail(f"{where}: accepted while the requester was ahead of the system time ({self._times(cycle)})")
        elif reserved_low >= self.reserved and (shared_low >= self.shared or part_low >= cap):
            self.fail(f"{where}: accepted with no tracker available")
        if reserved_high < self.reserved:
            pool = "R"
        elif reserved_low >= self.reserved:
            pool = "S"
        else:
            pool = "?"
        self.uses.append(TrackerUse(r, self.partition[r], pool, cycle, cycle, owner=txn))
        self.accept_time(r)
        self.acceptances.append((cycle, r, txn.kind))
        self.decisions.append((cycle, r, txn.txn_id, None))

    def _times(self, cycle):
        leads = {r: (vt_diff(self.vt[r], self.vt_sys), [c for c in self.messages[r] if cycle - 64 <= c < cycle],
                     self._waiting(r))
                 for r in range(REQUESTERS) if self._active(r, cycle)}
        return f"lead, last message and wait of the active requesters {leads}, allowance {self.allowance}"

    def _possible_waiter(self, cycle, requester):
        for w in range(REQUESTERS):
            if w == requester:
                continue
            sent = [c for c in self.retries_sent[w] if c <= cycle + SLACK]
            granted = [c for c in self.grants_sent[w] if c + SLACK < cycle]
            if sent and self.retries_given[w] > len(granted):
                return True
        return self.io_outstanding > 0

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
