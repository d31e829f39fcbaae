import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import busy_config
from mhn_tb.cluster import I, M, Op, S
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [3301]

MEM_STATUS = 0x0420
MEM_INFO = 0x042C
IRQ_STATUS = 0x0008
SLVERR = 2


def first_id(cluster, txn_id):
    """Makes txn_id the next one the cluster model hands out."""
    cluster.free_ids.remove(txn_id)
    cluster.free_ids.appendleft(txn_id)


class WritebackTest(FlowTest):
    def wbpulls(self, cluster):
        return self.messages("RSP_OUT", cluster=cluster, message="WbPull")

    async def refused_writeback(self, victim, value):
        """A line modified by the victim, whose WriteBack is refused because
        exhaust() holds every tracker the victim can take."""
        line = self.fresh()
        await self.modify(victim, line, value)
        reads = await self.exhaust(victim)
        writeback = self.start(victim, "evict", line)
        await self.until(lambda: self.bench.cluster(victim).retries > 0, what="Retry for the WriteBack")
        return line, reads, writeback

    async def hold_credited(self, victim):
        """Frees the victim's trackers and holds its credited re-send in the interconnect."""
        self.env.interconnect.hold("req", victim)
        self.env.interconnect.release("snp", 8)
        await self.until(lambda: self.bench.cluster(victim).grants > 0, what="CreditGrant")


@pyuvm.test()
class WritebackVoluntary(WritebackTest):
    """E{r} with r in M: WbPull naming the transaction, the line written to
    memory, entry I."""

    async def body(self):
        line = self.fresh()
        await self.modify(2, line, 0x2020_2020_2020_2020, offset=40)
        await self.bench.evict(2, line)
        await self.bench.quiesce()
        txn = self.last_lookup(line, Kind.WRITE_BACK)
        self.expect(txn, "E{2}", "I", grant=Grant.WB_PULL_OWN)
        pull = self.wbpulls(2)[-1]
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == txn.hid, pull
        assert self.memory(line) >> 320 & WORD == 0x2020_2020_2020_2020
        assert self.entry(line) == "I"
        await self.finish()


@pyuvm.test()
class WritebackStale(WritebackTest):
    """o's WriteBack is held in the interconnect while r's ReadShared is
    forwarded to o, which answers from the held data. The WriteBack is then
    looked up on S{o, r}: WbPull naming discard, o removed."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.modify(3, line, 0x3030_3030)
        self.env.interconnect.hold("req", 3)
        writeback = self.start(3, "evict", line)
        await ClockCycles(self.env.dut.clk, 4)
        await bench.load(4, line)
        forward = self.last_lookup(line, Kind.READ_SHARED)
        await self.until(lambda: forward.answers.get(3) is not None, what="the owner's FwdAck")
        self.expect(forward, "E{3}", "S{3,4}", Snoop.FWD_SHARED, 1 << 3, Grant.DATA_S)
        assert forward.answers == {3: "FwdAck dirty"}, forward.answers
        self.env.interconnect.release("req", 3)
        await writeback.wait()
        await bench.quiesce()
        stale = self.last_lookup(line, Kind.WRITE_BACK)
        self.expect(stale, "S{3,4}", "S{4}", grant=Grant.WB_PULL_DISCARD)
        pull = self.wbpulls(3)[-1]
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == 0xFF, pull
        assert self.memory(line) & 0xFFFF_FFFF == 0x3030_3030, "the home copy of the forward was not written"
        assert self.state(4, line) == S
        await self.finish()


@pyuvm.test()
class WritebackForcedByState(WritebackTest):
    """A WriteBack is forced only when an Invalidate to its source is
    outstanding. The same cluster txn_id is used first for a voluntary and
    then for a forced WriteBack, and once more with the value of the
    Invalidate's home txn_id; only the outstanding Invalidate decides."""

    async def body(self):
        bench = self.bench
        owner, atomic = 5, 6
        cluster = bench.cluster(owner)
        line = self.fresh()

        await self.modify(owner, line, 0x5555)
        first_id(cluster, 0x5A)
        await bench.evict(owner, line)
        voluntary = self.wbpulls(owner)[-1]
        assert voluntary["txn_id"] == 0x5A and voluntary["inv_valid"] == 0, voluntary

        await self.modify(owner, line, 0x5656)
        first_id(cluster, 0x5A)
        old, error = await bench.atomic(atomic, line, 0, 1, 0x10)
        assert not error and old == 0x5656, f"AtomicData {old:#x}"
        txn = self.last_lookup(line, Kind.ATOMIC)
        self.expect(txn, f"E{{{owner}}}", "I", Snoop.INVALIDATE, 1 << owner, Grant.ATOMIC_DATA)
        assert txn.answers == {owner: "forced WriteBack"}, txn.answers
        forced = self.wbpulls(owner)[-1]
        assert forced["txn_id"] == 0x5A and forced["inv_valid"] == 1, forced
        assert forced["inv_txn_id"] == txn.hid and forced["home_txn_id"] == txn.hid, forced

        await self.modify(owner, line, 0x5757)
        self.env.interconnect.hold("snp", owner)
        done = self.start(atomic, "atomic", line, offset=0, size=1, amo_op=1, operand=0x20)
        await self.until(lambda: self.messages("SNP", cluster=owner, message="Invalidate", line=line)[1:],
                         what="the second Invalidate")
        invalidate = self.messages("SNP", cluster=owner, message="Invalidate", line=line)[-1]
        first_id(cluster, invalidate["txn_id"])
        self.env.interconnect.release("snp", owner)
        await done.wait()
        await bench.quiesce()
        forced = self.wbpulls(owner)[-1]
        assert forced["txn_id"] == invalidate["txn_id"] and forced["inv_valid"] == 1, forced
        assert self.memory(line) & WORD == 0x5777
        await self.finish()


@pyuvm.test()
class WritebackRefusedResent(WritebackTest):
    """A WriteBack refused with Retry is re-sent credited after the
    CreditGrant and then accepted like any voluntary one."""

    async def body(self):
        bench = self.bench
        victim = 9
        line, reads, writeback = await self.refused_writeback(victim, 0x9090)
        assert bench.cluster(victim).line(line).writeback.refused
        self.env.interconnect.release("snp", 8)
        await writeback.wait()
        for read in reads:
            await read.wait()
        await bench.quiesce()
        sent = self.messages("REQ", cluster=victim, message="WriteBack", line=line)
        assert [e["credited"] for e in sent] == [0, 1], sent
        txn = self.last_lookup(line, Kind.WRITE_BACK)
        self.expect(txn, f"E{{{victim}}}", "I", grant=Grant.WB_PULL_OWN)
        assert txn.credited
        pull = self.wbpulls(victim)[-1]
        assert pull["txn_id"] == sent[0]["txn_id"] and pull["inv_valid"] == 0
        assert self.memory(line) & 0xFFFF == 0x9090
        assert bench.cluster(victim).grants == bench.cluster(victim).retries == 1
        await self.finish()


@pyuvm.test()
class WritebackForcedCredited(WritebackTest):
    """DR-3: the credited re-send of a refused WriteBack arrives while an
    Invalidate to its source is outstanding. It is forced, and the credit's
    tracker goes back: afterwards the victim gets every reserved tracker
    again without a Retry."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, other = 9, 10
        cluster = bench.cluster(victim)
        line, reads, writeback = await self.refused_writeback(victim, 0x9191)

        # the credited re-send is kept back until the Invalidate has left
        await self.hold_credited(victim)
        atomic = self.start(other, "atomic", line, offset=8, size=1, amo_op=3, operand=0x0F00)
        await self.until(lambda: self.messages("SNP", cluster=victim, message="Invalidate", line=line),
                         what="the Atomic's Invalidate")
        env.interconnect.release("req", victim)
        await writeback.wait()
        await atomic.wait()
        for read in reads:
            await read.wait()
        await bench.quiesce()

        sent = self.messages("REQ", cluster=victim, message="WriteBack", line=line)
        assert [e["credited"] for e in sent] == [0, 1], sent
        txn = self.last_lookup(line, Kind.ATOMIC)
        assert txn.answers == {victim: "forced WriteBack"}, txn.answers
        pull = self.wbpulls(victim)[-1]
        assert pull["inv_valid"] == 1 and pull["inv_txn_id"] == txn.hid and pull["home_txn_id"] == txn.hid, pull
        assert not self.lookups(line, Kind.WRITE_BACK), "the forced WriteBack took a tracker"

        await ClockCycles(env.dut.clk, 100)
        retries = cluster.retries
        again = self.fresh(env.build_config.reserved_per_requester)
        again = again if isinstance(again, list) else [again]
        loads = [self.start(victim, "load", other_line) for other_line in again]
        await self.until(lambda: all(done.is_set() for done in loads), limit=1500,
                         what="loads on every reserved tracker of the victim")
        assert cluster.retries == retries, "a reserved tracker of the victim was not returned"
        await self.finish()


@pyuvm.test()
class WritebackRefusedBeforeInvalidate(WritebackTest):
    """SP-2: the Retry of a WriteBack is held behind the Invalidate of its
    line, so the cluster first takes its WriteBack to be at the home. When
    the Retry arrives it re-sends the WriteBack uncredited as the forced
    answer, and the CreditGrant is still spent."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim, other = 9, 11
        cluster = bench.cluster(victim)
        line = self.fresh()
        await self.modify(victim, line, 0x9292)
        reads = await self.exhaust(victim)
        env.interconnect.hold_behind("rsp_out", "snp", victim)
        writeback = self.start(victim, "evict", line)
        await self.until(lambda: self.messages("RSP_OUT", cluster=victim, message="Retry"), what="Retry")
        atomic = self.start(other, "atomic", line, offset=0, size=0, amo_op=0, operand=0x1234_5678)
        await writeback.wait()
        await atomic.wait()
        env.interconnect.release("snp", 8)
        for read in reads:
            await read.wait()
        await bench.quiesce()
        sent = self.messages("REQ", cluster=victim, message="WriteBack", line=line)
        assert [e["credited"] for e in sent] == [0, 0], sent
        assert [e["credited"] for e in self.messages("REQ", cluster=victim, message="CreditReturn")] == [1], \
            "the unused CreditGrant was not given back with CreditReturn"
        txn = self.last_lookup(line, Kind.ATOMIC)
        assert txn.answers == {victim: "forced WriteBack"}, txn.answers
        assert cluster.grants == cluster.retries == 1
        assert self.memory(line) & 0xFFFF_FFFF == 0x1234_5678
        await self.finish()


class StandIn(WritebackTest):
    """o's voluntary WriteBack waits in the chain behind r's request, which
    would snoop o. No snoop goes to o, the WbPull (inv_valid 0) names r's
    transaction, and the WriteBack retires later without a lookup."""

    request = None

    async def body(self):
        bench = self.bench
        owner, requester = 12, 13
        line = self.fresh()

        await self.hold_modified(owner, line, 0x0C0C_0C0C_0C0C_0C0C, offset=56)
        if self.request == "atomic":
            done = self.start(requester, "atomic", line, offset=56, size=1, amo_op=1, operand=1)
        elif self.request == "readexclusive":
            done = self.start(requester, "store", line, offset=0, value=0x0D0D, mode="readexclusive")
        else:
            done = self.start(requester, "load", line)
        await self.until(lambda: self.messages("REQ", cluster=requester, line=line), what="r's request")
        await self.send_held_writeback(owner, line)
        await done.wait()
        await bench.quiesce()

        kind = {"atomic": Kind.ATOMIC, "readexclusive": Kind.READ_EXCLUSIVE, "readshared": Kind.READ_SHARED}
        txn = self.last_lookup(line, kind[self.request], requester)
        assert txn.answers == {owner: "WriteBack in the chain"}, txn.answers
        assert not [e for e in self.messages("SNP", cluster=owner, line=line) if e["cycle"] >= txn.cycle]
        pull = self.wbpulls(owner)[-1]
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == txn.hid, pull
        assert not self.lookups(line, Kind.WRITE_BACK), "the stand-in WriteBack was looked up"
        assert [e["message"] for e in self.wbpulls(owner)] == ["WbPull"]
        self.check(line, txn)
        await self.finish()


@pyuvm.test()
class StandInForInvalidate(StandIn):
    request = "atomic"

    def check(self, line, txn):
        self.expect(txn, "E{12}", "I", Snoop.INVALIDATE, 1 << 12, Grant.ATOMIC_DATA)
        assert self.messages("DAT_OUT", cluster=13, message="AtomicData")[-1]["value"] == 0x0C0C_0C0C_0C0C_0C0C
        assert self.memory(line) >> 448 == 0x0C0C_0C0C_0C0C_0C0D


@pyuvm.test()
class StandInForFwdShared(StandIn):
    """SP-6: in place of a FwdShared the stand-in counts as FwdAck dirty, so
    the home sends DataS and writes memory."""

    request = "readshared"

    def check(self, line, txn):
        self.expect(txn, "E{12}", "S{12,13}", Snoop.FWD_SHARED, 1 << 12, Grant.DATA_S)
        grant = self.messages("DAT_OUT", cluster=13, line=line)
        assert [e["message"] for e in grant] == ["DataS"], grant
        assert self.memory(line) >> 448 == 0x0C0C_0C0C_0C0C_0C0C
        assert self.state(13, line) == S and self.state(12, line) == I


@pyuvm.test()
class StandInForFwdExclusive(StandIn):
    """SP-6: in place of a FwdExclusive the home sends DataE, which r
    installs in M, and writes nothing."""

    request = "readexclusive"

    def check(self, line, txn):
        self.expect(txn, "E{12}", "E{13}", Snoop.FWD_EXCLUSIVE, 1 << 12, Grant.DATA_E)
        grant = self.messages("DAT_OUT", cluster=13, line=line)
        assert [e["message"] for e in grant] == ["DataE"], grant
        assert not self.seen("write", lambda p: p[0] is txn)
        assert self.state(13, line) == M
        assert self.data(13, line) >> 448 == 0x0C0C_0C0C_0C0C_0C0C


@pyuvm.test()
class CleanEvict(WritebackTest):
    """Comp in every entry state: r removed from S{P} and from E{r}, and an
    entry that does not record r is left as it is."""

    async def body(self):
        bench = self.bench
        shared, exclusive, other = self.fresh(3)
        await self.share(shared, [1, 2])
        await bench.evict(1, shared)
        self.expect(self.last_lookup(shared, Kind.CLEAN_EVICT), "S{1,2}", "S{2}", grant=Grant.COMP)
        await bench.evict(2, shared)
        self.expect(self.last_lookup(shared, Kind.CLEAN_EVICT), "S{2}", "I", grant=Grant.COMP)

        await self.share(exclusive, [3])
        await bench.evict(3, exclusive)
        self.expect(self.last_lookup(exclusive, Kind.CLEAN_EVICT), "E{3}", "I", grant=Grant.COMP)

        await self.share(other, [4])
        await bench.run_op(5, Op("raw", other, value=int(Kind.CLEAN_EVICT)))
        self.expect(self.last_lookup(other, Kind.CLEAN_EVICT), "E{4}", "E{4}", grant=Grant.COMP)
        assert len(self.messages("RSP_OUT", message="Comp")) == 4
        assert not self.seen("write")
        await self.finish()


@pyuvm.test()
class SilentEvictions(WritebackTest):
    """Silent drops leave the filter over-approximating: an Invalidate still
    goes to every recorded sharer, which answers InvAck from I, and an
    Atomic on E{o} after o dropped its copy reads memory after the InvAck."""

    async def body(self):
        bench = self.bench
        shared, exclusive = self.fresh(2)
        await self.share(shared, [1, 2, 3])
        for cluster in (1, 2, 3):
            await bench.evict(cluster, shared, silent=True)
        assert self.entry(shared) == "S{1,2,3}"
        await self.modify(4, shared, 0x4444)
        txn = self.last_lookup(shared, Kind.READ_EXCLUSIVE)
        self.expect(txn, "S{1,2,3}", "E{4}", Snoop.INVALIDATE, 0b1110, Grant.DATA_E)
        assert txn.answers == {1: "InvAck", 2: "InvAck", 3: "InvAck"}

        await self.share(exclusive, [5])
        await bench.evict(5, exclusive, silent=True)
        memory = self.memory(exclusive)
        old, error = await bench.atomic(6, exclusive, 8, 2, 0xFF)
        assert not error and old == memory >> 64 & WORD
        txn = self.last_lookup(exclusive, Kind.ATOMIC)
        self.expect(txn, "E{5}", "I", Snoop.INVALIDATE, 1 << 5, Grant.ATOMIC_DATA)
        assert txn.answers == {5: "InvAck"}
        await bench.quiesce()
        assert self.memory(exclusive) >> 64 & WORD == old & 0xFF
        await self.finish()


@pyuvm.test()
class WritebackWriteError(WritebackTest):
    """DR-10: the memory write of a voluntary WriteBack ends with SLVERR.
    The line enters the poison table, so a later read of it returns DataE
    with the error flag although RRESP is OKAY, and the flow is unchanged."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.modify(2, line, 0x2222)
        self.env.memory.inject_error("b", line << 6, SLVERR, 1)
        await bench.evict(2, line)
        await bench.quiesce()
        status = await self.env.apb.read(MEM_STATUS)
        info = await self.env.apb.read(MEM_INFO)
        assert status & 1 and info & 0x13 == 0x10 | SLVERR, f"MEM_STATUS {status:#x}, MEM_INFO {info:#x}"
        assert await self.env.apb.read(IRQ_STATUS) >> 3 & 1

        await bench.load(3, line)
        await bench.quiesce()
        assert bench.cluster(3).line(line).poisoned, "the read of a poisoned line has no error flag"
        self.expect(self.last_lookup(line, Kind.READ_SHARED), "I", "E{3}", grant=Grant.DATA_E)
        assert self.messages("RSP_IN", cluster=3, message="CompAck"), "CompAck is still owed after an error"
        await self.finish()


@pyuvm.test()
class WritebackFlowsUnderBackpressure(WritebackTest):
    """Voluntary, forced and stale WriteBacks and CleanEvicts with random
    stalls on every port, random transit and memory latency from 20 to 60
    cycles."""

    def configure(self):
        return busy_config()

    async def body(self):
        bench = self.bench
        voluntary, forced, stale, clean = self.fresh(4)
        await self.modify(2, voluntary, 0x0202)
        await bench.evict(2, voluntary)
        await self.modify(5, forced, 0x0505)
        await bench.atomic(6, forced, 0, 1, 0x10)
        await self.modify(3, stale, 0x0303)
        self.env.interconnect.hold("req", 3)
        writeback = self.start(3, "evict", stale)
        await bench.load(4, stale)
        self.env.interconnect.release("req", 3)
        await writeback.wait()
        await self.share(clean, [7, 8])
        await bench.evict(7, clean)
        await bench.quiesce()

        self.expect(self.last_lookup(voluntary, Kind.WRITE_BACK), "E{2}", "I", grant=Grant.WB_PULL_OWN)
        assert self.last_lookup(forced, Kind.ATOMIC).answers == {5: "forced WriteBack"}
        self.expect(self.last_lookup(stale, Kind.WRITE_BACK), "S{3,4}", "S{4}", grant=Grant.WB_PULL_DISCARD)
        self.expect(self.last_lookup(clean, Kind.CLEAN_EVICT), "S{7,8}", "S{8}", grant=Grant.COMP)
        assert self.memory(voluntary) & 0xFFFF == 0x0202
        assert self.memory(forced) & 0xFFFF == 0x0515
        assert self.memory(stale) & 0xFFFF == 0x0303
        await self.finish()


@pyuvm.test()
class StandInForIoReadOnce(WritebackTest):
    """SP-6: o's voluntary WriteBack waits in the chain behind an I/O
    ReadOnce of its line and stands in for the FwdShared to the home. No
    snoop goes to o, the I/O port reads o's data, and memory is written."""

    async def body(self):
        bench = self.bench
        env = self.env
        owner = 12
        value = 0x0C0C_0C0C_0C0C_0C0C
        line = self.fresh()
        bench.io_enabled = True

        await self.hold_modified(owner, line, value, offset=56)
        read = cocotb.start_soon(env.io.read(line << 6, 64, arid=2))
        await ClockCycles(env.dut.clk, 40)
        await self.send_held_writeback(owner, line)
        response = await read
        await bench.quiesce()

        txn = self.last_lookup(line, Kind.READ_ONCE)
        assert txn.answers == {owner: "WriteBack in the chain"}, txn.answers
        self.expect(txn, "E{12}", "S{12}", Snoop.FWD_SHARED, 1 << owner)
        assert not [e for e in self.messages("SNP", cluster=owner, line=line) if e["cycle"] >= txn.cycle]
        pull = self.wbpulls(owner)[-1]
        assert pull["inv_valid"] == 0 and pull["home_txn_id"] == txn.hid, pull
        assert [e["message"] for e in self.wbpulls(owner)] == ["WbPull"]
        assert self.memory(line) >> 448 == value
        assert response.resp == 0 and bytes(response.data) == self.memory(line).to_bytes(64, "little"), \
            f"I/O read returned {bytes(response.data).hex()} with resp {response.resp}"
        await self.finish()


@pyuvm.test()
class StandInForFwdSharedUnderBackpressure(StandInForFwdShared):
    """As StandInForFwdShared, with random stalls and transit on every port."""

    def configure(self):
        return busy_config()


@pyuvm.test()
class WritebackStaleAfterFwdExclusive(WritebackTest):
    """o's WriteBack is held while r's ReadExclusive is forwarded to o,
    which sends its held data to r with FwdAck dirty. The WriteBack then
    finds E{r}: WbPull naming discard, entry unchanged, and r keeps the line
    in M."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.modify(3, line, 0x3131)
        self.env.interconnect.hold("req", 3)
        writeback = self.start(3, "evict", line)
        await ClockCycles(self.env.dut.clk, 4)
        await bench.store(4, line, 0x4141, offset=8, readexclusive=True)
        forward = self.last_lookup(line, Kind.READ_EXCLUSIVE)
        await self.until(lambda: forward.answers.get(3) is not None, what="the owner's FwdAck")
        self.env.interconnect.release("req", 3)
        await writeback.wait()
        await bench.quiesce()
        self.expect(forward, "E{3}", "E{4}", Snoop.FWD_EXCLUSIVE, 1 << 3, Grant.DATA_E)
        assert forward.answers == {3: "FwdAck dirty"}, forward.answers
        self.expect(self.last_lookup(line, Kind.WRITE_BACK), "E{4}", "E{4}", grant=Grant.WB_PULL_DISCARD)
        assert self.wbpulls(3)[-1]["home_txn_id"] == 0xFF
        assert not self.seen("write")
        assert self.state(4, line) == M and self.data(4, line) & 0xFFFF == 0x3131
        await self.finish()


@pyuvm.test()
class CleanEvictCrossingInvalidate(WritebackTest):
    """A sharer's CleanEvict is held while another cluster's ReadExclusive
    invalidates it. The sharer answers InvAck from I, and the CleanEvict is
    then looked up on E{x}: Comp, entry unchanged."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.share(line, [5, 6])
        self.env.interconnect.hold("req", 5)
        evict = self.start(5, "evict", line)
        await bench.store(7, line, 0x7777, readexclusive=True)
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE)
        await self.until(lambda: txn.retired, what="the ReadExclusive retired")
        self.env.interconnect.release("req", 5)
        await evict.wait()
        await bench.quiesce()
        self.expect(txn, "S{5,6}", "E{7}", Snoop.INVALIDATE, 1 << 5 | 1 << 6, Grant.DATA_E)
        assert txn.answers == {5: "InvAck", 6: "InvAck"}, txn.answers
        self.expect(self.last_lookup(line, Kind.CLEAN_EVICT), "E{7}", "E{7}", grant=Grant.COMP)
        assert self.entry(line) == "E{7}"
        await self.finish()


@pyuvm.test()
class CleanEvictCrossingForward(WritebackTest):
    """The owner's CleanEvict is held while r's ReadShared is forwarded to
    it. The owner answers FwdAck miss from I, r gets DataS from memory, and
    the CleanEvict then removes the owner from S{o, r}."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.share(line, [8])
        self.env.interconnect.hold("req", 8)
        evict = self.start(8, "evict", line)
        await bench.load(9, line)
        forward = self.last_lookup(line, Kind.READ_SHARED, 9)
        await self.until(lambda: forward.retired, what="the ReadShared retired")
        self.env.interconnect.release("req", 8)
        await evict.wait()
        await bench.quiesce()
        self.expect(forward, "E{8}", "S{8,9}", Snoop.FWD_SHARED, 1 << 8, Grant.DATA_S)
        assert forward.answers == {8: "FwdAck miss"}, forward.answers
        assert [e["message"] for e in self.messages("DAT_OUT", cluster=9, line=line)] == ["DataS"]
        self.expect(self.last_lookup(line, Kind.CLEAN_EVICT), "S{8,9}", "S{9}", grant=Grant.COMP)
        await self.finish()


@pyuvm.test()
class WritebackCreditedStale(WritebackTest):
    """The credited re-send of a refused WriteBack is held while another
    cluster's ReadShared is forwarded to the writer, which answers from the
    held data. An outstanding Forward does not make the WriteBack forced, so
    it is accepted on its credit and looked up as a stale one."""

    async def body(self):
        bench = self.bench
        env = self.env
        victim = 9
        line, reads, writeback = await self.refused_writeback(victim, 0x9393)
        await self.hold_credited(victim)
        await bench.load(10, line)
        forward = self.last_lookup(line, Kind.READ_SHARED, 10)
        await self.until(lambda: forward.retired, what="the ReadShared retired")
        env.interconnect.release("req", victim)
        await writeback.wait()
        for read in reads:
            await read.wait()
        await bench.quiesce()

        assert forward.answers == {victim: "FwdAck dirty"}, forward.answers
        stale = self.last_lookup(line, Kind.WRITE_BACK)
        assert stale.credited
        self.expect(stale, "S{9,10}", "S{10}", grant=Grant.WB_PULL_DISCARD)
        assert self.memory(line) & 0xFFFF == 0x9393
        await self.finish()
