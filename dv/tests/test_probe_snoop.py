import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import M, RandomWorkload, S
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Grant, Kind, Snoop
from mhn_tb.refmodel.transaction import FORCED, FWD_CLEAN, FWD_DIRTY, FWD_MISS, INV_ACK, STAND_IN

SEEDS = [7401]
EXTRA_SEEDS = {"SnoopStorm": [7402, 7403]}

WAY_MASK = 0x0200
PROTO_STATUS = 0x0430
ADD = 1
ALL_CLUSTERS = 0xFFFF

# the chain is searched two cycles before the snoop is first presented, and a
# WriteBack is found there from the third cycle after its REQ handshake
LATEST_STAND_IN = 5

# bound on the WbPull of a forced WriteBack, from its REQ handshake, with
# rsp_out_ready held high
FORCED_WBPULL_BOUND = 52


def count_lone_second_lane(env):
    """Counts the RSP in beats that carry a response on lane 1 alone."""
    dut = env.dut
    count = [0]

    def sample():
        if not env.clock_reset.in_reset and int(dut.rsp_in_ready.value) and int(dut.rsp_in1_valid.value) \
                and not int(dut.rsp_in0_valid.value):
            count[0] += 1

    env.clock_reset.on_edge(sample, 0)
    return count


class SnoopProbe(FlowTest):
    """Directed snoop flows with the every-cycle sweep and port checker on,
    the first presentation of every snoop kept, and RSP in and DAT in
    required to be ready in every cycle after the init walk."""

    def prepare(self):
        super().prepare()
        self.bench.check_every_cycle()
        self.snoop_log = []
        self.bench.message_hooks.append(self._keep_snoop)
        self.not_ready = []
        self.watching = False
        self.env.clock_reset.on_edge(self._always_ready, 0)
        self.lone_second_lane = count_lone_second_lane(self.env)

    def _keep_snoop(self, cycle, pending):
        for msg, presented in pending.get("snp", ()):
            self.snoop_log.append((presented, cycle, msg))

    def _always_ready(self):
        if not self.watching or self.env.clock_reset.in_reset:
            return
        for name in ("rsp_in_ready", "dat_in_ready"):
            value = getattr(self.env.dut, name).value
            if not value.is_resolvable or not int(value):
                self.not_ready.append((self.env.clock_reset.cycle, name))

    async def body(self):
        self.watching = True
        await self.run()
        assert not self.not_ready, f"RSP in or DAT in not ready: {self.not_ready[:4]}"
        status = await self.env.apb.read(PROTO_STATUS)
        assert status & 1 == 0, f"PROTO_STATUS {status:#x}: a protocol error was logged"

    async def run(self):
        pass

    def snoops_to(self, cluster, line, since=0):
        """(first presented, moved, message) of every snoop of the line to the cluster."""
        return [entry for entry in self.snoop_log
                if entry[2].addr >> 6 == line and entry[2].targets >> cluster & 1 and entry[1] >= since]

    def since(self, cycle, port, **fields):
        return [e for e in self.messages(port, **fields) if e["cycle"] >= cycle]

    def moved(self, port, **fields):
        found = self.messages(port, **fields)
        assert found, f"no {port} message with {fields}"
        return found[0]["cycle"]


class StandInBoundary(SnoopProbe):
    """The owner's WriteBack reaches REQ one cycle later in each trial,
    counted from r's request, until it meets the snoop of that request
    outstanding."""

    request = None
    snoop = None

    async def run(self):
        bench = self.bench
        env = self.env
        owner, requester = 10, 11
        pipes = env.interconnect.pipes["req"]
        stood_in, snooped, delays = [], [], set()
        for release in range(1, 24):
            value = 0x5B00 + release
            line = self.fresh()
            await self.modify(owner, line, value)
            env.interconnect.hold("req", owner)
            env.interconnect.hold("req", requester)
            if self.request == "atomic":
                request = self.start(requester, "atomic", line, offset=0, size=1, amo_op=ADD, operand=1)
            elif self.request == "store":
                request = self.start(requester, "store", line, offset=8, value=0xC3C3, mode="readexclusive")
            else:
                request = self.start(requester, "load", line)
            writeback = self.start(owner, "evict", line)
            await self.until(lambda: pipes[owner].entries and pipes[requester].entries, what="both requests held")
            env.interconnect.release("req", requester)
            await ClockCycles(env.dut.clk, release)
            env.interconnect.release("req", owner)
            await request.wait()
            await writeback.wait()
            await bench.quiesce()

            accepted = self.moved("REQ", cluster=requester, line=line)
            sent = self.moved("REQ", cluster=owner, line=line, message="WriteBack")
            lead = sent - accepted
            txn = self.last_lookup(line, self.kind)
            pulls = self.messages("RSP_OUT", cluster=owner, message="WbPull", line=line)
            assert len(pulls) == 1, f"WriteBack {lead} cycles after the request: WbPulls {pulls}"
            pull = pulls[0]
            snoops = self.snoops_to(owner, line, since=accepted)
            if snoops:
                first = snoops[0][0]
                before = first - sent
                delays.add(first - accepted)
                assert before < LATEST_STAND_IN, \
                    f"the WriteBack moved on REQ {before} cycles before the {self.snoop} was first presented " \
                    f"and did not stand in for it"
                self.check_late(txn, pull, lead)
                snooped.append(lead)
                outcome = f"snooped, WriteBack {before} cycles before the snoop"
            else:
                assert txn.answers == {owner: STAND_IN}, f"lead {lead}: {txn.answers}"
                assert pull["inv_valid"] == 0 and pull["home_txn_id"] == txn.hid, pull
                stood_in.append(lead)
                outcome = "stood in"
            self.check_data(line, value, requester)
            self.logger.info("WriteBack %d cycles after the request: %s", lead, outcome)

        assert len(delays) == 1, f"the {self.snoop} was first presented after different delays: {sorted(delays)}"
        delay = delays.pop()
        latest = delay - LATEST_STAND_IN
        assert stood_in and max(stood_in) == latest, \
            f"snoop presented {delay} cycles after the request; WriteBacks that stood in {sorted(stood_in)}"
        assert latest + 1 in snooped, f"no trial with the WriteBack four cycles before the snoop: {sorted(snooped)}"

    def check_data(self, line, value, requester):
        pass


@pyuvm.test()
class StandInBoundaryFwdShared(StandInBoundary):
    """Rule: a WriteBack five or more cycles ahead of the FwdShared stands in.

    A WriteBack four or fewer cycles ahead of it leaves the owner to answer
    from its held data with FwdAck dirty, and is then looked up as stale."""

    request = "load"
    snoop = "FwdShared"
    kind = Kind.READ_SHARED

    def check_late(self, txn, pull, lead):
        assert txn.answers == {10: FWD_DIRTY}, f"lead {lead}: {txn.answers}"
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == 0xFF, pull

    def check_data(self, line, value, requester):
        assert self.memory(line) & WORD == value
        assert self.state(requester, line) == S and self.data(requester, line) & WORD == value


@pyuvm.test()
class StandInBoundaryFwdExclusive(StandInBoundary):
    """Rule: a WriteBack five or more cycles ahead of the FwdExclusive stands in.

    A WriteBack four or fewer cycles ahead of it leaves the owner to answer
    from its held data, and is then looked up as stale on E{r}."""

    request = "store"
    snoop = "FwdExclusive"
    kind = Kind.READ_EXCLUSIVE

    def check_late(self, txn, pull, lead):
        assert txn.answers == {10: FWD_DIRTY}, f"lead {lead}: {txn.answers}"
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == 0xFF, pull

    def check_data(self, line, value, requester):
        assert self.state(requester, line) == M and self.data(requester, line) & WORD == value


@pyuvm.test()
class StandInBoundaryInvalidate(StandInBoundary):
    """Rule: a WriteBack five or more cycles ahead of the Invalidate stands in.

    A WriteBack four or fewer cycles ahead of it is the forced answer of the
    Atomic's Invalidate, so every trial has one of the two outcomes."""

    request = "atomic"
    snoop = "Invalidate"
    kind = Kind.ATOMIC

    def check_late(self, txn, pull, lead):
        assert txn.answers == {10: FORCED}, f"lead {lead}: {txn.answers}"
        assert pull["inv_valid"] == 1 and pull["inv_txn_id"] == txn.hid and pull["home_txn_id"] == txn.hid, pull

    def check_data(self, line, value, requester):
        assert self.memory(line) & WORD == value + 1


@pyuvm.test()
class CompAckAndFwdAckOrder(SnoopProbe):
    """Rule: a forwarded transaction holds the line until both CompAck and FwdAck.

    The requester's CompAck and the owner's FwdAck (with the home copy) are
    held in turn while an Atomic waits on the line. They may arrive in either
    order, and the waiter's Invalidate is presented only after the later of
    them."""

    CASES = [
        ("E", "load", "owner"),
        ("M", "load", "owner"),
        ("E", "store", "owner"),
        ("M", "store", "owner"),
        ("M", "load", "requester"),
        ("E", "store", "requester"),
        ("gone", "store", "requester"),
    ]

    async def run(self):
        bench = self.bench
        env = self.env
        owner, requester, waiter = 4, 5, 6
        for state, operation, held in self.CASES:
            case = f"owner {state}, {operation}, {held} held"
            line = self.fresh()
            if state == "M":
                await self.modify(owner, line, 0x4D4D_0000 | len(self.messages("REQ")))
            else:
                await self.share(line, [owner])
            if state == "gone":
                await bench.evict(owner, line, silent=True)
            holder = owner if held == "owner" else requester
            env.interconnect.hold("rsp_in", holder)
            env.interconnect.hold("dat_in", holder)
            if operation == "store":
                request = self.start(requester, "store", line, offset=8, value=0x0505, mode="readexclusive")
            else:
                request = self.start(requester, "load", line)
            await self.until(lambda: self.snoops_to(owner, line), what=f"{case}: the forward")
            forward = self.snoops_to(owner, line)[0][2]
            if held == "owner":
                await self.until(lambda: self.messages("RSP_IN", cluster=requester, message="CompAck",
                                                       txn_id=forward.txn_id), what=f"{case}: r's CompAck")
            else:
                await self.until(lambda: [e for e in self.messages("RSP_IN", cluster=owner, txn_id=forward.txn_id)
                                          if e["message"].startswith("FwdAck")], what=f"{case}: o's FwdAck")
            atomic = self.start(waiter, "atomic", line, offset=16, size=1, amo_op=ADD, operand=3)
            await self.until(lambda: self.messages("REQ", cluster=waiter, line=line), what=f"{case}: the Atomic")
            await ClockCycles(env.dut.clk, 60)
            assert len(self.snoops_of(line)) == 1, f"{case}: the waiter snooped before the held answer"
            assert not self.messages("DAT_OUT", cluster=waiter, line=line), f"{case}: AtomicData too early"
            env.interconnect.release("rsp_in", holder)
            env.interconnect.release("dat_in", holder)
            await request.wait()
            await atomic.wait()
            await bench.quiesce()

            held_messages = [e for e in self.messages("RSP_IN", cluster=holder) + self.messages("DAT_IN", cluster=holder)
                             if e["txn_id"] == forward.txn_id and e["line"] == line]
            assert held_messages, f"{case}: nothing was held"
            last = max(e["cycle"] for e in held_messages)
            snoops = self.snoops_of(line)
            assert len(snoops) >= 2, f"{case}: snoops {[entry[2] for entry in snoops]}"
            assert snoops[1][0] > last, \
                f"{case}: the Atomic's Invalidate was presented at {snoops[1][0]}, the held answer moved at {last}"
            txn = self.last_lookup(line, Kind.READ_SHARED if operation == "load" else Kind.READ_EXCLUSIVE, requester)
            answer = {"E": FWD_CLEAN, "M": FWD_DIRTY, "gone": FWD_MISS}[state]
            assert txn.answers == {owner: answer}, f"{case}: {txn.answers}"
            self.logger.info("%s: the waiter's Invalidate %d cycles after the held answer", case, snoops[1][0] - last)

    def snoops_of(self, line):
        return [entry for entry in self.snoop_log if entry[2].addr >> 6 == line]


@pyuvm.test()
class SnoopPortStalled(SnoopProbe):
    """Rule: a WriteBack from a target of a queued Invalidate is its forced answer.

    SNP is held not ready for about 300 cycles while an Atomic's Invalidate
    is presented, and a second Atomic, a FwdShared and an 11-target
    Invalidate queue behind it. The owners then write their lines back. Each
    forced WbPull leaves within its bound although its Invalidate still
    waits, and the cluster drops that Invalidate when it arrives. Once the
    first Atomic is done, its owner takes the line again and another Atomic
    invalidates it behind the first Invalidate, and the second owner takes
    its line again and writes it back, which is voluntary."""

    async def run(self):
        bench = self.bench
        env = self.env
        first, second, shared, wide = self.fresh(4)
        await self.modify(2, first, 0x0202)
        await self.modify(3, second, 0x0303)
        await self.modify(4, shared, 0x0404)
        await self.share(wide, range(5, 16))

        before = len(self.snoop_log)
        env.snp.pacing = Pacing(stall=1.0)
        atomic_first = self.start(0, "atomic", first, offset=0, size=1, amo_op=ADD, operand=1)
        await self.until(lambda: int(env.dut.snp_valid.value), what="the first Invalidate presented")
        atomic_second = self.start(1, "atomic", second, offset=0, size=1, amo_op=ADD, operand=2)
        await self.until(lambda: self.messages("REQ", cluster=1, line=second), what="the second Atomic")
        await ClockCycles(env.dut.clk, 40)
        read = self.start(0, "load", shared)
        store = self.start(1, "store", wide, offset=8, value=0x0101, mode="readexclusive")
        await self.until(lambda: self.messages("REQ", cluster=0, line=shared) and
                         self.messages("REQ", cluster=1, line=wide), what="the ReadShared and ReadExclusive")
        await ClockCycles(env.dut.clk, 40)
        writebacks = [self.start(owner, "evict", line) for owner, line in ((2, first), (3, second), (4, shared))]
        await self.until(lambda: self.messages("RSP_OUT", cluster=2, message="WbPull", line=first),
                         limit=FORCED_WBPULL_BOUND + 20, what="the WbPull of the first owner")
        await ClockCycles(env.dut.clk, 60)
        again = None
        if atomic_first.is_set():
            await bench.store(2, first, 0x2222, offset=8, readexclusive=True)
            again = self.start(0, "atomic", first, offset=8, size=1, amo_op=ADD, operand=1)
            await self.until(lambda: len(self.messages("REQ", cluster=0, line=first)) == 2, what="the next Atomic")
        else:
            self.logger.info("AtomicData waits for its Invalidate to move, so the line is not used again meanwhile")
        written_back = atomic_second.is_set() and writebacks[1].is_set()
        if written_back:
            await bench.store(3, second, 0x3333, offset=16, readexclusive=True)
            await bench.evict(3, second)
        else:
            self.logger.info("the second Atomic waits for its Invalidate to move, so its line is not written back "
                             "again meanwhile")
        await ClockCycles(env.dut.clk, 60)
        assert len(self.snoop_log) == before, f"a snoop moved while snp_ready was low: {self.snoop_log[before:]}"
        assert int(env.dut.snp_valid.value), "SNP dropped valid while it waited for ready"
        released = env.clock_reset.cycle
        env.snp.pacing = Pacing()
        for done in [atomic_first, atomic_second, read, store] + writebacks + ([again] if again else []):
            await done.wait()
        await bench.quiesce()

        atomic = self.lookups(first, Kind.ATOMIC)[0]
        assert atomic.answers == {2: FORCED}, atomic.answers
        pull = self.messages("RSP_OUT", cluster=2, message="WbPull", line=first)
        assert len(pull) == (2 if again else 1) and pull[0]["inv_valid"] == 1 and \
            pull[0]["inv_txn_id"] == atomic.hid, pull
        wb_sent = self.moved("REQ", cluster=2, line=first, message="WriteBack")
        assert pull[0]["cycle"] - wb_sent <= FORCED_WBPULL_BOUND, \
            f"forced WbPull {pull[0]['cycle'] - wb_sent} cycles after its WriteBack"
        invalidate = self.snoops_to(2, first)
        assert len(invalidate) == len(pull) and invalidate[0][1] > pull[0]["cycle"], invalidate
        assert not self.messages("RSP_IN", cluster=2, message="InvAck"), "the first owner answered the Invalidate"
        assert not bench.cluster(2).line(first).dropped, "the first owner kept the dropped Invalidate"
        grant = self.moved("DAT_OUT", cluster=0, message="AtomicData", line=first)
        self.logger.info("first Atomic: WbPull at %d, AtomicData at %d, Invalidate moved at %d (SNP released at %d)",
                         pull[0]["cycle"], grant, invalidate[0][1], released)
        if again:
            later = self.lookups(first, Kind.ATOMIC)[1]
            self.expect(later, "E{2}", "I", Snoop.INVALIDATE, 1 << 2, Grant.ATOMIC_DATA)
            assert later.answers == {2: FORCED}, later.answers
            assert invalidate[1][2].txn_id == later.hid and invalidate[1][1] > invalidate[0][1], invalidate
            assert self.memory(first) >> 64 & WORD == 0x2223, f"line {self.memory(first):#x}"
            self.logger.info("the next Atomic has home txn_id %#x, the first %#x", later.hid, atomic.hid)
        if written_back:
            voluntary = self.last_lookup(second, Kind.WRITE_BACK, 3)
            self.expect(voluntary, "E{3}", "I", grant=Grant.WB_PULL_OWN)
            pull = self.messages("RSP_OUT", cluster=3, message="WbPull", line=second)[-1]
            assert pull["inv_valid"] == 0 and pull["home_txn_id"] == voluntary.hid, pull
            assert pull["cycle"] < released, "the voluntary WbPull waited for the queued Invalidate"
            assert self.memory(second) >> 128 & WORD == 0x3333, f"line {self.memory(second):#x}"

        outcomes = {}
        for owner, line, kind in ((3, second, Kind.ATOMIC), (4, shared, Kind.READ_SHARED)):
            txn = self.last_lookup(line, kind)
            pulls = self.messages("RSP_OUT", cluster=owner, message="WbPull", line=line)
            assert len(pulls) == (2 if owner == 3 and written_back else 1), pulls
            sent = self.moved("REQ", cluster=owner, line=line, message="WriteBack")
            answer = txn.answers[owner]
            if answer == FORCED:
                assert pulls[0]["inv_valid"] == 1 and pulls[0]["cycle"] - sent <= FORCED_WBPULL_BOUND, pulls
            elif answer == STAND_IN:
                assert not self.snoops_to(owner, line), f"{txn.describe()} snooped the WriteBack's source"
            else:
                assert kind == Kind.READ_SHARED and answer == FWD_DIRTY, f"{txn.describe()}: {answer}"
                assert pulls[0]["home_txn_id"] == 0xFF, pulls
            outcomes[txn.describe()] = answer
        self.logger.info("queued snoops against WriteBacks: %s", outcomes)

        readex = self.last_lookup(wide, Kind.READ_EXCLUSIVE)
        self.expect(readex, "S{5,6,7,8,9,10,11,12,13,14,15}", "E{1}", Snoop.INVALIDATE, 0xFFE0, Grant.DATA_E)
        assert set(readex.answers.values()) == {INV_ACK}, readex.answers
        assert self.memory(first) & WORD == 0x0203 and self.memory(second) & WORD == 0x0305
        assert self.memory(shared) & WORD == 0x0404 and self.data(0, shared) & WORD == 0x0404


@pyuvm.test()
class ManySharersMixedAnswers(SnoopProbe):
    """Rule: the grant of a wide Invalidate follows its last acknowledgment.

    Invalidates of all sixteen clusters or fifteen of them come from a
    ReadExclusive, an Atomic of a sharer and a back-invalidation. They are
    answered two per beat, on lane 1 alone, late, through held snoops, from
    sharers that dropped the line silently, and from sharers whose Upgrade or
    CleanEvict crosses the Invalidate. Every sharer is snooped exactly once."""

    async def run(self):
        bench = self.bench
        env = self.env
        env.rsp_in.lone_second_lane = 0.5
        readex_line, atomic_line = self.fresh(2, data=0)
        await self.share(readex_line, range(16))
        await self.share(atomic_line, range(16))

        # ReadExclusive of cluster 0 on S{0..15}
        for cluster in (7, 8, 9):
            await bench.evict(cluster, readex_line, silent=True)
        env.interconnect.hold("req", 5)
        env.interconnect.hold("req", 6)
        upgrade = self.start(5, "store", readex_line, offset=40, value=0x0505)
        evict = self.start(6, "evict", readex_line)
        for cluster in (10, 11):
            env.interconnect.hold("rsp_in", cluster)
        for cluster in (12, 13):
            env.interconnect.hold("snp", cluster)
        start = env.clock_reset.cycle
        store = self.start(0, "store", readex_line, offset=0, value=0x0F0F, mode="readexclusive")
        await self.until(lambda: len(self.messages("RSP_IN", message="InvAck", line=readex_line)) >= 11,
                         what="the InvAcks that are not held")
        await ClockCycles(env.dut.clk, 60)
        assert not self.since(start, "DAT_OUT", cluster=0, line=readex_line), "DataE before every InvAck"
        for cluster in (12, 13):
            env.interconnect.release("snp", cluster)
        await ClockCycles(env.dut.clk, 30)
        assert not self.since(start, "DAT_OUT", cluster=0, line=readex_line), "DataE before the late InvAcks"
        for cluster in (10, 11):
            env.interconnect.release("rsp_in", cluster)
        await store.wait()
        env.interconnect.release("req", 5)
        env.interconnect.release("req", 6)
        await upgrade.wait()
        await evict.wait()
        await bench.quiesce()

        txn = self.lookups(readex_line, Kind.READ_EXCLUSIVE, 0)[0]
        self.expect(txn, "S{0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15}", "E{0}", Snoop.INVALIDATE, 0xFFFE, Grant.DATA_E)
        self.check_invalidates(txn, readex_line, 0xFFFE, "DataE", 0)
        self.expect(self.last_lookup(readex_line, Kind.UPGRADE, 5), "E{0}", "E{0}", grant=Grant.NACK)
        self.expect(self.last_lookup(readex_line, Kind.CLEAN_EVICT, 6), "E{0}", "E{0}", grant=Grant.COMP)
        retry = self.last_lookup(readex_line, Kind.READ_EXCLUSIVE, 5)
        self.expect(retry, "E{0}", "E{5}", Snoop.FWD_EXCLUSIVE, 1 << 0, Grant.DATA_E)
        assert self.data(5, readex_line) & WORD == 0x0F0F and self.data(5, readex_line) >> 320 & WORD == 0x0505

        # Atomic of cluster 3 on S{0..15}, which invalidates its own copy too
        env.interconnect.hold("rsp_in", 15)
        env.interconnect.hold("snp", 1)
        start = env.clock_reset.cycle
        atomic = self.start(3, "atomic", atomic_line, offset=24, size=1, amo_op=ADD, operand=0x33)
        await self.until(lambda: len(self.messages("RSP_IN", message="InvAck", line=atomic_line)) >= 14,
                         what="the Atomic's InvAcks that are not held")
        await ClockCycles(env.dut.clk, 40)
        env.interconnect.release("snp", 1)
        await ClockCycles(env.dut.clk, 20)
        assert not self.since(start, "DAT_OUT", cluster=3, line=atomic_line), "AtomicData before every InvAck"
        env.interconnect.release("rsp_in", 15)
        await atomic.wait()
        await bench.quiesce()
        txn = self.last_lookup(atomic_line, Kind.ATOMIC, 3)
        self.expect(txn, "S{0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15}", "I", Snoop.INVALIDATE, ALL_CLUSTERS,
                    Grant.ATOMIC_DATA)
        self.check_invalidates(txn, atomic_line, ALL_CLUSTERS, "AtomicData", 3)
        assert self.memory(atomic_line) >> 192 & WORD == 0x33

        # back-invalidation of S{0..15} by a fill of cluster 0 in a one-way set
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=37)
        bench.init_lines([victim, newcomer])
        await self.share(victim, range(16))
        env.interconnect.hold("rsp_in", 9)
        fill = self.start(0, "load", newcomer)
        await self.until(lambda: len(self.messages("RSP_IN", message="InvAck", line=victim)) >= 15,
                         what="the slot's InvAcks that are not held")
        await ClockCycles(env.dut.clk, 40)
        assert not [s for s in self.seen("retire") if s.is_slot and s.line == victim], "the slot completed early"
        env.interconnect.release("rsp_in", 9)
        await fill.wait()
        await bench.quiesce()
        slot = [s for s in self.seen("evict") if s.line == victim]
        assert len(slot) == 1, [s.describe() for s in slot]
        assert slot[0].answers == {c: INV_ACK for c in range(16)}, slot[0].answers
        self.check_invalidates(slot[0], victim, ALL_CLUSTERS, None, 0)
        assert self.entry(victim) == "I" and self.entry(newcomer) == "E{0}"
        assert self.lone_second_lane[0], "no InvAck came on lane 1 alone"

    def check_invalidates(self, txn, line, targets, grant, requester):
        sent = [entry for entry in self.snoop_log if entry[2].addr >> 6 == line and entry[2].txn_id == txn.hid
                and entry[1] >= txn.cycle]
        union = 0
        for _, _, msg in sent:
            assert msg.opcode == Snoop.INVALIDATE and not union & msg.targets, \
                f"{txn.describe()}: Invalidates {[hex(m.targets) for _, _, m in sent]}"
            union |= msg.targets
        assert union == targets, f"{txn.describe()}: Invalidates reach {union:#06x}, not {targets:#06x}"
        acks = [e["cycle"] for e in self.messages("RSP_IN", message="InvAck", line=line, txn_id=txn.hid)]
        assert len(acks) == bin(targets).count("1"), f"{len(acks)} InvAcks for {txn.describe()}"
        lanes = self.lane_counts(acks)
        self.logger.info("%s: %d Invalidate messages, InvAcks in %s", txn.describe(), len(sent), lanes)
        if grant is not None:
            granted = [e["cycle"] for e in self.messages("DAT_OUT", cluster=requester, message=grant, line=line)
                       if e["cycle"] >= txn.cycle]
            assert len(granted) == 1, f"{grant} for {txn.describe()} at {granted}"
            granted = granted[0]
            assert granted > max(acks), f"{grant} at {granted}, last InvAck at {max(acks)}"

    @staticmethod
    def lane_counts(cycles):
        beats = {}
        for cycle in cycles:
            beats[cycle] = beats.get(cycle, 0) + 1
        return {"beats of two": sum(1 for n in beats.values() if n == 2), "beats of one": sum(
            1 for n in beats.values() if n == 1)}


@pyuvm.test()
class UpgradeAgainstEachRequest(SnoopProbe):
    """Rule: an Upgrade is Nacked exactly when its entry no longer records r.

    Cluster 1's Upgrade of a line it shares is held in the interconnect
    while another request of the line is served: an Atomic or an I/O write
    that invalidates every sharer, a ReadShared that adds a sharer, or a
    CleanEvict that removes one. An Upgrade that wins invalidates exactly the
    sharers that the entry records at its lookup."""

    async def run(self):
        bench = self.bench
        env = self.env
        bench.io_enabled = True
        upgrader = 1
        for winner in ("atomic", "write", "readshared", "cleanevict"):
            line = self.fresh(data=0)
            sharers = [upgrader, 2, 3] if winner == "cleanevict" else [upgrader, 2]
            await self.share(line, sharers)
            env.interconnect.hold("req", upgrader)
            upgrade = self.start(upgrader, "store", line, offset=8, value=0x0808)
            await self.until(lambda: env.interconnect.pipes["req"][upgrader].entries, what="the held Upgrade")
            if winner == "atomic":
                await bench.atomic(2, line, 0, ADD, 0x22)
            elif winner == "write":
                await bench.io_write((line << 6) + 16, bytes([0x77] * 8), awid=5)
            elif winner == "readshared":
                await bench.load(4, line)
            else:
                await bench.evict(2, line)
            await ClockCycles(env.dut.clk, 20)
            env.interconnect.release("req", upgrader)
            await upgrade.wait()
            await bench.quiesce()

            first = self.lookups(line, Kind.UPGRADE, upgrader)[0]
            if winner in ("atomic", "write"):
                self.expect(first, "I", "I", grant=Grant.NACK)
                retry = self.last_lookup(line, Kind.READ_EXCLUSIVE, upgrader)
                self.expect(retry, "I", "E{1}", grant=Grant.DATA_E)
                assert retry.seq > first.seq
            elif winner == "readshared":
                self.expect(first, "S{1,2,4}", "E{1}", Snoop.INVALIDATE, 1 << 2 | 1 << 4, Grant.GRANT_M)
            else:
                self.expect(first, "S{1,3}", "E{1}", Snoop.INVALIDATE, 1 << 3, Grant.GRANT_M)
            value = self.data(upgrader, line)
            assert self.state(upgrader, line) == M and value >> 64 & WORD == 0x0808, f"{winner}: {value:#x}"
            if winner == "atomic":
                assert value & WORD == 0x22, f"{winner}: {value:#x}"
            if winner == "write":
                assert value >> 128 & WORD == 0x7777_7777_7777_7777, f"{winner}: {value:#x}"
            self.logger.info("Upgrade against %s: %s", winner, first.decision.describe())


@pyuvm.test()
class DatOutStalled(SnoopProbe):
    """Rule: RSP in and DAT in stay ready while DAT out is held and buffer lines run out.

    DAT out is held not ready for 400 cycles while fills, forwards that
    bring a home copy, forwards answered with a miss, forwards whose data
    goes straight to the requester and Atomics on M lines all need it or a
    data buffer line. A message that brings data back waits for a buffer
    line, and every grant leaves once DAT out moves again."""

    async def run(self):
        bench = self.bench
        env = self.env
        dirty = self.fresh(8)
        clean = self.fresh(4)
        gone = self.fresh(4)
        atomic_lines = self.fresh(4)
        misses = self.fresh(80)
        for index, line in enumerate(dirty):
            await self.modify(index % 4, line, 0xD000 + index)
        for line in clean + gone:
            await bench.load(4, line)
        await bench.quiesce()
        for line in gone:
            await bench.evict(4, line, silent=True)
        for index, line in enumerate(atomic_lines):
            await self.modify(5, line, 0xA000 + index)

        waited = []
        rvalid, rready = env.dut.m_axi_rvalid, env.dut.m_axi_rready
        env.clock_reset.on_edge(lambda: waited.append(1) if int(rvalid.value) and not int(rready.value) else None, 0)
        env.dat_out.pacing = Pacing(stall=1.0)
        start = env.clock_reset.cycle
        done = [self.start(8 + index, "store", line, offset=8, value=0xE0E0, mode="readexclusive")
                for index, line in enumerate(clean)]
        done += [self.start(12 + index, "load", line) for index, line in enumerate(gone)]
        done += [self.start(6, "atomic", line, offset=0, size=1, amo_op=ADD, operand=0x10) for line in atomic_lines]
        done += [self.start(index % 16, "load", line) for index, line in enumerate(misses)]

        # the forwards that need a buffer line for the home copy come once memory read data waits for
        # a line, and half of their owners write the line back meanwhile
        full = env.build_config.trackers > 64
        if full:
            await self.until(lambda: waited, limit=300, what="memory read data waiting for a buffer line")
        else:
            await ClockCycles(env.dut.clk, 200)
        done += [self.start(8 + index % 8, "load", line) for index, line in enumerate(dirty)]
        # a reader held back by its Retries sends its read only after DAT out moves again
        for _ in range(300):
            if all(self.messages("REQ", cluster=8 + index % 8, line=line) for index, line in enumerate(dirty)):
                break
            await ClockCycles(env.dut.clk, 1)
        await ClockCycles(env.dut.clk, 30)
        done += [self.start(index, "evict", line) for index, line in enumerate(dirty[:4])]
        await ClockCycles(env.dut.clk, max(1, start + 400 - env.clock_reset.cycle))
        assert not self.since(start + 1, "DAT_OUT"), "DAT out moved while dat_out_ready was low"
        if not full:
            self.logger.info("the %d trackers of this build cannot hold every data buffer line",
                             env.build_config.trackers)
        env.dat_out.pacing = Pacing(stall=0.3, delay=(0, 2))
        await self.until(lambda: all(event.is_set() for event in done), limit=8000, what="every request")
        await bench.quiesce()

        self.logger.info("memory R waited for a buffer line in %d cycles", len(waited))
        for index, line in enumerate(dirty):
            owner = index % 4
            txn = self.last_lookup(line, Kind.READ_SHARED)
            answer = txn.answers.get(owner)
            assert self.memory(line) & WORD == 0xD000 + index, f"line {line:#x}: {self.memory(line):#x}"
            assert self.data(8 + index % 8, line) & WORD == 0xD000 + index
            if index >= 4:
                assert answer == FWD_DIRTY, f"{txn.describe()}: {answer}"
                continue
            evicted = [e for e in self.messages("REQ", cluster=owner, line=line) if e["cycle"] > start][-1:]
            assert evicted, f"no eviction of line {line:#x} by {owner}"
            pulls = self.messages("RSP_OUT", cluster=owner, message="WbPull", line=line)
            if answer is None:
                assert str(txn.decision.before) == "I", txn.decision.describe()
                outcome = "the WriteBack looked up first"
            elif answer == STAND_IN:
                assert pulls[-1]["inv_valid"] == 0 and pulls[-1]["home_txn_id"] == txn.hid, pulls
                outcome = "stood in"
            else:
                assert answer == FWD_DIRTY, f"{txn.describe()}: {answer}"
                if evicted[0]["message"] == "WriteBack":
                    assert pulls[-1]["home_txn_id"] == 0xFF, pulls
                    snoop = self.snoops_to(owner, line, since=start)[0]
                    outcome = f"stale, the WriteBack {snoop[0] - evicted[0]['cycle']} cycles before the FwdShared"
                else:
                    outcome = f"{evicted[0]['message']} after the FwdShared"
            self.logger.info("%s against the owner's eviction: %s", txn.describe(), outcome)
        for line in clean:
            assert self.last_lookup(line, Kind.READ_EXCLUSIVE).answers == {4: FWD_CLEAN}
        for line in gone:
            assert self.last_lookup(line, Kind.READ_SHARED).answers == {4: FWD_MISS}
        for index, line in enumerate(atomic_lines):
            assert self.last_lookup(line, Kind.ATOMIC).answers == {5: FORCED}
            assert self.memory(line) & WORD == 0xA010 + index


@pyuvm.test()
class DataBufferFill(SnoopProbe):
    """Rule: memory read data waits for a buffer line only while every line is in use.

    DAT out is held not ready while 40 ReadShared misses (28 on the reduced
    build) fill from memory, and then an I/O read of a line in I. Each fill
    keeps its line until its DataE leaves and the I/O read holds one more, so
    fewer than 64 lines are in use. Memory R must take every beat, and the
    I/O read must complete, while DAT out is still held."""

    async def run(self):
        bench = self.bench
        env = self.env
        dut = env.dut
        bench.io_enabled = True
        count = min(40, env.build_config.trackers - 4)
        misses = self.fresh(count)
        uncached = self.fresh()
        taken, waiting = [], []

        def sample():
            if not env.clock_reset.in_reset and int(dut.m_axi_rvalid.value):
                (taken if int(dut.m_axi_rready.value) else waiting).append(env.clock_reset.cycle)

        env.clock_reset.on_edge(sample, 0)
        env.dat_out.pacing = Pacing(stall=1.0)
        done = [self.start(index % 16, "load", line) for index, line in enumerate(misses)]
        await self.until(lambda: len([e for e in self.messages("REQ") if e["line"] in misses]) == count,
                         what="every miss on REQ")
        await ClockCycles(env.dut.clk, 150)
        read = cocotb.start_soon(bench.io_read(uncached << 6, 64, arid=1))
        await ClockCycles(env.dut.clk, 200)
        read_done = read.done()
        beats, waited = len(taken), list(waiting)
        env.dat_out.pacing = Pacing()
        await self.until(lambda: all(event.is_set() for event in done), limit=4000, what="every miss")
        await read
        await bench.quiesce()

        self.logger.info("%d misses: memory R took %d beats and waited in %d cycles while DAT out was held, "
                         "the I/O read %s", count, beats, len(waited), "completed" if read_done else "waited")
        assert not waited, f"memory R waited from cycle {waited[0]} after {beats} beats, with {count} misses " \
                           f"and one I/O read holding buffer lines"
        assert read_done, "the I/O read of a line in I waited for DAT out"


@pyuvm.test()
class SnoopStorm(BenchTest):
    """Rule: every snoop outcome under SNP and DAT out backpressure matches the model.

    Sixteen clusters load, store, update and evict eight lines while SNP,
    DAT out and RSP out are back-pressured in long stretches, snoops and
    their answers take up to 16 cycles through the interconnect, and RSP in
    carries lone answers on lane 1. The traffic runs for at least 4,000
    cycles and until every wanted outcome has been seen, at most 16,000, and
    every value is checked against the golden history."""

    least_cycles = 4000
    most_cycles = 16000
    wanted = {"FWD_SHARED FwdAck clean", "FWD_SHARED FwdAck dirty", "FWD_SHARED FwdAck miss",
              "FWD_EXCLUSIVE FwdAck clean", "FWD_EXCLUSIVE FwdAck dirty", "FWD_EXCLUSIVE FwdAck miss",
              "INVALIDATE forced WriteBack", "NACK", "GRANT_M", "WB_PULL_DISCARD", "wide Invalidate",
              "lane 1 alone"}

    def configure(self):
        config = busy_config(memory_latency=(20, 60), stall=0.2, transit=(0, 4))
        config.snp = Pacing(stall=0.5, delay=(0, 6))
        config.dat_out = Pacing(stall=0.3, delay=(0, 4))
        config.interconnect.set_latency(0, 16, channels=("snp", "rsp_in", "peer"))
        return config

    def prepare(self):
        self.working_set = self.lines(8, stride=11)
        self.bench.init_lines(self.working_set)
        self.bench.check_every_cycle()
        self.lone_second_lane = count_lone_second_lane(self.env)
        self.txns = []
        self.bench.listeners.append(lambda kind, cycle, payload: self.txns.append(payload) if kind == "active"
                                    else None)

    def outcomes(self):
        seen = set()
        for txn in self.txns:
            d = txn.decision
            if d is None or txn.is_slot:
                continue
            seen.add(d.grant.name)
            for answer in txn.answers.values():
                if answer is not None:
                    seen.add(f"{d.snoop.name} {answer}")
            if d.snoop == Snoop.INVALIDATE and bin(d.targets).count("1") >= 4:
                seen.add("wide Invalidate")
        if self.lone_second_lane[0]:
            seen.add("lane 1 alone")
        return seen

    async def body(self):
        bench = self.bench
        self.env.rsp_in.lone_second_lane = 0.5
        running = [True]
        mix = {"load": 40, "store": 25, "atomic": 5, "evict": 15, "silent": 15}
        for cluster in bench.clusters:
            # each line is the usual line of two clusters, which often hold it alone and drop it silently
            lines = self.working_set + [self.working_set[cluster.index % len(self.working_set)]] * 8
            cluster.workload = RandomWorkload(cluster.rng, lines, mix=mix, depth=2, rate=0.4,
                                              stop=lambda: not running[0])
        elapsed = 0
        while elapsed < self.least_cycles or (self.wanted - self.outcomes() and elapsed < self.most_cycles):
            await ClockCycles(self.env.dut.clk, 1000)
            elapsed += 1000
        running[0] = False
        await self.finish()

        seen = self.outcomes()
        self.logger.info("%d cycles, %d lookups, %d answers on lane 1 alone, outcomes: %s", elapsed, len(self.txns),
                         self.lone_second_lane[0], sorted(seen))
        missing = self.wanted - seen
        assert not missing, f"outcomes not reached in {elapsed} cycles: {sorted(missing)}"
