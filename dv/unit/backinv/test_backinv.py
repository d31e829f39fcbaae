import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import Layout, hold_reset, run_standalone

TOPLEVEL = "mhn_bi_engine"
TIMEOUT = 600

LINE_W = 42
SLOTS = 8
SLOT_BASE = 0x80
STATE_S, STATE_E = 1, 2


EVICT = Layout(("valid", 1), ("slot", 3), ("line", LINE_W), ("state", 2), ("presence", 16), ("partition", 3))
CREATE = Layout(("valid", 1), ("slot", 3), ("line", LINE_W), ("partition", 3))
SLOT_EVENT = Layout(("valid", 1), ("slot", 3))
SNOOP = Layout(("hid", 8), ("opcode", 2), ("targets", 16), ("line", LINE_W), ("fwd_home", 1), ("fwd_cluster", 4),
               ("fwd_txn_id", 8), ("owner_valid", 1), ("owner", 4))
STATUS = Layout(("snooped", 1), ("acks_done", 1), ("data_pending", 1), ("fwd_miss", 1), ("fwd_dirty", 1),
                ("data_from_cluster", 1))
ALLOC = Layout(("valid", 1), ("hid", 8), ("bind_line", 1), ("line", 6))
RELEASE = Layout(("valid", 1), ("line", 6))
MEM_WRITE = Layout(("hid", 8), ("line_addr", LINE_W), ("line", 6), ("partial", 1), ("release_line", 1))
HID_EVENT = Layout(("valid", 1), ("hid", 8))


class Victim:
    def __init__(self, slot, line, state, presence, dirty):
        self.slot, self.line, self.state, self.presence, self.dirty = slot, line, state, presence, dirty
        self.steps = []
        self.db_line = None
        self.start_at = None
        self.acks_at = None
        self.handed_at = None


class EngineBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.slots = [None] * SLOTS
        self.status = [0] * SLOTS
        self.finished = []
        self.errors = []
        self.pending_evicts = []
        self.next_db_line = 0
        self.ready_chance = 0.6
        self.free_seen = (0, 0)

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            assert len(self.errors) < 10, "\n".join(self.errors)

    def evict(self, line, state, presence, dirty):
        self.pending_evicts.append((line, state, presence, dirty))

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # the free slot seen in the previous cycle stays free, unless it was just filled
            evict = None
            free_valid, free_slot = self.free_seen
            if self.pending_evicts and free_valid and self.slots[free_slot] is None and random.random() < 0.7:
                line, state, presence, dirty = self.pending_evicts.pop(0)
                evict = Victim(free_slot, line, state, presence, dirty)
            start = None
            for victim in self.slots:
                if victim is not None and victim.start_at is not None and victim.start_at <= cycle:
                    start = victim
                    victim.start_at = None
                    break
            for victim in self.slots:
                if victim is not None and victim.acks_at is not None and victim.acks_at <= cycle:
                    self.status[victim.slot] = STATUS.pack(snooped=1, acks_done=1,
                                                           data_from_cluster=int(victim.dirty))
                    victim.acks_at = None
            handed = None
            for victim in self.slots:
                if victim is not None and victim.handed_at is not None and victim.handed_at <= cycle:
                    handed = victim
                    victim.handed_at = None
                    break
            self.drive(evict, start, handed)

            await ReadOnly()
            self.free_seen = (int(dut.bi_sf_free_valid.value), int(dut.bi_sf_free_slot.value))
            self.sample(evict, start, handed)

    def drive(self, evict, start, handed):
        dut = self.dut
        dut.sf_bi_evict.value = EVICT.pack(valid=1, slot=evict.slot, line=evict.line, state=evict.state,
                                           presence=evict.presence, partition=3) if evict else 0
        dut.trk_bi_slot_start.value = SLOT_EVENT.pack(valid=1, slot=start.slot) if start else 0
        dut.mem_wr_handed.value = HID_EVENT.pack(valid=1, hid=SLOT_BASE + handed.slot) if handed else 0
        dut.snp_bi_status.value = sum(status << (6 * slot) for slot, status in enumerate(self.status))
        dut.snp_bi_req_ready.value = int(random.random() < self.ready_chance)
        dut.db_bi_alloc_ready.value = int(random.random() < self.ready_chance)
        dut.db_bi_alloc_line.value = self.next_db_line
        dut.mem_bi_wr_ready.value = int(random.random() < self.ready_chance)

    def sample(self, evict, start, handed):
        dut = self.dut
        cycle = self.cycle
        if evict is not None:
            self.check(self.slots[evict.slot] is None, f"slot {evict.slot} offered while busy")
            self.slots[evict.slot] = evict
            evict.steps.append("evict")

        create = CREATE.unpack(dut.bi_trk_slot_create.value.to_unsigned())
        if create["valid"]:
            victim = self.slots[create["slot"]]
            self.check(victim is not None and victim.steps == ["evict"], f"create for slot {create['slot']}")
            if victim is not None:
                self.check(create["line"] == victim.line and create["partition"] == 3, "create payload")
                victim.steps.append("create")
                victim.start_at = cycle + random.randint(1, 12)

        alloc = ALLOC.unpack(dut.bi_db_alloc.value.to_unsigned())
        if alloc["valid"] and int(dut.db_bi_alloc_ready.value):
            self.check(alloc["bind_line"] == 0, "reservation binds a line")
            victim = self.slots[alloc["hid"] - SLOT_BASE]
            self.check(victim is not None and victim.state == STATE_E and victim.steps == ["evict", "create",
                                                                                            "start"],
                       f"reservation for hid {alloc['hid']:#x}")
            if victim is not None:
                victim.db_line = self.next_db_line
                victim.steps.append("reserve")
                self.next_db_line = (self.next_db_line + 1) % 64

        if int(dut.bi_snp_req_valid.value) and int(dut.snp_bi_req_ready.value):
            snoop = SNOOP.unpack(dut.bi_snp_req.value.to_unsigned())
            victim = self.slots[snoop["hid"] - SLOT_BASE]
            expected = ["evict", "create", "start"] + (["reserve"] if victim and victim.state == STATE_E else [])
            self.check(victim is not None and victim.steps == expected, f"snoop for hid {snoop['hid']:#x}")
            if victim is not None:
                owner = victim.presence.bit_length() - 1
                self.check(snoop["opcode"] == 0 and snoop["targets"] == victim.presence and
                           snoop["line"] == victim.line and snoop["owner_valid"] == int(victim.state == STATE_E) and
                           (victim.state != STATE_E or snoop["owner"] == owner), f"snoop payload {snoop}")
                victim.steps.append("snoop")
                victim.acks_at = cycle + random.randint(2, 15)
                self.status[victim.slot] = 0

        if int(dut.bi_mem_wr_valid.value) and int(dut.mem_bi_wr_ready.value):
            write = MEM_WRITE.unpack(dut.bi_mem_wr.value.to_unsigned())
            victim = self.slots[write["hid"] - SLOT_BASE]
            self.check(victim is not None and victim.dirty and victim.steps[-1] == "snoop", "memory write")
            if victim is not None:
                self.check(write["line_addr"] == victim.line and write["line"] == victim.db_line and
                           write["release_line"] == 1 and write["partial"] == 0, f"write payload {write}")
                victim.steps.append("write")
                victim.handed_at = cycle + random.randint(1, 6)

        release = RELEASE.unpack(dut.bi_db_release.value.to_unsigned())
        if release["valid"]:
            owners = [v for v in self.slots if v is not None and v.db_line == release["line"] and "release" not in
                      v.steps and v.steps[-1] == "snoop"]
            self.check(len(owners) == 1 and not owners[0].dirty, f"release of line {release['line']}")
            if owners:
                owners[0].steps.append("release")

        if start is not None:
            start.steps.append("start")
        if handed is not None:
            handed.steps.append("handed")

        done = SLOT_EVENT.unpack(dut.bi_trk_slot_done.value.to_unsigned())
        if done["valid"]:
            victim = self.slots[done["slot"]]
            self.check(victim is not None, f"done for free slot {done['slot']}")
            if victim is not None:
                if victim.state != STATE_E:
                    tail = ["snoop"]
                else:
                    tail = ["reserve", "snoop"] + (["write", "handed"] if victim.dirty else ["release"])
                self.check(victim.steps == ["evict", "create", "start"] + tail, f"slot {victim.slot} {victim.steps}")
                self.finished.append(victim)
                self.slots[done["slot"]] = None
                self.status[done["slot"]] = STATUS.pack(snooped=1, acks_done=1)

        valid = int(dut.bi_sf_slot_valid.value)
        for slot, victim in enumerate(self.slots):
            if victim is not None and victim is not evict:
                self.check(valid >> slot & 1, f"slot {slot} not shown valid")

    def finish(self):
        assert not self.errors, "\n".join(self.errors)


async def start_bench(dut):
    await hold_reset(dut, 3, ["sf_bi_evict", "trk_bi_slot_start", "mem_wr_handed", "snp_bi_status", "snp_bi_req_ready",
                              "db_bi_alloc_ready", "db_bi_alloc_line", "mem_bi_wr_ready"])
    await RisingEdge(dut.clk)
    bench = EngineBench(dut)
    cocotb.start_soon(bench.run())
    return bench


@cocotb.test()
async def eviction_sequences(dut):
    """Shared, clean E and dirty E victims, all eight slots busy, random back-pressure."""
    bench = await start_bench(dut)
    count = 300
    for index in range(count):
        state = random.choice((STATE_S, STATE_E))
        if state == STATE_E:
            presence = 1 << random.randrange(16)
        else:
            presence = random.randrange(1, 1 << 16)
        bench.evict(random.randrange(1 << LINE_W), state, presence, state == STATE_E and random.random() < 0.5)
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(bench.finished) == count:
            break
    assert len(bench.finished) == count, f"{len(bench.finished)} of {count} slots completed"
    bench.finish()


def test_backinv():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_slice_sim.f"])
