import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import hold_reset, pack, run_standalone, unpack

TOPLEVEL = "mhn_io_slave"

FIXED, INCR, WRAP = 0, 1, 2
OKAY, SLVERR = 0, 2
READ_ONCE, WRITE_UNIQUE = 8, 9
IO_LINES = 16
DB_LINES = 64
FILL_RESERVE = 4
LANES = 16

IO_REQ = [("opcode", 4), ("line_addr", 42), ("io_tag", 5), ("axi_id", 8), ("db_line", 6), ("credited", 1)]
ADMIT = [("valid", 1), ("accepted", 1), ("io_tag", 5)]
DONE = [("valid", 1), ("io_tag", 5), ("error", 1)]
MEM_B = [("valid", 1), ("io_tag", 5), ("error", 1)]
ALLOC = [("valid", 1), ("hid", 8), ("bind_line", 1), ("line", 6)]
DB_WRITE = [("valid", 1), ("line", 6), ("data", 512), ("mask", 64), ("error", 1)]
DB_READ = [("valid", 1), ("line", 6)]
DB_READ_DATA = [("valid", 1), ("data", 512), ("mask", 64), ("error", 1)]
RELEASE = [("valid", 1), ("line", 6)]
TAP = [("valid", 1), ("line_addr", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5),
       ("txn_id", 8), ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2),
       ("hash", 32), ("targets", 16), ("hid", 8)]
INPUTS = ["s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready", "s_axi_rready", "ing_io_req_ready",
          "ing_io_admit", "ing_io_credit", "trk_io_done", "mem_io_b", "db_io_alloc_ready", "db_io_alloc_line",
          "db_io_wr_ready", "db_io_rd_ready", "db_io_rd_data", "sf_init_done", "s_axi_awid", "s_axi_awaddr",
          "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awlock", "s_axi_awcache", "s_axi_awprot",
          "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_arlock",
          "s_axi_arcache", "s_axi_arprot", "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast"]


def beat_addresses(addr, length, size, burst):
    """Beat addresses of an AXI4 burst, from the AXI4 address rules."""
    count = length + 1
    width = 1 << size
    aligned = addr // width * width
    if burst == FIXED:
        return [addr] * count
    if burst == WRAP:
        total = width * count
        lower = addr // total * total
        result = []
        current = addr
        for _ in range(count):
            result.append(current)
            current = current // width * width + width
            if current >= lower + total:
                current = lower
        return result
    return [addr] + [aligned + beat * width for beat in range(1, count)]


def beat_lanes(addr, size):
    width = 1 << size
    low = addr % LANES
    high = (addr // width * width) % LANES + width - 1
    return [lane for lane in range(LANES) if low <= lane <= high]


def initial_byte(address):
    return (address * 2654435761 >> 13) & 0xFF


class Memory:
    def __init__(self):
        self.bytes = {}

    def read(self, address):
        return self.bytes.get(address, initial_byte(address))

    def line(self, line_addr):
        value = 0
        for offset in range(64):
            value |= self.read(line_addr * 64 + offset) << (8 * offset)
        return value

    def write_line(self, line_addr, data, mask):
        for offset in range(64):
            if mask >> offset & 1:
                self.bytes[line_addr * 64 + offset] = (data >> (8 * offset)) & 0xFF


class Bench:
    """One cycle loop drives every input and samples every output, so handshakes are exact."""

    def __init__(self, dut, seed, refuse_chance=0.15, error_lines=(), ready_chance=0.8, r_ready_chance=None,
                 buffer_rules=False, slow_lines=(), slow_delay=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.refuse_chance = refuse_chance
        self.error_lines = set(error_lines)
        self.ready_chance = ready_chance
        self.r_ready_chance = ready_chance if r_ready_chance is None else r_ready_chance
        self.buffer_rules = buffer_rules
        self.slow_lines = set(slow_lines)
        self.slow_delay = slow_delay
        self.memory = Memory()
        self.expected = Memory()
        self.cycle = 0
        self.failures = []

        # axi master
        self.aw_queue = deque()
        self.aw_valid = False
        self.w_valid = False
        self.ar_valid = False
        self.w_queue = deque()
        self.ar_queue = deque()
        self.b_pending = {}
        self.r_pending = {}
        self.r_current = None
        # lines of every burst given to an ID, by opcode and ID
        self.id_lines = {}
        self.completed_writes = 0
        self.completed_reads = 0
        self.read_log = []

        # ingress and tracker
        self.admit_pipe = deque()
        self.pending_credits = []
        self.refused_outstanding = 0
        self.credits_given = 0
        self.credited_seen = 0
        self.home_work = []
        self.requests_seen = 0
        self.memory_b = []
        self.line_written_at = {}
        self.b_early = 0

        # data buffer
        self.db_data = [0] * DB_LINES
        self.db_mask = [0] * DB_LINES
        self.db_error = [False] * DB_LINES
        self.db_free = list(range(DB_LINES))
        self.io_lines = set()
        self.other_lines = set()
        self.read_returns = deque()
        self.max_io_lines = 0
        self.alloc_offer = None

        # trace records the port owes, checked a cycle later on its taps
        self.owed_taps = {"req": deque(), "rsp": deque(), "b": deque()}
        self.tap_counts = {}
        self.refusals = 0
        self.lines_returned = 0

    def check(self, condition, message):
        if not condition:
            self.failures.append(f"cycle {self.cycle}: {message}")
            raise AssertionError(self.failures[-1])

    # traffic
    def write_burst(self, awid, addr, length, size, burst, strobe_chance=0.9):
        beats = []
        error = False
        touched = set()
        for address in beat_addresses(addr, length, size, burst):
            data = self.rng.getrandbits(128)
            strobe = 0
            for lane in range(LANES):
                if self.rng.random() < strobe_chance:
                    strobe |= 1 << lane
            beats.append((data, strobe))
            base = address // LANES * LANES
            for lane in beat_lanes(address, size):
                if strobe >> lane & 1:
                    self.expected.bytes[base + lane] = (data >> (8 * lane)) & 0xFF
                    touched.add((base + lane) // 64)
        error = any(line in self.error_lines for line in touched)
        self.note_lines(WRITE_UNIQUE, awid, addr, length, size, burst)
        self.aw_queue.append((awid, addr, length, size, burst))
        for index, (data, strobe) in enumerate(beats):
            self.w_queue.append((data, strobe, index == length))
        self.b_pending.setdefault(awid, deque()).append((SLVERR if error else OKAY, touched, self.cycle))

    def read_burst(self, arid, addr, length, size, burst):
        beats = []
        for address in beat_addresses(addr, length, size, burst):
            base = address // LANES * LANES
            data = 0
            for lane in range(LANES):
                data |= self.expected.read(base + lane) << (8 * lane)
            resp = SLVERR if (address // 64) in self.error_lines else OKAY
            beats.append((data, resp, address))
        self.note_lines(READ_ONCE, arid, addr, length, size, burst)
        self.ar_queue.append((arid, addr, length, size, burst))
        self.r_pending.setdefault(arid, deque()).append(deque(beats))

    def note_lines(self, opcode, axi_id, addr, length, size, burst):
        lines = self.id_lines.setdefault((opcode, axi_id), set())
        lines.update(address // 64 for address in beat_addresses(addr, length, size, burst))

    def outstanding(self):
        return (sum(len(q) for q in self.b_pending.values()) + sum(len(q) for q in self.r_pending.values())
                + len(self.aw_queue) + len(self.ar_queue))

    # cycle loop
    async def reset(self, start_clock=True):
        dut = self.dut
        await hold_reset(dut, 8, INPUTS, clock=start_clock, check=self.check_quiet)
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check(not int(dut.s_axi_arready.value) and not int(dut.s_axi_awready.value)
                       and not int(dut.s_axi_wready.value), "AXI ready before init done")
        await RisingEdge(dut.clk)
        dut.sf_init_done.value = 1

    def drive_address(self, channel, queue, valid):
        """Offers the head of the AW or AR queue and returns the valid it drove."""
        dut = self.dut
        if queue and (valid or self.rng.random() < 0.7):
            valid = True
            for field, value in zip(("id", "addr", "len", "size", "burst"), queue[0]):
                getattr(dut, f"s_axi_{channel}{field}").value = value
        getattr(dut, f"s_axi_{channel}valid").value = int(valid)
        return valid

    def drive(self):
        dut = self.dut
        rng = self.rng

        # axi requests, each valid held until its handshake
        self.aw_valid = self.drive_address("aw", self.aw_queue, self.aw_valid)
        if self.w_queue and (self.w_valid or rng.random() < 0.8):
            data, strobe, last = self.w_queue[0]
            self.w_valid = True
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strobe
            dut.s_axi_wlast.value = int(last)
        dut.s_axi_wvalid.value = int(self.w_valid)
        self.ar_valid = self.drive_address("ar", self.ar_queue, self.ar_valid)
        dut.s_axi_bready.value = int(rng.random() < self.ready_chance)
        dut.s_axi_rready.value = int(rng.random() < self.r_ready_chance)

        # ingress
        dut.ing_io_req_ready.value = int(rng.random() < self.ready_chance)
        admit = 0
        if self.admit_pipe and self.admit_pipe[0][0] <= self.cycle:
            _, tag, accepted = self.admit_pipe.popleft()
            admit = pack(ADMIT, {"valid": 1, "accepted": int(accepted), "io_tag": tag})
        dut.ing_io_admit.value = admit
        credit = 0
        if self.pending_credits and self.pending_credits[0] <= self.cycle:
            self.pending_credits.pop(0)
            credit = 1
            self.credits_given += 1
        dut.ing_io_credit.value = credit

        # tracker completions, one per cycle
        done = 0
        ready = [work for work in self.home_work if work["due"] <= self.cycle]
        if ready:
            work = rng.choice(ready)
            self.home_work.remove(work)
            request = work["request"]
            line = request["db_line"]
            error = request["line_addr"] in self.error_lines
            if request["opcode"] == READ_ONCE:
                self.db_data[line] = self.memory.line(request["line_addr"])
                self.db_mask[line] = (1 << 64) - 1
                self.db_error[line] = error and rng.random() < 0.5
                done_error = error and not self.db_error[line]
            else:
                self.check(line in self.io_lines, "write line request without a reserved line")
                self.memory.write_line(request["line_addr"], self.db_data[line], self.db_mask[line])
                self.io_lines.discard(line)
                self.db_free.append(line)
                done_error = False
            done = pack(DONE, {"valid": 1, "io_tag": request["io_tag"], "error": int(done_error)})
        dut.trk_io_done.value = done

        # memory B of write lines, one per cycle, before or after their done
        memory_b = 0
        ready = [event for event in self.memory_b if event[0] <= self.cycle]
        if ready:
            event = min(ready)
            self.memory_b.remove(event)
            _, tag, line_addr, error = event
            self.line_written_at[line_addr] = self.cycle
            memory_b = pack(MEM_B, {"valid": 1, "io_tag": tag, "error": int(error)})
        dut.mem_io_b.value = memory_b

        # data buffer
        if self.buffer_rules:
            self.drive_buffer()
        else:
            self.alloc_offer = self.db_free[0] if self.db_free else None
            dut.db_io_alloc_ready.value = int(rng.random() < self.ready_chance and bool(self.db_free))
            dut.db_io_alloc_line.value = self.db_free[0] if self.db_free else 0
        dut.db_io_wr_ready.value = int(rng.random() < self.ready_chance)
        dut.db_io_rd_ready.value = int(rng.random() < self.ready_chance)
        if self.read_returns and self.read_returns[0][0] <= self.cycle:
            _, line = self.read_returns.popleft()
            dut.db_io_rd_data.value = pack(DB_READ_DATA, {"valid": 1, "data": self.db_data[line],
                                                          "mask": self.db_mask[line],
                                                          "error": int(self.db_error[line])})
        else:
            dut.db_io_rd_data.value = 0

    def sample(self):
        dut = self.dut
        rng = self.rng

        if self.aw_valid and int(dut.s_axi_awready.value):
            self.aw_queue.popleft()
            self.aw_valid = False
        if self.w_valid and int(dut.s_axi_wready.value):
            self.w_queue.popleft()
            self.w_valid = False
        if self.ar_valid and int(dut.s_axi_arready.value):
            self.ar_queue.popleft()
            self.ar_valid = False

        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            bid = int(dut.s_axi_bid.value)
            self.check(self.b_pending.get(bid), f"B for id {bid} with no write outstanding")
            expected, touched, issued = self.b_pending[bid].popleft()
            self.check(int(dut.s_axi_bresp.value) == expected,
                       f"BRESP {int(dut.s_axi_bresp.value)} for id {bid}, expected {expected}")
            for line in touched:
                self.check(self.line_written_at.get(line, -1) >= issued,
                           f"B for id {bid} before the memory B of line {line:#x}")
            self.completed_writes += 1

        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            rid = int(dut.s_axi_rid.value)
            if self.r_current is not None:
                self.check(rid == self.r_current, f"R id {rid} inside a burst of id {self.r_current}")
            self.check(self.r_pending.get(rid), f"R for id {rid} with no read outstanding")
            burst = self.r_pending[rid][0]
            data, resp, address = burst.popleft()
            self.check(int(dut.s_axi_rdata.value) == data,
                       f"R data at {address:#x} id {rid}: {int(dut.s_axi_rdata.value):#034x}, expected {data:#034x}")
            self.check(int(dut.s_axi_rresp.value) == resp, f"RRESP at {address:#x}, expected {resp}")
            self.check(int(dut.s_axi_rlast.value) == int(not burst), f"RLAST at {address:#x}")
            self.r_current = rid if burst else None
            if not burst:
                self.r_pending[rid].popleft()
                self.completed_reads += 1
                self.read_log.append((self.cycle, rid))

        # ingress
        self.check_taps()
        if int(dut.io_ing_req_valid.value) and int(dut.ing_io_req_ready.value):
            request = unpack(IO_REQ, int(dut.io_ing_req.value))
            self.owed_taps["req"].append((self.cycle + 1, 0x1D if request["opcode"] == WRITE_UNIQUE else 0x1C,
                                          request["line_addr"], request["axi_id"]))
            self.requests_seen += 1
            self.check(request["opcode"] in (READ_ONCE, WRITE_UNIQUE), "unknown I/O opcode")
            self.check(request["line_addr"] in self.id_lines.get((request["opcode"], request["axi_id"]), ()),
                       f"line request {request['line_addr']:#x} names AXI ID {request['axi_id']:#x}, "
                       "whose bursts do not touch it")
            self.check(request["db_line"] in self.io_lines, "line request on a line it does not hold")
            if request["credited"]:
                self.credited_seen += 1
                self.check(self.credited_seen <= self.credits_given, "credited request without a credit")
                accepted = True
            else:
                accepted = rng.random() >= self.refuse_chance
            self.admit_pipe.append((self.cycle + 2, request["io_tag"], accepted))
            if accepted:
                due = self.cycle + 2 + rng.randrange(3, 40)
                if request["line_addr"] in self.slow_lines:
                    due += self.slow_delay
                self.home_work.append({"due": due, "request": request})
                if request["opcode"] == WRITE_UNIQUE:
                    b_due = max(self.cycle + 3, due + rng.randrange(-20, 60))
                    self.b_early += b_due < due
                    self.memory_b.append((b_due, request["io_tag"], request["line_addr"],
                                          request["line_addr"] in self.error_lines))
            else:
                self.refusals += 1
                self.pending_credits.append(self.cycle + 3 + rng.randrange(0, 20))
                self.pending_credits.sort()

        # data buffer
        alloc = unpack(ALLOC, int(dut.io_db_alloc.value))
        if alloc["valid"] and int(dut.db_io_alloc_ready.value):
            self.check(alloc["hid"] == 0xFF and not alloc["bind_line"], "I/O reservation not by hid 0xFF")
            line = self.alloc_offer
            self.db_free.remove(line)
            self.io_lines.add(line)
            self.db_mask[line] = 0
            self.max_io_lines = max(self.max_io_lines, len(self.io_lines))
            self.check(len(self.io_lines) <= IO_LINES, "I/O port holds more than 16 lines")
        write = unpack(DB_WRITE, int(dut.io_db_wr.value))
        if write["valid"] and int(dut.db_io_wr_ready.value):
            self.check(write["line"] in self.io_lines, "write to a line the port does not hold")
            self.check(write["mask"] != 0, "line written with no byte")
            self.db_data[write["line"]] = write["data"]
            self.db_mask[write["line"]] = write["mask"]
        read = unpack(DB_READ, int(dut.io_db_rd.value))
        if read["valid"] and int(dut.db_io_rd_ready.value):
            self.check(read["line"] in self.io_lines, "read of a line the port does not hold")
            last = self.read_returns[-1][0] if self.read_returns else self.cycle
            delay = 1 if self.buffer_rules else rng.choice([1, 2])
            self.read_returns.append((max(self.cycle + delay, last + 1), read["line"]))
        release = unpack(RELEASE, int(dut.io_db_release.value))
        if release["valid"]:
            self.check(release["line"] in self.io_lines, "release of a line the port does not hold")
            self.io_lines.discard(release["line"])
            self.db_free.append(release["line"])

    def drive_buffer(self):
        """Reservation rules of the data buffer: the I/O port gets a line only while it holds fewer than 16
        and more than FILL_RESERVE lines stay free, and it shares the free lines with other users that
        take and release lines at random. Counts are those at the start of the cycle."""
        dut = self.dut
        rng = self.rng
        if self.other_lines and rng.random() < 0.3:
            line = rng.choice(sorted(self.other_lines))
            self.other_lines.discard(line)
            self.db_free.append(line)
        if len(self.db_free) > FILL_RESERVE and rng.random() < 0.3:
            line = rng.choice(self.db_free)
            self.db_free.remove(line)
            self.other_lines.add(line)
        allowed = len(self.db_free) > FILL_RESERVE and len(self.io_lines) < IO_LINES
        self.alloc_offer = rng.choice(self.db_free) if self.db_free else None
        dut.db_io_alloc_ready.value = int(allowed and rng.random() < 0.8)
        dut.db_io_alloc_line.value = self.alloc_offer if self.alloc_offer is not None else 0

    def check_taps(self):
        """Every tap record names the port and home, at the capture point of its type."""
        dut = self.dut
        records = {"req": unpack(TAP, int(dut.io_trc_tap_req.value)),
                   "rsp": unpack(TAP, int(dut.io_trc_tap_rsp.value)),
                   "b": unpack(TAP, int(dut.io_trc_tap_b.value))}
        for name, record in records.items():
            if not record["valid"]:
                continue
            kind = record["msg_type"]
            self.tap_counts[kind] = self.tap_counts.get(kind, 0) + 1
            inward = kind in (0x1C, 0x1D)
            self.check(record["point"] == (0 if inward else 1), f"capture point of type {kind:#x}")
            self.check((record["src"], record["dst"]) == ((16, 17) if inward else (17, 16)),
                       f"agents of type {kind:#x}")
            allowed = {"req": (0x1C, 0x1D), "rsp": (0x1E, 0x33), "b": (0x1F, 0x34)}[name]
            self.check(kind in allowed, f"type {kind:#x} on the {name} tap")
        if records["req"]["valid"]:
            due, kind, line, axi_id = self.owed_taps["req"].popleft()
            self.check(due == self.cycle and records["req"]["msg_type"] == kind
                       and records["req"]["line_addr"] == line and records["req"]["txn_id"] == axi_id,
                       "request record")
        else:
            self.check(not self.owed_taps["req"] or self.owed_taps["req"][0][0] > self.cycle,
                       "presented request without a record")
        # a write response never shares a cycle with a refusal, which would reverse their order
        self.check(not (records["rsp"]["valid"] and records["rsp"]["msg_type"] == 0x33
                        and records["b"]["valid"] and records["b"]["msg_type"] == 0x1F),
                   "refusal and write response records in one cycle")

    def check_quiet(self):
        """No valid and no AXI ready while the port is in reset."""
        dut = self.dut
        for name in ["s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid",
                     "io_ing_req_valid"]:
            self.check(not int(getattr(dut, name).value), f"{name} high in reset")
        for name, fields in [("io_db_alloc", ALLOC), ("io_db_wr", DB_WRITE), ("io_db_rd", DB_READ),
                             ("io_db_release", RELEASE), ("io_trc_tap_req", TAP), ("io_trc_tap_rsp", TAP),
                             ("io_trc_tap_b", TAP)]:
            self.check(not unpack(fields, int(getattr(dut, name).value))["valid"], f"{name} valid in reset")

    async def run(self, limit, finish=True):
        dut = self.dut
        for _ in range(limit):
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not self.outstanding() and not self.home_work and not self.w_queue and not self.memory_b:
                return
        if not finish:
            return
        self.dump()
        raise AssertionError(f"traffic did not finish: {self.outstanding()} bursts outstanding")

    def dump(self):
        dut = self.dut
        try:
            valid = int(dut.entry_valid_q.value)
            for entry in range(IO_LINES):
                if valid >> entry & 1:
                    dut._log.info("entry %d state %s write %s slot %s empty %s line %x", entry,
                                  dut.entry_state_q[entry].value, (int(dut.entry_write_q.value) >> entry) & 1,
                                  dut.entry_slot_q[entry].value, (int(dut.entry_empty_q.value) >> entry) & 1,
                                  int(dut.entry_line_q[entry].value))
            bresp = dut.u_bresp
            for name in ["slot_valid_q", "slot_wait_q", "slot_tail_q", "slot_complete_q", "slot_split_done_q",
                         "slot_successor_valid_q"]:
                dut._log.info("%s %s", name, getattr(bresp, name).value)
            for slot in range(8):
                dut._log.info("slot %d id %s lines %s successor %s", slot, bresp.slot_id_q[slot].value,
                              bresp.slot_lines_q[slot].value, bresp.slot_successor_q[slot].value)
            dut._log.info("aw %s w %s ar %s b %s r %s work %s admit %s credits %s", len(self.aw_queue),
                          len(self.w_queue), len(self.ar_queue),
                          {k: len(v) for k, v in self.b_pending.items() if v},
                          {k: len(v) for k, v in self.r_pending.items() if v}, len(self.home_work),
                          len(self.admit_pipe), self.pending_credits)
        except AttributeError:
            pass

    def final_tap_check(self):
        counts = self.tap_counts
        assert counts.get(0x1C, 0) + counts.get(0x1D, 0) == self.requests_seen, "request records"
        assert counts.get(0x33, 0) == self.refusals, "refusal records"
        assert counts.get(0x34, 0) == self.credits_given, "credit records"
        assert counts.get(0x1F, 0) == self.completed_writes, "write response records"

    def final_memory_check(self):
        for address, value in self.expected.bytes.items():
            actual = self.memory.read(address)
            assert actual == value, f"memory at {address:#x} is {actual:#04x}, expected {value:#04x}"


def random_burst(rng, region_base, region_size, narrow=True):
    burst = rng.choice([INCR, INCR, WRAP, FIXED])
    size = rng.randrange(0, 5) if narrow else 4
    width = 1 << size
    if burst == WRAP:
        length = rng.choice([1, 3, 7, 15])
        total = width * (length + 1)
        base = region_base + rng.randrange(0, region_size // total) * total
        addr = base + rng.randrange(0, length + 1) * width
    elif burst == FIXED:
        length = rng.randrange(0, 16)
        addr = region_base + rng.randrange(0, region_size - width)
    else:
        length = rng.randrange(0, min(64, region_size // width - 1))
        span = (length + 1) * width
        addr = region_base + rng.randrange(0, region_size - span)
        if rng.random() < 0.5:
            addr = addr // width * width
    return addr, length, size, burst


async def traffic(dut, seed, rounds, bursts_per_round, **options):
    bench = Bench(dut, seed, **options)
    await bench.reset()
    rng = bench.rng
    region = 1024
    ids = list(range(12))
    written = []
    bases = [0x4000_0000 + index * 0x10000 for index in rng.sample(range(64), rounds)]
    for base in bases:
        # each id writes its own region, so only same-id writes overlap
        for _ in range(bursts_per_round):
            awid = rng.choice(ids)
            addr, length, size, burst = random_burst(rng, base + awid * region, region)
            bench.write_burst(awid + 0x40, addr, length, size, burst)
        for region_base in written[-1:]:
            for _ in range(bursts_per_round):
                arid = rng.choice(ids)
                addr, length, size, burst = random_burst(rng, region_base + arid * region, region)
                bench.read_burst(arid, addr, length, size, burst)
        await bench.run(200000)
        written.append(base)
    for region_base in written:
        for arid in ids:
            addr, length, size, burst = random_burst(rng, region_base + arid * region, region)
            bench.read_burst(arid, addr, length, size, burst)
    await bench.run(200000)
    bench.final_memory_check()
    bench.final_tap_check()
    return bench


@cocotb.test()
async def random_bursts(dut):
    """INCR, WRAP and FIXED bursts, narrow and unaligned, with refusals and back-pressure."""
    bench = await traffic(dut, cocotb.RANDOM_SEED, rounds=int(os.environ.get("IO_ROUNDS", "6")), bursts_per_round=40)
    assert bench.max_io_lines > 8, f"at most {bench.max_io_lines} lines in flight"
    assert bench.b_early > 0, "no memory B came before its line's commit"


@cocotb.test()
async def errors(dut):
    """Lines with errors answer SLVERR on every beat of theirs and on B of their bursts."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    error_lines = set()
    for _ in range(200):
        base = 0x4000_0000 + rng.randrange(0, 64) * 0x10000
        error_lines.add(rng.randrange(base, base + 12 * 1024) // 64)
    await traffic(dut, cocotb.RANDOM_SEED + 3, rounds=4, bursts_per_round=30, error_lines=error_lines)


@cocotb.test()
async def full_rate(dut):
    """Full-width aligned reads with everything ready stream close to one beat per cycle."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 5, refuse_chance=0.0, ready_chance=1.0)
    await bench.reset()
    for index in range(64):
        bench.read_burst(index % 4, 0x1000_0000 + index * 256, 15, 4, INCR)
    start = bench.cycle
    await bench.run(20000)
    beats = 64 * 16
    cycles = bench.cycle - start
    assert beats / cycles > 0.8, f"{beats} beats in {cycles} cycles"


@cocotb.test()
async def reads_against_buffer(dut):
    """Multi-line read bursts with RREADY low 95% of cycles, against a buffer that keeps its fill reserve and
    gives the port at most 16 lines: every beat still returns in order per ID once RREADY recovers."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 9, refuse_chance=0.1, r_ready_chance=0.05, buffer_rules=True)
    await bench.reset()
    rng = bench.rng
    for index in range(64):
        base = 0x3000_0000 + index * 256
        shape = rng.random()
        if shape < 0.6:
            bench.read_burst(index % 4, base, 7, 4, INCR)
        elif shape < 0.8:
            bench.read_burst(index % 4, base + rng.randrange(1, 64), rng.randrange(8, 12), 4, INCR)
        else:
            bench.read_burst(index % 4, base + rng.randrange(0, 8) * 16, 7, 4, WRAP)
    await bench.run(4000, finish=False)
    assert bench.outstanding(), "reads finished while R was held back"
    assert bench.max_io_lines == IO_LINES, f"at most {bench.max_io_lines} lines held"
    bench.r_ready_chance = 0.8
    await bench.run(20000)
    assert bench.completed_reads == 64


@cocotb.test()
async def read_overtakes_slow_line(dut):
    """A read whose line is done 400 cycles late holds only its own ARID. A four-line read of another ARID
    behind it returns every beat first, and a later read of the slow read's ARID still waits for it."""
    slow = 0x2000_0000
    bench = Bench(dut, cocotb.RANDOM_SEED + 11, refuse_chance=0.0, ready_chance=1.0, slow_lines={slow // 64},
                  slow_delay=400)
    await bench.reset()
    bench.read_burst(1, slow, 3, 4, INCR)
    bench.read_burst(2, 0x2000_1000, 15, 4, INCR)
    bench.read_burst(1, 0x2000_2000, 3, 4, INCR)
    await bench.run(2000)
    order = [rid for _, rid in bench.read_log]
    assert order == [2, 1, 1], f"reads completed in ARID order {order}"
    slow_done = bench.read_log[1][0]
    assert bench.read_log[0][0] < slow_done - 300, f"ARID 2 completed in cycle {bench.read_log[0][0]}, " \
        f"the slow read in cycle {slow_done}"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic leaves every output quiet, and traffic runs again right after it."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    bench = Bench(dut, cocotb.RANDOM_SEED + 7)
    await bench.reset()
    for index in range(24):
        addr, length, size, burst = random_burst(rng, 0x5000_0000 + (index % 6) * 1024, 1024)
        if index % 2:
            bench.write_burst(index % 6, addr, length, size, burst)
        else:
            bench.read_burst(index % 6, addr, length, size, burst)
    await bench.run(rng.randrange(100, 300), finish=False)
    assert bench.outstanding(), "traffic ended before the reset"

    # the master and the home side are reset with the port
    after = Bench(dut, cocotb.RANDOM_SEED + 8)
    await after.reset(start_clock=False)
    for index in range(12):
        addr, length, size, burst = random_burst(rng, 0x6000_0000 + (index % 4) * 1024, 1024)
        after.write_burst(index % 4, addr, length, size, burst)
    await after.run(50000)
    for index in range(12):
        addr, length, size, burst = random_burst(rng, 0x6000_0000 + (index % 4) * 1024, 1024)
        after.read_burst(index % 4, addr, length, size, burst)
    await after.run(50000)
    after.final_memory_check()


def test_io():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/io/rtl.f", "rtl/io/checkers.f"])
