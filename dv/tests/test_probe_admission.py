import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from mhn_tb import perf
from mhn_tb.cluster import Op
from mhn_tb.flows import FlowTest
from mhn_tb.messages import ReqMsg, ReqOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel.trace import T_IO_CREDIT, T_IO_REFUSAL, TraceFilter
from mhn_tb.tracereader import TraceReader

SEEDS = [7301]
TIMEOUT = 1800

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
REQUESTER_CFG = 0x0100
CLASS_WEIGHT = 0x0180
BURST_ALLOWANCE = 0x0184
WAY_MASK = 0x0200
SHARED_CAP = 0x0220
CFG_STATUS = 0x0440
CFG_INFO = 0x0444
CONFIG_IRQ = 1 << 6
PROTOCOL_IRQ = 1 << 5
STATUS = 0x0000
PROTO_STATUS = 0x0430
SLOT_BASE = 0x80
UNKNOWN_OPCODE = 9
IO_REQUESTER = 16
VALID = 1
OVERFLOW = 2

# cycles from an access phase to the cycle in which admission and the credit
# arbiter use the new value (the allowance one later), from a REQ handshake
# to its decision, and from a grant to its CreditGrant on an idle RSP out
ADMISSION_LAG = 2
ALLOWANCE_LAG = 3
DECISION_DELAY = 3
GRANT_TO_CREDIT = 2
# a transaction retires three cycles after its last CompAck, and its
# tracker is available from the next cycle
RETIRE_TO_AVAILABLE = 4

# virtual time
VT_STEP_WEIGHT_1 = 4096
VT_LAG_LIMIT = 1 << 22
ACTIVITY_WINDOW = 32


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def log_status(count, overflow=False):
    return VALID | (OVERFLOW if overflow else 0) | count << 16


def wait_anew_order(first_refused, refusals, classes, weights):
    """Clusters in the order of their credits when each credit is granted
    alone: weighted round-robin over the classes from class 0, oldest first
    within a class, and a cluster with Retries left waits anew from its grant."""
    waiting = list(first_refused)
    left = dict(refusals)
    turn, turn_grants = 0, 0
    order = []
    while waiting:
        present = {classes[c] for c in waiting}
        if turn in present and turn_grants < (weights[turn] or 1):
            turn_grants += 1
        else:
            turn = next((turn + k) % 4 for k in range(1, 5) if (turn + k) % 4 in present)
            turn_grants = 1
        chosen = next(c for c in waiting if classes[c] == turn)
        waiting.remove(chosen)
        order.append(chosen)
        left[chosen] -= 1
        if left[chosen]:
            waiting.append(chosen)
    return order


class AdmissionProbe(FlowTest):
    base = 0x5A000

    def prepare(self):
        super().prepare()
        self.bench.check_every_cycle()
        self.reserved = self.env.build_config.reserved_per_requester
        self.writes = []
        self.env.clock_reset.on_edge(self._apb_edge, 0)

    def _apb_edge(self):
        dut = self.env.dut
        if self.env.clock_reset.in_reset:
            return
        if all(high(signal) for signal in (dut.apb_psel, dut.apb_penable, dut.apb_pready, dut.apb_pwrite)):
            self.writes.append((self.env.clock_reset.cycle, int(dut.apb_paddr.value) & 0xFFFC))

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    def access_phase(self, offset, since):
        found = [cycle for cycle, written in self.writes if written == offset and cycle >= since]
        assert found, f"no APB write of {offset:#06x} seen since {since}"
        return found[0]

    def rsp_out(self, cluster, name, since=0, txn_id=None):
        return [entry for entry in self.messages("RSP_OUT", cluster=cluster, message=name)
                if entry["cycle"] >= since and (txn_id is None or entry["txn_id"] == txn_id)]

    def requests(self, cluster, line, since=0):
        return [entry for entry in self.messages("REQ", cluster=cluster, line=line) if entry["cycle"] >= since]

    def forwarded(self, holder, line, since=0):
        return [entry for entry in self.messages("SNP", cluster=holder, line=line) if entry["cycle"] >= since]

    async def holder_line(self, holder):
        """A line that the holder takes in E, whose later snoops wait in its pipe."""
        line = self.fresh()
        await self.bench.load(holder, line)
        self.env.interconnect.hold("snp", holder)
        return line

    async def park(self, cluster, holder):
        """A ReadShared accepted at its first attempt and left open on a
        forward held in the holder's snoop pipe."""
        line = await self.holder_line(holder)
        mark = self.cycle
        done = self.bench.start(cluster, Op("load", line))
        await self.until(lambda: self.forwarded(holder, line, mark) or self.rsp_out(cluster, "Retry", mark),
                         what=f"cluster {cluster}'s ReadShared of {line:#x} answered")
        assert not self.rsp_out(cluster, "Retry", mark), \
            f"cluster {cluster}'s ReadShared of {line:#x} was refused while a tracker was free for it"
        return done

    async def accepted_at_once(self, cluster, what):
        line = self.fresh()
        mark = self.cycle
        await self.bench.load(cluster, line)
        assert not self.rsp_out(cluster, "Retry", mark), f"cluster {cluster}'s ReadShared was refused: {what}"

    async def release(self, holder, parked):
        self.env.interconnect.release("snp", holder)
        for done in parked:
            await done.wait()

    async def fill_partition_one(self, own_holders):
        """Clusters 1 and 2 share partition 1 with a cap of one shared
        tracker. Cluster 1 parks a ReadShared on each of its holders, and
        cluster 2 parks its reserved trackers and the shared one."""
        bench = self.bench
        for cluster in (1, 2):
            await bench.write_register(REQUESTER_CFG + 4 * cluster, 1)
        await bench.write_register(SHARED_CAP + 4, 1)
        own = [await self.park(1, holder) for holder in own_holders]
        other = [await self.park(2, 6) for _ in range(self.reserved)]
        other_shared = await self.park(2, 7)
        return own, other, other_shared

    async def shared_credit_after_cap(self, mark, other_shared):
        """Cluster 1 holds its reserved credit only, until partition 1's shared tracker is freed."""
        await ClockCycles(self.env.dut.clk, 40)
        assert len(self.rsp_out(1, "CreditGrant", mark)) == 1, \
            "cluster 1 got a second credit while partition 1 was at its cap"
        await self.release(7, [other_shared])
        await self.until(lambda: len(self.rsp_out(1, "CreditGrant", mark)) == 2, what="cluster 1's second CreditGrant")

    async def release_and_finish(self, own, other, last):
        for index, done in enumerate(own[1:]):
            await self.release(5 + index, [done])
        await self.release(6, other)
        await self.release(8, [last])
        await self.finish()

    async def hold_shared_tracker(self, mark):
        """Cluster 2 takes partition 1's shared tracker and keeps it while its CompAck is held."""
        self.env.interconnect.hold("rsp_in", 2)
        holding = self.bench.start(2, Op("load", self.fresh()))
        await self.until(lambda: self.messages("DAT_OUT", cluster=2) and
                         self.messages("DAT_OUT", cluster=2)[-1]["cycle"] >= mark,
                         what="cluster 2's shared tracker taken")
        return holding

    async def retry_presented(self, cluster):
        """Waits until RSP out presents a Retry to the cluster."""
        dut = self.env.dut

        def presented():
            return high(dut.rsp_out_valid) and int(dut.rsp_out_opcode.value) == 0 and \
                int(dut.rsp_out_dst.value) == cluster

        await self.until(presented, limit=200, what=f"a Retry presented to cluster {cluster}")


@pyuvm.test()
class SharedCreditSpentFirst(AdmissionProbe):
    """Rule: a credited request spends a shared credit of its requester before a reserved one.

    Clusters 1 and 2 share partition 1 with a cap of one shared tracker. Cluster
    1 is refused twice and holds its re-sends back while it is granted a
    reserved credit and then a shared one. Its first re-send reads memory and
    completes, the second stays open on a held forward. The first took the
    shared credit, so partition 1 has its shared tracker free again and cluster
    2, whose reserved trackers are busy, is accepted at its first attempt. The
    rule is stated under Tracker accounting."""

    async def body(self):
        bench, env = self.bench, self.env
        own, other, other_shared = await self.fill_partition_one([4 + k for k in range(self.reserved)])
        quick = self.fresh()
        slow = await self.holder_line(8)

        mark = self.cycle
        first = bench.start(1, Op("load", quick))
        second = bench.start(1, Op("load", slow))
        await self.until(lambda: len(self.rsp_out(1, "Retry", mark)) == 2, what="both requests of cluster 1 refused")
        env.interconnect.hold("req", 1)

        # a reserved credit, then a shared one
        await self.release(4, own[:1])
        await self.until(lambda: self.rsp_out(1, "CreditGrant", mark), what="cluster 1's first CreditGrant")
        await self.shared_credit_after_cap(mark, other_shared)

        spent = self.cycle
        env.interconnect.release("req", 1)
        await first.wait()
        await self.until(lambda: self.forwarded(8, slow, spent), what="cluster 1's second re-send forwarded")
        await ClockCycles(env.dut.clk, 20)
        await self.accepted_at_once(2, "the first credited re-send took cluster 1's reserved credit, so its "
                                       "open second re-send holds partition 1's only shared tracker")

        await self.release_and_finish(own, other, second)


@pyuvm.test()
class CreditReturnSpendsSharedFirst(AdmissionProbe):
    """Rule: a CreditReturn spends a shared credit of its requester before a reserved one.

    As SharedCreditSpentFirst, with two refused WriteBacks of cluster 1 that are
    then sent again as the forced answers to the Invalidates of two Atomics.
    Their first credit, the reserved one, finds no refused request left and is
    returned, and the second, the shared one, carries a ReadShared that stays
    open on a held forward. The CreditReturn is decided first and gives back the
    shared credit, so the ReadShared holds a reserved tracker and cluster 2 is
    accepted on partition 1's shared tracker at its first attempt. The rule is
    stated under Tracker accounting."""

    async def body(self):
        bench, env = self.bench, self.env
        written = self.fresh(2)
        for line in written:
            await bench.store(1, line, 0x5EED_0000 + (line & 0xFFFF), readexclusive=True)
        own, other, other_shared = await self.fill_partition_one([4 + k for k in range(self.reserved)])

        mark = self.cycle
        writebacks = [bench.start(1, Op("evict", line)) for line in written]
        await self.until(lambda: len(self.rsp_out(1, "Retry", mark)) == 2, what="both WriteBacks refused")
        atomics = [bench.start(9, Op("atomic", line, 0, size=1, amo_op=1, operand=1)) for line in written]
        for done in writebacks + atomics:
            await done.wait()
        forced = [entry for entry in self.messages("REQ", cluster=1, message="WriteBack") if entry["cycle"] > mark]
        assert len(forced) == 4 and not any(entry["credited"] for entry in forced), \
            f"cluster 1's WriteBacks at the home: {forced}"

        env.interconnect.hold("req", 1)
        await self.release(4, own[:1])
        await self.until(lambda: self.rsp_out(1, "CreditGrant", mark), what="cluster 1's first CreditGrant")
        slow = await self.holder_line(8)
        later = bench.start(1, Op("load", slow))
        await self.shared_credit_after_cap(mark, other_shared)

        spent = self.cycle
        env.interconnect.release("req", 1)
        await self.until(lambda: self.forwarded(8, slow, spent), what="cluster 1's credited ReadShared forwarded")
        sent = [(entry["message"], entry["credited"]) for entry in self.messages("REQ", cluster=1)
                if entry["cycle"] >= spent]
        assert sent == [("CreditReturn", 1), ("ReadShared", 1)], f"cluster 1 spent its credits on {sent}"
        await ClockCycles(env.dut.clk, 20)
        await self.accepted_at_once(2, "the CreditReturn gave back cluster 1's reserved credit, so its credited "
                                       "ReadShared holds partition 1's only shared tracker")

        await self.release_and_finish(own, other, later)


@pyuvm.test()
class SharedCreditHoldsPartitionMove(AdmissionProbe):
    """Rule: a shared credit counted in the old partition holds back shared credits in the new one.

    Cluster 1 is refused twice in partition 1, is granted partition 1's shared
    tracker, and is moved to partition 2, which has room, while its credited
    re-send is held back. The second credit comes only after the re-send is
    accepted, whose tracker stays in partition 1 and keeps cluster 2 of
    partition 1 out until it completes. The rule is stated under Partition and
    cap writes."""

    async def body(self):
        bench, env = self.bench, self.env
        own, other, other_shared = await self.fill_partition_one([4] * self.reserved)
        kept = await self.holder_line(8)

        mark = self.cycle
        first = bench.start(1, Op("load", kept))
        second = bench.start(1, Op("load", self.fresh()))
        await self.until(lambda: len(self.rsp_out(1, "Retry", mark)) == 2, what="both requests of cluster 1 refused")
        env.interconnect.hold("req", 1)
        await self.release(7, [other_shared])
        await self.until(lambda: self.rsp_out(1, "CreditGrant", mark), what="cluster 1's first CreditGrant")

        moved = self.cycle
        await bench.write_register(REQUESTER_CFG + 4, 2)
        await ClockCycles(env.dut.clk, 60)
        assert len(self.rsp_out(1, "CreditGrant", mark)) == 1, \
            "cluster 1 got a shared credit in partition 2 while it held one counted in partition 1"

        env.interconnect.release("req", 1)
        await self.until(lambda: self.forwarded(8, kept, moved), what="cluster 1's first credited re-send accepted")
        await self.until(lambda: len(self.rsp_out(1, "CreditGrant", mark)) == 2, what="cluster 1's second credit")
        await second.wait()

        probe = self.cycle
        blocked = bench.start(2, Op("load", self.fresh()))
        await self.until(lambda: self.rsp_out(2, "Retry", probe) or blocked.is_set(), what="cluster 2 answered")
        assert self.rsp_out(2, "Retry", probe), \
            "cluster 2 was accepted while cluster 1's re-send held partition 1's shared tracker"
        await self.release(8, [first])
        await blocked.wait()

        await self.release(4, own)
        await self.release(6, other)
        await self.finish()


@pyuvm.test()
class CreditHeldRefusesRequest(AdmissionProbe):
    """Rule: an uncredited request is refused while its requester waits or holds an unspent credit.

    Cluster 1 is refused with RSP out stalled while trackers free for it. Its
    next request is sent from before to after the Retry leaves, so that it is
    decided before, in and after the cycle of the grant, which comes the cycle
    after the Retry. Every such request must be refused, although a tracker is
    free for it. The rule is stated under Admission of a request, rule 1."""

    offsets = range(-4, 3)
    release_after = 8

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk
        await bench.write_register(REQUESTER_CFG + 4, 1)
        await bench.write_register(SHARED_CAP + 4, 1)

        windows = []
        for offset in self.offsets:
            parked = [await self.park(1, 4) for _ in range(self.reserved + 1)]
            refused_line, probe_line = self.fresh(), self.fresh()
            env.rsp_out.pacing = Pacing(stall=1.0)
            mark = self.cycle
            refused = bench.start(1, Op("load", refused_line))
            await self.retry_presented(1)
            await self.release(4, parked)
            await ClockCycles(clock, 10)

            probe = None
            for step in range(max(self.release_after, self.release_after + offset) + 1):
                if step == self.release_after + offset:
                    probe = bench.start(1, Op("load", probe_line))
                if step == self.release_after:
                    env.rsp_out.pacing = Pacing()
                await RisingEdge(clock)
            await refused.wait()
            await probe.wait()
            await bench.quiesce()

            first, resent = self.requests(1, refused_line, mark)[:2]
            retry = self.rsp_out(1, "Retry", mark, txn_id=first["txn_id"])[0]["cycle"]
            sent = self.requests(1, probe_line, mark)[0]
            if sent["credited"]:
                windows.append((offset, None))
                continue
            # the credit is spent when the credited re-send is decided
            decided = sent["cycle"] - retry
            spent = resent["cycle"] - retry
            windows.append((offset, decided + DECISION_DELAY, spent + DECISION_DELAY))
            if decided < spent:
                assert self.rsp_out(1, "Retry", sent["cycle"], txn_id=sent["txn_id"]), \
                    f"an uncredited ReadShared of cluster 1 decided {decided + DECISION_DELAY} cycles after the " \
                    f"Retry of its refused request left RSP out, before the credited re-send, was accepted"

        self.logger.info("probe decisions against the refused request's Retry (offset, cycles): %s", windows)
        assert any(len(window) == 3 and 1 < window[1] < window[2] for window in windows), \
            f"no probe was decided between the grant and the credited re-send: {windows}"
        await self.finish()


@pyuvm.test()
class CapWriteCycles(AdmissionProbe):
    """Rule: SHARED_CAP and REQUESTER_CFG writes act in admission two cycles after the access phase.

    A cluster refused at a cap of 0 is granted in the cycle a raise of the cap
    takes effect, or a move to a partition with room, so its CreditGrant moves
    four cycles after the access phase. A request sent around the raise is
    accepted when it is decided from that cycle on and refused before it. The
    rule is stated under Admission registers."""

    sweep = range(-6, 3)

    async def refused_then_granted(self, cluster, offset, value):
        bench = self.bench
        mark = self.cycle
        line = self.fresh()
        done = bench.start(cluster, Op("load", line))
        await self.until(lambda: self.rsp_out(cluster, "Retry", mark), what=f"cluster {cluster} refused")
        await ClockCycles(self.env.dut.clk, 20)
        assert not self.rsp_out(cluster, "CreditGrant", mark), f"cluster {cluster} granted with no tracker free"

        written = self.cycle
        await bench.write_register(offset, value)
        access = self.access_phase(offset, written)
        await self.until(lambda: self.rsp_out(cluster, "CreditGrant", mark), limit=200,
                         what=f"cluster {cluster}'s CreditGrant")
        moved = self.rsp_out(cluster, "CreditGrant", mark)[0]["cycle"]
        await self.until(done.is_set, limit=1000, what=f"cluster {cluster}'s credited ReadShared served")
        return moved - access

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk
        expected = ADMISSION_LAG + GRANT_TO_CREDIT
        await bench.write_register(REQUESTER_CFG + 4, 1)
        await bench.write_register(SHARED_CAP + 4, 0)
        parked = [await self.park(1, 4) for _ in range(self.reserved)]

        delay = await self.refused_then_granted(1, SHARED_CAP + 4, 1)
        assert delay == expected, \
            f"CreditGrant {delay} cycles after the access phase that raised the cap, expected {expected}"
        await ClockCycles(clock, 20)

        outcomes = []
        for lead in self.sweep:
            await bench.write_register(SHARED_CAP + 4, 0)
            await ClockCycles(clock, 10)
            line = self.fresh()
            mark = self.cycle
            write_step = max(0, -lead)
            writer = done = None
            for step in range(max(write_step, write_step + lead) + 1):
                if step == write_step:
                    writer = cocotb.start_soon(bench.write_register(SHARED_CAP + 4, 1))
                if step == write_step + lead:
                    done = bench.start(1, Op("load", line))
                await RisingEdge(clock)
            await writer
            await done.wait()
            await ClockCycles(clock, 20)
            sent = self.requests(1, line, mark)[0]
            access = self.access_phase(SHARED_CAP + 4, mark)
            decided = sent["cycle"] + DECISION_DELAY - access
            refused = bool(self.rsp_out(1, "Retry", mark, txn_id=sent["txn_id"]))
            outcomes.append((decided, refused))
            assert refused == (decided < ADMISSION_LAG), \
                f"a request decided {decided} cycles after the access phase of a cap raise from 0 was " \
                f"{'refused' if refused else 'accepted'}"
        self.logger.info("decision cycle after the access phase, refused: %s", outcomes)
        assert {True, False} <= {refused for _, refused in outcomes}, f"the sweep missed the boundary: {outcomes}"

        # a move to a partition with room
        await bench.write_register(SHARED_CAP + 4, 0)
        await ClockCycles(clock, 10)
        delay = await self.refused_then_granted(1, REQUESTER_CFG + 4, 2)
        assert delay == expected, \
            f"CreditGrant {delay} cycles after the access phase of the partition move, expected {expected}"

        await self.release(4, parked)
        await self.finish()


@pyuvm.test()
class AllowanceWriteCycles(AdmissionProbe):
    """Rule: a BURST_ALLOWANCE write acts in admission three cycles after its access phase.

    Cluster 6, of weight 15, sends a CleanEvict every ten cycles, so it stays
    active and the system time moves by 273 per acceptance, while cluster 5, of
    weight 1, leads it by at least one step of 4096. With the allowance at 0
    cluster 5 is ahead. A request of cluster 5 is sent from six cycles before to
    two after a write of the allowance to 0xFFFF starts, and must be refused
    when it is decided before the third cycle after the access phase and
    accepted from then on. The rule is stated under Admission registers."""

    sweep = range(-6, 3)

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk
        await bench.write_register(REQUESTER_CFG + 4 * 6, 1 << 4)
        await bench.write_register(CLASS_WEIGHT, 0x11F1)
        lines = self.fresh(len(self.sweep) + 2)
        running = [True]

        async def slow_cluster():
            cluster = bench.cluster(6)
            while running[0]:
                if not cluster.requests:
                    bench.start(6, Op("raw", lines[-1], value=int(ReqOp.CLEAN_EVICT)))
                await ClockCycles(clock, 10)

        sender = cocotb.start_soon(slow_cluster())
        await ClockCycles(clock, 40)
        await bench.run_op(5, Op("raw", lines[-2], value=int(ReqOp.CLEAN_EVICT)))

        outcomes = []
        for lead, line in zip(self.sweep, lines):
            await bench.write_register(BURST_ALLOWANCE, 0)
            await ClockCycles(clock, 8)
            mark = self.cycle
            write_step = max(0, -lead)
            writer = done = None
            for step in range(max(write_step, write_step + lead) + 1):
                if step == write_step:
                    writer = cocotb.start_soon(bench.write_register(BURST_ALLOWANCE, 0xFFFF))
                if step == write_step + lead:
                    done = bench.start(5, Op("raw", line, value=int(ReqOp.CLEAN_EVICT)))
                await RisingEdge(clock)
            await writer
            await done.wait()
            sent = self.requests(5, line, mark)[0]
            decided = sent["cycle"] + DECISION_DELAY - self.access_phase(BURST_ALLOWANCE, mark)
            refused = bool(self.rsp_out(5, "Retry", mark, txn_id=sent["txn_id"]))
            outcomes.append((decided, refused))
            assert refused == (decided < ALLOWANCE_LAG), \
                f"a request of cluster 5, ahead, decided {decided} cycles after the access phase that raised the " \
                f"allowance from 0 was {'refused' if refused else 'accepted'}"

        running[0] = False
        await sender
        self.logger.info("decision cycle after the access phase, refused: %s", outcomes)
        assert {True, False} <= {refused for _, refused in outcomes}, f"the sweep missed the boundary: {outcomes}"
        assert not any(r == 6 for _, r in bench.model.admission.refusals), "cluster 6 was refused"
        await self.finish()


@pyuvm.test()
class GrantTakesLastTracker(AdmissionProbe):
    """Rule: a grant takes the last shared tracker from a cluster's request of the same cycle.

    Clusters 1, 2 and 3 share partition 1 with a cap of one, and their reserved
    trackers are busy. Cluster 1 waits for a credit while cluster 2 holds the
    shared tracker until its CompAck, and cluster 3 sends a request from three
    cycles before to three after that CompAck, so that it is decided before, in
    and after the cycle in which the tracker becomes available and cluster 1 is
    granted. Cluster 3 is refused every time, and cluster 1 gets the credit. The
    rule is stated under Credit arbiter."""

    sweep = range(-3, 4)

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk
        for cluster in (1, 2, 3):
            await bench.write_register(REQUESTER_CFG + 4 * cluster, 1)
        await bench.write_register(SHARED_CAP + 4, 1)
        parked = [await self.park(cluster, 4) for cluster in (1, 2, 3) for _ in range(self.reserved)]

        outcomes = []
        for lead in self.sweep:
            mark = self.cycle
            holding = await self.hold_shared_tracker(mark)
            assert not self.rsp_out(2, "Retry", mark), "cluster 2 was refused with partition 1's tracker free"
            waiting = bench.start(1, Op("load", self.fresh()))
            await self.until(lambda: self.rsp_out(1, "Retry", mark), what="cluster 1 refused")
            await ClockCycles(clock, 10)

            line = self.fresh()
            release_step = max(0, -lead)
            probe = None
            for step in range(max(release_step, release_step + lead) + 1):
                if step == release_step:
                    env.interconnect.release("rsp_in", 2)
                if step == release_step + lead:
                    probe = bench.start(3, Op("load", line))
                await RisingEdge(clock)
            for done in (holding, waiting, probe):
                await done.wait()
            await ClockCycles(clock, 10)

            compack = [entry for entry in self.messages("RSP_IN", cluster=2, message="CompAck")
                       if entry["cycle"] >= mark][-1]["cycle"]
            sent = self.requests(3, line, mark)[0]
            granted = self.rsp_out(1, "CreditGrant", mark)
            refused = bool(self.rsp_out(3, "Retry", mark, txn_id=sent["txn_id"]))
            outcomes.append((sent["cycle"] + DECISION_DELAY - compack, refused))
            assert granted, "cluster 1 got no credit when partition 1's shared tracker was freed"
            assert refused, \
                f"cluster 3's request, decided {sent['cycle'] + DECISION_DELAY - compack} cycles after the CompAck " \
                f"that freed partition 1's last shared tracker, was accepted while cluster 1 waited for it"

        self.logger.info("cluster 3's decision after the CompAck, refused: %s", outcomes)
        assert RETIRE_TO_AVAILABLE in [decided for decided, _ in outcomes], \
            f"no request was decided in the cycle the freed tracker became available: {outcomes}"
        await self.release(4, parked)
        await self.finish()


class EvictStream:
    """CleanEvicts of lines the cluster does not hold, each answered with
    Comp, with up to `depth` in flight."""

    def __init__(self, lines, depth, stop):
        self.lines = list(lines)
        self.depth = depth
        self.stop = stop
        self.next = 0

    def tick(self, cluster, credit=False):
        if self.stop() or len(cluster.requests) >= self.depth or not cluster.can_request():
            return
        for _ in range(len(self.lines)):
            line = self.lines[self.next]
            self.next = (self.next + 1) % len(self.lines)
            record = cluster.line(line)
            if not record.ops and record.request is None:
                cluster.submit(Op("raw", line, value=int(ReqOp.CLEAN_EVICT)))
                return


@pyuvm.test()
class VirtualTimeWrap(AdmissionProbe):
    """Rule: a lag beyond 2^22 is pulled up, so the 24-bit wrap never turns a lag into a lead.

    Clusters 6 and 7 are accepted once and fall silent while cluster 5 alone
    sends CleanEvicts, so the system time follows cluster 5 by one step of 4096
    per acceptance. Cluster 6 is sent a request when the system time has moved
    by about 2^23 + 2^22 and cluster 7 when it has moved by nearly 2^24, where a
    lag that was not pulled up would read as a lead beyond the burst allowance.
    Both must be accepted at their first attempt, and cluster 5 is refused
    only while a probe is active and holds the system time back. The rule is
    stated under Virtual time."""

    probes = ((6, 3 << 22), (7, (1 << 24) - (1 << 20)))

    async def body(self):
        bench = self.bench
        admission = bench.model.admission
        for cluster, _ in self.probes:
            await self.accepted_at_once(cluster, "the first request of the test")
        await ClockCycles(self.env.dut.clk, 40)

        lines = self.fresh(32)
        running = [True]
        bench.cluster(5).workload = EvictStream(lines, 8, lambda: not running[0])
        accepted = len(admission.acceptances)

        def own(count):
            return sum(1 for _, r, _ in admission.acceptances[accepted:] if r == 5) >= count

        windows = []
        for cluster, moved in self.probes:
            count = moved // VT_STEP_WEIGHT_1
            await self.until(lambda: own(count), limit=20 * count, what=f"{count} acceptances of cluster 5")
            start = self.cycle
            await self.accepted_at_once(cluster, f"its virtual time lagged the system time by about {moved:#x}, "
                                                 f"which reads as a lead unless it is pulled up to {VT_LAG_LIMIT:#x}")
            windows.append((start, self.cycle + ACTIVITY_WINDOW + DECISION_DELAY))
        running[0] = False

        # a probe holds the system time back while it is active, so cluster 5 may then run ahead
        refused = [cycle for cycle, r in admission.refusals
                   if r == 5 and not any(first <= cycle <= last for first, last in windows)]
        self.logger.info("cluster 5: %d acceptances, %d refusals, %d of them outside the probes' activity",
                         sum(1 for _, r, _ in admission.acceptances[accepted:] if r == 5),
                         sum(1 for _, r in admission.refusals if r == 5), len(refused))
        assert not refused, f"cluster 5, the only active requester, was refused at {refused[:4]}"
        await self.finish()


@pyuvm.test()
class IoTakesLastTracker(AdmissionProbe):
    """Rule: an I/O line request takes the last shared tracker from the grant of the same cycle.

    As GrantTakesLastTracker, with the I/O port in partition 1 and its reserved
    trackers held by reads forwarded to cluster 14, whose snoops wait, and with
    an I/O read in place of cluster 3's request. The read is started from eight
    cycles before to four after the CompAck that frees partition 1's shared
    tracker. It can be accepted only when it is decided in the cycle the tracker
    becomes available, so exactly one start must be accepted without a refusal,
    and cluster 1's CreditGrant then comes later than the six cycles after the
    CompAck that it takes when the grant is not delayed. The rule is stated
    under Credit arbiter."""

    sweep = range(-8, 5)
    io_holder = 14

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk
        for requester in (1, 2, IO_REQUESTER):
            await bench.write_register(REQUESTER_CFG + 4 * requester, 1)
        await bench.write_register(SHARED_CAP + 4, 1)
        parked = [await self.park(cluster, 4) for cluster in (1, 2) for _ in range(self.reserved)]
        io_lines = self.fresh(self.reserved) if self.reserved > 1 else [self.fresh()]
        for line in io_lines:
            await bench.load(self.io_holder, line)
        env.interconnect.hold("snp", self.io_holder)
        mark = self.cycle
        held = [cocotb.start_soon(env.io.read(line << 6, 64, arid=k)) for k, line in enumerate(io_lines)]
        await self.until(lambda: all(self.forwarded(self.io_holder, line, mark) for line in io_lines),
                         limit=400, what="the I/O port's reserved trackers held by forwards")
        reader = TraceReader(env.apb, env.watchdog)
        await reader.set_filter(TraceFilter(agents=1 << IO_REQUESTER))

        outcomes = []
        for lead in self.sweep:
            mark = self.cycle
            holding = await self.hold_shared_tracker(mark)
            waiting = bench.start(1, Op("load", self.fresh()))
            await self.until(lambda: self.rsp_out(1, "Retry", mark), what="cluster 1 refused")
            line = self.fresh()
            await reader.start()
            await ClockCycles(clock, 10)

            release_step = max(0, -lead)
            read = None
            for step in range(max(release_step, release_step + lead) + 1):
                if step == release_step:
                    env.interconnect.release("rsp_in", 2)
                if step == release_step + lead:
                    read = cocotb.start_soon(env.io.read(line << 6, 64, arid=8))
                await RisingEdge(clock)
            data = await read
            assert bytes(data.data) == env.memory.read_line(line << 6).to_bytes(64, "little"), \
                f"I/O read of line {line:#x} returned other data than memory holds"
            await reader.stop()
            _, records = await reader.read_all()
            refused = any(record.type == T_IO_REFUSAL for record in records)
            for done in (holding, waiting):
                await done.wait()
            compack = [entry for entry in self.messages("RSP_IN", cluster=2, message="CompAck")
                       if entry["cycle"] >= mark][-1]["cycle"]
            waited = self.rsp_out(1, "CreditGrant", mark)[0]["cycle"] - compack
            outcomes.append((lead, refused, waited))
            if not refused:
                assert waited > RETIRE_TO_AVAILABLE + GRANT_TO_CREDIT, \
                    f"cluster 1's CreditGrant came {waited} cycles after the CompAck that freed partition 1's " \
                    f"shared tracker, which the I/O read took"
            await ClockCycles(clock, 10)

        self.logger.info("I/O read start after the CompAck release, refused, CreditGrant after the CompAck: %s",
                         outcomes)
        accepted = sum(not refused for _, refused, _ in outcomes)
        assert accepted == 1, f"the I/O read was accepted without a refusal at {accepted} starts: {outcomes}"
        env.interconnect.release("snp", self.io_holder)
        for task in held:
            await task
        await self.release(4, parked)
        await self.finish()


@pyuvm.test()
class CreditOrderWaitAnew(AdmissionProbe):
    """Rule: credits go by weighted round-robin and age, and a waiter granted with Retries left waits anew.

    Random classes, weights and refusal order, with some clusters refused twice.
    Partition 0's one shared tracker frees once per credit, so each credit is
    granted alone and the order of the CreditGrants is the arbiter's. The rule
    is stated under Credit arbiter."""

    io_holder = None

    def configure(self):
        return perf.perf_config(50, watchdog=8000)

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = self.io_holder is not None

    async def place_io_lines(self):
        pass

    async def hold_io_reserved(self):
        pass

    async def io_during_credits(self, expected, classes, weights, granted):
        pass

    async def body(self):
        bench, env = self.bench, self.env
        admission = bench.model.admission
        rng = random.Random(bench.rng.getrandbits(32))
        self.rng = rng
        classes = [rng.randrange(4) for _ in range(16)]
        weights = [rng.randint(1, 4) for _ in range(4)]
        order = rng.sample(range(16), 16)
        twice = set(rng.sample(range(16), 5))
        self.logger.info("classes %s, weights %s, refusal order %s, refused twice %s", classes, weights, order,
                         sorted(twice))

        own = [self.fresh(2) for _ in range(16)]
        held = [self.fresh(16) for _ in range(self.reserved)]
        hot = self.fresh()
        for cluster in range(16):
            await bench.write_register(REQUESTER_CFG + 4 * cluster, classes[cluster] << 4)
        await bench.write_register(CLASS_WEIGHT, sum(weight << (4 * k) for k, weight in enumerate(weights)))

        # one request per cluster at a time, so that none is refused before the measurement
        for index in range(2):
            done = [bench.start(c, Op("load", own[c][index])) for c in range(16)]
            for event in done:
                await event.wait()
        await bench.store(15, hot, 1, readexclusive=True)
        await self.place_io_lines()

        # slow reads take every reserved tracker, and a held forward the shared one
        env.memory.config.read_latency = (3000, 3000)
        accepted = len(admission.acceptances)
        for lines in held:
            for c in range(16):
                bench.start(c, Op("load", lines[c]))
        await self.until(lambda: len(admission.acceptances) >= accepted + 16 * self.reserved, 400,
                         "slow reads accepted")
        await self.hold_io_reserved()
        await bench.write_register(SHARED_CAP, 1)
        env.interconnect.hold("snp", 15)
        holder = bench.start(0, Op("load", hot))
        await self.until(lambda: len(admission.acceptances) > accepted + 16 * self.reserved, 200,
                         "hot read accepted")

        refused = len(admission.refusals)
        decided = len(admission.decisions)
        assert not any(admission.grants_sent), "credits were granted during the setup, so the class turn has moved"
        evicts = []
        for c in order:
            for line in own[c][:2 if c in twice else 1]:
                evicts.append(bench.start(c, Op("evict", line)))
            await ClockCycles(env.dut.clk, 4)
        await self.until(lambda: len(admission.refusals) >= refused + 16 + len(twice), 300,
                         "every CleanEvict refused")
        granted = sum(len(grants) for grants in admission.grants_sent)
        refusals = [r for _, r, _, reason in admission.decisions[decided:] if reason is not None]
        first = list(dict.fromkeys(refusals))
        counts = {c: refusals.count(c) for c in first}
        assert first == order, f"first refusals in order {first}, CleanEvicts sent in order {order}"
        assert all(counts[c] == (2 if c in twice else 1) for c in first), f"refusals per cluster {counts}"
        expected = wait_anew_order(first, counts, classes, weights)

        env.interconnect.release("snp", 15)
        await self.io_during_credits(expected, classes, weights, granted)
        for event in evicts + [holder]:
            await event.wait()
        await bench.quiesce(limit=10000)

        grants = sorted((cycle, r) for r in range(16) for cycle in admission.grants_sent[r])[granted:]
        seen = [r for _, r in grants]
        self.logger.info("first refused in order %s, granted in order %s", first, seen)
        assert seen == expected, f"CreditGrants in order {seen}, expected {expected}"
        bench.final_checks()


@pyuvm.test()
class IoGrantOutsideTurn(CreditOrderWaitAnew):
    """Rule: an I/O grant goes ahead of the clusters and leaves the turn and count of the classes unchanged.

    As CreditOrderWaitAnew, with the I/O port's reserved trackers held by reads
    forwarded to cluster 14, whose snoops wait, and an I/O read sent while the
    clusters' credits are granted one at a time, between two grants to one class
    where the weights allow it. That read finds its line clean at cluster 13.
    The clusters' CreditGrants keep the order they have without the I/O port,
    and the I/O read returns the line. The rule is stated under Credit arbiter."""

    io_holder = 14
    io_owner = 13

    async def place_io_lines(self):
        bench = self.bench
        await bench.write_register(REQUESTER_CFG + 4 * IO_REQUESTER, self.rng.randrange(4) << 4)
        self.io_lines = [self.fresh() for _ in range(self.reserved)]
        for line in self.io_lines:
            await bench.load(self.io_holder, line)
        # the read between the credits is served by a clean owner, because memory is slow by then
        self.io_line = self.fresh()
        await bench.load(self.io_owner, self.io_line)

    async def hold_io_reserved(self):
        self.env.interconnect.hold("snp", self.io_holder)
        mark = self.cycle
        self.io_held = [cocotb.start_soon(self.env.io.read(line << 6, 64, arid=k))
                        for k, line in enumerate(self.io_lines)]
        await self.until(lambda: all(self.forwarded(self.io_holder, line, mark) for line in self.io_lines),
                         limit=400, what="the I/O port's reserved trackers held by forwards")

    async def io_during_credits(self, expected, classes, weights, granted):
        admission = self.bench.model.admission
        inside = [k for k in range(1, len(expected))
                  if classes[expected[k - 1]] == classes[expected[k]] and weights[classes[expected[k]]] > 1]
        after = inside[0] if inside else len(expected) // 2
        line = self.io_line
        await self.until(lambda: sum(len(grants) for grants in admission.grants_sent) >= granted + after,
                         limit=2000, what=f"{after} CreditGrants")
        self.logger.info("I/O read sent after %d CreditGrants, %s a turn", after,
                         "inside" if inside else "not inside")
        reader = TraceReader(self.env.apb, self.env.watchdog)
        await reader.set_filter(TraceFilter(agents=1 << IO_REQUESTER))
        await reader.start()
        data = await self.env.io.read(line << 6, 64, arid=7)
        assert bytes(data.data) == self.env.memory.read_line(line << 6).to_bytes(64, "little"), \
            "the I/O read sent between the clusters' credits returned other data than the owner's clean line"
        await reader.stop()
        _, records = await reader.read_all()
        kinds = [record.type for record in records]
        self.logger.info("I/O records: %s", [hex(kind) for kind in kinds])
        assert T_IO_REFUSAL in kinds and T_IO_CREDIT in kinds, \
            "the I/O read between the clusters' credits was not refused and granted, so the test missed its case"
        self.env.interconnect.release("snp", self.io_holder)
        for task in self.io_held:
            await task


@pyuvm.test()
class CappedWaiterHoldsBackNoOne(AdmissionProbe):
    """Rule: a requester held by its cap is not active, even while it waits for a credit.

    With a burst allowance of 0, cluster 1 waits for a credit in partition 1
    with a cap of 0 and every reserved tracker in use, and its virtual time
    lags. Cluster 2 then sends one request after another, each of which must be
    accepted at its first attempt, since it is the only active requester and
    never leads the system time for long. The rule is stated under Virtual time."""

    async def body(self):
        bench, env = self.bench, self.env
        await bench.write_register(REQUESTER_CFG + 4, 1)
        await bench.write_register(SHARED_CAP + 4, 0)
        parked = [await self.park(1, 4) for _ in range(self.reserved)]
        await bench.write_register(BURST_ALLOWANCE, 0)
        mark = self.cycle
        waiting = bench.start(1, Op("load", self.fresh()))
        await self.until(lambda: self.rsp_out(1, "Retry", mark), what="cluster 1 refused at its cap")
        await ClockCycles(env.dut.clk, 40)

        for index in range(8):
            await self.accepted_at_once(2, f"request {index} of cluster 2 was refused while the only other "
                                           f"requester with a recent request waits at its cap")
            await ClockCycles(env.dut.clk, index % 3)
        assert not self.rsp_out(1, "CreditGrant", mark), "cluster 1 was granted at a cap of 0"

        await bench.write_register(BURST_ALLOWANCE, 0xFFFF)
        await bench.write_register(SHARED_CAP + 4, 1)
        await waiting.wait()
        await self.release(4, parked)
        await self.finish()


@pyuvm.test()
class ResetClearsAdmission(AdmissionProbe):
    """Rule: reset clears every credit count and virtual time.

    A reset lands while clusters wait for credits, hold credits whose re-sends
    are held back, hold every reserved tracker of a partition capped at 0 and
    run ahead with a burst allowance of 0, with RSP out stalled. After the init
    walk the same registers are written again. No Retry or CreditGrant from
    before the reset reaches a cluster, the first requests of the capped
    clusters take their reserved trackers at once, and a cluster that ran ahead
    before the reset is not ahead of a cluster accepted just before it. The rule
    is stated under Reset."""

    capped = (1, 2, 3)

    async def setup_registers(self):
        bench = self.bench
        for cluster in self.capped:
            await bench.write_register(REQUESTER_CFG + 4 * cluster, 1)
        await bench.write_register(SHARED_CAP + 4, 0)

    async def body(self):
        bench, env = self.bench, self.env
        clock = env.dut.clk

        # cluster 5 well ahead of a slower cluster 6
        for _ in range(4):
            await self.accepted_at_once(5, "the burst allowance is at its reset value")
        await self.setup_registers()
        for cluster in self.capped:
            for _ in range(self.reserved):
                await self.park(cluster, 4)

        # refused requests, then credits whose re-sends are held
        mark = self.cycle
        waiting = [bench.start(cluster, Op("load", self.fresh())) for cluster in self.capped]
        await self.until(lambda: all(self.rsp_out(c, "Retry", mark) for c in self.capped), what="capped refusals")
        for cluster in self.capped:
            env.interconnect.hold("req", cluster)
        env.interconnect.release("snp", 4)
        await self.until(lambda: all(self.rsp_out(c, "CreditGrant", mark) for c in self.capped), what="credits")
        await self.park(7, 4)
        await bench.write_register(BURST_ALLOWANCE, 0)
        env.rsp_out.pacing = Pacing(stall=1.0)
        more = [bench.start(6, Op("load", self.fresh())), bench.start(5, Op("load", self.fresh()))]
        await ClockCycles(clock, 30)
        self.logger.info("reset with %d cluster operations open", sum(not event.is_set() for event in waiting + more))

        await env.clock_reset.reset(8, offset_ns=1.1)
        env.rsp_out.pacing = Pacing()
        await env.wait_init()
        released = self.cycle
        await ClockCycles(clock, 20)
        stale = [entry for entry in self.messages("RSP_OUT") if entry["cycle"] >= released]
        assert not stale, f"RSP out sent {stale[0]} after the reset, with no request since"

        # cluster 5 is sent while cluster 6, accepted just before it, is active
        await bench.write_register(BURST_ALLOWANCE, 0)
        mark = self.cycle
        slower = bench.start(6, Op("load", self.fresh()))
        await ClockCycles(clock, 8)
        ahead = bench.start(5, Op("load", self.fresh()))
        await slower.wait()
        await ahead.wait()
        assert not self.rsp_out(6, "Retry", mark), "the first request after the reset was refused"
        assert not self.rsp_out(5, "Retry", mark), \
            "cluster 5 was refused with a burst allowance of 0, so it kept a lead from before the reset"
        await bench.write_register(BURST_ALLOWANCE, 0xFFFF)

        await self.setup_registers()
        parked = []
        for cluster in self.capped:
            for _ in range(self.reserved):
                parked.append(await self.park(cluster, 4))
        mark = self.cycle
        extra = bench.start(1, Op("load", self.fresh()))
        await self.until(lambda: self.rsp_out(1, "Retry", mark), what="cluster 1 refused beyond its reserved trackers")
        await self.release(4, parked + [extra])
        await self.finish()


@pyuvm.test()
class ConfigWrittenInWalk(AdmissionProbe):
    """Rule: APB completes accesses from cycle 0 after reset, and writes made in the init walk hold.

    After a reset, WAY_MASK[0], SHARED_CAP[1], REQUESTER_CFG[1] and IRQ_ENABLE
    are written back to back from cycle 0, before INIT_DONE. Once REQ is ready,
    partition 0 allocates in one way, so a second line of a set evicts the
    first, cluster 1 is refused beyond its reserved trackers, and an unknown
    opcode raises irq. The rule is stated under Reset."""

    async def body(self):
        bench, env = self.bench, self.env
        dut = env.dut
        set_lines = self.same_set(2, set_index=77, first_tag=21)
        bench.init_lines(set_lines)
        await env.clock_reset.reset(8)
        edge_one = self.cycle
        await Timer(1, "ns")

        writes = [(WAY_MASK, 0x0001), (SHARED_CAP + 4, 0), (REQUESTER_CFG + 4, 1), (IRQ_ENABLE, PROTOCOL_IRQ)]
        for offset, value in writes:
            await bench.write_register(offset, value)
        status = await env.apb.read(STATUS)
        assert not status >> 8 & 1, "the writes did not all fall in the init walk"
        # edge 1 is stamped edge_one, and cycle c is sampled at the edge that ends it, edge c + 3
        access = self.access_phase(WAY_MASK, edge_one) - edge_one - 2
        assert access == 1, f"the write offered in cycle 0 had its access phase in cycle {access}, expected 1"
        await env.wait_init()
        for offset, value in writes:
            got = await env.apb.read(offset)
            assert got == value, f"register {offset:#06x} reads {got:#x} after the init walk, written {value:#x}"

        mark = self.cycle
        await bench.load(2, set_lines[0])
        await bench.load(3, set_lines[1])
        await bench.quiesce()
        evicted = [entry for entry in self.messages("SNP", cluster=2, line=set_lines[0])
                   if entry["cycle"] >= mark and entry["txn_id"] >= SLOT_BASE]
        assert evicted, "a second line of the set did not evict the first, so WAY_MASK[0] written in the walk was lost"

        parked = [await self.park(1, 4) for _ in range(self.reserved)]
        mark = self.cycle
        refused = bench.start(1, Op("load", self.fresh()))
        await self.until(lambda: self.rsp_out(1, "Retry", mark) or refused.is_set(), what="cluster 1 answered")
        assert self.rsp_out(1, "Retry", mark), \
            "cluster 1 was accepted beyond its reserved trackers, so SHARED_CAP[1] or REQUESTER_CFG[1] was lost"

        env.cluster(5).send_req(ReqMsg(UNKNOWN_OPCODE, 5, 0x40, self.fresh() << 6))
        await self.until(lambda: high(dut.irq), limit=40, what="irq after an unknown opcode")
        await env.apb.write(PROTO_STATUS, VALID | OVERFLOW)
        await env.apb.write(IRQ_STATUS, PROTOCOL_IRQ)
        await ClockCycles(dut.clk, 3)
        assert not high(dut.irq), "irq high after the protocol error was cleared"

        await bench.write_register(SHARED_CAP + 4, 1)
        await refused.wait()
        await self.release(4, parked)
        await self.finish()


@pyuvm.test()
class ConfigErrorEveryWrite(AdmissionProbe):
    """Rule: every write that leaves a class weight or a way mask at 0 logs one configuration error.

    The writes use byte strobes, so a weight of 0 that the write does not touch
    is still left at 0. irq follows IRQ_STATUS.CONFIG when enabled. The rule is
    stated under Errors."""

    async def write_strobed(self, offset, value, strobe):
        apb = self.env.apb
        old = await apb.read(offset)
        lanes = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
        await apb.write(offset, value, strobe=strobe)
        self.bench.apply_register(offset, old & ~lanes | value & lanes)

    async def expect_log(self, status, index, kind, what):
        apb = self.env.apb
        await ClockCycles(self.env.dut.clk, 4)
        got = await apb.read(CFG_STATUS)
        info = await apb.read(CFG_INFO)
        want = kind | index << 4
        assert got == status and info == want, \
            f"{what}: CFG_STATUS {got:#x} and CFG_INFO {info:#x}, expected {status:#x} and {want:#x}"

    async def clear(self):
        apb = self.env.apb
        await apb.write(CFG_STATUS, VALID | OVERFLOW)
        await apb.write(IRQ_STATUS, CONFIG_IRQ)
        await ClockCycles(self.env.dut.clk, 3)
        assert await apb.read(CFG_STATUS) == 0 and not high(self.env.dut.irq)

    async def body(self):
        apb = self.env.apb
        dut = self.env.dut
        await apb.write(IRQ_ENABLE, CONFIG_IRQ)

        await self.write_strobed(CLASS_WEIGHT, 0x1101, 0xF)
        await self.expect_log(log_status(1), 1, 1, "weight 1 written as 0")
        assert high(dut.irq), "irq low with IRQ_STATUS.CONFIG set and enabled"

        await self.write_strobed(CLASS_WEIGHT, 0x3200, 0x2)
        await self.expect_log(log_status(2, True), 1, 1, "a write of weights 2 and 3 that leaves weight 1 at 0")
        assert await apb.read(CLASS_WEIGHT) == 0x3201

        await self.clear()
        await self.write_strobed(CLASS_WEIGHT, 0x0000, 0x1)
        await self.expect_log(log_status(1), 0, 1, "weights 0 and 1 written as 0 in one write")

        await self.clear()
        await self.write_strobed(CLASS_WEIGHT, 0x3211, 0x1)
        await ClockCycles(dut.clk, 4)
        assert await apb.read(CFG_STATUS) == 0, "a write that leaves every weight above 0 was logged"

        for count in (1, 2, 3):
            await self.write_strobed(WAY_MASK + 4 * 4, 0, 0x3)
            await self.expect_log(log_status(count, count > 1), 4, 0, f"way mask 4 written as 0, write {count}")

        await apb.write(CFG_STATUS, VALID)
        await ClockCycles(dut.clk, 3)
        got = await apb.read(CFG_STATUS)
        assert got == OVERFLOW, f"CFG_STATUS {got:#x} after clearing VALID, expected OVERFLOW alone"
        await self.clear()

        await self.write_strobed(WAY_MASK + 4 * 4, 0xFFFF, 0x3)
        await self.write_strobed(CLASS_WEIGHT, 0x1111, 0xF)
        await ClockCycles(dut.clk, 4)
        assert await apb.read(CFG_STATUS) == 0
        await self.finish()
