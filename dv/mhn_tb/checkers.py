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
        if not self.deferred:
            return
        for key in list(self.deferred):
            cluster, line = key
            record = self.model.lines.get(line)
            if record is not None and record.queue:
                continue
            del self.deferred[key]
            self._recorded(cluster, line)

    def sweep(self):
        """Check every held copy of every line whose events the model has placed."""
        for line, holders in self.holders.items():
            record = self.model.lines.get(line)
            if record is not None and record.queue:
                continue
            for cluster in list(holders):
                self._recorded(cluster, line)
