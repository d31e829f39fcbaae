import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import busy_config
from mhn_tb.cluster import I, M, S
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [2207]

PROTO_STATUS = 0x0430


@pyuvm.test()
class ReadExclusiveMiss(FlowTest):
    """I: memory read, DataE, entry E{r} allocated, line installed in M."""

    async def body(self):
        line = self.fresh()
        await self.modify(3, line, 0x3333)
        self.expect(self.last_lookup(line, Kind.READ_EXCLUSIVE), "I", "E{3}", grant=Grant.DATA_E)
        assert self.state(3, line) == M
        assert self.messages("DAT_OUT", cluster=3, message="DataE", line=line)
        await self.finish()


@pyuvm.test()
class ReadExclusiveOwnExclusive(FlowTest):
    """E{r} after a silent drop: no snoop, memory read, DataE."""

    async def body(self):
        line = self.fresh()
        await self.share(line, [4])
        await self.bench.evict(4, line, silent=True)
        await self.modify(4, line, 0x4444)
        self.expect(self.last_lookup(line, Kind.READ_EXCLUSIVE), "E{4}", "E{4}", grant=Grant.DATA_E)
        assert not self.messages("SNP", line=line)
        assert self.state(4, line) == M
        await self.finish()


@pyuvm.test()
class ReadExclusiveShared(FlowTest):
    """S{P} without r: one multicast Invalidate to P, memory read at once,
    DataE after the last InvAck, every sharer left in I."""

    async def body(self):
        line = self.fresh()
        await self.share(line, [1, 2, 5])
        await self.modify(9, line, 0x9999, offset=8)
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE)
        self.expect(txn, "S{1,2,5}", "E{9}", Snoop.INVALIDATE, 0b100110, Grant.DATA_E)
        assert txn.answers == {1: "InvAck", 2: "InvAck", 5: "InvAck"}, txn.answers
        snoops = self.messages("SNP", line=line, message="Invalidate")
        assert sorted(e["cluster"] for e in snoops) == [1, 2, 5], snoops
        grant = self.messages("DAT_OUT", cluster=9, message="DataE", line=line)[-1]
        acks = self.messages("RSP_IN", message="InvAck", line=line)
        assert all(ack["cycle"] <= grant["cycle"] for ack in acks), "DataE left before the last InvAck"
        assert [self.state(c, line) for c in (1, 2, 5, 9)] == [I, I, I, M]
        await self.finish()


@pyuvm.test()
class ReadExclusiveSharedWithRequester(FlowTest):
    """S{P} with r in P: the Invalidate leaves r out. With r the only
    sharer no snoop is sent at all."""

    async def body(self):
        line, alone = self.fresh(2)
        await self.share(line, [6, 7])
        await self.modify(6, line, 0x6666)
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE)
        self.expect(txn, "S{6,7}", "E{6}", Snoop.INVALIDATE, 1 << 7, Grant.DATA_E)
        assert [p[1].targets for p in self.seen("snp", lambda p: p[0] is txn)] == [1 << 7]

        await self.share(alone, [6, 7])
        await self.bench.evict(7, alone)
        await self.modify(6, alone, 0x6767)
        self.expect(self.last_lookup(alone, Kind.READ_EXCLUSIVE), "S{6}", "E{6}", grant=Grant.DATA_E)
        assert not self.seen("snp", lambda p: p[0] is self.last_lookup(alone, Kind.READ_EXCLUSIVE))
        assert self.state(6, line) == M and self.state(6, alone) == M
        await self.finish()


class ForwardExclusive(FlowTest):
    """E{o}: FwdExclusive to o with r and its txn_id as the data target. The
    owner sends the line to r, the home sends no data and writes nothing."""

    owner_state = "E"

    async def body(self):
        owner, requester = 10, 11
        line = self.fresh()
        if self.owner_state == "M":
            await self.modify(owner, line, 0x0A0A_0A0A_0A0A_0A0A, offset=24)
        else:
            await self.share(line, [owner])
        if self.owner_state == "gone":
            await self.bench.evict(owner, line, silent=True)
        memory = self.memory(line)
        await self.modify(requester, line, 0x0B0B, offset=32)
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE)
        self.expect(txn, f"E{{{owner}}}", f"E{{{requester}}}", Snoop.FWD_EXCLUSIVE, 1 << owner, Grant.DATA_E)
        forward = self.seen("snp", lambda p: p[0] is txn)[0][1]
        assert forward.fwd_home == 0 and forward.fwd_cluster == requester and forward.fwd_txn_id == txn.txn_id, \
            f"forward names cluster {forward.fwd_cluster} txn {forward.fwd_txn_id:#x} home {forward.fwd_home}"
        answer = {"E": "FwdAck clean", "M": "FwdAck dirty", "gone": "FwdAck miss"}[self.owner_state]
        assert txn.answers == {owner: answer}, txn.answers
        from_home = self.messages("DAT_OUT", cluster=requester, line=line)
        if self.owner_state == "gone":
            assert [e["message"] for e in from_home] == ["DataE"], from_home
        else:
            assert not from_home, "the home sent data although the owner delivered it"
        assert not self.seen("write", lambda p: p[0] is txn), "a FwdExclusive writes nothing to memory"
        assert self.memory(line) == memory
        assert self.state(owner, line) == I and self.state(requester, line) == M
        if self.owner_state == "M":
            assert self.data(requester, line) >> 192 & WORD == 0x0A0A_0A0A_0A0A_0A0A
        await self.finish()


@pyuvm.test()
class ReadExclusiveForwardClean(ForwardExclusive):
    owner_state = "E"


@pyuvm.test()
class ReadExclusiveForwardDirty(ForwardExclusive):
    owner_state = "M"


@pyuvm.test()
class ReadExclusiveForwardMiss(ForwardExclusive):
    owner_state = "gone"


@pyuvm.test()
class UpgradeWins(FlowTest):
    """S{P} with r in P: Invalidate P minus r, GrantM after the last
    acknowledgment, CompAck, E{r}. With r alone in P, GrantM at once."""

    async def body(self):
        line, alone = self.fresh(2)
        await self.share(line, [12, 13, 14])
        await self.bench.store(13, line, 0x1313)
        await self.bench.quiesce()
        txn = self.last_lookup(line, Kind.UPGRADE)
        self.expect(txn, "S{12,13,14}", "E{13}", Snoop.INVALIDATE, 1 << 12 | 1 << 14, Grant.GRANT_M)
        grant = self.messages("RSP_OUT", cluster=13, message="GrantM")[-1]
        assert grant["home_txn_id"] == txn.hid
        compack = [e for e in self.messages("RSP_IN", cluster=13, message="CompAck") if e["txn_id"] == txn.hid]
        assert compack and compack[-1]["cycle"] >= grant["cycle"]
        assert not self.messages("DAT_OUT", cluster=13, line=line), "an Upgrade gets no data"

        await self.share(alone, [12, 13])
        await self.bench.evict(12, alone)
        await self.bench.store(13, alone, 0x1314)
        upgrade = self.last_lookup(alone, Kind.UPGRADE)
        self.expect(upgrade, "S{13}", "E{13}", grant=Grant.GRANT_M)
        assert not self.seen("snp", lambda p: p[0] is upgrade)
        assert [self.state(c, line) for c in (12, 13, 14)] == [I, M, I]
        await self.finish()


@pyuvm.test()
class UpgradeLosesToReadExclusive(FlowTest):
    """r's Upgrade is held in the interconnect while another cluster's
    ReadExclusive invalidates r. r answers InvAck at once, its Upgrade finds
    r not recorded and is Nacked, and r retries as ReadExclusive, which is
    forwarded to the new owner."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        loser, winner = 1, 2
        await self.share(line, [loser, winner, 3])
        self.env.interconnect.hold("req", loser)
        upgrade = self.start(loser, "store", line, offset=0, value=0x1111)
        readex = self.start(winner, "store", line, offset=8, value=0x2222, mode="readexclusive")
        await readex.wait()
        self.env.interconnect.release("req", loser)
        await upgrade.wait()
        await bench.quiesce()
        first = self.last_lookup(line, Kind.READ_EXCLUSIVE, winner)
        self.expect(first, "S{1,2,3}", "E{2}", Snoop.INVALIDATE, 1 << 1 | 1 << 3, Grant.DATA_E)
        nacked = self.last_lookup(line, Kind.UPGRADE, loser)
        self.expect(nacked, "E{2}", "E{2}", grant=Grant.NACK)
        retry = self.last_lookup(line, Kind.READ_EXCLUSIVE, loser)
        assert retry.seq > nacked.seq
        self.expect(retry, "E{2}", "E{1}", Snoop.FWD_EXCLUSIVE, 1 << winner, Grant.DATA_E)
        assert retry.answers == {winner: "FwdAck dirty"}, retry.answers
        assert self.messages("RSP_OUT", cluster=loser, message="Nack")
        assert self.data(loser, line) & 0xFFFF == 0x1111 and self.data(loser, line) >> 64 & 0xFFFF == 0x2222
        await self.finish()


@pyuvm.test()
class UpgradeRaceNacked(FlowTest):
    """Two Upgrades on S{A, B} sent in the same cycle: the first accepted
    wins, the other is Nacked and retried as ReadExclusive."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.share(line, [4, 5])
        first = self.start(4, "store", line, offset=0, value=0x4444)
        second = self.start(5, "store", line, offset=16, value=0x5555)
        await first.wait()
        await second.wait()
        await bench.quiesce()
        upgrades = self.lookups(line, Kind.UPGRADE)
        assert len(upgrades) == 2, [t.describe() for t in upgrades]
        winner, loser = upgrades
        self.expect(winner, "S{4,5}", f"E{{{winner.requester}}}", Snoop.INVALIDATE, 1 << loser.requester,
                    Grant.GRANT_M)
        self.expect(loser, f"E{{{winner.requester}}}", f"E{{{winner.requester}}}", grant=Grant.NACK)
        retry = self.last_lookup(line, Kind.READ_EXCLUSIVE, loser.requester)
        self.expect(retry, f"E{{{winner.requester}}}", f"E{{{loser.requester}}}", Snoop.FWD_EXCLUSIVE,
                    1 << winner.requester, Grant.DATA_E)
        value = await bench.load(6, line)
        assert value & 0xFFFF == 0x4444 and value >> 128 & 0xFFFF == 0x5555
        assert self.state(6, line) == S
        await self.finish()


@pyuvm.test()
class UpgradeOvertakesCompAck(FlowTest):
    """SP-4: r's CompAck for its DataS is held in the interconnect while r
    sends an Upgrade of the same line. The Upgrade waits behind the
    ReadShared, is served after the CompAck, and is not logged as a
    duplicate request."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        await self.share(line, [1, 2])
        self.env.interconnect.hold("rsp_in", 3)
        await bench.load(3, line)
        upgrade = self.start(3, "store", line, offset=0, value=0x3333)
        await self.until(lambda: self.messages("REQ", cluster=3, message="Upgrade"), what="the Upgrade")
        await ClockCycles(self.env.dut.clk, 30)
        assert not self.lookups(line, Kind.UPGRADE), "the Upgrade looked the line up before the CompAck"
        self.env.interconnect.release("rsp_in", 3)
        await upgrade.wait()
        await bench.quiesce()
        self.expect(self.last_lookup(line, Kind.READ_SHARED, 3), "S{1,2}", "S{1,2,3}", grant=Grant.DATA_S)
        self.expect(self.last_lookup(line, Kind.UPGRADE, 3), "S{1,2,3}", "E{3}", Snoop.INVALIDATE, 0b110,
                    Grant.GRANT_M)
        status = await self.env.apb.read(PROTO_STATUS)
        assert status & 1 == 0, f"PROTO_STATUS {status:#x}: a protocol error was logged"
        await self.finish()


@pyuvm.test()
class ExclusiveRowsUnderBackpressure(FlowTest):
    """The ReadExclusive and Upgrade rows again, with random stalls on every
    port, random transit through the interconnect and memory latency from
    20 to 60 cycles."""

    def configure(self):
        return busy_config()

    async def body(self):
        bench = self.bench
        miss, shared, with_requester, clean, dirty, gone, upgrade = self.fresh(7)
        await self.modify(3, miss, 0x0303)
        await self.share(shared, [1, 2, 5])
        await self.modify(9, shared, 0x0909)
        await self.share(with_requester, [6, 7])
        await self.modify(6, with_requester, 0x0606)
        await self.share(clean, [10])
        await self.modify(11, clean, 0x0B0B)
        await self.modify(10, dirty, 0x0A0A)
        await self.modify(11, dirty, 0x0B0B, offset=8)
        await self.share(gone, [10])
        await bench.evict(10, gone, silent=True)
        await self.modify(11, gone, 0x0B0B)
        await self.share(upgrade, [12, 13, 14])
        await bench.store(13, upgrade, 0x0D0D)
        await bench.quiesce()

        rows = [
            (miss, Kind.READ_EXCLUSIVE, "I", "E{3}", None, 0, {}),
            (shared, Kind.READ_EXCLUSIVE, "S{1,2,5}", "E{9}", Snoop.INVALIDATE, 0b100110,
             {1: "InvAck", 2: "InvAck", 5: "InvAck"}),
            (with_requester, Kind.READ_EXCLUSIVE, "S{6,7}", "E{6}", Snoop.INVALIDATE, 1 << 7, {7: "InvAck"}),
            (clean, Kind.READ_EXCLUSIVE, "E{10}", "E{11}", Snoop.FWD_EXCLUSIVE, 1 << 10, {10: "FwdAck clean"}),
            (dirty, Kind.READ_EXCLUSIVE, "E{10}", "E{11}", Snoop.FWD_EXCLUSIVE, 1 << 10, {10: "FwdAck dirty"}),
            (gone, Kind.READ_EXCLUSIVE, "E{10}", "E{11}", Snoop.FWD_EXCLUSIVE, 1 << 10, {10: "FwdAck miss"}),
            (upgrade, Kind.UPGRADE, "S{12,13,14}", "E{13}", Snoop.INVALIDATE, 1 << 12 | 1 << 14,
             {12: "InvAck", 14: "InvAck"}),
        ]
        for line, kind, before, after, snoop, targets, answers in rows:
            txn = self.last_lookup(line, kind)
            self.expect(txn, before, after, snoop, targets)
            assert txn.answers == answers, f"{txn.describe()}: {txn.answers}"
        assert self.data(11, dirty) & 0xFFFF == 0x0A0A and self.data(11, dirty) >> 64 & 0xFFFF == 0x0B0B
        await self.finish()
