import itertools
from pathlib import Path

import cocotb
import yaml
from cocotb.triggers import ClockCycles, RisingEdge

from .cluster import Op
from .messages import ReqOp
from .refmodel.trace import TraceFilter
from .tracereader import TraceReader

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
WORD = (1 << 64) - 1
PROTO_STATUS = 0x0430

CHANNELS = {"SNP": "snp", "REQ": "req", "RSP_IN": "rsp_in", "RSP_OUT": "rsp_out", "DAT_IN": "dat_in",
            "DAT_OUT": "dat_out"}
REQ_NAMES = ["ReadShared", "ReadExclusive", "Upgrade", "WriteBack", "CleanEvict", "Atomic", "CreditReturn"]
RSP_IN_NAMES = ["InvAck", "FwdAck clean", "FwdAck dirty", "FwdAck miss", "CompAck"]
SNP_NAMES = ["Invalidate", "FwdShared", "FwdExclusive"]
RSP_OUT_NAMES = ["Retry", "CreditGrant", "GrantM", "Nack", "WbPull", "Comp"]
DAT_OUT_NAMES = ["DataS", "DataE", "AtomicData"]
AMO_OPS = {"swap": 0, "add": 1, "and": 2, "or": 3, "xor": 4, "smin": 5, "smax": 6, "umin": 7, "umax": 8,
           "cas": 9}
REGISTERS = {"WAY_MASK": 0x0200, "SHARED_CAP": 0x0220, "REQUESTER_CFG": 0x0100}

# lines of one sweep step are moved by this many lines, which keeps them in
# their set relative to each other and away from the lines of other steps
STEP_LINES = 3


def load(name):
    return yaml.safe_load((CASES / f"{name}.yaml").read_text())


class Entry(dict):
    pass


class MessageLog:
    """Every cluster-channel message at the ports, in port order, as the case
    files name them."""

    def __init__(self, bench):
        self.bench = bench
        self.entries = []
        bench.message_hooks.append(self._record)

    def _line_of_hid(self, hid):
        return self.bench.model.sightings.get(hid)

    def _line_of(self, cluster, txn_id):
        txn = self.bench.model._by_key(cluster, txn_id, lambda t: True)
        return txn.line if txn is not None else None

    def _record(self, cycle, pending):
        add = self.entries.append
        for msg in pending.get("snp", ()):
            msg = msg[0]
            for target in msg.target_list():
                add(Entry(cycle=cycle, port="SNP", cluster=target, message=SNP_NAMES[msg.opcode],
                          line=msg.addr >> 6, txn_id=msg.txn_id))
        for msg in pending.get("rsp_out", ()):
            add(Entry(cycle=cycle, port="RSP_OUT", cluster=msg.dst, message=RSP_OUT_NAMES[msg.opcode],
                      txn_id=msg.txn_id, home_txn_id=msg.home_txn_id, inv_valid=msg.inv_valid,
                      inv_txn_id=msg.inv_txn_id, line=self._line_of(msg.dst, msg.txn_id)))
        for msg in pending.get("dat_out", ()):
            add(Entry(cycle=cycle, port="DAT_OUT", cluster=msg.dst, message=DAT_OUT_NAMES[msg.opcode],
                      txn_id=msg.txn_id, home_txn_id=msg.home_txn_id, value=msg.data & WORD,
                      line=self._line_of(msg.dst, msg.txn_id)))
        for msg in pending.get("req", ()):
            add(Entry(cycle=cycle, port="REQ", cluster=msg.src,
                      message=REQ_NAMES[msg.opcode] if msg.opcode < len(REQ_NAMES) else msg.opcode,
                      line=msg.addr >> 6, txn_id=msg.txn_id, credited=msg.credited))
        for msg in pending.get("rsp_in", ()):
            add(Entry(cycle=cycle, port="RSP_IN", cluster=msg.src,
                      message=RSP_IN_NAMES[msg.opcode] if msg.opcode < len(RSP_IN_NAMES) else msg.opcode,
                      txn_id=msg.txn_id, line=self._line_of_hid(msg.txn_id)))
        for msg in pending.get("dat_in", ()):
            add(Entry(cycle=cycle, port="DAT_IN", cluster=msg.src, txn_id=msg.txn_id, value=msg.data & WORD,
                      line=self._line_of_hid(msg.txn_id)))


class CaseRunner:
    """Runs one directed case file against the slice with the bench's
    cluster models, and checks its expectations."""

    def __init__(self, test, name):
        self.test = test
        self.bench = test.bench
        self.env = test.env
        self.case = load(name)
        self.log = MessageLog(self.bench)
        self.failures = []
        self.reader = None
        self.alternatives_seen = set()

    # symbols

    def line(self, name):
        return self.lines[name]

    def number(self, value):
        if isinstance(value, str):
            if value in self.variables:
                return self.variables[value]
            return int(value, 0)
        return value

    def hid_of(self, description):
        """The home txn_id that a case names: "slot", "atomic" or
        "home txn_id of cluster N's Opcode"."""
        model = self.bench.model
        if description == "atomic":
            kinds = {ReqOp.ATOMIC}
        elif description.startswith("home txn_id of cluster"):
            words = description.split()
            cluster = int(words[4].split("'")[0])
            opcode = words[-1]
            txns = [t for t in model.retired + [r.active for r in model.lines.values() if r.active]
                    if t is not None and t.requester == cluster and t.kind == ReqOp[self._enum(opcode)]
                    and t.cycle >= self.start_cycle]
            return txns[-1].hid if txns else None
        else:
            return None
        txns = [t for t in model.retired if t.kind in kinds and t.cycle >= self.start_cycle]
        return txns[-1].hid if txns else None

    @staticmethod
    def _enum(name):
        return {"ReadShared": "READ_SHARED", "ReadExclusive": "READ_EXCLUSIVE", "Upgrade": "UPGRADE",
                "WriteBack": "WRITE_BACK", "CleanEvict": "CLEAN_EVICT", "Atomic": "ATOMIC"}[name]

    def matches(self, entry, item):
        for key, want in item.items():
            if key in ("port", "before", "equals"):
                continue
            if key == "line":
                if entry.get("line") != self.line(want):
                    return False
            elif key in ("txn_id", "home_txn_id"):
                got = entry.get(key)
                if want == "slot":
                    if got is None or got < 0x80 or got == 0xFF:
                        return False
                elif isinstance(want, str) and not want.startswith("0x"):
                    if got != self.hid_of(want):
                        return False
                elif got != self.number(want):
                    return False
            elif key == "value":
                if entry.get("value") != self.number(want):
                    return False
            elif entry.get(key) != want:
                return False
        return entry.get("port") == item.get("port")

    # actions

    async def act(self, action, blocking, timed=False):
        bench = self.bench
        cluster = action.get("cluster")
        if "request" in action:
            opcode = action["request"]
            line = self.line(action["line"])
            if opcode == "WriteBack":
                op = Op("evict", line)
            elif opcode == "Atomic":
                size = 1 if action.get("amo_size", 64) == 64 else 0
                op = Op("atomic", line, 0, size=size, amo_op=AMO_OPS[action["amo_op"]],
                        operand=self.number(action["operand"]))
            else:
                op = Op("raw", line, value=int(ReqOp[self._enum(opcode)]))
            seen = len(self.log.entries)
            done = bench.start(cluster, op)
            self.pending.append((done, f"cluster {cluster} {opcode} of {action['line']}"))
            if blocking:
                await done.wait()
            elif not timed and self.env.interconnect.pipes["req"][cluster].gate is None:
                await self._taken(cluster, line, seen)
        elif "store" in action:
            await bench.store(cluster, self.line(action["line"]), self.number(action["store"]))
        elif "drop" in action:
            await bench.evict(cluster, self.line(action["drop"]), silent=True)
        elif "evict" in action:
            await bench.evict(cluster, self.line(action["evict"]))
        elif "hold" in action:
            self.env.interconnect.hold(CHANNELS[action["hold"]], cluster)
        elif "release" in action:
            self.env.interconnect.release(CHANNELS[action["release"]], cluster)
        elif "wait" in action:
            await self.wait_for(dict(action["wait"], cluster=cluster) if cluster is not None else action["wait"])
        elif "cycles" in action:
            await ClockCycles(self.env.dut.clk, max(0, self.number(action["cycles"])))
        elif "memory" in action:
            channel = self.env.memory.r
            if action["memory"] == "hold_reads":
                channel.set_pause_generator(itertools.repeat(True))
            else:
                channel.clear_pause_generator()
                channel.pause = False
        else:
            raise AssertionError(f"unknown action {action}")

    async def _taken(self, cluster, line, seen, limit=64):
        """Steps run in order, so a request waits until REQ has taken it, unless
        its cluster is held off or its REQ channel is held."""
        for _ in range(limit):
            if any(e["port"] == "REQ" and e["cluster"] == cluster and e["line"] == line
                   for e in self.log.entries[seen:]):
                return
            await RisingEdge(self.env.dut.clk)

    async def wait_for(self, item, limit=4000):
        for _ in range(limit):
            for index in range(self.waited, len(self.log.entries)):
                if self.matches(self.log.entries[index], item):
                    self.waited = index + 1
                    return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"{self.name}: {item} did not appear in {limit} cycles")

    async def run_actions(self, actions, blocking=False):
        index = 0
        while index < len(actions):
            action = actions[index]
            if "at" not in action:
                await self.act(action, blocking)
                index += 1
                continue
            group = []
            while index < len(actions) and "at" in actions[index]:
                group.append(actions[index])
                index += 1
            times = [self.number(a["at"]) for a in group]
            first = min(times)
            tasks = [cocotb.start_soon(self._at(action, at - first)) for action, at in zip(group, times)]
            for task in tasks:
                await task

    async def _at(self, action, delay):
        if delay:
            await ClockCycles(self.env.dut.clk, delay)
        await self.act({k: v for k, v in action.items() if k != "at"}, False, timed=True)

    # one pass

    async def one_pass(self, label, steps, step_index):
        case = self.case
        bench = self.bench
        self.name = f"{case['name']} {label}"
        self.lines = {name: (addr >> 6) + STEP_LINES * step_index for name, addr in case["lines"].items()}
        bench.init_lines(self.lines.values(), {line: 0 for line in self.lines.values()})
        self.pending = []
        await self.run_actions(case.get("setup", []), blocking=True)
        await bench.quiesce()
        self.start_cycle = self.env.clock_reset.cycle
        first_entry = len(self.log.entries)
        self.waited = first_entry
        trace = any(item.get("port") == "TRACE" for item in self._order_items())
        if trace:
            self.reader = TraceReader(self.env.apb, self.env.watchdog)
            traced = next(item["line"] for item in self._order_items() if item.get("port") == "TRACE")
            await self.reader.set_filter(TraceFilter.line(self.line(traced)))
            await self.reader.start()
        self.start_cycle = self.env.clock_reset.cycle
        self.actors = {a["cluster"] for a in case.get("setup", []) + steps if "cluster" in a}
        await self.run_actions(steps)
        limit = case["expect"].get("completes_within", 2000)
        for done, what in self.pending:
            for _ in range(limit):
                if done.is_set():
                    break
                await RisingEdge(self.env.dut.clk)
            if not done.is_set():
                self.failures.append(f"{self.name}: {what} not complete within {limit} cycles")
        await bench.quiesce()
        records = []
        if trace:
            await self.reader.stop()
            _, records = await self.reader.read_all()
        self.check(self.log.entries[first_entry:], records)

    def _order_items(self):
        order = self.case["expect"].get("order", [])
        if order and isinstance(order[0], list):
            return [item for sequence in order for item in sequence]
        return list(order)

    async def run(self):
        case = self.case
        for item in case.get("config", []):
            name, index = item["register"].rstrip("]").split("[")
            await self.bench.write_register(REGISTERS[name] + 4 * int(index), item["value"])
        sweep = case.get("sweep", {})
        passes = []
        if sweep:
            (variable, values), = sweep.items()
            for value in values:
                passes.append((f"{variable}={value}", case["steps"], {variable: value}))
        else:
            passes.append(("", case["steps"], {}))
        if "second_pass" in case:
            passes.append(("second pass", case["second_pass"]["steps"], {}))
        for index, (label, steps, variables) in enumerate(passes):
            self.variables = variables
            await self.one_pass(label, steps, index)
        if case["expect"].get("every_alternative"):
            names = [name for alternative in case["expect"]["one_of"] for name in alternative]
            missing = [name for name in names if name not in self.alternatives_seen]
            if missing:
                self.failures.append(f"{case['name']}: no pass of the sweep took {missing}")
        status = await self.env.apb.read(PROTO_STATUS)
        if case["expect"].get("protocol_errors") == 0 and status & 1:
            info = await self.env.apb.read(PROTO_STATUS + 4)
            self.failures.append(f"{case['name']}: PROTO_STATUS {status:#x}, PROTO_INFO {info:#x} (kind "
                                 f"{info & 7}, channel {info >> 4 & 3}, source {info >> 8 & 15}, opcode "
                                 f"{info >> 12 & 15}, txn_id {info >> 16 & 255:#x}): a protocol error was logged")
        assert not self.failures, "; ".join(self.failures[:6])

    # expectations

    def find_sequence(self, entries, sequence):
        position = 0
        for item in sequence:
            if item.get("port") == "TRACE":
                continue
            while position < len(entries) and not self.matches(entries[position], item):
                position += 1
            if position == len(entries):
                return item
            position += 1
        return None

    def check(self, entries, records):
        expect = self.case["expect"]
        order = expect.get("order", [])
        sequences = order if order and isinstance(order[0], list) else [order]
        for sequence in sequences:
            missing = self.find_sequence(entries, sequence)
            if missing is not None:
                self.failures.append(f"{self.name}: {missing} missing or out of order")
        for item in self._order_items():
            if item.get("port") == "TRACE" and not self.trace_has(records, item):
                self.failures.append(f"{self.name}: no trace record {item}")
        if "one_of" in expect:
            found = [name for alternative in expect["one_of"] for name, sequence in alternative.items()
                     if self.find_sequence(entries, sequence) is None]
            if not found:
                self.failures.append(f"{self.name}: none of {list(a for o in expect['one_of'] for a in o)} seen")
            self.alternatives_seen.update(found)
            self.test.logger.info("%s took %s", self.name, ", ".join(found) or "no alternative")
        for item in expect.get("absent", []):
            limit = len(entries)
            if "before" in item:
                words = item["before"].split()
                cluster = int(words[-1])
                limit = next((i for i, e in enumerate(entries) if e["port"] == "RSP_IN"
                              and e["message"] == words[0] and e["cluster"] == cluster), len(entries))
            hit = next((e for e in entries[:limit] if self.matches(e, item)), None)
            if hit is not None:
                self.failures.append(f"{self.name}: {dict(hit)} must not appear")
        for item in expect.get("count", []):
            count = sum(1 for e in entries if self.matches(e, item))
            if count != item["equals"]:
                self.failures.append(f"{self.name}: {count} of {item}, expected {item['equals']}")
        for item in expect.get("final", []):
            if "cluster" in item and item["cluster"] not in self.actors:
                continue
            self.check_final(item)

    def trace_has(self, records, item):
        for record in records:
            if item.get("kind") == "back-invalidation" and record.type != 0x31:
                continue
            if item.get("record") == "accept" and record.type not in (0x30, 0x31):
                continue
            if "line" in item and record.line != self.line(item["line"]):
                continue
            if "txn_id" in item:
                want = self.hid_of(item["txn_id"]) if isinstance(item["txn_id"], str) else item["txn_id"]
                if record.txn_id != want:
                    continue
            return True
        return False

    def check_final(self, item):
        bench = self.bench
        if "cluster" in item:
            model = bench.cluster(item["cluster"])
            line = self.line(item["line"])
            state = model.state(line)
            if "state" in item and state != item["state"]:
                self.failures.append(f"{self.name}: cluster {item['cluster']} holds {item['line']} in {state}, "
                                     f"expected {item['state']}")
            if "value" in item and model.line(line).data & WORD != self.number(item["value"]):
                self.failures.append(f"{self.name}: cluster {item['cluster']} reads "
                                     f"{model.line(line).data & WORD:#x} from {item['line']}")
        elif "memory" in item:
            value = self.env.memory.read_line(self.line(item["memory"]) << 6) & WORD
            if value != self.number(item["value"]):
                self.failures.append(f"{self.name}: memory holds {value:#x} at {item['memory']}, "
                                     f"expected {item['value']}")
        elif "directory" in item:
            entry = str(bench.model.entry(self.line(item["directory"])))
            want = str(item["entry"])
            if entry != want and not self._same_entry(entry, want):
                self.failures.append(f"{self.name}: directory entry of {item['directory']} is {entry}, "
                                     f"expected {want}")

    @staticmethod
    def _same_entry(got, want):
        return got.replace(" ", "") == want.replace(" ", "")
