import collections
import random
from dataclasses import dataclass

import cocotb
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_analysis_port, uvm_component

from .pacing import Pacing

LINE_BYTES = 64
LINE_SIZE_CODE = 6
BURST_INCR = 1
CACHE_NORMAL_NON_BUFFERABLE = 0b0010


def merge_bytes(line, offset, data):
    """The 64-byte line value with the bytes of data written from byte offset on."""
    raw = bytearray(line.to_bytes(64, "little"))
    raw[offset:offset + len(data)] = data
    return int.from_bytes(raw, "little")


@dataclass
class MemoryConfig:
    """Read and write latency ranges in cycles (AR to R, last of AW and W to B)
    and handshake pacing of each AXI channel. A latency given as a list of
    ranges draws one of them for each access."""

    read_latency: tuple = (20, 20)
    write_latency: tuple = (10, 10)
    ar: Pacing = None
    aw: Pacing = None
    w: Pacing = None
    r: Pacing = None
    b: Pacing = None
    reorder: bool = True


@dataclass
class MemoryEvent:
    """One memory access as seen on m_axi, written to MemoryModel.ap."""

    kind: str
    cycle: int
    axi_id: int
    addr: int
    data: int = 0
    strobe: int = 0
    resp: int = 0


class MemoryModel(uvm_component):
    """Pipelined AXI4 memory on m_axi, one beat per burst.

    Reads return the line as it was when AR was taken. A write lands when
    both AW and W have been taken, unless its B carries an injected error.
    Responses of one ID keep their order; different IDs may overtake each
    other when reorder is set. The burst shape of the interface (one 64-byte
    INCR beat, WLAST set) and the lock, cache and prot values are checked on
    every request.
    """

    def __init__(self, name, parent, clock_reset, config=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.config = config or MemoryConfig()
        self.mem = SparseMemory(2**48)
        self.ap = uvm_analysis_port("ap", self)
        self.errors = {"r": {}, "b": {}}
        self.reads = []
        self.writes = []
        self.aw_pending = collections.deque()
        self.w_pending = collections.deque()
        self.outstanding = 0
        self.event_count = 0
        clock_reset.add_hook(self._on_reset)
        clock_reset.on_edge(self._respond, 4)

    def build_phase(self):
        dut = cocotb.top
        bus = AxiBus.from_prefix(dut, "m_axi")
        clk, rst = dut.clk, dut.rst_n
        self.ar = AxiARSink(bus.read.ar, clk, rst, False)
        self.r = AxiRSource(bus.read.r, clk, rst, False)
        self.aw = AxiAWSink(bus.write.aw, clk, rst, False)
        self.w = AxiWSink(bus.write.w, clk, rst, False)
        self.b = AxiBSource(bus.write.b, clk, rst, False)
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.log.setLevel("WARNING")
        self.set_pacing(self.config)

    def set_pacing(self, config):
        for name in ("ar", "aw", "w", "r", "b"):
            pacing = getattr(config, name)
            channel = getattr(self, name)
            if pacing is None:
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(pacing.pause_generator())

    def inject_error(self, channel, addr, resp=AxiResp.SLVERR, count=1):
        """Answer the next count accesses to addr's line on channel ("r" or "b")
        with resp; count None keeps the error until clear_errors."""
        self.errors[channel][addr & ~(LINE_BYTES - 1)] = [resp, count]

    def clear_errors(self):
        self.errors = {"r": {}, "b": {}}

    def read_line(self, addr):
        return int.from_bytes(self.mem.read(addr & ~(LINE_BYTES - 1), LINE_BYTES), "little")

    def write_line(self, addr, data, strobe=(1 << LINE_BYTES) - 1):
        base = addr & ~(LINE_BYTES - 1)
        raw = data.to_bytes(LINE_BYTES, "little")
        if strobe == (1 << LINE_BYTES) - 1:
            self.mem.write(base, raw)
            return
        for byte in range(LINE_BYTES):
            if strobe >> byte & 1:
                self.mem.write(base + byte, raw[byte:byte + 1])

    def busy(self):
        return self.outstanding > 0 or not self.r.idle() or not self.b.idle()

    def _event(self, event):
        self.event_count += 1
        self.ap.write(event)

    def _take_error(self, channel, addr):
        entry = self.errors[channel].get(addr)
        if entry is None:
            return AxiResp.OKAY
        resp, count = entry
        if count is not None:
            entry[1] -= 1
            if entry[1] <= 0:
                del self.errors[channel][addr]
        return resp

    def _latency(self, window):
        if isinstance(window, list):
            window = random.choice(window)
        low, high = window
        return low if low == high else random.randint(low, high)

    def _check_request(self, kind, request, prefix):
        addr = int(getattr(request, f"{prefix}addr"))
        length = int(getattr(request, f"{prefix}len"))
        size = int(getattr(request, f"{prefix}size"))
        burst = int(getattr(request, f"{prefix}burst"))
        if length != 0 or size != LINE_SIZE_CODE or burst != BURST_INCR or addr % LINE_BYTES:
            raise AssertionError(
                f"memory {kind}: expected one aligned 64-byte INCR beat, got addr {addr:#x} "
                f"len {length} size {size} burst {burst}"
            )
        attributes = tuple(int(getattr(request, f"{prefix}{name}")) for name in ("lock", "cache", "prot"))
        if attributes != (0, CACHE_NORMAL_NON_BUFFERABLE, 0):
            raise AssertionError(f"memory {kind} {addr:#x}: lock, cache, prot are {attributes}")
        return addr

    def _on_reset(self, asserted):
        if asserted:
            # memory is reset with the slice, so beats queued in the AXI
            # channels before the reset are dropped, not sent after it
            for channel in (self.ar, self.r, self.aw, self.w, self.b):
                channel.clear()
            self.reads.clear()
            self.writes.clear()
            self.aw_pending.clear()
            self.w_pending.clear()
            self.outstanding = 0

    def start_of_simulation_phase(self):
        cocotb.start_soon(self._accept_reads())
        cocotb.start_soon(self._accept_aw())
        cocotb.start_soon(self._accept_w())

    async def _accept_reads(self):
        while True:
            request = await self.ar.recv()
            addr = self._check_request("read", request, "ar")
            axi_id = int(request.arid)
            cycle = self.clock_reset.cycle
            resp = self._take_error("r", addr)
            data = self.read_line(addr) if resp == AxiResp.OKAY else random.getrandbits(8 * LINE_BYTES)
            due = cycle + self._latency(self.config.read_latency)
            self.reads.append([due, axi_id, addr, data, resp])
            self.outstanding += 1
            self._event(MemoryEvent("ar", cycle, axi_id, addr))

    async def _accept_aw(self):
        while True:
            request = await self.aw.recv()
            self.aw_pending.append((self._check_request("write", request, "aw"), int(request.awid)))
            self.outstanding += 1
            self._match_writes()

    async def _accept_w(self):
        while True:
            beat = await self.w.recv()
            if not int(beat.wlast):
                raise AssertionError("memory write: WLAST must be set on the only beat")
            self.w_pending.append((int(beat.wdata), int(beat.wstrb)))
            self._match_writes()

    def _match_writes(self):
        while self.aw_pending and self.w_pending:
            addr, axi_id = self.aw_pending.popleft()
            data, strobe = self.w_pending.popleft()
            cycle = self.clock_reset.cycle
            resp = self._take_error("b", addr)
            if resp == AxiResp.OKAY:
                self.write_line(addr, data, strobe)
            due = cycle + self._latency(self.config.write_latency)
            self.writes.append([due, axi_id, addr, resp])
            self._event(MemoryEvent("aw", cycle, axi_id, addr, data, strobe))

    def _pick(self, pending, now):
        seen = set()
        ready = []
        for index, entry in enumerate(pending):
            axi_id = entry[1]
            if axi_id in seen:
                continue
            seen.add(axi_id)
            if entry[0] <= now:
                ready.append(index)
                if not self.config.reorder:
                    break
            elif not self.config.reorder:
                break
        if not ready:
            return None
        return pending.pop(random.choice(ready) if self.config.reorder else ready[0])

    def _respond(self):
        if self.clock_reset.in_reset:
            return
        now = self.clock_reset.cycle
        if self.reads and self.r.count() < 2:
            entry = self._pick(self.reads, now)
            if entry is not None:
                _, axi_id, addr, data, resp = entry
                beat = self.r._transaction_obj()
                beat.rid, beat.rdata, beat.rresp, beat.rlast = axi_id, data, resp, 1
                self.r.send_nowait(beat)
                self.outstanding -= 1
                self._event(MemoryEvent("r", now, axi_id, addr, data, resp=resp))
        if self.writes and self.b.count() < 2:
            entry = self._pick(self.writes, now)
            if entry is not None:
                _, axi_id, addr, resp = entry
                beat = self.b._transaction_obj()
                beat.bid, beat.bresp = axi_id, resp
                self.b.send_nowait(beat)
                self.outstanding -= 1
                self._event(MemoryEvent("b", now, axi_id, addr, resp=resp))
