import collections
import itertools
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from mhn_tb.cluster import E, I, M, Op, RandomWorkload
from mhn_tb.flows import FlowTest
from mhn_tb.messages import ReqOp
from mhn_tb.refmodel import Grant, Kind, Snoop
from mhn_tb.refmodel.directory import HSIAO_COLUMNS
from mhn_tb.tracereader import TraceReader
from test_secded import filter_macros, flip_bits, snapshot

SEEDS = [9411]
EXTRA_SEEDS = {"PlruRandomSequence": [9412, 9413], "IoMeetsEvictionSweep": [9412]}
SOURCES = ["secded_macros.vlt"]

IRQ_STATUS = 0x0008
REQUESTER_CFG = 0x0100
WAY_MASK = 0x0200
SF_CE_STATUS = 0x0400
SF_CE_LOCATION = 0x0404
SF_UE_STATUS = 0x0410
SF_UE_LOCATION = 0x0414
CFG_STATUS = 0x0440
SF_CORRECTED = 1 << 0
SF_UNCORRECTED = 1 << 1
VALID = 1 << 0
OVERFLOW = 1 << 1
SLOT_BASE = 0x80
SLOTS = 8
WAYS = 16
ALL_WAYS = (1 << WAYS) - 1
LINE_BYTES = 64
PROBE_CLUSTER = 12


def location(where):
    return {"set": where & 0xFFF, "way": where >> 16 & 0xF, "syndrome": where >> 24 & 0x7F}


class PlruSet:
    """One filter set as the interface describes its allocation: the lowest
    invalid way of the mask, else the pseudo-LRU walk, which takes the other
    half when the half it points to has no way of the mask."""

    def __init__(self):
        self.lines = [None] * WAYS
        self.bits = 0

    def way_of(self, line):
        return self.lines.index(line) if line in self.lines else None

    def touch(self, way):
        node, low, size = 0, 0, WAYS
        while size > 1:
            size //= 2
            if way >= low + size:
                self.bits &= ~(1 << node)
                node, low = 2 * node + 2, low + size
            else:
                self.bits |= 1 << node
                node = 2 * node + 1

    def victim_way(self, mask):
        for way in range(WAYS):
            if mask >> way & 1 and self.lines[way] is None:
                return way, False
        node, low, size = 0, 0, WAYS
        while size > 1:
            size //= 2
            lower = mask >> low & ((1 << size) - 1)
            upper = mask >> (low + size) & ((1 << size) - 1)
            upward = bool(self.bits >> node & 1)
            if upward and not upper:
                upward = False
            elif not upward and not lower:
                upward = True
            if upward:
                node, low = 2 * node + 2, low + size
            else:
                node = 2 * node + 1
        return low, True

    def lookup(self, line):
        way = self.way_of(line)
        if way is not None:
            self.touch(way)
        return way

    def allocate(self, line, mask):
        way, evicts = self.victim_way(mask)
        victim = self.lines[way] if evicts else None
        self.lines[way] = line
        self.touch(way)
        return way, victim

    def free(self, line):
        self.lines[self.way_of(line)] = None


class FilterProbe(FlowTest):
    def prepare(self):
        super().prepare()
        self.bench.check_every_cycle()
        self.snoops = []
        self.bench.message_hooks.append(self.observe)
        self.macros = None

    def observe(self, cycle, pending):
        for msg, _ in pending.get("snp", ()):
            self.snoops.append((cycle, msg))

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    @property
    def set_bits(self):
        return self.env.build_config.sf_sets.bit_length() - 1

    @property
    def entry_width(self):
        return 42 - self.set_bits + 18

    def slot_lines(self, since=0):
        """Victim lines of the slot Invalidates that moved on SNP, one per slot."""
        seen, lines = set(), []
        for cycle, msg in self.snoops:
            if cycle >= since and msg.txn_id >= SLOT_BASE and (msg.txn_id, msg.addr) not in seen:
                seen.add((msg.txn_id, msg.addr))
                lines.append(msg.addr >> 6)
        return lines

    # filter RAM bits

    async def ram_image(self):
        if self.macros is None:
            self.macros = filter_macros(self.env.dut)
            assert self.macros, "no RAM model found under u_sf_pipeline"
        await ClockCycles(self.env.dut.clk, 10)
        return snapshot(self.macros)

    def set_bit(self, where, value):
        mem, addr, bit = where
        word = int(mem[addr].value)
        if (word >> bit & 1) != value:
            mem[addr].value = word ^ (1 << bit)

    flip = staticmethod(flip_bits)

    async def clear_logs(self):
        await self.env.apb.write(SF_CE_STATUS, VALID | OVERFLOW)
        await self.env.apb.write(SF_UE_STATUS, VALID | OVERFLOW)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)

    async def probe_lookup(self, line, cluster=PROBE_CLUSTER):
        """A CleanEvict from a cluster that never holds the line: a lookup that changes no entry."""
        await self.bench.run_op(cluster, Op("raw", line, value=int(ReqOp.CLEAN_EVICT)))
        await ClockCycles(self.env.dut.clk, 8)

    async def logs(self):
        apb = self.env.apb
        return {"ce": await apb.read(SF_CE_STATUS), "ce_at": location(await apb.read(SF_CE_LOCATION)),
                "ue": await apb.read(SF_UE_STATUS), "ue_at": location(await apb.read(SF_UE_LOCATION)),
                "irq": await apb.read(IRQ_STATUS)}

    async def allocation_bits(self, cluster, line, enough=None):
        """Loads the line into the cluster and finds the RAM bits that the
        allocation set and that a lookup reports as a corrected error, each
        with its way and syndrome. The layout of a row is not assumed: every
        bit that went from 0 to 1 is flipped alone, and a bit that no lookup
        reports is put back to its value after the allocation."""
        before = await self.ram_image()
        await self.bench.load(cluster, line)
        await self.bench.quiesce()
        after = await self.ram_image()
        candidates = []
        for index, (old_words, new_words) in enumerate(zip(before, after)):
            for addr, (old, new) in enumerate(zip(old_words, new_words)):
                changed = ~old & new
                candidates += [(self.macros[index], addr, bit) for bit in range(256) if changed >> bit & 1]
        assert candidates, "the allocation set no RAM bit"
        found = {}
        for where in candidates:
            await self.clear_logs()
            self.flip(where)
            await self.probe_lookup(line)
            status = await self.env.apb.read(SF_CE_STATUS)
            if status & VALID:
                found[where] = location(await self.env.apb.read(SF_CE_LOCATION))
                if enough is not None and enough(found):
                    break
            else:
                self.set_bit(where, 1)
        await self.clear_logs()
        self.logger.info("line %#x: %d of %d changed RAM bits give a corrected error", line, len(found),
                         len(candidates))
        return found


@pyuvm.test()
class SecdedTwoWaysOneLookup(FilterProbe):
    """Rule: errors that one lookup finds in several ways are each counted, logged lower way first and written back."""

    async def body(self):
        bench = self.bench
        first, second, absent = self.same_set(3, set_index=101, first_tag=5)
        bench.init_lines([first, second, absent])
        set_index = first & (self.env.build_config.sf_sets - 1)
        first_bits = await self.allocation_bits(3, first)
        second_bits = await self.allocation_bits(4, second)
        first_way = bench.model.filter.way_of(first)
        second_way = bench.model.filter.way_of(second)
        assert first_way < second_way
        assert len(first_bits) >= 2 and len(second_bits) >= 2, (len(first_bits), len(second_bits))
        assert all(at["way"] == first_way and at["set"] == set_index for at in first_bits.values()), first_bits
        assert all(at["way"] == second_way and at["set"] == set_index for at in second_bits.values()), second_bits
        first_list, second_list = list(first_bits), list(second_bits)

        # a lookup of an absent line finds both errors
        self.flip(first_list[0], second_list[0])
        await self.probe_lookup(absent)
        logs = await self.logs()
        assert logs["ce"] == VALID | OVERFLOW | 2 << 16, f"SF_CE_STATUS {logs['ce']:#x} after errors in two ways"
        assert logs["ce_at"] == first_bits[first_list[0]], \
            f"SF_CE_LOCATION {logs['ce_at']}, the lower way's error is {first_bits[first_list[0]]}"
        assert logs["ue"] == 0 and logs["irq"] & 3 == SF_CORRECTED, logs
        await self.clear_logs()
        await self.probe_lookup(absent)
        logs = await self.logs()
        assert logs["ce"] == 0, f"SF_CE_STATUS {logs['ce']:#x}: the corrected row was not written back"

        # the lookup hits the higher way, and the lower way's error is still logged first
        self.flip(first_list[1], second_list[1])
        await bench.load(6, second)
        logs = await self.logs()
        assert logs["ce"] == VALID | OVERFLOW | 2 << 16, f"SF_CE_STATUS {logs['ce']:#x} after a hit with two errors"
        assert logs["ce_at"] == first_bits[first_list[1]], logs["ce_at"]
        self.expect(self.last_lookup(second, Kind.READ_SHARED, 6), "E{4}", "S{4,6}", Snoop.FWD_SHARED, 1 << 4)
        await self.clear_logs()
        await bench.load(7, first)
        logs = await self.logs()
        assert logs["ce"] == 0 and logs["ue"] == 0, logs
        assert self.entry(first) == "S{3,7}" and self.entry(second) == "S{4,6}"

        # a double error in the lower way and a single one in the higher, each in its own part
        await bench.evict(3, first, silent=True)
        await bench.evict(7, first, silent=True)
        self.flip(first_list[0], first_list[1], second_list[0])
        await self.clear_logs()
        await self.probe_lookup(absent)
        bench.model.filter.drop(first)
        logs = await self.logs()
        assert logs["ue"] == VALID | 1 << 16 and logs["ue_at"]["way"] == first_way, logs
        assert logs["ce"] == VALID | 1 << 16 and logs["ce_at"] == second_bits[second_list[0]], logs
        assert logs["irq"] & 3 == SF_CORRECTED | SF_UNCORRECTED, logs
        await self.clear_logs()
        await bench.load(8, first)
        self.expect(self.last_lookup(first, Kind.READ_SHARED, 8), "I", "E{8}")
        await bench.load(9, second)
        self.expect(self.last_lookup(second, Kind.READ_SHARED, 9), "S{4,6}", "S{4,6,9}")
        logs = await self.logs()
        assert logs["ce"] == 0 and logs["ue"] == 0, logs
        await self.finish()


@pyuvm.test()
class SecdedTripleError(FilterProbe):
    """Rule: an odd-weight syndrome that names no entry or check bit is uncorrectable, and the way becomes invalid."""

    def unused_syndrome(self, found):
        used = set(HSIAO_COLUMNS[:self.entry_width])
        for trio in itertools.combinations(found.items(), 3):
            syndrome = trio[0][1]["syndrome"] ^ trio[1][1]["syndrome"] ^ trio[2][1]["syndrome"]
            if syndrome not in used and bin(syndrome).count("1") > 1:
                return [where for where, _ in trio], syndrome
        return None

    async def body(self):
        bench = self.bench
        # a tag of all ones sets every tag bit, so that many syndromes are known
        tag = (1 << (42 - self.set_bits)) - 1
        line = tag << self.set_bits | 203
        bench.init_lines([line])
        found = await self.allocation_bits(3, line, enough=lambda found: self.unused_syndrome(found) is not None)
        choice = self.unused_syndrome(found)
        assert choice is not None, f"no three of the {len(found)} known bits give a syndrome that names no bit"
        trio, syndrome = choice
        way = bench.model.filter.way_of(line)
        self.logger.info("three errors with syndrome %#04x in way %d", syndrome, way)

        await bench.evict(3, line, silent=True)
        self.flip(*trio)
        await self.probe_lookup(line)
        bench.model.filter.drop(line)
        logs = await self.logs()
        assert logs["ue"] == VALID | 1 << 16, f"SF_UE_STATUS {logs['ue']:#x} after a three-bit error"
        assert logs["ue_at"] == {"set": line & (self.env.build_config.sf_sets - 1), "way": way,
                                 "syndrome": syndrome}, logs["ue_at"]
        assert logs["ce"] == 0, f"SF_CE_STATUS {logs['ce']:#x}: a three-bit error was corrected"
        assert logs["irq"] & 3 == SF_UNCORRECTED, f"IRQ_STATUS {logs['irq']:#x}"

        await self.clear_logs()
        await bench.load(6, line)
        self.expect(self.last_lookup(line, Kind.READ_SHARED, 6), "I", "E{6}")
        logs = await self.logs()
        assert logs["ue"] == 0 and logs["ce"] == 0, f"the way was not written back invalid: {logs}"
        await self.finish()


@pyuvm.test()
class SecdedDoubleErrorFreesWay(FilterProbe):
    """Rule: a way with a double error is written back invalid, so the next allocation takes it without an eviction."""

    async def body(self):
        bench = self.bench
        await bench.write_register(WAY_MASK, 0x000F)
        lines = self.same_set(6, set_index=57, first_tag=3)
        held, newcomer, late = lines[:4], lines[4], lines[5]
        bench.init_lines(lines)
        await bench.load(1, held[0])
        found = await self.allocation_bits(2, held[1])
        assert len(found) >= 2, f"only {len(found)} bits of way 1 found"
        await bench.load(3, held[2])
        await bench.load(4, held[3])
        await bench.quiesce()
        assert [bench.model.filter.way_of(line) for line in held] == [0, 1, 2, 3]
        expected_victim = bench.model.filter.needs_victim(newcomer, 0)
        assert expected_victim is not None and expected_victim[1] != 1, expected_victim

        await bench.evict(2, held[1], silent=True)
        self.flip(*list(found)[:2])
        bench.model.filter.drop(held[1])
        mark = self.cycle
        await bench.load(5, newcomer)
        await bench.quiesce()
        logs = await self.logs()
        assert logs["ue"] == VALID | 1 << 16 and logs["ue_at"]["way"] == 1, logs
        assert logs["irq"] & SF_UNCORRECTED, logs
        assert not self.slot_lines(mark), f"the allocation evicted {[hex(v) for v in self.slot_lines(mark)]}"
        assert bench.model.filter.way_of(newcomer) == 1
        self.expect(self.last_lookup(newcomer, Kind.READ_SHARED, 5), "I", "E{5}")

        # the other ways are still recorded, and the lost line comes back from memory
        await self.clear_logs()
        for reader, line in ((6, held[0]), (7, held[2]), (8, held[3])):
            await bench.load(reader, line)
            assert self.last_lookup(line, Kind.READ_SHARED, reader).decision.before.state != 0, hex(line)
        mark = self.cycle
        await bench.load(9, held[1])
        self.expect(self.last_lookup(held[1], Kind.READ_SHARED, 9), "I", "E{9}")
        await bench.quiesce()
        assert len(self.slot_lines(mark)) == 1, "the lost line's allocation in a full mask evicted no line"
        logs = await self.logs()
        assert logs["ue"] == 0 and logs["ce"] == 0, logs
        await self.finish()


@pyuvm.test()
class SecdedVictimCorrected(FilterProbe):
    """Rule: an allocation that evicts a way with a single-bit error moves the corrected entry into the slot."""

    async def body(self):
        bench = self.bench
        await bench.write_register(WAY_MASK, 0x0003)
        presence_bit = HSIAO_COLUMNS[3]
        for index, wanted in enumerate(("presence", "other entry bit", "check bit")):
            first, second, third = self.same_set(3, set_index=111 + index, first_tag=9 + index)
            bench.init_lines([first, second, third])
            found = await self.allocation_bits(3, first)
            await bench.load(4, second)
            await bench.quiesce()
            assert bench.model.filter.needs_victim(third, 0)[0] == first

            def kind(syndrome):
                if syndrome == presence_bit:
                    return "presence"
                return "check bit" if bin(syndrome).count("1") == 1 else "other entry bit"

            chosen = [where for where, at in found.items() if kind(at["syndrome"]) == wanted]
            assert chosen, f"no bit of kind {wanted} among {[hex(at['syndrome']) for at in found.values()]}"
            self.flip(chosen[0])
            await self.clear_logs()
            mark = self.cycle
            await bench.load(5, third)
            await bench.quiesce()
            slots = [s for s in self.seen("evict", since=mark)]
            assert self.slot_lines(mark) == [first] and len(slots) == 1, [hex(v) for v in self.slot_lines(mark)]
            assert slots[0].answers == {3: "InvAck"}, f"{wanted}: slot answers {slots[0].answers}"
            targets = [msg.targets for cycle, msg in self.snoops if cycle >= mark and msg.txn_id >= SLOT_BASE]
            assert targets == [1 << 3], f"{wanted}: slot Invalidate targets {[hex(t) for t in targets]}"
            logs = await self.logs()
            assert logs["ce"] == VALID | 1 << 16 and logs["ce_at"] == found[chosen[0]], logs
        await self.finish()


@pyuvm.test()
class SnapshotDebugRead(FilterProbe):
    """Rule: the snapshot's debug read logs filter errors but writes nothing back and moves no pseudo-LRU bit."""

    async def snap(self, reader, line):
        await reader.set_trigger(line=line, match=False)
        await reader.start()
        await reader.trigger()
        for _ in range(60):
            if (await reader.status())["snap_valid"]:
                break
        shot = await reader.snapshot()
        await reader.stop()
        assert shot["valid"] and shot["line"] == line, f"no valid snapshot of line {line:#x}: {shot}"
        return shot

    async def body(self):
        bench = self.bench
        reader = TraceReader(self.env.apb, self.env.watchdog)
        await bench.write_register(WAY_MASK, 0x0003)
        first, second, third = self.same_set(3, set_index=77, first_tag=7)
        lost = self.same_set(1, set_index=78, first_tag=7)[0]
        bench.init_lines([first, second, third, lost])

        # single error, read by the snapshot while first is the pseudo-LRU victim
        found = await self.allocation_bits(3, first)
        await bench.load(4, second)
        await bench.quiesce()
        assert bench.model.filter.needs_victim(third, 0)[0] == first
        where = list(found)[0]
        self.flip(where)
        shot = await self.snap(reader, first)
        assert shot["dir_hit"] and shot["state"] == 2 and shot["presence"] == 1 << 3 and shot["way"] == 0, shot
        logs = await self.logs()
        assert logs["ce"] == VALID | 1 << 16 and logs["ce_at"] == found[where], logs
        await self.clear_logs()
        mark = self.cycle
        await bench.load(5, third)
        await bench.quiesce()
        logs = await self.logs()
        assert logs["ce"] == VALID | 1 << 16, f"SF_CE_STATUS {logs['ce']:#x}: the debug read wrote the row back"
        assert self.slot_lines(mark) == [first], \
            f"victim {[hex(v) for v in self.slot_lines(mark)]}, not {first:#x}: the debug read moved the pseudo-LRU"

        # double error: the snapshot misses, and the first lookup logs it again
        found = await self.allocation_bits(6, lost)
        await bench.evict(6, lost, silent=True)
        self.flip(*list(found)[:2])
        await self.clear_logs()
        shot = await self.snap(reader, lost)
        assert not shot["dir_hit"], f"the snapshot hit an entry with a double error: {shot}"
        logs = await self.logs()
        assert logs["ue"] == VALID | 1 << 16 and logs["ue_at"]["way"] == 0, logs
        await self.clear_logs()
        await self.probe_lookup(lost)
        bench.model.filter.drop(lost)
        logs = await self.logs()
        assert logs["ue"] == VALID | 1 << 16, f"SF_UE_STATUS {logs['ue']:#x}: the debug read wrote the row back"
        await self.clear_logs()
        await self.probe_lookup(lost)
        logs = await self.logs()
        assert logs["ue"] == 0 and logs["ce"] == 0, logs
        await self.finish()


@pyuvm.test()
class PlruRandomSequence(FilterProbe):
    """Rule: each victim is the lowest invalid way of the mask, else the masked pseudo-LRU walk that every hit moves."""

    steps = 130
    partitions = ((0, 1, 2, 3, 4), (5, 6, 7, 8, 9), (10, 11, 13, 14, 15))

    def random_mask(self):
        count = self.rng.choice([1, 2, 3, 3, 4, 5, 7])
        return sum(1 << way for way in self.rng.sample(range(WAYS), count))

    def partition_of(self, cluster):
        return next(index for index, clusters in enumerate(self.partitions) if cluster in clusters)

    def holders(self, line):
        return [c for c in range(16) if self.bench.cluster(c).state(line) != I]

    def choose(self):
        """An operation on the set, with what it does to the row: allocate,
        touch, touch and free, or nothing."""
        bench, rng = self.bench, self.rng
        present = [line for line in self.pool if self.shadow.way_of(line) is not None]
        absent = [line for line in self.pool if self.shadow.way_of(line) is None]
        kind = rng.choices(["miss", "hit", "upgrade", "clean", "writeback", "store", "atomic", "absent", "mask"],
                           weights=[34, 14, 6, 10, 6, 8, 6, 4, 4])[0]
        if kind in ("miss", "absent") or not present:
            line = rng.choice(absent)
            cluster = rng.choice([c for c in range(16) if c != PROBE_CLUSTER])
            if kind == "absent":
                return "absent", cluster, Op("raw", line, value=int(ReqOp.CLEAN_EVICT))
            return "miss", cluster, Op("load", line)
        if kind == "mask":
            return "mask", rng.randrange(len(self.partitions)), self.random_mask()
        line = rng.choice(present)
        entry = bench.model.entry(line)
        holders = self.holders(line)
        strangers = [c for c in range(16) if c not in holders and not entry.records(c) and c != PROBE_CLUSTER]
        if kind == "hit" and strangers:
            return "hit", rng.choice(strangers), Op("load", line)
        if kind == "upgrade" and strangers:
            return "hit", rng.choice(strangers), Op("raw", line, value=int(ReqOp.UPGRADE))
        if kind == "store":
            cluster = rng.choice(holders or strangers)
            if bench.cluster(cluster).state(line) in (E, M):
                return None
            return "hit", cluster, Op("store", line, 8 * rng.randrange(8), value=rng.getrandbits(64))
        if kind == "atomic":
            return "free", rng.choice(strangers or holders), Op("atomic", line, 0, size=1, amo_op=1, operand=1)
        if kind in ("clean", "writeback") and holders:
            cluster = rng.choice(holders)
            state = bench.cluster(cluster).state(line)
            if (kind == "writeback") != (state == M):
                return None
            frees = entry.without(cluster).state == 0
            return "free" if frees else "hit", cluster, Op("evict", line)
        return None

    async def body(self):
        bench = self.bench
        self.rng = random.Random(self.seed())
        self.pool = self.same_set(26, set_index=141, first_tag=2)
        bench.init_lines(self.pool)
        masks = [self.random_mask() for _ in self.partitions]
        for cluster in range(16):
            if cluster != PROBE_CLUSTER:
                await bench.write_register(REQUESTER_CFG + 4 * cluster, self.partition_of(cluster))
        for partition, mask in enumerate(masks):
            await bench.write_register(WAY_MASK + 4 * partition, mask)
        self.shadow = PlruSet()
        counts = collections.Counter()
        step = 0
        while step < self.steps:
            choice = self.choose()
            if choice is None:
                continue
            step += 1
            kind, who, what = choice
            if kind == "mask":
                masks[who] = what
                await bench.write_register(WAY_MASK + 4 * who, what)
                await ClockCycles(self.env.dut.clk, 4)
                counts["mask"] += 1
                continue
            line = what.line
            mark = self.cycle
            expected = None
            if kind == "miss":
                mask = masks[self.partition_of(who)]
                _, expected = self.shadow.allocate(line, mask)
                counts["eviction" if expected is not None else "free way"] += 1
            elif kind in ("hit", "free"):
                self.shadow.lookup(line)
                counts[kind] += 1
            await bench.run_op(who, what)
            await bench.quiesce()
            if kind == "free":
                self.shadow.free(line)
            victims = self.slot_lines(mark)
            assert victims == ([expected] if expected is not None else []), \
                f"step {step}: {kind} of {line:#x} by cluster {who} evicted {[hex(v) for v in victims]}, " \
                f"the pseudo-LRU walk gives {hex(expected) if expected is not None else 'no eviction'}"
            row = bench.model.filter.row(line)
            modelled = [way.line if way is not None else None for way in row.ways]
            assert modelled == self.shadow.lines and row.plru == self.shadow.bits, \
                f"step {step}: the reference model's row {modelled} bits {row.plru:#06x} differs from " \
                f"{self.shadow.lines} bits {self.shadow.bits:#06x}"
        self.logger.info("pseudo-LRU steps: %s", dict(counts))
        assert counts["eviction"] >= 10 and counts["free way"] >= 5 and counts["free"] >= 3, dict(counts)
        await self.finish()


class IoProbe(FilterProbe):
    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True

    def serial_kinds(self, line):
        return [(t.requester if not t.is_slot else "slot", t.kind) for t in self.bench.model.serial[line]]


@pyuvm.test()
class EvictionAheadOfIoWaiters(IoProbe):
    """Rule: a slot goes behind the victim line's looked-up transaction and ahead of its waiters, I/O included."""

    async def body(self):
        bench, env = self.bench, self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=33, first_tag=4)
        bench.init_lines([victim, newcomer])
        owner, reader, writer, evictor = 3, 5, 7, 9
        stored = 0x3333_0000_1111_2222
        await self.modify(owner, victim, stored, offset=0)
        owned = bench.cluster(owner).line(victim).data

        env.interconnect.hold("snp", owner)
        read = self.start(reader, "load", victim)
        await self.until(lambda: self.messages("SNP", cluster=owner, line=victim), what="the FwdShared to o")
        io_read = cocotb.start_soon(env.io.read(victim << 6, LINE_BYTES, arid=1))
        await ClockCycles(env.dut.clk, 20)
        written = bytes(range(0xA0, 0xA8))
        io_write = cocotb.start_soon(env.io.write((victim << 6) + 8, written, awid=2))
        await ClockCycles(env.dut.clk, 20)
        store = self.start(writer, "store", victim, offset=16, value=0x7777, mode="readexclusive")
        await self.until(lambda: self.messages("REQ", cluster=writer, line=victim), what="the ReadExclusive")
        await ClockCycles(env.dut.clk, 10)
        fill = self.start(evictor, "load", newcomer)
        await self.until(fill.is_set, what="the evicting fill")
        await ClockCycles(env.dut.clk, 60)
        assert [s for s in self.seen("evict") if s.line == victim], "the fill did not evict the victim"
        assert not [e for e in self.messages("SNP", line=victim) if e["txn_id"] >= SLOT_BASE], \
            "the slot snooped before the looked-up transaction retired"
        assert not read.is_set() and not io_read.done() and not io_write.done() and not store.is_set()

        env.interconnect.release("snp", owner)
        for done in (read, fill, store):
            await done.wait()
        response = await io_read
        write_response = await io_write
        await bench.quiesce()

        order = self.serial_kinds(victim)
        tail = order[order.index((reader, Kind.READ_SHARED)):]
        assert tail == [(reader, Kind.READ_SHARED), ("slot", Kind.BACK_INVALIDATE), (16, Kind.READ_ONCE),
                        (16, Kind.WRITE_UNIQUE), (writer, Kind.READ_EXCLUSIVE)], tail
        slot = [s for s in self.seen("evict") if s.line == victim][0]
        assert slot.answers == {owner: "InvAck", reader: "InvAck"}, slot.answers
        for txn in bench.model.serial[victim][-3:]:
            assert txn.decision.before.state == 0 and txn.decision.snoop is None, txn.decision.describe()
        assert response.resp == AxiResp.OKAY and int.from_bytes(bytes(response.data), "little") == owned, \
            f"ReadOnce behind the slot read {bytes(response.data).hex()}, the owner wrote {owned:#x}"
        assert write_response.resp == AxiResp.OKAY
        expected = bytearray(owned.to_bytes(LINE_BYTES, "little"))
        expected[8:16] = written
        expected[16:24] = (0x7777).to_bytes(8, "little")
        assert self.data(writer, victim) == int.from_bytes(expected, "little"), \
            f"the ReadExclusive behind the WriteUnique holds {self.data(writer, victim):#x}"
        # the ReadExclusive allocates the victim line again and evicts the newcomer
        assert self.slot_lines() == [victim, newcomer], [hex(line) for line in self.slot_lines()]
        await self.finish()


@pyuvm.test()
class EvictionBehindIoRead(IoProbe):
    """Rule: a slot waits behind an I/O ReadOnce that has looked its line up, and a cluster waiter follows the slot."""

    async def body(self):
        bench, env = self.bench, self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victim, newcomer = self.same_set(2, set_index=35, first_tag=4)
        bench.init_lines([victim, newcomer])
        owner, waiter, evictor = 4, 6, 10
        await self.modify(owner, victim, 0x4444_5555, offset=24)
        owned = bench.cluster(owner).line(victim).data

        env.interconnect.hold("snp", owner)
        io_read = cocotb.start_soon(env.io.read(victim << 6, LINE_BYTES, arid=3))
        await self.until(lambda: self.messages("SNP", cluster=owner, line=victim), what="the FwdShared to o")
        load = self.start(waiter, "load", victim)
        await self.until(lambda: self.messages("REQ", cluster=waiter, line=victim), what="the waiter's ReadShared")
        await ClockCycles(env.dut.clk, 10)
        fill = self.start(evictor, "load", newcomer)
        await self.until(fill.is_set, what="the evicting fill")
        await ClockCycles(env.dut.clk, 60)
        assert not [e for e in self.messages("SNP", line=victim) if e["txn_id"] >= SLOT_BASE], \
            "the slot snooped before the ReadOnce retired"
        assert not io_read.done() and not load.is_set()

        env.interconnect.release("snp", owner)
        response = await io_read
        await load.wait()
        await bench.quiesce()
        order = self.serial_kinds(victim)
        tail = order[order.index((16, Kind.READ_ONCE)):]
        assert tail == [(16, Kind.READ_ONCE), ("slot", Kind.BACK_INVALIDATE), (waiter, Kind.READ_SHARED)], tail
        read_once = bench.model.serial[victim][-3]
        assert str(read_once.decision.before) == f"E{{{owner}}}" and str(read_once.decision.after) == f"S{{{owner}}}"
        slot = [s for s in self.seen("evict") if s.line == victim][0]
        assert slot.answers == {owner: "InvAck"}, slot.answers
        self.expect(self.last_lookup(victim, Kind.READ_SHARED, waiter), "I", f"E{{{waiter}}}")
        assert response.resp == AxiResp.OKAY and int.from_bytes(bytes(response.data), "little") == owned
        assert self.data(waiter, victim) == owned and self.memory(victim) == owned
        await self.finish()


@pyuvm.test()
class IoMeetsEvictionSweep(IoProbe):
    """Rule: a ReadOnce, WriteUnique or Upgrade meets the eviction of its line in either order, with data to match."""

    delays = range(-10, 26, 3)
    kinds = ("read", "write", "upgrade")

    async def one_pass(self, index, kind, delay):
        bench, env = self.bench, self.env
        victim, newcomer = self.same_set(2, set_index=300 % self.env.build_config.sf_sets + index, first_tag=6)
        bench.init_lines([victim, newcomer])
        owner, evictor = 2 + index % 4, 8 + index % 4
        if kind == "upgrade":
            await self.share(victim, [owner, owner + 10])
        else:
            await bench.store(owner, victim, 0x5A5A_0000 + index, offset=8 * (index % 8), readexclusive=True)
        await bench.quiesce()
        owned = bench.cluster(owner).line(victim).data
        written = bytes(self.rng.getrandbits(8) for _ in range(12))
        offset = 4 * self.rng.randrange(12)

        async def io():
            if delay > 0:
                await ClockCycles(env.dut.clk, delay)
            if kind == "read":
                return await env.io.read(victim << 6, LINE_BYTES, arid=index % 4)
            if kind == "upgrade":
                return await bench.store(owner, victim, int.from_bytes(written[:8], "little"), offset=offset & ~7)
            return await env.io.write((victim << 6) + offset, written, awid=index % 4)

        async def miss():
            if delay < 0:
                await ClockCycles(env.dut.clk, -delay)
            await bench.load(evictor, newcomer)

        task = cocotb.start_soon(io())
        await miss()
        response = await task
        await bench.quiesce()
        expected = bytearray(owned.to_bytes(LINE_BYTES, "little"))
        if kind == "upgrade":
            expected[offset & ~7:(offset & ~7) + 8] = written[:8]
            value = await bench.load(14, victim)
            assert value == int.from_bytes(expected, "little"), f"upgrade pass {index} (delay {delay}): line " \
                f"{value:#x}, expected {bytes(expected).hex()}"
            # a sharer that the slot invalidated first sends ReadExclusive, or has its Upgrade Nacked
            granted = [t for t in self.lookups(victim, Kind.UPGRADE, owner) if t.decision.grant == Grant.GRANT_M]
            return "request first" if granted else "eviction first"
        assert response.resp == AxiResp.OKAY, f"{kind} pass {index}: response {response.resp}"
        if kind == "read":
            assert bytes(response.data) == bytes(expected), f"read pass {index} (delay {delay}) read " \
                f"{bytes(response.data).hex()}, the owner held {bytes(expected).hex()}"
        else:
            expected[offset:offset + len(written)] = written
            value = await bench.load(14, victim)
            assert value == int.from_bytes(expected, "little"), f"write pass {index} (delay {delay}): line " \
                f"{value:#x}, expected {bytes(expected).hex()}"
        order = [t for t in bench.model.serial[victim] if t.is_slot or t.is_io]
        return "eviction first" if order and order[0].is_slot else "request first"

    async def body(self):
        bench = self.bench
        self.rng = random.Random(self.seed())
        await bench.write_register(WAY_MASK, 0x0001)
        outcomes = collections.Counter()
        index = 0
        for kind in self.kinds:
            for delay in self.delays:
                outcomes[(kind, await self.one_pass(index, kind, delay))] += 1
                index += 1
        self.logger.info("outcomes %s", dict(outcomes))
        missing = [(kind, order) for kind in self.kinds for order in ("eviction first", "request first")
                   if not outcomes[(kind, order)]]
        assert not missing, f"the sweep never gave {missing}"
        await self.finish()


class SlotsBusy(FilterProbe):
    async def fill_slots(self, owner=6, reader=7, set_base=40):
        """Partition 0 keeps one way; the owner holds a line in each of eight
        sets and its snoops are held, while the reader's misses in those sets
        take every back-invalidation slot."""
        bench, env = self.bench, self.env
        await bench.write_register(WAY_MASK, 0x0001)
        victims, newcomers = await self.own_one_per_set(owner, range(set_base, set_base + SLOTS), first_tag=11)
        env.interconnect.hold("snp", owner)
        reads = [self.start(reader, "load", line) for line in newcomers]
        await self.until(lambda: len(self.seen("evict")) >= SLOTS, what="eight evictions")
        await ClockCycles(env.dut.clk, 40)
        return victims, newcomers, reads

    async def wait_for_slot(self, held, newcomer):
        """Cluster 2 holds a line, every slot is taken, and cluster 8's miss
        in the same set waits for a slot."""
        bench = self.bench
        bench.init_lines([held, newcomer])
        await bench.load(2, held)
        await bench.quiesce()
        _, _, reads = await self.fill_slots()
        mark = self.cycle
        waiting = self.start(8, "load", newcomer)
        await ClockCycles(self.env.dut.clk, 60)
        assert not waiting.is_set(), "a miss that needs a slot was served with every slot busy"
        return reads, mark, waiting


@pyuvm.test()
class SlotWaitSeesRowChange(SlotsBusy):
    """Rule: a lookup that finds no free slot writes nothing and is made again on the row as it then stands."""

    async def body(self):
        bench, env = self.bench, self.env
        victim, newcomer = self.same_set(2, set_index=60, first_tag=11)
        reads, mark, waiting = await self.wait_for_slot(victim, newcomer)
        assert len(self.seen("evict")) == SLOTS
        evicted = self.start(2, "evict", victim)
        for _ in range(300):
            if evicted.is_set():
                break
            await RisingEdge(env.dut.clk)
        clean_first = evicted.is_set()
        env.interconnect.release("snp", 6)
        for done in reads + [waiting, evicted]:
            await done.wait()
        await bench.quiesce()
        self.logger.info("CleanEvict of the victim %s the slots freed", "before" if clean_first else "after")
        if clean_first:
            assert victim not in self.slot_lines(mark), \
                "the CleanEvict completed while the miss waited, yet the miss then evicted its line"
        assert self.entry(newcomer) == "E{8}" and self.state(2, victim) == I
        await self.finish()


@pyuvm.test()
class SlotWaitSeesMaskChange(SlotsBusy):
    """Rule: a lookup made again after waiting for a slot uses the way mask in effect when it is made."""

    async def body(self):
        bench, env = self.bench, self.env
        held, newcomer = self.same_set(2, set_index=61, first_tag=11)
        reads, mark, waiting = await self.wait_for_slot(held, newcomer)
        await bench.write_register(WAY_MASK, 0x0003)
        await ClockCycles(env.dut.clk, 60)
        env.interconnect.release("snp", 6)
        for done in reads + [waiting]:
            await done.wait()
        await bench.quiesce()
        assert held not in self.slot_lines(mark), \
            "the miss evicted under the old mask although its lookup was made after the mask gave it a free way"
        assert bench.model.filter.way_of(newcomer) == 1 and self.entry(held) == "E{2}"
        assert self.state(2, held) == E
        await self.finish()


@pyuvm.test()
class ResetWithSlotsBusy(SlotsBusy):
    """Rule: a reset with every slot busy clears slots, RAS log and masks, and the init walk rewrites every row."""

    def corrupt_filter(self, asserted):
        if asserted and self.macros:
            rng = random.Random(self.seed())
            for mem in self.macros:
                for addr in range(len(mem)):
                    mem[addr].value = rng.getrandbits(256)

    async def body(self):
        bench, env = self.bench, self.env
        sets = env.build_config.sf_sets
        broken = self.same_set(1, set_index=90, first_tag=11)[0]
        bench.init_lines([broken])
        found = await self.allocation_bits(5, broken, enough=lambda found: len(found) >= 2)
        await bench.evict(5, broken, silent=True)
        self.flip(*list(found)[:2])
        await self.probe_lookup(broken)
        bench.model.filter.drop(broken)
        assert (await self.logs())["ue"] & VALID, "a double error logged no uncorrected error"

        others = self.lines(12, base=0x4A080, stride=5)
        bench.init_lines(others)
        victims, newcomers, reads = await self.fill_slots()
        waiting_line = self.same_set(2, set_index=48 % sets, first_tag=11)
        bench.init_lines(waiting_line)
        await bench.load(1, waiting_line[0])
        self.start(2, "load", waiting_line[1])
        running = [True]
        for cluster in range(9, 16):
            model = bench.cluster(cluster)
            model.workload = RandomWorkload(model.rng, others, depth=2, rate=0.4, stop=lambda: not running[0])
        await ClockCycles(env.dut.clk, 150)
        assert len(self.seen("evict")) == SLOTS
        running[0] = False

        env.clock_reset.add_hook(self.corrupt_filter)
        last_set = self.same_set(1, set_index=sets - 1, first_tag=13)[0]
        first_set = self.same_set(1, set_index=0, first_tag=13)[0]
        bench.init_lines([last_set, first_set])
        await env.clock_reset.reset(6, offset_ns=1.1)
        env.interconnect.release("snp", 6)

        # a second reset halfway through the init walk
        await ClockCycles(env.dut.clk, env.build_config.init_walk_cycles // 2)
        assert not int(env.dut.req_ready.value), "REQ ready during the init walk"
        await env.clock_reset.reset(4, offset_ns=0.4)
        first = [self.send_directly(3, Op("load", last_set)), self.send_directly(4, Op("load", first_set))]
        await env.wait_init()
        for done in first:
            await done.wait()
        await bench.quiesce()
        assert self.state(3, last_set) == E and self.state(4, first_set) == E
        logs = await self.logs()
        assert logs == {"ce": 0, "ce_at": location(0), "ue": 0, "ue_at": location(0), "irq": 0}, \
            f"RAS log or IRQ_STATUS not cleared by the reset, or the walk left a bad row: {logs}"
        masks = [await env.apb.read(WAY_MASK + 4 * p) for p in range(8)]
        assert masks == [ALL_WAYS] * 8, f"WAY_MASK after the reset {[hex(m) for m in masks]}"

        # every way of a set is empty after the walk, whatever the RAM held
        mark = self.cycle
        row = self.same_set(WAYS + 1, set_index=sets - 2, first_tag=20)
        bench.init_lines(row)
        for index, line in enumerate(row[:WAYS]):
            await bench.load(index, line)
        await bench.quiesce()
        assert not self.slot_lines(mark), "a set filled after the reset evicted a line of random RAM contents"
        await bench.load(0, row[WAYS])
        await bench.quiesce()
        assert len(self.slot_lines(mark)) == 1
        for cluster, line in zip(range(10, 16), victims[:3] + newcomers[:3]):
            value = await bench.load(cluster, line)
            assert value == env.memory.read_line(line << 6), f"line {line:#x} after the reset"
        logs = await self.logs()
        assert logs["ce"] == 0 and logs["ue"] == 0, logs
        await self.finish()
