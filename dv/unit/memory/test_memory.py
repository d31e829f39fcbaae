import random

import cocotb
from cocotb.triggers import Lock, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam, AxiResp

from mhn_tb.unit import byte_merge, hold_reset, pack, run_standalone, unpack

TOPLEVEL = "mhn_mem_master"

LINE_BYTES = 64
LINE_BITS = 512
FULL_MASK = (1 << LINE_BYTES) - 1
MEMORY_SIZE = 1 << 20
POISON_ENTRIES = 8
MEM_IDS = 32

RAS_MEM_READ = 2
RAS_MEM_WRITE = 3
RAS_POISON_FULL = 4

DAT_OUT_CMD = [("opcode", 2), ("dst", 4), ("txn_id", 8), ("hid", 8), ("source", 2), ("line", 6),
               ("immediate", 64), ("error", 1), ("release_line", 1)]
READ_REQ = [("hid", 8), ("line_addr", 42), ("line_valid", 1), ("line", 6), ("direct", 1),
            ("direct_cmd", 96)]
WRITE_REQ = [("hid", 8), ("line_addr", 42), ("line", 6), ("partial", 1), ("release_line", 1)]
HID_EVENT = [("valid", 1), ("hid", 8)]
DB_READ_REQ = [("valid", 1), ("line", 6)]
DB_READ_DATA = [("valid", 1), ("data", 512), ("mask", 64), ("error", 1)]
DB_RELEASE = [("valid", 1), ("line", 6)]
FILL = [("hid", 8), ("line_valid", 1), ("line", 6), ("data", 512), ("error", 1), ("direct", 1),
        ("direct_cmd", 96)]
RAS = [("valid", 1), ("kind", 3), ("line_addr", 42), ("info", 24)]
TAP = [("valid", 1), ("line_addr", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5), ("txn_id", 8),
       ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2), ("hash", 32), ("targets", 16),
       ("hid", 8)]
TAP_W = sum(width for _, width in TAP)
TYPE_MEM_AR = 0x2C


class Expectation:
    """Memory contents and the poison table as the interface defines them, in accept order."""

    def __init__(self):
        self.memory = {}
        self.poison = []
        self.events = []

    def write(self, line, data, mask, fails):
        if fails:
            if line not in self.poison:
                if len(self.poison) < POISON_ENTRIES:
                    self.poison.append(line)
                    self.events.append((RAS_MEM_WRITE, line))
                else:
                    self.events.append((RAS_POISON_FULL, line))
            else:
                self.events.append((RAS_MEM_WRITE, line))
            return
        self.memory[line] = byte_merge(self.memory.get(line, 0), data, mask)
        if mask == FULL_MASK and line in self.poison:
            self.poison.remove(line)

    def read(self, line, fails):
        if fails:
            self.events.append((RAS_MEM_READ, line))
        return self.memory.get(line, 0), fails or line in self.poison


class Bench:
    def __init__(self, dut, seed, ready_chance=0.8, b_pause=0.0, read_latency=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_chance = ready_chance
        self.model = Expectation()
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=MEMORY_SIZE)
        self.read_latency = read_latency
        if read_latency:
            # the read process started with the RAM, and rst_n may have no
            # edge to restart it, so it is restarted here to take the delay
            self.ram.read_if._process_read = self.delayed_reads
            self.ram.read_if.assert_reset()
        if b_pause:
            self.ram.write_if.b_channel.set_pause_generator(self.pauses(b_pause))
        self.fail_write = {}
        self.fail_read = {}
        self.ram.write_if._write = self.faulty_write
        self.ram.read_if._read = self.faulty_read
        self.buffer_lines = {}
        self.read_lines = {}
        self.free_db_lines = list(range(64))
        self.free_hids = list(range(128))
        self.handed = {}
        self.releases = []
        self.fills = {}
        self.ras = []
        self.cycle = 0
        self.port_locks = {}
        self.write_open = {}
        self.ar_lines = []
        self.b_lines = []
        self.aw_lines = []
        self.ar_reads = []
        self.r_beats = []
        self.fill_order = []
        self.reads_out = 0
        self.reads_peak = 0

    def pauses(self, chance):
        while True:
            yield self.rng.random() < chance

    async def faulty_write(self, address, data):
        queue = self.fail_write.get(address // LINE_BYTES, [])
        if queue and queue.pop(0):
            raise IOError("injected write error")
        self.ram.write(address % MEMORY_SIZE, data)

    async def delayed_reads(self):
        """AxiRam's read side with a fixed AR to R latency and many reads in flight.

        The stock read process holds AR until the R of the previous burst has
        been sent, so it keeps one read in flight. Here every AR is taken at
        once, the line is read from the RAM, and R leaves no earlier than
        read_latency cycles later, in order per ID, with a random pick among
        the IDs whose head is due.
        """
        read_if = self.ram.read_if
        queues = {}
        cycle = 0
        while True:
            while not read_if.ar_channel.empty():
                request = read_if.ar_channel.recv_nowait()
                axi_id = int(request.arid)
                address = int(request.araddr)
                try:
                    data, resp = await read_if._read(address, LINE_BYTES), AxiResp.OKAY
                except IOError:
                    data, resp = bytes(LINE_BYTES), AxiResp.SLVERR
                queues.setdefault(axi_id, []).append((cycle + self.read_latency, address, data, resp))
            due = [axi_id for axi_id, queue in queues.items() if queue and queue[0][0] <= cycle]
            if due and read_if.r_channel.count() < 2:
                axi_id = self.rng.choice(due)
                _, address, data, resp = queues[axi_id].pop(0)
                beat = read_if.r_channel._transaction_obj()
                beat.rid, beat.rdata, beat.rresp, beat.rlast = axi_id, int.from_bytes(data, "little"), resp, 1
                read_if.r_channel.send_nowait(beat)
            await RisingEdge(self.dut.clk)
            cycle += 1

    async def faulty_read(self, address, length):
        queue = self.fail_read.get(address // LINE_BYTES, [])
        if queue and queue.pop(0):
            raise IOError("injected read error")
        return self.ram.read(address % MEMORY_SIZE, length)

    async def reset(self):
        dut = self.dut
        await hold_reset(dut, 4, ["trk_mem_rd_valid", "trk_mem_wr_valid", "bi_mem_wr_valid", "trk_mem_rd", "trk_mem_wr",
                                  "bi_mem_wr", "db_mem_rd_ready", "db_mem_rd_data", "db_mem_fill_ready"])
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.buffer())
        cocotb.start_soon(self.monitor())

    async def buffer(self):
        """Data buffer: reads answered one or two cycles later in order, fills taken with random ready."""
        dut = self.dut
        pending = []
        last_return = -1
        cycle = 0
        while True:
            read_ready = int(self.rng.random() < self.ready_chance)
            fill_ready = int(self.rng.random() < self.ready_chance)
            dut.db_mem_rd_ready.value = read_ready
            dut.db_mem_fill_ready.value = fill_ready
            if pending and pending[0][0] == cycle:
                _, line = pending.pop(0)
                data, mask = self.buffer_lines[line]
                dut.db_mem_rd_data.value = pack(DB_READ_DATA, {"valid": 1, "data": data, "mask": mask})
            else:
                dut.db_mem_rd_data.value = 0
            await ReadOnly()
            request = unpack(DB_READ_REQ, int(dut.mem_db_rd.value))
            if request["valid"] and read_ready:
                assert request["line"] in self.buffer_lines, "read of a line that holds no write"
                due = max(cycle + self.rng.choice([1, 2]), last_return + 1)
                last_return = due
                pending.append((due, request["line"]))
            if int(dut.mem_db_fill_valid.value) and fill_ready:
                fill = unpack(FILL, int(dut.mem_db_fill.value))
                assert fill["hid"] not in self.fills, "second fill for one read"
                self.fills[fill["hid"]] = fill
                self.fill_order.append((fill, self.read_lines[fill["hid"]]))
            await RisingEdge(dut.clk)
            cycle += 1

    async def monitor(self):
        """Port order checks and the unit's pulses, sampled every cycle."""
        dut = self.dut
        tap_ar_line = None
        while True:
            await ReadOnly()
            # the AR record follows its handshake by one cycle
            if tap_ar_line is not None:
                tap = unpack(TAP, int(dut.mem_trc_tap.value) & ((1 << TAP_W) - 1))
                assert tap["valid"] and tap["line_addr"] == tap_ar_line, f"no AR record of line {tap_ar_line:#x}"
                assert (tap["msg_type"], tap["point"], tap["src"], tap["dst"], tap["error"]) == \
                    (TYPE_MEM_AR, 3, 17, 18, 0), f"AR record of line {tap_ar_line:#x}: {tap}"
            tap_ar_line = None
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                line = self.write_open.pop(int(dut.m_axi_bid.value))
                self.b_lines.append((self.cycle, line))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                line = int(dut.m_axi_araddr.value) // LINE_BYTES
                assert line not in self.write_open.values(), f"read of line {line:#x} with a write in flight"
                self.ar_lines.append((self.cycle, line))
                tap_ar_line = line
                self.ar_reads.append((int(dut.m_axi_arid.value), line))
                self.reads_out += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.r_beats.append((int(dut.m_axi_rid.value), int(dut.m_axi_rdata.value)))
                self.reads_out -= 1
            self.reads_peak = max(self.reads_peak, self.reads_out)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                line = int(dut.m_axi_awaddr.value) // LINE_BYTES
                assert line not in self.write_open.values(), f"second write of line {line:#x} in flight"
                self.write_open[int(dut.m_axi_awid.value)] = line
                self.aw_lines.append((self.cycle, line))
            handed = unpack(HID_EVENT, int(dut.mem_wr_handed.value))
            if handed["valid"]:
                assert handed["hid"] not in self.handed, "write handed twice"
                self.handed[handed["hid"]] = self.cycle
            release = unpack(DB_RELEASE, int(dut.mem_db_release.value))
            if release["valid"]:
                self.releases.append(release["line"])
            ras = unpack(RAS, int(dut.mem_reg_ras.value))
            if ras["valid"]:
                self.ras.append(ras)
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def offer(self, valid, payload, ready, value):
        """Hold valid and the payload until the unit takes them, one sender per port."""
        lock = self.port_locks.setdefault(valid._name, Lock())
        async with lock:
            await self.hold(valid, payload, ready, value)

    async def hold(self, valid, payload, ready, value):
        valid.value = 1
        payload.value = value
        while True:
            await ReadOnly()
            taken = int(ready.value)
            await RisingEdge(self.dut.clk)
            if taken:
                break
        valid.value = 0

    async def write(self, line, data, mask=FULL_MASK, fails=False, release=True, slot=False, partial=None):
        """One write to a memory line, which returns once it has been handed. A partial write takes its strobes
        from the buffer line's mask, which may cover the whole line."""
        db_line = self.free_db_lines.pop(0)
        hid = self.free_hids.pop(0)
        self.buffer_lines[db_line] = (data, mask)
        self.fail_write.setdefault(line, []).append(fails)
        self.model.write(line, data, mask, fails)
        value = pack(WRITE_REQ, {"hid": hid, "line_addr": line, "line": db_line,
                                 "partial": int(mask != FULL_MASK if partial is None else partial),
                                 "release_line": int(release)})
        if slot:
            await self.offer(self.dut.bi_mem_wr_valid, self.dut.bi_mem_wr, self.dut.mem_bi_wr_ready, value)
        else:
            await self.offer(self.dut.trk_mem_wr_valid, self.dut.trk_mem_wr, self.dut.mem_trk_wr_ready, value)
        while hid not in self.handed:
            await RisingEdge(self.dut.clk)
        del self.handed[hid]
        await RisingEdge(self.dut.clk)
        if release:
            assert db_line in self.releases, f"buffer line {db_line} not released"
            self.releases.remove(db_line)
        else:
            assert db_line not in self.releases, f"buffer line {db_line} released by a write that keeps it"
        del self.buffer_lines[db_line]
        self.free_db_lines.append(db_line)
        self.free_hids.append(hid)

    async def read(self, line, fails=False, timeout=2000):
        """One fill of a memory line, checked against the model."""
        hid = self.free_hids.pop(0)
        self.read_lines[hid] = line
        self.fail_read.setdefault(line, []).append(fails)
        data, error = self.model.read(line, fails)
        value = pack(READ_REQ, {"hid": hid, "line_addr": line})
        await self.offer(self.dut.trk_mem_rd_valid, self.dut.trk_mem_rd, self.dut.mem_trk_rd_ready, value)
        for _ in range(timeout):
            if hid in self.fills:
                break
            await RisingEdge(self.dut.clk)
        fill = self.fills.pop(hid)
        assert fill["error"] == int(error), f"line {line:#x}: error {fill['error']}, expected {int(error)}"
        if not error:
            assert fill["data"] == data, f"line {line:#x}: stale data"
        self.free_hids.append(hid)
        return fill

    async def settle(self, cycles=200):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        assert not self.write_open, "writes without a B response"
        assert not self.releases, f"buffer lines {self.releases} released without their write"
        expected = sorted(self.model.events)
        seen = sorted((ras["kind"], ras["line_addr"]) for ras in self.ras)
        assert seen == expected, f"ras events {seen}, expected {expected}"


@cocotb.test()
async def read_after_write_hold(dut):
    """A read of a line waits for the B of the write handed before it."""
    bench = Bench(dut, cocotb.RANDOM_SEED, b_pause=0.9)
    await bench.reset()
    line = 0x123
    data = bench.rng.getrandbits(LINE_BITS)
    await bench.write(line, data)
    await bench.read(line)
    (b_cycle, b_line), = bench.b_lines
    (ar_cycle, ar_line), = bench.ar_lines
    assert b_line == ar_line == line
    assert ar_cycle > b_cycle, "read issued before the write's B"
    await bench.settle()


@cocotb.test()
async def same_line_write_order(dut):
    """A second write to a line waits for the first one's B and lands on top of it."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 1, b_pause=0.8)
    await bench.reset()
    line = 0x40
    first = bench.rng.getrandbits(LINE_BITS)
    second = bench.rng.getrandbits(LINE_BITS)
    partial = 0x00FF_0000_F0F0_000F
    third = bench.rng.getrandbits(LINE_BITS)
    await bench.write(line, first)
    await bench.write(line, second, slot=True)
    await bench.write(line, third, mask=partial)
    await bench.read(line)
    aw_cycles = [cycle for cycle, aw_line in bench.aw_lines if aw_line == line]
    b_cycles = [cycle for cycle, b_line in bench.b_lines if b_line == line]
    assert len(aw_cycles) == 3 and len(b_cycles) == 3
    assert aw_cycles[1] > b_cycles[0] and aw_cycles[2] > b_cycles[1], "writes to one line overlapped"
    await bench.settle()


@cocotb.test()
async def read_error(dut):
    """SLVERR on R marks the fill and is logged as a read error."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 2)
    await bench.reset()
    await bench.write(0x77, bench.rng.getrandbits(LINE_BITS))
    fill = await bench.read(0x77, fails=True)
    assert fill["error"] == 1
    await bench.read(0x77)
    await bench.settle()
    assert bench.ras[0]["info"] == 0x2, "R error info is the response on channel 0"


@cocotb.test()
async def write_error_poison(dut):
    """SLVERR on B poisons the line until a full-line write succeeds."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 3)
    await bench.reset()
    line = 0x200
    await bench.write(line, bench.rng.getrandbits(LINE_BITS))
    await bench.write(line, bench.rng.getrandbits(LINE_BITS), fails=True)
    fill = await bench.read(line)
    assert fill["error"] == 1, "read of a poisoned line not marked"
    await bench.write(line, bench.rng.getrandbits(LINE_BITS), mask=0xFF)
    fill = await bench.read(line)
    assert fill["error"] == 1, "a partial write cleared the poison"
    await bench.write(line, bench.rng.getrandbits(LINE_BITS))
    fill = await bench.read(line)
    assert fill["error"] == 0, "a full-line write left the poison"
    await bench.settle()
    assert bench.ras[0]["info"] == 0x12, "B error info is the response on channel 1"

    # a partial write whose strobes cover the line is a full-line write
    await bench.write(line, bench.rng.getrandbits(LINE_BITS), fails=True)
    fill = await bench.read(line)
    assert fill["error"] == 1, "read of a poisoned line not marked"
    await bench.write(line, bench.rng.getrandbits(LINE_BITS), partial=True)
    fill = await bench.read(line)
    assert fill["error"] == 0, "a partial write with every strobe left the poison"


@cocotb.test()
async def poison_table_full(dut):
    """A failed write that finds the table full is logged and leaves its line unmarked."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 4)
    await bench.reset()
    lines = [0x1000 + 3 * n for n in range(POISON_ENTRIES + 1)]
    for line in lines:
        await bench.write(line, bench.rng.getrandbits(LINE_BITS), fails=True)
    for line in lines:
        await bench.read(line)
    await bench.settle()
    assert bench.ras[-1]["kind"] == RAS_POISON_FULL


@cocotb.test()
async def random_traffic(dut):
    """Concurrent reads and writes over a few lines with errors and back-pressure."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 5, ready_chance=0.6, b_pause=0.5)
    await bench.reset()
    lines = [0x3000 + n for n in range(6)]
    busy = set()

    async def worker(count):
        for _ in range(count):
            line = bench.rng.choice([n for n in lines if n not in busy] or lines)
            while line in busy:
                await RisingEdge(dut.clk)
            busy.add(line)
            if bench.rng.random() < 0.5:
                mask = FULL_MASK if bench.rng.random() < 0.7 else bench.rng.getrandbits(LINE_BYTES)
                await bench.write(line, bench.rng.getrandbits(LINE_BITS), mask=mask,
                                  fails=bench.rng.random() < 0.05, release=bench.rng.random() < 0.8,
                                  slot=bench.rng.random() < 0.3)
            else:
                await bench.read(line, fails=bench.rng.random() < 0.05)
            busy.discard(line)

    workers = [cocotb.start_soon(worker(60)) for _ in range(4)]
    for task in workers:
        await task
    await bench.settle()


@cocotb.test()
async def many_reads_in_flight(dut):
    """With 50-cycle memory, more reads are in flight than there are IDs, and
    each R reaches the fill of its own read in order per ID."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 6, ready_chance=0.9, b_pause=0.3, read_latency=50)
    await bench.reset()
    lines = [0x2000 + 5 * n for n in range(200)]
    for line in lines:
        data = bench.rng.getrandbits(LINE_BITS)
        bench.ram.write(line * LINE_BYTES, data.to_bytes(LINE_BYTES, "little"))
        bench.model.memory[line] = data
    written = [0x2800 + n for n in range(8)]
    start = bench.cycle

    async def reader(share):
        for line in share:
            await bench.read(line, fails=bench.rng.random() < 0.02)

    async def writer(line):
        for _ in range(4):
            await bench.write(line, bench.rng.getrandbits(LINE_BITS), slot=bench.rng.random() < 0.3)
            await bench.read(line)

    shares = [lines[index::100] * 3 for index in range(100)]
    tasks = [cocotb.start_soon(reader(share)) for share in shares]
    tasks += [cocotb.start_soon(writer(line)) for line in written]
    for task in tasks:
        await task
    elapsed = bench.cycle - start
    await bench.settle()

    reads = len(bench.ar_reads)
    dut._log.info("%d reads in %d cycles, at most %d in flight", reads, elapsed, bench.reads_peak)
    assert bench.reads_peak > MEM_IDS, f"at most {bench.reads_peak} reads in flight"
    assert reads / elapsed > 0.7, f"{reads} reads in {elapsed} cycles"

    # each R became the fill of the read that its ID sent first
    assert len(bench.r_beats) == len(bench.fill_order) == reads
    issued = {}
    for axi_id, line in bench.ar_reads:
        issued.setdefault(axi_id, []).append(line)
    returned = {}
    for (axi_id, rdata), (fill, line) in zip(bench.r_beats, bench.fill_order):
        assert fill["data"] == rdata, f"hid {fill['hid']} took the data of another R"
        returned.setdefault(axi_id, []).append(line)
    for axi_id, lines_in_order in issued.items():
        assert returned[axi_id] == lines_in_order, f"ID {axi_id}: fills out of AR order"


@cocotb.test()
async def every_id_full(dut):
    """A read per tracker with slow memory fills every ID to its limit of
    reads at once, and each fill still gets the data of its own line."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 7, ready_chance=1.0, read_latency=400)
    await bench.reset()
    per_id = len(bench.free_hids) // MEM_IDS
    lines = [0x3400 + 5 * n for n in range(len(bench.free_hids))]
    for line in lines:
        data = bench.rng.getrandbits(LINE_BITS)
        bench.ram.write(line * LINE_BYTES, data.to_bytes(LINE_BYTES, "little"))
        bench.model.memory[line] = data

    full_cycles = []

    async def watch():
        open_reads = [0] * MEM_IDS
        while True:
            await ReadOnly()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                open_reads[int(dut.m_axi_arid.value)] += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                open_reads[int(dut.m_axi_rid.value)] -= 1
            if all(count == per_id for count in open_reads):
                full_cycles.append(bench.cycle)
            await RisingEdge(dut.clk)

    watcher = cocotb.start_soon(watch())
    tasks = [cocotb.start_soon(bench.read(line)) for line in lines]
    for task in tasks:
        await task
    watcher.cancel()
    await bench.settle()
    dut._log.info("every ID held %d reads for %d cycles", per_id, len(full_cycles))
    assert full_cycles, f"the {MEM_IDS} IDs never held {per_id} reads each at once"


@cocotb.test()
async def read_with_write_same_cycle(dut):
    """A read offered in the cycle in which a write of its line is taken, from
    a tracker or a back-invalidation slot, waits for that write's B and
    returns the written data."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 8, ready_chance=0.9, b_pause=0.7)
    await bench.reset()
    taken = []

    async def watch():
        while True:
            await ReadOnly()
            write = (int(dut.trk_mem_wr_valid.value) and int(dut.mem_trk_wr_ready.value)) or \
                (int(dut.bi_mem_wr_valid.value) and int(dut.mem_bi_wr_ready.value))
            read = int(dut.trk_mem_rd_valid.value) and int(dut.mem_trk_rd_ready.value)
            if write and read:
                taken.append(bench.cycle)
            await RisingEdge(dut.clk)

    watcher = cocotb.start_soon(watch())
    for index, slot in enumerate((False, True)):
        line = 0x6100 + index
        await bench.write(line, bench.rng.getrandbits(LINE_BITS))
        await bench.settle(20)
        before = len(taken)
        write = cocotb.start_soon(bench.write(line, bench.rng.getrandbits(LINE_BITS), slot=slot))
        read = cocotb.start_soon(bench.read(line))
        await write
        await read
        assert len(taken) == before + 1, f"write and read of line {line:#x} not taken in one cycle"
        b_cycle = [cycle for cycle, b_line in bench.b_lines if b_line == line][-1]
        ar_cycle = [cycle for cycle, ar_line in bench.ar_lines if ar_line == line][-1]
        assert ar_cycle > b_cycle, f"read of line {line:#x} issued before the B of the write taken with it"
    watcher.cancel()
    await bench.settle()


def test_memory():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/memory/rtl.f", "rtl/memory/checkers.f"])
