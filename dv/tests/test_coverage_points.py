import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.cluster import E, I
from mhn_tb.flows import FlowTest
from mhn_tb.refmodel.trace import STATUS_SNAP_VALID, TRACE_CTRL, TRACE_STATUS
from mhn_tb.tracereader import TraceReader

SEEDS = [6113]

WAY_MASK = 0x0200
BI_SLOTS = 8
SNAPSHOT_LIMIT = 80
RESTARTS = 3


class PointTest(FlowTest):
    def prepare(self):
        super().prepare()
        self.reader = TraceReader(self.env.apb, self.env.watchdog)

    async def snapshot_valid(self, within=SNAPSHOT_LIMIT):
        """Polls TRACE_STATUS until SNAP_VALID is set, and fails when it is
        not set within the given cycles of the call."""
        start = self.env.clock_reset.cycle
        while self.env.clock_reset.cycle - start <= within:
            if await self.reader.read(TRACE_STATUS) & STATUS_SNAP_VALID:
                return
        raise AssertionError(f"SNAP_VALID not set within {within} cycles of the trigger")

    def evicting_pairs(self, count, first_set):
        """A victim and a newcomer in each of count sets, for a one-way mask."""
        pairs = [self.same_set(2, set_index=first_set + index) for index in range(count)]
        self.bench.init_lines([line for pair in pairs for line in pair])
        return [pair[0] for pair in pairs], [pair[1] for pair in pairs]


@pyuvm.test()
class SnapshotRestarted(PointTest):
    """Fifteen ReadShareds wait on one line behind a forward whose snoop is
    held, so the snapshot of that line has fifteen entries to read. Capture
    is stopped and started again while they are read, three times, and each
    snapshot that completes after its restart leaves SNAP_VALID at 0. A
    register trigger after that takes the whole snapshot."""

    async def body(self):
        env = self.env
        reader = self.reader
        owner = 0
        line = self.fresh()
        await self.modify(owner, line, 0x5151_0000_0000_0001)
        env.interconnect.hold("snp", owner)
        loads = [self.start(cluster, "load", line) for cluster in range(1, 16)]
        await self.until(lambda: len(self.messages("REQ", line=line, message="ReadShared")) == 15,
                         what="fifteen ReadShareds")
        await ClockCycles(env.dut.clk, 20)

        # trigger, stop and start in three back-to-back writes
        await reader.set_trigger(line, match=False)
        await reader.start()
        for _ in range(RESTARTS):
            await reader.trigger()
            await reader.write(TRACE_CTRL, 0)
            await reader.write(TRACE_CTRL, 1)
            for _ in range(30):
                status = await reader.read(TRACE_STATUS)
                assert not status & STATUS_SNAP_VALID, f"SNAP_VALID set after a restart, TRACE_STATUS {status:#x}"

        await reader.trigger()
        await self.snapshot_valid()
        snapshot = await reader.snapshot()
        assert snapshot["line"] == line, f"snapshot of line {snapshot['line']:#x}"
        assert snapshot["matches"] == 15, f"{snapshot['matches']} entries in the snapshot, 15 wait on the line"
        requesters = sorted(entry["requester"] for entry in snapshot["entry_list"])
        assert requesters == list(range(1, 16)), f"snapshot requesters {requesters}"
        await reader.stop()

        env.interconnect.release("snp", owner)
        for load in loads:
            await load.wait()
        await self.finish()


@pyuvm.test()
class SnapshotAtSlotCreation(PointTest):
    """With one way per set, eight clusters each read a new line of their own
    set, so eight evictions create slots within a few cycles. A register
    trigger is swept across that burst, one trial per offset, so that a
    snapshot search is asked in the cycle of a slot creation and waits for
    the next free cycle of the search port. Every snapshot still completes
    within the specified time."""

    async def body(self):
        bench = self.bench
        env = self.env
        reader = self.reader
        await bench.write_register(WAY_MASK, 0x0001)
        offsets = range(0, 24, 2)
        tags = len(offsets) + 1
        sets = [48 + index for index in range(BI_SLOTS)]
        lines = {set_index: self.same_set(tags, set_index=set_index) for set_index in sets}
        bench.init_lines([line for column in lines.values() for line in column])
        readers = {set_index: 8 + index for index, set_index in enumerate(sets)}
        for set_index in sets:
            await bench.load(readers[set_index], lines[set_index][0])
        await bench.quiesce()
        await reader.set_trigger(lines[sets[0]][0], match=False)

        for trial, offset in enumerate(offsets):
            await reader.start()
            loads = [self.start(readers[set_index], "load", lines[set_index][trial + 1]) for set_index in sets]
            await ClockCycles(env.dut.clk, offset)
            await reader.trigger()
            await self.snapshot_valid()
            for load in loads:
                await load.wait()
            await bench.quiesce()
        await reader.stop()

        assert len(self.seen("evict")) == BI_SLOTS * len(offsets)
        for set_index in sets:
            assert self.state(readers[set_index], lines[set_index][-1]) == E
        await self.finish()


class WriteBackRace(PointTest):
    """Cluster 1 holds a line in M and writes it back, and its WriteBack is
    held in the interconnect while a request of another cluster snoops
    cluster 1. The WriteBack is let go one cycle earlier in each trial,
    counted from that request's REQ handshake, until it is linked in the
    cycle in which the snoop searches the chain and stands in for the
    answer of cluster 1."""

    holder = 1

    async def prepare_line(self, line):
        pass

    async def sweep(self, requester, operation, snoop):
        env = self.env
        holder = self.holder
        targeted = []
        for delay in range(24, -1, -1):
            line = self.fresh()
            await self.modify(holder, line, 0x3C00_0000_0000_0000 | delay)
            env.interconnect.hold("req", holder)
            writeback = self.start(holder, "evict", line)
            await ClockCycles(env.dut.clk, 4)
            await self.prepare_line(line)

            request = self.start(requester, operation, line, value=0xC3 << 56 | delay,
                                 mode="readexclusive" if operation == "store" else "")
            await self.until(lambda: self.messages("REQ", cluster=requester, line=line), what="the request")
            await ClockCycles(env.dut.clk, delay)
            env.interconnect.release("req", holder)
            await request.wait()
            await writeback.wait()
            await self.bench.quiesce()
            assert self.state(holder, line) == I

            snooped = bool(self.messages("SNP", cluster=holder, line=line, message=snoop))
            self.logger.info("WriteBack let go %d cycles after the request: %s %s", delay, snoop,
                             "sent to its cluster" if snooped else "answered by the WriteBack")
            targeted.append(snooped)
            if not snooped:
                break
        assert targeted[0], f"the latest WriteBack of the sweep already stood in for the {snoop}"
        assert not targeted[-1], f"no WriteBack of the sweep stood in for the {snoop}"
        await self.finish()


@pyuvm.test()
class WriteBackFromOwner(WriteBackRace):
    """The request is a ReadShared, forwarded to cluster 1 as the owner."""

    async def body(self):
        await self.sweep(2, "load", "FwdShared")


@pyuvm.test()
class WriteBackFromSharer(WriteBackRace):
    """A ReadShared of cluster 2 is first forwarded to cluster 1 and answered
    from the held data, which leaves the line shared by both. The request is
    a ReadExclusive of cluster 3, whose Invalidate reaches cluster 1 as a
    sharer, not as the owner."""

    async def prepare_line(self, line):
        await self.bench.load(2, line)
        assert self.entry(line) == f"S{{{self.holder},2}}", f"line {line:#x} is {self.entry(line)}"

    async def body(self):
        await self.sweep(3, "store", "Invalidate")


@pyuvm.test()
class SlotFreedDuringReplay(PointTest):
    """With one way per set, eight evictions take every slot while their
    Invalidates are held, and eight more misses find no free slot and wait
    to be replayed. The eight held clusters are then let go four cycles
    apart, so slots free while the replayed lookups are in the pipeline, and
    a lookup that again finds no free slot sees the slot that freed during
    it and is woken at once."""

    async def body(self):
        bench = self.bench
        env = self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victims, newcomers = self.evicting_pairs(2 * BI_SLOTS, first_set=64)
        holders = list(range(BI_SLOTS))
        spare_holder = 8
        readers = list(range(9, 16))
        for index, line in enumerate(victims):
            await bench.load(holders[index] if index < BI_SLOTS else spare_holder, line)
        await bench.quiesce()

        for holder in holders:
            env.interconnect.hold("rsp_in", holder)
        loads = [self.start(readers[index % len(readers)], "load", line)
                 for index, line in enumerate(newcomers[:BI_SLOTS])]
        await self.until(lambda: len(self.seen("evict")) >= BI_SLOTS, what="eight evictions")
        loads += [self.start(readers[index % len(readers)], "load", line)
                  for index, line in enumerate(newcomers[BI_SLOTS:], start=BI_SLOTS)]
        await ClockCycles(env.dut.clk, 100)
        assert len(self.seen("evict")) == BI_SLOTS, "an eviction while every slot waits for its Invalidate"

        for holder in holders:
            env.interconnect.release("rsp_in", holder)
            await ClockCycles(env.dut.clk, 4)
        for load in loads:
            await load.wait()
        await bench.quiesce()
        assert len(self.seen("evict")) == 2 * BI_SLOTS
        for index, line in enumerate(newcomers):
            reader = readers[index % len(readers)]
            assert self.entry(line) == f"E{{{reader}}}", f"line {line:#x} is {self.entry(line)}"
        await self.finish()
