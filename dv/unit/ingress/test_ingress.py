import copy
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import hold_reset, pack, run_standalone, start_clock, unpack

TOPLEVEL = "mhn_ingress"

# default build
REQUESTERS = 17
IO = 16
CLUSTERS = 16
PARTITIONS = 8
CLASSES = 4
TRACKERS = 128
TRACKER_W = 7
RESERVED = 2
SHARED = TRACKERS - REQUESTERS * RESERVED
VT_BITS = 24
LAG_LIMIT = 1 << 22
ACTIVE_CYCLES = 32
HID_DISCARD = 0xFF
AGENT_HOME = 17

# cycles from the REQ or I/O handshake to the admission decision in I2
DECISION_LATENCY = 3

READ_SHARED, READ_EXCLUSIVE, UPGRADE, WRITE_BACK, CLEAN_EVICT, ATOMIC, CREDIT_RETURN = range(7)
READ_ONCE, WRITE_UNIQUE = 8, 9
RETRY, CREDIT_GRANT, GRANT_M, NACK, WB_PULL, COMP = range(6)
PROTO_DUPLICATE, PROTO_CREDIT, PROTO_UNKNOWN = 2, 3, 4
RAS_PROTOCOL = 5
POINT_IN, POINT_OUT = 0, 1
TRACE_TYPE_RSP_OUT = 0x20

# STEP[w] = floor(4096 / w), a weight of 0 used as 1
STEP = [4096, 4096, 2048, 1365, 1024, 819, 682, 585, 512, 455, 409, 372, 341, 315, 292, 273]

REQ_MSG = [("opcode", 4), ("requester", 5), ("txn_id", 8), ("addr", 48), ("credited", 1),
           ("amo_op", 4), ("amo_size", 1), ("operand", 128)]
IO_REQ = [("opcode", 4), ("line_addr", 42), ("io_tag", 5), ("axi_id", 8), ("db_line", 6), ("credited", 1)]
IO_ADMIT = [("valid", 1), ("accepted", 1), ("io_tag", 5)]
CAM_SEARCH = [("valid", 1), ("line_addr", 42), ("requester", 5), ("opcode", 4)]
CAM_RESULT = [("hit", 1), ("head_hid", 8), ("tail_hid", 8), ("duplicate", 1), ("free_valid", 1),
              ("free_index", TRACKER_W)]
ALLOC = [("valid", 1), ("opcode", 4), ("requester", 5), ("partition", 3), ("txn_id", 8), ("addr", 48),
         ("amo_op", 4), ("amo_size", 1), ("operand", 128), ("io_tag", 5), ("db_valid", 1), ("db_line", 6)]
FREE = [("valid", 1), ("requester", 5), ("partition", 3), ("index", TRACKER_W)]
INV_QUERY = [("valid", 1), ("hid", 8), ("cluster", 4)]
RSP_OUT = [("opcode", 3), ("dst", 4), ("txn_id", 8), ("hid", 8), ("inv_valid", 1), ("inv_hid", 8),
           ("sender", 8)]
TAP = [("valid", 1), ("line_addr", 42), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5),
       ("txn_id", 8), ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2),
       ("hash", 32), ("targets", 16), ("hid", 8)]
REQ_ERROR = [("valid", 1), ("error", 1)]
RAS = [("valid", 1), ("kind", 3), ("line_addr", 42), ("info", 24)]
INPUTS = ["req_valid", "req_msg", "io_ing_req_valid", "io_ing_req", "sf_init_done", "trk_ing_cam_i2", "trk_ing_free",
          "snp_ing_inv_pending_i2", "snp_ing_inv_data_i2", "trk_ing_rsp_valid", "trk_ing_rsp", "rsp_out_ready"]


def read(signal, fields=None):
    word = int(signal.value)
    return unpack(fields, word) if fields else word


def signed24(value):
    value &= (1 << VT_BITS) - 1
    return value - (1 << VT_BITS) if value >> (VT_BITS - 1) else value


def fold_hash(value):
    result = 0
    while value:
        result ^= value & 0xFFFFFFFF
        value >>= 32
    return result


@dataclass
class Config:
    partition: list
    qos_class: list
    weight: list
    allowance: int
    cap: list

    def word(self):
        fields, values = [], {}
        for r in reversed(range(REQUESTERS)):
            fields.append((f"partition{r}", 3))
            values[f"partition{r}"] = self.partition[r]
        for r in reversed(range(REQUESTERS)):
            fields.append((f"class{r}", 2))
            values[f"class{r}"] = self.qos_class[r]
        for c in reversed(range(CLASSES)):
            fields.append((f"weight{c}", 4))
            values[f"weight{c}"] = self.weight[c]
        fields.append(("allowance", 16))
        values["allowance"] = self.allowance
        for p in reversed(range(PARTITIONS)):
            fields.append((f"cap{p}", 8))
            values[f"cap{p}"] = self.cap[p]
        return pack(fields, values)


@dataclass
class Message:
    requester: int
    opcode: int
    txn_id: int
    addr: int
    credited: int = 0
    amo_op: int = 0
    amo_size: int = 0
    operand: int = 0
    io_tag: int = 0
    db_line: int = 0
    # what the tracker table and snoop unit will answer for it
    hit: int = 0
    head_hid: int = 0
    duplicate: int = 0
    inv_pending: int = 0
    inv_data: int = 0

    @property
    def from_io(self):
        return self.requester == IO


@dataclass
class Decision:
    kind: str  # accept, refuse, forced, drop, return
    pool: tuple = None
    error: int = None
    query: bool = False
    from_credit: bool = False
    reason: str = ""


class AdmissionModel:
    """Admission and credit state as the interface document defines it, per cycle."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.reserved_used = [0] * REQUESTERS
        self.partition_used = [0] * PARTITIONS
        self.shared_used = 0
        self.credits = [[] for _ in range(REQUESTERS)]
        self.wait_total = [0] * REQUESTERS
        self.wait_ready = [0] * REQUESTERS
        self.vt = [0] * REQUESTERS
        self.vt_sys = 0
        self.active_left = [0] * REQUESTERS
        # smallest vt among the active requesters, as found one cycle earlier
        self.minimum = None
        self.order = []
        self.turn = 0
        self.turn_grants = 0
        self.req_idle_previous = True
        self.events = []

    def ahead(self, r):
        return r != IO and signed24(self.vt[r] - self.vt_sys) > self.cfg.allowance

    def available(self, r):
        p = self.cfg.partition[r]
        elsewhere = any(pool[0] == "shared" and pool[1] != p for pool in self.credits[r])
        return (self.reserved_used[r] < RESERVED
                or (self.shared_used < SHARED and self.partition_used[p] < self.cfg.cap[p] and not elsewhere))

    def cap_held(self, r):
        p = self.cfg.partition[r]
        return (self.reserved_used[r] >= RESERVED and self.cfg.cap[p] < SHARED
                and self.partition_used[p] >= self.cfg.cap[p])

    def eligible(self, r):
        return self.wait_ready[r] > 0 and self.available(r) and not self.ahead(r)

    def known(self, msg):
        if msg.from_io:
            return msg.opcode in (READ_ONCE, WRITE_UNIQUE)
        if msg.opcode == ATOMIC:
            return msg.amo_op <= 9
        return msg.opcode <= CREDIT_RETURN

    def decide(self, msg, choice=None):
        """Outcome of one message, from the state at the start of the cycle.
        choice is the credit arbiter's choice of the cycle, if any."""
        r = msg.requester
        holds_credit = bool(self.credits[r])
        if not self.known(msg):
            return Decision("return" if msg.credited and holds_credit else "drop", error=PROTO_UNKNOWN)
        if msg.credited and not holds_credit:
            return Decision("drop", error=PROTO_CREDIT)
        if msg.opcode == CREDIT_RETURN:
            if not msg.credited:
                return Decision("drop", error=PROTO_CREDIT)
            return Decision("return")
        query = msg.opcode == WRITE_BACK and bool(msg.hit)
        if query and msg.inv_pending:
            return Decision("return" if msg.credited else "forced", query=True)
        duplicate = PROTO_DUPLICATE if msg.duplicate and not msg.from_io else None
        if msg.credited:
            return Decision("accept", pool=("credit",), error=duplicate, query=query)
        if self.wait_total[r] or holds_credit:
            return Decision("refuse", error=duplicate, query=query, reason="waiting")
        if self.ahead(r):
            return Decision("refuse", error=duplicate, query=query, reason="ahead")
        if self.reserved_used[r] < RESERVED:
            return Decision("accept", pool=("reserved",), error=duplicate, query=query)
        p = self.cfg.partition[r]
        if self.shared_used < SHARED and self.partition_used[p] < self.cfg.cap[p]:
            if r == IO or self.spare_after(choice, p):
                return Decision("accept", pool=("shared", p), error=duplicate, query=query)
            return Decision("refuse", error=duplicate, query=query, reason="left")
        return Decision("refuse", error=duplicate, query=query, reason="full")

    def spare_after(self, choice, p):
        """Whether a shared tracker of partition p is left after the grant of the cycle."""
        if choice is None or self.reserved_used[choice[0]] < RESERVED:
            return True
        g = choice[0]
        return (SHARED - self.shared_used >= 2
                and (self.cfg.cap[p] - self.partition_used[p] >= 2 or self.cfg.partition[g] != p))

    def choose_grant(self, admission):
        """The credit arbiter's grant for this cycle, or None."""
        candidates = [r for r in range(REQUESTERS)
                      if self.wait_ready[r] > 0 and self.available(r)
                      and (not self.ahead(r) or self.req_idle_previous)]
        if not candidates:
            return None
        if IO in candidates:
            if admission is not None and len(candidates) > 1:
                self.events.append("grant_io_first")
            return None if self.yield_shared(IO, admission) else (IO, None, None)
        has = [any(self.cfg.qos_class[r] == c for r in candidates) for c in range(CLASSES)]
        weight = max(self.cfg.weight[self.turn], 1)
        keep = has[self.turn] and self.turn_grants < weight
        if keep:
            chosen_class = self.turn
        else:
            chosen_class = next((self.turn + k) % CLASSES for k in range(1, CLASSES + 1)
                                if has[(self.turn + k) % CLASSES])
        members = [r for r in candidates if self.cfg.qos_class[r] == chosen_class]
        g = min(members, key=self.order.index)
        if self.yield_shared(g, admission):
            return None
        if self.ahead(g):
            self.events.append("grant_ahead")
        return g, keep, chosen_class

    def yield_shared(self, g, admission):
        """Whether the grant to g yields the last shared tracker to admission."""
        shared = self.reserved_used[g] >= RESERVED
        if shared and admission is not None and admission.kind == "accept" and admission.pool[0] == "shared":
            p = self.cfg.partition[g]
            if self.shared_used == SHARED - 1 or (admission.pool[1] == p
                                                  and self.partition_used[p] + 1 >= self.cfg.cap[p]):
                self.events.append("grant_yields")
                return True
        return False

    def step(self, msg, free, retries_left, req_valid, entered=(), unsent=()):
        """Advance one cycle. Returns the decision and the grant. A requester
        in unsent has a credit granted that has not yet been sent."""
        held = [self.cap_held(r) for r in range(REQUESTERS)]
        busy = [self.active_left[r] > 0 or self.wait_total[r] > 0 or r in unsent for r in range(REQUESTERS)]
        active = [busy[r] and not held[r] and r != IO for r in range(REQUESTERS)]
        if any(busy[r] and held[r] for r in range(REQUESTERS)):
            self.events.append("cap_held")
        choice = self.choose_grant(None)
        decision = self.decide(msg, choice) if msg else None
        grant = self.choose_grant(decision)
        new_wait = []

        # admission
        if decision:
            r = msg.requester
            if decision.kind == "accept":
                if decision.pool[0] == "credit":
                    decision.from_credit = True
                    decision.pool = self.spend_credit(r)
                    if decision.pool[0] == "shared" and decision.pool[1] != self.cfg.partition[r]:
                        self.events.append("credit_spent_elsewhere")
                elif decision.pool[0] == "reserved":
                    self.reserved_used[r] += 1
                else:
                    self.partition_used[decision.pool[1]] += 1
                    self.shared_used += 1
            elif decision.kind == "return":
                pool = self.spend_credit(r)
                self.release(r, pool)
            elif decision.kind == "refuse":
                if self.wait_total[r] == 0:
                    new_wait.append(r)
                self.wait_total[r] += 1
                if r == IO:
                    self.wait_ready[r] += 1

        # grant, from the counts at the start of the cycle
        granted = None
        if grant:
            g, keep, chosen_class = grant
            granted = g
            if self.reserved_used[g] < RESERVED:
                self.credits[g].append(("reserved",))
                self.reserved_used[g] += 1
            else:
                p = self.cfg.partition[g]
                self.credits[g].append(("shared", p))
                self.partition_used[p] += 1
                self.shared_used += 1
            self.wait_total[g] -= 1
            self.wait_ready[g] -= 1
            if chosen_class is not None:
                self.turn_grants = self.turn_grants + 1 if keep else 1
                self.turn = chosen_class
            self.order.remove(g)
            if self.wait_total[g] > 0:
                self.order.append(g)
        for r in new_wait:
            if r in self.order:
                self.order.remove(r)
            self.order.append(r)

        # frees and retries that left rsp out count from the next cycle
        if free:
            requester, pool = free
            self.release(requester, pool)
        for r in retries_left:
            self.wait_ready[r] += 1

        # virtual time
        accepted = msg.requester if decision and decision.kind == "accept" else None
        vt_sys = self.vt_sys
        vt = list(self.vt)
        for r in range(REQUESTERS):
            if r != accepted and held[r] and signed24(self.vt[r] - vt_sys) < 0:
                self.vt[r] = vt_sys
            elif r != accepted and signed24(self.vt[r] - vt_sys) < -LAG_LIMIT:
                self.vt[r] = (vt_sys - LAG_LIMIT) % (1 << VT_BITS)
        if accepted is not None:
            start = self.vt[accepted] if signed24(self.vt[accepted] - vt_sys) >= 0 else vt_sys
            weight = self.cfg.weight[self.cfg.qos_class[accepted]]
            self.vt[accepted] = (start + STEP[weight]) % (1 << VT_BITS)
        if self.minimum is not None and signed24(self.minimum - vt_sys) > 0:
            self.vt_sys = self.minimum
        self.vt[IO] = vt_sys
        leads = [(signed24(vt[r] - vt_sys), vt[r]) for r in range(REQUESTERS) if active[r]]
        self.minimum = min(leads)[1] if leads else None
        for r in range(REQUESTERS):
            self.active_left[r] = ACTIVE_CYCLES if r in entered else max(self.active_left[r] - 1, 0)
        self.req_idle_previous = not req_valid
        return decision, granted

    def spend_credit(self, r):
        """The credits of a requester are spent shared ones first."""
        for index, pool in enumerate(self.credits[r]):
            if pool[0] == "shared":
                return self.credits[r].pop(index)
        return self.credits[r].pop(0)

    def release(self, r, pool):
        if pool[0] == "reserved":
            self.reserved_used[r] -= 1
        else:
            self.partition_used[pool[1]] -= 1
            self.shared_used -= 1


class Cluster:
    """A cluster that follows the Retry and CreditGrant rules of the interface."""

    def __init__(self, index, rng):
        self.index = index
        self.rng = rng
        self.retries = 0
        self.grants = 0
        self.credits = 0
        self.refused = deque()
        self.sent = {}
        self.next_txn = rng.randrange(256)

    def new_request(self, credited):
        txn = self.next_txn
        self.next_txn = (self.next_txn + 1) % 256
        opcode = self.rng.choice([READ_SHARED] * 4 + [READ_EXCLUSIVE, UPGRADE, WRITE_BACK, CLEAN_EVICT, ATOMIC])
        msg = Message(self.index, opcode, txn, self.rng.randrange(1 << 48) & ~0x3F, credited)
        if opcode == ATOMIC:
            msg.amo_op = self.rng.randrange(10)
            msg.amo_size = self.rng.randrange(2)
            msg.addr |= self.rng.randrange(0, 64, 8)
            msg.operand = self.rng.randrange(1 << 128)
        return msg

    def next_message(self, credit_return_chance):
        if self.credits > 0:
            self.credits -= 1
            if self.refused:
                msg = self.refused.popleft()
                msg.credited = 1
                return msg
            if self.rng.random() < credit_return_chance:
                return Message(self.index, CREDIT_RETURN, 0, 0, 1)
            return self.new_request(1)
        if self.retries == self.grants:
            return self.new_request(0)
        if self.rng.random() < 0.05:
            # a refused WriteBack sent again as the answer to an Invalidate
            msg = self.new_request(0)
            msg.opcode = WRITE_BACK
            msg.forced_answer = True
            return msg
        return None

    def on_retry(self, txn):
        self.retries += 1
        self.refused.append(self.sent.pop(txn))

    def on_grant(self):
        self.grants += 1
        self.credits += 1


class IoPort:
    """The I/O slave's side: a refused line and every later one wait for the credit."""

    def __init__(self, rng, rate):
        self.rng = rng
        self.rate = rate
        self.refused = deque()
        self.credits = 0
        self.next_tag = 0

    def next_message(self):
        if self.credits > 0 and self.refused:
            self.credits -= 1
            msg = self.refused.popleft()
            msg.credited = 1
            return msg
        if self.refused or self.rng.random() >= self.rate:
            return None
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 32
        opcode = self.rng.choice([READ_ONCE, WRITE_UNIQUE])
        # the tracker keeps the AXI ID as the txn_id
        axi_id = self.rng.randrange(256)
        return Message(IO, opcode, axi_id, self.rng.randrange(1 << 48) & ~0x3F, 0, io_tag=tag,
                       db_line=self.rng.randrange(64))


class Bench:
    def __init__(self, dut, seed, cfg, cycles, free_policy="shared_first", io_rate=0.05,
                 rsp_ready_chance=0.8, lifetime=(20, 150), error_chance=0.02, idle_chance=0.1,
                 credit_return_chance=0.3, completion_chance=0.05, free_chance=0.5, warmup=0,
                 write_chance=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = cfg
        self.write_chance = write_chance
        # the registers as driven, which admission sees one cycle later
        self.reg = copy.deepcopy(cfg)
        self.allowance_q = cfg.allowance
        self.cycles = cycles
        self.free_policy = free_policy
        self.rsp_ready_chance = rsp_ready_chance
        self.lifetime = lifetime
        self.error_chance = error_chance
        self.idle_chance = idle_chance
        self.credit_return_chance = credit_return_chance
        self.completion_chance = completion_chance
        self.free_chance = free_chance
        self.warmup = warmup
        self.accepted = [0] * REQUESTERS
        self.model = AdmissionModel(copy.deepcopy(cfg))
        self.clusters = [Cluster(c, self.rng) for c in range(CLUSTERS)]
        self.io = IoPort(self.rng, io_rate)
        self.cycle = 0
        self.stopping = False
        self.req_msg = None
        self.io_msg = None
        self.pipeline = {}
        self.trackers = {}
        self.free_trackers = set(range(TRACKERS))
        self.expected_retries = [deque() for _ in range(CLUSTERS)]
        self.expected_pulls = [deque() for _ in range(CLUSTERS)]
        self.expected_grants = [0] * CLUSTERS
        self.expected_io_credit = False
        self.expected_ras = None
        self.req_taps = {}
        self.expected_req_error = None
        self.expected_rsp_tap = None
        self.completions = deque()
        self.completion = None
        self.free = None
        self.offered_index = None
        self.counts = {}
        self.errors = []

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def check(self, condition, text):
        if not condition and len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def reset(self):
        dut = self.dut
        dut.reg_ing_cfg.value = self.cfg.word()
        await hold_reset(dut, 3, INPUTS, clock=False)
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check(int(dut.req_ready.value) == 0, "REQ ready before the init walk ends")
            self.check(int(dut.ing_io_req_ready.value) == 0, "I/O ready before the init walk ends")
        await RisingEdge(dut.clk)
        dut.sf_init_done.value = 1

    def pick_cluster_message(self):
        order = list(range(CLUSTERS))
        self.rng.shuffle(order)
        for c in order:
            msg = self.clusters[c].next_message(self.credit_return_chance)
            if msg is None:
                continue
            if self.rng.random() < self.error_chance:
                self.inject_error(msg)
            return msg
        return None

    def inject_error(self, msg):
        choice = self.rng.randrange(3)
        if choice == 0:
            msg.opcode = self.rng.randrange(7, 16)
        elif choice == 1:
            msg.opcode = ATOMIC
            msg.amo_op = self.rng.randrange(10, 16)
        elif not msg.credited:
            msg.opcode = self.rng.choice([CREDIT_RETURN, READ_SHARED])
            msg.credited = 0 if msg.opcode == CREDIT_RETURN else 1
        msg.injected = True

    def annotate(self, msg):
        """What the tracker table and snoop unit will answer in I2."""
        forced_answer = getattr(msg, "forced_answer", False)
        msg.hit = int(self.rng.random() < (0.95 if forced_answer else 0.4))
        msg.head_hid = self.rng.choice([self.rng.randrange(TRACKERS), 0x80 + self.rng.randrange(8)])
        msg.duplicate = int(self.rng.random() < 0.03)
        msg.inv_pending = int(self.rng.random() < (0.95 if forced_answer else 0.3))
        msg.inv_data = self.rng.randrange(2)

    def drive(self):
        """Inputs for this cycle, written just after the rising edge."""
        dut = self.dut
        rng = self.rng

        if self.req_msg is None and not self.stopping and rng.random() >= self.idle_chance:
            self.req_msg = self.pick_cluster_message()
            if self.req_msg:
                self.annotate(self.req_msg)
        if self.req_msg:
            msg = self.req_msg
            dut.req_valid.value = 1
            dut.req_msg.value = pack(REQ_MSG, {
                "opcode": msg.opcode, "requester": msg.requester, "txn_id": msg.txn_id, "addr": msg.addr,
                "credited": msg.credited, "amo_op": msg.amo_op, "amo_size": msg.amo_size,
                "operand": msg.operand})
        else:
            dut.req_valid.value = 0

        if self.io_msg is None and not self.stopping:
            self.io_msg = self.io.next_message()
            if self.io_msg:
                self.annotate(self.io_msg)
        if self.io_msg:
            msg = self.io_msg
            dut.io_ing_req_valid.value = 1
            dut.io_ing_req.value = pack(IO_REQ, {
                "opcode": msg.opcode, "line_addr": msg.addr >> 6, "io_tag": msg.io_tag, "axi_id": msg.txn_id,
                "db_line": msg.db_line, "credited": msg.credited})
        else:
            dut.io_ing_req_valid.value = 0

        # tracker table and snoop unit answers for the message now in I2
        msg = self.pipeline.get(self.cycle)
        self.offered_index = min(self.free_trackers) if self.free_trackers else None
        if msg:
            dut.trk_ing_cam_i2.value = pack(CAM_RESULT, {
                "hit": msg.hit, "head_hid": msg.head_hid, "tail_hid": rng.randrange(256),
                "duplicate": msg.duplicate, "free_valid": int(self.offered_index is not None),
                "free_index": self.offered_index or 0})
            dut.snp_ing_inv_pending_i2.value = msg.inv_pending
            dut.snp_ing_inv_data_i2.value = msg.inv_data
        else:
            dut.trk_ing_cam_i2.value = pack(CAM_RESULT, {"free_valid": rng.randrange(2),
                                                         "hit": rng.randrange(2)})
            dut.snp_ing_inv_pending_i2.value = rng.randrange(2)
            dut.snp_ing_inv_data_i2.value = rng.randrange(2)

        # tracker frees
        self.free = self.pick_free()
        if self.free is not None:
            requester, partition, _ = self.trackers[self.free]
            dut.trk_ing_free.value = pack(FREE, {"valid": 1, "requester": requester, "partition": partition,
                                                 "index": self.free})
        else:
            dut.trk_ing_free.value = 0

        # tracker completions
        if self.completion is None and not self.stopping and rng.random() < self.completion_chance:
            self.completion = {"opcode": rng.choice([GRANT_M, NACK, COMP]), "dst": rng.randrange(CLUSTERS),
                               "txn_id": rng.randrange(256), "hid": rng.randrange(256)}
        dut.trk_ing_rsp_valid.value = int(self.completion is not None)
        dut.trk_ing_rsp.value = pack(RSP_OUT, self.completion or {})

        dut.rsp_out_ready.value = int(rng.random() < self.rsp_ready_chance)

        # partition and cap writes
        if not self.stopping and rng.random() < self.write_chance:
            if rng.random() < 0.5:
                r = rng.randrange(REQUESTERS)
                self.reg.partition[r] = rng.randrange(3)
                if any(pool[0] == "shared" for pool in self.model.credits[r]):
                    self.count("moved_with_credit")
            else:
                p = rng.randrange(3)
                self.reg.cap[p] = rng.choice([0, 1, 2, 4, 8, 16, SHARED, 200])
                if self.reg.cap[p] < self.model.partition_used[p]:
                    self.count("cap_below_use")
            dut.reg_ing_cfg.value = self.reg.word()

    def pick_free(self):
        if self.rng.random() >= self.free_chance:
            return None
        due = [t for t, (_, _, info) in self.trackers.items() if info["due"] <= self.cycle]
        if not due:
            return None
        tracker = self.rng.choice(due)
        if self.free_policy == "shared_first":
            requester = self.trackers[tracker][0]
            shared = [t for t, (r, _, info) in self.trackers.items()
                      if r == requester and info["pool"][0] == "shared"]
            if shared:
                tracker = min(shared)
        return tracker

    def observe(self):
        """Outputs of this cycle, sampled in the read-only phase."""
        dut = self.dut
        model = self.model

        req_valid = int(dut.req_valid.value)
        req_ready = int(dut.req_ready.value)
        io_valid = int(dut.io_ing_req_valid.value)
        io_ready = int(dut.ing_io_req_ready.value)
        self.check(not (req_valid and req_ready and io_valid and io_ready), "REQ and I/O entered together")
        entered = []
        if req_valid and req_ready:
            # a CreditReturn or an unknown opcode does not make its requester active
            if model.known(self.req_msg) and self.req_msg.opcode != CREDIT_RETURN:
                entered.append(self.req_msg.requester)
            self.pipeline[self.cycle + DECISION_LATENCY] = self.req_msg
            self.req_msg.tap_partition = self.reg.partition[self.req_msg.requester]
            self.clusters[self.req_msg.requester].sent[self.req_msg.txn_id] = self.req_msg
            self.req_msg = None
            self.count("req")
        if io_valid and io_ready:
            entered.append(IO)
            self.pipeline[self.cycle + DECISION_LATENCY] = self.io_msg
            self.io_msg = None
            self.count("io")

        # hazard search in I1
        ahead = self.pipeline.get(self.cycle + 1)
        search = read(dut.ing_trk_search_i1, CAM_SEARCH)
        searched = ahead is not None and model.known(ahead) and not (
            not ahead.from_io and ahead.opcode == CREDIT_RETURN)
        self.check(search["valid"] == int(searched), f"search valid {search['valid']}")
        if searched:
            self.check(search["line_addr"] == ahead.addr >> 6 and search["requester"] == ahead.requester
                       and search["opcode"] == ahead.opcode, f"search fields {search}")

        # trace taps, registered one cycle after the handshake, and the REQ error flag after I2
        self.req_taps[self.cycle] = read(dut.ing_trc_tap_req, TAP)
        self.req_taps.pop(self.cycle - 4, None)
        req_error = read(dut.ing_trc_req_error, REQ_ERROR)
        want_error = self.expected_req_error or {"valid": 0, "error": req_error["error"]}
        self.check(req_error == want_error, f"REQ error flag {req_error} expected {want_error}")
        self.expected_req_error = None
        tap = read(dut.ing_trc_tap_rsp_out, TAP)
        if self.expected_rsp_tap is None:
            self.check(tap["valid"] == 0, f"RSP out tap {tap} without a handshake")
        else:
            want_tap, strict = self.expected_rsp_tap
            if strict:
                self.check(tap == want_tap, f"RSP out tap {tap} expected {want_tap}")
            else:
                self.check(tap["valid"] and tap["msg_type"] == want_tap["msg_type"], f"RSP out tap {tap}")
        self.expected_rsp_tap = None

        # credits granted and not yet sent, counting the one that leaves in this cycle
        unsent = [c for c in range(CLUSTERS) if self.expected_grants[c] > 0]
        if self.expected_io_credit:
            unsent.append(IO)

        # retries leaving rsp out
        retries_left = []
        if int(dut.rsp_out_valid.value) and int(dut.rsp_out_ready.value):
            retries_left = self.observe_rsp_out(read(dut.rsp_out_msg, RSP_OUT))
        if self.completion is not None and int(dut.ing_trk_rsp_ready.value):
            self.completions.append(self.completion)
            self.completion = None

        # i/o credit, registered from the grant of the previous cycle
        io_credit = int(dut.ing_io_credit.value)
        self.check(io_credit == int(self.expected_io_credit), f"I/O credit {io_credit}")
        if io_credit:
            self.io.credits += 1
        self.expected_io_credit = False

        ras = read(dut.ing_reg_ras, RAS)
        if self.expected_ras is None:
            self.check(ras["valid"] == 0, f"unexpected RAS event {ras}")
        else:
            self.check(ras == self.expected_ras, f"RAS {ras} expected {self.expected_ras}")
        self.expected_ras = None

        # decision in I2 and the grant of this cycle
        msg = self.pipeline.pop(self.cycle, None)
        free = None
        if self.free is not None:
            requester, _, info = self.trackers.pop(self.free)
            self.free_trackers.add(self.free)
            free = (requester, info["pool"])
            self.count("free")
        used = list(model.partition_used)
        decision, granted = model.step(msg, free, retries_left, req_valid, entered, unsent)
        for event in model.events:
            self.count(event)
        model.events.clear()
        self.check_i2(msg, decision, self.offered_index)
        for p in range(PARTITIONS):
            grew = model.partition_used[p] > used[p] or (
                decision is not None and decision.pool == ("shared", p) and not decision.from_credit)
            self.check(not grew or model.partition_used[p] <= model.cfg.cap[p],
                       f"partition {p} took a shared tracker to {model.partition_used[p]} over cap {model.cfg.cap[p]}")
        # the allowance reaches admission one cycle after the other fields
        allowance = self.allowance_q
        self.allowance_q = self.reg.allowance
        if self.reg != model.cfg or allowance != model.cfg.allowance:
            model.cfg = copy.deepcopy(self.reg)
            model.cfg.allowance = allowance
        if granted is not None:
            self.count("grant")
            if granted == IO:
                self.expected_io_credit = True
            else:
                self.expected_grants[granted] += 1

    def observe_rsp_out(self, rsp):
        dst = rsp["dst"]
        self.check(rsp["opcode"] != RETRY or rsp["inv_valid"] == 0, "Retry with inv_valid")
        line = 0
        retries_left = []
        if rsp["opcode"] == RETRY:
            expected = self.expected_retries[dst].popleft() if self.expected_retries[dst] else None
            self.check(expected is not None and rsp["txn_id"] == expected.txn_id and rsp["hid"] == HID_DISCARD
                       and rsp["sender"] == HID_DISCARD, f"Retry {rsp} expected {expected}")
            if expected:
                line = expected.addr >> 6
                self.clusters[dst].on_retry(expected.txn_id)
            retries_left.append(dst)
            self.count("retry")
        elif rsp["opcode"] == CREDIT_GRANT:
            self.check(self.expected_grants[dst] > 0, f"CreditGrant to {dst} without a grant")
            self.check(rsp["txn_id"] == 0 and rsp["hid"] == HID_DISCARD and rsp["sender"] == HID_DISCARD,
                       f"CreditGrant fields {rsp}")
            self.expected_grants[dst] -= 1
            self.clusters[dst].on_grant()
        elif rsp["opcode"] == WB_PULL and rsp["inv_valid"]:
            expected = self.expected_pulls[dst].popleft() if self.expected_pulls[dst] else None
            want = None
            if expected:
                want = {"opcode": WB_PULL, "dst": dst, "txn_id": expected.txn_id,
                        "hid": expected.head_hid if expected.inv_data else HID_DISCARD, "inv_valid": 1,
                        "inv_hid": expected.head_hid, "sender": expected.head_hid}
                line = expected.addr >> 6
                self.clusters[dst].sent.pop(expected.txn_id, None)
            self.check(rsp == want, f"WbPull {rsp} expected {want}")
            self.count("pull")
        else:
            expected = self.completions.popleft() if self.completions else None
            want = {"opcode": expected["opcode"], "dst": expected["dst"], "txn_id": expected["txn_id"],
                    "hid": expected["hid"], "inv_valid": 0, "inv_hid": 0,
                    "sender": expected.get("sender", 0)} if expected else None
            self.check(rsp == want, f"completion {rsp} expected {want}")
        want_tap = {"valid": 1, "line_addr": line, "msg_type": TRACE_TYPE_RSP_OUT + rsp["opcode"],
                    "point": POINT_OUT, "src": AGENT_HOME, "dst": dst, "txn_id": rsp["txn_id"],
                    "partition": self.reg.partition[dst], "error": 0, "state_before": 0, "state_after": 0,
                    "hash": 0, "targets": 0, "hid": rsp["sender"]}
        strict = rsp["opcode"] in (RETRY, CREDIT_GRANT) or (rsp["opcode"] == WB_PULL and rsp["inv_valid"])
        self.expected_rsp_tap = (want_tap, strict)
        return retries_left

    def check_i2(self, msg, decision, free_index):
        dut = self.dut
        alloc = read(dut.ing_trk_alloc_i2, ALLOC)
        query = read(dut.ing_snp_inv_query_i2, INV_QUERY)
        forced = read(dut.ing_snp_forced_wb_i2, INV_QUERY)
        admit = read(dut.ing_io_admit, IO_ADMIT)
        tap = self.req_taps.get(self.cycle - DECISION_LATENCY + 1, {"valid": 0})
        if msg is None:
            self.check(alloc["valid"] == 0 and query["valid"] == 0 and forced["valid"] == 0
                       and admit["valid"] == 0 and tap["valid"] == 0, "output without a message in I2")
            return

        if decision.from_credit:
            self.count("accept_credit")
        else:
            self.count(decision.kind + (f"_{decision.pool[0]}" if decision.pool else ""))
        if decision.reason:
            self.count(f"refuse_{decision.reason}")
        accepted = decision.kind == "accept"
        if accepted and self.warmup <= self.cycle < self.cycles:
            self.accepted[msg.requester] += 1
        self.check(alloc["valid"] == int(accepted), f"{decision.kind} {msg} but alloc {alloc['valid']}")
        if accepted and alloc["valid"]:
            want = {"valid": 1, "opcode": msg.opcode, "requester": msg.requester,
                    "partition": self.model.cfg.partition[msg.requester], "txn_id": msg.txn_id,
                    "addr": msg.addr,
                    "amo_op": 0 if msg.from_io else msg.amo_op, "amo_size": 0 if msg.from_io else msg.amo_size,
                    "operand": 0 if msg.from_io else msg.operand, "io_tag": msg.io_tag,
                    "db_valid": int(msg.from_io), "db_line": msg.db_line}
            self.check(alloc == want, f"alloc {alloc} expected {want}")
            self.free_trackers.discard(free_index)
            low, high = self.lifetime
            self.trackers[free_index] = (msg.requester, self.model.cfg.partition[msg.requester],
                                         {"pool": decision.pool, "due": self.cycle + self.rng.randint(low, high)})
        self.check(query["valid"] == int(decision.query), f"inv query {query} for {decision}")
        if query["valid"]:
            self.check(query["hid"] == msg.head_hid and query["cluster"] == msg.requester % 16, f"query {query}")
        self.check(forced["valid"] == int(decision.kind in ("forced", "return") and decision.query),
                   f"forced {forced} for {decision}")
        if decision.query and decision.kind in ("forced", "return"):
            self.expected_pulls[msg.requester].append(msg)
            self.count("forced")

        if msg.from_io:
            want = {"valid": int(decision.kind in ("accept", "refuse")), "accepted": int(accepted),
                    "io_tag": msg.io_tag}
            if not want["valid"]:
                want["accepted"] = admit["accepted"]
            self.check(admit == want, f"I/O admit {admit} expected {want}")
            if decision.kind == "refuse":
                self.io.refused.append(msg)
            self.check(tap["valid"] == 0, "REQ tap for an I/O request")
            return

        self.expected_req_error = {"valid": 1, "error": int(decision.error is not None)}

        self.check(admit["valid"] == 0, "I/O admit for a REQ message")
        if decision.kind == "refuse":
            self.expected_retries[msg.requester].append(msg)
        error = decision.error is not None
        want_tap = {"valid": 1, "line_addr": msg.addr >> 6, "msg_type": msg.opcode, "point": POINT_IN,
                    "src": msg.requester, "dst": AGENT_HOME, "txn_id": msg.txn_id,
                    "partition": msg.tap_partition, "error": 0, "state_before": 0,
                    "state_after": 0, "hash": fold_hash(msg.operand) if msg.opcode == ATOMIC else 0,
                    "targets": 0, "hid": HID_DISCARD}
        self.check(tap == want_tap, f"REQ tap {tap} expected {want_tap}")
        if error:
            self.count(f"error{decision.error}")
            info = decision.error | (msg.requester << 8) | (msg.opcode << 12) | (msg.txn_id << 16)
            self.expected_ras = {"valid": 1, "kind": RAS_PROTOCOL, "line_addr": msg.addr >> 6, "info": info}

    async def run(self):
        # random initial state must not meet a clock edge out of reset
        self.dut.clk.set(Immediate(0))
        self.dut.rst_n.set(Immediate(0))
        start_clock(self.dut, 10)
        await self.reset()
        drain = 400
        for self.cycle in range(self.cycles + drain):
            self.stopping = self.cycle >= self.cycles
            await RisingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.observe()
            if self.errors:
                break
        assert not self.errors, "\n".join(self.errors)
        assert all(not queue for queue in self.expected_retries), "Retries never sent"
        assert all(not queue for queue in self.expected_pulls), "WbPulls never sent"
        self.dut._log.info("counts %s", dict(sorted(self.counts.items())))


def default_config(rng, allowance=8192, caps=None):
    partition = [rng.randrange(3) for _ in range(REQUESTERS)]
    qos_class = [rng.randrange(CLASSES) for _ in range(REQUESTERS)]
    weight = [rng.randrange(16) for _ in range(CLASSES)]
    cap = caps or [20, 40, SHARED, 5, 5, 5, 5, 5]
    return Config(partition, qos_class, weight, allowance, cap)


def require(bench, *names):
    missing = [name for name in names if bench.counts.get(name, 0) == 0]
    assert not missing, f"not exercised: {missing} in {bench.counts}"


@cocotb.test()
async def admission_random(dut):
    """Random cluster and I/O traffic with long-lived trackers, so the shared pool and caps fill."""
    rng = random.Random(11)
    bench = Bench(dut, 11, default_config(rng), cycles=6000, lifetime=(100, 600))
    await bench.run()
    require(bench, "accept_reserved", "accept_shared", "accept_credit", "refuse_full", "refuse_waiting", "grant",
            "forced", "return",
            f"error{PROTO_DUPLICATE}", f"error{PROTO_CREDIT}", f"error{PROTO_UNKNOWN}")


@cocotb.test()
async def admission_ahead(dut):
    """A small burst allowance, so requests and credits are held back for running ahead."""
    rng = random.Random(12)
    cfg = default_config(rng, allowance=300)
    cfg.weight = [1, 15, 4, 0]
    bench = Bench(dut, 12, cfg, cycles=6000, lifetime=(10, 80), idle_chance=0.3, error_chance=0.0)
    await bench.run()
    require(bench, "accept_reserved", "accept_shared", "refuse_ahead", "grant", "grant_ahead")


@cocotb.test()
async def grant_yields_to_admission(dut):
    """Small caps and a small allowance, so a grant and an acceptance meet on the last shared tracker."""
    rng = random.Random(16)
    cfg = default_config(rng, allowance=1500, caps=[3, 3, 3, 3, 3, 3, 3, 3])
    cfg.partition = [r % 2 for r in range(REQUESTERS)]
    bench = Bench(dut, 16, cfg, cycles=8000, lifetime=(5, 40), idle_chance=0.5, error_chance=0.0,
                  credit_return_chance=0.0)
    await bench.run()
    require(bench, "grant_ahead", "grant_yields", "refuse_left", "accept_shared")


@cocotb.test()
async def capped_requester_holds_back_no_one(dut):
    """Half the requesters share a partition with a cap far below the pool, so
    they are often held by it while the others run, and leave the system
    virtual time to the others while held."""
    rng = random.Random(17)
    cfg = default_config(rng, allowance=3000, caps=[SHARED, 3, SHARED, SHARED, SHARED, SHARED, SHARED, SHARED])
    cfg.partition = [r % 2 for r in range(REQUESTERS)]
    cfg.weight = [1, 1, 1, 1]
    bench = Bench(dut, 17, cfg, cycles=6000, lifetime=(40, 200), idle_chance=0.0, error_chance=0.0)
    await bench.run()
    require(bench, "cap_held", "refuse_full", "refuse_ahead", "accept_shared", "grant")


@cocotb.test()
async def admission_io_and_backpressure(dut):
    """Busy I/O port and a slow RSP out, so the REQ port gives way and the queues fill."""
    rng = random.Random(13)
    bench = Bench(dut, 13, default_config(rng, caps=[4, 4, 4, 4, 4, 4, 4, 4]), cycles=5000,
                  io_rate=0.4, rsp_ready_chance=0.3, lifetime=(50, 300), idle_chance=0.0,
                  completion_chance=0.2)
    await bench.run()
    require(bench, "io", "refuse", "grant", "accept_credit", "grant_io_first")


@cocotb.test()
async def free_returns_to_its_pool(dut):
    """Trackers are freed in any order, and each returns to the pool it was taken from."""
    rng = random.Random(14)
    bench = Bench(dut, 14, default_config(rng), cycles=4000, free_policy="any", lifetime=(50, 400))
    await bench.run()
    require(bench, "accept_shared", "refuse", "grant")


@cocotb.test()
async def partition_and_cap_writes(dut):
    """Partitions and caps are rewritten under traffic, also between a Retry
    and its grant, between a grant and its credited re-send, and below a
    partition's use. No partition takes a shared tracker past its cap, and a
    spent shared credit stays in the partition of its grant."""
    rng = random.Random(18)
    cfg = default_config(rng, allowance=6000, caps=[6, 4, 10, SHARED, SHARED, SHARED, SHARED, SHARED])
    bench = Bench(dut, 18, cfg, cycles=8000, lifetime=(60, 300), idle_chance=0.05, error_chance=0.0,
                  credit_return_chance=0.1, write_chance=0.03)
    await bench.run()
    require(bench, "moved_with_credit", "cap_below_use", "credit_spent_elsewhere", "refuse_full", "grant",
            "accept_credit", "accept_shared")


@cocotb.test()
async def shares_follow_weights(dut):
    """Every cluster always offers, so acceptances settle in proportion to the class weights."""
    rng = random.Random(17)
    cfg = default_config(rng, caps=[SHARED] * PARTITIONS)
    cfg.qos_class = [r % CLASSES for r in range(REQUESTERS)]
    cfg.weight = [8, 4, 2, 1]
    bench = Bench(dut, 17, cfg, cycles=14000, io_rate=0.0, rsp_ready_chance=1.0, lifetime=(10, 40),
                  error_chance=0.0, idle_chance=0.0, credit_return_chance=0.0, free_chance=1.0, warmup=2000)
    await bench.run()
    require(bench, "refuse_ahead", "accept_credit")
    total = sum(bench.accepted[:CLUSTERS])
    weight_sum = sum(cfg.weight[cfg.qos_class[c]] for c in range(CLUSTERS))
    shares = []
    for c in range(CLUSTERS):
        expected = total * cfg.weight[cfg.qos_class[c]] / weight_sum
        shares.append(round(bench.accepted[c] / expected, 3))
    dut._log.info("accepted %s, share over weight %s", bench.accepted[:CLUSTERS], shares)
    assert all(abs(share - 1) <= 0.1 for share in shares), shares


@cocotb.test()
async def io_turn(dut):
    """REQ gives the port to a waiting I/O request for one cycle, never two in a row."""
    rng = random.Random(15)
    bench = Bench(dut, 15, default_config(rng), cycles=0)
    dut.clk.set(Immediate(0))
    dut.rst_n.set(Immediate(0))
    start_clock(dut, 10)
    await bench.reset()
    dut.req_valid.value = 1
    dut.req_msg.value = pack(REQ_MSG, {"opcode": CREDIT_RETURN, "credited": 1})
    dut.io_ing_req_valid.value = 1
    dut.io_ing_req.value = pack(IO_REQ, {"opcode": READ_ONCE})
    dut.rsp_out_ready.value = 1
    history = []
    for _ in range(12):
        await ReadOnly()
        history.append((int(dut.req_ready.value), int(dut.ing_io_req_ready.value)))
        await RisingEdge(dut.clk)
    # REQ wins first, the waiting I/O request takes the next cycle, and so on
    assert history == [(1, 0), (0, 1)] * 6, history


class ScriptedBench(Bench):
    """A Bench whose REQ messages come from a list, one entry per cycle, where
    None leaves REQ idle for that cycle."""

    def __init__(self, dut, seed, cfg, script, **settings):
        super().__init__(dut, seed, cfg, cycles=len(script) + 8, io_rate=0.0, rsp_ready_chance=1.0,
                         error_chance=0.0, idle_chance=0.0, credit_return_chance=0.0,
                         completion_chance=0.0, free_chance=0.0, **settings)
        self.script = deque(script)
        self.decided = {}

    def pick_cluster_message(self):
        return self.script.popleft() if self.script else None

    def annotate(self, msg):
        msg.hit = msg.head_hid = msg.duplicate = msg.inv_pending = msg.inv_data = 0

    def check_i2(self, msg, decision, free_index):
        if msg is not None:
            self.decided[(msg.requester, msg.txn_id)] = decision
        super().check_i2(msg, decision, free_index)


@cocotb.test()
async def sp5_grant_and_admit(dut):
    """REQ was idle in the cycle before one in which the credit arbiter
    grants a waiter that is ahead while I2 decides a first-time request of a
    cluster, both on the last shared tracker of partition 0. The grant takes
    it and the request is refused, so the partition stays within its cap."""
    waiter, admitted = 0, 1
    fillers = list(range(2, 10))
    cfg = Config(partition=[0, 0] + [1] * (REQUESTERS - 2), qos_class=[0] + [1] * (REQUESTERS - 1),
                 weight=[1, 15, 15, 15], allowance=5000, cap=[3] + [SHARED] * (PARTITIONS - 1))
    txn = {}

    def request(r):
        txn[r] = txn.get(r, 0) + 1
        return Message(r, READ_SHARED, txn[r], (r << 20) | (txn[r] << 6))

    # the fillers keep REQ busy and, being active with a small virtual time,
    # keep the waiter ahead
    script = [request(r) for r in fillers]
    script += [request(waiter), request(waiter), request(admitted), request(admitted)]
    script += [request(waiter)]
    script += [request(r) for r in fillers]
    script += [request(admitted), request(admitted)]
    script += [request(fillers[0]), request(fillers[1])]
    script += [request(admitted), request(fillers[2]), None]
    script += [request(r) for r in fillers[3:]]
    bench = ScriptedBench(dut, 21, cfg, script)
    await bench.run()

    require(bench, "refuse_ahead", "refuse_left")
    outcome = [bench.decided[(admitted, t)] for t in range(1, 6)]
    assert [d.pool[0] for d in outcome[:4]] == ["reserved", "reserved", "shared", "shared"], outcome
    assert outcome[4].kind == "refuse" and outcome[4].reason == "left", outcome[4]
    assert bench.decided[(waiter, 3)].reason == "ahead", bench.decided[(waiter, 3)]
    assert bench.counts.get("grant", 0) == 1, bench.counts
    assert int(dut.u_pool.partition_used_q.value) & 0x7F == 3


class AllowanceWriteBench(ScriptedBench):
    """A ScriptedBench that writes BURST_ALLOWANCE to a new value in the cycle
    after the mover's given number of acceptances."""

    def __init__(self, dut, seed, cfg, script, mover, after, allowance):
        super().__init__(dut, seed, cfg, script)
        self.mover = mover
        self.after = after
        self.new_allowance = allowance
        self.mover_accepts = 0
        self.write_cycle = None

    def drive(self):
        super().drive()
        if self.write_cycle is None and self.mover_accepts >= self.after:
            self.reg.allowance = self.new_allowance
            self.dut.reg_ing_cfg.value = self.reg.word()
            self.write_cycle = self.cycle

    def check_i2(self, msg, decision, free_index):
        if msg is not None and msg.requester == self.mover and decision.kind == "accept":
            self.mover_accepts += 1
        super().check_i2(msg, decision, free_index)


@cocotb.test()
async def allowance_write_takes_effect(dut):
    """Cluster 0 sends in every cycle while cluster 1, accepted once, holds
    vt_sys back, so cluster 0 leads vt_sys by several steps. BURST_ALLOWANCE
    falls from 65535 to 0 in the cycle after cluster 0's fourth acceptance.
    The new value decides the request in I2 two cycles later, one cycle
    after a write to the other admission registers would, and that request
    is refused as ahead."""
    cfg = Config(partition=[0] * REQUESTERS, qos_class=[0] * REQUESTERS, weight=[1, 1, 1, 1],
                 allowance=65535, cap=[SHARED] * PARTITIONS)
    script = [Message(1, READ_SHARED, 1, 1 << 20)]
    script += [Message(0, READ_SHARED, t, (2 << 20) | (t << 6)) for t in range(1, 13)]
    bench = AllowanceWriteBench(dut, 22, cfg, script, mover=0, after=4, allowance=0)
    await bench.run()
    require(bench, "refuse_ahead")


def test_ingress():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_common.f", "rtl/ingress/rtl.f", "rtl/ingress/checkers.f"])
