import collections
import logging

from .cluster import E, I, M


class InvariantError(AssertionError):
    pass


class CoherenceChecker:
    """Single writer or many readers across the cluster models, and every
    cached copy recorded by the slice as the reference model sees it.

    A copy is checked against the model only once the model has placed
    every event of the line, because the model may hold a line's events
    until it knows which transaction they belong to.
    """

    def __init__(self, model, clusters=None, log=None, raise_errors=True):
        self.model = model
        self.clusters = clusters or []
        self.log = log or logging.getLogger("checkers")
        self.raise_errors = raise_errors
        self.errors = []
        self.holders = collections.defaultdict(dict)
        self.deferred = collections.OrderedDict()
        self.checks = collections.Counter()
        self.every_cycle = False

    def fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        if self.raise_errors:
            raise InvariantError(text)

    def reset(self):
        self.holders.clear()
        self.deferred.clear()

    def state_changed(self, cluster, line, old, new):
        holders = self.holders[line]
        if new == I:
            holders.pop(cluster, None)
        else:
            holders[cluster] = new
        writers = [c for c, state in holders.items() if state in (E, M)]
        self.checks["swmr"] += 1
        if writers and len(holders) > 1:
            self.fail(f"line {line:#x}: cluster {writers[0]} holds {holders[writers[0]]} while "
                      f"{ {c: s for c, s in holders.items() if c != writers[0]} } hold copies")
        if new != I:
            self.deferred[(cluster, line)] = True

    def _recorded(self, cluster, line):
        state = self.holders[line].get(cluster)
        if state is None:
            return
        self.checks["recorded"] += 1
        if not self.model.recorded(line) >> cluster & 1:
            self.fail(f"line {line:#x}: cluster {cluster} holds {state}, but the slice records "
                      f"{self.model.entry(line)} and no pending acknowledgment or slot for it")

    def end_cycle(self, cycle):
        if self.every_cycle:
            self._sweep_cycle()
        if not self.deferred:
            return
        for key in list(self.deferred):
            cluster, line = key
            record = self.model.lines.get(line)
            if record is not None and record.queue:
                continue
            del self.deferred[key]
            self._recorded(cluster, line)

    def _sweep_cycle(self):
        for line, holders in self.holders.items():
            if not holders:
                continue
            self.checks["swmr"] += 1
            if len(holders) > 1 and any(state in (E, M) for state in holders.values()):
                self.fail(f"line {line:#x}: a writer and other copies at once: {dict(holders)}")
            record = self.model.lines.get(line)
            if record is not None and record.queue:
                continue
            for cluster in holders:
                self._recorded(cluster, line)

    def sweep(self):
        """Check every held copy of every line whose events the model has placed."""
        for line, holders in self.holders.items():
            record = self.model.lines.get(line)
            if record is not None and record.queue:
                continue
            for cluster in list(holders):
                self._recorded(cluster, line)


GRANT_OPCODES = {"dat_out": (0, 1, 2), "rsp_out": (2,)}
COMPLETION_FOR = {
    0: {"dat_out": (0, 1), "forward": ("FwdAck",)},
    1: {"dat_out": (1,), "forward": ("FwdAck",)},
    2: {"rsp_out": (2, 3)},
    3: {"rsp_out": (4,)},
    4: {"rsp_out": (5,)},
    5: {"dat_out": (2,)},
}
WRITE_BACK = 3
ATOMIC = 5
CREDIT_RETURN = 6
LAST_AMO_OP = 9
INVALIDATE = 0
INV_ACK = 0
FWD_ACK_MISS = 3
COMP_ACK = 4
WB_PULL = 4
RETRY = 0
CREDIT_GRANT = 1


class PortChecker:
    """No grant before every acknowledgment, and each accepted request
    completes exactly once, both from the messages seen at the slice's ports.

    Every cycle's outputs are taken before its inputs, because an output at an
    edge cannot depend on an input taken at the same edge. Snoops are keyed
    by line and cluster, since a line has at most one transaction with
    snoops outstanding at a time.
    """

    def __init__(self, log=None, raise_errors=True):
        self.log = log or logging.getLogger("checkers")
        self.raise_errors = raise_errors
        self.errors = []
        self.checks = collections.Counter()
        self.reset()

    def reset(self):
        self.open = collections.defaultdict(collections.deque)
        self.snoops = {}
        self.by_hid = collections.defaultdict(dict)
        self.forwards = {}
        self.writebacks = collections.defaultdict(collections.deque)
        self.provisional = []
        self.dropped = set()

    def fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        if self.raise_errors:
            raise InvariantError(text)

    def observe(self, cycle, pending):
        for msg, _ in pending.get("snp", ()):
            self._snoop(cycle, msg)
        for msg in pending.get("rsp_out", ()):
            self._rsp_out(cycle, msg)
        for msg in pending.get("dat_out", ()):
            self._dat_out(cycle, msg)
        for msg in pending.get("req", ()):
            self._req(cycle, msg)
        for msg in pending.get("rsp_in", ()):
            self._rsp_in(cycle, msg)

    # outputs

    def _snoop(self, cycle, msg):
        line = msg.addr >> 6
        for cluster in range(16):
            if not msg.targets >> cluster & 1:
                continue
            if (line, cluster, msg.txn_id) in self.dropped:
                self.dropped.discard((line, cluster, msg.txn_id))
                continue
            if (line, cluster) in self.snoops:
                self.fail(f"@{cycle}: second snoop to cluster {cluster} for line {line:#x} while "
                          f"home txn_id {self.snoops[(line, cluster)][0]:#04x} is unanswered")
            self.snoops[(line, cluster)] = (msg.txn_id, msg.opcode, cycle)
            self.by_hid[msg.txn_id][cluster] = line
        if msg.opcode != INVALIDATE and not msg.fwd_home:
            self.forwards[msg.txn_id] = (msg.fwd_cluster, msg.fwd_txn_id)

    def _rsp_out(self, cycle, msg):
        if msg.opcode == CREDIT_GRANT:
            return
        request = self._request(cycle, "rsp_out", msg.dst, msg.txn_id, msg.opcode)
        if request is None:
            return
        if msg.opcode == WB_PULL:
            self._pulled(cycle, msg, request)
        if msg.opcode == 2:
            self._grant(cycle, request["line"], f"GrantM to {msg.dst} txn {msg.txn_id:#x}")

    def _dat_out(self, cycle, msg):
        request = self._request(cycle, "dat_out", msg.dst, msg.txn_id, msg.opcode)
        if request is not None:
            self._grant(cycle, request["line"], f"DAT out {msg.opcode} to {msg.dst} txn {msg.txn_id:#x}")

    def _request(self, cycle, channel, cluster, txn_id, opcode):
        """The open request that a message answers, taken off the open list."""
        queue = self.open.get((cluster, txn_id))
        if not queue:
            self.fail(f"@{cycle}: {channel} opcode {opcode} to cluster {cluster} txn {txn_id:#x} answers no "
                      f"open request (never sent, or already completed)")
            return None
        request = queue.popleft()
        if not queue:
            del self.open[(cluster, txn_id)]
        self.checks["completion"] += 1
        if channel == "rsp_out" and opcode == RETRY:
            if request["credited"]:
                self.fail(f"@{cycle}: Retry of a credited request from {cluster} txn {txn_id:#x}")
            if request["opcode"] == WRITE_BACK:
                self._drop_writeback(cycle, cluster, request)
            return None
        allowed = COMPLETION_FOR[request["opcode"]].get(channel, ())
        if opcode not in allowed:
            self.fail(f"@{cycle}: {channel} opcode {opcode} completes request opcode {request['opcode']} "
                      f"from {cluster} txn {txn_id:#x}")
        return request

    def _grant(self, cycle, line, what):
        self.checks["grant"] += 1
        for (snooped_line, cluster), (hid, opcode, sent) in self.snoops.items():
            if snooped_line != line:
                continue
            writeback = self._writeback_at_home(cluster, line)
            if opcode == INVALIDATE and writeback is not None:
                self.provisional.append((cycle, cluster, line, hid, writeback, what))
                continue
            self.fail(f"@{cycle}: {what} for line {line:#x} while the snoop {opcode} sent at {sent} to "
                      f"cluster {cluster} (home txn_id {hid:#04x}) is unanswered")

    # inputs

    def _req(self, cycle, msg):
        if msg.opcode == CREDIT_RETURN:
            return
        # dropped without an answer
        if msg.opcode > CREDIT_RETURN or (msg.opcode == ATOMIC and msg.amo_op > LAST_AMO_OP):
            return
        line = msg.addr >> 6
        request = {"opcode": msg.opcode, "line": line, "credited": msg.credited, "cycle": cycle,
                   "txn_id": msg.txn_id}
        self.open[(msg.src, msg.txn_id)].append(request)
        if msg.opcode == WRITE_BACK:
            self.writebacks[(msg.src, line)].append(request)

    def _rsp_in(self, cycle, msg):
        if msg.opcode == COMP_ACK:
            return
        line = self.by_hid.get(msg.txn_id, {}).get(msg.src)
        if line is None:
            return
        self._answered(line, msg.src)
        if msg.opcode != INV_ACK and msg.opcode != FWD_ACK_MISS and msg.txn_id in self.forwards:
            cluster, txn_id = self.forwards.pop(msg.txn_id)
            self._request(cycle, "forward", cluster, txn_id, "FwdAck")
        elif msg.opcode == FWD_ACK_MISS:
            self.forwards.pop(msg.txn_id, None)

    # writebacks answer Invalidates

    def _writeback_at_home(self, cluster, line):
        queue = self.writebacks.get((cluster, line))
        return queue[0] if queue else None

    def _drop_writeback(self, cycle, cluster, request):
        queue = self.writebacks.get((cluster, request["line"]))
        if queue and request in queue:
            queue.remove(request)
        for entry in self.provisional:
            if entry[4] is request:
                self.fail(f"@{cycle}: {entry[5]} at {entry[0]} counted on the WriteBack of cluster {cluster} "
                          f"for line {request['line']:#x}, which was then refused")

    def _pulled(self, cycle, msg, request):
        line = request["line"]
        queue = self.writebacks.get((msg.dst, line))
        if queue and request in queue:
            queue.remove(request)
        if msg.inv_valid:
            snooped = self.snoops.get((line, msg.dst))
            if snooped is not None and snooped[0] == msg.inv_txn_id:
                self._answered(line, msg.dst)
            else:
                # the WbPull may leave before the Invalidate it names is taken on SNP
                self.dropped.add((line, msg.dst, msg.inv_txn_id))
        kept = []
        for entry in self.provisional:
            if entry[4] is not request:
                kept.append(entry)
                continue
            granted, cluster, _, hid, _, what = entry
            if msg.inv_valid and msg.inv_txn_id != hid:
                self.fail(f"@{cycle}: {what} at {granted} counted on the WriteBack of cluster {cluster}, whose "
                          f"WbPull names Invalidate {msg.inv_txn_id:#04x}, not {hid:#04x}")
        self.provisional = kept

    def _answered(self, line, cluster):
        entry = self.snoops.pop((line, cluster), None)
        if entry is not None:
            self.by_hid[entry[0]].pop(cluster, None)

    # end of test

    def final(self):
        for (cluster, txn_id), queue in self.open.items():
            for request in queue:
                self.fail(f"request opcode {request['opcode']} from cluster {cluster} txn {txn_id:#x} on line "
                          f"{request['line']:#x}, sent at {request['cycle']}, never completed")
        for line, cluster, hid in self.dropped:
            self.fail(f"WbPull to cluster {cluster} named Invalidate {hid:#04x} of line {line:#x}, never sent")
        for (line, cluster), (hid, opcode, sent) in self.snoops.items():
            self.fail(f"snoop {opcode} to cluster {cluster} for line {line:#x} (home txn_id {hid:#04x}), "
                      f"sent at {sent}, never answered")
