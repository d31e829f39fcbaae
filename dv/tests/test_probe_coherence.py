import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import RandomWorkload
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [8117]
EXTRA_SEEDS = {"SetStorm": [8118, 8119], "PoolFullHotLines": [8120], "ExclusiveStorm": [8121]}

WAY_MASK = 0x0200
FULL_MIX = {"load": 45, "store": 25, "atomic": 5, "evict": 15, "silent": 10}
WRITE_MIX = {"load": 25, "store": 40, "atomic": 25, "evict": 10}


def word(value, index):
    return value >> (64 * index) & WORD


class ProbeTest(FlowTest):
    async def one_way_set(self, count, set_index):
        """Fresh lines of one set, with partition 0 kept to way 0, so that
        every allocation in the set evicts the line placed before it."""
        await self.bench.write_register(WAY_MASK, 0x0001)
        lines = self.same_set(count, set_index=set_index)
        self.bench.init_lines(lines, {line: 0 for line in lines})
        return lines


@pyuvm.test()
class UpgradeStorm(ProbeTest):
    """Eight sharers send an Upgrade of one line in the same few cycles. The
    first accepted invalidates the other seven and gets the only GrantM. Each
    of the others is Nacked, comes back as ReadExclusive, and takes the line
    in M from the owner before it, so every store lands in the final line."""

    async def body(self):
        bench = self.bench
        line = self.fresh(data=0)
        sharers = list(range(2, 10))
        await self.share(line, sharers)
        assert self.entry(line) == "S{2,3,4,5,6,7,8,9}", self.entry(line)

        stores = [self.start(cluster, "store", line, offset=8 * index, value=0x5100 + cluster)
                  for index, cluster in enumerate(sharers)]
        for done in stores:
            await done.wait()
        await bench.quiesce()

        upgrades = self.lookups(line, Kind.UPGRADE)
        assert len(upgrades) == len(sharers), [t.describe() for t in upgrades]
        winners = [t for t in upgrades if t.decision.grant == Grant.GRANT_M]
        assert len(winners) == 1, [t.decision.describe() for t in upgrades]
        winner = winners[0]
        assert winner is upgrades[0], f"{winner.describe()} won but was not looked up first"
        others = sum(1 << c for c in sharers if c != winner.requester)
        self.expect(winner, "S{2,3,4,5,6,7,8,9}", f"E{{{winner.requester}}}", Snoop.INVALIDATE, others,
                    Grant.GRANT_M)
        assert len(self.messages("RSP_OUT", message="GrantM")) == 1
        assert len(self.messages("RSP_OUT", message="Nack")) == len(sharers) - 1
        assert len(self.lookups(line, Kind.READ_EXCLUSIVE)) == len(sharers) - 1

        value = await bench.load(15, line)
        for index, cluster in enumerate(sharers):
            assert word(value, index) == 0x5100 + cluster, f"word {index}: {word(value, index):#x}"
        await self.finish()


class StandInWriteUnique(ProbeTest):
    """o's voluntary WriteBack waits in the chain behind an I/O WriteUnique
    of its line and stands in for the Invalidate of o."""

    write_offset = 0
    written = bytes(64)

    async def body(self):
        bench = self.bench
        env = self.env
        owner = 12
        value = 0x0C0C_0C0C_0C0C_0C0C
        line = self.fresh(data=0)
        bench.io_enabled = True

        await self.hold_modified(owner, line, value, offset=16)
        write = cocotb.start_soon(env.io.write((line << 6) + self.write_offset, self.written, awid=3))
        await ClockCycles(env.dut.clk, 40)
        await self.send_held_writeback(owner, line)
        response = await write
        await bench.quiesce()

        txn = self.last_lookup(line, Kind.WRITE_UNIQUE)
        assert txn.answers == {owner: "WriteBack in the chain"}, txn.answers
        self.expect(txn, f"E{{{owner}}}", "I", Snoop.INVALIDATE, 1 << owner)
        assert not [e for e in self.messages("SNP", cluster=owner, line=line) if e["cycle"] >= txn.cycle]
        pulls = self.messages("RSP_OUT", cluster=owner, message="WbPull")
        assert len(pulls) == 1 and pulls[0]["inv_valid"] == 0, pulls
        assert not self.lookups(line, Kind.WRITE_BACK), "the stand-in WriteBack was looked up"
        assert response.resp == 0, f"BRESP {response.resp}"
        expected = bytearray(64)
        if len(self.written) < 64:
            expected[16:24] = value.to_bytes(8, "little")
        expected[self.write_offset:self.write_offset + len(self.written)] = self.written
        got = self.memory(line).to_bytes(64, "little")
        assert got == bytes(expected), f"memory {got.hex()}, expected {bytes(expected).hex()}"
        self.check_pull(pulls[0], txn)
        await self.finish()

    def check_pull(self, pull, txn):
        pass


@pyuvm.test()
class StandInForPartialWriteUnique(StandInWriteUnique):
    """The WriteUnique writes 4 of the 8 bytes that o stored. o's data is
    pulled into the transaction's line and merged under them, and the full
    line goes to memory."""

    write_offset = 20
    written = bytes([0xA1, 0xA2, 0xA3, 0xA4])

    def check_pull(self, pull, txn):
        assert pull["home_txn_id"] == txn.hid, f"WbPull names {pull['home_txn_id']:#x}, not {txn.hid:#x}"


@pyuvm.test()
class StandInForFullWriteUnique(StandInWriteUnique):
    """A full-line WriteUnique writes its own line whatever o's stand-in
    WriteBack holds."""

    write_offset = 0
    written = bytes(0x40 + k for k in range(64))


@pyuvm.test()
class LateOwnerWithEviction(ProbeTest):
    """o holds the line in M and answers r's FwdShared late: its FwdAck and
    home copy are held for 150 cycles while a ReadExclusive and an Atomic
    wait on the line and another line of the set evicts it. The slot waits
    behind r's transaction, the waiters are served after the slot, and the
    line ends with every write in order."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = await self.one_way_set(2, set_index=21)
        owner, reader, writer, atomic_user, evictor = 3, 4, 5, 6, 7

        await self.modify(owner, victim, 0x0303_0303)
        env.interconnect.hold("rsp_in", owner)
        env.interconnect.hold("dat_in", owner)
        read = self.start(reader, "load", victim)
        await self.until(lambda: self.messages("SNP", cluster=owner, message="FwdShared", line=victim),
                         what="the FwdShared to o")
        store = self.start(writer, "store", victim, offset=8, value=0x0505_0505, mode="readexclusive")
        atomic = self.start(atomic_user, "atomic", victim, offset=16, size=1, amo_op=1, operand=7)
        await self.until(lambda: self.messages("REQ", cluster=writer, line=victim) and
                         self.messages("REQ", cluster=atomic_user, line=victim), what="the waiters at the home")
        fill = self.start(evictor, "load", newcomer)
        await ClockCycles(env.dut.clk, 150)
        env.interconnect.release("rsp_in", owner)
        env.interconnect.release("dat_in", owner)
        for done in (read, store, atomic, fill):
            await done.wait()
        await bench.quiesce()

        slots = [s for s in self.seen("evict") if s.line == victim]
        assert slots, "the newcomer did not evict the victim"
        shared = self.last_lookup(victim, Kind.READ_SHARED, reader)
        assert shared.answers == {owner: "FwdAck dirty"}, shared.answers
        assert slots[0].answers == {owner: "InvAck", reader: "InvAck"}, slots[0].answers
        exclusive = self.last_lookup(victim, Kind.READ_EXCLUSIVE, writer)
        self.expect(exclusive, "I", f"E{{{writer}}}", grant=Grant.DATA_E)
        update = self.last_lookup(victim, Kind.ATOMIC, atomic_user)
        self.expect(update, f"E{{{writer}}}", "I", Snoop.INVALIDATE, 1 << writer, Grant.ATOMIC_DATA)
        old = self.messages("DAT_OUT", cluster=atomic_user, message="AtomicData")[-1]["value"]
        assert old == 0, f"AtomicData {old:#x}"
        value = await bench.load(9, victim)
        assert word(value, 0) == 0x0303_0303 and word(value, 1) == 0x0505_0505 and word(value, 2) == 7, \
            f"line {value:#x}"
        await self.finish()


@pyuvm.test()
class LateSlotAnswersWithWaiters(ProbeTest):
    """A back-invalidation of S{1, 2} waits for a late InvAck of cluster 1,
    and its Invalidate to cluster 2 is held, while cluster 2's Upgrade, a
    ReadShared and a ReadExclusive queue behind the slot. Every waiter finds
    the line absent or as the waiter before it left it, and the Upgrade is
    Nacked and sent again as ReadExclusive."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, newcomer = await self.one_way_set(2, set_index=25)
        late, upgrader, evictor, reader, writer = 1, 2, 3, 4, 5
        await self.share(victim, [late, upgrader])

        env.interconnect.hold("snp", upgrader)
        env.interconnect.hold("rsp_in", late)
        fill = self.start(evictor, "load", newcomer)
        await self.until(lambda: self.messages("SNP", cluster=late, message="Invalidate", line=victim),
                         what="the slot's Invalidate")
        upgrade = self.start(upgrader, "store", victim, offset=8, value=0x0202)
        await self.until(lambda: self.messages("REQ", cluster=upgrader, message="Upgrade"), what="the Upgrade")
        read = self.start(reader, "load", victim)
        await self.until(lambda: self.messages("REQ", cluster=reader, line=victim), what="the ReadShared")
        store = self.start(writer, "store", victim, offset=16, value=0x0505, mode="readexclusive")
        await self.until(lambda: self.messages("REQ", cluster=writer, line=victim), what="the ReadExclusive")
        await ClockCycles(env.dut.clk, 100)
        assert not read.is_set() and not store.is_set(), "a waiter was served before the slot completed"
        env.interconnect.release("snp", upgrader)
        env.interconnect.release("rsp_in", late)
        for done in (upgrade, fill, read, store):
            await done.wait()
        await bench.quiesce()

        slot = [s for s in self.seen("evict") if s.line == victim][0]
        assert slot.answers == {late: "InvAck", upgrader: "InvAck"}, slot.answers
        self.expect(self.lookups(victim, Kind.UPGRADE, upgrader)[0], "I", "I", grant=Grant.NACK)
        self.expect(self.last_lookup(victim, Kind.READ_SHARED, reader), "I", f"E{{{reader}}}", grant=Grant.DATA_E)
        self.expect(self.last_lookup(victim, Kind.READ_EXCLUSIVE, writer), f"E{{{reader}}}", f"E{{{writer}}}",
                    Snoop.FWD_EXCLUSIVE, 1 << reader)
        self.expect(self.last_lookup(victim, Kind.READ_EXCLUSIVE, upgrader), f"E{{{writer}}}",
                    f"E{{{upgrader}}}", Snoop.FWD_EXCLUSIVE, 1 << writer)
        value = await bench.load(9, victim)
        assert word(value, 1) == 0x0202 and word(value, 2) == 0x0505, f"line {value:#x}"
        await self.finish()


class RandomProbe(BenchTest):
    mix = FULL_MIX
    cycles = 2500
    depth = 2
    rate = 0.4
    way_mask = None
    memory_latency = (20, 60)
    write_latency = (10, 30)
    stall = 0.25

    def configure(self):
        config = busy_config(memory_latency=self.memory_latency, stall=self.stall)
        config.memory.write_latency = self.write_latency
        return config

    def working_lines(self):
        return self.lines(24, stride=5)

    def prepare(self):
        self.working_set = self.working_lines()
        self.bench.init_lines(sorted(set(self.working_set)))
        self.bench.check_every_cycle()
        self.evictions = 0
        self.bench.listeners.append(self.count_evictions)

    def count_evictions(self, kind, cycle, payload):
        if kind == "evict":
            self.evictions += 1

    async def body(self):
        bench = self.bench
        if self.way_mask is not None:
            await bench.write_register(WAY_MASK, self.way_mask)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix=self.mix, depth=self.depth,
                                              rate=self.rate, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, self.cycles)
        running[0] = False
        await self.finish()
        accepted = len(bench.model.admission.acceptances)
        refused = len(bench.model.admission.refusals)
        self.logger.info("%d acceptances, %d refusals, %d evictions, %d reads checked", accepted, refused,
                         self.evictions, bench.golden.checked)
        self.check_figures(accepted, refused)

    def check_figures(self, accepted, refused):
        assert accepted > self.cycles // 30, f"only {accepted} acceptances in {self.cycles} cycles"


@pyuvm.test()
class SetStorm(RandomProbe):
    """Sixteen clusters load, store, update and evict ten lines of one set
    with two ways allowed and no limit on overlap, so that lookups of
    different lines of the set, evictions of lines with waiters and slots
    behind active transactions meet at once."""

    way_mask = 0x0003

    def working_lines(self):
        return self.same_set(10, set_index=11)

    def check_figures(self, accepted, refused):
        super().check_figures(accepted, refused)
        assert self.evictions > accepted // 10, f"only {self.evictions} evictions in {accepted} acceptances"


@pyuvm.test()
class PoolFullHotLines(RandomProbe):
    """Slow memory and eight requests in flight per cluster fill the tracker
    pool, while half the requests go to three hot lines, so that refused
    requests, credits and long chains of waiters meet on the same lines."""

    depth = 8
    rate = 0.9
    memory_latency = (150, 250)
    cycles = 2000
    stall = 0.1

    def working_lines(self):
        hot = self.lines(3, base=0x46000, stride=7)
        return hot * 15 + self.lines(45, stride=5)

    def check_figures(self, accepted, refused):
        super().check_figures(accepted, refused)
        assert refused > 0, "no request was refused, so the pool never filled"


@pyuvm.test()
class ExclusiveStorm(RandomProbe):
    """Stores and Atomics from every cluster on two lines, so that
    ReadExclusive, Upgrade, forced WriteBacks and Atomics on M lines follow
    each other in every order."""

    mix = WRITE_MIX
    depth = 1
    rate = 0.5

    def working_lines(self):
        return self.lines(2, base=0x47000, stride=9)


@pyuvm.test()
class ResetMidRace(ProbeTest):
    """A reset lands while a back-invalidation waits on a held sharer, a
    WriteBack crosses an Invalidate, a CompAck is held and random traffic
    runs on lines of their own. After the init walk, which restores every
    way to partition 0, the same lines are used at once, and every value must
    come from what memory held at the reset."""

    def configure(self):
        return busy_config(stall=0.1)

    async def body(self):
        bench = self.bench
        env = self.env
        lines = await self.one_way_set(3, set_index=29)
        others = self.fresh(6)
        await self.share(lines[1], [2, 3])
        await bench.store(4, others[0], 0x4444, readexclusive=True)

        # open races: a slot waiting on a held InvAck, a WriteBack held
        # against an Atomic's Invalidate, and a ReadExclusive whose CompAck is held
        env.interconnect.hold("rsp_in", 2)
        env.interconnect.hold("req", 4)
        env.interconnect.hold("rsp_in", 5)
        self.start(1, "store", lines[0], value=0x1111, mode="readexclusive")
        self.start(4, "evict", others[0])
        self.start(6, "atomic", others[0], offset=8, size=1, amo_op=1, operand=1)
        self.start(5, "store", others[1], value=0x5555, mode="readexclusive")
        running = [True]
        for cluster in range(8, 16):
            model = bench.cluster(cluster)
            model.workload = RandomWorkload(model.rng, others[2:], depth=2, rate=0.5,
                                            stop=lambda: not running[0])
        await ClockCycles(env.dut.clk, 120)
        assert [s for s in self.seen("evict") if s.line == lines[1]], "no back-invalidation was open"
        running[0] = False
        await env.clock_reset.reset(6, offset_ns=0.7)
        await env.wait_init()

        image = {line: self.memory(line) for line in lines + others}
        first = [(1, lines[0]), (4, others[0]), (7, lines[1]), (5, others[1])]
        for cluster, line in first:
            value = await bench.load(cluster, line)
            assert value == image[line], f"line {line:#x} reads {value:#x} after the reset, not {image[line]:#x}"

        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, lines + others, depth=2, rate=0.4,
                                              stop=lambda: not running[0])
        await ClockCycles(env.dut.clk, 1000)
        running[0] = False
        await self.finish()
