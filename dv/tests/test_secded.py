import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import E, Op
from mhn_tb.messages import ReqOp
from mhn_tb.refmodel import DirState, Entry, hsiao_encode, pack_entry
from mhn_tb.refmodel.directory import HSIAO_COLUMNS

BUILDS = ("default", "small")
SEEDS = [1213]
SOURCES = ["secded_macros.vlt"]

SF_CE_STATUS = 0x0400
SF_CE_LOCATION = 0x0404
SF_UE_STATUS = 0x0410
SF_UE_LOCATION = 0x0414
IRQ_STATUS = 0x0008
SF_CORRECTED = 1 << 0
SF_UNCORRECTED = 1 << 1


def filter_macros(top):
    """Every RAM model under the filter pipeline instance, found by walking
    the hierarchy, with its contents array."""
    found = []

    def walk(handle, depth):
        for child in handle:
            kind = type(child).__name__
            if kind == "HierarchyObject" and str(getattr(child, "_def_name", "")).startswith("fakeram7_"):
                found.append(child.mem)
            elif kind in ("HierarchyObject", "HierarchyArrayObject") and depth < 12:
                walk(child, depth + 1)

    walk(top.u_sf_pipeline, 0)
    return found


def snapshot(macros):
    return [[int(word.value) for word in mem] for mem in macros]


def flip_bits(*locations):
    # writes take effect at the end of the time step, so bits of one word are flipped together
    words = {}
    for mem, addr, bit in locations:
        key = (id(mem), addr)
        if key not in words:
            words[key] = [mem, addr, 0]
        words[key][2] ^= 1 << bit
    for mem, addr, mask in words.values():
        mem[addr].value = int(mem[addr].value) ^ mask


class SecdedTest(BenchTest):
    """Errors are put into the filter rows through the RAM models. The row
    layout is not assumed: the bits that a known allocation sets are found by
    comparing the RAM contents before and after it, and each is tried in turn
    until a lookup reports it."""

    def prepare(self):
        self.line = self.same_set(1, set_index=77)[0]
        self.bench.init_lines([self.line])
        self.set_index = self.line & (self.env.build_config.sf_sets - 1)

    async def lookup(self):
        await self.bench.run_op(12, Op("raw", self.line, value=int(ReqOp.CLEAN_EVICT)))
        await ClockCycles(self.env.dut.clk, 40)

    async def candidate_bits(self):
        macros = filter_macros(self.env.dut)
        assert macros, "no RAM model found under u_sf_pipeline"
        await ClockCycles(self.env.dut.clk, 40)
        before = snapshot(macros)
        await self.bench.load(3, self.line)
        await self.bench.quiesce()
        await ClockCycles(self.env.dut.clk, 40)
        after = snapshot(macros)
        changed = []
        for index, (old_words, new_words) in enumerate(zip(before, after)):
            for addr, (old, new) in enumerate(zip(old_words, new_words)):
                for bit in range(256):
                    if (old ^ new) >> bit & 1 and new >> bit & 1:
                        changed.append((macros[index], addr, bit))
        self.logger.info("the allocation set %d bits in the RAMs", len(changed))
        assert changed, "the allocation changed no RAM bit"
        return changed

    flip = staticmethod(flip_bits)

    def entry_word(self):
        build = self.env.build_config
        set_bits = build.sf_sets.bit_length() - 1
        tag_width = 42 - set_bits
        width = tag_width + 18
        entry = pack_entry(self.line >> set_bits, Entry(DirState.E, 1 << 3), tag_width)
        return entry, hsiao_encode(entry, width), width

    def syndrome_names_set_bit(self, syndrome):
        entry, code, width = self.entry_word()
        if syndrome in HSIAO_COLUMNS[:width]:
            return entry >> HSIAO_COLUMNS.index(syndrome) & 1
        if bin(syndrome).count("1") == 1:
            return code & syndrome != 0
        return False

    async def clear_logs(self):
        await self.env.apb.write(SF_CE_STATUS, 1)
        await self.env.apb.write(SF_UE_STATUS, 1)
        await self.env.apb.write(IRQ_STATUS, 0x7FF)

    async def entry_bits(self, wanted):
        """Bits whose flip a lookup corrects and logs, with the syndromes."""
        found = []
        for location in await self.candidate_bits():
            await self.clear_logs()
            self.flip(location)
            await self.lookup()
            status = await self.env.apb.read(SF_CE_STATUS)
            if not status & 1:
                self.flip(location)
                continue
            where = await self.env.apb.read(SF_CE_LOCATION)
            found.append((location, where))
            if len(found) == wanted:
                break
        assert len(found) == wanted, f"only {len(found)} RAM bits gave a corrected error"
        return found


@pyuvm.test()
class SecdedSingleError(SecdedTest):
    """A single-bit error in the line's way is corrected, written back and
    logged with set, way and syndrome; the corrected entry is used."""

    async def body(self):
        [(location, where)] = await self.entry_bits(1)
        way = self.bench.model.filter.way_of(self.line)
        assert where & 0xFFF == self.set_index, f"SF_CE_LOCATION {where:#x}: set is not {self.set_index}"
        assert where >> 16 & 0xF == way, f"SF_CE_LOCATION {where:#x}: way is not {way}"
        syndrome = where >> 24 & 0x7F
        assert self.syndrome_names_set_bit(syndrome), \
            f"syndrome {syndrome:#04x} names no bit that the entry E{{3}} has set"
        irq = await self.env.apb.read(IRQ_STATUS)
        assert irq & SF_CORRECTED and not irq & SF_UNCORRECTED, f"IRQ_STATUS {irq:#x}"
        await self.clear_logs()
        await self.lookup()
        assert not await self.env.apb.read(SF_CE_STATUS) & 1, "the corrected row was not written back"
        await self.bench.load(6, self.line)
        assert self.bench.cluster(6).state(self.line) != E
        await self.finish()


@pyuvm.test()
class SecdedDoubleError(SecdedTest):
    """A double-bit error in one way is logged as uncorrected and raises the
    fatal interrupt bit; the way is taken as invalid."""

    async def body(self):
        found = await self.entry_bits(2)
        await self.bench.evict(3, self.line, silent=True)
        self.flip(*(location for location, _ in found))
        await self.clear_logs()
        await self.lookup()
        status = await self.env.apb.read(SF_UE_STATUS)
        corrected = await self.env.apb.read(SF_CE_STATUS)
        corrected_at = await self.env.apb.read(SF_CE_LOCATION)
        assert status & 1, (f"SF_UE_STATUS {status:#x}: the double error was not logged; SF_CE_STATUS "
                            f"{corrected:#x} at {corrected_at:#x}; the two bits alone gave "
                            f"{[hex(where) for _, where in found]}")
        where = await self.env.apb.read(SF_UE_LOCATION)
        assert where & 0xFFF == self.set_index, f"SF_UE_LOCATION {where:#x}"
        irq = await self.env.apb.read(IRQ_STATUS)
        assert irq & SF_UNCORRECTED, f"IRQ_STATUS {irq:#x}"
        self.bench.model.filter.drop(self.line)
        await self.bench.load(6, self.line)
        assert self.bench.cluster(6).state(self.line) == E, "the dropped way was still found"
        await self.finish()
