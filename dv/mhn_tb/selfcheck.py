import collections
import logging
import random

from .checkers import CoherenceChecker, PortChecker
from .cluster import ClusterModel, MixWorkload, RandomWorkload, SetGate
from .config import BUILDS
from .golden import Golden
from .interconnect import Pipe
from .messages import CLUSTERS
from .pacing import Pacing
from .refmodel.model import SliceModel
from .refmodel.pyslice import PySlice
from .refmodel.trace import port_events

INBOUND = ("req", "rsp_in", "dat_in")
OUTBOUND = ("snp", "rsp_out", "dat_out", "peer")


class Port:
    def __init__(self, fabric, cluster):
        self.fabric = fabric
        self.cluster = cluster

    def send_req(self, msg):
        self.fabric.push("req", self.cluster, msg)

    def send_rsp(self, msg):
        self.fabric.push("rsp_in", self.cluster, msg)

    def send_dat(self, msg):
        self.fabric.push("dat_in", self.cluster, msg)

    def send_peer(self, msg):
        self.fabric.push("peer", msg.dst, msg)


class Fabric:
    def __init__(self, rng, latency=(0, 6)):
        self.cycle = 0
        self.pipes = {name: [Pipe(Pacing(delay=latency)) for _ in range(CLUSTERS)] for name in INBOUND + OUTBOUND}
        self.next = {name: 0 for name in INBOUND}

    def push(self, channel, cluster, msg):
        self.pipes[channel][cluster].push(self.cycle, msg)

    def take(self, channel, count):
        taken = []
        pipes = self.pipes[channel]
        start = self.next[channel]
        for step in range(CLUSTERS):
            cluster = (start + step) % CLUSTERS
            while pipes[cluster].ready(self.cycle) and len(taken) < count:
                taken.append(pipes[cluster].pop())
                self.next[channel] = (cluster + 1) % CLUSTERS
                if channel != "rsp_in":
                    break
            if len(taken) >= count:
                break
        return taken

    def busy(self):
        return any(pipe.entries for pipes in self.pipes.values() for pipe in pipes)


def trace_records(port_log, accepts):
    """The records an unfiltered trace of the run would hold, without memory
    records, one per port event and one per acceptance."""
    from .refmodel.trace import Record, tap_rank
    records = [Record(0, e.line or 0, e.type, e.point, e.src, e.dst, e.txn_id or 0, 0, 0, e.cycle,
                      None, None, e.hash or 0, e.targets or 0)
               for e in port_log if e.point != 3]
    records += [Record(0, line, 0x30, 2, requester, 17, hid, 0, 0, cycle, None, None, 0, 0)
                for cycle, requester, hid, line in accepts]
    records.sort(key=lambda r: (r.time, tap_rank(r)))
    for index, record in enumerate(records):
        record.index = index
    return records


def run(seed=1, cycles=4000, build="default", lines=24, workload="random", log_level=logging.WARNING,
        evicting=False, rate=0.3, depth=3, trace=False, memory_latency=12, stall=0.2, latency=(0, 6),
        classes=None, weights=None):
    """Clusters, fabric, Python slice, reference model and checkers in one loop.
    A callable workload gets the cluster, the lines and the stop test and
    returns the cluster's workload."""
    logging.basicConfig(level=log_level)
    rng = random.Random(seed)
    random.seed(seed)
    config = BUILDS[build]
    memory = {}
    golden = Golden()
    model = SliceModel(config, memory_reader=lambda addr: memory.get(addr >> 6, 0))
    slice_ = PySlice(config, memory, random.Random(seed + 1), memory_latency=memory_latency, stall=stall)
    fabric = Fabric(rng, latency)
    if classes is not None:
        slice_.klass[:len(classes)] = classes
        slice_.weights = list(weights)
        model.admission.klass[:len(classes)] = classes
        model.admission.weights = list(weights)
    checker = CoherenceChecker(model)
    checker.every_cycle = True
    port_checker = PortChecker()
    clock = lambda: fabric.cycle
    clusters = [ClusterModel(c, Port(fabric, c), golden, clock, random.Random(seed * 100 + c), checker)
                for c in range(CLUSTERS)]
    checker.clusters = clusters
    if evicting:
        base = [(tag << 12 | 5) for tag in range(1, lines + 1)]
        for partition_mask in range(8):
            model.set_way_mask(partition_mask, 0x000F)
            slice_.filter.way_masks[partition_mask] = 0x000F
    else:
        base = [0x1000 + 64 * index for index in range(lines)]
    for line in base:
        data = rng.getrandbits(512)
        memory[line] = data
        golden.init_line(line, data)
    running = [True]
    gate = SetGate(config.sf_sets) if evicting else None
    for cluster in clusters:
        if callable(workload):
            cluster.workload = workload(cluster, base, lambda: not running[0])
        elif workload == "random":
            cluster.workload = RandomWorkload(cluster.rng, base, depth=depth, rate=rate, stop=lambda: not running[0],
                                              gate=gate)
        else:
            mix = {"readshared": 50, "readexclusive": 20, "upgrade": 10, "writeback": 10, "cleanevict": 10}
            cluster.workload = MixWorkload(cluster.rng, base, mix, depth=6, stop=lambda: not running[0])

    outputs = collections.defaultdict(list)

    def out(kind, payload):
        outputs[kind].append(payload)

    port_log = []
    for cycle in range(cycles + 3000):
        fabric.cycle = cycle
        if cycle == cycles:
            running[0] = False
        outputs.clear()
        slice_.tick(cycle, out)
        if trace:
            port_log.extend(port_events(cycle, model, outputs))
        port_checker.observe(cycle, {"snp": [(msg, cycle) for msg in outputs["snp"]],
                                     "rsp_out": outputs["rsp_out"], "dat_out": outputs["dat_out"]})
        for msg in outputs["snp"]:
            model.snp_presented(cycle, msg)
            model.snp(cycle, msg)
            for target in msg.target_list():
                fabric.push("snp", target, msg)
        for msg in outputs["rsp_out"]:
            model.rsp_out(cycle, msg)
            fabric.push("rsp_out", msg.dst, msg)
        for msg in outputs["dat_out"]:
            model.dat_out(cycle, msg)
            if msg.opcode == 2:
                golden.atomic_done(msg.dst, msg.txn_id, msg.data, msg.error)
            fabric.push("dat_out", msg.dst, msg)
        for axi_id, addr in outputs["ar"]:
            model.mem_ar(cycle, axi_id, addr)
        for axi_id, addr in outputs["aw"]:
            model.mem_aw(cycle, axi_id, addr)
        for data, strobe in outputs["w"]:
            model.mem_w(cycle, data, strobe)

        inbound = []
        for msg in fabric.take("req", 1):
            inbound.append(("req", msg))
        for msg in fabric.take("rsp_in", 2):
            inbound.append(("rsp_in", msg))
        for msg in fabric.take("dat_in", 1):
            inbound.append(("dat_in", msg))
        if trace:
            grouped = collections.defaultdict(list)
            for kind, msg in inbound:
                grouped[kind].append(msg)
            port_log.extend(port_events(cycle, model, grouped))
        port_checker.observe(cycle, {kind: [msg for k, msg in inbound if k == kind] for kind in ("req", "rsp_in")})
        for kind, msg in inbound:
            getattr(model, kind)(cycle, msg)
            getattr(slice_, kind)(msg)
        for axi_id, data, resp in outputs["r"]:
            model.mem_r(cycle, axi_id, data, resp)
        for axi_id, resp in outputs["b"]:
            model.mem_b(cycle, axi_id, resp)
        model.end_cycle(cycle)
        checker.end_cycle(cycle)

        for channel, queue in (("snp", "receive_snp"), ("rsp_out", "receive_rsp"), ("dat_out", "receive_dat"),
                               ("peer", "receive_dat")):
            for c in range(CLUSTERS):
                pipe = fabric.pipes[channel][c]
                while pipe.ready(cycle):
                    getattr(clusters[c], queue)(pipe.pop())
        for cluster in clusters:
            cluster.tick()
        if cycle > cycles and not fabric.busy() and not any(c.busy() for c in clusters) and not slice_.busy():
            break

    checker.sweep()
    port_checker.raise_errors = False
    port_checker.final()
    problems = model.drain_report() + port_checker.errors[:5]
    if trace:
        from .tracecheck import TraceCheck
        rebuild = TraceCheck(trace_records(port_log, slice_.accepts), complete=False, accept_delay=None).run()
        problems += [f"trace: {text}" for text in rebuild.problems[:5]]
        for line, txns in model.serial.items():
            modelled = [(t.requester, int(t.kind), t.txn_id) for t in txns if not t.is_slot]
            traced = rebuild.serialization(line)
            if traced != modelled:
                first = next((i for i, (a, b) in enumerate(zip(traced, modelled)) if a != b),
                             min(len(traced), len(modelled)))
                problems.append(f"trace: line {line:#x} differs from entry {first}: rebuilt "
                                f"{traced[first:first + 4]}, model {modelled[first:first + 4]}")
    open_ops = {c.index: c.outstanding_ops for c in clusters if c.outstanding_ops}
    return {
        "model": model,
        "cycles": cycle,
        "problems": problems,
        "open": open_ops,
        "acceptances": len(model.admission.acceptances),
        "refusals": len(model.admission.refusals),
        "reads_checked": golden.checked,
        "checks": dict(checker.checks) | dict(port_checker.checks),
        "sent": sum((c.sent for c in clusters), collections.Counter()),
    }


if __name__ == "__main__":
    import sys
    result = run(seed=int(sys.argv[1]) if len(sys.argv) > 1 else 1)
    print(result)
