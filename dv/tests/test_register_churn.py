import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, RisingEdge

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload, SetGate
from mhn_tb.refmodel.admission import DECISION_DELAY
from mhn_tb.refmodel.trace import (T_ACCEPT, TRACE_CTRL, TRACE_STATUS, TRIGGER_ADDR_HI, TRIGGER_ADDR_LO,
                                   TRIGGER_CTRL, SNAP_DIR, SNAP_STATUS, STATUS_SNAP_VALID, TraceFilter)
from mhn_tb.tracereader import TraceReader

SEEDS = [6121, 8447]
TIMEOUT = 1500

REQUESTER_CFG = 0x0100
CLASS_WEIGHT = 0x0180
BURST_ALLOWANCE = 0x0184
WAY_MASK = 0x0200
SHARED_CAP = 0x0220
IO_REQUESTER = 16
REQUESTERS = 17
CLUSTERS = 16
LINE_BYTES = 64
ALL_WAYS = 0xFFFF

# cycles from an access phase to the cycle in which each consumer first uses the value
REGISTER_LAG = 1
ADMISSION_LAG = 2
MASK_LAG = 2

# the snapshot is complete within this many cycles of its trigger
SNAPSHOT_BOUND = 80

# grants are checked once the model has placed the acceptances around them
GRANT_CHECK_DELAY = 96

# bounds of the steps of a cap-below-use episode, in cycles
QUIET_LIMIT = 1500
USE_LIMIT = 200


def high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def field_mask(offset):
    if REQUESTER_CFG <= offset < REQUESTER_CFG + 4 * REQUESTERS:
        return 0x37
    if offset in (CLASS_WEIGHT, BURST_ALLOWANCE) or WAY_MASK <= offset < WAY_MASK + 32:
        return 0xFFFF
    if SHARED_CAP <= offset < SHARED_CAP + 32:
        return 0xFF
    return None


class RegisterLog:
    """Golden image of the admission and partition registers, taken from the
    APB write handshakes as the port shows them, with the cycle of each
    access phase in the numbering of the port monitors."""

    def __init__(self, env, bench, shared, log):
        self.dut = env.dut
        self.bench = bench
        self.log = log
        self.clock_reset = env.clock_reset
        self.reset_values = {CLASS_WEIGHT: 0x1111, BURST_ALLOWANCE: 0xFFFF}
        for index in range(REQUESTERS):
            self.reset_values[REQUESTER_CFG + 4 * index] = 0
        for partition in range(8):
            self.reset_values[WAY_MASK + 4 * partition] = ALL_WAYS
            self.reset_values[SHARED_CAP + 4 * partition] = shared
        self.history = collections.defaultdict(list)
        self.writes = []
        env.clock_reset.on_edge(self._edge, 0)

    def _edge(self):
        dut = self.dut
        if self.clock_reset.in_reset or not high(dut.apb_psel) or not high(dut.apb_penable):
            return
        if not high(dut.apb_pready) or not high(dut.apb_pwrite):
            return
        offset = int(dut.apb_paddr.value) & 0xFFFC
        mask = field_mask(offset)
        if mask is None:
            return
        strobe = int(dut.apb_pstrb.value)
        lanes = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
        old = self.now(offset)
        value = (old & ~lanes | int(dut.apb_pwdata.value) & lanes) & mask
        cycle = self.clock_reset.cycle
        self.history[offset].append((cycle, value))
        self.writes.append((cycle, offset, value, old))
        self.log.debug("register %#06x written %#x at %d", offset, value, cycle)
        # the model takes the write stamped with its access phase, which the bench's own writes only approximate
        self.bench.apply_register(offset, value)

    def now(self, offset):
        writes = self.history[offset]
        return writes[-1][1] if writes else self.reset_values[offset]

    def value_at(self, offset, cycle, lag):
        """The value that a consumer `lag` cycles behind the access phase uses in the cycle."""
        value = self.reset_values[offset]
        for written, new in self.history[offset]:
            if written + lag > cycle:
                break
            value = new
        return value

    def values_between(self, offset, first, last, lag):
        values = {self.value_at(offset, first, lag)}
        for written, new in self.history[offset]:
            if first < written + lag <= last:
                values.add(new)
        return values


class RegisterChurn(BenchTest):
    """Random cluster and I/O traffic while APB writes change the
    partitions, classes, weights, caps, burst allowance and way masks.

    Every value read is checked against the golden history, every port event
    against the reference model, every register against its golden image,
    every CreditGrant against the caps in effect, the partition of every
    traced acceptance of the watched requesters against the register one
    cycle before it, and the way of every line that a partition placed
    against the masks in effect at its lookup."""

    cycles = 10000
    mix = {"load": 40, "store": 25, "atomic": 8, "evict": 17, "silent": 10}
    depth = 6
    rate = 0.5
    partitions = 4
    gated_sets = 6
    lines_per_set = 6
    spread_lines = 64
    io_lines = 8
    io_streams = 2
    write_gap = (4, 40)
    caps = (0, 1, 2, 3, 4, 6, 8, 12)
    allowances = (4096, 8192, 16384, 32768, 65535)
    watched = (3, 9, IO_REQUESTER)
    trace_records = 300
    episode_chance = 0.03
    episode_loads = 3

    def configure(self):
        return busy_config(memory_latency=(30, 120), stall=0.15, transit=(0, 6))

    def prepare(self):
        build = self.env.build_config
        self.rng = random.Random(self.seed())
        self.reserved = build.reserved_per_requester
        self.shared = build.trackers - REQUESTERS * self.reserved
        self.registers = RegisterLog(self.env, self.bench, self.shared, self.logger)
        self.gated = [line for index in range(self.gated_sets)
                      for line in self.same_set(self.lines_per_set, set_index=7 + 29 * index, first_tag=2 + 5 * index)]
        set_bits = build.sf_sets.bit_length() - 1
        gated_indexes = {line & (build.sf_sets - 1) for line in self.gated}
        spread = []
        candidate = 0x61000
        while len(spread) < self.spread_lines:
            if candidate & (build.sf_sets - 1) not in gated_indexes and \
                    all((line ^ candidate) & (build.sf_sets - 1) for line in spread):
                spread.append(candidate)
            candidate += 3 + (1 << set_bits)
        self.spread = spread

        # the I/O port keeps to lines of its own, because the model cannot always order a ReadOnce against a
        # cluster read of the same S line in the same cycles
        self.io_own = self.spread[:self.io_lines]
        self.bench.init_lines(self.gated + self.spread)
        self.bench.io_enabled = True
        self.bench.check_every_cycle()

        self.allocations = {}
        self.evictions = 0
        self.grant_checks = collections.deque()
        self.grants_checked = 0
        self.grant_errors = []
        self.retry_moves = []
        self.pending_moves = collections.deque()
        self.covered = collections.Counter()
        self.cap_checks = collections.deque()
        self.episodes = collections.Counter()
        self.paused = set()
        self.bench.listeners.append(self.model_event)
        self.bench.cycle_hooks.append(self.check_hook)
        self.request_seen = Event()
        self.env.monitors["req"].listeners.append(self.watched_request)

    @property
    def cycle(self):
        return self.env.clock_reset.cycle

    # model events

    def model_event(self, kind, cycle, payload):
        if kind == "active" and not payload.is_slot and payload.decision is not None and payload.decision.allocate:
            self.allocations[payload.line] = payload
        elif kind == "evict":
            self.evictions += 1
        elif kind == "retry" and payload.requester < CLUSTERS and self.rng.random() < 0.1 \
                and not self.pending_moves:
            self.pending_moves.append((payload.requester, self.cycle))
        elif kind == "credit":
            admission = self.bench.model.admission
            retry = admission.retries_sent[payload][len(admission.grants_sent[payload]) - 1]
            self.grant_checks.append((cycle, payload, retry))
            if any(requester == payload and retry < moved < cycle for requester, moved, _ in self.retry_moves):
                self.covered["partition moved between Retry and CreditGrant"] += 1

    def check_hook(self, cycle):
        self.check_grants(cycle)
        self.confirm_caps(cycle)

    def check_grants(self, cycle):
        """A grant that sets a shared tracker aside for partition p is made
        only in a cycle in which p uses fewer shared trackers than its cap
        (Tracker accounting). The counts are lower bounds from the port
        events, taken DECISION_DELAY cycles early because an acceptance takes
        its tracker three cycles after its REQ handshake."""
        admission = self.bench.model.admission
        while self.grant_checks and self.grant_checks[0][0] <= cycle - GRANT_CHECK_DELAY:
            granted, requester, retry = self.grant_checks.popleft()
            self.grants_checked += 1
            legal = False
            # search from the end of the window, where the grant is made as a rule
            for now in range(granted - 2, retry, -1):
                counted = now - DECISION_DELAY
                reserved_low, _, shared_low, _, _, _ = admission._counts(counted, requester)
                if reserved_low < self.reserved:
                    legal = True
                    break
                if shared_low >= self.shared:
                    continue
                first, last = admission.register_window(now)
                for partition in admission.partitions_at(requester, first, last):
                    part_low = admission._counts(counted, requester, partition)[4]
                    if part_low < max(admission.caps_at(partition, first, last)):
                        legal = True
                        break
                if legal:
                    break
            if not legal:
                message = (f"CreditGrant to cluster {requester} at {granted}, answering the Retry at {retry}: in "
                           f"every cycle it could have been made, its reserved trackers were in use and its "
                           f"partition held at least its cap of shared trackers")
                self.grant_errors.append(message)
                self.logger.error(message)

    def watched_request(self, cycle, msg):
        if msg.src in self.watched:
            self.request_seen.set()

    # register writes

    def requester_value(self, requester, partition=None, qos_class=None):
        value = self.registers.now(REQUESTER_CFG + 4 * requester)
        if partition is not None:
            value = value & ~0x7 | partition
        if qos_class is not None:
            value = value & ~0x30 | qos_class << 4
        return value

    def random_mask(self):
        rng = self.rng
        ways = rng.sample(range(16), rng.choice([1, 2, 2, 3, 4]))
        return sum(1 << way for way in ways)

    def shared_use(self, partition, cycle=None):
        """Shared trackers that the model knows the partition to use in the
        cycle, counted DECISION_DELAY cycles early as in check_grants."""
        cycle = self.cycle if cycle is None else cycle
        return self.bench.model.admission._counts(cycle - DECISION_DELAY, 0, partition)[4]

    def cap_written(self, cycle, partition, cap):
        """A cap counts as written below use only when the model shows the
        use in the cycle of the write, both at once and again once it has
        placed the acceptances around the write."""
        use = self.shared_use(partition, cycle)
        if cap < use:
            self.cap_checks.append((cycle, partition, cap))
        else:
            self.logger.info("cap %d of partition %d written at %d is not below the use %d the model shows",
                             cap, partition, cycle, use)

    def confirm_caps(self, cycle):
        while self.cap_checks and self.cap_checks[0][0] <= cycle - GRANT_CHECK_DELAY:
            written, partition, cap = self.cap_checks.popleft()
            use = self.shared_use(partition, written)
            if cap < use:
                self.covered["cap below use"] += 1
            else:
                self.logger.info("cap %d of partition %d written at %d is not below the use %d the model shows "
                                 "later", cap, partition, written, use)

    def cached_ways(self, partition):
        """Ways of the gated sets that hold a line placed by the partition."""
        ways = 0
        for line, txn in self.allocations.items():
            way = self.bench.model.filter.way_of(line)
            if way is not None and self.placement_partitions(txn) == {partition}:
                ways |= 1 << way
        return ways

    def choose_write(self):
        """One register write, as (offset, value, what)."""
        rng = self.rng
        kind = rng.choices(["partition", "class", "weights", "cap", "cap below use", "mask", "mask shrink",
                            "allowance", "earlier value"], weights=[20, 6, 6, 10, 12, 8, 8, 4, 10])[0]
        if kind == "partition":
            requester = rng.randrange(REQUESTERS)
            return REQUESTER_CFG + 4 * requester, self.requester_value(requester, rng.randrange(self.partitions)), kind
        if kind == "class":
            requester = rng.randrange(CLUSTERS)
            return REQUESTER_CFG + 4 * requester, self.requester_value(requester, qos_class=rng.randrange(4)), kind
        if kind == "weights":
            value = self.registers.now(CLASS_WEIGHT)
            for qos_class in rng.sample(range(4), rng.randint(1, 4)):
                value = value & ~(0xF << 4 * qos_class) | rng.randint(1, 15) << 4 * qos_class
            return CLASS_WEIGHT, value, kind
        if kind == "cap":
            partition = rng.randrange(self.partitions)
            return SHARED_CAP + 4 * partition, rng.choice(self.caps + (self.shared,)), kind
        if kind == "cap below use":
            uses = {partition: self.shared_use(partition) for partition in range(self.partitions)}
            partition = max(uses, key=uses.get)
            if uses[partition] == 0:
                return self.choose_write()
            return SHARED_CAP + 4 * partition, rng.randrange(uses[partition]), kind
        if kind == "mask":
            partition = rng.randrange(self.partitions)
            return WAY_MASK + 4 * partition, self.random_mask(), kind
        if kind == "mask shrink":
            partition = rng.randrange(self.partitions)
            current = self.registers.now(WAY_MASK + 4 * partition)
            cached = self.cached_ways(partition) & current
            if not cached or bin(current).count("1") < 2:
                return WAY_MASK + 4 * partition, self.random_mask(), "mask"
            dropped = 1 << rng.choice([way for way in range(16) if cached >> way & 1])
            return WAY_MASK + 4 * partition, current & ~dropped, kind
        if kind == "allowance":
            return BURST_ALLOWANCE, rng.choice(self.allowances), kind
        written = [offset for offset, history in self.registers.history.items() if len(history) >= 2]
        if not written:
            return self.choose_write()
        offset = rng.choice(written)
        earlier = [value for _, value in self.registers.history[offset][:-1] if value != self.registers.now(offset)]
        if not earlier:
            return self.choose_write()
        return offset, rng.choice(earlier), kind

    async def apply(self, writes):
        """Writes in consecutive APB transfers, each applied to the model as it completes."""
        tasks = [cocotb.start_soon(self.env.apb.write(offset, value)) for offset, value, _ in writes]
        for task in tasks:
            await task
        for offset, value, what in writes:
            if what != "cap below use":
                self.covered[what] += 1
                continue
            # the last write of the offset is this one, because the mover writes no cap
            cycle = next(cycle for cycle, written, _, _ in reversed(self.registers.writes) if written == offset)
            self.cap_written(cycle, (offset - SHARED_CAP) // 4, value)
        if len(writes) > 1:
            done = [cycle for cycle, _, _, _ in self.registers.writes[-len(writes):]]
            if all(later - earlier == 2 for earlier, later in zip(done, done[1:])):
                self.covered["consecutive transfers"] += 1

    async def move_at_request(self, running):
        """Moves a watched cluster as soon as it sends a request, so that the
        write meets the request's acceptance within a few cycles."""
        rng = self.rng
        clusters = [requester for requester in self.watched if requester < CLUSTERS]
        while running[0]:
            await ClockCycles(self.env.dut.clk, rng.randint(40, 160))
            if not running[0]:
                break
            self.request_seen.clear()
            await self.request_seen.wait()
            requester = rng.choice(clusters)
            old = self.requester_value(requester) & 7
            moved = rng.choice([p for p in range(self.partitions) if p != old])
            await self.apply([(REQUESTER_CFG + 4 * requester, self.requester_value(requester, moved),
                               "move at request")])

    async def cap_below_use(self, running):
        """Lowers a cap below a use that the model has established.

        Under tight caps almost every shared tracker is taken by a credit,
        which the model cannot place in a pool. A cluster is therefore moved
        to an unused partition and kept quiet until the model counts none of
        its trackers as possibly in use. Its first load then takes its
        reserved tracker and the later ones take shared trackers of that
        partition, for which the other caps leave room in the pool. Its RSP in
        pipe is held to keep the loads' trackers until the cap is written."""
        rng = self.rng
        env = self.env
        model = self.bench.model
        clk = env.dut.clk
        index = rng.choice([cluster for cluster in range(CLUSTERS) if cluster not in self.watched])
        cluster = self.bench.clusters[index]
        occupied = {self.registers.now(REQUESTER_CFG + 4 * requester) & 7 for requester in range(REQUESTERS)
                    if requester != index}
        partition = rng.choice([p for p in range(self.partitions, 8) if p not in occupied] or
                               list(range(self.partitions, 8)))

        # the other partitions' caps leave room in the pool for the loads
        room = self.shared - self.episode_loads
        caps = {p: min(self.registers.now(SHARED_CAP + 4 * p), self.shared) for p in occupied if p != partition}
        lowered = set()
        while sum(caps.values()) > room:
            largest = max(caps, key=caps.get)
            caps[largest] //= 2
            lowered.add(largest)
        writes = [(REQUESTER_CFG + 4 * index, self.requester_value(index, partition), "partition"),
                  (SHARED_CAP + 4 * partition, rng.randint(self.episode_loads - 1, 4), "cap"),
                  (BURST_ALLOWANCE, max(self.allowances), "allowance")]
        writes += [(SHARED_CAP + 4 * p, caps[p], "cap") for p in sorted(lowered)]

        self.episodes["started"] += 1
        self.paused.add(index)
        held = False
        try:
            await self.apply(writes)

            # quiet until no tracker of the cluster may be in use
            for _ in range(QUIET_LIMIT):
                await RisingEdge(clk)
                if not running[0]:
                    return
                if cluster.busy() or cluster.retries != cluster.grants or cluster.credits:
                    continue
                if any(txn.requester == index for txn in model.order):
                    continue
                if model.admission._counts(self.cycle, index)[1] == 0:
                    break
            else:
                self.episodes["never quiet"] += 1
                return

            env.interconnect.hold("rsp_in", index)
            held = True
            lines = [line for line in self.gated + self.spread[self.io_lines:] if cluster.state(line) == "I"]
            rng.shuffle(lines)
            loads = 0
            for line in lines:
                if loads == self.episode_loads:
                    break
                op = Op("load", line, rng.randrange(0, LINE_BYTES, 8))
                if self.gate.take(op, cluster):
                    cluster.submit(op)
                    loads += 1

            for _ in range(USE_LIMIT):
                await RisingEdge(clk)
                use = self.shared_use(partition)
                if use:
                    break
            else:
                self.episodes["no use"] += 1
                return
            await self.apply([(SHARED_CAP + 4 * partition, rng.randrange(use), "cap below use")])
            self.episodes["written"] += 1

            # the loads keep their trackers past the window in which the model takes the use as certain
            await ClockCycles(clk, 4 * DECISION_DELAY)
        finally:
            if held:
                env.interconnect.release("rsp_in", index)
            self.paused.discard(index)

    async def read_back(self, offset):
        value = await self.env.apb.read(offset)
        expected = self.registers.now(offset)
        assert value == expected, f"register {offset:#06x} reads {value:#x}, written {expected:#x}"
        self.covered["read back"] += 1

    async def churn(self, running):
        rng = self.rng
        while running[0]:
            await ClockCycles(self.env.dut.clk, rng.randint(*self.write_gap))
            if self.pending_moves and rng.random() < 0.3:
                requester, _ = self.pending_moves.popleft()
                old = self.requester_value(requester) & 7
                moved = rng.choice([p for p in range(self.partitions) if p != old])
                await self.apply([(REQUESTER_CFG + 4 * requester, self.requester_value(requester, moved),
                                   "move after Retry")])
                self.retry_moves.append((requester, self.registers.writes[-1][0], moved))
                continue
            if rng.random() < self.episode_chance:
                await self.cap_below_use(running)
                continue
            count = rng.choices([1, 2, 3], weights=[6, 3, 1])[0]
            writes = [self.choose_write() for _ in range(count)]
            await self.apply(writes)
            if rng.random() < 0.25:
                await self.read_back(rng.choice(writes)[0])

    # I/O traffic on its own lines

    def io_access(self, rng):
        line = rng.choice(self.io_own)
        offset = rng.randrange(0, LINE_BYTES, 16)
        return line * LINE_BYTES + offset, rng.randrange(16, LINE_BYTES - offset + 1, 16)

    # checks after the traffic

    def placement_partitions(self, txn):
        """Partitions that admission saw for the request in the cycle of its
        acceptance, three cycles after its REQ handshake."""
        accepted = txn.cycle + DECISION_DELAY
        offset = REQUESTER_CFG + 4 * txn.requester
        return {value & 7 for value in self.registers.values_between(offset, accepted, accepted, ADMISSION_LAG)}

    def allowed_ways(self, txn):
        """Ways that the masks in effect between the acceptance and the
        first message of the request allow (Other shared resources)."""
        accepted = txn.cycle + DECISION_DELAY
        last = txn.first_output if txn.first_output is not None else accepted
        ways = 0
        for partition in self.placement_partitions(txn):
            for mask in self.registers.values_between(WAY_MASK + 4 * partition, accepted, last, MASK_LAG):
                ways |= mask or ALL_WAYS
        return ways

    async def snapshot(self, line):
        apb = self.env.apb
        addr = line << 6
        await apb.write(TRIGGER_ADDR_LO, addr & 0xFFFFFFC0)
        await apb.write(TRIGGER_ADDR_HI, addr >> 32 & 0xFFFF)
        await apb.write(TRIGGER_CTRL, 0)
        await apb.write(TRACE_CTRL, 0)
        await apb.write(TRACE_CTRL, 1)
        await apb.write(TRACE_CTRL, 3)
        triggered = self.cycle
        while not await apb.read(TRACE_STATUS) & STATUS_SNAP_VALID:
            assert self.cycle - triggered < SNAPSHOT_BOUND + 20, f"snapshot of line {line:#x} not valid"
        status = await apb.read(SNAP_STATUS)
        directory = await apb.read(SNAP_DIR)
        await apb.write(TRACE_CTRL, 0)
        return bool(status >> 1 & 1), directory & 0xF, directory >> 4 & 3, directory >> 16

    async def check_placement(self):
        """Every gated line that the filter holds is in a way that its
        allocating request's partition allowed, and agrees with the model."""
        model = self.bench.model
        errors = []
        checked = 0
        for line in self.gated:
            entry = model.filter.entry(line)
            hit, way, state, presence = await self.snapshot(line)
            expected_hit = model.filter.way_of(line) is not None
            if hit != expected_hit:
                held = "holds" if expected_hit else "lacks"
                errors.append(f"line {line:#x}: DIR_HIT {int(hit)}, the model {held} it")
                continue
            if not hit:
                continue
            if state != int(entry.state) or presence != entry.presence:
                errors.append(f"line {line:#x}: entry state {state} presence {presence:#06x}, the model has "
                              f"{entry}")
            txn = self.allocations.get(line)
            if txn is None:
                continue
            checked += 1
            allowed = self.allowed_ways(txn)
            if not allowed >> way & 1:
                errors.append(f"line {line:#x} placed in way {way} by {txn.describe()} (REQ at {txn.cycle}, "
                              f"partitions {sorted(self.placement_partitions(txn))}), ways allowed {allowed:#06x}")
        self.logger.info("%d placed lines checked against their masks", checked)
        assert not errors, "; ".join(errors[:4])
        assert checked, "no line of the gated sets was held at the end"

    async def check_accept_partitions(self, reader):
        """The partition of a tracker accept record is the requester's
        register in the cycle before the acceptance (Trace records)."""
        await reader.stop()
        status, records = await reader.read_all(last=self.trace_records)
        accepts = [record for record in records if record.type == T_ACCEPT]
        assert not status["overflow"], "accept records were dropped"
        assert accepts, "no accept record of the watched requesters"
        admission = self.bench.model.admission
        accepted = collections.defaultdict(set)
        for cycle, requester, _, reason in admission.decisions:
            if reason is None:
                accepted[requester].add(cycle + DECISION_DELAY)

        # time base from the clusters' records, because the I/O port's acceptances are not visible at the ports
        clusters = [record for record in accepts if record.src < CLUSTERS]
        offsets = collections.Counter()
        for record in clusters:
            for cycle in accepted[record.src]:
                offsets[record.time - cycle] += 1
        assert offsets, "no accept record of a watched cluster"
        offset, _ = offsets.most_common(1)[0]
        unmatched = [str(record) for record in clusters if record.time - offset not in accepted[record.src]]
        assert not unmatched, f"accept records {unmatched[:3]} match no acceptance the model saw"
        wrong = []
        changes = 0
        for record in accepts:
            cycle = record.time - offset
            register = REQUESTER_CFG + 4 * record.src
            expected = self.registers.value_at(register, cycle, ADMISSION_LAG) & 7
            if len({value & 7 for value in self.registers.values_between(register, cycle - 4, cycle + 4,
                                                                           ADMISSION_LAG)}) > 1:
                changes += 1
            if record.partition != expected:
                wrong.append(f"{record} partition {record.partition}, register {expected}")
        self.logger.info("%d accept records checked, %d within four cycles of a partition change", len(accepts),
                         changes)
        assert not wrong, "; ".join(wrong[:4])
        assert changes, "no traced acceptance met a partition change"

    async def body(self):
        bench = self.bench
        env = self.env
        reader = TraceReader(env.apb, env.watchdog)
        agents = sum(1 << requester for requester in self.watched)
        await reader.set_filter(TraceFilter(agents=agents, types=1 << T_ACCEPT))
        await reader.start(pre=4096, post=0)

        for requester in range(REQUESTERS):
            value = self.requester_value(requester, requester * self.partitions // REQUESTERS,
                                         self.rng.randrange(4))
            await env.apb.write(REQUESTER_CFG + 4 * requester, value)
        for partition in range(self.partitions):
            await env.apb.write(WAY_MASK + 4 * partition, self.random_mask())
            await env.apb.write(SHARED_CAP + 4 * partition, self.rng.choice(self.caps))

        self.gate = SetGate(env.build_config.sf_sets)
        running = [True]
        cluster_lines = self.gated + self.spread[self.io_lines:]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, cluster_lines, mix=self.mix, depth=self.depth,
                                              rate=self.rate, gate=self.gate,
                                              stop=lambda index=cluster.index: not running[0] or index in self.paused)
        churner = cocotb.start_soon(self.churn(running))
        mover = cocotb.start_soon(self.move_at_request(running))
        streams = [cocotb.start_soon(bench.io_stream(running, self.rng, self.io_access, axi_id))
                   for axi_id in range(self.io_streams)]
        await ClockCycles(env.dut.clk, self.cycles)
        running[0] = False
        await churner
        self.request_seen.set()
        await mover
        for stream in streams:
            await stream
        await self.finish(limit=40000)
        while self.grant_checks or self.cap_checks:
            await RisingEdge(env.dut.clk)

        admission = bench.model.admission
        self.logger.info("%d acceptances, %d refusals %s, %d grants checked, %d evictions, %d reads checked, "
                         "%d I/O reads, %d I/O writes, %d register writes, covered %s",
                         len(admission.acceptances), len(admission.refusals), dict(admission.refusal_reasons),
                         self.grants_checked, self.evictions, bench.golden.checked, bench.io_reads, bench.io_writes,
                         len(self.registers.writes), dict(self.covered))
        self.logger.info("cap-below-use episodes %s", dict(self.episodes))

        assert not self.grant_errors, self.grant_errors[0]
        assert not admission.unanswered_retries(), f"Retries without a CreditGrant {admission.unanswered_retries()}"
        for cluster in bench.clusters:
            assert cluster.retries == cluster.grants, \
                f"cluster {cluster.index} got {cluster.retries} Retries and {cluster.grants} CreditGrants"

        for offset in sorted(self.registers.reset_values):
            await self.read_back(offset)
        await self.check_accept_partitions(reader)
        await self.check_placement()

        wanted = ["partition", "class", "weights", "cap", "cap below use", "mask", "mask shrink", "allowance",
                  "earlier value", "consecutive transfers", "move after Retry", "move at request",
                  "partition moved between Retry and CreditGrant"]
        missed = [what for what in wanted if not self.covered[what]]
        assert not missed, f"the run never made {missed}"
        assert self.evictions, "no eviction in the gated sets"
        assert admission.refusals and self.grants_checked, "no refusal or no CreditGrant"


@pyuvm.test()
class ChurnMixed(RegisterChurn):
    """Loads, stores, atomics, WriteBacks and evictions from every cluster and
    two I/O streams, while every kind of admission and partition register
    is written at random every few cycles."""


@pyuvm.test()
class ChurnTightCaps(RegisterChurn):
    """As ChurnMixed with deeper queues, caps of at most four and masks of
    one or two ways, so that most requests beyond the reserved trackers are
    refused and credited while the caps and partitions move."""

    depth = 8
    rate = 0.8
    caps = (0, 1, 2, 3, 4)

    def random_mask(self):
        return sum(1 << way for way in self.rng.sample(range(16), self.rng.choice([1, 2])))
