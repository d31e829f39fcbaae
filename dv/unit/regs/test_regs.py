import random
import re
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from mhn_tb.unit import ROOT, hold_reset, pack, run_standalone, unpack

TOPLEVEL = "mhn_regs"
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "mhn_regs.h"

REQUESTERS = 17
PARTITIONS = 8
CLASSES = 4
RAS_SOURCES = 8
TRACE_BLOCK = range(0x1000, 0x2000)
STRAP = 2

# ras_event_t and the kinds of the package
RAS_EVENT = [("valid", 1), ("kind", 3), ("line_addr", 42), ("info", 24)]
RAS_EVENT_W = sum(width for _, width in RAS_EVENT)
RAS_SF_CORRECTED, RAS_SF_UNCORRECTED, RAS_MEM_READ, RAS_MEM_WRITE, RAS_POISON_FULL, RAS_PROTOCOL, RAS_CONFIG = \
    range(7)
RAS_SRC_INGRESS, RAS_SRC_FILTER, RAS_SRC_SNOOP, RAS_SRC_DATA, RAS_SRC_MEMORY, RAS_SRC_TRACKER, \
    RAS_SRC_SNOOP_LANE1, RAS_SRC_TRACKER_LANE1 = range(8)
TRACE_REQ = [("valid", 1), ("write", 1), ("addr", 12), ("wdata", 32), ("strobe", 4)]
TRACE_RSP = [("ack", 1), ("rdata", 32), ("error", 1)]
INPUTS = ["apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
          "sf_init_done", "ras_events", "trc_reg_rsp", "trc_reg_irq"]

IRQ_SF_CORRECTED, IRQ_SF_UNCORRECTED, IRQ_MEM_READ, IRQ_MEM_WRITE, IRQ_POISON_FULL, IRQ_PROTOCOL, IRQ_CONFIG = \
    range(7)
IRQ_TRACE_TRIGGERED, IRQ_TRACE_FROZEN, IRQ_TRACE_OVERFLOW = 8, 9, 10


@dataclass
class Field:
    name: str
    low: int
    width: int
    access: str
    reset: object

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


@dataclass
class Register:
    name: str
    offset: int
    fields: list = field(default_factory=list)

    def reset_value(self, strap):
        value = 0
        for f in self.fields:
            reset = strap if f.reset == "strap" else f.reset
            value |= (reset << f.low) & f.mask
        return value

    def mask(self, access):
        return sum(f.mask for f in self.fields if f.access == access)


def list_tables(text):
    """Rows of every list-table, each row a list of cell texts."""
    tables = []
    rows = None
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line and not line.startswith(" "):
            rows = None
            continue
        match = re.match(r"^   \* -\s?(.*)$", line)
        if match:
            rows.append([match.group(1).strip()])
            continue
        match = re.match(r"^     -\s?(.*)$", line)
        if match and rows:
            rows[-1].append(match.group(1).strip())
            continue
        if rows and line.startswith("       ") and line.strip():
            rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
    return tables


def parse_register_map():
    """Registers of the full-size build, from the register tables of the document."""
    text = DOC.read_text()
    start = text.index("\nRegister map\n")
    end = text.index("\nErrors\n", start)
    registers = []
    current = []
    for rows in list_tables(text[start:end]):
        if not rows or rows[0][:7] != ["Offset", "Register", "Bits", "Field", "Access", "Reset", "Description"]:
            continue
        for cells in rows[1:]:
            offset, name, bits, field_name, access, reset = cells[:6]
            if offset:
                current = []
                array = re.match(r"(0x[0-9A-Fa-f]+) \+ (\d+)(\w)", offset)
                if array:
                    base, stride = int(array.group(1), 16), int(array.group(2))
                    count = re.search(r"= 0 to (\d+)", name)
                    base_name = name.split("[")[0]
                    for index in range(int(count.group(1)) + 1):
                        current.append(Register(f"{base_name}[{index}]", base + stride * index))
                else:
                    current.append(Register(name, int(offset, 16)))
                registers += current
            high, _, low = bits.partition(":")
            low = int(low or high)
            reset_text = reset.split()[0] if reset else "0"
            reset_value = "strap" if reset_text == "strap" else int(reset_text, 0)
            for register in current:
                register.fields.append(Field(field_name, low, int(high) - low + 1, access, reset_value))

    # IRQ_STATUS and IRQ_ENABLE hold only the bits of the interrupt table
    irq_bits = []
    for rows in list_tables(text[start:end]):
        if rows and rows[0][:3] == ["Bit", "Name", "Set when"]:
            irq_bits = [int(cells[0]) for cells in rows[1:]]
    assert irq_bits, "interrupt bit table not found"
    for register in registers:
        if register.name in ("IRQ_STATUS", "IRQ_ENABLE"):
            access = register.fields[0].access
            register.fields = [Field(f"BIT{bit}", bit, 1, access, 0) for bit in irq_bits]
    return registers


def parse_header():
    values = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(MHN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


def header_offset(header, register):
    """Offset of a register as software computes it from the header."""
    match = re.match(r"(\w+)\[(\d+)\]", register.name)
    if match:
        name, index = match.groups()
        base = header[f"MHN_{name}_BASE"]
        assert int(index) < header[f"MHN_{name}_COUNT"], register.name
        return base + header[f"MHN_{name}_STRIDE"] * int(index)
    return header[f"MHN_{register.name}"]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.trace_requests = []
        self.trace_values = {}

    async def start(self):
        dut = self.dut
        dut.strap_slice_id.value = STRAP
        await hold_reset(dut, 3, INPUTS, period_ns=10)
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.trace_unit())

    async def trace_unit(self):
        """Answers trace window requests after one to three cycles."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.trc_reg_rsp.value = 0
            await ReadOnly()
            request = unpack(TRACE_REQ, int(dut.reg_trc_req.value))
            if not request["valid"]:
                continue
            self.trace_requests.append(request)
            for _ in range(self.rng.randint(1, 3)):
                await RisingEdge(dut.clk)
            offset = 0x1000 | request["addr"]
            error = int(offset not in self.trace_values)
            rdata = 0 if request["write"] or error else self.trace_values[offset]
            dut.trc_reg_rsp.value = pack(TRACE_RSP, {"ack": 1, "rdata": rdata, "error": error})

    async def access(self, offset, write=False, data=0, strobe=0xF):
        """One APB access, returning read data, PSLVERR and wait states."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = offset
        dut.apb_pwdata.value = data if write else self.rng.randrange(1 << 32)
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = self.rng.randrange(8)
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.apb_pready.value):
                result = (int(dut.apb_prdata.value), int(dut.apb_pslverr.value), waits)
                break
            waits += 1
            assert waits < 8, f"no PREADY for {offset:#06x}"
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return result

    async def read(self, offset, expect_error=False):
        data, error, waits = await self.access(offset)
        assert error == int(expect_error), f"read {offset:#06x}: PSLVERR {error}"
        if offset not in TRACE_BLOCK:
            assert waits == 0, f"read {offset:#06x}: {waits} wait states"
        return data

    async def write(self, offset, data, strobe=0xF, expect_error=False):
        _, error, waits = await self.access(offset, True, data, strobe)
        assert error == int(expect_error), f"write {offset:#06x}: PSLVERR {error}"
        if offset not in TRACE_BLOCK:
            assert waits == 0, f"write {offset:#06x}: {waits} wait states"

    async def ras(self, events):
        """Drives one cycle of RAS events, a list of (source, kind, line_addr, info)."""
        dut = self.dut
        word = 0
        slots = {source: (kind, line, info) for source, kind, line, info in events}
        for source in reversed(range(RAS_SOURCES)):
            value = 0
            if source in slots:
                kind, line, info = slots[source]
                value = pack(RAS_EVENT, {"valid": 1, "kind": kind, "line_addr": line, "info": info})
            word = (word << RAS_EVENT_W) | value
        await RisingEdge(dut.clk)
        dut.ras_events.value = word
        await RisingEdge(dut.clk)
        dut.ras_events.value = 0


def local_registers(registers):
    return [r for r in registers if r.offset not in TRACE_BLOCK]


@cocotb.test()
async def header_matches_document(dut):
    """Every register of the document has its offset and fields in the header."""
    header = parse_header()
    registers = parse_register_map()
    assert len(registers) > 60, "register tables not found in the document"
    for register in registers:
        assert header_offset(header, register) == register.offset, register.name
        name = register.name.split("[")[0]
        for f in register.fields:
            shift = header.get(f"MHN_{name}_{f.name}_SHIFT")
            mask = header.get(f"MHN_{name}_{f.name}_MASK")
            if shift is not None:
                assert shift == f.low, f"{register.name}.{f.name} shift"
            if mask is not None:
                assert mask == f.mask, f"{register.name}.{f.name} mask {mask:#x} against {f.mask:#x}"


def parse_package():
    """Register offsets and interrupt bits as the RTL package names them."""
    text = (ROOT / "rtl" / "regs" / "mhn_regs_pkg.sv").read_text()
    offsets = {name: int(value, 16) for name, value in
               re.findall(r"localparam reg_offset_t REG_(\w+) = 16'h([0-9A-Fa-f]+);", text)}
    bits = {name: int(value) for name, value in
            re.findall(r"localparam int unsigned IRQ_(\w+) = (\d+);", text) if name != "BITS"}
    return offsets, bits


# interrupt bits whose header name is longer than the package's
IRQ_HEADER_NAMES = {"MEM_READ": "MEM_READ_ERROR", "MEM_WRITE": "MEM_WRITE_ERROR"}


@cocotb.test()
async def header_matches_rtl(dut):
    """The header's offsets and interrupt bits are the RTL's, and every offset it names is mapped."""
    header = parse_header()
    header.update({name: 1 << int(bit) for name, bit in
                   re.findall(r"#define\s+(MHN_IRQ_\w+)\s+\(1u << (\d+)\)", HEADER.read_text())})
    offsets, bits = parse_package()
    assert len(offsets) > 20 and len(bits) == 10, "package constants not found"
    for name, offset in offsets.items():
        key = f"MHN_{name}" if f"MHN_{name}" in header else f"MHN_{name}_BASE"
        assert header.get(key) == offset, f"{name}: header {header.get(key)}, RTL {offset:#06x}"
    for name, bit in bits.items():
        key = f"MHN_IRQ_{IRQ_HEADER_NAMES.get(name, name)}"
        assert header.get(key) == 1 << bit, f"IRQ_{name}: header {header.get(key)}, RTL bit {bit}"

    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    # the trace block is answered by the trace unit, which this bench only plays
    for key, value in sorted(header.items()):
        if value in TRACE_BLOCK:
            continue
        if key.endswith("_BASE"):
            name = key[:-len("_BASE")]
            for index in range(header[f"{name}_COUNT"]):
                await bench.read(value + header[f"{name}_STRIDE"] * index)
        elif value in offsets.values() and f"MHN_{key[4:]}" == key and key[4:] in offsets:
            await bench.read(value)


@cocotb.test()
async def reset_values(dut):
    """Every register outside the trace block reads its documented reset value."""
    bench = Bench(dut, 1)
    await bench.start()
    header = parse_header()
    for register in local_registers(parse_register_map()):
        value = await bench.read(header_offset(header, register))
        assert value == register.reset_value(STRAP), \
            f"{register.name}: {value:#010x}, reset {register.reset_value(STRAP):#010x}"
    dut.sf_init_done.value = 1
    status = await bench.read(header["MHN_STATUS"])
    assert status & header["MHN_STATUS_INIT_DONE_MASK"], "INIT_DONE does not follow the init walk"


@cocotb.test()
async def read_write_fields(dut):
    """RW fields keep what is written, byte strobes included, and reach the configuration outputs."""
    bench = Bench(dut, 2)
    await bench.start()
    header = parse_header()
    registers = [r for r in local_registers(parse_register_map()) if r.mask("RW")]
    expected = {}
    for _ in range(3):
        for register in registers:
            offset = header_offset(header, register)
            data = bench.rng.randrange(1 << 32)
            strobe = bench.rng.choice([0xF, 0xF, 0x1, 0x3, 0xC, 0x0])
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            old = expected.get(register.name, register.reset_value(STRAP))
            rw = register.mask("RW")
            expected[register.name] = (old & ~(rw & lanes)) | (data & rw & lanes)
            await bench.write(offset, data, strobe)
            value = await bench.read(offset)
            assert value == expected[register.name], \
                f"{register.name}: wrote {data:#x}/{strobe:#x}, read {value:#x}, expected {expected[register.name]:#x}"

    # configuration outputs, in the field order of admit_cfg_t and way_masks_t
    await RisingEdge(dut.clk)
    await ReadOnly()
    cfg = int(dut.reg_ing_cfg.value)
    caps = [expected[f"SHARED_CAP[{p}]"] & 0xFF for p in range(PARTITIONS)]
    assert cfg & ((1 << 64) - 1) == sum(cap << (8 * p) for p, cap in enumerate(caps)), "caps"
    cfg >>= 64
    assert cfg & 0xFFFF == expected["BURST_ALLOWANCE"] & 0xFFFF, "allowance"
    cfg >>= 16
    assert cfg & 0xFFFF == expected["CLASS_WEIGHT"] & 0xFFFF, "weights"
    cfg >>= 16
    for r in range(REQUESTERS):
        assert cfg >> (2 * r) & 3 == expected[f"REQUESTER_CFG[{r}]"] >> 4 & 3, f"class of {r}"
    cfg >>= 2 * REQUESTERS
    for r in range(REQUESTERS):
        assert cfg >> (3 * r) & 7 == expected[f"REQUESTER_CFG[{r}]"] & 7, f"partition of {r}"
    masks = int(dut.reg_sf_way_masks.value)
    for p in range(PARTITIONS):
        assert masks >> (16 * p) & 0xFFFF == expected[f"WAY_MASK[{p}]"] & 0xFFFF, f"way mask {p}"


@cocotb.test()
async def errors_and_read_only(dut):
    """Unmapped offsets and writes to read-only registers end with PSLVERR and change nothing."""
    bench = Bench(dut, 3)
    await bench.start()
    header = parse_header()
    registers = parse_register_map()
    mapped = {r.offset for r in registers}
    for offset in [0x0010, 0x00FC, 0x0144, 0x0188, 0x0240, 0x0408, 0x041C, 0x0448, 0x0800, 0x0FFC, 0x2000,
                   0xFFFC]:
        assert offset not in mapped
        assert await bench.read(offset, expect_error=True) == 0, f"unmapped read {offset:#x}"
        await bench.write(offset, 0xFFFFFFFF, expect_error=True)
    for register in local_registers(registers):
        if all(f.access == "RO" for f in register.fields):
            offset = header_offset(header, register)
            before = await bench.read(offset)
            await bench.write(offset, ~before & 0xFFFFFFFF, expect_error=True)
            assert await bench.read(offset) == before, f"{register.name} changed by a refused write"
    # bits 1:0 of the address are ignored
    weight = header["MHN_CLASS_WEIGHT"]
    await bench.write(weight + 2, 0x00002345)
    assert await bench.read(weight + 1) == 0x2345


@cocotb.test()
async def write_one_to_clear(dut):
    """Configuration errors set their log and interrupt bits, and W1C clears them."""
    bench = Bench(dut, 4)
    await bench.start()
    header = parse_header()
    status, info = header["MHN_CFG_STATUS"], header["MHN_CFG_INFO"]
    irq_status, irq_enable = header["MHN_IRQ_STATUS"], header["MHN_IRQ_ENABLE"]

    await bench.write(header["MHN_CLASS_WEIGHT"], 0x1051)  # class 2 left at 0
    assert await bench.read(status) == (1 << 16) | 1
    assert await bench.read(info) == 1 | (2 << 4)
    assert await bench.read(irq_status) == 1 << IRQ_CONFIG
    assert int(dut.irq.value) == 0

    await bench.write(header["MHN_WAY_MASK_BASE"] + 4 * 5, 0)  # partition 5 left empty
    assert await bench.read(status) == (2 << 16) | 2 | 1, "second error sets OVERFLOW"
    assert await bench.read(info) == 1 | (2 << 4), "details of the first error are kept"

    await bench.write(irq_enable, 1 << IRQ_CONFIG)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await bench.write(irq_status, 0)
    assert await bench.read(irq_status) == 1 << IRQ_CONFIG, "writing 0 clears nothing"
    await bench.write(irq_status, 1 << IRQ_CONFIG, strobe=0x2)
    assert await bench.read(irq_status) == 1 << IRQ_CONFIG, "a lane without strobe clears nothing"
    await bench.write(irq_status, 0xFFFFFFFF)
    assert await bench.read(irq_status) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0

    await bench.write(status, 1 << 1)
    assert await bench.read(status) == (2 << 16) | 1, "OVERFLOW clears alone"
    await bench.write(status, 1)
    assert await bench.read(status) == 0, "VALID clears with COUNT"
    await bench.write(header["MHN_WAY_MASK_BASE"] + 4 * 3, 0)
    assert await bench.read(info) == 0 | (3 << 4), "a new first error is kept after the clear"


@cocotb.test()
async def ras_log(dut):
    """Errors from the units land in their parts, several per cycle, in the documented order."""
    bench = Bench(dut, 5)
    await bench.start()
    header = parse_header()
    line = 0x2_3456_789A_BC >> 2

    # REQ before RSP in before DAT in, the first keeps the details and all are counted
    await bench.ras([(RAS_SRC_DATA, RAS_PROTOCOL, 0, 1 | (2 << 4) | (7 << 8)),
                     (RAS_SRC_SNOOP, RAS_PROTOCOL, 0, 0 | (1 << 4) | (3 << 8) | (4 << 12)),
                     (RAS_SRC_INGRESS, RAS_PROTOCOL, line, 2 | (5 << 8) | (1 << 12) | (0xA7 << 16))])
    assert await bench.read(header["MHN_PROTO_STATUS"]) == (3 << 16) | 2 | 1
    assert await bench.read(header["MHN_PROTO_INFO"]) == 2 | (5 << 8) | (1 << 12) | (0xA7 << 16)
    assert await bench.read(header["MHN_PROTO_ADDR_LO"]) == (line << 6) & 0xFFFFFFFF
    assert await bench.read(header["MHN_PROTO_ADDR_HI"]) == (line << 6) >> 32
    await bench.write(header["MHN_PROTO_STATUS"], 3)
    await bench.ras([(RAS_SRC_DATA, RAS_PROTOCOL, 0, 1 | (2 << 4) | (7 << 8)),
                     (RAS_SRC_SNOOP, RAS_PROTOCOL, 0, 0 | (1 << 4) | (3 << 8) | (4 << 12))])
    assert await bench.read(header["MHN_PROTO_INFO"]) == 0 | (1 << 4) | (3 << 8) | (4 << 12), "RSP in before DAT in"
    assert await bench.read(header["MHN_PROTO_ADDR_LO"]) == 0

    # both RSP in lanes of one cycle are counted in that cycle, lane 0 first
    await bench.write(header["MHN_PROTO_STATUS"], 3)
    await bench.ras([(RAS_SRC_TRACKER_LANE1, RAS_PROTOCOL, 0, 0 | (1 << 4) | (9 << 8) | (4 << 12)),
                     (RAS_SRC_SNOOP_LANE1, RAS_PROTOCOL, 0, 0 | (1 << 4) | (8 << 8) | (1 << 12)),
                     (RAS_SRC_TRACKER, RAS_PROTOCOL, 0, 0 | (1 << 4) | (6 << 8) | (4 << 12))])
    assert await bench.read(header["MHN_PROTO_STATUS"]) == (3 << 16) | 2 | 1
    assert await bench.read(header["MHN_PROTO_INFO"]) == 0 | (1 << 4) | (6 << 8) | (4 << 12), "lane 0 first"

    # filter errors keep set, way and syndrome
    await bench.ras([(RAS_SRC_FILTER, RAS_SF_CORRECTED, 0xABC, 0x5 | (0x13 << 4))])
    await bench.ras([(RAS_SRC_FILTER, RAS_SF_UNCORRECTED, 0x123, 0xF | (0x7F << 4))])
    assert await bench.read(header["MHN_SF_CE_STATUS"]) == (1 << 16) | 1
    assert await bench.read(header["MHN_SF_CE_LOCATION"]) == 0xABC | (0x5 << 16) | (0x13 << 24)
    assert await bench.read(header["MHN_SF_UE_LOCATION"]) == 0x123 | (0xF << 16) | (0x7F << 24)

    # memory errors, and a write error that finds the poison table full
    await bench.ras([(RAS_SRC_MEMORY, RAS_MEM_READ, line, 2)])
    await bench.ras([(RAS_SRC_MEMORY, RAS_POISON_FULL, line + 1, 3)])
    assert await bench.read(header["MHN_MEM_STATUS"]) == (2 << 16) | 4 | 2 | 1
    assert await bench.read(header["MHN_MEM_INFO"]) == 2
    assert await bench.read(header["MHN_MEM_ADDR_LO"]) == (line << 6) & 0xFFFFFFFF
    await bench.write(header["MHN_MEM_STATUS"], 4)
    assert await bench.read(header["MHN_MEM_STATUS"]) == (2 << 16) | 2 | 1, "POISON_LOST clears alone"

    expected = sum(1 << bit for bit in (IRQ_SF_CORRECTED, IRQ_SF_UNCORRECTED, IRQ_MEM_READ, IRQ_MEM_WRITE,
                                        IRQ_POISON_FULL, IRQ_PROTOCOL))
    assert await bench.read(header["MHN_IRQ_STATUS"]) == expected

    # an error in the cycle of the clearing write stays logged
    dut.ras_events.value = 0
    clear = cocotb.start_soon(bench.write(header["MHN_PROTO_STATUS"], 1))
    for _ in range(2):
        await RisingEdge(dut.clk)
    event = pack(RAS_EVENT, {"valid": 1, "kind": RAS_PROTOCOL, "line_addr": 0, "info": 3})
    dut.ras_events.value = event << (RAS_EVENT_W * RAS_SRC_INGRESS)
    await ReadOnly()
    assert int(dut.apb_penable.value) and int(dut.apb_pready.value) and int(dut.apb_pwrite.value)
    await RisingEdge(dut.clk)
    dut.ras_events.value = 0
    await clear
    assert await bench.read(header["MHN_PROTO_STATUS"]) == (1 << 16) | 2 | 1
    assert await bench.read(header["MHN_PROTO_INFO"]) == 3

    # the count stops at 0xFFFF
    dut.ras_events.value = event
    await ClockCycles(dut.clk, 0x10005)
    dut.ras_events.value = 0
    assert await bench.read(header["MHN_PROTO_STATUS"]) == (0xFFFF << 16) | 2 | 1


@cocotb.test()
async def trace_interrupts(dut):
    """The trigger, freeze and overflow events of the trace set their own IRQ_STATUS bits."""
    bench = Bench(dut, 6)
    await bench.start()
    header = parse_header()
    irq_status = header["MHN_IRQ_STATUS"]
    for event, bit in ((0b001, IRQ_TRACE_TRIGGERED), (0b010, IRQ_TRACE_FROZEN), (0b100, IRQ_TRACE_OVERFLOW)):
        await RisingEdge(dut.clk)
        dut.trc_reg_irq.value = event
        await RisingEdge(dut.clk)
        dut.trc_reg_irq.value = 0
        assert await bench.read(irq_status) == 1 << bit, f"trace event {event:#05b}"
        await bench.write(irq_status, 1 << bit)
        assert await bench.read(irq_status) == 0


@cocotb.test()
async def trace_window(dut):
    """Accesses to the trace block go to the trace unit, and PREADY waits for its answer."""
    bench = Bench(dut, 6)
    await bench.start()
    header = parse_header()
    trace_offsets = sorted({header_offset(header, r) for r in parse_register_map() if r.offset in TRACE_BLOCK})
    assert trace_offsets, "no trace registers in the header"
    for offset in trace_offsets:
        bench.trace_values[offset] = bench.rng.randrange(1 << 32)
    for offset in trace_offsets:
        data = await bench.read(offset)
        assert data == bench.trace_values[offset], f"{offset:#06x}"
        request = bench.trace_requests.pop()
        assert request == {"valid": 1, "write": 0, "addr": offset & 0xFFF, "wdata": request["wdata"],
                           "strobe": request["strobe"]}
        value = bench.rng.randrange(1 << 32)
        strobe = bench.rng.randrange(1, 16)
        await bench.write(offset, value, strobe)
        assert bench.trace_requests.pop() == {"valid": 1, "write": 1, "addr": offset & 0xFFF, "wdata": value,
                                              "strobe": strobe}
    assert await bench.read(0x1FFC, expect_error=True) == 0
    assert not bench.trace_requests[1:], "one request per access"


def test_regs():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/regs/rtl.f", "rtl/regs/checkers.f"])
