import collections
import dataclasses

import cocotb
from cocotb.triggers import Event, RisingEdge
from pyuvm import uvm_analysis_port, uvm_component

from .pacing import Pacing


class ChannelBus:
    """Valid/ready signals of one channel, with one message field per signal.

    The signal of field f is <prefix>_f. valid and ready may be shared, as on
    RSP in, where two lanes have their own valid and one ready.
    """

    def __init__(self, dut, prefix, msg_type, valid=None, ready=None):
        self.prefix = prefix
        self.msg_type = msg_type
        self.fields = [f.name for f in dataclasses.fields(msg_type)]
        self.signals = [getattr(dut, f"{prefix}_{name}") for name in self.fields]
        self.valid = getattr(dut, valid or f"{prefix}_valid")
        self.ready = getattr(dut, ready or f"{prefix}_ready")

    def drive(self, msg):
        for name, signal in zip(self.fields, self.signals):
            signal.value = int(getattr(msg, name))

    def sample(self):
        return self.msg_type(*(int(signal.value) for signal in self.signals))

    def handshake(self):
        return bool(self.valid.value) and bool(self.ready.value)


class ChannelMonitor(uvm_component):
    """Passive monitor; writes every transfer to ap as (cycle, message).

    buses holds one ChannelBus, or the lanes of a channel that share one
    ready (RSP in), which are reported in lane order. For a slice output
    (check_stable), a message that waits for ready must keep valid and every
    field until it is taken. A transfer while rst_n is low is an error.
    """

    def __init__(self, name, parent, clock_reset, buses, check_stable=False):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.buses = buses if isinstance(buses, list) else [buses]
        self.check_stable = check_stable
        self.ap = uvm_analysis_port("ap", self)
        self.count = 0
        self.listeners = []
        self.waiting = [None] * len(self.buses)

    def busy(self):
        """True while a message is offered and not yet taken."""
        return any(message is not None for message in self.waiting)

    def start_of_simulation_phase(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.clock_reset.clk)
        ready_signal = self.buses[0].ready
        waiting = self.waiting
        while True:
            await edge
            ready = ready_signal.value
            in_reset = self.clock_reset.in_reset
            if not ready.is_resolvable:
                if not in_reset:
                    raise AssertionError(f"{self.buses[0].prefix}: ready is unknown out of reset")
                continue
            ready = int(ready)
            for lane, bus in enumerate(self.buses):
                valid = bus.valid.value
                if not valid.is_resolvable:
                    if not in_reset:
                        raise AssertionError(f"{bus.prefix}: valid is unknown out of reset")
                    continue
                if not int(valid):
                    if waiting[lane] is not None and self.check_stable and not in_reset:
                        raise AssertionError(f"{bus.prefix}: valid dropped before ready ({waiting[lane]})")
                    waiting[lane] = None
                    continue
                msg = bus.sample()
                if waiting[lane] is not None and self.check_stable and msg != waiting[lane]:
                    raise AssertionError(f"{bus.prefix}: payload changed while stalled, {waiting[lane]} became {msg}")
                if not ready:
                    waiting[lane] = msg
                    continue
                waiting[lane] = None
                if in_reset:
                    raise AssertionError(f"{bus.prefix}: transfer while rst_n is low ({msg})")
                self.count += 1
                cycle = self.clock_reset.cycle
                for listener in self.listeners:
                    listener(cycle, msg)
                self.ap.write((cycle, msg))


class ChannelSource(uvm_component):
    """Drives a slice input channel.

    Messages come from the component's own queue (put, send) or, when
    supplier is set, from supplier() each time the channel is free to offer
    the next one; a supplier returns None when it has nothing. Valid is held
    until ready, as the channel requires.
    """

    def __init__(self, name, parent, clock_reset, bus, pacing=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.bus = bus
        self.pacing = pacing or Pacing()
        self.supplier = None
        self.queue = collections.deque()
        self.current = None
        self._hold = 0
        self._done = {}
        clock_reset.add_hook(self._on_reset)

    def put(self, msg):
        self.queue.append(msg)

    async def send(self, msg):
        """Queue msg and return once the slice has taken it."""
        event = Event()
        self._done[id(msg)] = event
        self.queue.append(msg)
        await event.wait()

    def busy(self):
        return self.current is not None or bool(self.queue)

    def _on_reset(self, asserted):
        if asserted:
            self.bus.valid.value = 0
            self.queue.clear()
            self.current = None
            self._done.clear()

    def start_of_simulation_phase(self):
        self.bus.valid.value = 0
        cocotb.start_soon(self._run())

    def _next(self):
        if self.queue:
            return self.queue.popleft()
        if self.supplier is not None:
            return self.supplier()
        return None

    async def _run(self):
        edge = RisingEdge(self.clock_reset.clk)
        while True:
            await edge
            if self.clock_reset.in_reset:
                continue
            if self.current is not None:
                if not self.bus.ready.value:
                    continue
                event = self._done.pop(id(self.current), None)
                if event is not None:
                    event.set()
                self.current = None
                self._hold = self.pacing.next_delay()
            if self._hold:
                self._hold -= 1
                self.bus.valid.value = 0
                continue
            msg = None if self.pacing.stalled() else self._next()
            if msg is None:
                self.bus.valid.value = 0
                continue
            self.current = msg
            self.bus.drive(msg)
            self.bus.valid.value = 1


class ChannelSink(uvm_component):
    """Takes a slice output channel, with random backpressure.

    Each transfer is passed to receiver(cycle, msg) when set, else kept in
    inbox (a deque).
    """

    def __init__(self, name, parent, clock_reset, bus, pacing=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.bus = bus
        self.pacing = pacing or Pacing()
        self.receiver = None
        self.inbox = collections.deque()
        self._hold = 0
        clock_reset.add_hook(self._on_reset)

    def _on_reset(self, asserted):
        if asserted:
            self.inbox.clear()
            self._hold = 0

    def start_of_simulation_phase(self):
        self.bus.ready.value = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.clock_reset.clk)
        ready = False
        while True:
            await edge
            if ready and self.bus.valid.value and not self.clock_reset.in_reset:
                msg = self.bus.sample()
                if self.receiver is not None:
                    self.receiver(self.clock_reset.cycle, msg)
                else:
                    self.inbox.append(msg)
                self._hold = self.pacing.next_delay()
            if self._hold:
                self._hold -= 1
                ready = False
            else:
                ready = not self.pacing.stalled()
            self.bus.ready.value = int(ready)


class RspInSource(uvm_component):
    """Drives RSP in: up to two responses per beat, lane 0 first, one ready."""

    LANES = 2

    def __init__(self, name, parent, clock_reset, lanes, pacing=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.lanes = lanes
        self.pacing = pacing or Pacing()
        self.supplier = None
        self.queue = collections.deque()
        self.current = []
        self._hold = 0
        clock_reset.add_hook(self._on_reset)

    def put(self, msg):
        self.queue.append(msg)

    def busy(self):
        return bool(self.current) or bool(self.queue)

    def _on_reset(self, asserted):
        if asserted:
            for lane in self.lanes:
                lane.valid.value = 0
            self.queue.clear()
            self.current = []

    def start_of_simulation_phase(self):
        for lane in self.lanes:
            lane.valid.value = 0
        cocotb.start_soon(self._run())

    def _take(self, count):
        taken = []
        while self.queue and len(taken) < count:
            taken.append(self.queue.popleft())
        if self.supplier is not None and len(taken) < count:
            taken += self.supplier(count - len(taken))
        return taken

    async def _run(self):
        edge = RisingEdge(self.clock_reset.clk)
        ready = self.lanes[0].ready
        while True:
            await edge
            if self.clock_reset.in_reset:
                continue
            if self.current:
                if not ready.value:
                    continue
                self.current = []
                self._hold = self.pacing.next_delay()
            if self._hold:
                self._hold -= 1
                msgs = []
            elif self.pacing.stalled():
                msgs = []
            else:
                width = self.LANES if not self.pacing.stalled() else 1
                msgs = self._take(width)
            self.current = msgs
            for index, lane in enumerate(self.lanes):
                if index < len(msgs):
                    lane.drive(msgs[index])
                    lane.valid.value = 1
                else:
                    lane.valid.value = 0
