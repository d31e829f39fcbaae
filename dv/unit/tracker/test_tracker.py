import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mhn_tb.unit import hold_reset, pack, run_standalone, unpack, width

TOPLEVEL = "mhn_tracker_table"
BUILDS = ("default", "small")
TIMEOUT = 1800

# encodings of the interface
RS, RE, UP, WB, CE, AT, CR, RO, WU = 0, 1, 2, 3, 4, 5, 6, 8, 9
OP_NAMES = {RS: "ReadShared", RE: "ReadExclusive", UP: "Upgrade", WB: "WriteBack", CE: "CleanEvict",
            AT: "Atomic", RO: "ReadOnce", WU: "WriteUnique"}
INV, FWD_S, FWD_E = 0, 1, 2
DIR_I, DIR_S, DIR_E = 0, 1, 2
G_NONE, G_DATA_S, G_DATA_E, G_GRANT_M, G_NACK, G_COMP, G_WB_PULL, G_ATOMIC, G_IO_READ, G_IO_WRITE = range(10)
LOOKUP_DONE, LOOKUP_BEHIND_SLOT, LOOKUP_REPLAY_NO_SLOT = 0, 1, 2
RSPO_GRANT_M, RSPO_NACK, RSPO_WB_PULL, RSPO_COMP = 2, 3, 4, 5
DATO_DATA_S, DATO_DATA_E, DATO_ATOMIC = 0, 1, 2
SRC_LINE, SRC_IMMEDIATE = 0, 1
IO_REQUESTER = 16
DISCARD = 0xFF
SLOT_BASE = 0x80
AGENT_HOME = 17
DB_LINES = 64

CAM_SEARCH = [("valid", 1), ("line", 42), ("requester", 5), ("opcode", 4)]
ALLOC = [("valid", 1), ("opcode", 4), ("requester", 5), ("partition", 3), ("txn_id", 8), ("addr", 48),
         ("amo_op", 4), ("amo_size", 1), ("operand", 128), ("io_tag", 5), ("db_valid", 1), ("db_line", 6)]
FREE = [("valid", 1), ("requester", 5), ("partition", 3)]
LOOKUP = [("hid", 8), ("line", 42), ("requester", 5), ("partition", 3), ("opcode", 4)]
DECISION = [("snoop_valid", 1), ("snoop_op", 2), ("snoop_targets", 16), ("fwd_home", 1), ("need_db_line", 1),
            ("mem_read", 1), ("mem_read_on_miss", 1), ("wb_data_to_mem", 1), ("grant", 4), ("state_before", 2),
            ("state_after", 2), ("presence_before", 16), ("presence_after", 16)]
RESULT = [("valid", 1), ("hid", 8), ("outcome", 2), ("slot", 3), ("decision", width(DECISION))]
SLOT_CREATE = [("valid", 1), ("slot", 3), ("line", 42), ("partition", 3)]
SLOT_EVENT = [("valid", 1), ("slot", 3)]
SNOOP_REQ = [("hid", 8), ("opcode", 2), ("targets", 16), ("line", 42), ("fwd_home", 1), ("fwd_cluster", 4),
             ("fwd_txn_id", 8), ("owner_valid", 1), ("owner", 4)]
PULL = [("valid", 1), ("owner_hid", 8), ("line", 42), ("targets", 16), ("data_valid", 1), ("data_cluster", 4)]
STATUS = [("snooped", 1), ("acks_done", 1), ("data_pending", 1), ("fwd_miss", 1), ("fwd_dirty", 1),
          ("data_from_cluster", 1)]
HID_EVENT = [("valid", 1), ("hid", 8)]
DB_ALLOC = [("valid", 1), ("hid", 8), ("bind_line", 1), ("line", 6)]
DB_RELEASE = [("valid", 1), ("line", 6)]
DAT_CMD = [("opcode", 2), ("dst", 4), ("txn_id", 8), ("hid", 8), ("source", 2), ("line", 6), ("immediate", 64),
           ("error", 1), ("release_line", 1)]
DB_FILL = [("valid", 1), ("hid", 8), ("line", 6), ("error", 1)]
MEM_READ = [("hid", 8), ("line", 42), ("line_valid", 1), ("db_line", 6), ("direct", 1),
            ("direct_cmd", width(DAT_CMD))]
MEM_WRITE = [("hid", 8), ("line", 42), ("db_line", 6), ("partial", 1), ("release_line", 1)]
ALU_REQ = [("hid", 8), ("line", 6), ("op", 4), ("size", 1), ("offset", 6), ("operand", 128)]
ALU_DONE = [("valid", 1), ("hid", 8), ("old_value", 64), ("error", 1)]
IO_DONE = [("valid", 1), ("io_tag", 5), ("error", 1)]
RSP = [("opcode", 3), ("dst", 4), ("txn_id", 8), ("hid", 8), ("inv_valid", 1), ("inv_hid", 8), ("sender", 8)]
TAP = [("valid", 1), ("line", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5), ("txn_id", 8),
       ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2), ("hash", 32), ("targets", 16),
       ("hid", 8)]
LINE_REQ = [("valid", 1), ("line", 42)]
SNAP = [("valid", 1), ("hid", 8), ("requester", 5), ("opcode", 4), ("txn_id", 8), ("active", 1),
        ("looked_up", 1), ("granted", 1), ("compack_pending", 1)]


def bits(vector):
    return [c for c in range(16) if (vector >> c) & 1]


def decide(opcode, requester, entry):
    """Decision for one lookup, from the decision table of the specification."""
    state, presence = entry
    mine = (1 << requester) if requester < 16 else 0
    others = presence & ~mine
    d = {name: 0 for name, _ in DECISION}
    d["state_before"] = state
    d["presence_before"] = presence
    after = (state, presence)
    owner_other = state == DIR_E and presence != mine
    if opcode == RS:
        if owner_other:
            d.update(snoop_valid=1, snoop_op=FWD_S, snoop_targets=presence, need_db_line=1, mem_read_on_miss=1,
                     wb_data_to_mem=1, grant=G_DATA_S)
            after = (DIR_S, presence | mine)
        elif state == DIR_S and others:
            d.update(mem_read=1, grant=G_DATA_S)
            after = (DIR_S, presence | mine)
        else:
            d.update(mem_read=1, grant=G_DATA_E)
            after = (DIR_E, mine)
    elif opcode == RE:
        d["grant"] = G_DATA_E
        after = (DIR_E, mine)
        if owner_other:
            d.update(snoop_valid=1, snoop_op=FWD_E, snoop_targets=presence, mem_read_on_miss=1)
        else:
            d.update(mem_read=1)
            if state == DIR_S and others:
                d.update(snoop_valid=1, snoop_op=INV, snoop_targets=others)
    elif opcode == UP:
        if presence & mine:
            d["grant"] = G_GRANT_M
            if others:
                d.update(snoop_valid=1, snoop_op=INV, snoop_targets=others)
            after = (DIR_E, mine)
        else:
            d["grant"] = G_NACK
    elif opcode == WB:
        d["grant"] = G_WB_PULL
        if state == DIR_E and presence == mine:
            d.update(need_db_line=1, wb_data_to_mem=1)
            after = (DIR_I, 0)
        else:
            after = (state if others else DIR_I, others)
    elif opcode == CE:
        d["grant"] = G_COMP
        after = (state if others else DIR_I, others)
    elif opcode == AT:
        d.update(grant=G_ATOMIC, wb_data_to_mem=1)
        if presence:
            d.update(snoop_valid=1, snoop_op=INV, snoop_targets=presence)
        if state == DIR_E:
            d.update(need_db_line=1, mem_read_on_miss=1)
        else:
            d.update(mem_read=1)
        after = (DIR_I, 0)
    elif opcode == RO:
        d["grant"] = G_IO_READ
        if state == DIR_E:
            d.update(snoop_valid=1, snoop_op=FWD_S, snoop_targets=presence, fwd_home=1, need_db_line=1,
                     mem_read_on_miss=1, wb_data_to_mem=1)
            after = (DIR_S, presence)
        else:
            d["mem_read"] = 1
    elif opcode == WU:
        d.update(grant=G_IO_WRITE, wb_data_to_mem=1)
        if presence:
            d.update(snoop_valid=1, snoop_op=INV, snoop_targets=presence)
        if state == DIR_E:
            d["need_db_line"] = 1
        after = (DIR_I, 0)
    d["state_after"], d["presence_after"] = after
    return d


class Txn:
    """One accepted request as the reference sees it."""

    def __init__(self, hid, req, order, cycle):
        self.hid = hid
        self.req = req
        self.line = req["addr"] >> 6
        self.order = order
        self.accept_cycle = cycle
        self.cluster = req["requester"] & 0xF
        self.is_io = req["requester"] == IO_REQUESTER
        self.pulled = False
        self.pull_hid = DISCARD
        self.pull_data = False
        self.wbpull_sent = False
        self.looked = False
        self.lookups = 0
        self.decision = None
        self.line_held = None
        self.line_owned = False
        self.bound = False
        self.snoop_sent = False
        self.settled_cycle = None
        self.fwd_miss = False
        self.fwd_dirty = False
        self.cluster_data = False
        self.owner_pulled = False
        self.read_sent = False
        self.read_direct = False
        self.filled = False
        self.fill_error = False
        self.data_cmd_sent = False
        self.granted = False
        self.rsp_taken = False
        self.rsp_sent = False
        self.own_expected = False
        self.own_arrived = False
        self.write_sent = False
        self.write_needed = False
        self.handed = False
        self.alu_sent = False
        self.alu_done = False
        self.alu_error = False
        self.old_value = None
        self.io_done = False
        self.compack_needed = False
        self.compack_done = False
        self.delivered = False
        self.freed = False

    @property
    def name(self):
        return f"hid {self.hid} {OP_NAMES.get(self.req['opcode'], '?')} from {self.req['requester']} line {self.line:#x}"

    @property
    def grant(self):
        return self.decision["grant"] if self.decision else G_NONE

    @property
    def forward(self):
        return self.decision["snoop_valid"] and self.decision["snoop_op"] != INV

    @property
    def owner(self):
        if self.decision and self.decision["state_before"] == DIR_E:
            return bits(self.decision["presence_before"])[0]
        return None


class Status:
    """Acknowledgment state of one home id, as the snoop unit keeps it."""

    def __init__(self):
        self.pending = 0
        self.in_flight = False
        self.snooped = False
        self.data_pending = False
        self.fwd_miss = False
        self.fwd_dirty = False
        self.data_from_cluster = False

    def word(self):
        return pack(STATUS, {"snooped": int(self.snooped),
                             "acks_done": int(not self.in_flight and self.pending == 0),
                             "data_pending": int(self.data_pending), "fwd_miss": int(self.fwd_miss),
                             "fwd_dirty": int(self.fwd_dirty),
                             "data_from_cluster": int(self.data_from_cluster)})

    @property
    def settled(self):
        return not self.in_flight and self.pending == 0 and not self.data_pending


class Bench:
    def __init__(self, dut, seed, ready=0.85):
        self.dut = dut
        self.rng = random.Random(seed)
        free_width = len(dut.trk_ing_cam_i2) - 19
        self.tracker_w = free_width
        self.trackers = 1 << free_width
        self.cam_result = [("hit", 1), ("head_hid", 8), ("tail_hid", 8), ("duplicate", 1), ("free_valid", 1),
                           ("free_index", free_width)]
        # one RAS event per RSP in lane, lane 0 in the low bits
        self.ras_width = len(dut.trk_reg_ras) // 2
        self.ras_fields = [("valid", 1), ("kind", 3), ("line", 42), ("info", self.ras_width - 46)]
        self.cycle = 0
        self.ready = {name: ready for name in ("lookup", "snoop", "line", "data", "read", "write", "alu", "rsp")}
        self.errors = []

        # reference state
        self.directory = {}
        self.txns = {}
        self.history = []
        self.chains = defaultdict(list)
        self.order = 0
        self.ready_fifo = deque()
        self.strict_order = False
        self.lookup_log = []
        self.free_log = []
        self.start_log = []
        self.bi_taps = []
        self.accept_taps = []

        # ingress
        self.queue = deque()
        self.rsp_port = deque()
        self.rsp_hold = False
        self.i1 = None
        self.txn_next = defaultdict(int)
        self.accepting = None
        self.alloc_pull = None
        self.pulled_in_i2 = 0
        self.create_now = None
        self.read_error_chance = 0.0
        self.snap_line = None
        self.snap_waiting = False
        self.pull_taken = 0
        self.pulls_held = 0
        self.snapshots = []
        self.snap_stream = []
        self.bogus_compacks = []
        self.duplicate_log = []
        self.ras_log = []

        # filter
        self.filter_pipe = []
        self.outcome_override = {}
        self.slots = {}
        self.slot_done_at = {}
        self.pending_inserts = []
        self.pending_slot_removals = []

        # snoop unit and clusters
        self.status = [Status() for _ in range(self.trackers)]
        self.snoop_pipe = []
        self.events = defaultdict(list)
        self.compacks = deque()
        self.answer_policy = None
        self.compack_delay = (2, 8)
        self.hold_compack = set()

        # data buffer, memory, alu
        self.free_lines = list(range(DB_LINES))
        self.line_owner = {}
        self.sent_queue = deque()
        self.fill_queue = deque()
        self.handed_queue = deque()
        self.alu_queue = []
        self.io_lines = {}
        self.io_tag_next = 0
        self.memory_latency = (3, 12)

    # helpers

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            raise AssertionError(f"cycle {self.cycle}: {message}")

    def at(self, delay, action):
        self.events[self.cycle + delay].append(action)

    def read(self, name, fields=None):
        value = int(getattr(self.dut, name).value)
        return unpack(fields, value) if fields else value

    def chain_ids(self, line):
        return self.chains.get(line, [])

    def head_of(self, line):
        chain = self.chain_ids(line)
        return chain[0] if chain else None

    @staticmethod
    def hid_of(item):
        kind, value = item
        return value if kind == "t" else SLOT_BASE + value

    def entry(self, line):
        return self.directory.get(line, (DIR_I, 0))

    # reset

    async def reset(self):
        dut = self.dut
        self.drive_idle()
        await hold_reset(dut, 4)
        for _ in range(2):
            await RisingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        for name in ("ing_trk_search_i1", "ing_trk_alloc_i2", "sf_trk_result", "bi_trk_slot_create",
                     "bi_trk_slot_done", "snp_trk_pull", "snp_trk_compack", "snp_trk_compack_src",
                     "db_trk_sent", "db_trk_fill",
                     "mem_wr_handed", "alu_trk_done", "trc_trk_snap_req", "db_trk_alloc_line",
                     "ing_trk_rsp_left"):
            getattr(dut, name).value = 0
        for name in ("sf_trk_lookup_ready", "snp_trk_req_ready", "db_trk_alloc_ready", "db_trk_datout_ready",
                     "mem_trk_rd_ready", "mem_trk_wr_ready", "alu_trk_req_ready", "ing_trk_rsp_ready"):
            getattr(dut, name).value = 0
        dut.snp_trk_status.value = self.status_word()

    def status_word(self):
        word = 0
        for index in reversed(range(self.trackers)):
            word = (word << 6) | self.status[index].word()
        return word

    # stimulus

    def submit(self, opcode, requester, line, txn_id=None, partition=None, amo_op=0, amo_size=1, offset=0,
               operand=None, at=None):
        if txn_id is None:
            txn_id = self.txn_next[requester]
            self.txn_next[requester] = (txn_id + 1) % 256
        req = {"valid": 1, "opcode": opcode, "requester": requester,
               "partition": partition if partition is not None else requester % 8,
               "txn_id": txn_id,
               "addr": (line << 6) | (offset if opcode == AT else 0), "amo_op": amo_op, "amo_size": amo_size,
               "operand": operand if operand is not None else self.rng.getrandbits(128),
               "io_tag": 0, "db_valid": 0, "db_line": 0}
        if requester == IO_REQUESTER:
            req["io_tag"] = self.io_tag_next
            self.io_tag_next = (self.io_tag_next + 1) % 32
        self.queue.append((at if at is not None else 0, req))
        return req

    def outstanding(self, requester, line):
        """A cluster has at most one request per line at the home, and the I/O port is exempt."""
        if requester == IO_REQUESTER:
            return False
        return any(not t.freed and t.req["requester"] == requester and t.line == line
                   for t in self.txns.values()) or \
            any(req["requester"] == requester and req["addr"] >> 6 == line for _, req in self.queue) or \
            (self.i1 is not None and self.i1["requester"] == requester and self.i1["addr"] >> 6 == line)

    def create_slot(self, slot, line, partition=0):
        """Pulse bi_trk_slot_create in this cycle, moving the line's entry into the slot."""
        self.check(slot not in self.slots, f"slot {slot} already busy")
        self.slots[slot] = {"line": line, "entry": self.entry(line), "created": self.cycle, "started": False,
                            "partition": partition, "done_after": None}
        self.directory.pop(line, None)
        self.create_now = (slot, line, partition)

    def finish_slot(self, slot, after):
        self.slots[slot]["done_after"] = after

    # main loop

    async def step(self):
        # the neighbour models drive and sample at the falling edge
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for action in self.events.pop(self.cycle, []):
            action()
        dut = self.dut
        outputs = {
            "cam": self.read("trk_ing_cam_i2", self.cam_result),
            "free": self.read("trk_ing_free", FREE + [("index", len(self.dut.trk_ing_free.value) - width(FREE))]),
            "lookup_valid": self.read("trk_sf_lookup_valid"),
            "lookup": self.read("trk_sf_lookup", LOOKUP),
            "slot_start": self.read("trk_bi_slot_start", SLOT_EVENT),
            "snoop_valid": self.read("trk_snp_req_valid"),
            "snoop": self.read("trk_snp_req", SNOOP_REQ),
            "pulled": self.read("trk_snp_pulled"),
            "line": self.read("trk_db_alloc", DB_ALLOC),
            "release": self.read("trk_db_release", DB_RELEASE),
            "data_valid": self.read("trk_db_datout_valid"),
            "data": self.read("trk_db_datout", DAT_CMD),
            "read_valid": self.read("trk_mem_rd_valid"),
            "read": self.read("trk_mem_rd", MEM_READ),
            "write_valid": self.read("trk_mem_wr_valid"),
            "write": self.read("trk_mem_wr", MEM_WRITE),
            "alu_valid": self.read("trk_alu_req_valid"),
            "alu": self.read("trk_alu_req", ALU_REQ),
            "io": self.read("trk_io_done", IO_DONE),
            "rsp_valid": self.read("trk_ing_rsp_valid"),
            "rsp": self.read("trk_ing_rsp", RSP),
            "tap": self.read("trk_trc_tap_accept", TAP),
            "bi_tap": self.read("trk_trc_tap_bi_accept", TAP),
            "ras": [unpack(self.ras_fields, self.read("trk_reg_ras") >> (lane * self.ras_width)
                           & ((1 << self.ras_width) - 1)) for lane in range(2)],
            "snap": int(dut.trk_trc_snap.value),
        }
        if outputs["free"]["valid"]:
            outputs["free_hid"] = int(dut.u_progress.u_retire.retire_index_q.value)
        ready = {name: int(self.rng.random() < chance) for name, chance in self.ready.items()}
        # ingress holds at most two queued messages and one on RSP out
        ready["rsp"] = int(ready["rsp"] and len(self.rsp_port) < 3)

        # inputs of this cycle
        inputs = {}
        end_of_cycle = []
        self.slot_side(inputs, outputs, end_of_cycle)
        self.ingress_side(inputs, outputs, end_of_cycle)
        self.filter_side(inputs, outputs, ready)
        self.snoop_side(inputs, outputs, ready)
        self.buffer_side(inputs, outputs, ready)
        self.memory_side(inputs, outputs, ready)
        self.alu_side(inputs, outputs, ready)
        self.rsp_side(inputs, outputs, ready)
        self.observe(outputs)
        inputs["trc_trk_snap_req"] = pack(LINE_REQ, {"valid": 1, "line": self.snap_line}) \
            if self.snap_line is not None else 0
        self.snap_waiting = (self.snap_line is not None or self.snap_waiting) and bool(inputs["bi_trk_slot_create"])
        self.snap_line = None
        # the snapshot arrives two entries a cycle, done with the last pair
        if outputs["snap"]:
            pair = [unpack(SNAP, (outputs["snap"] >> (n * width(SNAP))) & ((1 << width(SNAP)) - 1))
                    for n in range(2)]
            self.snap_stream.extend(e for e in pair if e["valid"])
            if outputs["snap"] >> (2 * width(SNAP)):
                self.snapshots.append((self.cycle, self.snap_stream))
                self.snap_stream = []

        for name, value in inputs.items():
            getattr(dut, name).value = value
        dut.sf_trk_lookup_ready.value = ready["lookup"]
        dut.snp_trk_req_ready.value = ready["snoop"]
        dut.db_trk_datout_ready.value = ready["data"]
        dut.mem_trk_rd_ready.value = ready["read"]
        dut.mem_trk_wr_ready.value = ready["write"]
        dut.alu_trk_req_ready.value = ready["alu"]
        dut.ing_trk_rsp_ready.value = ready["rsp"]
        dut.snp_trk_status.value = self.status_word()

        await ReadOnly()
        self.check(int(dut.trk_snp_pull_taken.value) == self.pull_taken,
                   f"rule 5 search taken {int(dut.trk_snp_pull_taken.value)}, expected {self.pull_taken}")
        expect = unpack(HID_EVENT, int(dut.trk_snp_expect_data.value))
        own = None
        if outputs["rsp_valid"] and ready["rsp"]:
            rsp = outputs["rsp"]
            if rsp["opcode"] == RSPO_WB_PULL and rsp["hid"] == self.rsp_sender:
                own = rsp["hid"]
        self.check(expect["valid"] == int(own is not None) and (own is None or expect["hid"] == own),
                   f"expect_data {expect} for own WbPull {own}")

        # chain changes of this cycle, in the order the cam applies them
        for action in end_of_cycle:
            action()

    # back-invalidation slots

    def slot_side(self, inputs, outputs, end_of_cycle):
        create = 0
        done = 0
        if self.create_now:
            slot, line, partition = self.create_now
            create = pack(SLOT_CREATE, {"valid": 1, "slot": slot, "line": line, "partition": partition})
            self.at(1, lambda s=slot: self.pending_inserts.append(s))
        for slot, info in self.slots.items():
            if info["started"] and info["done_after"] is not None and self.cycle >= info["done_after"] \
                    and not info.get("done"):
                info["done"] = True
                done = pack(SLOT_EVENT, {"valid": 1, "slot": slot})
                self.at(1, lambda s=slot: self.pending_slot_removals.append(s))
                break
        inputs["bi_trk_slot_create"] = create
        inputs["bi_trk_slot_done"] = done
        self.create_now = None

        start = outputs["slot_start"]
        if start["valid"]:
            slot = start["slot"]
            self.check(slot in self.slots and self.head_of(self.slots[slot]["line"]) == ("s", slot),
                       f"slot {slot} started but is not at the head of its chain")
            self.check(not self.slots[slot]["started"], f"slot {slot} started twice")
            self.slots[slot]["started"] = True
            self.start_log.append((self.cycle, slot))

        tap = outputs["bi_tap"]
        if tap["valid"]:
            self.bi_taps.append(tap)

        # slot removal and insertion, one cycle after their pulses
        def removals():
            for slot in self.pending_slot_removals:
                self.remove_head(("s", slot))
                del self.slots[slot]
            self.pending_slot_removals.clear()

        def inserts():
            for slot in self.pending_inserts:
                self.insert_slot(slot)
            self.pending_inserts.clear()

        end_of_cycle.append(removals)
        end_of_cycle.append(inserts)

    def insert_slot(self, slot):
        info = self.slots[slot]
        chain = self.chains[info["line"]]
        follows = DISCARD
        if chain and chain[0][0] == "t" and self.txns[chain[0][1]].looked:
            follows = chain[0][1]
            chain.insert(1, ("s", slot))
        else:
            if chain and chain[0][0] == "t":
                head = self.txns[chain[0][1]]
                self.ready_fifo_remove(head.hid)
            chain.insert(0, ("s", slot))
        info["follows"] = follows
        self.at(2, lambda: self.check_bi_tap(slot, follows))

    def check_bi_tap(self, slot, follows):
        info = self.slots.get(slot)
        self.check(self.bi_taps, f"no back-invalidation accept record for slot {slot}")
        tap = self.bi_taps.pop(0)
        self.check(tap["txn_id"] == follows and tap["msg_type"] == 0x31 and tap["point"] == 2 and
                   tap["src"] == AGENT_HOME and tap["dst"] == AGENT_HOME and tap["hid"] == SLOT_BASE + slot and
                   (info is None or (tap["line"] == info["line"] and tap["partition"] == info["partition"])),
                   f"slot {slot} accept record {tap}, expected to follow {follows:#x}")

    def remove_head(self, item):
        line = self.item_line(item)
        chain = self.chains[line]
        self.check(chain and chain[0] == item, f"{item} leaves line {line:#x} but is not its head: {chain}")
        chain.pop(0)
        if not chain:
            del self.chains[line]
            return
        successor = chain[0]
        if successor[0] == "t":
            txn = self.txns[successor[1]]
            if not txn.pulled and not txn.looked:
                self.ready_fifo.append(txn.hid)

    def item_line(self, item):
        if item[0] == "t":
            return self.txns[item[1]].line
        return self.slots[item[1]]["line"]

    def ready_fifo_remove(self, hid):
        if hid in self.ready_fifo:
            self.ready_fifo.remove(hid)

    # ingress

    def expected_cam(self, req):
        line = req["addr"] >> 6
        chain = self.chain_ids(line)
        return {"hit": int(bool(chain)), "head_hid": self.hid_of(chain[0]) if chain else None,
                "tail_hid": self.hid_of(chain[-1]) if chain else None}

    @staticmethod
    def unanswered(txn):
        """A request whose grant, response or forward has not yet left can still be outstanding at its cluster."""
        forwarded = txn.snoop_sent and txn.forward and not txn.decision["fwd_home"]
        return txn.req["opcode"] != WB and not txn.granted and not txn.rsp_sent and not forwarded

    def expected_duplicate(self, req):
        """Duplicate flag as the i1 search sees the trackers, before this cycle's events."""
        if req["requester"] == IO_REQUESTER:
            return 0
        line = req["addr"] >> 6
        holders = [t for t in self.txns.values() if not t.freed and t.line == line]
        if self.accepting is not None and self.accepting.line == line:
            holders.append(self.accepting)
        return int(any(t.req["requester"] == req["requester"] and self.unanswered(t) for t in holders))

    def ingress_side(self, inputs, outputs, end_of_cycle):
        search = 0
        alloc = 0
        held = len([t for t in self.txns.values() if not t.freed])

        free = outputs["free"]
        if free["valid"]:
            hid = outputs["free_hid"]
            txn = self.txns.get(hid)
            self.check(txn is not None and not txn.freed, f"free of tracker {hid} that holds nothing")
            self.check(free["requester"] == txn.req["requester"] and free["partition"] == txn.req["partition"]
                       and free["index"] == hid, f"free {free} for {txn.name}")
            self.check_retire(txn)
            txn.freed = True
            self.free_log.append((self.cycle, hid))
            end_of_cycle.insert(0, lambda t=txn: self.remove_head(("t", t.hid)))

        i2 = self.i1
        self.i1 = None
        if i2 is not None:
            cam = outputs["cam"]
            expected = self.expected_cam(i2)
            self.check(cam["hit"] == expected["hit"], f"i2 hit {cam['hit']}, expected {expected['hit']} for {i2}")
            self.check(cam["duplicate"] == i2["_duplicate"],
                       f"i2 duplicate {cam['duplicate']}, expected {i2['_duplicate']} for {i2}")
            self.duplicate_log.append((i2["requester"], i2["addr"] >> 6, cam["duplicate"]))
            if expected["hit"]:
                self.check(cam["head_hid"] == expected["head_hid"] and cam["tail_hid"] == expected["tail_hid"],
                           f"i2 head/tail {cam['head_hid']:#x}/{cam['tail_hid']:#x}, expected "
                           f"{expected['head_hid']:#x}/{expected['tail_hid']:#x}")
            accept = cam["free_valid"] and (i2["requester"] != IO_REQUESTER or self.free_lines)
            if not cam["free_valid"]:
                self.check(held == self.trackers, "no free tracker while the reference has one")
            if accept:
                hid = cam["free_index"]
                self.check(hid not in self.txns or self.txns[hid].freed, f"free index {hid} is in use")
                if i2["requester"] == IO_REQUESTER:
                    line = self.free_lines.pop(0)
                    self.line_owner[line] = "io"
                    i2["db_valid"] = 1
                    i2["db_line"] = line
                fields = {name: i2[name] for name, _ in ALLOC}
                alloc = pack(ALLOC, fields)
                txn = Txn(hid, fields, self.order, self.cycle)
                self.order += 1
                self.accepting = txn
                end_of_cycle.append(lambda t=txn: self.link(t))
            else:
                self.queue.appendleft((0, i2))
        if self.queue and self.queue[0][0] <= self.cycle and not self.hold_ingress():
            _, req = self.queue.popleft()
            req["_duplicate"] = self.expected_duplicate(req)
            self.i1 = req
            search = pack(CAM_SEARCH, {"valid": 1, "line": req["addr"] >> 6, "requester": req["requester"],
                                       "opcode": req["opcode"]})
        inputs["ing_trk_search_i1"] = search
        inputs["ing_trk_alloc_i2"] = alloc

        tap = outputs["tap"]
        if tap["valid"]:
            self.accept_taps.append(tap)

    def hold_ingress(self):
        return False

    def link(self, txn):
        """Allocation at the end of i2, after this cycle's removals and insertions."""
        self.txns[txn.hid] = txn
        self.history.append(txn)
        chain = self.chains[txn.line]
        chain.append(("t", txn.hid))
        if len(chain) == 1:
            self.ready_fifo.append(txn.hid)
        self.accepting = None
        self.at(2, lambda t=txn: self.check_accept_tap(t))
        if self.alloc_pull is not None:
            pull = self.alloc_pull
            self.alloc_pull = None
            if pull[0] is txn:
                self.mark_pulled(txn, pull[1], pull[2])
                self.pulled_in_i2 += 1

    def check_accept_tap(self, txn):
        self.check(self.accept_taps, f"no accept record for {txn.name}")
        tap = self.accept_taps.pop(0)
        self.check(tap["line"] == txn.line and tap["msg_type"] == 0x30 and tap["point"] == 2 and
                   tap["src"] == txn.req["requester"] and tap["dst"] == AGENT_HOME and tap["txn_id"] == txn.hid
                   and tap["hid"] == txn.hid and tap["partition"] == txn.req["partition"], f"accept record {tap} for {txn.name}")

    def check_retire(self, txn):
        g = txn.grant
        self.check(txn.pulled or txn.looked, f"{txn.name} retires without a lookup")
        if txn.pulled:
            self.check(txn.wbpull_sent, f"pulled {txn.name} retires before its WbPull")
            return
        status = self.status[txn.hid]
        if txn.decision["snoop_valid"]:
            self.check(txn.snoop_sent and status.settled, f"{txn.name} retires before its acknowledgments")
        if g in (G_DATA_S, G_DATA_E, G_GRANT_M):
            self.check(txn.granted or txn.delivered, f"{txn.name} retires before its grant")
            self.check(txn.compack_done, f"{txn.name} retires before CompAck")
        if g in (G_NACK, G_COMP, G_WB_PULL):
            self.check(txn.rsp_sent, f"{txn.name} retires before its response")
        if g == G_WB_PULL and txn.own_expected:
            self.check(txn.own_arrived, f"{txn.name} retires before its data")
        if g == G_ATOMIC:
            self.check(txn.granted and txn.alu_done, f"{txn.name} retires before AtomicData")
        if g in (G_IO_READ, G_IO_WRITE):
            self.check(txn.io_done, f"{txn.name} retires before its i/o completion")
        if txn.write_needed or self.write_required(txn):
            self.check(txn.handed, f"{txn.name} retires before its memory write is handed")
        self.check(not txn.line_owned, f"{txn.name} retires holding buffer line {txn.line_held}")

    def txns_by_order(self, hid, cycle):
        """The transaction that held tracker hid at a cycle."""
        return next(t for t in reversed(self.history) if t.hid == hid and t.accept_cycle < cycle)

    def write_required(self, txn):
        g = txn.grant
        if g == G_DATA_S:
            return txn.cluster_data
        if g == G_WB_PULL:
            return txn.own_expected and bool(txn.decision["wb_data_to_mem"])
        if g == G_ATOMIC:
            return txn.alu_done and not txn.alu_error
        if g == G_IO_READ:
            return txn.cluster_data and (txn.fwd_dirty or txn.owner_pulled)
        return g == G_IO_WRITE

    # filter

    def filter_side(self, inputs, outputs, ready):
        result = 0
        due = [entry for entry in self.filter_pipe if entry[0] == self.cycle]
        for entry in due:
            self.filter_pipe.remove(entry)
            _, hid, outcome, slot, decision = entry
            result = pack(RESULT, {"valid": 1, "hid": hid, "outcome": outcome, "slot": slot,
                                   "decision": pack(DECISION, decision) if decision else 0})
            txn = self.txns[hid]
            if outcome == LOOKUP_DONE:
                txn.looked = True
                txn.decision = decision
                self.on_decision(txn)
            elif outcome == LOOKUP_BEHIND_SLOT:
                txn.behind = slot
            else:
                txn.replay = True
        inputs["sf_trk_result"] = result

        if outputs["lookup_valid"] and ready["lookup"]:
            lookup = outputs["lookup"]
            hid = lookup["hid"]
            txn = self.txns.get(hid)
            self.check(txn is not None and not txn.freed, f"lookup for idle tracker {hid}")
            self.check(lookup["line"] == txn.line and lookup["requester"] == txn.req["requester"] and
                       lookup["partition"] == txn.req["partition"] and lookup["opcode"] == txn.req["opcode"],
                       f"lookup {lookup} for {txn.name}")
            self.check(not txn.pulled, f"pulled {txn.name} looks up")
            self.check(not txn.looked, f"{txn.name} looks up after it was done")
            # only slots may stand ahead, when they came while the lookup was in flight
            ahead = self.chain_ids(txn.line)
            position = ahead.index(("t", hid)) if ("t", hid) in ahead else -1
            self.check(position >= 0 and all(kind == "s" for kind, _ in ahead[:position]),
                       f"{txn.name} looks up but the chain is {ahead}")
            if self.strict_order:
                self.check(self.ready_fifo and self.ready_fifo[0] == hid,
                           f"lookup {hid} out of order, expected {list(self.ready_fifo)[:4]}")
            self.ready_fifo_remove(hid)
            txn.lookups += 1
            self.lookup_log.append((self.cycle, hid))
            # decided in s2, two cycles on, against the slots and the directory then
            self.at(2, lambda t=txn: self.decide_lookup(t))

    def decide_lookup(self, txn):
        slot = next((s for s, info in self.slots.items() if info["line"] == txn.line and not info.get("done")),
                    None)
        outcome = self.outcome_override.pop(txn.hid, None)
        if slot is not None:
            self.filter_pipe.append((self.cycle + 1, txn.hid, LOOKUP_BEHIND_SLOT, slot, None))
        elif outcome is not None:
            self.filter_pipe.append((self.cycle + 1, txn.hid, outcome, 0, None))
        else:
            decision = decide(txn.req["opcode"], txn.req["requester"], self.entry(txn.line))
            state, presence = decision["state_after"], decision["presence_after"]
            if state == DIR_I:
                self.directory.pop(txn.line, None)
            else:
                self.directory[txn.line] = (state, presence)
            self.filter_pipe.append((self.cycle + 1, txn.hid, LOOKUP_DONE, 0, decision))

    def on_decision(self, txn):
        d = txn.decision
        g = d["grant"]
        txn.compack_needed = g in (G_DATA_S, G_DATA_E, G_GRANT_M)
        if g == G_IO_WRITE:
            txn.write_needed = True
        if g == G_WB_PULL and d["need_db_line"] and d["wb_data_to_mem"]:
            txn.write_needed = True

    # snoop unit and clusters

    def settled(self, txn):
        if not txn.decision or not txn.decision["snoop_valid"]:
            return True
        return txn.snoop_sent and self.status[txn.hid].snooped and self.status[txn.hid].settled

    def snoop_side(self, inputs, outputs, ready):
        pull = 0
        # the search port serves a slot create first, then a snapshot, and
        # the rule 5 search waits for a cycle with neither
        port_busy = bool(inputs["bi_trk_slot_create"]) or self.snap_line is not None or self.snap_waiting
        self.pull_taken = 0
        for entry in list(self.snoop_pipe):
            stage, txn, request = entry[:3]
            if stage == 1:
                pull = pack(PULL, {"valid": 1, "owner_hid": txn.hid, "line": txn.line,
                                   "targets": request["targets"], "data_valid": request["owner_valid"],
                                   "data_cluster": request["owner"]})
                if port_busy:
                    # the snoop unit holds S1 and takes no new request
                    ready["snoop"] = 0
                    self.pulls_held += 1
                    continue
                self.pull_taken = 1
                entry[0] = 2
                entry.append(self.expected_pull(txn, request))
            elif stage == 2:
                entry[0] = 3
                self.snoop_pipe.remove(entry)
                expected = entry[3]
                self.check(outputs["pulled"] == expected,
                           f"pulled clusters {outputs['pulled']:#x}, expected {expected:#x} for {txn.name}")
                self.commit_snoop(txn, request, outputs["pulled"])
        inputs["snp_trk_pull"] = pull
        self.pull_now = pull

        lanes = []
        sources = []
        while self.bogus_compacks and len(lanes) < 2:
            hid, source = self.bogus_compacks.pop(0)
            lanes.append(pack(HID_EVENT, {"valid": 1, "hid": hid}))
            sources.append(source)
        while self.compacks and len(lanes) < 2 and self.compacks[0][0] <= self.cycle:
            _, hid = self.compacks.popleft()
            lanes.append(pack(HID_EVENT, {"valid": 1, "hid": hid}))
            txn = self.txns[hid]
            sources.append(txn.cluster)
            self.check(txn.compack_needed and not txn.compack_done and not txn.freed,
                       f"CompAck for {txn.name} that needs none")
            txn.compack_done = True
        word = 0
        source_word = 0
        for lane in reversed(range(2)):
            word = (word << 9) | (lanes[lane] if lane < len(lanes) else 0)
            source_word = (source_word << 4) | (sources[lane] if lane < len(sources) else 0)
        inputs["snp_trk_compack"] = word
        inputs["snp_trk_compack_src"] = source_word

        if outputs["snoop_valid"] and ready["snoop"]:
            request = outputs["snoop"]
            txn = self.txns.get(request["hid"])
            self.check(txn is not None and txn.decision, f"snoop for tracker {request['hid']} without a decision")
            d = txn.decision
            self.check(d["snoop_valid"] and not txn.snoop_sent, f"unexpected snoop from {txn.name}")
            owner = txn.owner
            fwd = d["snoop_op"] != INV
            expected = {"hid": txn.hid, "opcode": d["snoop_op"], "targets": d["snoop_targets"], "line": txn.line,
                        "fwd_home": d["fwd_home"] if fwd else 0,
                        "fwd_cluster": txn.cluster if fwd and not d["fwd_home"] else 0,
                        "fwd_txn_id": txn.req["txn_id"] if fwd and not d["fwd_home"] else 0,
                        "owner_valid": int(owner is not None), "owner": owner if owner is not None else 0}
            self.check(request == expected, f"snoop {request}, expected {expected}")
            if owner is not None and not txn.is_io:
                self.check(txn.line_held is not None, f"{txn.name} snoops an owner before it holds a line")
            if txn.is_io:
                self.check(txn.bound, f"{txn.name} snoops before its i/o line is bound")
            txn.snoop_sent = True
            status = self.status[txn.hid]
            self.status[txn.hid] = Status()
            self.status[txn.hid].in_flight = True
            del status
            self.snoop_pipe.append([1, txn, request])

    def expected_pull(self, txn, request):
        """Clusters whose writebacks wait in the chain, including one being linked now."""
        found = 0
        for kind, value in self.chain_ids(txn.line)[1:]:
            if kind != "t":
                continue
            other = self.txns[value]
            if other.req["opcode"] == WB and not other.pulled and not other.is_io and \
                    (request["targets"] >> other.cluster) & 1:
                found |= 1 << other.cluster
                self.mark_pulled(other, txn.hid, request["owner_valid"] and other.cluster == request["owner"])
        incoming = self.accepting
        if incoming is not None and incoming.line == txn.line and incoming.req["opcode"] == WB and \
                not incoming.is_io and (request["targets"] >> incoming.cluster) & 1 and self.chain_ids(txn.line):
            found |= 1 << incoming.cluster
            self.alloc_pull = (incoming, txn.hid, request["owner_valid"] and incoming.cluster == request["owner"])
        return found

    def mark_pulled(self, other, owner_hid, data):
        other.pulled = True
        other.pull_hid = owner_hid
        other.pull_data = bool(data)
        self.ready_fifo_remove(other.hid)
        if data:
            self.txns[owner_hid].owner_pulled = True

    def commit_snoop(self, txn, request, pulled):
        status = Status()
        status.snooped = True
        status.pending = request["targets"] & ~pulled
        status.data_pending = bool(request["owner_valid"] and (pulled >> request["owner"]) & 1)
        self.status[txn.hid] = status
        for cluster in bits(status.pending):
            answer = self.choose_answer(txn, cluster)
            self.at(self.rng.randint(2, 9), lambda t=txn, c=cluster, a=answer: self.answer(t, c, a))

    def choose_answer(self, txn, cluster):
        if self.answer_policy:
            answer = self.answer_policy(txn, cluster)
            if answer:
                return answer
        d = txn.decision
        if d["snoop_op"] == INV:
            if txn.owner == cluster and self.rng.random() < 0.5:
                return "writeback"
            return "inv_ack"
        return self.rng.choice(["clean", "dirty", "miss"])

    def answer(self, txn, cluster, answer):
        status = self.status[txn.hid]
        self.check(status.pending >> cluster & 1, f"answer from {cluster} for {txn.name} with no pending bit")
        status.pending &= ~(1 << cluster)
        d = txn.decision
        if answer == "writeback":
            # forced writeback, whose data is used when the writer is the recorded owner
            if txn.owner == cluster:
                status.data_pending = True
                self.at(self.rng.randint(2, 6), lambda: self.data_lands(txn))
            return
        if answer == "inv_ack":
            return
        if answer == "miss":
            status.fwd_miss = True
            txn.fwd_miss = True
            return
        if answer == "dirty":
            status.fwd_dirty = True
            txn.fwd_dirty = True
        if d["fwd_home"] or (answer == "dirty" and d["snoop_op"] == FWD_S):
            status.data_pending = True
            self.at(self.rng.randint(1, 6), lambda: self.data_lands(txn))
        if not d["fwd_home"]:
            txn.delivered = True
            self.schedule_compack(txn)

    def data_lands(self, txn):
        status = self.status[txn.hid]
        self.check(status.data_pending, f"data for {txn.name} that expects none "
                   f"(decision {txn.decision}, freed {txn.freed}, snoop {txn.snoop_sent})")
        holder = txn.line_held
        self.check(holder is not None, f"data for {txn.name} with no buffer line")
        status.data_pending = False
        status.data_from_cluster = True
        if txn.grant == G_WB_PULL:
            txn.own_arrived = True
        else:
            txn.cluster_data = True

    def schedule_compack(self, txn):
        if txn.hid in self.hold_compack:
            return
        delay = self.rng.randint(*self.compack_delay)
        self.compacks.append((self.cycle + delay, txn.hid))
        self.compacks = deque(sorted(self.compacks))

    def release_compack(self, hid, delay=0):
        self.hold_compack.discard(hid)
        self.compacks.append((self.cycle + delay, hid))
        self.compacks = deque(sorted(self.compacks))

    async def run_releasing_compacks(self, cycles, delay, due=lambda txn: txn.granted):
        for _ in range(cycles):
            await self.step()
            for txn in self.txns.values():
                if not txn.freed and due(txn) and not txn.compack_done and \
                        all(h != txn.hid for _, h in self.compacks):
                    self.release_compack(txn.hid, delay=delay)

    # data buffer

    def buffer_side(self, inputs, outputs, ready):
        line_request = outputs["line"]
        alloc_ready = 0
        alloc_line = 0
        if line_request["valid"]:
            txn = self.txns.get(line_request["hid"])
            self.check(txn is not None and not txn.freed, f"line request from idle tracker {line_request}")
            if line_request["bind_line"]:
                self.check(txn.is_io and line_request["line"] == txn.req["db_line"] and not txn.bound,
                           f"bind {line_request} for {txn.name}")
                alloc_ready = 1
                alloc_line = line_request["line"]
                txn.bound = True
                txn.line_held = alloc_line
            elif ready["line"] and self.free_lines:
                d = txn.decision
                self.check(d is not None and (d["need_db_line"] or (d["snoop_valid"] and txn.owner is not None))
                           and txn.line_held is None and not txn.is_io, f"unneeded reservation by {txn.name}")
                alloc_ready = 1
                alloc_line = self.free_lines.pop(self.rng.randrange(len(self.free_lines)))
                self.line_owner[alloc_line] = txn.hid
                txn.line_held = alloc_line
                txn.line_owned = True
        inputs["db_trk_alloc_ready"] = alloc_ready
        inputs["db_trk_alloc_line"] = alloc_line

        release = outputs["release"]
        if release["valid"]:
            line = release["line"]
            owner = self.line_owner.get(line)
            txn = self.txns.get(owner) if isinstance(owner, int) else None
            self.check(txn is not None and txn.line_owned and txn.line_held == line,
                       f"release of line {line} owned by {owner}")
            self.free_line(line)
            txn.line_owned = False

        if outputs["data_valid"] and ready["data"]:
            command = outputs["data"]
            self.data_command(command)

        sent = 0
        if self.sent_queue and self.sent_queue[0][0] <= self.cycle:
            _, hid = self.sent_queue.popleft()
            sent = pack(HID_EVENT, {"valid": 1, "hid": hid})
            txn = self.txns[hid]
            txn.granted = True
            if txn.compack_needed:
                self.schedule_compack(txn)
        inputs["db_trk_sent"] = sent

        fill = 0
        if self.fill_queue and self.fill_queue[0][0] <= self.cycle:
            _, hid, line, error = self.fill_queue.popleft()
            fill = pack(DB_FILL, {"valid": 1, "hid": hid, "line": line, "error": int(error)})
            txn = self.txns[hid]
            txn.filled = True
            txn.fill_error = error
            if txn.line_held is None:
                txn.line_held = line
                txn.line_owned = True
        inputs["db_trk_fill"] = fill

    def free_line(self, line):
        self.check(line not in self.free_lines, f"line {line} freed twice")
        self.line_owner.pop(line, None)
        self.free_lines.append(line)

    def queue_sent(self, hid, delay):
        when = max([self.cycle + delay] + [w + 1 for w, _ in self.sent_queue])
        self.sent_queue.append((when, hid))

    def data_command(self, command):
        hid = command["hid"]
        txn = self.txns.get(hid)
        self.check(txn is not None and not txn.freed, f"dat out command for idle tracker {command}")
        self.check(self.settled(txn), f"{txn.name} sends data before every acknowledgment")
        if command["opcode"] == DATO_ATOMIC:
            self.check(txn.grant == G_ATOMIC and txn.alu_done and not txn.data_cmd_sent,
                       f"AtomicData {command} for {txn.name}")
            expected = {"opcode": DATO_ATOMIC, "dst": txn.cluster, "txn_id": txn.req["txn_id"], "hid": hid,
                        "source": SRC_IMMEDIATE, "line": 0, "immediate": txn.old_value, "error": int(txn.alu_error),
                        "release_line": 0}
        else:
            self.check(txn.grant in (G_DATA_S, G_DATA_E) and not txn.data_cmd_sent and not txn.read_direct,
                       f"data {command} for {txn.name}")
            self.check(not txn.delivered, f"{txn.name} sends data the owner delivered")
            self.check(txn.filled or txn.cluster_data, f"{txn.name} sends data it does not hold")
            write_after = txn.req["opcode"] == RS and txn.cluster_data
            expected = {"opcode": DATO_DATA_S if txn.grant == G_DATA_S else DATO_DATA_E, "dst": txn.cluster,
                        "txn_id": txn.req["txn_id"], "hid": hid, "source": SRC_LINE, "line": txn.line_held,
                        "immediate": 0, "error": int(txn.fill_error and not txn.cluster_data),
                        "release_line": int(not write_after)}
            if not write_after:
                self.free_line(txn.line_held)
                txn.line_owned = False
        self.check(command == expected, f"dat out {command}, expected {expected}")
        txn.data_cmd_sent = True
        self.queue_sent(hid, self.rng.randint(1, 4))

    # memory

    def memory_side(self, inputs, outputs, ready):
        if outputs["read_valid"] and ready["read"]:
            request = outputs["read"]
            txn = self.txns.get(request["hid"])
            self.check(txn is not None and txn.decision and not txn.read_sent, f"memory read {request}")
            d = txn.decision
            late = d["mem_read_on_miss"] and self.settled(txn) and \
                (txn.fwd_miss if txn.forward else not txn.cluster_data)
            self.check(d["mem_read"] or late, f"{txn.name} reads memory without need")
            self.check(request["line"] == txn.line, f"read line {request['line']:#x} for {txn.name}")
            held = txn.line_held is not None
            self.check(request["line_valid"] == int(held) and (not held or request["db_line"] == txn.line_held),
                       f"read {request} for {txn.name} holding line {txn.line_held}")
            if request["direct"]:
                self.check(txn.grant in (G_DATA_S, G_DATA_E) and self.settled(txn),
                           f"direct read for {txn.name} before its acknowledgments")
                cmd = unpack(DAT_CMD, request["direct_cmd"])
                expected = {"opcode": DATO_DATA_S if txn.grant == G_DATA_S else DATO_DATA_E, "dst": txn.cluster,
                            "txn_id": txn.req["txn_id"], "hid": txn.hid, "source": SRC_LINE,
                            "line": txn.line_held if held else 0, "immediate": 0, "error": 0, "release_line": 1}
                self.check(cmd == expected, f"direct command {cmd}, expected {expected}")
                if held:
                    txn.line_owned = False
                    line = txn.line_held
                    self.at(1, lambda l=line: self.free_line(l))
            else:
                self.check(request["direct_cmd"] == 0, f"direct command on a plain read {request}")
            txn.read_sent = True
            txn.read_direct = bool(request["direct"])
            latency = self.rng.randint(*self.memory_latency)
            error = self.rng.random() < self.read_error_chance
            self.at(latency, lambda t=txn, e=error: self.memory_data(t, e))

        if outputs["write_valid"] and ready["write"]:
            request = outputs["write"]
            txn = self.txns.get(request["hid"])
            self.check(txn is not None and not txn.write_sent, f"memory write {request}")
            self.check(self.settled(txn), f"{txn.name} writes memory before every acknowledgment")
            g = txn.grant
            if g == G_DATA_S:
                needed = txn.cluster_data and (txn.delivered or txn.granted)
            elif g == G_WB_PULL:
                needed = txn.own_arrived
            elif g == G_ATOMIC:
                needed = txn.alu_done and not txn.alu_error
            elif g == G_IO_READ:
                needed = txn.cluster_data and (txn.fwd_dirty or txn.owner_pulled)
            else:
                needed = g == G_IO_WRITE
            self.check(needed, f"unexpected memory write {request} from {txn.name}")
            expected = {"hid": txn.hid, "line": txn.line, "db_line": txn.line_held,
                        "partial": int(g == G_IO_WRITE and not txn.cluster_data),
                        "release_line": int(g != G_IO_READ)}
            self.check(request == expected, f"memory write {request}, expected {expected}")
            txn.write_sent = True
            txn.write_needed = True
            if request["release_line"]:
                txn.line_owned = False
            when = max([self.cycle + self.rng.randint(1, 5)] + [w + 1 for w, _ in self.handed_queue])
            self.handed_queue.append((when, txn.hid))

        handed = 0
        if self.handed_queue and self.handed_queue[0][0] <= self.cycle:
            _, hid = self.handed_queue.popleft()
            handed = pack(HID_EVENT, {"valid": 1, "hid": hid})
            txn = self.txns[hid]
            txn.handed = True
            if txn.grant != G_IO_READ:
                self.free_line(txn.line_held)
        inputs["mem_wr_handed"] = handed

    def memory_data(self, txn, error):
        if txn.read_direct:
            self.queue_sent(txn.hid, 1)
            return
        line = txn.line_held
        if line is None:
            if not self.free_lines:
                self.at(1, lambda: self.memory_data(txn, error))
                return
            line = self.free_lines.pop(0)
            self.line_owner[line] = txn.hid
        self.fill_queue.append((self.cycle, txn.hid, line, error))

    # alu

    def alu_side(self, inputs, outputs, ready):
        if outputs["alu_valid"] and ready["alu"]:
            request = outputs["alu"]
            txn = self.txns.get(request["hid"])
            self.check(txn is not None and txn.grant == G_ATOMIC and not txn.alu_sent, f"alu request {request}")
            self.check(self.settled(txn) and (txn.filled or txn.cluster_data),
                       f"{txn.name} starts the alu before its data")
            expected = {"hid": txn.hid, "line": txn.line_held, "op": txn.req["amo_op"],
                        "size": txn.req["amo_size"], "offset": txn.req["addr"] & 63, "operand": txn.req["operand"]}
            self.check(request == expected, f"alu request {request}, expected {expected}")
            txn.alu_sent = True
            error = txn.fill_error and not txn.cluster_data
            old = self.rng.getrandbits(64)
            self.at(self.rng.randint(2, 6), lambda t=txn, o=old, e=error: self.alu_finish(t, o, e))
        done = 0
        for entry in list(self.alu_queue):
            if entry[0] <= self.cycle:
                self.alu_queue.remove(entry)
                _, txn, old, error = entry
                done = pack(ALU_DONE, {"valid": 1, "hid": txn.hid, "old_value": old, "error": int(error)})
                txn.alu_done = True
                txn.alu_error = error
                txn.old_value = old
                break
        inputs["alu_trk_done"] = done

    def alu_finish(self, txn, old, error):
        self.alu_queue.append((self.cycle, txn, old, error))

    # rsp out and i/o

    def rsp_side(self, inputs, outputs, ready):
        inputs["ing_trk_rsp_left"] = 0
        if self.rsp_port and self.rsp_port[0][0] < self.cycle and not self.rsp_hold and \
                self.rng.random() < self.ready["rsp"]:
            _, leave = self.rsp_port.popleft()
            leave()
            inputs["ing_trk_rsp_left"] = 1
        if outputs["rsp_valid"] and ready["rsp"]:
            rsp = outputs["rsp"]
            hid = self.rsp_owner(rsp)
            self.rsp_sender = hid
            txn = self.txns[hid]
            if txn.pulled:
                expected = {"opcode": RSPO_WB_PULL, "dst": txn.cluster, "txn_id": txn.req["txn_id"],
                            "hid": txn.pull_hid if txn.pull_data else DISCARD, "inv_valid": 0, "inv_hid": 0,
                            "sender": hid}
                self.check(rsp == expected and not txn.rsp_taken, f"pulled WbPull {rsp}, expected {expected}")
                txn.rsp_taken = True
                self.rsp_port.append((self.cycle, lambda t=txn: self.pulled_rsp_left(t)))
                return
            g = txn.grant
            self.check(not txn.rsp_taken, f"second response from {txn.name}")
            if g == G_GRANT_M:
                self.check(self.settled(txn), f"GrantM for {txn.name} before every acknowledgment")
                expected_op, expected_hid = RSPO_GRANT_M, hid
            elif g == G_NACK:
                expected_op, expected_hid = RSPO_NACK, DISCARD
            elif g == G_COMP:
                expected_op, expected_hid = RSPO_COMP, DISCARD
            else:
                self.check(g == G_WB_PULL, f"response {rsp} from {txn.name}")
                own = bool(txn.decision["need_db_line"])
                if own:
                    self.check(txn.line_held is not None, f"own WbPull of {txn.name} before its line")
                expected_op, expected_hid = RSPO_WB_PULL, hid if own else DISCARD
            expected = {"opcode": expected_op, "dst": txn.cluster, "txn_id": txn.req["txn_id"],
                        "hid": expected_hid, "inv_valid": 0, "inv_hid": 0, "sender": hid}
            self.check(rsp == expected, f"response {rsp}, expected {expected}")
            txn.rsp_taken = True
            if g == G_WB_PULL and txn.decision["need_db_line"]:
                txn.own_expected = True
                self.status[hid].data_pending = True
            self.rsp_port.append((self.cycle, lambda t=txn: self.rsp_left(t)))

    def rsp_left(self, txn):
        """The response has left RSP out, so the cluster can answer it."""
        g = txn.grant
        txn.rsp_sent = True
        txn.wbpull_sent = g == G_WB_PULL
        if g == G_GRANT_M:
            txn.granted = True
            self.schedule_compack(txn)
        if txn.own_expected:
            self.at(self.rng.randint(2, 6), lambda t=txn: self.data_lands(t))

    def pulled_rsp_left(self, txn):
        txn.wbpull_sent = True
        if txn.pull_data:
            owner = self.txns[txn.pull_hid]
            self.at(self.rng.randint(1, 5), lambda o=owner: self.data_lands(o))

    def rsp_owner(self, rsp):
        """Tracker of a response, by requester and txn_id among the live ones."""
        matches = [t.hid for t in self.txns.values()
                   if not t.freed and t.cluster == rsp["dst"] and t.req["txn_id"] == rsp["txn_id"]
                   and not t.is_io and (t.pulled or t.looked)]
        self.check(len(matches) == 1, f"response {rsp} matches trackers {matches}")
        return matches[0]

    def observe(self, outputs):
        io = outputs["io"]
        if io["valid"]:
            matches = [t for t in self.txns.values() if not t.freed and t.is_io and t.req["io_tag"] == io["io_tag"]]
            self.check(len(matches) == 1, f"i/o completion {io} matches {len(matches)} trackers")
            txn = matches[0]
            self.check(self.settled(txn) and not txn.io_done, f"i/o completion for {txn.name}")
            if txn.grant == G_IO_READ:
                self.check(txn.filled or txn.cluster_data, f"ReadOnce {txn.name} completes without data")
                if txn.write_needed or (txn.cluster_data and (txn.fwd_dirty or txn.owner_pulled)):
                    self.check(txn.handed, f"ReadOnce {txn.name} completes before its memory write")
                self.check(io["error"] == int(txn.fill_error and not txn.cluster_data), f"i/o error {io}")
                line = txn.req["db_line"]
                self.at(2, lambda l=line: self.free_line(l))
            else:
                self.check(txn.handed and io["error"] == 0, f"WriteUnique {txn.name} completes early")
            txn.io_done = True
        for ras in outputs["ras"]:
            if ras["valid"]:
                self.ras_log.append(ras)
                self.check(getattr(self, "expect_ras", False), f"unexpected ras event {ras}")

    # running

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        live = [t for t in self.txns.values() if not t.freed]
        return bool(live or self.queue or self.i1 is not None or self.slots)

    async def drain(self, limit=4000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        live = [t.name for t in self.txns.values() if not t.freed]
        self.check(not live, f"trackers never retired: {live[:6]}")
        self.check(not self.queue, "requests never accepted")
        await self.run(12)
        self.check(sorted(self.free_lines) == list(range(DB_LINES)),
                   f"buffer lines leaked: {sorted(set(range(DB_LINES)) - set(self.free_lines))}")
        self.check(not self.accept_taps and not self.bi_taps, "extra accept records")
        self.dut._log.info(f"cycle {self.cycle}: {len(self.history)} accepted, {len(self.lookup_log)} lookups, "
                           f"{len(self.free_log)} retired, {sum(t.pulled for t in self.history)} pulled")


async def start(dut, seed=None, **knobs):
    seed = seed if seed is not None else cocotb.RANDOM_SEED
    bench = Bench(dut, seed, **knobs)
    await bench.reset()
    return bench


def cluster_line(index):
    return 0x1000 + index * 0x1235


def set_entry(bench, line, state, holders):
    presence = 0
    for cluster in holders:
        presence |= 1 << cluster
    bench.directory[line] = (state, presence)


# tests


@cocotb.test()
async def read_shared_rows(dut):
    """Every ReadShared row, including each answer of an E owner."""
    bench = await start(dut)
    rows = [("miss", None), ("own", None), ("shared_alone", None), ("shared", None), ("owner_clean", "clean"),
            ("owner_dirty", "dirty"), ("owner_miss", "miss")]
    answers = {}
    bench.answer_policy = lambda txn, cluster: answers.get(txn.line)
    for index, (row, answer) in enumerate(rows):
        line = cluster_line(index)
        if row == "own":
            set_entry(bench, line, DIR_E, [1])
        elif row == "shared_alone":
            set_entry(bench, line, DIR_S, [1])
        elif row == "shared":
            set_entry(bench, line, DIR_S, [2, 5])
        elif row.startswith("owner"):
            set_entry(bench, line, DIR_E, [7])
        answers[line] = answer
        bench.submit(RS, 1, line)
    await bench.drain()
    grants = {t.line: t.grant for t in bench.history}
    assert grants[cluster_line(0)] == G_DATA_E and grants[cluster_line(3)] == G_DATA_S


@cocotb.test()
async def read_shared_owner_pulled(dut):
    """A ReadShared forwarded to an owner whose WriteBack waits behind it takes the WriteBack's data."""
    bench = await start(dut)
    line = cluster_line(40)
    set_entry(bench, line, DIR_E, [6])
    bench.ready["snoop"] = 0.0
    bench.submit(RS, 2, line)
    bench.submit(WB, 6, line, at=4)
    await bench.run(30)
    bench.ready["snoop"] = 1.0
    await bench.drain()
    wb = next(t for t in bench.history if t.req["opcode"] == WB)
    reader = next(t for t in bench.history if t.req["opcode"] == RS)
    assert wb.pulled and wb.pull_data and wb.pull_hid == reader.hid and wb.lookups == 0
    assert reader.owner_pulled and reader.cluster_data and reader.handed


@cocotb.test()
async def request_rows(dut):
    """Every row of the other requests, each answer of the snoop targets drawn at random."""
    bench = await start(dut)
    cases = [
        (RE, 1, None, []), (RE, 1, DIR_E, [1]), (RE, 1, DIR_S, [1, 3, 4]), (RE, 1, DIR_E, [9]),
        (UP, 2, DIR_S, [2, 3]), (UP, 2, DIR_E, [2]), (UP, 2, DIR_S, [3]), (UP, 2, None, []),
        (WB, 3, DIR_E, [3]), (WB, 3, DIR_S, [3, 4]), (WB, 3, None, []),
        (CE, 4, DIR_S, [4, 5]), (CE, 4, None, []),
        (AT, 5, None, []), (AT, 5, DIR_S, [5, 6]), (AT, 5, DIR_E, [5]), (AT, 5, DIR_E, [8]),
        (RO, IO_REQUESTER, None, []), (RO, IO_REQUESTER, DIR_S, [1, 2]), (RO, IO_REQUESTER, DIR_E, [10]),
        (WU, IO_REQUESTER, None, []), (WU, IO_REQUESTER, DIR_S, [1, 2]), (WU, IO_REQUESTER, DIR_E, [11]),
    ]
    for repeat in range(3):
        for index, (opcode, requester, state, holders) in enumerate(cases):
            line = cluster_line(100 + repeat * 50 + index)
            if state is not None:
                set_entry(bench, line, state, holders)
            bench.submit(opcode, requester, line, amo_op=bench.rng.randrange(10),
                         amo_size=bench.rng.getrandbits(1), offset=bench.rng.randrange(0, 64, 8))
        await bench.drain()


@cocotb.test()
async def response_sent_when_it_leaves(dut):
    """A Comp, Nack or discarded WbPull held on RSP out keeps its tracker, and
    the next request for the line is not looked up until it leaves."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    cases = [(CE, 4, DIR_S, [4, 5]), (UP, 2, DIR_S, [3]), (WB, 3, DIR_S, [3, 4])]
    for index, (opcode, requester, state, holders) in enumerate(cases):
        line = cluster_line(700 + index)
        set_entry(bench, line, state, holders)
        bench.rsp_hold = True
        bench.submit(opcode, requester, line)
        bench.submit(RS, 9, line)
        await bench.run(40)
        first, second = [t for t in bench.history if t.line == line]
        assert first.rsp_taken and not first.rsp_sent, f"{first.name} response not held at ingress"
        assert not first.freed, f"{first.name} retired before its response left"
        assert not second.looked, f"{second.name} looked up while the response was held"
        bench.rsp_hold = False
        await bench.drain()
        assert first.freed and second.freed and second.looked


@cocotb.test()
async def chains_in_accept_order(dut):
    """Many clusters on a few lines: each line looks up in accept order, one at a time."""
    bench = await start(dut)
    lines = [cluster_line(200 + n) for n in range(4)]
    for _ in range(600):
        requester = bench.rng.randrange(17)
        line = bench.rng.choice(lines)
        if bench.rng.random() < 0.7 and not bench.outstanding(requester, line):
            if requester == IO_REQUESTER:
                opcode = bench.rng.choice([RO, WU])
            else:
                opcode = bench.rng.choice([RS, RS, RE, UP, CE, WB, AT])
            bench.submit(opcode, requester, line)
        await bench.step()
    await bench.drain(8000)
    for line in lines:
        looked = [bench.txns_by_order(hid, cycle) for cycle, hid in bench.lookup_log]
        order = [t.order for t in looked if t.line == line and not t.pulled]
        assert order == sorted(order), f"line {line:#x} looked up out of accept order"


@cocotb.test()
async def tail_retires_around_i2(dut):
    """A same-line request is swept across the retirement of the tail (DR-4)."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    deltas = set()
    for offset in range(-6, 7):
        line = cluster_line(300 + offset + 6)
        set_entry(bench, line, DIR_S, [3])
        bench.hold_compack = set(range(bench.trackers))
        bench.submit(RS, 1, line)
        first = None
        for _ in range(60):
            await bench.step()
            first = next((t for t in bench.history if t.line == line), None)
            if first and first.granted:
                break
        assert first and first.granted
        # the CompAck lets the tail retire, the pick and the removal follow it
        bench.hold_compack.clear()
        bench.release_compack(first.hid, delay=6)
        bench.submit(RS, 2, line, at=bench.cycle + 6 + offset)
        await bench.drain()
        second = next(t for t in bench.history if t.line == line and t.req["requester"] == 2)
        free_first = next(c for c, h in bench.free_log if h == first.hid and c > first.accept_cycle)
        look_second = next(c for c, h in bench.lookup_log if h == second.hid and c > second.accept_cycle)
        assert look_second > free_first and second.lookups == 1
        deltas.add(second.accept_cycle - free_first)
    assert {-1, 0, 1} <= deltas, f"window not covered: {sorted(deltas)}"


@cocotb.test()
async def back_to_back_same_line(dut):
    """Requests to one line on consecutive cycles link behind each other."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    line = cluster_line(400)
    for cluster in range(12):
        bench.submit(RS, cluster, line)
    await bench.drain()
    order = [hid for _, hid in bench.lookup_log]
    accepted = [t.hid for t in bench.history]
    assert order == accepted


@cocotb.test()
async def oldest_first_lookups(dut):
    """Ready trackers look up in the order they became ready."""
    bench = await start(dut)
    bench.strict_order = True
    bench.ready["lookup"] = 0.0
    lines = [cluster_line(500 + n) for n in range(6)]
    for n in range(40):
        bench.submit(bench.rng.choice([RS, RE, CE]), n % 16, lines[n % 6] + (n // 6) * 0x10000)
    for _ in range(60):
        await bench.step()
    bench.ready["lookup"] = 0.4
    await bench.drain()


@cocotb.test()
async def every_tracker_in_use(dut):
    """With every tracker held, i2 shows no free tracker until one retires, then the lowest free one."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    bench.hold_compack = set(range(bench.trackers))
    extra = 10
    for n in range(bench.trackers + extra):
        bench.submit(RS, n % 16, cluster_line(2000 + n))
    for _ in range(bench.trackers + 60):
        await bench.step()
    live = [t for t in bench.txns.values() if not t.freed]
    assert len(live) == bench.trackers and len(bench.queue) >= extra - 1
    assert int(dut.trk_ing_cam_i2.value) & (1 << bench.tracker_w) == 0, "free_valid with every tracker held"
    bench.hold_compack.clear()
    for txn in sorted(live, key=lambda t: -t.hid)[:extra]:
        bench.release_compack(txn.hid, delay=1)
    await bench.run_releasing_compacks(400, delay=3)
    await bench.drain()
    assert len(bench.history) == bench.trackers + extra


@cocotb.test()
async def slot_behind_looked_up(dut):
    """A slot goes directly behind an active transaction that has looked up, ahead of its waiters."""
    bench = await start(dut)
    line = cluster_line(600)
    set_entry(bench, line, DIR_S, [2])
    bench.hold_compack = set(range(bench.trackers))
    bench.submit(RS, 1, line)
    bench.submit(RS, 3, line)
    bench.submit(RE, 4, line)
    active = None
    for _ in range(80):
        await bench.step()
        active = next((t for t in bench.history if t.req["requester"] == 1), None)
        if active and active.granted:
            break
    assert active and active.granted
    bench.create_slot(2, line, partition=5)
    await bench.run(6)
    assert bench.slots[2]["follows"] == active.hid and not bench.slots[2]["started"]
    assert bench.chains[line][:2] == [("t", active.hid), ("s", 2)]
    bench.finish_slot(2, bench.cycle + 10)
    bench.hold_compack.clear()
    bench.release_compack(active.hid, delay=3)
    await bench.drain()
    start_cycle = next(c for c, s in bench.start_log if s == 2)
    free_active = next(c for c, h in bench.free_log if h == active.hid)
    waiters = [c for c, h in bench.lookup_log if h != active.hid]
    assert start_cycle > free_active and waiters and min(waiters) > start_cycle


@cocotb.test()
async def slot_ahead_of_waiters(dut):
    """A slot created as the line's first transaction moves from ready to looked up (SR-5)."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    seen = set()
    for delay in range(12):
        line = cluster_line(700 + delay)
        set_entry(bench, line, DIR_E, [9])
        bench.submit(RS, 1, line)
        bench.submit(RE, 2, line)
        await bench.run(delay)
        slot = delay % 8
        bench.create_slot(slot, line)
        await bench.run(4)
        first = next(t for t in bench.history if t.line == line and t.req["requester"] == 1)
        follows = bench.slots[slot]["follows"]
        if follows == DISCARD:
            assert bench.chains[line][0] == ("s", slot)
        else:
            assert follows == first.hid and bench.chains[line][1] == ("s", slot)
        bench.finish_slot(slot, bench.cycle + 15)
        await bench.drain()
        behind = getattr(first, "behind", None) is not None
        if follows != DISCARD:
            seen.add("behind")
        else:
            seen.add("in flight" if behind else "ahead")
        looks = [c for c, h in bench.lookup_log if h == first.hid and c > first.accept_cycle]
        assert len(looks) == (2 if behind else 1)
    assert seen == {"ahead", "in flight", "behind"}, seen


@cocotb.test()
async def slot_on_idle_line_with_requests(dut):
    """A slot on a line without a chain, created around the arrival of requests to that line."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    for offset in range(-2, 4):
        line = cluster_line(800 + offset + 2)
        set_entry(bench, line, DIR_S, [1, 2])
        bench.submit(RS, 3, line, at=bench.cycle + 3 + offset)
        bench.submit(RS, 4, line, at=bench.cycle + 4 + offset)
        await bench.run(2)
        bench.create_slot(offset + 2, line)
        bench.finish_slot(offset + 2, bench.cycle + 12)
        await bench.drain()


@cocotb.test()
async def snapshot_of_line(dut):
    """The snapshot shows every entry of a line in home txn_id order, trackers before slots, and a
    line without entries ends at once."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    bench.hold_compack = set(range(bench.trackers))
    busy = cluster_line(1300)
    quiet = cluster_line(1301)
    for cluster in range(11):
        bench.submit(RS, cluster, busy)
    bench.submit(RS, 1, quiet)
    bench.submit(RE, 2, quiet)
    await bench.run(40)
    bench.create_slot(3, quiet)
    await bench.run(4)
    for line, count in ((busy, 11), (quiet, 3), (cluster_line(1302), 0)):
        bench.snapshots.clear()
        bench.snap_line = line
        await bench.run(16)
        holders = sorted([t.hid for t in bench.txns.values() if not t.freed and t.line == line])
        holders += [SLOT_BASE + s for s, info in bench.slots.items() if info["line"] == line]
        assert len(bench.snapshots) == 1, bench.snapshots
        shown = bench.snapshots[0][1]
        assert [e["hid"] for e in shown] == holders and len(shown) == count, (shown, holders)
        chain = bench.chain_ids(line)
        for e in shown:
            if e["hid"] >= SLOT_BASE:
                assert (e["requester"], e["opcode"], e["txn_id"]) == (AGENT_HOME, 10, DISCARD)
                assert e["active"] == int(chain[0] == ("s", e["hid"] - SLOT_BASE))
            else:
                txn = bench.txns[e["hid"]]
                assert (e["requester"], e["opcode"], e["txn_id"]) == \
                    (txn.req["requester"], txn.req["opcode"], txn.req["txn_id"])
                assert e["active"] == int(chain[0] == ("t", txn.hid)) and e["looked_up"] == int(txn.looked)
                assert e["granted"] == int(txn.granted) and e["compack_pending"] == int(txn.looked and
                                                                                       txn.compack_needed)
    bench.hold_compack.clear()
    for txn in bench.txns.values():
        if txn.granted and not txn.compack_done:
            bench.release_compack(txn.hid, delay=1)
    bench.finish_slot(3, bench.cycle + 5)
    await bench.run_releasing_compacks(600, delay=1)
    await bench.drain()


@cocotb.test()
async def unexpected_compack(dut):
    """A CompAck for a tracker that waits for none is logged as a protocol error, two lanes at once included."""
    bench = await start(dut)
    bench.expect_ras = True
    bench.hold_compack = set(range(bench.trackers))
    line = cluster_line(1400)
    bench.submit(RS, 5, line)
    await bench.run(30)
    txn = bench.history[0]
    assert txn.granted and not txn.compack_done
    bench.bogus_compacks = [(7, 6), (SLOT_BASE + 1, 11)]
    await bench.run(2)
    bench.bogus_compacks = [(9, 15)]
    await bench.run(6)
    assert len(bench.ras_log) == 3, bench.ras_log
    info_mask = (1 << bench.ras_fields[-1][1]) - 1
    for ras, (hid, source) in zip(bench.ras_log, [(7, 6), (SLOT_BASE + 1, 11), (9, 15)]):
        # kind 0 (unexpected response), channel 1 (RSP in), source, opcode 4 (CompAck), then the txn_id
        expected = ((hid << 16) | (4 << 12) | (source << 8) | (1 << 4)) & info_mask
        assert ras["kind"] == 5 and ras["line"] == 0 and ras["info"] == expected, ras
    bench.hold_compack.clear()
    bench.release_compack(txn.hid, delay=1)
    await bench.drain()
    assert len(bench.ras_log) == 3


@cocotb.test()
async def unexpected_compack_burst(dut):
    """Two unexpected CompAcks per cycle over several cycles are all reported."""
    bench = await start(dut)
    bench.expect_ras = True
    errors = [(5 + n % 3, n % 16) for n in range(12)]
    bench.bogus_compacks = list(errors)
    await bench.run(30)
    assert len(bench.ras_log) == len(errors), bench.ras_log
    for ras, (hid, source) in zip(bench.ras_log[:4], errors[:4]):
        assert ras["info"] & 0xFF0F00 == (hid << 16) | (source << 8), ras


@cocotb.test()
async def duplicate_requests(dut):
    """A second request from a cluster counts as a duplicate only while its first is still unanswered."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    bench.hold_compack = set(range(bench.trackers))
    waiting = cluster_line(1600)
    forwarded = cluster_line(1601)
    set_entry(bench, waiting, DIR_S, [7])
    set_entry(bench, forwarded, DIR_E, [5])
    bench.answer_policy = lambda txn, cluster: "clean" if txn.forward else None
    bench.submit(RS, 2, waiting)
    bench.submit(RS, 1, waiting)
    await bench.run(6)
    bench.submit(RE, 1, waiting)
    bench.submit(RE, 3, forwarded)
    for _ in range(40):
        await bench.step()
        reader = next((t for t in bench.history if t.line == forwarded), None)
        if reader is not None and reader.snoop_sent:
            break
    bench.submit(WB, 3, forwarded)
    bench.submit(CE, 3, waiting)
    await bench.run(8)
    log = {(requester, line): flag for requester, line, flag in bench.duplicate_log}
    assert log[(1, waiting)] == 1, "a request behind its cluster's waiting request is a duplicate"
    assert log[(3, forwarded)] == 0, "a request after a forward to its cluster is not a duplicate"
    assert log[(3, waiting)] == 0
    bench.hold_compack.clear()
    for txn in bench.history:
        if txn.compack_needed and (txn.granted or txn.delivered) and not txn.compack_done:
            bench.release_compack(txn.hid, delay=1)
    await bench.run_releasing_compacks(300, delay=2,
                                       due=lambda txn: txn.compack_needed and (txn.granted or txn.delivered))
    await bench.drain()


@cocotb.test()
async def replay_without_slot(dut):
    """LOOKUP_REPLAY_NO_SLOT waits for any slot to complete, then looks up again."""
    bench = await start(dut)
    slot_line = cluster_line(901)
    set_entry(bench, slot_line, DIR_S, [4])
    bench.create_slot(1, slot_line)
    await bench.run(3)
    for t in range(bench.trackers):
        bench.outcome_override[t] = LOOKUP_REPLAY_NO_SLOT
    for n in range(3):
        bench.submit(RS, 2 + n, cluster_line(900) + n * 0x40000)
    await bench.run(30)
    waiting = [t for t in bench.history if getattr(t, "replay", False) and not t.looked]
    assert len(waiting) == 3 and all(t.lookups == 1 for t in waiting)
    bench.outcome_override.clear()
    bench.finish_slot(1, bench.cycle + 2)
    await bench.drain()
    assert all(t.lookups == 2 for t in waiting)


@cocotb.test()
async def writeback_pulled_in_i2(dut):
    """A WriteBack waiting in the chain, linked in i2 in the cycle of the pull search, or too late for it."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    outcomes = []
    for delay in range(0, 28):
        line = cluster_line(1000 + delay)
        set_entry(bench, line, DIR_E, [6])
        bench.submit(RE, 2, line)
        bench.submit(WB, 6, line, at=bench.cycle + delay)
        before = bench.pulled_in_i2
        await bench.drain()
        wb = next(t for t in bench.history if t.line == line and t.req["opcode"] == WB)
        outcomes.append("i2" if bench.pulled_in_i2 > before else ("chain" if wb.pulled else "late"))
    assert {"i2", "chain", "late"} <= set(outcomes), outcomes


@cocotb.test()
async def pull_waits_for_search_port(dut):
    """The rule 5 search waits while a slot create or a snapshot takes the search port, and then
    still pulls the WriteBack waiting in the chain."""
    bench = await start(dut)
    bench.ready = {name: 1.0 for name in bench.ready}
    for delay in range(0, 60):
        line = cluster_line(1100 + delay)
        other = cluster_line(1200 + delay)
        set_entry(bench, line, DIR_E, [6])
        bench.submit(RE, 2, line)
        bench.submit(WB, 6, line)
        offset = delay // 2 + 1
        if delay % 2:
            bench.at(offset, lambda other=other: setattr(bench, "snap_line", other))
        else:
            bench.at(offset, lambda other=other: bench.create_slot(0, other))
            bench.at(offset + 1, lambda: bench.finish_slot(0, bench.cycle + 12))
        await bench.drain()
        wb = next(t for t in bench.history if t.line == line and t.req["opcode"] == WB)
        assert wb.pulled, f"WriteBack not pulled with the search port taken at offset {offset}"
    assert bench.pulls_held > 0, "no rule 5 search met a busy search port"


VALID_OUTPUTS = ["trk_sf_lookup_valid", "trk_snp_req_valid", "trk_db_datout_valid", "trk_mem_rd_valid",
                 "trk_mem_wr_valid", "trk_alu_req_valid", "trk_ing_rsp_valid"]
PULSE_OUTPUTS = ["trk_ing_free", "trk_bi_slot_start", "trk_db_alloc", "trk_db_release", "trk_io_done",
                 "trk_trc_tap_accept", "trk_trc_tap_bi_accept", "trk_reg_ras", "trk_snp_expect_data"]


def quiet(dut):
    """Every valid and pulse output of the unit is low."""
    busy = [name for name in VALID_OUTPUTS if int(getattr(dut, name).value)]
    busy += [name for name in PULSE_OUTPUTS if int(getattr(dut, name).value) >> (len(getattr(dut, name)) - 1)]
    busy += ["trk_trc_snap"] if int(dut.trk_trc_snap.value) else []
    return busy


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic abandons every transaction, and a request in the first cycle after it is served."""
    bench = await start(dut, ready=0.7)
    lines = [cluster_line(1500 + n) for n in range(8)]
    for _ in range(300):
        requester = bench.rng.randrange(16)
        line = bench.rng.choice(lines)
        if bench.rng.random() < 0.7 and not bench.outstanding(requester, line):
            bench.submit(bench.rng.choice([RS, RE, UP, CE, AT]), requester, line)
        await bench.step()
    assert [t for t in bench.txns.values() if not t.freed], "no traffic in flight at the reset"

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.drive_idle()
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert not quiet(dut), f"outputs active in reset: {quiet(dut)}"
    fresh = Bench(dut, cocotb.RANDOM_SEED + 1)
    fresh.drive_idle()
    dut.rst_n.value = 1
    assert not quiet(dut), f"outputs active as reset ends: {quiet(dut)}"
    cam = unpack(fresh.cam_result, int(dut.trk_ing_cam_i2.value))
    assert cam["free_valid"] and cam["free_index"] == 0 and not cam["hit"]
    fresh.ready = {name: 1.0 for name in fresh.ready}
    fresh.submit(RS, 3, lines[0])
    fresh.submit(RS, 4, lines[0])
    await fresh.step()
    assert fresh.i1 is not None, "no search in the first cycle after reset"
    await fresh.drain()
    assert [t.hid for t in fresh.history] == [0, 1]


@cocotb.test()
async def random_traffic(dut):
    """Random mix from every requester on a small set of lines, with random back-pressure everywhere."""
    bench = await start(dut, ready=0.7)
    bench.read_error_chance = 0.05
    lines = [cluster_line(1100 + n) for n in range(24)]
    next_slot = 0
    for _ in range(3000):
        requester = bench.rng.randrange(17)
        line = bench.rng.choice(lines)
        if bench.rng.random() < 0.6 and not bench.outstanding(requester, line):
            if requester == IO_REQUESTER:
                opcode = bench.rng.choice([RO, WU])
                if len([t for t in bench.txns.values() if t.is_io and not t.freed]) >= 12:
                    opcode = None
            else:
                opcode = bench.rng.choice([RS, RS, RE, UP, WB, CE, AT])
            if opcode is not None:
                bench.submit(opcode, requester, line, amo_op=bench.rng.randrange(10),
                             amo_size=bench.rng.getrandbits(1), offset=bench.rng.randrange(0, 64, 8))
        if bench.rng.random() < 0.01 and len(bench.slots) < 8:
            slot = next_slot % 8
            next_slot += 1
            line = bench.rng.choice(lines)
            if slot not in bench.slots and not any(info["line"] == line for info in bench.slots.values()):
                bench.create_slot(slot, line)
                bench.finish_slot(slot, bench.cycle + bench.rng.randint(5, 40))
        await bench.step()
    await bench.drain(20000)
    assert len(bench.history) > 500


def test_tracker():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/macros/sim.f", "rtl/tracker/rtl.f",
                                        "rtl/tracker/checkers.f"],
                   {"default": [], "small": ["+define+MHN_SMALL"]})
