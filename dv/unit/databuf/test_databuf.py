import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import byte_merge, hold_reset, pack, unpack

TOPLEVEL = "mhn_data_buffer"

DB_LINES = 64
FILL_RESERVE = 4
LINE_BYTES = 64
FULL_MASK = (1 << LINE_BYTES) - 1
DISCARD = 0xFF

ALLOC = [("valid", 1), ("hid", 8), ("bind_line", 1), ("line", 6)]
RELEASE = [("valid", 1), ("line", 6)]
DAT_OUT_CMD = [("opcode", 2), ("dst", 4), ("txn_id", 8), ("hid", 8), ("source", 2), ("line", 6),
               ("immediate", 64), ("error", 1), ("release_line", 1)]
FILL = [("hid", 8), ("line_valid", 1), ("line", 6), ("data", 512), ("error", 1), ("direct", 1),
        ("direct_cmd", 96)]
FILL_EVENT = [("valid", 1), ("hid", 8), ("line", 6), ("error", 1)]
READ_REQ = [("valid", 1), ("line", 6)]
READ_DATA = [("valid", 1), ("data", 512), ("mask", 64), ("error", 1)]
WRITE = [("valid", 1), ("line", 6), ("data", 512), ("mask", 64), ("error", 1)]
DAT_IN = [("src", 4), ("hid", 8), ("data", 512)]
DAT_OUT = [("opcode", 2), ("dst", 4), ("txn_id", 8), ("hid", 8), ("data", 512), ("error", 1)]
HID_EVENT = [("valid", 1), ("hid", 8)]
RAS = [("valid", 1), ("kind", 3), ("line_addr", 42), ("info", 24)]
DATA_S, DATA_E, ATOMIC_DATA = 0, 1, 2
SOURCE_LINE, SOURCE_IMMEDIATE = 0, 1
RAS_PROTOCOL = 5

INPUTS = ["trk_db_alloc", "bi_db_alloc", "io_db_alloc", "trk_db_release", "bi_db_release", "io_db_release",
          "mem_db_release", "dat_in_valid", "dat_in_msg", "mem_db_fill_valid", "mem_db_fill",
          "trk_db_datout_valid", "trk_db_datout", "dat_out_ready", "mem_db_rd", "alu_db_rd", "io_db_rd",
          "alu_db_wr", "io_db_wr"]


def masked(data, mask):
    return byte_merge(0, data, mask)


class Line:
    def __init__(self):
        self.data = 0
        self.mask = 0
        self.error = False


class Bench:
    """Drives one operation per port and cycle and checks every result against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.free = set(range(DB_LINES))
        self.lines = {}
        self.fills = []
        self.reads = []
        self.settled = False
        self.landed = []
        self.sent = []
        self.ras = []
        self.dat_out = []
        self.direct_hids = set()

    def check(self, condition, message):
        if not condition:
            raise AssertionError(f"cycle {self.cycle}: {message}")

    async def reset(self):
        dut = self.dut
        await hold_reset(dut, 4, INPUTS)
        await RisingEdge(dut.clk)

    async def settle(self):
        if not self.settled:
            await ReadOnly()
            self.settled = True

    async def edge(self):
        """Samples the registered events of the cycle, then moves to the next one."""
        dut = self.dut
        await self.settle()
        event = unpack(FILL_EVENT, int(dut.db_trk_fill.value))
        if event["valid"] and event["hid"] not in self.direct_hids:
            self.fill_landed(event)
        data = unpack(READ_DATA, int(dut.db_io_rd_data.value))
        if data["valid"]:
            self.check(self.reads, "read data with no read outstanding")
            self.read_returned(self.reads.pop(0), data)
        for name, events in (("db_snp_dat_in", self.landed), ("db_trk_sent", self.sent)):
            event = unpack(HID_EVENT, int(getattr(dut, name).value))
            if event["valid"]:
                events.append(event["hid"])
        ras = unpack(RAS, int(dut.db_reg_ras.value))
        if ras["valid"]:
            self.ras.append(ras)
        if int(dut.dat_out_valid.value) and int(dut.dat_out_ready.value):
            self.dat_out.append(unpack(DAT_OUT, int(dut.dat_out_msg.value)))
        await RisingEdge(dut.clk)
        self.settled = False
        self.cycle += 1
        for name in INPUTS:
            getattr(dut, name).value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.edge()

    # reservations and releases
    async def reserve(self, hid):
        dut = self.dut
        dut.trk_db_alloc.value = pack(ALLOC, {"valid": 1, "hid": hid})
        await self.settle()
        if not int(dut.db_trk_alloc_ready.value):
            await self.edge()
            return None
        line = int(dut.db_trk_alloc_line.value)
        self.check(line in self.free, f"line {line} reserved while held")
        self.free.discard(line)
        self.lines[line] = Line()
        await self.edge()
        return line

    async def reserve_every_line(self):
        held = []
        for hid in range(DB_LINES):
            line = await self.reserve(hid)
            if line is not None:
                held.append(line)
        return held

    async def release(self, line):
        self.dut.trk_db_release.value = pack(RELEASE, {"valid": 1, "line": line})
        self.free.add(line)
        self.lines.pop(line, None)
        await self.edge()

    # memory fills
    async def fill(self, hid, data, error=False, line=None, direct_cmd=None):
        dut = self.dut
        request = {"hid": hid, "line_valid": int(line is not None), "line": line or 0, "data": data,
                   "error": int(error)}
        if direct_cmd is not None:
            request["direct"] = 1
            request["direct_cmd"] = pack(DAT_OUT_CMD, direct_cmd)
            self.direct_hids.add(hid)
        dut.mem_db_fill.value = pack(FILL, request)
        dut.mem_db_fill_valid.value = 1
        for _ in range(50):
            await self.settle()
            if int(dut.db_mem_fill_ready.value):
                if direct_cmd is None:
                    self.fills.append(request)
                elif line is not None:
                    state = self.lines[line]
                    state.data = byte_merge(state.data, data, FULL_MASK & ~state.mask)
                    state.mask = FULL_MASK
                await self.edge()
                return
            await self.edge()
            dut.mem_db_fill.value = pack(FILL, request)
            dut.mem_db_fill_valid.value = 1
        raise AssertionError(f"fill for hid {hid} not taken")

    def fill_landed(self, event):
        self.check(self.fills, f"fill event {event} with no fill outstanding")
        request = self.fills.pop(0)
        self.check(event["hid"] == request["hid"], f"fill event for hid {event['hid']}, expected {request['hid']}")
        line = event["line"]
        if request["line_valid"]:
            self.check(line == request["line"], f"fill landed in line {line}, not its own {request['line']}")
        else:
            self.check(line in self.free, f"fill took line {line}, which was held")
            self.free.discard(line)
            self.lines[line] = Line()
        state = self.lines[line]
        state.data = byte_merge(state.data, request["data"], FULL_MASK & ~state.mask)
        state.mask = FULL_MASK
        state.error = state.error or bool(request["error"])
        self.check(event["error"] == int(state.error), f"fill event error {event['error']} on line {line}")

    # client writes and reads on the i/o ports
    def drive_write(self, line, data, mask):
        self.dut.io_db_wr.value = pack(WRITE, {"valid": 1, "line": line, "data": data, "mask": mask})

    def write_taken(self, line, data, mask):
        state = self.lines[line]
        state.data = byte_merge(state.data, data, mask)
        state.mask |= mask

    def drive_read(self, line):
        self.dut.io_db_rd.value = pack(READ_REQ, {"valid": 1, "line": line})

    def read_taken(self, line):
        state = self.lines[line]
        self.reads.append((line, state.data, state.mask, state.error))

    def read_returned(self, expected, data):
        line, value, mask, error = expected
        self.check(data["mask"] == mask, f"line {line} mask {data['mask']:#x}, expected {mask:#x}")
        self.check(data["error"] == int(error), f"line {line} error {data['error']}, expected {int(error)}")
        self.check(masked(data["data"], mask) == masked(value, mask),
                   f"line {line} data {data['data']:#x}, expected {value:#x} under {mask:#x}")

    async def write(self, line, data, mask):
        for _ in range(50):
            self.drive_write(line, data, mask)
            await self.settle()
            if int(self.dut.db_io_wr_ready.value):
                self.write_taken(line, data, mask)
                await self.edge()
                return
            await self.edge()
        raise AssertionError(f"write to line {line} not taken")

    async def read(self, line):
        for _ in range(50):
            self.drive_read(line)
            await self.settle()
            if int(self.dut.db_io_rd_ready.value):
                self.read_taken(line)
                await self.edge()
                await self.idle(2)
                self.check(not self.reads, f"read of line {line} not answered")
                return
            await self.edge()
        raise AssertionError(f"read of line {line} not taken")

    def random_mask(self):
        mask = 0
        while mask in (0, FULL_MASK):
            mask = self.rng.getrandbits(LINE_BYTES) & self.rng.getrandbits(LINE_BYTES)
        return mask


async def start(dut, seed):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def fill_takes_a_free_line(dut):
    """With every line but the fill reserve held, fills take exactly the free lines and leave held data alone."""
    bench = await start(dut, cocotb.RANDOM_SEED)
    rng = bench.rng
    held = await bench.reserve_every_line()
    assert len(held) == DB_LINES - FILL_RESERVE, f"{len(held)} lines reserved"
    for line in held:
        await bench.write(line, rng.getrandbits(512), FULL_MASK)
    for hid in range(FILL_RESERVE):
        await bench.fill(0x70 + hid, rng.getrandbits(512))
    await bench.idle(4)
    assert not bench.fills and not bench.free, "fills did not take the free lines"
    for line in held:
        await bench.read(line)

    # a release makes its line the next fill's
    line = rng.choice(held)
    await bench.release(line)
    await bench.fill(0x7F, rng.getrandbits(512))
    await bench.idle(4)
    assert not bench.free
    await bench.read(line)


@cocotb.test()
async def fill_error_is_kept(dut):
    """A failed fill flags its line in the fill event and on every later read, also after a partial write."""
    bench = await start(dut, cocotb.RANDOM_SEED + 1)
    rng = bench.rng
    own = await bench.reserve(1)
    await bench.fill(1, rng.getrandbits(512), error=True, line=own)
    await bench.fill(2, rng.getrandbits(512), error=True)
    await bench.fill(3, rng.getrandbits(512))
    await bench.idle(4)
    assert not bench.fills
    for line in list(bench.lines):
        await bench.read(line)
        await bench.write(line, rng.getrandbits(512), bench.random_mask())
        await bench.read(line)


@cocotb.test()
async def back_to_back_merges(dut):
    """Partial writes in consecutive cycles, to one line and to different lines, merge over the right word."""
    bench = await start(dut, cocotb.RANDOM_SEED + 2)
    rng = bench.rng
    lines = [await bench.reserve(hid) for hid in range(4)]
    for line in lines:
        await bench.write(line, rng.getrandbits(512), FULL_MASK)
    for round_index in range(200):
        sequence = [rng.choice(lines) for _ in range(rng.randrange(2, 5))]
        if round_index % 3 == 0:
            sequence = [sequence[0]] * len(sequence)
        for line in sequence:
            await bench.write(line, rng.getrandbits(512), bench.random_mask())
        await bench.read(rng.choice(sequence))
    for line in lines:
        await bench.read(line)


@cocotb.test()
async def reads_follow_writes(dut):
    """Random writes and reads on separate ports in the same cycles: each read returns every earlier write."""
    bench = await start(dut, cocotb.RANDOM_SEED + 3)
    rng = bench.rng
    lines = [await bench.reserve(hid) for hid in range(6)]
    for line in lines[:3]:
        await bench.fill(0x40 + line, rng.getrandbits(512), error=rng.random() < 0.3, line=line)
    await bench.idle(4)
    dut = bench.dut
    write = None
    read = None
    for _ in range(3000):
        # each request is held until it is taken
        if write is None and rng.random() < 0.7:
            write = (rng.choice(lines), rng.getrandbits(512), bench.random_mask())
        if read is None and rng.random() < 0.5:
            read = rng.choice(lines)
        if write:
            bench.drive_write(*write)
        if read is not None:
            bench.drive_read(read)
        await bench.settle()
        # the read samples the line before a write taken in the same cycle
        if read is not None and int(dut.db_io_rd_ready.value):
            bench.read_taken(read)
            read = None
        if write and int(dut.db_io_wr_ready.value):
            bench.write_taken(*write)
            write = None
        await bench.edge()
    await bench.idle(4)
    assert not bench.reads


@cocotb.test()
async def dat_in_and_dat_out(dut):
    """DAT in lands under the bytes already written, once per reservation, and other data is logged and dropped.
    DAT out sends lines and immediates in command order and releases the lines it is told to."""
    bench = await start(dut, cocotb.RANDOM_SEED + 4)
    rng = bench.rng
    hids = [0x10, 0x11, 0x12]
    lines = [await bench.reserve(hid) for hid in hids]
    await bench.write(lines[1], rng.getrandbits(512), bench.random_mask())

    # one message per reservation lands, a second one for a landed line is unexpected
    messages = [(3, hids[0], rng.getrandbits(512)), (4, hids[1], rng.getrandbits(512)),
                (5, DISCARD, rng.getrandbits(512)), (6, hids[0], rng.getrandbits(512)),
                (7, 0x55, rng.getrandbits(512))]
    for src, hid, data in messages:
        dut.dat_in_valid.value = 1
        dut.dat_in_msg.value = pack(DAT_IN, {"src": src, "hid": hid, "data": data})
        await bench.settle()
        assert int(dut.dat_in_ready.value), "DAT in not ready"
        await bench.edge()
    for _, hid, data in messages[:2]:
        state = bench.lines[lines[hids.index(hid)]]
        state.data = byte_merge(state.data, data, FULL_MASK & ~state.mask)
        state.mask = FULL_MASK
    await bench.idle(6)
    assert bench.landed == hids[:2], f"landed events {bench.landed}"
    logged = [(ras["info"] >> 8 & 0xF, ras["info"] >> 16 & 0xFF) for ras in bench.ras]
    assert logged == [(6, hids[0]), (7, 0x55)], f"unexpected data logged as {logged}"
    for ras in bench.ras:
        assert ras["kind"] == RAS_PROTOCOL and ras["info"] & 0xFF == 0x21 and ras["line_addr"] == 0, ras
    for line in lines[:2]:
        await bench.read(line)

    # dat out commands, with the port back-pressured
    commands = [
        {"opcode": DATA_S, "dst": 2, "txn_id": 0x21, "hid": hids[0], "source": SOURCE_LINE, "line": lines[0]},
        {"opcode": ATOMIC_DATA, "dst": 3, "txn_id": 0x22, "hid": 0x40, "source": SOURCE_IMMEDIATE,
         "immediate": rng.getrandbits(64)},
        {"opcode": DATA_E, "dst": 4, "txn_id": 0x23, "hid": hids[1], "source": SOURCE_LINE, "line": lines[1],
         "release_line": 1},
    ]
    expected = []
    for command in commands:
        line_source = command["source"] == SOURCE_LINE
        expected.append({"opcode": command["opcode"], "dst": command["dst"], "txn_id": command["txn_id"],
                         "hid": command["hid"] if line_source else DISCARD,
                         "data": bench.lines[command["line"]].data if line_source else command["immediate"],
                         "error": 0})
    pending = list(commands)
    for _ in range(200):
        dut.dat_out_ready.value = int(rng.random() < 0.4)
        if pending:
            dut.trk_db_datout_valid.value = 1
            dut.trk_db_datout.value = pack(DAT_OUT_CMD, pending[0])
        await bench.settle()
        if pending and int(dut.db_trk_datout_ready.value):
            pending.pop(0)
        await bench.edge()
        if not pending and len(bench.dat_out) == len(commands):
            break
    await bench.idle(3)
    assert bench.dat_out == expected, f"DAT out {bench.dat_out}"
    assert bench.sent == [hids[0], 0x40, hids[1]], f"sent events {bench.sent}"
    free = int(dut.u_lines.free_q.value)
    assert free >> lines[1] & 1, "the DataE line was not released"
    assert not free >> lines[0] & 1, "the DataS line was released without its flag"


@cocotb.test()
async def direct_fills(dut):
    """A direct fill sends its filled line on DAT out, also when it goes through the write stages.

    The fill into a reserved line never takes the bypass, and the fill without a line finds DAT out busy."""
    bench = await start(dut, cocotb.RANDOM_SEED + 5)
    rng = bench.rng
    own = await bench.reserve(0x24)
    await bench.write(own, rng.getrandbits(512), bench.random_mask())

    # a command held on the port keeps the second fill off the bypass
    held = {"opcode": ATOMIC_DATA, "dst": 1, "txn_id": 0x30, "hid": 0x41, "source": SOURCE_IMMEDIATE,
            "immediate": rng.getrandbits(64)}
    dut.trk_db_datout_valid.value = 1
    dut.trk_db_datout.value = pack(DAT_OUT_CMD, held)
    await bench.settle()
    assert int(dut.db_trk_datout_ready.value), "DAT out command not taken"
    await bench.edge()

    free_before = bin(int(dut.u_lines.free_q.value)).count("1")
    own_cmd = {"opcode": DATA_E, "dst": 5, "txn_id": 0x31, "hid": 0x24, "source": SOURCE_LINE, "line": 0}
    free_cmd = {"opcode": DATA_S, "dst": 6, "txn_id": 0x32, "hid": 0x25, "source": SOURCE_LINE, "line": 0}
    free_data = rng.getrandbits(512)
    await bench.fill(0x24, rng.getrandbits(512), line=own, direct_cmd=own_cmd)
    await bench.fill(0x25, free_data, direct_cmd=free_cmd)
    await bench.idle(3)
    taken = free_before - bin(int(dut.u_lines.free_q.value)).count("1")
    assert taken == 1, f"the direct fill without a line took {taken} lines"
    expected = [{"opcode": ATOMIC_DATA, "dst": 1, "txn_id": 0x30, "hid": DISCARD, "data": held["immediate"],
                 "error": 0}]
    for command, data in ((own_cmd, bench.lines[own].data), (free_cmd, free_data)):
        expected.append({"opcode": command["opcode"], "dst": command["dst"], "txn_id": command["txn_id"],
                         "hid": command["hid"], "data": data, "error": 0})
    for _ in range(40):
        dut.dat_out_ready.value = int(rng.random() < 0.5)
        await bench.edge()
        if len(bench.dat_out) == len(expected):
            break
    await bench.idle(3)
    assert bench.dat_out == expected, f"DAT out {bench.dat_out}, expected {expected}"
    free = int(dut.u_lines.free_q.value)
    assert bin(free).count("1") == free_before, "the line taken by the direct fill was not released"
    assert not free >> own & 1, "the reserved line was released by its direct fill"


@cocotb.test()
async def direct_fills_wait_only_for_a_line(dut):
    """With DAT out held, direct fills are taken while a line is free and are sent from their lines later.

    The first fill takes the bypass, one fills its reserved line, and the rest take every free line, far more than
    the port and its queue hold, so only the last fill waits for a line."""
    bench = await start(dut, cocotb.RANDOM_SEED + 6)
    rng = bench.rng
    own = await bench.reserve(0x10)

    fills = [(0x80, None), (0x10, own)] + [(0x81 + index, None) for index in range(DB_LINES - 1)]
    expected = []
    for hid, line in fills:
        command = {"opcode": rng.choice((DATA_S, DATA_E)), "dst": rng.randrange(16), "txn_id": rng.randrange(256),
                   "hid": hid, "source": SOURCE_LINE, "line": 0}
        data = rng.getrandbits(512)
        await bench.fill(hid, data, line=line, direct_cmd=command)
        expected.append({"opcode": command["opcode"], "dst": command["dst"], "txn_id": command["txn_id"],
                         "hid": hid, "data": data, "error": 0})
    await bench.idle(4)
    assert int(dut.u_lines.free_q.value) == 0, "the direct fills did not take every free line"
    assert not bench.dat_out, "DAT out sent while held"

    # one fill more, which has no line until DAT out moves
    command = {"opcode": DATA_E, "dst": 3, "txn_id": 0x44, "hid": 0xC0, "source": SOURCE_LINE, "line": 0}
    data = rng.getrandbits(512)
    request = {"hid": 0xC0, "data": data, "direct": 1, "direct_cmd": pack(DAT_OUT_CMD, command)}
    bench.direct_hids.add(0xC0)
    expected.append({"opcode": DATA_E, "dst": 3, "txn_id": 0x44, "hid": 0xC0, "data": data, "error": 0})
    taken = False
    for cycle in range(400):
        if not taken:
            dut.mem_db_fill.value = pack(FILL, request)
            dut.mem_db_fill_valid.value = 1
        dut.dat_out_ready.value = int(cycle >= 20)
        await bench.settle()
        if not taken and int(dut.db_mem_fill_ready.value):
            assert cycle >= 20, f"a fill was taken in cycle {cycle} with every line held"
            taken = True
        await bench.edge()
        if taken and len(bench.dat_out) == len(expected):
            break
    await bench.idle(3)
    assert taken, "the last fill was not taken after DAT out moved"
    assert bench.dat_out == expected, f"DAT out {bench.dat_out[:4]}, expected {expected[:4]}"
    free = int(dut.u_lines.free_q.value)
    assert bin(free).count("1") == DB_LINES - 1, "the lines of the direct fills were not released"
    assert not free >> own & 1, "the reserved line was released by its direct fill"


@cocotb.test()
async def reserve_refused_while_full(dut):
    """Once the fills have taken the fill reserve, every line is held and a reservation is refused."""
    bench = await start(dut, cocotb.RANDOM_SEED)
    rng = bench.rng
    held = await bench.reserve_every_line()
    for hid in range(FILL_RESERVE):
        await bench.fill(0x70 + hid, rng.getrandbits(512))
    await bench.idle(4)
    assert not bench.free, "the fills did not take the fill reserve"
    assert await bench.reserve(0x60) is None, "a line was reserved from a full buffer"
    assert len(held) == DB_LINES - FILL_RESERVE, f"{len(held)} lines reserved"
