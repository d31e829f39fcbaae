import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mhn_tb.unit import Layout, hold_reset, run_standalone

TOPLEVEL = "mhn_snoop"
TIMEOUT = 300

TRACKERS = 128
SLOT_BASE = 0x80
SLOTS = 8
CLUSTERS = 16
QUEUE_DEPTH = 4
LINE_W = 42

INVALIDATE, FWD_SHARED, FWD_EXCLUSIVE = 0, 1, 2
INV_ACK, FWD_ACK_CLEAN, FWD_ACK_DIRTY, FWD_ACK_MISS, COMP_ACK = range(5)
FWD_ACKS = {"clean": FWD_ACK_CLEAN, "dirty": FWD_ACK_DIRTY, "miss": FWD_ACK_MISS}
RAS_PROTOCOL = 5
PROTO_UNEXPECTED_RSP, PROTO_UNKNOWN_OPCODE = 0, 4
CHANNEL_RSP_IN = 1
POINT_IN, POINT_OUT = 0, 1
AGENT_HOME = 17
TRACE_TYPE_SNP, TRACE_TYPE_RSP_IN = 0x10, 0x14
STATUS_W = 6

# the status of a home id is compared exactly once it has had no event for this many cycles, and
# before that must show all zeros while its search runs and no acknowledgments done too early
SETTLE = 3

SNOOP_REQ = Layout(("hid", 8), ("opcode", 2), ("targets", 16), ("line", LINE_W), ("fwd_home", 1),
                   ("fwd_cluster", 4), ("fwd_txn_id", 8), ("owner_valid", 1), ("owner", 4))
PULL = Layout(("valid", 1), ("owner_hid", 8), ("line", LINE_W), ("targets", 16), ("data_valid", 1),
              ("data_cluster", 4))
SNP_MSG = Layout(("opcode", 2), ("targets", 16), ("hid", 8), ("line", LINE_W), ("fwd_home", 1),
                 ("fwd_cluster", 4), ("fwd_txn_id", 8))
RSP_IN = Layout(("valid", 1), ("opcode", 3), ("src", 4), ("hid", 8))
STATUS = Layout(("snooped", 1), ("acks_done", 1), ("data_pending", 1), ("fwd_miss", 1), ("fwd_dirty", 1),
                ("data_from_cluster", 1))
HID_EVENT = Layout(("valid", 1), ("hid", 8))
QUERY = Layout(("valid", 1), ("hid", 8), ("cluster", 4))
TAP = Layout(("valid", 1), ("line", LINE_W), ("msg_type", 6), ("point", 2), ("src", 5), ("dst", 5),
             ("txn_id", 8), ("partition", 3), ("error", 1), ("state_before", 2), ("state_after", 2),
             ("hash", 32), ("targets", 16), ("hid", 8))
RAS = Layout(("valid", 1), ("kind", 3), ("line_addr", LINE_W), ("info", 24))

INPUTS = ["trk_snp_req_valid", "trk_snp_req", "bi_snp_req_valid", "bi_snp_req", "trk_snp_pull_taken",
          "trk_snp_pulled", "snp_ready", "rsp_in_msg", "trk_snp_expect_data", "db_snp_dat_in",
          "ing_snp_inv_query_i2", "ing_snp_forced_wb_i2"]

IDLE_STATUS = STATUS.pack(acks_done=1)


def bits(mask):
    return [cluster for cluster in range(CLUSTERS) if mask >> cluster & 1]


def field(word, index, field_width):
    return word >> (index * field_width) & ((1 << field_width) - 1)


def hid_known(hid):
    return hid < TRACKERS or SLOT_BASE <= hid < SLOT_BASE + SLOTS


class Snoop:
    """One snoop request and the way its clusters will answer it.

    answers maps each target that is not pulled to "ack", "forced", "clean",
    "dirty" or "miss". home_data says whether the owner also sends the line
    to the home on DAT in.
    """

    def __init__(self, hid, opcode, targets, line, fwd_home=0, fwd_cluster=0, fwd_txn_id=0, owner=None,
                 answers=None, pulled=0, home_data=False):
        self.hid = hid
        self.opcode = opcode
        self.targets = targets
        self.line = line
        self.fwd_home = fwd_home
        self.fwd_cluster = fwd_cluster
        self.fwd_txn_id = fwd_txn_id
        self.owner_valid = owner is not None
        self.owner = owner or 0
        self.pulled = pulled
        self.answers = answers if answers is not None else {cluster: "ack" for cluster in bits(targets & ~pulled)}
        self.home_data = home_data
        self.accepted_at = None
        self.committed_at = None
        self.sent_at = None
        self.source = "bi" if hid >= SLOT_BASE else "trk"

    @property
    def kind(self):
        if self.opcode == INVALIDATE:
            return "invalidate"
        if self.opcode == FWD_EXCLUSIVE:
            return "fwd_exclusive"
        return "fwd_home" if self.fwd_home else "fwd_shared"

    @property
    def sent_targets(self):
        return self.targets & ~self.pulled

    def request(self):
        return SNOOP_REQ.pack(hid=self.hid, opcode=self.opcode, targets=self.targets, line=self.line,
                              fwd_home=self.fwd_home, fwd_cluster=self.fwd_cluster, fwd_txn_id=self.fwd_txn_id,
                              owner_valid=int(self.owner_valid), owner=self.owner)

    def pull(self):
        return {"valid": 1, "owner_hid": self.hid, "line": self.line, "targets": self.targets,
                "data_valid": int(self.owner_valid), "data_cluster": self.owner}

    def message(self):
        forward = self.opcode != INVALIDATE
        to_cluster = forward and not self.fwd_home
        return {"opcode": self.opcode, "targets": self.sent_targets, "hid": self.hid, "line": self.line,
                "fwd_home": int(forward and self.fwd_home), "fwd_cluster": self.fwd_cluster if to_cluster else 0,
                "fwd_txn_id": self.fwd_txn_id if to_cluster else 0}

    def __repr__(self):
        return f"snoop(hid {self.hid:#x}, op {self.opcode}, targets {self.targets:#06x})"


class Entry:
    """Acknowledgment state of one home txn_id, as the microarchitecture gives it."""

    def __init__(self):
        self.in_flight = False
        self.pending = 0
        self.snooped = False
        self.data_pending = False
        self.fwd_miss = False
        self.fwd_dirty = False
        self.data_from_cluster = False
        self.kind = "invalidate"
        self.owner_valid = False
        self.accepted_at = -100
        self.last = -100

    def status(self):
        return STATUS.pack(snooped=int(self.snooped), acks_done=int(not self.in_flight and self.pending == 0),
                           data_pending=int(self.data_pending), fwd_miss=int(self.fwd_miss),
                           fwd_dirty=int(self.fwd_dirty), data_from_cluster=int(self.data_from_cluster))


class SnoopBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.errors = []
        self.first_cycle = None

        # pacing
        self.snp_ready_chance = 1.0
        self.pull_taken_chance = 1.0
        self.query_chance = 0.3
        self.answer_delay = (1, 6)
        self.query_focus = None
        self.reset_cycles = 0
        self.after_reset = []

        self.clear()

    def clear(self):
        self.entries = {hid: Entry() for hid in list(range(TRACKERS)) + [SLOT_BASE + s for s in range(SLOTS)]}
        self.waiting = {"trk": [], "bi": []}
        self.offered = {"trk": None, "bi": None}
        self.s1 = None
        self.s1_taken = False
        self.s2 = None
        self.queue = []
        self.answers = []
        self.forced = []
        self.dat_in = []
        self.expect = []
        self.lanes = [None, None]
        self.lane_history = {}
        self.snp_sent = None
        self.query = None
        self.accepted = []
        self.sent = []
        self.compacks = []
        self.ras = []
        self.passed = {"trk": 0, "bi": 0}
        self.queue_peak = 0

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            assert len(self.errors) < 10, "\n".join(self.errors)

    def finish(self):
        assert not self.errors, "\n".join(self.errors)

    # stimulus
    def offer(self, snoop):
        self.waiting[snoop.source].append(snoop)

    def send_raw(self, lanes, at=None):
        """Puts one RSP in beat, lane 0 and 1 as (opcode, src, hid) or None, on the port as it is."""
        self.answers.append([self.cycle + 1 if at is None else at, lanes])

    def expect_data(self, hid, at=None):
        self.expect.append((self.cycle + 1 if at is None else at, hid))

    def data_in(self, hid, at=None):
        self.dat_in.append((self.cycle + 1 if at is None else at, hid))

    def busy(self):
        return (any(self.waiting.values()) or any(self.offered.values()) or self.s1 or self.s2 or self.queue or
                self.answers or self.forced or self.dat_in or self.expect)

    def pick(self, source):
        if self.offered[source] is None and self.waiting[source]:
            self.offered[source] = self.waiting[source].pop(0)
        return self.offered[source]

    # one cycle
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.reset_cycles:
                await self.apply_reset()
            self.drive()
            await ReadOnly()
            self.sample()

    async def apply_reset(self):
        """Holds rst_n low for reset_cycles edges, then drives the first cycle after it."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        for _ in range(self.reset_cycles):
            await ReadOnly()
            self.check(int(dut.snp_valid.value) == 0, "snp_valid high in reset")
            self.check(int(dut.rsp_in_ready.value) == 0, "rsp_in_ready high in reset")
            self.check(PULL.unpack(dut.snp_trk_pull.value.to_unsigned())["valid"] == 0, "search valid in reset")
            statuses = [field(dut.snp_trk_status.value.to_unsigned(), hid, STATUS_W) for hid in range(TRACKERS)]
            statuses += [field(dut.snp_bi_status.value.to_unsigned(), slot, STATUS_W) for slot in range(SLOTS)]
            self.check(all(status == IDLE_STATUS for status in statuses), "acknowledgment status not idle in reset")
            await RisingEdge(dut.clk)
            self.cycle += 1
        self.reset_cycles = 0
        self.clear()
        for snoop in self.after_reset:
            self.offer(snoop)
        self.after_reset = []
        dut.rst_n.value = 1
        self.first_cycle = self.cycle

    def drive(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        # snoop requests, held until taken
        trk = self.pick("trk")
        bi = self.pick("bi")
        dut.trk_snp_req_valid.value = int(trk is not None)
        dut.trk_snp_req.value = trk.request() if trk else rng.getrandbits(SNOOP_REQ.width)
        dut.bi_snp_req_valid.value = int(bi is not None)
        dut.bi_snp_req.value = bi.request() if bi else rng.getrandbits(SNOOP_REQ.width)

        # rule 5 search port of the tracker table
        self.pull_taken = int(rng.random() < self.pull_taken_chance)
        dut.trk_snp_pull_taken.value = self.pull_taken
        dut.trk_snp_pulled.value = self.s2.pulled if self.s2 else 0
        dut.snp_ready.value = int(rng.random() < self.snp_ready_chance)

        # rsp in, one beat per cycle
        beat = None
        for index, (due, lanes) in enumerate(self.answers):
            if due <= cycle:
                beat = self.answers.pop(index)[1]
                break
        self.lanes = beat or [None, None]
        word = 0
        for lane, answer in enumerate(self.lanes):
            if answer is not None:
                opcode, src, hid = answer
                word |= RSP_IN.pack(valid=1, opcode=opcode, src=src, hid=hid) << (lane * RSP_IN.width)
            else:
                word |= RSP_IN.pack(valid=0, opcode=rng.randrange(8), src=rng.randrange(16),
                                    hid=rng.randrange(256)) << (lane * RSP_IN.width)
        dut.rsp_in_msg.value = word

        # writeback classification, where a forced writeback brings its own query
        self.forced_now = None
        for index, (due, hid, cluster) in enumerate(self.forced):
            if due <= cycle:
                self.forced_now = self.forced.pop(index)[1:]
                break
        if self.forced_now:
            hid, cluster = self.forced_now
            self.query = (1, hid, cluster)
            dut.ing_snp_forced_wb_i2.value = QUERY.pack(valid=1, hid=hid, cluster=cluster)
        else:
            live = [hid for hid, entry in self.entries.items() if entry.last > cycle - 40]
            hid = rng.choice(live) if live and rng.random() < 0.8 else rng.randrange(256)
            cluster = rng.randrange(CLUSTERS)
            if self.query_focus and rng.random() < 0.8:
                hid, cluster = self.query_focus
            self.query = (int(rng.random() < self.query_chance), hid, cluster)
            dut.ing_snp_forced_wb_i2.value = QUERY.pack(valid=0, hid=rng.randrange(256),
                                                        cluster=rng.randrange(CLUSTERS))
        dut.ing_snp_inv_query_i2.value = QUERY.pack(valid=self.query[0], hid=self.query[1], cluster=self.query[2])

        # data events, one of each per cycle
        self.dat_in_now = self.take_due(self.dat_in)
        self.expect_now = self.take_due(self.expect)
        dut.db_snp_dat_in.value = HID_EVENT.pack(valid=1, hid=self.dat_in_now) if self.dat_in_now is not None \
            else HID_EVENT.pack(valid=0, hid=rng.randrange(256))
        dut.trk_snp_expect_data.value = HID_EVENT.pack(valid=1, hid=self.expect_now) \
            if self.expect_now is not None else HID_EVENT.pack(valid=0, hid=rng.randrange(256))

    def take_due(self, events):
        for index, (due, hid) in enumerate(events):
            if due <= self.cycle:
                return events.pop(index)[1]
        return None

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        entries = self.entries

        # taps and events of the previous cycle's handshakes
        self.check_taps()

        # status before this cycle's events, which show from the next cycle
        self.check_status()

        # invalidate query, which already sees this cycle's commit
        self.check_query()

        # requests and the two search stages
        room = len(self.queue) + int(self.s1 is not None) + int(self.s2 is not None) < QUEUE_DEPTH
        hold = self.s1 is not None and not self.pull_taken
        accepted = None
        for source in ("trk", "bi"):
            valid = int(getattr(dut, f"{source}_snp_req_valid").value)
            ready = int(getattr(dut, f"snp_{source}_req_ready").value)
            if valid and ready:
                self.check(room and not hold, f"{source} request taken with room {room} and hold {hold}")
                self.check(accepted is None, "two requests taken in one cycle")
                accepted = self.offered[source]
                self.offered[source] = None
                self.passed[source] = 0
        for source, other in (("trk", "bi"), ("bi", "trk")):
            if self.offered[source] is not None and accepted is not None and accepted.source == other:
                self.passed[source] += 1
                self.check(self.passed[source] < 2, f"{source} request passed over twice")
        if room and not hold and (self.offered["trk"] or self.offered["bi"]):
            self.check(accepted is not None, "no request taken although the queue has room")

        pull = PULL.unpack(dut.snp_trk_pull.value.to_unsigned())
        if self.s1 is not None:
            self.check(pull == self.s1.pull(), f"search {pull} for {self.s1}")
        else:
            self.check(pull["valid"] == 0, f"search {pull} with no snoop in S1")

        # snp port
        snp_valid = int(dut.snp_valid.value)
        self.check(snp_valid == int(bool(self.queue)), f"snp_valid {snp_valid} with {len(self.queue)} queued")
        self.snp_sent = None
        if snp_valid and int(dut.snp_ready.value):
            message = SNP_MSG.unpack(dut.snp_msg.value.to_unsigned())
            if self.queue:
                snoop = self.queue.pop(0)
                self.check(message == snoop.message(), f"SNP {message} for {snoop}")
                self.delivered(snoop)
                self.snp_sent = snoop

        if self.s2 is not None:
            self.commit(self.s2)

        if accepted is not None:
            accepted.accepted_at = cycle
            entry = entries[accepted.hid]
            self.check(not entry.in_flight and entry.pending == 0, f"{accepted} taken while its hid is busy")
            entries[accepted.hid] = Entry()
            entries[accepted.hid].in_flight = True
            entries[accepted.hid].accepted_at = cycle
            entries[accepted.hid].last = cycle
            self.accepted.append(accepted)

        # rsp in lanes, lane 0 first
        self.lane_history[cycle] = [self.answer(lane, answer) for lane, answer in enumerate(self.lanes)]
        self.lane_history.pop(cycle - 4, None)
        self.check(int(dut.rsp_in_ready.value) == 1, "rsp_in_ready low out of reset")

        if self.forced_now:
            hid, cluster = self.forced_now
            entry = entries[hid]
            self.check(entry.pending >> cluster & 1, f"forced writeback of cluster {cluster} for idle hid {hid:#x}")
            entry.pending &= ~(1 << cluster)
            if entry.owner_valid:
                entry.data_pending = True
            entry.last = cycle
        if self.dat_in_now is not None:
            entry = entries[self.dat_in_now]
            entry.data_pending = False
            entry.data_from_cluster = True
            entry.last = cycle
        if self.expect_now is not None:
            entries[self.expect_now].data_pending = True
            entries[self.expect_now].last = cycle

        # stage moves, where a forced writeback may already meet the commit
        self.s2 = self.s1 if self.s1 is not None and self.pull_taken else None
        if self.s2 is not None:
            for cluster, answer in self.s2.answers.items():
                if answer == "forced":
                    self.forced.append((cycle + 1 + self.rng.randint(0, 6), self.s2.hid, cluster))
        if accepted is not None:
            self.s1 = accepted
        elif not hold:
            self.s1 = None
        self.queue_peak = max(self.queue_peak, len(self.queue))

    def commit(self, snoop):
        cycle = self.cycle
        entry = Entry()
        entry.pending = snoop.sent_targets
        entry.snooped = True
        entry.kind = snoop.kind
        entry.owner_valid = snoop.owner_valid
        entry.data_pending = snoop.owner_valid and bool(snoop.pulled >> snoop.owner & 1)
        entry.accepted_at = self.entries[snoop.hid].accepted_at
        entry.last = cycle
        self.entries[snoop.hid] = entry
        snoop.committed_at = cycle
        if snoop.sent_targets:
            self.queue.append(snoop)
        if entry.data_pending:
            self.data_in(snoop.hid, cycle + self.rng.randint(1, 6))

    def delivered(self, snoop):
        """Each target answers once the snoop has reached it."""
        snoop.sent_at = self.cycle
        rng = self.rng
        for cluster, answer in snoop.answers.items():
            due = self.cycle + rng.randint(*self.answer_delay)
            if answer == "ack":
                self.schedule(due, (INV_ACK, cluster, snoop.hid))
            elif answer in FWD_ACKS:
                self.schedule(due, (FWD_ACKS[answer], cluster, snoop.hid))
            elif answer == "forced" and snoop.owner_valid:
                # the writeback data lands well after the forced writeback
                self.data_in(snoop.hid, self.cycle + 12 + rng.randint(0, 6))
        if snoop.home_data:
            self.data_in(snoop.hid, self.cycle + rng.randint(*self.answer_delay))
        self.sent.append(snoop)

    def schedule(self, due, answer):
        # answers due in the same cycle share a beat
        for beat_due, lanes in self.answers:
            if beat_due == due and None in lanes:
                lanes[lanes.index(None)] = answer
                return
        lanes = [None, None]
        lanes[self.rng.randrange(2)] = answer
        self.answers.append([due, lanes])

    def answer(self, lane, answer):
        """Applies one lane to the model and returns what the port must show for it."""
        if answer is None:
            return None
        opcode, src, hid = answer
        entry = self.entries.get(hid)
        is_ack = opcode in (INV_ACK, FWD_ACK_CLEAN, FWD_ACK_DIRTY, FWD_ACK_MISS)
        if is_ack and entry is not None and entry.pending >> src & 1 and \
                (opcode == INV_ACK) == (entry.kind == "invalidate"):
            entry.pending &= ~(1 << src)
            entry.last = self.cycle
            if opcode == FWD_ACK_MISS:
                entry.fwd_miss = True
            if opcode == FWD_ACK_DIRTY:
                entry.fwd_dirty = True
            data = (opcode == FWD_ACK_DIRTY and entry.kind in ("fwd_shared", "fwd_home")) or \
                (opcode == FWD_ACK_CLEAN and entry.kind == "fwd_home")
            if data and not entry.data_from_cluster:
                entry.data_pending = True
            return (lane, answer, "ack")
        if opcode == COMP_ACK and hid < TRACKERS:
            self.compacks.append((self.cycle, hid, src))
            return (lane, answer, "compack")
        code = PROTO_UNKNOWN_OPCODE if opcode > COMP_ACK else PROTO_UNEXPECTED_RSP
        self.ras.append((self.cycle, lane, answer, code))
        return (lane, answer, "error")

    # checks
    def check_taps(self):
        dut = self.dut
        cycle = self.cycle

        tap = TAP.unpack(dut.snp_trc_tap_snp.value.to_unsigned())
        if self.snp_sent is not None:
            snoop = self.snp_sent
            targets = snoop.sent_targets
            expected = {"valid": 1, "line": snoop.line, "msg_type": TRACE_TYPE_SNP + snoop.opcode,
                        "point": POINT_OUT, "src": AGENT_HOME, "dst": bits(targets)[0], "txn_id": snoop.hid,
                        "targets": targets}
            self.check(all(tap[name] == value for name, value in expected.items()), f"SNP tap {tap} for {snoop}")
        else:
            self.check(tap["valid"] == 0, "SNP tap with no SNP message")

        # rsp in taps and compacks follow the port by one cycle, protocol errors by two
        taps = dut.snp_trc_tap_rsp_in.value.to_unsigned()
        compack = dut.snp_trk_compack.value.to_unsigned()
        compack_src = dut.snp_trk_compack_src.value.to_unsigned()
        ras = dut.snp_reg_ras.value.to_unsigned()
        previous = self.lane_history.get(cycle - 1, [None, None])
        older = self.lane_history.get(cycle - 2, [None, None])
        for lane in range(2):
            tap = TAP.unpack(field(taps, lane, TAP.width))
            event = HID_EVENT.unpack(field(compack, lane, HID_EVENT.width))
            seen = previous[lane]
            if seen is None:
                self.check(tap["valid"] == 0 and event["valid"] == 0, f"lane {lane} tap or CompAck with no response")
            else:
                _, (opcode, src, hid), outcome = seen
                expected = {"valid": 1, "msg_type": TRACE_TYPE_RSP_IN + opcode, "point": POINT_IN, "src": src,
                            "dst": AGENT_HOME, "txn_id": hid, "error": int(outcome == "error")}
                self.check(all(tap[name] == value for name, value in expected.items()),
                           f"lane {lane} tap {tap} for {seen}")
                if outcome == "compack":
                    self.check(event == {"valid": 1, "hid": hid} and field(compack_src, lane, 4) == src,
                               f"lane {lane} CompAck event {event} for {seen}")
                else:
                    self.check(event["valid"] == 0, f"lane {lane} CompAck event for {seen}")

            error = RAS.unpack(field(ras, lane, RAS.width))
            seen = older[lane]
            if seen is not None and seen[2] == "error":
                _, (opcode, src, hid), _ = seen
                code = PROTO_UNKNOWN_OPCODE if opcode > COMP_ACK else PROTO_UNEXPECTED_RSP
                info = code | CHANNEL_RSP_IN << 4 | src << 8 | opcode << 12 | hid << 16
                self.check(error["valid"] == 1 and error["kind"] == RAS_PROTOCOL and error["info"] == info,
                           f"lane {lane} RAS {error} for {seen}")
            else:
                self.check(error["valid"] == 0, f"lane {lane} RAS event {error} with no error")

    def check_status(self):
        dut = self.dut
        cycle = self.cycle
        words = {"trk": dut.snp_trk_status.value.to_unsigned(), "bi": dut.snp_bi_status.value.to_unsigned()}
        for hid, entry in self.entries.items():
            if hid < TRACKERS:
                status = field(words["trk"], hid, STATUS_W)
            else:
                status = field(words["bi"], hid - SLOT_BASE, STATUS_W)
            if entry.last <= cycle - SETTLE:
                self.check(status == entry.status(),
                           f"hid {hid:#x} status {STATUS.unpack(status)}, expected {STATUS.unpack(entry.status())}")
            elif entry.in_flight and entry.accepted_at < cycle:
                self.check(status == 0, f"hid {hid:#x} status {STATUS.unpack(status)} while its search runs")
            elif entry.pending and entry.accepted_at < cycle:
                self.check(not STATUS.unpack(status)["acks_done"], f"hid {hid:#x} shows acks done too early")

    def check_query(self):
        dut = self.dut
        cycle = self.cycle
        valid, hid, cluster = self.query
        pending = int(dut.snp_ing_inv_pending_i2.value)
        data = int(dut.snp_ing_inv_data_i2.value)
        if not valid:
            self.check(pending == 0 and data == 0, f"query answered {pending}, {data} while not valid")
            return
        expected = False
        entry = self.entries.get(hid) if hid_known(hid) else None
        snoop = self.s2 if self.s2 is not None and self.s2.hid == hid else None
        if snoop is not None:
            expected = snoop.kind == "invalidate" and bool(snoop.sent_targets >> cluster & 1)
            owner_valid = snoop.owner_valid
        elif entry is not None:
            expected = entry.kind == "invalidate" and bool(entry.pending >> cluster & 1)
            owner_valid = entry.owner_valid
        self.check(pending == int(expected), f"query of hid {hid:#x} cluster {cluster}: pending {pending}")
        self.check(data == int(expected and owner_valid), f"query of hid {hid:#x} cluster {cluster}: data {data}")


async def start(dut, seed, **pacing):
    await hold_reset(dut, 4, INPUTS)
    bench = SnoopBench(dut, random.Random(seed))
    for name, value in pacing.items():
        setattr(bench, name, value)
    cocotb.start_soon(bench.run())
    return bench


async def drain(bench, limit=3000):
    for _ in range(limit):
        await RisingEdge(bench.dut.clk)
        if not bench.busy() and all(entry.last <= bench.cycle - SETTLE - 1 for entry in bench.entries.values()):
            break
    assert not bench.busy(), f"traffic left after {limit} cycles"
    await RisingEdge(bench.dut.clk)
    bench.finish()


def status_of(dut, hid):
    if hid < TRACKERS:
        return STATUS.unpack(field(dut.snp_trk_status.value.to_unsigned(), hid, STATUS_W))
    return STATUS.unpack(field(dut.snp_bi_status.value.to_unsigned(), hid - SLOT_BASE, STATUS_W))


def done_status(**flags):
    values = {"snooped": 1, "acks_done": 1, "data_pending": 0, "fwd_miss": 0, "fwd_dirty": 0,
              "data_from_cluster": 0}
    values.update(flags)
    return values


def mask(*clusters):
    return sum(1 << cluster for cluster in clusters)


def random_snoop(rng, hid):
    """A snoop of one decision-table row, with random clusters and answers."""
    line = rng.getrandbits(LINE_W)
    requester = rng.randrange(CLUSTERS)
    owner = rng.choice([cluster for cluster in range(CLUSTERS) if cluster != requester])
    sharers = rng.getrandbits(CLUSTERS) | mask(owner)
    row = rng.choice(["forward", "forward_exclusive", "forward_home", "invalidate", "invalidate_owner"])
    if hid >= SLOT_BASE:
        row = rng.choice(["invalidate", "invalidate_owner"])
    if row.startswith("forward"):
        opcode = FWD_EXCLUSIVE if row == "forward_exclusive" else FWD_SHARED
        fwd_home = int(row == "forward_home")
        pulled = mask(owner) if rng.random() < 0.15 else 0
        answer = rng.choice(["clean", "dirty", "miss"])
        home_data = not pulled and ((answer == "dirty" and opcode == FWD_SHARED) or
                                    (fwd_home and answer == "clean"))
        answers = {} if pulled else {owner: answer}
        return Snoop(hid, opcode, mask(owner), line, fwd_home=fwd_home, fwd_cluster=0 if fwd_home else requester,
                     fwd_txn_id=0 if fwd_home else rng.randrange(256), owner=owner, answers=answers, pulled=pulled,
                     home_data=home_data)
    if row == "invalidate_owner":
        pulled = mask(owner) if rng.random() < 0.15 else 0
        answers = {} if pulled else {owner: rng.choice(["ack", "forced"])}
        return Snoop(hid, INVALIDATE, mask(owner), line, owner=owner, answers=answers, pulled=pulled)
    pulled = sharers & rng.getrandbits(CLUSTERS) & rng.getrandbits(CLUSTERS)
    answers = {cluster: rng.choice(["ack", "ack", "forced"]) for cluster in bits(sharers & ~pulled)}
    return Snoop(hid, INVALIDATE, sharers, line, answers=answers, pulled=pulled)


class Traffic:
    """Offers random snoops from both sources on home txn_ids that are free."""

    def __init__(self, bench, count, slots=True):
        self.bench = bench
        self.count = count
        self.slots = slots
        self.offered = 0
        self.live = {}

    def free(self, hid):
        bench = self.bench
        snoop = self.live.get(hid)
        if snoop is None:
            return True
        entry = bench.entries[hid]
        if snoop.committed_at is None or entry.pending or entry.data_pending or entry.last > bench.cycle - SETTLE - 1:
            return False
        if any(event[1] == hid for event in bench.dat_in + bench.forced):
            return False
        return not any(answer and answer[2] == hid for _, lanes in bench.answers for answer in lanes)

    async def run(self, chance=0.7):
        bench = self.bench
        rng = bench.rng
        while self.offered < self.count:
            await RisingEdge(bench.dut.clk)
            for source, hids in (("trk", range(TRACKERS)), ("bi", range(SLOT_BASE, SLOT_BASE + SLOTS))):
                if source == "bi" and not self.slots:
                    continue
                if bench.waiting[source] or rng.random() > chance or self.offered >= self.count:
                    continue
                free = [hid for hid in hids if self.free(hid)]
                if free:
                    snoop = random_snoop(rng, rng.choice(free))
                    self.live[snoop.hid] = snoop
                    bench.offer(snoop)
                    self.offered += 1


@cocotb.test()
async def snoop_per_request_type(dut):
    """One snoop of each decision-table row that has one, and of each back-invalidation, answered normally."""
    bench = await start(dut, cocotb.RANDOM_SEED)
    requester, owner = 3, 9
    sharers = mask(1, 3, 5, 12)
    rows = [
        ("ReadShared on E{o}",
         Snoop(0x01, FWD_SHARED, mask(owner), 0x1000, fwd_cluster=requester, fwd_txn_id=0x21, owner=owner,
               answers={owner: "clean"}), done_status()),
        ("ReadExclusive on S{P}",
         Snoop(0x02, INVALIDATE, sharers & ~mask(requester), 0x1001), done_status()),
        ("ReadExclusive on E{o}",
         Snoop(0x03, FWD_EXCLUSIVE, mask(owner), 0x1002, fwd_cluster=requester, fwd_txn_id=0x22, owner=owner,
               answers={owner: "dirty"}), done_status(fwd_dirty=1)),
        ("Upgrade on S{P}",
         Snoop(0x04, INVALIDATE, sharers & ~mask(requester), 0x1003), done_status()),
        ("Atomic on S{P}",
         Snoop(0x05, INVALIDATE, sharers, 0x1004), done_status()),
        ("Atomic on E{o}",
         Snoop(0x06, INVALIDATE, mask(owner), 0x1005, owner=owner, answers={owner: "forced"}),
         done_status(data_from_cluster=1)),
        ("ReadOnce on E{o}",
         Snoop(0x07, FWD_SHARED, mask(owner), 0x1006, fwd_home=1, owner=owner, answers={owner: "clean"},
               home_data=True), done_status(data_from_cluster=1)),
        ("WriteUnique on S{P}",
         Snoop(0x7F, INVALIDATE, sharers, 0x1007), done_status()),
        ("WriteUnique on E{o}",
         Snoop(0x08, INVALIDATE, mask(owner), 0x1008, owner=owner), done_status()),
        ("back-invalidation of S{P}",
         Snoop(SLOT_BASE + 2, INVALIDATE, sharers, 0x1009), done_status()),
        ("back-invalidation of E{o}",
         Snoop(SLOT_BASE + 7, INVALIDATE, mask(owner), 0x100A, owner=owner, answers={owner: "forced"}),
         done_status(data_from_cluster=1)),
    ]
    for name, snoop, expected in rows:
        bench.offer(snoop)
        await drain(bench, 200)
        assert snoop in bench.sent, f"{name}: no SNP message"
        status = status_of(dut, snoop.hid)
        assert status == expected, f"{name}: status {status}, expected {expected}"
    bench.finish()


@cocotb.test()
async def forward_answers(dut):
    """Every FwdAck to every kind of forward, with the home copy before, with or after the FwdAck."""
    bench = await start(dut, cocotb.RANDOM_SEED, answer_delay=(1, 4))
    rng = bench.rng
    cases = []
    hid = 0x10
    for opcode, fwd_home in ((FWD_SHARED, 0), (FWD_EXCLUSIVE, 0), (FWD_SHARED, 1)):
        for answer in ("clean", "dirty", "miss"):
            for _ in range(3):
                owner = rng.randrange(CLUSTERS)
                home_data = (answer == "dirty" and opcode == FWD_SHARED) or (fwd_home and answer == "clean")
                snoop = Snoop(hid, opcode, mask(owner), rng.getrandbits(LINE_W), fwd_home=fwd_home,
                              fwd_cluster=0 if fwd_home else (owner + 1) % CLUSTERS, fwd_txn_id=hid + 0x40,
                              owner=owner, answers={owner: answer}, home_data=home_data)
                expected = done_status(fwd_miss=int(answer == "miss"), fwd_dirty=int(answer == "dirty"),
                                       data_from_cluster=int(home_data))
                cases.append((snoop, expected))
                bench.offer(snoop)
                hid += 1
    await drain(bench)
    for snoop, expected in cases:
        status = status_of(dut, snoop.hid)
        assert status == expected, f"{snoop} answered {snoop.answers}: status {status}, expected {expected}"

    # a dirty FwdAck after FwdShared waits for its home copy
    snoop = Snoop(0x30, FWD_SHARED, mask(4), 0x2000, fwd_cluster=6, fwd_txn_id=0x31, owner=4,
                  answers={4: "dirty"})
    bench.offer(snoop)
    await drain(bench)
    for _ in range(20):
        await RisingEdge(dut.clk)
    status = status_of(dut, 0x30)
    assert status == done_status(fwd_dirty=1, data_pending=1), f"status without the home copy {status}"
    bench.data_in(0x30)
    await drain(bench)
    status = status_of(dut, 0x30)
    assert status == done_status(fwd_dirty=1, data_from_cluster=1), f"status after the home copy {status}"

    # a WbPull that names the hid expects data in the same way
    bench.expect_data(0x30)
    await drain(bench)
    assert status_of(dut, 0x30)["data_pending"] == 1, "expected data not pending"
    bench.data_in(0x30)
    await drain(bench)
    assert status_of(dut, 0x30)["data_pending"] == 0, "expected data still pending after it landed"
    bench.finish()


@cocotb.test()
async def acknowledgments_collected(dut):
    """Multicast Invalidates to up to 16 clusters, answered two per beat, are done only after the last answer."""
    bench = await start(dut, cocotb.RANDOM_SEED, answer_delay=(1, 3))
    rng = bench.rng
    snoops = [Snoop(0x20 + index, INVALIDATE, rng.getrandbits(CLUSTERS) | 1 << index, rng.getrandbits(LINE_W))
              for index in range(12)]
    snoops.append(Snoop(0x40, INVALIDATE, 0xFFFF, 0x3000))
    snoops.append(Snoop(SLOT_BASE, INVALIDATE, 0xFFFF, 0x3001))
    for snoop in snoops:
        bench.offer(snoop)
    two = 0
    for _ in range(400):
        await RisingEdge(dut.clk)
        two += all(answer is not None for answer in bench.lanes)
        if not bench.busy():
            break
    await drain(bench)
    assert two > 0, "no beat carried two acknowledgments"
    for snoop in snoops:
        assert status_of(dut, snoop.hid) == done_status(), f"{snoop} not done"


@cocotb.test()
async def invalidate_query(dut):
    """WriteBack classification follows each Invalidate's targets from its commit to its last answer."""
    bench = await start(dut, cocotb.RANDOM_SEED, query_chance=0.9)

    # held on SNP, then answered by a forced writeback of the owner before it is presented
    bench.snp_ready_chance = 0.0
    owner_snoop = Snoop(0x50, INVALIDATE, mask(7), 0x4000, owner=7, answers={7: "forced"})
    bench.query_focus = (0x50, 7)
    bench.offer(owner_snoop)
    for _ in range(30):
        await RisingEdge(dut.clk)
    assert owner_snoop.committed_at is not None and owner_snoop.sent_at is None
    assert not bench.forced, "forced writeback not applied while SNP was held"
    bench.snp_ready_chance = 1.0
    await drain(bench)
    assert status_of(dut, 0x50) == done_status(data_from_cluster=1)

    # a sharer's forced writeback carries no data, and other clusters and forwards are never pending
    bench.answer_delay = (10, 20)
    bench.offer(Snoop(0x51, INVALIDATE, mask(1, 2, 3), 0x4001, answers={1: "forced", 2: "ack", 3: "ack"}))
    bench.offer(Snoop(0x52, FWD_EXCLUSIVE, mask(2), 0x4002, fwd_cluster=5, fwd_txn_id=0x12, owner=2,
                      answers={2: "clean"}))
    for focus in ((0x51, 1), (0x51, 2), (0x51, 4), (0x52, 2)):
        bench.query_focus = focus
        for _ in range(8):
            await RisingEdge(dut.clk)
    await drain(bench)
    assert status_of(dut, 0x51) == done_status() and status_of(dut, 0x52) == done_status()

    # queries that are not valid get no answer
    bench.query_chance = 0.0
    bench.offer(Snoop(0x53, INVALIDATE, mask(9), 0x4003, owner=9))
    bench.query_focus = (0x53, 9)
    bench.answer_delay = (30, 30)
    await drain(bench)
    bench.finish()


@cocotb.test()
async def pulled_writebacks(dut):
    """Clusters whose WriteBack waits in the chain get no snoop and count as answered."""
    bench = await start(dut, cocotb.RANDOM_SEED)
    cases = [
        (Snoop(0x60, INVALIDATE, mask(1, 4, 8), 0x5000, pulled=mask(4)), done_status()),
        (Snoop(0x61, INVALIDATE, mask(2, 6), 0x5001, pulled=mask(2, 6)), done_status()),
        (Snoop(0x62, INVALIDATE, mask(11), 0x5002, owner=11, pulled=mask(11)),
         done_status(data_from_cluster=1)),
        (Snoop(0x63, FWD_SHARED, mask(12), 0x5003, fwd_cluster=1, fwd_txn_id=7, owner=12, answers={},
               pulled=mask(12)), done_status(data_from_cluster=1)),
        (Snoop(SLOT_BASE + 3, INVALIDATE, mask(0, 15), 0x5004, pulled=mask(15)), done_status()),
    ]
    for snoop, _ in cases:
        bench.offer(snoop)
    await drain(bench)
    for snoop, expected in cases:
        status = status_of(dut, snoop.hid)
        assert status == expected, f"{snoop} pulled {snoop.pulled:#x}: status {status}, expected {expected}"
        assert (snoop in bench.sent) == bool(snoop.sent_targets), f"{snoop}: SNP message sent or missing"


@cocotb.test()
async def protocol_errors(dut):
    """Responses that no snoop waits for are logged per lane and leave the table alone."""
    bench = await start(dut, cocotb.RANDOM_SEED)
    invalidate = Snoop(0x70, INVALIDATE, mask(2, 5), 0x6000, answers={})
    forward = Snoop(0x71, FWD_SHARED, mask(9), 0x6001, fwd_cluster=3, fwd_txn_id=0x11, owner=9, answers={})
    bench.offer(invalidate)
    bench.offer(forward)
    await drain(bench)

    beats = [
        [(INV_ACK, 9, 0x71), (FWD_ACK_CLEAN, 2, 0x70)],
        [(INV_ACK, 3, 0x70), None],
        [None, (INV_ACK, 2, 0x90)],
        [(INV_ACK, 2, 0xFF), (INV_ACK, 2, SLOT_BASE + 1)],
        [(5, 2, 0x70), (7, 9, 0x71)],
        [(6, 5, 0x70), None],
        [(COMP_ACK, 4, 0x33), (COMP_ACK, 4, SLOT_BASE + 5)],
        [(COMP_ACK, 1, 0xA0), (COMP_ACK, 0, 0x7F)],
        [(INV_ACK, 2, 0x70), (INV_ACK, 2, 0x70)],
        [(INV_ACK, 2, 0x70), (FWD_ACK_MISS, 9, 0x71)],
        [(INV_ACK, 5, 0x70), (FWD_ACK_DIRTY, 9, 0x71)],
    ]
    for offset, lanes in enumerate(beats):
        bench.send_raw(list(lanes), at=bench.cycle + 1 + 2 * offset)
    await drain(bench)
    assert status_of(dut, 0x70) == done_status()
    assert status_of(dut, 0x71) == done_status(fwd_miss=1)
    logged = [(lane, answer) for _, lane, answer, _ in bench.ras]
    assert len(logged) == 14, f"{len(logged)} protocol errors logged: {logged}"
    assert [hid for _, hid, _ in bench.compacks] == [0x33, 0x7F], f"CompAck events {bench.compacks}"
    bench.finish()


@cocotb.test()
async def snp_backpressure(dut):
    """SNP stalls fill the queue, the search port holds S1, and snoops still leave in order."""
    bench = await start(dut, cocotb.RANDOM_SEED, snp_ready_chance=0.15, pull_taken_chance=0.6)
    traffic = Traffic(bench, 60)
    await traffic.run(chance=0.9)
    await drain(bench, 5000)
    assert bench.queue_peak == QUEUE_DEPTH, f"queue reached {bench.queue_peak} entries"
    sent = [snoop for snoop in bench.accepted if snoop.sent_targets]
    assert sent == bench.sent, "SNP order differs from accept order"


@cocotb.test()
async def random_traffic(dut):
    """Both sources, random rows, answers, pulls, forced writebacks and stalls."""
    bench = await start(dut, cocotb.RANDOM_SEED, snp_ready_chance=0.7, pull_taken_chance=0.85, query_chance=0.6,
                        answer_delay=(1, 12))
    traffic = Traffic(bench, 300)
    await traffic.run()
    await drain(bench, 5000)
    sources = {snoop.source for snoop in bench.accepted}
    assert sources == {"trk", "bi"}, f"sources seen {sources}"


@cocotb.test()
async def reset_under_traffic(dut):
    """A reset in mid-traffic empties the unit, and a snoop offered in the first cycle after it goes through."""
    bench = await start(dut, cocotb.RANDOM_SEED, snp_ready_chance=0.5, answer_delay=(2, 10))
    traffic = Traffic(bench, 400)
    cocotb.start_soon(traffic.run(chance=0.9))
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert bench.queue or bench.answers, "no traffic in flight at the reset"
    first = Snoop(0x05, INVALIDATE, mask(3, 4), 0x7000)
    bench.after_reset = [first]
    traffic.count = 0
    bench.reset_cycles = 3
    for _ in range(10):
        await RisingEdge(dut.clk)
    assert first.accepted_at == bench.first_cycle, \
        f"first snoop taken in cycle {first.accepted_at}, reset ended before cycle {bench.first_cycle}"
    await drain(bench)
    assert status_of(dut, 0x05) == done_status()


def test_snoop():
    run_standalone(__file__, TOPLEVEL, ["rtl/mhn_slice_sim.f"])
