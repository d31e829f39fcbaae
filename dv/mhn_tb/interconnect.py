import collections
from dataclasses import dataclass, field

from cocotb.queue import Queue
from pyuvm import uvm_component

from .messages import CLUSTERS, SnpOp
from .pacing import Pacing

INBOUND = ("req", "rsp_in", "dat_in")
OUTBOUND = ("snp", "rsp_out", "dat_out", "peer")


@dataclass
class InterconnectConfig:
    """Transit latency (in cycles) per channel, drawn per message."""

    latency: dict = field(default_factory=lambda: {name: Pacing() for name in INBOUND + OUTBOUND})

    def set_latency(self, low, high, channels=INBOUND + OUTBOUND):
        for name in channels:
            self.latency[name] = Pacing(delay=(low, high))


class Pipe:
    """One ordered path through the interconnect.

    Each message gets its own random transit time, but never overtakes the
    message ahead of it on the same pipe. A gate, when set, must return True
    before the head may leave.
    """

    def __init__(self, pacing):
        self.pacing = pacing
        self.entries = collections.deque()
        self.gate = None
        self.delivered = 0
        self.pushed = 0

    def push(self, now, msg):
        due = now + self.pacing.next_delay()
        if self.entries:
            due = max(due, self.entries[-1][0])
        self.entries.append((due, self.pushed, msg))
        self.pushed += 1

    def ready(self, now):
        return bool(self.entries) and self.entries[0][0] <= now and (self.gate is None or self.gate())

    def pop(self):
        _, number, msg = self.entries.popleft()
        if number != self.delivered:
            raise AssertionError(f"interconnect delivered message {number} of its pipe in place of "
                                 f"message {self.delivered}: {msg}")
        self.delivered += 1
        return msg

    def clear(self):
        # a reset drops the messages in flight, so numbering restarts at the next delivery
        self.entries.clear()
        self.pushed = self.delivered


class ClusterPort:
    """A cluster's attachment to the interconnect.

    A cluster model sends with send_req, send_rsp, send_dat (to the home)
    and send_peer (owner-to-requester data to another cluster), and receives
    from the queues snp, rsp and dat. dat carries both DatOutMsg from the
    home and PeerDatMsg from other clusters. Every queue is emptied on reset.
    """

    def __init__(self, interconnect, cluster):
        self.interconnect = interconnect
        self.cluster = cluster
        self.snp = Queue()
        self.rsp = Queue()
        self.dat = Queue()

    def send_req(self, msg):
        self.interconnect.inject("req", self.cluster, msg)

    def send_rsp(self, msg):
        self.interconnect.inject("rsp_in", self.cluster, msg)

    def send_dat(self, msg):
        self.interconnect.inject("dat_in", self.cluster, msg)

    def send_peer(self, msg):
        self.interconnect.inject("peer", msg.dst, msg)

    def clear(self):
        for queue in (self.snp, self.rsp, self.dat):
            while not queue.empty():
                queue.get_nowait()


class Interconnect(uvm_component):
    """Model of the fabric between the 16 clusters and the slice.

    Inbound pipes (req, rsp_in, dat_in) are indexed by source cluster and
    arbitrated round-robin onto the slice inputs. Outbound pipes (snp,
    rsp_out, dat_out, peer) are indexed by destination cluster. A snoop is
    copied into the snp pipe of every cluster in its target vector.
    """

    def __init__(self, name, parent, clock_reset, config=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.config = config or InterconnectConfig()
        self.ports = [ClusterPort(self, c) for c in range(CLUSTERS)]
        self.pipes = {
            name: [Pipe(self.config.latency[name]) for _ in range(CLUSTERS)]
            for name in INBOUND + OUTBOUND
        }
        self._next = {name: 0 for name in INBOUND}
        self._queues = {"snp": "snp", "rsp_out": "rsp", "dat_out": "dat", "peer": "dat"}
        self._outbound_pending = set()
        self._inbound_pending = {name: set() for name in INBOUND}
        clock_reset.add_hook(self._on_reset)
        clock_reset.on_edge(self._deliver, 2)

    def connect_slice(self, req_source, rsp_in_source, dat_in_source, snp_sink, rsp_out_sink, dat_out_sink):
        req_source.supplier = lambda: self._arbitrate("req")
        dat_in_source.supplier = lambda: self._arbitrate("dat_in")
        rsp_in_source.supplier = self._arbitrate_lanes
        snp_sink.receiver = self._from_snp
        rsp_out_sink.receiver = lambda cycle, msg: self._push("rsp_out", msg.dst, msg)
        dat_out_sink.receiver = lambda cycle, msg: self._push("dat_out", msg.dst, msg)

    def inject(self, channel, cluster, msg):
        self._push(channel, cluster, msg)

    def busy(self):
        return any(pipe.entries for pipes in self.pipes.values() for pipe in pipes)

    def hold(self, channel, cluster, until=None):
        """Hold a pipe. until() is polled every cycle; without it, wait for release."""
        self.pipes[channel][cluster].gate = until or (lambda: False)

    def release(self, channel, cluster):
        self.pipes[channel][cluster].gate = None

    def hold_behind(self, channel, other, cluster, count=1):
        """Hold channel for cluster until count more messages of other have left for it.

        For example hold_behind("snp", "rsp_out", c) lets a WbPull reach
        cluster c ahead of the Invalidate it answers.
        """
        other_pipe = self.pipes[other][cluster]
        target = other_pipe.delivered + count
        pipe = self.pipes[channel][cluster]

        def gate():
            if other_pipe.delivered >= target:
                pipe.gate = None
                return True
            return False

        pipe.gate = gate

    def _push(self, channel, cluster, msg):
        self.pipes[channel][cluster].push(self.clock_reset.cycle, msg)
        if channel in OUTBOUND:
            self._outbound_pending.add((channel, cluster))
        else:
            self._inbound_pending[channel].add(cluster)

    def _from_snp(self, cycle, msg):
        targets = msg.target_list()
        if msg.opcode != SnpOp.INVALIDATE and len(targets) != 1:
            raise AssertionError(f"forward with other than one target: {msg}")
        for cluster in targets:
            self._push("snp", cluster, msg)

    def _arbitrate(self, channel):
        pending = self._inbound_pending[channel]
        if not pending:
            return None
        now = self.clock_reset.cycle
        pipes = self.pipes[channel]
        start = self._next[channel]
        for cluster in sorted(pending, key=lambda c: (c - start) % CLUSTERS):
            pipe = pipes[cluster]
            if pipe.ready(now):
                self._next[channel] = (cluster + 1) % CLUSTERS
                msg = pipe.pop()
                if not pipe.entries:
                    pending.discard(cluster)
                return msg
        return None

    def _arbitrate_lanes(self, count):
        taken = []
        while len(taken) < count:
            msg = self._arbitrate("rsp_in")
            if msg is None:
                break
            taken.append(msg)
        return taken

    def _on_reset(self, asserted):
        if asserted:
            for pipes in self.pipes.values():
                for pipe in pipes:
                    pipe.clear()
                    pipe.gate = None
            for port in self.ports:
                port.clear()
            self._outbound_pending.clear()
            for pending in self._inbound_pending.values():
                pending.clear()

    def _deliver(self):
        if not self._outbound_pending:
            return
        now = self.clock_reset.cycle
        for channel, cluster in sorted(self._outbound_pending):
            pipe = self.pipes[channel][cluster]
            queue = getattr(self.ports[cluster], self._queues[channel])
            while pipe.ready(now):
                queue.put_nowait(pipe.pop())
            if not pipe.entries:
                self._outbound_pending.discard((channel, cluster))
