import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType, AxiResp

from mhn_tb.benchtest import BenchTest
from mhn_tb.cluster import E, I, M, S, Op
from mhn_tb.env import TbConfig
from mhn_tb.memory import MemoryConfig, merge_bytes
from mhn_tb.messages import ReqOp, SnpOp
from mhn_tb.pacing import Pacing
from mhn_tb.refmodel import Kind
from mhn_tb.refmodel.directory import DirState
from mhn_tb.refmodel.transaction import FWD_CLEAN, FWD_DIRTY, FWD_MISS, STAND_IN

SEEDS = [7141, 7142]

LINE_BYTES = 64
BUS_BYTES = 16
FULL_STROBE = (1 << LINE_BYTES) - 1
OKAY, SLVERR = 0, 2
OPERATIONS = 10
CAS = 9


def beat_addresses(addr, beats, size, burst):
    """Start address of each beat of an AXI4 burst."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    container = beats * step
    base = addr & ~(container - 1)
    result = []
    for index in range(beats):
        if index == 0 or burst == AxiBurstType.FIXED:
            result.append(addr)
        elif burst == AxiBurstType.WRAP:
            result.append(base + (aligned - base + index * step) % container)
        else:
            result.append(aligned + index * step)
    return result


def beat_bytes(addr, size):
    """Byte addresses that one beat transfers."""
    step = 1 << size
    return list(range(addr, (addr & ~(step - 1)) + step))


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def alu(op, width, old, operand):
    """New value of an Atomic's word, from the operation table of the interface."""
    mask = (1 << width) - 1
    value = operand & mask
    if op == CAS:
        return operand >> 64 & mask if old == value else old
    results = [value, (old + value) & mask, old & value, old | value, old ^ value,
               min(old, value, key=lambda v: to_signed(v, width)), max(old, value, key=lambda v: to_signed(v, width)),
               min(old, value), max(old, value)]
    return results[op]


def word(line_value, offset, width):
    return line_value >> (8 * offset) & ((1 << width) - 1)


def put_word(line_value, offset, width, value):
    mask = ((1 << width) - 1) << (8 * offset)
    return line_value & ~mask | value << (8 * offset)


class IoAtomicProbe(BenchTest):
    """I/O port and Atomic probes. Every port handshake is logged, and every
    R and B response must be OKAY or SLVERR."""

    def prepare(self):
        self.bench.io_enabled = True
        self.bench.check_every_cycle()
        self.rng = random.Random(self.seed())
        self.log_ports = collections.defaultdict(list)
        self.response_errors = []
        self.aw_waiting = collections.deque()
        self.w_waiting = collections.deque()
        self.b_lines = collections.defaultdict(collections.deque)
        self.bench.message_hooks.append(self.observe)

    def observe(self, cycle, pending):
        ports = self.log_ports
        for msg, _ in pending.get("snp", ()):
            ports["snp"].append((cycle, msg))
        for msg in pending.get("req", ()):
            ports["req"].append((cycle, msg))
        for beat in pending.get("m_ar", ()):
            ports["m_ar"].append((cycle, beat["addr"] >> 6))
        for beat in pending.get("m_aw", ()):
            self.aw_waiting.append((cycle, beat["addr"] >> 6))
            self.b_lines[beat["id"]].append(beat["addr"] >> 6)
        for beat in pending.get("m_b", ()):
            ports["m_b"].append((cycle, self.b_lines[beat["id"]].popleft(), beat["resp"]))
        for beat in pending.get("m_w", ()):
            self.w_waiting.append(beat["strb"])
        while self.aw_waiting and self.w_waiting:
            aw_cycle, line = self.aw_waiting.popleft()
            ports["m_write"].append((max(aw_cycle, cycle), line, self.w_waiting.popleft()))
        for name in ("s_ar", "s_aw"):
            for beat in pending.get(name, ()):
                ports[name].append((cycle, dict(beat)))
        for name in ("s_r", "s_b"):
            for beat in pending.get(name, ()):
                ports[name].append((cycle, dict(beat)))
                if beat["resp"] not in (OKAY, SLVERR):
                    self.response_errors.append(f"{name} id {beat['id']} resp {beat['resp']} in cycle {cycle}")

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    def memory_writes(self, line, since=0):
        return [strobe for cycle, written, strobe in self.log_ports["m_write"] if written == line and cycle >= since]

    def snoops_of(self, line, since=0):
        return [(cycle, msg) for cycle, msg in self.log_ports["snp"] if msg.addr >> 6 == line and cycle >= since]

    def edit_writes(self, editor):
        """Calls editor(cmd, beat index, W beat) for every W beat the AXI
        master sends, which sends its write commands one at a time."""
        write_if = self.env.io.master.write_if
        channel = write_if.w_channel
        send = channel.send
        state = {"cmd": None, "index": 0}

        async def edited(beat):
            cmd = write_if.current_write_command
            if cmd is not state["cmd"]:
                state["cmd"], state["index"] = cmd, 0
            editor(cmd, state["index"], beat)
            state["index"] += 1
            await send(beat)

        channel.send = edited

    async def io_read_checked(self, addr, length, arid):
        """An I/O read whose whole words are checked against the golden history."""
        golden = self.bench.golden
        issue = golden.now()
        response = await self.env.io.read(addr, length, arid=arid)
        await self.bench.io_read_placed(addr, self.cycle)
        complete = golden.now()
        data = bytes(response.data)
        if response.resp == AxiResp.OKAY:
            for line in range(addr // LINE_BYTES, (addr + length - 1) // LINE_BYTES + 1):
                start = max(addr, line * LINE_BYTES)
                end = min(addr + length, (line + 1) * LINE_BYTES)
                value = int.from_bytes(data[start - addr:end - addr], "little") << (8 * (start % LINE_BYTES))
                words = 0
                for index in range(16):
                    if start % LINE_BYTES <= 4 * index and 4 * index + 4 <= end - line * LINE_BYTES:
                        words |= 0xF << (4 * index)
                if words:
                    golden.check_read(line, value, words, issue, complete, f"I/O read of id {arid}")
        return response

    async def finish(self, limit=20000):
        await super().finish(limit)
        assert not self.response_errors, "; ".join(self.response_errors[:4])


@pyuvm.test()
class IoNarrowBeatLanes(IoAtomicProbe):
    """Rule: R beats carry all 16 lanes at their addresses, and W strobes outside narrow lanes are ignored."""

    bursts = 40

    def random_burst(self, lines):
        """A legal burst inside lines, as (address, length, burst, size). A
        WRAP container is at least 16 bytes and a FIXED burst is one beat or
        full width, so that the AXI master puts every byte in its own lane."""
        rng = self.rng
        span = len(lines) * LINE_BYTES
        base = lines[0] * LINE_BYTES
        kind = rng.choice([AxiBurstType.INCR] * 3 + [AxiBurstType.WRAP, AxiBurstType.FIXED])
        size = rng.choice([0, 1, 2, 3, 3, 4])
        step = 1 << size
        if kind == AxiBurstType.WRAP:
            beats = rng.choice([count for count in (2, 4, 8, 16) if count * step >= BUS_BYTES])
            total = beats * step
            region = rng.randrange(span // total) * total
            return base + region + rng.randrange(beats) * step, total, kind, size
        if kind == AxiBurstType.FIXED:
            start = rng.randrange(span // step) * step
            if size == 4:
                return base + start, rng.randint(1, 4) * step, kind, size
            return base + start + rng.randrange(step), 1, kind, size
        start = rng.randrange(span - 1)
        return base + start, rng.randint(1, min(span - start, 3 * LINE_BYTES)), kind, size

    def apply_image(self, image, base, addr, data, burst, size):
        """The bytes of a write burst in the memory image, a later FIXED beat
        over an earlier one."""
        step = 1 << size
        count = (len(data) + (addr % step) + step - 1) // step
        offset = 0
        for start in beat_addresses(addr, count, size, burst):
            for byte in beat_bytes(start, size):
                if offset == len(data):
                    break
                image[byte - base] = data[offset]
                offset += 1

    def junk_lanes(self, cmd, index, beat):
        """Strobes and data on every lane outside a narrow beat's lanes."""
        count = (len(cmd.data) + (cmd.address % (1 << cmd.size)) + (1 << cmd.size) - 1) >> cmd.size
        if cmd.size == 4:
            return
        start = beat_addresses(cmd.address, count, cmd.size, cmd.burst)[index]
        step = 1 << cmd.size
        window = start & ~(step - 1)
        lanes = {byte % BUS_BYTES for byte in range(window, window + step)}
        junk_strobe = 0
        data = int(beat.wdata)
        for lane in range(BUS_BYTES):
            if lane not in lanes:
                junk_strobe |= 1 << lane
                data = data & ~(0xFF << (8 * lane)) | self.rng.getrandbits(8) << (8 * lane)
        beat.wdata = data
        beat.wstrb = int(beat.wstrb) | junk_strobe
        self.junk_beats += 1

    def check_lanes(self, image, base, first_r):
        """Each R beat since first_r against the image, lane by lane."""
        reads = collections.defaultdict(collections.deque)
        for _, ar in self.log_ports["s_ar"][self.ar_seen:]:
            reads[ar["id"]].append([beat_addresses(ar["addr"], ar["len"] + 1, ar["size"], ar["burst"]), 0])
        self.ar_seen = len(self.log_ports["s_ar"])
        wrong = []
        for cycle, beat in self.log_ports["s_r"][first_r:]:
            burst = reads[beat["id"]][0]
            start = burst[0][burst[1]]
            burst[1] += 1
            if burst[1] == len(burst[0]):
                reads[beat["id"]].popleft()
            window = (start & ~(BUS_BYTES - 1)) - base
            want = int.from_bytes(bytes(image[window:window + BUS_BYTES]), "little")
            if beat["resp"] != OKAY:
                wrong.append(f"beat at {start:#x} in cycle {cycle} has RRESP {beat['resp']}")
            elif beat["data"] != want:
                lanes = [lane for lane in range(BUS_BYTES)
                         if (beat["data"] ^ want) >> (8 * lane) & 0xFF]
                wrong.append(f"beat at {start:#x} in cycle {cycle}: lanes {lanes} differ from the bytes at their "
                             f"addresses ({beat['data']:#034x}, expected {want:#034x})")
        return wrong

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(4, base=0x71000)
        bench.init_lines(lines)
        base = lines[0] * LINE_BYTES
        image = bytearray(b"".join(env.memory.read_line(line << 6).to_bytes(LINE_BYTES, "little") for line in lines))
        self.junk_beats = 0
        self.ar_seen = 0
        self.edit_writes(self.junk_lanes)
        wrong = []
        shapes = collections.Counter()
        for index in range(self.bursts):
            addr, length, kind, size = self.random_burst(lines)
            shapes[(kind.name, size)] += 1
            if index % 2 == 0:
                data = self.payload(length)
                response = await env.io.write(addr, data, awid=index % 4, burst=kind, size=size)
                assert response.resp == AxiResp.OKAY, f"write at {addr:#x}: BRESP {response.resp}"
                self.apply_image(image, base, addr, data, kind, size)
                await bench.quiesce()
                got = b"".join(env.memory.read_line(line << 6).to_bytes(LINE_BYTES, "little") for line in lines)
                differ = [offset for offset in range(len(image)) if got[offset] != image[offset]]
                assert not differ, f"{kind.name} write of {length} bytes at {addr:#x}, size {size}: memory " \
                                   f"differs at bytes {[hex(base + offset) for offset in differ[:8]]}"
            else:
                first_r = len(self.log_ports["s_r"])
                response = await env.io.read(addr, length, arid=index % 4, burst=kind, size=size)
                assert response.resp == AxiResp.OKAY, f"read at {addr:#x}: RRESP {response.resp}"
                await bench.quiesce()
                found = self.check_lanes(image, base, first_r)
                wrong += [f"{kind.name} read of {length} bytes at {addr:#x}, size {size}: {text}" for text in found]
        self.logger.info("%d W beats with junk lanes, bursts by type and size %s", self.junk_beats, dict(shapes))
        assert self.junk_beats, "no narrow W beat was sent"
        assert not wrong, f"{len(wrong)} R beats wrong, first: " + "; ".join(wrong[:3])
        await self.finish()


@pyuvm.test()
class IoSameIdCommitBehindHeldLine(IoAtomicProbe):
    """Rule: a write waits for earlier same-AWID bursts to commit, and B keeps AWID order, empty bursts included."""

    HOLD = 300

    async def body(self):
        bench = self.bench
        env = self.env
        first = self.lines(3, base=0x72000)
        later, empty, other = self.lines(3, base=0x72100, stride=5)
        bench.init_lines(first + [later, empty, other])
        await bench.store(1, first[2], 0x1111_2222, offset=8)
        for cluster in (2, 3):
            await bench.load(cluster, later)
        for cluster in (4, 5):
            await bench.load(cluster, other)
        await bench.quiesce()
        before = {line: env.memory.read_line(line << 6) for line in first + [empty]}

        # the middle line of the first burst and the whole third burst strobe nothing
        def strip(cmd, index, beat):
            if (cmd.address >> 6 == first[0] and 4 <= index < 8) or cmd.address >> 6 == empty:
                beat.wstrb = 0

        self.edit_writes(strip)
        start = self.cycle
        env.interconnect.hold("snp", 1)
        done = []

        async def write(name, addr, data, awid):
            response = await env.io.write(addr, data, awid=awid)
            done.append((name, self.cycle, response.resp))

        first_data = self.payload(3 * LINE_BYTES)
        later_data = self.payload(24)
        # the AXI master sends AW and W in call order, so the other AWID goes
        # ahead of the bursts whose W beats the slice may hold back
        tasks = [cocotb.start_soon(write("first", first[0] << 6, first_data, 5))]
        await ClockCycles(env.dut.clk, 10)
        tasks.append(cocotb.start_soon(write("other", (other << 6) + 4, self.payload(12), 6)))
        tasks.append(cocotb.start_soon(write("later", (later << 6) + 20, later_data, 5)))
        tasks.append(cocotb.start_soon(write("empty", empty << 6, self.payload(16), 5)))
        await ClockCycles(env.dut.clk, self.HOLD)

        invalidated = [cycle for cycle, msg in self.snoops_of(first[2], start)
                       if msg.opcode == SnpOp.INVALIDATE and msg.targets == 1 << 1]
        assert invalidated, "the first burst's last line sent no Invalidate to its owner"
        held = [name for name, _, _ in done]
        assert held == ["other"], f"B responses while the first burst's last line waits for its owner: {held}"
        early = self.snoops_of(later, start)
        assert not early, f"the later same-AWID write snooped its line in cycle {early[0][0]} while the first " \
                          f"burst had not committed"
        assert not self.memory_writes(later), "the later same-AWID write reached memory before the first committed"
        for cluster in (2, 3):
            assert bench.cluster(cluster).state(later) == S, f"cluster {cluster} lost the later write's line"

        env.interconnect.release("snp", 1)
        for task in tasks:
            await task
        await bench.quiesce()
        order = [name for name, _, _ in done if name != "other"]
        assert order == ["first", "later", "empty"], f"B order for AWID 5: {order}"
        assert all(resp == AxiResp.OKAY for _, _, resp in done), f"B responses {done}"
        writebacks = [cycle for cycle, msg in self.log_ports["req"]
                      if msg.src == 1 and msg.opcode == ReqOp.WRITE_BACK and msg.addr >> 6 == first[2]]
        snooped = self.snoops_of(later, start)
        assert writebacks and snooped, f"WriteBacks {writebacks}, snoops of the later line {snooped}"
        assert snooped[0][0] > writebacks[0], f"the later line was snooped in cycle {snooped[0][0]}, before the " \
                                              f"held owner's WriteBack of cycle {writebacks[0]} answered the first"

        want = {first[0]: int.from_bytes(first_data[:LINE_BYTES], "little"), first[1]: before[first[1]],
                first[2]: int.from_bytes(first_data[2 * LINE_BYTES:], "little"), empty: before[empty]}
        for line, value in want.items():
            got = env.memory.read_line(line << 6)
            assert got == value, f"line {line:#x}: memory {got:#x}, expected {value:#x}"
        assert not self.memory_writes(first[1]) and not self.memory_writes(empty), "a line with no strobe was written"
        await self.finish()


@pyuvm.test()
class IoPoisonByRequestShape(IoAtomicProbe):
    """Rule: a line leaves the poison table only through an OKAY write with all 64 strobes, whatever its request."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(20, 40), write_latency=(20, 60)))

    async def read_resp(self, line, arid=3):
        response = await self.io_read_checked(line << 6, LINE_BYTES, arid)
        await self.bench.quiesce()
        return response.resp

    async def write(self, addr, data, **kwargs):
        response = await self.env.io.write(addr, data, **kwargs)
        await self.bench.quiesce()
        return response.resp

    async def body(self):
        bench = self.bench
        env = self.env
        model = bench.model
        line, next_line = self.lines(2, base=0x73000)
        bench.init_lines([line, next_line])
        base = line << 6

        # a partial write that fails poisons the line
        env.memory.inject_error("b", base, AxiResp.DECERR)
        assert await self.write(base + 8, self.payload(8), awid=1) == AxiResp.SLVERR
        assert line in model.poison, "the model did not poison the line"
        assert await self.read_resp(line) == AxiResp.SLVERR, "a read of the poisoned line is not marked"

        # a 128-byte WRAP burst that starts mid-line visits the line twice
        # and writes it in two halves, each a partial write
        mark = self.cycle
        data = self.payload(2 * LINE_BYTES)
        assert await self.write(base + 0x20, data, awid=1, burst=AxiBurstType.WRAP, size=4) == AxiResp.OKAY
        strobes = self.memory_writes(line, mark)
        assert sorted(strobes) == [0xFFFF_FFFF, 0xFFFF_FFFF << 32], \
            f"memory WSTRB {[hex(strobe) for strobe in strobes]} for the two visits of a WRAP burst"
        assert self.memory_writes(next_line, mark) == [FULL_STROBE]
        assert env.memory.read_line(base) == int.from_bytes(data[96:] + data[:32], "little")
        assert env.memory.read_line(base + LINE_BYTES) == int.from_bytes(data[32:96], "little")
        assert await self.read_resp(line) == AxiResp.SLVERR, "two half-line writes took the line out of the table"

        # sixteen 4-byte beats make one full-line request
        mark = self.cycle
        assert await self.write(base, self.payload(LINE_BYTES), awid=2, size=2) == AxiResp.OKAY
        assert self.memory_writes(line, mark) == [FULL_STROBE], \
            f"memory WSTRB {[hex(strobe) for strobe in self.memory_writes(line, mark)]} for a narrow full-line write"
        assert await self.read_resp(line) == AxiResp.OKAY, "a narrow full-line write left the line poisoned"

        # an Atomic whose write fails poisons it again, and the next Atomic is marked and writes nothing
        env.memory.inject_error("b", base, AxiResp.SLVERR)
        _, error = await bench.atomic(6, line, 16, 1, 0x10, size=1)
        await bench.quiesce()
        assert not error, "the Atomic's read was good, but AtomicData has the error flag"
        assert line in model.poison, "the failed Atomic write did not poison the line"
        mark = self.cycle
        _, error = await bench.atomic(7, line, 20, 3, 0x5, size=0)
        await bench.quiesce()
        assert error, "an Atomic on a poisoned line has no error flag"
        assert not self.memory_writes(line, mark), "an Atomic on a poisoned line wrote memory"
        assert await self.read_resp(line) == AxiResp.SLVERR

        # a partial write merged over a forced WriteBack writes the full line
        for offset in range(0, LINE_BYTES, 8):
            await bench.store(4, line, 0x4400 | offset, offset=offset)
        assert bench.cluster(4).state(line) == M
        mark = self.cycle
        assert await self.write(base + 40, self.payload(6), awid=3) == AxiResp.OKAY
        assert self.memory_writes(line, mark) == [FULL_STROBE], \
            f"memory WSTRB {[hex(strobe) for strobe in self.memory_writes(line, mark)]} for a merge over M"
        assert await self.read_resp(line) == AxiResp.OKAY, "a merged full-line write left the line poisoned"
        await bench.load(5, line)
        assert not bench.cluster(5).line(line).poisoned
        await self.finish()


@pyuvm.test()
class ReadOnceMeetsOwnerEviction(IoAtomicProbe):
    """Rule: a ReadOnce returns the owner's data however the owner's WriteBack or CleanEvict meets it."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(20, 30), write_latency=(80, 120)))

    def outcome(self, line, evicted_at):
        txn = [t for t in self.bench.model.serial[line] if t.kind == Kind.READ_ONCE][-1]
        if txn.before.state == DirState.I:
            return "eviction first"
        answer = txn.answers.get(3)
        forwards = [cycle for cycle, msg in self.snoops_of(line) if msg.opcode == SnpOp.FWD_SHARED]
        if answer in (FWD_DIRTY, FWD_CLEAN, FWD_MISS) and evicted_at is not None and forwards \
                and evicted_at < forwards[0]:
            return f"{answer} crossing the eviction"
        return answer

    async def sweep(self, state, delays):
        bench = self.bench
        env = self.env
        outcomes = collections.Counter()
        for delay in delays:
            line = self.next_line
            self.next_line += 3
            bench.init_lines([line])
            if state == M:
                await bench.store(3, line, 0xD1E7_0000 | (delay & 0xFFFF), offset=8 * (delay % 8),
                                  readexclusive=True)
            else:
                await bench.load(3, line)
            await bench.quiesce()
            assert bench.cluster(3).state(line) == state
            want = bench.cluster(3).line(line).data
            kind = ReqOp.WRITE_BACK if state == M else ReqOp.CLEAN_EVICT

            async def evict():
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                await bench.evict(3, line)

            async def read():
                if delay < 0:
                    await ClockCycles(env.dut.clk, -delay)
                return await self.io_read_checked(line << 6, LINE_BYTES, delay & 7)

            evicting = cocotb.start_soon(evict())
            response = await read()
            await evicting
            await bench.quiesce()
            evicted = [cycle for cycle, msg in self.log_ports["req"]
                       if msg.src == 3 and msg.opcode == kind and msg.addr >> 6 == line]
            case = f"{state} owner, eviction {delay:+d} cycles after the read"
            got = int.from_bytes(bytes(response.data), "little")
            assert response.resp == AxiResp.OKAY and got == want, f"{case}: read {got:#x} ({response.resp}), " \
                                                                  f"owner held {want:#x}"
            assert env.memory.read_line(line << 6) == want, f"{case}: memory does not hold the owner's data"
            outcomes[self.outcome(line, evicted[0] if evicted else None)] += 1
        return outcomes

    async def body(self):
        self.next_line = 0x74000
        dirty = await self.sweep(M, range(-8, 28))
        clean = await self.sweep(E, range(-6, 40, 2))
        self.logger.info("ReadOnce outcomes with a WriteBack %s, with a CleanEvict %s", dict(dirty), dict(clean))
        wanted = ["eviction first", STAND_IN, FWD_DIRTY, f"{FWD_DIRTY} crossing the eviction"]
        missing = [name for name in wanted if not dirty[name]]
        missing += [f"{name} (clean)" for name in ("eviction first", FWD_CLEAN) if not clean[name]]
        missing += ["FwdAck miss (clean)"] if not clean[FWD_MISS] and not clean[f"{FWD_MISS} crossing the eviction"] \
            else []
        assert not missing, f"the sweeps never gave {missing}"
        await self.finish()


@pyuvm.test()
class AtomicMeetsIoWrite(IoAtomicProbe):
    """Rule: an Atomic and a partial I/O write on its word are served in one order, for every operation and size."""

    def configure(self):
        return TbConfig(memory=MemoryConfig(read_latency=(20, 40), write_latency=(60, 100)))

    async def body(self):
        bench = self.bench
        env = self.env
        pairs = [(op, size) for op in range(OPERATIONS) for size in (0, 1)] + [(CAS, 0), (CAS, 1)] * 3
        self.rng.shuffle(pairs)
        orders = collections.Counter()
        cas_hits = 0
        for index, (op, size) in enumerate(pairs):
            state = (I, S, M)[index % 3]
            width = 64 if size else 32
            line = 0x75000 + 3 * index
            bench.init_lines([line])
            offset = self.rng.randrange(0, LINE_BYTES, width // 8)
            if state == S:
                for cluster in (1, 2):
                    await bench.load(cluster, line)
            elif state == M:
                await bench.store(3, line, self.rng.getrandbits(64), offset=(offset + 8) % LINE_BYTES & ~7)
            await bench.quiesce()
            base = bench.cluster(3).line(line).data if state == M else env.memory.read_line(line << 6)

            # the write always covers some of the Atomic's bytes
            start = max(offset + self.rng.randrange(-3, width // 8), 0)
            least = max(offset - start + 1, 1)
            written = self.payload(self.rng.randint(least, min(least + 5, LINE_BYTES - start)))
            write_first = merge_bytes(base, start, written)
            old_atomic_first = word(base, offset, width)
            old_write_first = word(write_first, offset, width)
            operand = self.rng.getrandbits(128)
            delay = self.rng.randrange(-14, 9)
            if op == CAS:
                # the I/O write reaches the home later than a cluster request sent with it
                compare = old_write_first if delay < -7 else old_atomic_first
                operand = operand & ~((1 << width) - 1) | compare
            atomic_first = merge_bytes(put_word(base, offset, width, alu(op, width, old_atomic_first, operand)),
                                       start, written)
            write_first = put_word(write_first, offset, width, alu(op, width, old_write_first, operand))

            async def io_write():
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                response = await env.io.write((line << 6) + start, written, awid=index % 4)
                assert response.resp == AxiResp.OKAY, f"BRESP {response.resp}"

            async def atomic():
                if delay < 0:
                    await ClockCycles(env.dut.clk, -delay)
                return await bench.atomic(6, line, offset, op, operand, size=size)

            writer = cocotb.start_soon(io_write())
            old, error = await atomic()
            await writer
            await bench.quiesce()

            case = f"op {op} {width}-bit at byte {offset} on {state}, write of {len(written)} bytes at {start}, " \
                   f"delay {delay}"
            assert not error, f"{case}: AtomicData error flag"
            got = env.memory.read_line(line << 6)
            if got == atomic_first and old == old_atomic_first:
                orders["atomic first"] += 1
            elif got == write_first and old == old_write_first:
                orders["write first"] += 1
            else:
                raise AssertionError(f"{case}: AtomicData {old:#x} and memory {got:#x} fit neither order "
                                     f"(old {old_atomic_first:#x} or {old_write_first:#x})")
            cas_hits += op == CAS and old == operand & ((1 << width) - 1)
        self.logger.info("orders %s, %d compare-and-swap hits", dict(orders), cas_hits)
        assert len(orders) == 2, f"only one order was served: {dict(orders)}"
        assert cas_hits, "no compare-and-swap found its compare value"
        await self.finish()


@pyuvm.test()
class IoErrorBeats(IoAtomicProbe):
    """Rule: RRESP is SLVERR exactly on the beats of a failed line read, and BRESP on a burst with a failed line."""

    async def beats_of(self, addr, length, arid):
        first_r = len(self.log_ports["s_r"])
        response = await self.io_read_checked(addr, length, arid)
        await self.bench.quiesce()
        beats = [beat for _, beat in self.log_ports["s_r"][first_r:] if beat["id"] == arid]
        starts = beat_addresses(addr, len(beats), 4, AxiBurstType.INCR)
        return response, [(start >> 6, beat["resp"]) for start, beat in zip(starts, beats)]

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(5, base=0x76000)
        owned, missed, written = self.lines(3, base=0x76100, stride=3)
        bench.init_lines(lines + [owned, missed, written, written + 1, written + 2])

        # one failed line in the middle of a five-line read
        env.memory.inject_error("r", lines[2] << 6, AxiResp.DECERR)
        _, beats = await self.beats_of((lines[0] << 6) + 8, 4 * LINE_BYTES, 4)
        wrong = [(hex(line), resp) for line, resp in beats if resp != (SLVERR if line == lines[2] else OKAY)]
        assert not wrong, f"RRESP by line of the beats that differ: {wrong}"

        # a dirty owner's line is forwarded, so a read error set up on it stays unused
        await bench.store(3, owned, 0x0DD0_0DD0, offset=24, readexclusive=True)
        await bench.quiesce()
        env.memory.inject_error("r", owned << 6, AxiResp.SLVERR)
        mark = self.cycle
        response, beats = await self.beats_of(owned << 6, LINE_BYTES, 5)
        assert response.resp == AxiResp.OKAY and all(resp == OKAY for _, resp in beats), \
            f"a line forwarded from its owner answered {beats}"
        assert not [cycle for cycle, read in self.log_ports["m_ar"] if read == owned and cycle >= mark], \
            "the ReadOnce of a dirty owner's line read memory"
        env.memory.clear_errors()

        # after FwdAck miss the line comes from memory, whose failure marks it
        await bench.load(3, missed)
        await bench.evict(3, missed, silent=True)
        await bench.quiesce()
        env.memory.inject_error("r", missed << 6, AxiResp.SLVERR)
        response, beats = await self.beats_of(missed << 6, LINE_BYTES, 6)
        txn = [t for t in bench.model.serial[missed] if t.kind == Kind.READ_ONCE][-1]
        assert txn.answers == {3: FWD_MISS}, txn.answers
        assert response.resp == AxiResp.SLVERR and all(resp == SLVERR for _, resp in beats), \
            f"a failed read after FwdAck miss answered {beats}"

        # a three-line write whose last line fails
        env.memory.inject_error("b", (written + 2) << 6, AxiResp.DECERR)
        response = await env.io.write((written << 6) + 40, self.payload(2 * LINE_BYTES + 8), awid=7)
        assert response.resp == AxiResp.SLVERR, f"BRESP {response.resp} for a burst whose last line failed"
        await self.finish()


@pyuvm.test()
class IoSlowMemoryB(IoAtomicProbe):
    """Rule: B waits for every line's memory B in AWID order, and nothing passes a line's outstanding write."""

    SLOW = 400

    def slow_writes(self, lines):
        """Memory B of every write to lines comes SLOW cycles later than its latency."""
        memory = self.env.memory
        match = memory._match_writes
        addresses = {line << 6 for line in lines}

        def delayed():
            known = len(memory.writes)
            match()
            for entry in memory.writes[known:]:
                if entry[2] in addresses:
                    entry[0] += self.SLOW

        memory._match_writes = delayed

    async def body(self):
        bench = self.bench
        env = self.env
        pair = self.lines(2, base=0x77000)
        later, other = self.lines(2, base=0x77100, stride=5)
        slow = pair[1]
        bench.init_lines(pair + [later, other])
        self.slow_writes([slow])
        done = []

        async def write(name, addr, data, awid):
            response = await env.io.write(addr, data, awid=awid)
            done.append((name, self.cycle))
            assert response.resp == AxiResp.OKAY, f"{name}: BRESP {response.resp}"

        first_data = self.payload(2 * LINE_BYTES)
        tasks = [cocotb.start_soon(write("first", pair[0] << 6, first_data, 5))]
        await ClockCycles(env.dut.clk, 4)
        tasks.append(cocotb.start_soon(write("other", (other << 6) + 8, self.payload(8), 6)))
        tasks.append(cocotb.start_soon(write("later", (later << 6) + 16, self.payload(16), 5)))
        await self.until(lambda: any(line == slow for _, line, _ in self.log_ports["m_write"]), 500,
                         "the slow line's memory write")
        written = next(cycle for cycle, line, _ in self.log_ports["m_write"] if line == slow)

        # a read, an Atomic, a load and a second write of the slow line
        reader = cocotb.start_soon(self.io_read_checked((slow << 6) + 4, 40, 2))
        atomic = bench.start(6, Op("atomic", slow, 16, size=1, amo_op=1, operand=3))
        load = bench.start(7, Op("load", slow, 8))
        tasks.append(cocotb.start_soon(write("second", (slow << 6) + 32, self.payload(8), 7)))
        response = await reader
        await atomic.wait()
        await load.wait()
        for task in tasks:
            await task
        await bench.quiesce()

        names = [name for name, _ in done]
        when = dict(done)
        assert response.resp == AxiResp.OKAY
        memory_b = {line: cycle for cycle, line, _ in reversed(self.log_ports["m_b"])}
        self.logger.info("memory B of the slow line in cycle %d and of the later line in cycle %d, I/O B %s",
                         memory_b[slow], memory_b[later], done)
        assert memory_b[later] < memory_b[slow], "the later burst's memory B did not come first, so nothing was tested"
        assert names.index("first") < names.index("later"), f"B order {names}"
        assert when["other"] < written + self.SLOW, f"the other AWID's B in cycle {when['other']} waited for the " \
                                                    f"slow line written in cycle {written}"
        assert when["first"] >= written + self.SLOW, f"first burst's B in cycle {when['first']}, its slow line " \
                                                     f"was written in cycle {written}"
        reads = [cycle for cycle, line in self.log_ports["m_ar"] if line == slow]
        writes = [cycle for cycle, line, _ in self.log_ports["m_write"] if line == slow]
        early = [cycle for cycle in reads + writes[1:] if cycle < written + self.SLOW]
        assert not early, f"reads {reads} and writes {writes} of the slow line, whose first write's B came " \
                          f"{self.SLOW} cycles after cycle {written}"
        await self.finish(limit=40000)


@pyuvm.test()
class IoReadHeldAcrossWrites(IoAtomicProbe):
    """Rule: ReadOnce data waiting for R keeps the value of its place in the line's order."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(3, base=0x78000, stride=3)
        bench.init_lines(lines)
        missed, owned, shared = lines
        await bench.store(3, owned, 0x0123_4567_89AB_CDEF, offset=16, readexclusive=True)
        for cluster in (1, 2):
            await bench.load(cluster, shared)
        await bench.quiesce()
        want = {line: env.memory.read_line(line << 6) for line in (missed, shared)}
        want[owned] = bench.cluster(3).line(owned).data

        env.io.backpressure(r=Pacing(stall=1.0))
        reads = {line: cocotb.start_soon(env.io.read(line << 6, LINE_BYTES, arid=index))
                 for index, line in enumerate(lines)}
        await self.until(lambda: sum(1 for t in bench.model.retired if t.kind == Kind.READ_ONCE) == len(lines),
                         what="the ReadOnce retirements")
        beats = len(self.log_ports["s_r"])

        for index, line in enumerate(lines):
            await bench.atomic(6, line, 8 * index, 4, 0xFFFF_0000_FFFF_0000, size=1)
            response = await env.io.write((line << 6) + 4, self.payload(24), awid=index)
            assert response.resp == AxiResp.OKAY
            await bench.store(7, line, 0x7777_0000 | index, offset=40)
        await bench.quiesce()
        assert len(self.log_ports["s_r"]) == beats, "R moved while RREADY was held low"

        env.io.backpressure()
        for line, task in reads.items():
            response = await task
            got = int.from_bytes(bytes(response.data), "little")
            assert response.resp == AxiResp.OKAY and got == want[line], \
                f"line {line:#x}: the held read returned {got:#x}, the line was {want[line]:#x} at its ReadOnce"
        await self.finish()


@pyuvm.test()
class AtomicMeetsClusterStore(IoAtomicProbe):
    """Rule: an Atomic and another cluster's store to its word are served in one order, for every operation and size."""

    async def body(self):
        bench = self.bench
        env = self.env
        pairs = [(op, size) for op in range(OPERATIONS) for size in (0, 1)] + [(CAS, 0), (CAS, 1)]
        self.rng.shuffle(pairs)
        orders = collections.Counter()
        for index, (op, size) in enumerate(pairs):
            width = 64 if size else 32
            line = 0x79000 + 3 * index
            bench.init_lines([line])
            offset = self.rng.randrange(0, LINE_BYTES, width // 8)
            await bench.store(3, line, self.rng.getrandbits(64), offset=offset & ~7, readexclusive=True)
            await bench.quiesce()
            owned = bench.cluster(3).line(line).data
            stored = self.rng.getrandbits(64)
            after_store = put_word(owned, offset & ~7, 64, stored)
            olds = {"atomic first": word(owned, offset, width), "store first": word(after_store, offset, width)}
            operand = self.rng.getrandbits(128)
            if op == CAS:
                compare = olds[("atomic first", "store first")[index % 2]]
                operand = operand & ~((1 << width) - 1) | compare
            delay = self.rng.randrange(-6, 12)

            async def store():
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                await bench.store(4, line, stored, offset=offset & ~7)

            async def atomic():
                if delay < 0:
                    await ClockCycles(env.dut.clk, -delay)
                return await bench.atomic(6, line, offset, op, operand, size=size)

            storing = cocotb.start_soon(store())
            old, error = await atomic()
            await storing
            await bench.quiesce()
            case = f"op {op} {width}-bit at byte {offset}, store {delay:+d} cycles after the Atomic"
            assert not error, f"{case}: AtomicData error flag"
            order = [name for name, value in olds.items() if value == old]
            assert order, f"{case}: AtomicData {old:#x} is neither the owner's {olds['atomic first']:#x} nor the " \
                          f"store's {olds['store first']:#x}"
            if order == ["atomic first"]:
                new = alu(op, width, old, operand)
                want = put_word(put_word(owned, offset, width, new), offset & ~7, 64, stored)
            else:
                want = put_word(after_store, offset, width, alu(op, width, old, operand))
            orders[order[0] if len(order) == 1 else "either"] += 1
            await bench.evict(4, line)
            await bench.quiesce()
            got = env.memory.read_line(line << 6)
            assert got == want, f"{case}: memory {got:#x} after cluster 4's WriteBack, expected {want:#x}"
        self.logger.info("orders %s", dict(orders))
        assert orders["atomic first"] and orders["store first"], f"only one order was served: {dict(orders)}"
        await self.finish()
