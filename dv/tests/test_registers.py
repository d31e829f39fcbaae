import random
import re
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb import regs
from mhn_tb.benchtest import ROOT, BenchTest, build_name, busy_config
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig

SEEDS = [7301]
SLICE_ID = 2
PART_NUMBER = 0x4D48
VERSION = (0, 9)
HEADER = ROOT / "sw" / "include" / "mhn_regs.h"


@dataclass
class Field:
    name: str
    high: int
    low: int
    access: str
    reset: int = 0

    @property
    def mask(self):
        return ((1 << (self.high - self.low + 1)) - 1) << self.low


@dataclass
class Register:
    name: str
    offset: int
    fields: list
    count: int = 1
    stride: int = 4
    layout: str = ""
    index: int = None

    def mask(self, *access):
        return sum(f.mask for f in self.fields if not access or f.access in access)

    @property
    def reset(self):
        return sum(f.reset << f.low for f in self.fields)

    @property
    def read_only(self):
        return all(f.access == "RO" for f in self.fields)

    @property
    def label(self):
        return self.name if self.index is None else f"{self.name}[{self.index}]"


def log_status():
    return [Field("VALID", 0, 0, "W1C"), Field("OVERFLOW", 1, 1, "W1C"), Field("COUNT", 31, 16, "RO")]


def location():
    return [Field("SET", 11, 0, "RO"), Field("WAY", 19, 16, "RO"), Field("SYNDROME", 30, 24, "RO")]


def addr_lo(access="RO", name="ADDR"):
    return [Field(name, 31, 6, access)]


def addr_hi(access="RO", name="ADDR"):
    return [Field(name, 15, 0, access)]


IRQ_BITS = {"SF_CORRECTED": 0, "SF_UNCORRECTED": 1, "MEM_READ_ERROR": 2, "MEM_WRITE_ERROR": 3, "POISON_FULL": 4,
            "PROTOCOL": 5, "CONFIG": 6, "TRACE_TRIGGERED": 8, "TRACE_FROZEN": 9, "TRACE_OVERFLOW": 10}


def irq_fields(access):
    return [Field(name, bit, bit, access) for name, bit in IRQ_BITS.items()]


def register_map(build):
    """The register map of the interface document, typed in from its tables."""
    shared = build.trackers - 17 * build.reserved_per_requester
    set_bits = build.sf_sets.bit_length() - 1
    return [
        Register("STATUS", 0x0000, [Field("SLICE_ID", 1, 0, "RO", SLICE_ID), Field("INIT_DONE", 8, 8, "RO", 1)]),
        Register("BUILD", 0x0004, [
            Field("TRACKERS", 7, 0, "RO", build.trackers),
            Field("SET_BITS", 11, 8, "RO", set_bits),
            Field("RESERVED", 13, 12, "RO", build.reserved_per_requester),
            Field("SLICE_ID", 15, 14, "RO", SLICE_ID),
            Field("TRACE_STATE", 16, 16, "RO", 1),
            Field("TRACE_HASH", 17, 17, "RO", 1),
            Field("SHARED", 31, 24, "RO", shared),
        ]),
        Register("IRQ_STATUS", 0x0008, irq_fields("W1C"), layout="IRQ"),
        Register("IRQ_ENABLE", 0x000C, irq_fields("RW"), layout="IRQ"),
        Register("ID", 0x0014, [
            Field("MINOR", 7, 0, "RO", VERSION[1]),
            Field("MAJOR", 15, 8, "RO", VERSION[0]),
            Field("PART_NUMBER", 31, 16, "RO", PART_NUMBER),
        ]),
        Register("BUFFERS", 0x0018, [
            Field("DATA_LINE_BITS", 3, 0, "RO", build.data_buffer_lines.bit_length() - 1),
            Field("TRACE_RECORD_BITS", 7, 4, "RO", build.trace_records.bit_length() - 1),
        ]),
        Register("REQUESTER_CFG", 0x0100, [Field("PARTITION", 2, 0, "RW"), Field("CLASS", 5, 4, "RW")], count=17),
        Register("CLASS_WEIGHT", 0x0180, [Field(f"WEIGHT{k}", 4 * k + 3, 4 * k, "RW", 1) for k in range(4)]),
        Register("BURST_ALLOWANCE", 0x0184, [Field("ALLOWANCE", 15, 0, "RW", 65535)]),
        Register("WAY_MASK", 0x0200, [Field("WAYS", 15, 0, "RW", 0xFFFF)], count=8),
        Register("SHARED_CAP", 0x0220, [Field("CAP", 7, 0, "RW", shared)], count=8),
        Register("SF_CE_STATUS", 0x0400, log_status(), layout="LOG"),
        Register("SF_CE_LOCATION", 0x0404, location(), layout="SF_LOCATION"),
        Register("SF_UE_STATUS", 0x0410, log_status(), layout="LOG"),
        Register("SF_UE_LOCATION", 0x0414, location(), layout="SF_LOCATION"),
        Register("MEM_STATUS", 0x0420, log_status() + [Field("POISON_LOST", 2, 2, "W1C")], layout="LOG"),
        Register("MEM_ADDR_LO", 0x0424, addr_lo(), layout="ADDR_LO"),
        Register("MEM_ADDR_HI", 0x0428, addr_hi(), layout="ADDR_HI"),
        Register("MEM_INFO", 0x042C, [Field("RESP", 1, 0, "RO"), Field("CHANNEL", 4, 4, "RO")]),
        Register("PROTO_STATUS", 0x0430, log_status(), layout="LOG"),
        Register("PROTO_INFO", 0x0434, [
            Field("KIND", 2, 0, "RO"), Field("CHANNEL", 5, 4, "RO"), Field("SOURCE", 11, 8, "RO"),
            Field("OPCODE", 15, 12, "RO"), Field("TXN_ID", 23, 16, "RO"),
        ]),
        Register("PROTO_ADDR_LO", 0x0438, addr_lo(), layout="ADDR_LO"),
        Register("PROTO_ADDR_HI", 0x043C, addr_hi(), layout="ADDR_HI"),
        Register("CFG_STATUS", 0x0440, log_status(), layout="LOG"),
        Register("CFG_INFO", 0x0444, [Field("KIND", 1, 0, "RO"), Field("INDEX", 6, 4, "RO")]),
        Register("TRACE_CTRL", 0x1000, [Field("ENABLE", 0, 0, "RW"), Field("TRIGGER", 1, 1, "WO")]),
        Register("TRACE_STATUS", 0x1004, [
            Field("RUNNING", 0, 0, "RO"), Field("TRIGGERED", 1, 1, "RO"), Field("FROZEN", 2, 2, "RO"),
            Field("OVERFLOW", 3, 3, "RO"), Field("SNAP_VALID", 4, 4, "RO"), Field("RECORD_COUNT", 28, 16, "RO"),
        ]),
        Register("TRACE_POSITION", 0x1008, [Field("WRITE_INDEX", 11, 0, "RO"), Field("TRIGGER_INDEX", 27, 16, "RO")]),
        Register("TRACE_DROPS", 0x100C, [Field("DROPS", 31, 0, "RO")]),
        Register("TRACE_TIME", 0x1010, [Field("TIME", 31, 0, "RO")]),
        Register("TRACE_PRE", 0x1014, [Field("COUNT", 12, 0, "RW", 2048)], layout="TRACE_COUNT"),
        Register("TRACE_POST", 0x1018, [Field("COUNT", 12, 0, "RW", 2048)], layout="TRACE_COUNT"),
        Register("FILTER_ADDR_LO", 0x1020, addr_lo("RW"), layout="ADDR_LO"),
        Register("FILTER_ADDR_HI", 0x1024, addr_hi("RW"), layout="ADDR_HI"),
        Register("FILTER_MASK_LO", 0x1028, addr_lo("RW", "MASK"), layout="ADDR_LO"),
        Register("FILTER_MASK_HI", 0x102C, addr_hi("RW", "MASK"), layout="ADDR_HI"),
        Register("FILTER_AGENT", 0x1030, [Field("AGENTS", 18, 0, "RW", 0x7FFFF)]),
        Register("FILTER_TYPE_LO", 0x1034, [Field("TYPES", 31, 0, "RW", 0xFFFFFFFF)]),
        Register("FILTER_TYPE_HI", 0x1038, [Field("TYPES", 31, 0, "RW", 0xFFFFFFFF)]),
        Register("FILTER_PARTITION", 0x103C, [Field("PARTITIONS", 7, 0, "RW", 0xFF)]),
        Register("TRIGGER_CTRL", 0x1040, [
            Field("MATCH_ENABLE", 0, 0, "RW"), Field("TYPE_ENABLE", 1, 1, "RW"), Field("ERROR_ONLY", 2, 2, "RW"),
            Field("TYPE", 13, 8, "RW"),
        ]),
        Register("TRIGGER_ADDR_LO", 0x1044, addr_lo("RW"), layout="ADDR_LO"),
        Register("TRIGGER_ADDR_HI", 0x1048, addr_hi("RW"), layout="ADDR_HI"),
        Register("TRIGGER_MASK_LO", 0x104C, addr_lo("RW", "MASK"), layout="ADDR_LO"),
        Register("TRIGGER_MASK_HI", 0x1050, addr_hi("RW", "MASK"), layout="ADDR_HI"),
        Register("READ_INDEX", 0x1060, [Field("INDEX", 11, 0, "RW")]),
        Register("READ_DATA", 0x1070, [Field("DATA", 31, 0, "RO")], count=5),
        Register("SNAP_STATUS", 0x1100, [
            Field("VALID", 0, 0, "RO"), Field("DIR_HIT", 1, 1, "RO"), Field("ENTRIES", 15, 8, "RO"),
            Field("MATCHES", 23, 16, "RO"),
        ]),
        Register("SNAP_ADDR_LO", 0x1104, addr_lo(), layout="ADDR_LO"),
        Register("SNAP_ADDR_HI", 0x1108, addr_hi(), layout="ADDR_HI"),
        Register("SNAP_DIR", 0x110C, [Field("WAY", 3, 0, "RO"), Field("STATE", 5, 4, "RO"),
                                      Field("PRESENCE", 31, 16, "RO")]),
        Register("SNAP_MATCH", 0x1110, [Field("MATCH", 31, 0, "RO")], count=5),
        Register("SNAP_ENTRY", 0x1140, [
            Field("HOME_ID", 7, 0, "RO"), Field("REQUESTER", 12, 8, "RO"), Field("OPCODE", 19, 16, "RO"),
            Field("TXN_ID", 27, 20, "RO"), Field("ACTIVE", 28, 28, "RO"), Field("LOOKED_UP", 29, 29, "RO"),
            Field("GRANTED", 30, 30, "RO"), Field("COMPACK_PENDING", 31, 31, "RO"),
        ], count=136),
    ]


def instances(registers):
    """Every register instance, arrays expanded."""
    result = []
    for register in registers:
        for index in range(register.count):
            result.append(Register(register.name, register.offset + register.stride * index, register.fields,
                                   layout=register.layout, index=index if register.count > 1 else None))
    return result


UNMAPPED = [0x0010, 0x00FC, 0x0144, 0x017C, 0x0188, 0x01FC, 0x0240, 0x03FC, 0x0408, 0x040C, 0x0418, 0x0448,
            0x0500, 0x0FFC, 0x101C, 0x1054, 0x105C, 0x1064, 0x106C, 0x1084, 0x10FC, 0x1124, 0x113C, 0x1360,
            0x2000, 0x8000, 0xFFFC]
LOG_STATUS = [0x0400, 0x0410, 0x0420, 0x0430, 0x0440]
VOLATILE = {"TRACE_TIME"}
ERROR_CLASSES = 0x7F


def pattern(register, value):
    """What a write of value leaves in the register's RW fields."""
    return value & register.mask("RW")


class RegisterTest(BenchTest):
    def configure(self):
        return TbConfig(slice_id=SLICE_ID)

    def prepare(self):
        self.map = register_map(self.env.build_config)
        self.instances = instances(self.map)

    async def no_errors_logged(self):
        for offset in LOG_STATUS:
            value = await self.env.apb.read(offset)
            assert value == 0, f"log status at {offset:#06x} is {value:#x} after register accesses only"
        errors = await self.env.apb.read(0x0008) & ERROR_CLASSES
        assert errors == 0, f"IRQ_STATUS error bits {errors:#x} set by register accesses"


@pyuvm.test()
class RegistersAtReset(RegisterTest):
    """Every register of the map reads its reset value after the init walk,
    with no PSLVERR."""

    async def body(self):
        wrong = []
        for register in self.instances:
            value = await self.env.apb.read(register.offset)
            if register.name in VOLATILE:
                if value == 0:
                    wrong.append(f"{register.label} reads 0 after {self.env.clock_reset.cycle} cycles")
                continue
            if value != register.reset:
                wrong.append(f"{register.label} at {register.offset:#06x}: {value:#010x}, reset {register.reset:#010x}")
        assert not wrong, "; ".join(wrong)
        first = await self.env.apb.read(0x1010)
        await self.env.cycles(10)
        second = await self.env.apb.read(0x1010)
        assert second - first >= 10, f"TRACE_TIME went from {first} to {second} in over 10 cycles"
        await self.finish()


@pyuvm.test()
class RegistersWriteRead(RegisterTest):
    """Every writable field takes two complementary patterns and all ones,
    reserved bits read 0, byte strobes are honoured, and the reset values
    are written back at the end."""

    async def body(self):
        apb = self.env.apb
        wrong = []
        writable = [r for r in self.instances if not r.read_only and r.mask("RW")]
        for value in (0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF):
            for register in writable:
                await apb.write(register.offset, value)
            for register in writable:
                got = await apb.read(register.offset)
                want = pattern(register, value)
                if got != want:
                    wrong.append(f"{register.label} after writing {value:#010x}: {got:#010x}, expected {want:#010x}")
        assert not wrong, "; ".join(wrong[:12])

        target = 0x1034
        await apb.write(target, 0)
        for lane in range(4):
            await apb.write(target, 0xFFFFFFFF, strobe=1 << lane)
            got = await apb.read(target)
            want = (1 << (8 * (lane + 1))) - 1
            assert got == want, f"FILTER_TYPE_LO with strobe {1 << lane:#x}: {got:#010x}, expected {want:#010x}"
        await apb.write(0x0184, 0x1234)
        await apb.write(0x0184, 0xFFFF, strobe=0x2)
        got = await apb.read(0x0184)
        assert got == 0xFF34, f"BURST_ALLOWANCE after a strobe 0x2 write: {got:#x}"

        for register in writable:
            await apb.write(register.offset, register.reset)
            got = await apb.read(register.offset)
            assert got == register.reset & register.mask("RW", "RO", "W1C"), \
                f"{register.label} does not return to its reset value: {got:#010x}"

        status = await apb.read(0x1004)
        assert status & 1 == 0, f"TRACE_STATUS {status:#x}: capture still runs after ENABLE was written 0"
        await self.no_errors_logged()
        await self.finish()


@pyuvm.test()
class RegistersSlaveError(RegisterTest):
    """PSLVERR on every unmapped offset and on a write to a read-only register.
    The write changes nothing, an unmapped read returns 0, and nothing is
    logged or raised."""

    async def body(self):
        apb = self.env.apb
        for offset in UNMAPPED:
            assert await apb.read(offset, expect_error=True) == 0, f"unmapped read of {offset:#06x} returned data"
            await apb.write(offset, 0xFFFFFFFF, expect_error=True)
        for register in self.instances:
            if not register.read_only or register.name in VOLATILE:
                continue
            before = await apb.read(register.offset)
            await apb.write(register.offset, ~before & 0xFFFFFFFF, expect_error=True)
            after = await apb.read(register.offset)
            assert after == before, f"refused write changed {register.label} from {before:#x} to {after:#x}"
        for register in self.instances:
            if register.read_only:
                continue
            await apb.write(register.offset, register.reset)
        for offset in LOG_STATUS + [0x0008]:
            await apb.write(offset, 0xFFFFFFFF)
        await self.no_errors_logged()
        await self.finish()


def parse_header(path):
    """The object-like #defines of the register header as integers."""
    values = {}
    pattern_value = re.compile(r"#define\s+(MHN_\w+)\s+(.+?)\s*(?:/\*.*)?$")
    for line in path.read_text().splitlines():
        match = pattern_value.match(line.strip())
        if not match or "(" in match.group(1):
            continue
        text = match.group(2)
        if re.match(r"^\w+\(", text):
            continue
        number = re.sub(r"(0x[0-9A-Fa-f]+|\d+)[uU]", r"\1", text)
        if not re.fullmatch(r"[\s()0-9xA-Fa-f<|]+", number):
            continue
        values[match.group(1)] = eval(number, {"__builtins__": {}})
    return values


def header_problems(header, registers):
    """Differences between the header and the typed-in map, as text."""
    problems = []
    used = set()
    masks = {}
    for register in registers:
        prefix = f"MHN_{register.name}"
        if register.count > 1:
            for suffix, want in (("BASE", register.offset), ("STRIDE", register.stride), ("COUNT", register.count)):
                name = f"{prefix}_{suffix}"
                used.add(name)
                if header.get(name) != want:
                    problems.append(f"{name} is {header.get(name)}, the map gives {want:#x}")
        else:
            used.add(prefix)
            if header.get(prefix) != register.offset:
                problems.append(f"{prefix} is {header.get(prefix)}, the map gives {register.offset:#06x}")
        for fld in register.fields:
            if register.layout == "IRQ":
                name = f"MHN_IRQ_{fld.name}"
                used.add(name)
                if header.get(name) != fld.mask:
                    problems.append(f"{name} is {header.get(name)}, the map gives bit {fld.low}")
                masks[(register.name, fld.name)] = header.get(name, 0)
                continue
            candidates = [f"{prefix}_{fld.name}"]
            if register.layout:
                candidates.append(f"MHN_{register.layout}_{fld.name}")
                candidates.append(f"MHN_{register.layout}")
            found = next((c for c in candidates if f"{c}_MASK" in header), None)
            if found is None:
                if fld.mask != 0xFFFFFFFF:
                    problems.append(f"no mask for {register.name}.{fld.name} (tried {', '.join(candidates)})")
                masks[(register.name, fld.name)] = fld.mask
                continue
            used.update({f"{found}_MASK", f"{found}_SHIFT"})
            masks[(register.name, fld.name)] = header[f"{found}_MASK"]
            if header[f"{found}_MASK"] != fld.mask:
                problems.append(f"{found}_MASK is {header[f'{found}_MASK']:#x} for {register.name}.{fld.name}, "
                                f"the map gives {fld.mask:#x}")
            if f"{found}_SHIFT" in header and header[f"{found}_SHIFT"] != fld.low:
                problems.append(f"{found}_SHIFT is {header[f'{found}_SHIFT']} for {register.name}.{fld.name}, "
                                f"the map gives {fld.low}")
    return problems, used, masks


@pyuvm.test()
class RegisterHeader(RegisterTest):
    """sw/include/mhn_regs.h against the register map of the interface, and
    the slice's behaviour at the header's offsets: every offset reads without
    PSLVERR, and every RW field mask of the header is exactly writable."""

    async def body(self):
        header = parse_header(HEADER)
        assert header, f"no register defines parsed from {HEADER}"
        problems, used, masks = header_problems(header, self.map)
        offsets = {name: value for name, value in header.items()
                   if not re.search(r"_(SHIFT|MASK|STRIDE|COUNT)$", name) and name.startswith("MHN_")
                   and not name.startswith("MHN_IRQ_") or name in ("MHN_IRQ_STATUS", "MHN_IRQ_ENABLE")}
        known = {f"MHN_{r.name}" for r in self.map} | {f"MHN_{r.name}_BASE" for r in self.map}
        for name in sorted(set(offsets) - known - used):
            if name in ("MHN_REQUESTER_IO", "MHN_REGS_H", "MHN_PART_NUMBER"):
                continue
            problems.append(f"{name} = {offsets[name]:#x} is in the header but not in the register map")
        for name in sorted(n for n in header if re.search(r"_(SHIFT|MASK)$", n) and n not in used):
            problems.append(f"{name} names no field of the register map")
        assert header.get("MHN_IRQ_ALL") == sum(1 << bit for bit in IRQ_BITS.values()), "MHN_IRQ_ALL"
        assert header.get("MHN_REQUESTER_IO") == 16, "MHN_REQUESTER_IO"
        assert header.get("MHN_PART_NUMBER") == PART_NUMBER, "MHN_PART_NUMBER"
        assert not problems, "; ".join(problems)

        apb = self.env.apb
        for register in instances(self.map):
            await apb.read(register.offset)
        for register in self.map:
            if not register.mask("RW"):
                continue
            writable = 0
            for fld in register.fields:
                if fld.access == "RW":
                    writable |= masks[(register.name, fld.name)]
            offset = header.get(f"MHN_{register.name}", header.get(f"MHN_{register.name}_BASE"))
            await apb.write(offset, 0xFFFFFFFF)
            got = await apb.read(offset)
            assert got & writable == writable, f"{register.name}: header fields {writable:#x}, read back {got:#x}"
            assert got & ~register.mask() == 0, f"{register.name}: bits outside the map's fields read {got:#x}"
            await apb.write(offset, register.reset)
        await self.no_errors_logged()
        await self.finish()


# build sizes of the interface document, typed in by build name
SPECIFIED_SIZES = {
    "default": {"sets": 4096, "trackers": 128, "reserved": 2, "data_lines": 64, "records": 4096},
    "small": {"sets": 256, "trackers": 32, "reserved": 1, "data_lines": 64, "records": 4096},
}


@pyuvm.test()
class Identification(RegisterTest):
    """ID, BUILD and BUFFERS read the part number, version and sizes of the
    build under test, and SLICE_ID in STATUS and BUILD follows the strap
    driven through each reset, for all four values."""

    async def check_slice(self, strap):
        apb = self.env.apb
        assert int(self.env.dut.strap_slice_id.value) == strap, "strap not driven"
        status = await apb.read(regs.STATUS) & regs.STATUS_SLICE_ID
        build = regs.build_fields(await apb.read(regs.BUILD))["slice_id"]
        assert (status, build) == (strap, strap), \
            f"strap {strap}: STATUS.SLICE_ID {status}, BUILD.SLICE_ID {build}"

    async def body(self):
        apb = self.env.apb
        sizes = SPECIFIED_SIZES[build_name()]
        identity = regs.id_fields(await apb.read(regs.ID))
        assert identity == {"minor": VERSION[1], "major": VERSION[0], "part_number": PART_NUMBER}, \
            f"ID fields {identity}"

        build = regs.build_fields(await apb.read(regs.BUILD))
        shared = sizes["trackers"] - 17 * sizes["reserved"]
        expected = {"trackers": sizes["trackers"], "set_bits": sizes["sets"].bit_length() - 1,
                    "reserved": sizes["reserved"], "slice_id": SLICE_ID, "trace_state": 1, "trace_hash": 1,
                    "shared": shared}
        assert build == expected, f"BUILD fields {build}, specified {expected}"
        buffers = regs.buffers_fields(await apb.read(regs.BUFFERS))
        expected = {"data_line_bits": sizes["data_lines"].bit_length() - 1,
                    "trace_record_bits": sizes["records"].bit_length() - 1}
        assert buffers == expected, f"BUFFERS fields {buffers}, specified {expected}"

        await self.check_slice(SLICE_ID)
        for strap in (0, 1, 3, SLICE_ID):
            reset = self.env.clock_reset.reset_soon(8)
            await ClockCycles(self.env.dut.clk, 2)
            self.env.dut.strap_slice_id.value = strap
            await reset
            await self.env.wait_init()
            await self.check_slice(strap)
        await self.no_errors_logged()
        await self.finish()


@pyuvm.test()
class ConfigUnderTraffic(BenchTest):
    """Classes, weights, caps, way masks and the allowance are rewritten every
    120 cycles under random traffic from every cluster and the I/O port, with
    the requesters spread over partitions 0 to 3 before the traffic starts.
    The reference model applies each write in
    the cycle it takes effect and checks every admission and allocation after
    it. Partition moves are tested in ConfigPartitionMove."""

    def configure(self):
        return busy_config(stall=0.1)

    async def body(self):
        bench = self.bench
        env = self.env
        rng = random.Random(self.seed())
        bench.io_enabled = True
        set_bits = env.build_config.sf_sets.bit_length() - 1
        lines = [(tag << set_bits) | set_index for tag in range(1, 7) for set_index in (3, 4, 5)]
        io_lines = self.lines(6, base=0x4C000, stride=2)
        bench.init_lines(lines + io_lines)
        for requester in range(17):
            await bench.write_register(0x0100 + 4 * requester, requester % 4)
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, lines, depth=3, rate=0.5, stop=lambda: not running[0])

        async def io_traffic():
            while running[0]:
                line = rng.choice(io_lines)
                if rng.random() < 0.5:
                    await env.io.write(line << 6, bytes(rng.getrandbits(8) for _ in range(64)), awid=rng.randrange(4))
                else:
                    await env.io.read(line << 6, 64, arid=rng.randrange(4))

        io_task = cocotb.start_soon(io_traffic())
        shared = env.build_config.trackers - 17 * env.build_config.reserved_per_requester
        writes = [
            lambda: (lambda r: (0x0100 + 4 * r, r % 4 | rng.randrange(4) << 4))(rng.randrange(17)),
            lambda: (0x0180, sum(rng.randint(1, 15) << (4 * k) for k in range(4))),
            lambda: (0x0184, rng.choice([0, 2048, 4096, 8192, 30000])),
            lambda: (0x0200 + 4 * rng.randrange(4), rng.choice([0x0001, 0x00F0, 0x0F0F, 0xFFFF, 0x8000])),
            lambda: (0x0220 + 4 * rng.randrange(4), rng.choice([0, 1, 4, shared])),
        ]
        for step in range(15):
            await ClockCycles(env.dut.clk, 120)
            offset, value = writes[step % len(writes)]()
            self.logger.info("cycle %d: register %#06x <- %#x", env.clock_reset.cycle, offset, value)
            await bench.write_register(offset, value)
        running[0] = False
        await io_task
        await bench.quiesce()
        for partition in range(8):
            await bench.write_register(0x0220 + 4 * partition, shared)
        await self.finish()


@pyuvm.test()
class ConfigPartitionMove(BenchTest):
    """A cluster that holds shared trackers is moved to another partition,
    and a cap is lowered below what a partition holds. Each tracker goes back
    to the pool it was taken from, and the cap acts only on later admissions."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(300, 300), write_latency=(20, 20)))

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(24, base=0x4D000, stride=3)
        bench.init_lines(lines)
        first = [bench.start(3, Op("load", line)) for line in lines[:10]]
        await ClockCycles(env.dut.clk, 60)
        await bench.write_register(0x0100 + 4 * 3, 4)
        first += [bench.start(3, Op("load", line)) for line in lines[20:24]]
        for done in first:
            await done.wait()
        await bench.quiesce()

        first = [bench.start(5, Op("load", line)) for line in lines[10:20]]
        await ClockCycles(env.dut.clk, 60)
        await bench.write_register(0x0220, 1)
        second = [bench.start(6, Op("load", line)) for line in lines[:4]]
        for done in first + second:
            await done.wait()
        await bench.quiesce()
        shared = env.build_config.trackers - 17 * env.build_config.reserved_per_requester
        await bench.write_register(0x0220, shared)
        await bench.write_register(0x0100 + 4 * 3, 0)
        await self.finish()
