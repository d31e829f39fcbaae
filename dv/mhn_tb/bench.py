import collections
import logging
import os
import random

from cocotb.triggers import ClockCycles, Event, RisingEdge

from .checkers import CoherenceChecker, PortChecker
from .cluster import ClusterModel, Op
from .golden import Golden
from .messages import CLUSTERS
from .refmodel.model import SliceModel
from .refmodel.trace import port_events

OUTPUT_ORDER = 0
PROCESS_ORDER = 5
RESP_OKAY = 0
LINE_BYTES = 64


def _bits(signal):
    return int(signal.value)


class AxiTap:
    """Handshakes of one AXI channel, sampled at the clock edge."""

    def __init__(self, dut, prefix, channel, fields):
        self.valid = getattr(dut, f"{prefix}_{channel}valid")
        self.ready = getattr(dut, f"{prefix}_{channel}ready")
        self.fields = [(name, getattr(dut, f"{prefix}_{channel}{name}")) for name in fields]

    def fire(self):
        return self.valid.value.is_resolvable and self.ready.value.is_resolvable and \
            int(self.valid.value) and int(self.ready.value)

    def sample(self):
        return {name: int(signal.value) for name, signal in self.fields}


class Bench:
    """Reference model, cluster models, golden history and checkers on the
    harness's ports; one per test."""

    def __init__(self, env, seed=None, log=None):
        self.env = env
        self.dut = env.dut
        self.clock_reset = env.clock_reset
        self.log = log or logging.getLogger("bench")
        self.rng = random.Random(seed if seed is not None else random.getrandbits(32))
        self.build = env.build_config
        self.golden = Golden(log=self.log)
        self.model = SliceModel(self.build, memory_reader=env.memory.read_line, log=self.log)
        self.debug = bool(os.environ.get("MHN_MODEL_DEBUG"))
        if self.debug:
            self.log.setLevel(logging.DEBUG)
        self.checker = CoherenceChecker(self.model, log=self.log)
        self.clusters = [ClusterModel(c, env.cluster(c), self.golden, lambda: self.clock_reset.cycle,
                                      random.Random(self.rng.getrandbits(32)), self.checker, log=self.log)
                         for c in range(CLUSTERS)]
        self.checker.clusters = self.clusters
        self.port_checker = None
        self.lines = set()
        self.pending = collections.defaultdict(list)
        self.snp_waiting = None
        self.io_enabled = False
        self.listeners = []
        self.cycle_hooks = []
        self.port_log = None
        self.memory_ids = collections.defaultdict(collections.deque)
        self.message_hooks = []
        self.io_beats = 0
        self.io_reads = 0
        self.io_writes = 0
        self._bind_ports()
        self.model.listeners.append(self._model_event)
        self.clock_reset.add_hook(self._on_reset)
        env.watchdog.add_busy(self.busy)
        env.watchdog.add_progress(lambda: sum(sum(c.completed.values()) for c in self.clusters))
        env.watchdog.add_progress(lambda: self.io_beats)

    # wiring

    def _bind_ports(self):
        monitors = self.env.monitors
        for name in ("req", "rsp_in", "dat_in", "rsp_out", "dat_out"):
            monitors[name].listeners.append(lambda cycle, msg, name=name: self.pending[name].append(msg))
        dut = self.dut
        self.snp_valid = dut.snp_valid
        self.snp_ready = dut.snp_ready
        self.snp_bus = monitors["snp"].buses[0]
        self.m_ar = AxiTap(dut, "m_axi", "ar", ["id", "addr"])
        self.m_aw = AxiTap(dut, "m_axi", "aw", ["id", "addr"])
        self.m_w = AxiTap(dut, "m_axi", "w", ["data", "strb"])
        self.m_r = AxiTap(dut, "m_axi", "r", ["id", "data", "resp"])
        self.m_b = AxiTap(dut, "m_axi", "b", ["id", "resp"])
        self.s_ar = AxiTap(dut, "s_axi", "ar", ["id", "addr", "len", "size", "burst"])
        self.s_aw = AxiTap(dut, "s_axi", "aw", ["id", "addr", "len", "size", "burst"])
        self.s_w = AxiTap(dut, "s_axi", "w", ["data", "strb", "last"])
        self.s_r = AxiTap(dut, "s_axi", "r", ["id", "data", "resp", "last"])
        self.s_b = AxiTap(dut, "s_axi", "b", ["id", "resp"])
        self.clock_reset.on_edge(self._sample, OUTPUT_ORDER)
        self.clock_reset.on_edge(self._process, PROCESS_ORDER)

    def _sample(self):
        if self.clock_reset.in_reset:
            self.snp_waiting = None
            return
        cycle = self.clock_reset.cycle
        valid = self.snp_valid.value
        if valid.is_resolvable and int(valid):
            msg = self.snp_bus.sample()
            if self.snp_waiting is None:
                self.snp_waiting = (cycle, msg)
                self.pending["snp_presented"].append(msg)
            if int(self.snp_ready.value):
                self.pending["snp"].append((msg, self.snp_waiting[0]))
                self.snp_waiting = None
        for name, tap in (("m_ar", self.m_ar), ("m_aw", self.m_aw), ("m_w", self.m_w), ("m_r", self.m_r),
                          ("m_b", self.m_b)):
            if tap.fire():
                self.pending[name].append(tap.sample())
        if self.io_enabled:
            for name, tap in (("s_ar", self.s_ar), ("s_aw", self.s_aw), ("s_w", self.s_w), ("s_r", self.s_r),
                              ("s_b", self.s_b)):
                if tap.fire():
                    self.pending[name].append(tap.sample())
                    self.io_beats += 1

    def _process(self):
        if self.clock_reset.in_reset:
            self.pending.clear()
            return
        cycle = self.clock_reset.cycle
        model = self.model
        pending = self.pending
        if pending and self.port_log is not None:
            self._log_ports(cycle, pending)
        if pending:
            for hook in self.message_hooks:
                hook(cycle, pending)
        if pending and self.debug:
            for name, items in pending.items():
                for item in items:
                    self.log.debug("port @%d %s %s", cycle, name, self._brief(item))
        if pending:
            for msg in pending.pop("snp_presented", ()):
                model.snp_presented(cycle, msg)
            for msg, presented in pending.pop("snp", ()):
                model.snp(cycle, msg, presented)
            for msg in pending.pop("rsp_out", ()):
                model.rsp_out(cycle, msg)
            for msg in pending.pop("dat_out", ()):
                model.dat_out(cycle, msg)
                if msg.opcode == 2:
                    self.golden.atomic_done(msg.dst, msg.txn_id, msg.data & ((1 << 64) - 1), msg.error)
            for beat in pending.pop("m_ar", ()):
                model.mem_ar(cycle, beat["id"], beat["addr"])
            for beat in pending.pop("m_aw", ()):
                model.mem_aw(cycle, beat["id"], beat["addr"])
            for beat in pending.pop("m_w", ()):
                model.mem_w(cycle, beat["data"], beat["strb"])
            for beat in pending.pop("s_r", ()):
                model.io_rbeat(cycle, beat["id"], beat["data"], beat["resp"], beat["last"])
            for beat in pending.pop("s_b", ()):
                model.io_b(cycle, beat["id"], beat["resp"])
            for msg in pending.pop("req", ()):
                model.req(cycle, msg)
            for msg in pending.pop("rsp_in", ()):
                model.rsp_in(cycle, msg)
            for msg in pending.pop("dat_in", ()):
                model.dat_in(cycle, msg)
            for beat in pending.pop("m_r", ()):
                model.mem_r(cycle, beat["id"], beat["data"], beat["resp"])
            for beat in pending.pop("m_b", ()):
                model.mem_b(cycle, beat["id"], beat["resp"])
            for beat in pending.pop("s_ar", ()):
                model.io_ar(cycle, beat["id"], beat["addr"], beat["len"], beat["size"], beat["burst"])
            for beat in pending.pop("s_aw", ()):
                model.io_aw(cycle, beat["id"], beat["addr"], beat["len"], beat["size"], beat["burst"])
            for beat in pending.pop("s_w", ()):
                model.io_wbeat(cycle, beat["data"], beat["strb"], beat["last"])
        model.end_cycle(cycle)
        self.checker.end_cycle(cycle)
        for cluster in self.clusters:
            port = cluster.port
            while not port.rsp.empty():
                cluster.receive_rsp(port.rsp.get_nowait())
            while not port.dat.empty():
                cluster.receive_dat(port.dat.get_nowait())
            while not port.snp.empty():
                cluster.receive_snp(port.snp.get_nowait())
            cluster.tick()
        for hook in self.cycle_hooks:
            hook(cycle)

    @staticmethod
    def _brief(item):
        if isinstance(item, tuple):
            item = item[0]
        fields = dict(item) if isinstance(item, dict) else dict(vars(item))
        for name in ("data", "operand"):
            if fields.get(name):
                fields[name] = f"..{fields[name] & 0xFFFFFFFF:08x}"
        for name in ("addr", "targets", "strb"):
            if name in fields:
                fields[name] = hex(fields[name])
        return f"{type(item).__name__ if not isinstance(item, dict) else ''}{fields}"

    def _log_ports(self, cycle, pending):
        """Port events as the trace taps must record them."""
        self.port_log.extend(port_events(cycle, self.model, pending, self.memory_ids))

    def _model_event(self, kind, cycle, payload):
        if kind == "io_write" and self.golden.known(payload.line):
            self.golden.write(payload.line, payload.data, payload.mask, "I/O write")
        elif kind == "retire" and payload.io is not None and payload.kind == 9 and self.golden.known(payload.line) \
                and not getattr(payload.io, "seen", False):
            request = payload.io
            self.golden.write(payload.line, request.data, request.mask, "I/O write")
        for listener in self.listeners:
            listener(kind, cycle, payload)

    def _on_reset(self, asserted):
        if asserted:
            self.model.reset()
            self.checker.reset()
            if self.port_checker is not None:
                self.port_checker.reset()
            for cluster in self.clusters:
                cluster.reset()
            self.pending.clear()
            self.snp_waiting = None
        else:
            self.golden.reset(self.env.memory.read_line, self.lines)

    # setup

    def init_lines(self, lines, data=None):
        """Give each line a random (or given) memory value and a golden history."""
        for line in lines:
            value = data[line] if data is not None else self.rng.getrandbits(512)
            self.env.memory.write_line(line << 6, value)
            self.model.preload(line << 6, value)
            self.golden.init_line(line, value)
            self.lines.add(line)

    def cluster(self, index):
        return self.clusters[index]

    def check_every_cycle(self):
        """Sweep every held copy each cycle, and check grants and completions at the ports."""
        self.checker.every_cycle = True
        self.port_checker = PortChecker(log=self.log)
        self.message_hooks.append(self.port_checker.observe)

    def busy(self):
        return any(cluster.busy() for cluster in self.clusters)

    # register writes that the model must follow

    async def write_register(self, offset, value):
        await self.env.apb.write(offset, value)
        self.apply_register(offset, value)

    def apply_register(self, offset, value):
        """Tells the model of a register write whose access phase ends in the current cycle."""
        if 0x100 <= offset < 0x100 + 4 * 17:
            self.model.set_requester((offset - 0x100) // 4, value & 7, value >> 4 & 3, self.clock_reset.cycle)
        elif offset == 0x180:
            self.model.set_weights([value >> (4 * k) & 0xF for k in range(4)], self.clock_reset.cycle)
        elif offset == 0x184:
            self.model.set_allowance(value & 0xFFFF, self.clock_reset.cycle)
        elif 0x200 <= offset < 0x220:
            self.model.set_way_mask((offset - 0x200) // 4, value & 0xFFFF, self.clock_reset.cycle)
        elif 0x220 <= offset < 0x240:
            self.model.set_cap((offset - 0x220) // 4, value & 0xFF, self.clock_reset.cycle)

    # scripted operations

    async def run_op(self, cluster, op, timeout=4000):
        done = Event()
        op.done = lambda finished: done.set()
        self.clusters[cluster].submit(op)
        for _ in range(timeout):
            if done.is_set():
                return op.result
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"cluster {cluster} {op.kind} of line {op.line:#x} not done in {timeout} cycles")

    async def load(self, cluster, line, offset=0):
        return await self.run_op(cluster, Op("load", line, offset))

    async def store(self, cluster, line, value, offset=0, readexclusive=False):
        return await self.run_op(cluster, Op("store", line, offset, value=value,
                                             mode="readexclusive" if readexclusive else ""))

    async def atomic(self, cluster, line, offset, amo_op, operand, size=1):
        return await self.run_op(cluster, Op("atomic", line, offset, size=size, amo_op=amo_op, operand=operand))

    async def evict(self, cluster, line, silent=False):
        return await self.run_op(cluster, Op("evict", line, mode="silent" if silent else ""))

    def start(self, cluster, op):
        """Submit without waiting; returns an Event set when the op is done."""
        done = Event()
        op.done = lambda finished: done.set()
        self.clusters[cluster].submit(op)
        return done

    async def io_read_placed(self, addr, returned, limit=4000):
        """Wait until the model has placed every I/O read whose data returned by the cycle."""
        for _ in range(limit):
            if not any(kind == "r" and cycle <= returned for kind, cycle, _ in self.model.io_checks):
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"I/O read of {addr:#x} not placed by the model {limit} cycles after its data")

    # I/O accesses checked against the golden history

    async def io_read(self, addr, length, arid):
        """An I/O read whose words read in full are checked once the model has placed it."""
        issue = self.golden.now()
        response = await self.env.io.read(addr, length, arid=arid)
        assert response.resp == RESP_OKAY, f"I/O read of {addr:#x} answered {response.resp}"

        # every I/O write served before the read is in the golden history once the model has placed the read
        await self.io_read_placed(addr, self.clock_reset.cycle)
        complete = self.golden.now()
        data = bytes(response.data)
        for line in range(addr // LINE_BYTES, (addr + length - 1) // LINE_BYTES + 1):
            start = max(addr, line * LINE_BYTES)
            end = min(addr + length, (line + 1) * LINE_BYTES)
            value = int.from_bytes(data[start - addr:end - addr], "little") << (8 * (start % LINE_BYTES))
            mask = ((1 << (end - start)) - 1) << (start % LINE_BYTES)
            # the golden history checks whole 32-bit words
            words = sum(0xF << (4 * word) for word in range(16) if mask >> (4 * word) & 0xF == 0xF)
            if words:
                self.golden.check_read(line, value, words, issue, complete, f"I/O read of id {arid}")
        self.io_reads += 1
        return response

    async def io_write(self, addr, data, awid):
        response = await self.env.io.write(addr, data, awid=awid)
        assert response.resp == RESP_OKAY, f"I/O write of {addr:#x} answered {response.resp}"
        self.io_writes += 1
        return response

    async def io_stream(self, running, rng, access, axi_id, gap=30):
        """Reads and writes of the (addr, length) that access(rng) picks, half each, until running[0] drops."""
        while running[0]:
            addr, length = access(rng)
            if rng.random() < 0.5:
                await self.io_read(addr, length, axi_id)
            else:
                await self.io_write(addr, bytes(rng.getrandbits(8) for _ in range(length)), axi_id)
            await ClockCycles(self.dut.clk, rng.randrange(0, gap))

    async def quiesce(self, limit=20000):
        """Wait until no cluster has work and the model has placed every event."""
        idle = 0
        for cycle in range(limit):
            await RisingEdge(self.dut.clk)
            quiet = not self.busy() and not self.model.outstanding() and not self.env.interconnect.busy() \
                and not self.env.memory.busy() and not any(r.queue for r in self.model.lines.values())
            idle = idle + 1 if quiet else 0
            if idle >= 16:
                return cycle
        open_ops = {c.index: sorted(f"{t:#x}" for t in c.requests) for c in self.clusters if c.requests}
        raise AssertionError(f"not quiet after {limit} cycles; open requests {open_ops}; "
                             f"model: {self.model.drain_report()[:6]}")

    def final_checks(self):
        """The end-of-test checks: nothing open, every copy recorded, no error."""
        self.checker.sweep()
        problems = self.model.drain_report()
        assert not problems, "model not idle at the end: " + "; ".join(problems[:8])
        assert not self.model.errors, self.model.errors[0]
        assert not self.golden.errors, self.golden.errors[0]
        assert not self.checker.errors, self.checker.errors[0]
        if self.port_checker is not None:
            self.port_checker.final()
            assert not self.port_checker.errors, self.port_checker.errors[0]
        for cluster in self.clusters:
            assert not cluster.errors, cluster.errors[0]
            assert not cluster.requests, f"cluster {cluster.index} has requests without an answer"
