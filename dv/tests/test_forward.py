import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.cluster import I, M, S
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

SEEDS = [5501]

OWNER = 14
REQUESTER = 15


class ForwardTest(FlowTest):
    def forward_of(self, txn):
        found = self.seen("snp", lambda p: p[0] is txn)
        assert found, f"no forward for {txn.describe()}"
        return found[0][1]

    def check_direct(self, txn, requester):
        """The owner's data went straight to r: the forward names r and its
        txn_id, the home sent r no data, and r's CompAck carries the snoop's
        home txn_id."""
        forward = self.forward_of(txn)
        assert forward.fwd_home == 0 and forward.fwd_cluster == requester and forward.fwd_txn_id == txn.txn_id, \
            f"forward to {forward.fwd_cluster} txn {forward.fwd_txn_id:#x} home {forward.fwd_home}"
        assert not self.messages("DAT_OUT", cluster=requester, line=txn.line), "the home sent data as well"
        acks = self.messages("RSP_IN", cluster=requester, message="CompAck", txn_id=forward.txn_id)
        assert len(acks) == 1, acks


@pyuvm.test()
class FwdSharedClean(ForwardTest):
    """E{o} with o clean: o sends DataS to r and goes to S, FwdAck clean,
    nothing is written."""

    async def body(self):
        line = self.fresh()
        await self.share(line, [OWNER, REQUESTER])
        txn = self.last_lookup(line, Kind.READ_SHARED, REQUESTER)
        self.expect(txn, f"E{{{OWNER}}}", f"S{{{OWNER},{REQUESTER}}}", Snoop.FWD_SHARED, 1 << OWNER, Grant.DATA_S)
        assert txn.answers == {OWNER: "FwdAck clean"}
        self.check_direct(txn, REQUESTER)
        assert not self.seen("write")
        assert not self.messages("DAT_IN", line=line)
        assert self.state(OWNER, line) == S and self.state(REQUESTER, line) == S
        await self.finish()


class HomeCopy(ForwardTest):
    """E{o} with o in M: o sends DataS to r and the home copy, FwdAck dirty,
    and the home writes the copy to memory. The FwdAck and the copy may
    arrive in either order, and the line is held until both are in."""

    held = None

    async def body(self):
        bench = self.bench
        env = self.env
        line = self.fresh()
        await self.modify(OWNER, line, 0xE0E0_E0E0_E0E0_E0E0, offset=16)
        env.interconnect.hold(self.held, OWNER)
        read = self.start(REQUESTER, "load", line)
        await self.until(lambda: self.messages("SNP", cluster=OWNER, line=line), what="FwdShared")
        later = self.start(3, "load", line)
        await ClockCycles(env.dut.clk, 40)
        assert not self.lookups(line, Kind.READ_SHARED, 3), "the next request looked the line up too early"
        env.interconnect.release(self.held, OWNER)
        await read.wait()
        await later.wait()
        await bench.quiesce()
        txn = self.last_lookup(line, Kind.READ_SHARED, REQUESTER)
        self.expect(txn, f"E{{{OWNER}}}", f"S{{{OWNER},{REQUESTER}}}", Snoop.FWD_SHARED, 1 << OWNER, Grant.DATA_S)
        assert txn.answers == {OWNER: "FwdAck dirty"}
        self.check_direct(txn, REQUESTER)
        copy = self.messages("DAT_IN", cluster=OWNER, txn_id=txn.hid)
        answer = self.messages("RSP_IN", cluster=OWNER, message="FwdAck dirty")
        assert copy and answer
        first, second = (copy[0], answer[0]) if self.held == "rsp_in" else (answer[0], copy[0])
        assert first["cycle"] < second["cycle"], "the held message arrived first"
        assert self.memory(line) >> 128 & WORD == 0xE0E0_E0E0_E0E0_E0E0
        self.expect(self.last_lookup(line, Kind.READ_SHARED, 3), f"S{{{OWNER},{REQUESTER}}}",
                    f"S{{3,{OWNER},{REQUESTER}}}", grant=Grant.DATA_S)
        assert self.data(3, line) >> 128 & WORD == 0xE0E0_E0E0_E0E0_E0E0
        await self.finish()


@pyuvm.test()
class FwdSharedDirtyCopyFirst(HomeCopy):
    held = "rsp_in"


@pyuvm.test()
class FwdSharedDirtyAckFirst(HomeCopy):
    held = "dat_in"


@pyuvm.test()
class FwdSharedMiss(ForwardTest):
    """E{o} after o dropped the line: FwdAck miss, then memory and DataS
    from the home, and S{o, r}."""

    async def body(self):
        line = self.fresh()
        await self.share(line, [OWNER])
        await self.bench.evict(OWNER, line, silent=True)
        await self.share(line, [REQUESTER])
        txn = self.last_lookup(line, Kind.READ_SHARED, REQUESTER)
        self.expect(txn, f"E{{{OWNER}}}", f"S{{{OWNER},{REQUESTER}}}", Snoop.FWD_SHARED, 1 << OWNER, Grant.DATA_S)
        assert txn.answers == {OWNER: "FwdAck miss"}
        ack = self.messages("RSP_IN", cluster=OWNER, message="FwdAck miss")[-1]
        grant = self.messages("DAT_OUT", cluster=REQUESTER, line=line)
        assert [e["message"] for e in grant] == ["DataS"] and grant[0]["cycle"] > ack["cycle"], grant
        assert self.state(REQUESTER, line) == S
        await self.finish()


@pyuvm.test()
class FwdExclusiveDirtyInstallsModified(ForwardTest):
    """E{o} with o in M and a ReadExclusive from r: o's dirty data goes to r
    with FwdAck dirty and no home copy, memory stays stale, r installs the
    line in M, and r's later eviction writes it back."""

    async def body(self):
        bench = self.bench
        line = self.fresh()
        stale = self.memory(line)
        await self.modify(OWNER, line, 0x1E1E, offset=0)
        await bench.store(REQUESTER, line, 0x1F1F, offset=8, readexclusive=True)
        await bench.quiesce()
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE, REQUESTER)
        self.expect(txn, f"E{{{OWNER}}}", f"E{{{REQUESTER}}}", Snoop.FWD_EXCLUSIVE, 1 << OWNER, Grant.DATA_E)
        assert txn.answers == {OWNER: "FwdAck dirty"}
        self.check_direct(txn, REQUESTER)
        assert not self.messages("DAT_IN", cluster=OWNER), "a FwdExclusive brings no home copy"
        assert self.memory(line) == stale
        assert self.state(OWNER, line) == I and self.state(REQUESTER, line) == M

        await bench.evict(REQUESTER, line)
        await bench.quiesce()
        assert self.messages("REQ", cluster=REQUESTER, message="WriteBack", line=line)
        assert self.memory(line) & WORD == 0x1E1E and self.memory(line) >> 64 & WORD == 0x1F1F
        await self.finish()
