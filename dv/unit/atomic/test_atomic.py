import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import byte_merge, hold_reset, pack, run_standalone, unpack

TOPLEVEL = "mhn_atomic_alu"

LINES = 64
LINE_BITS = 512
# cycles a request or a free hid may be waited for before the test fails
WATCHDOG_CYCLES = 1000
OPS = ["swap", "add", "and", "or", "xor", "smin", "smax", "umin", "umax", "cas"]

REQ = [("hid", 8), ("line", 6), ("op", 4), ("size", 1), ("offset", 6), ("operand", 128)]
DONE = [("valid", 1), ("hid", 8), ("old_value", 64), ("error", 1)]
READ_REQ = [("valid", 1), ("line", 6)]
READ_DATA = [("valid", 1), ("data", 512), ("mask", 64), ("error", 1)]
WRITE = [("valid", 1), ("line", 6), ("data", 512), ("mask", 64), ("error", 1)]


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def reference(op, bits, old, operand):
    """New word for one operation, per the interface's table of atomics."""
    mask = (1 << bits) - 1
    value = operand & mask
    compare = operand & mask
    swap = (operand >> 64) & mask
    if op == "swap":
        return value
    if op == "add":
        return (old + value) & mask
    if op == "and":
        return old & value
    if op == "or":
        return old | value
    if op == "xor":
        return old ^ value
    if op == "smin":
        return old if signed(old, bits) <= signed(value, bits) else value
    if op == "smax":
        return old if signed(old, bits) >= signed(value, bits) else value
    if op == "umin":
        return min(old, value)
    if op == "umax":
        return max(old, value)
    return swap if old == compare else old


class DataBuffer:
    """Line store with a read port of one or two cycles and a write port, both with random ready."""

    def __init__(self, dut, rng, ready_chance):
        self.dut = dut
        self.rng = rng
        self.ready_chance = ready_chance
        self.lines = [rng.getrandbits(LINE_BITS) for _ in range(LINES)]
        self.errors = [False] * LINES
        self.writes = []
        self.write_masks = [None] * LINES
        self.pending = []
        dut.db_alu_rd_ready.value = 0
        dut.db_alu_wr_ready.value = 0
        dut.db_alu_rd_data.value = 0

    async def run(self):
        dut = self.dut
        cycle = 0
        last_return = -1
        while True:
            read_ready = int(self.rng.random() < self.ready_chance)
            write_ready = int(self.rng.random() < self.ready_chance)
            dut.db_alu_rd_ready.value = read_ready
            dut.db_alu_wr_ready.value = write_ready
            if self.pending and self.pending[0][0] == cycle:
                _, line = self.pending.pop(0)
                dut.db_alu_rd_data.value = pack(READ_DATA, {"valid": 1, "data": self.lines[line],
                                                            "error": int(self.errors[line])})
            else:
                dut.db_alu_rd_data.value = 0
            await ReadOnly()
            read = unpack(READ_REQ, int(dut.alu_db_rd.value))
            write = unpack(WRITE, int(dut.alu_db_wr.value))
            if read["valid"] and read_ready:
                due = max(cycle + self.rng.choice([1, 2]), last_return + 1)
                last_return = due
                self.pending.append((due, read["line"]))
            if write["valid"] and write_ready:
                assert not write["error"]
                self.lines[write["line"]] = byte_merge(self.lines[write["line"]], write["data"], write["mask"])
                self.write_masks[write["line"]] = write["mask"]
                self.writes.append(write["line"])
            await RisingEdge(dut.clk)
            cycle += 1


class Bench:
    def __init__(self, dut, seed, ready_chance=0.8, error_chance=0.1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.buffer = DataBuffer(dut, self.rng, ready_chance)
        self.error_chance = error_chance
        self.expected = {}
        self.busy_lines = set()
        self.done_count = 0
        self.accepted = []

    async def reset(self, start_clock=True):
        dut = self.dut
        if not start_clock:
            await RisingEdge(dut.clk)
        await hold_reset(dut, 8, ["trk_alu_req_valid", "trk_alu_req"], clock=start_clock, check=self.check_quiet)
        await RisingEdge(dut.clk)
        self.tasks = [cocotb.start_soon(self.buffer.run()), cocotb.start_soon(self.watch_done())]

    def check_quiet(self):
        dut = self.dut
        assert not unpack(DONE, int(dut.alu_trk_done.value))["valid"], "done in reset"
        assert not unpack(READ_REQ, int(dut.alu_db_rd.value))["valid"], "line read in reset"
        assert not unpack(WRITE, int(dut.alu_db_wr.value))["valid"], "line write in reset"

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def make_request(self, hid):
        rng = self.rng
        line = rng.choice([n for n in range(LINES) if n not in self.busy_lines])
        size = rng.getrandbits(1)
        width = 8 if size else 4
        offset = rng.randrange(0, 64, width)
        op = rng.randrange(len(OPS))
        operand = rng.getrandbits(128)
        bits = width * 8
        current = self.buffer.lines[line]
        old = (current >> (offset * 8)) & ((1 << bits) - 1)
        # compare-and-swap hits about half the time
        if OPS[op] == "cas" and rng.random() < 0.5:
            operand = (operand & ~((1 << bits) - 1)) | old
        # operands near the sign boundary exercise the signed forms
        if OPS[op] in ("smin", "smax", "umin", "umax") and rng.random() < 0.3:
            operand = (operand & ~((1 << bits) - 1)) | (old ^ (1 << (bits - 1)))
        error = rng.random() < self.error_chance
        self.buffer.errors[line] = error
        new = reference(OPS[op], bits, old, operand)
        field = ((1 << bits) - 1) << (offset * 8)
        new_line = (current & ~field) | (new << (offset * 8))
        self.busy_lines.add(line)
        self.buffer.write_masks[line] = None
        self.expected[hid] = {"line": line, "old": 0 if error else old, "error": error,
                              "mask": None if error else ((1 << width) - 1) << offset,
                              "new_line": current if error else new_line, "op": OPS[op], "bits": bits}
        # address bits below the size are ignored
        offset |= rng.randrange(width) if rng.random() < 0.25 else 0
        return pack(REQ, {"hid": hid, "line": line, "op": op, "size": size,
                          "offset": offset, "operand": operand})

    async def watch_done(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            done = unpack(DONE, int(dut.alu_trk_done.value))
            if not done["valid"]:
                continue
            hid = done["hid"]
            assert hid in self.expected, f"done for hid {hid} with no request"
            expect = self.expected.pop(hid)
            label = f"{expect['op']}{expect['bits']} hid {hid} line {expect['line']}"
            assert done["error"] == int(expect["error"]), f"{label}: error flag"
            assert done["old_value"] == expect["old"], \
                f"{label}: old value {done['old_value']:#x}, expected {expect['old']:#x}"
            assert self.buffer.lines[expect["line"]] == expect["new_line"], f"{label}: line after write"
            # only the bytes of the operand size are written
            mask = self.buffer.write_masks[expect["line"]]
            assert mask == expect["mask"], f"{label}: write mask {mask}, expected {expect['mask']}"
            self.busy_lines.discard(expect["line"])
            self.done_count += 1

    async def offer(self, request):
        """Holds one request until it moves and returns the cycles it waited."""
        dut = self.dut
        dut.trk_alu_req.value = request
        dut.trk_alu_req_valid.value = 1
        waited = 0
        while True:
            await ReadOnly()
            ready = int(dut.alu_trk_req_ready.value)
            await RisingEdge(dut.clk)
            if ready:
                dut.trk_alu_req_valid.value = 0
                return waited
            waited += 1
            assert waited < WATCHDOG_CYCLES, f"request not taken in {WATCHDOG_CYCLES} cycles"

    async def send(self, count, gap_chance):
        dut = self.dut
        for _ in range(count):
            idle = 0
            while True:
                free_hids = [h for h in range(128) if h not in self.expected]
                if free_hids and len(self.busy_lines) < LINES - 1 and self.rng.random() >= gap_chance:
                    break
                dut.trk_alu_req_valid.value = 0
                await RisingEdge(dut.clk)
                idle += 1
                assert idle < WATCHDOG_CYCLES, f"no free hid or line for {WATCHDOG_CYCLES} cycles"
            await self.offer(self.make_request(self.rng.choice(free_hids)))

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.expected:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.expected)} operations never completed")


@cocotb.test()
async def random_operations(dut):
    """Every op and size with random operands, offsets, errors and back-pressure."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.reset()
    await bench.send(3000, gap_chance=0.3)
    await bench.drain()
    assert bench.done_count == 3000


@cocotb.test()
async def back_to_back(dut):
    """One request per cycle with the data buffer always ready."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED + 1, ready_chance=1.0, error_chance=0.05)
    await bench.reset()
    await RisingEdge(dut.clk)
    count = 400
    stalls = 0
    for _ in range(count):
        free_hids = [h for h in range(128) if h not in bench.expected]
        assert free_hids and len(bench.busy_lines) < LINES - 1, "ran out of lines, the ALU is not keeping up"
        stalls += await bench.offer(bench.make_request(free_hids[0]))
    await bench.drain()
    assert bench.done_count == count
    assert stalls <= count // 50, f"{stalls} stall cycles over {count} back-to-back requests"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with operations in flight drops them, and the first request after it completes."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED + 2)
    await bench.reset()
    await bench.send(40, gap_chance=0.0)
    assert bench.expected, "every operation finished before the reset"
    bench.stop()
    after = Bench(dut, seed=cocotb.RANDOM_SEED + 3)
    await after.reset(start_clock=False)
    await after.send(200, gap_chance=0.2)
    await after.drain()
    assert after.done_count == 200


def test_atomic():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/atomic/rtl.f", "rtl/atomic/checkers.f"])
