import collections
import dataclasses
import random

from cocotb.triggers import Event
from pyuvm import uvm_analysis_port, uvm_component

from .pacing import Pacing

MONITOR_ORDER = 0
SINK_ORDER = 1
SOURCE_ORDER = 3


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


class ChannelMonitor(uvm_component):
    """Passive monitor; writes every transfer to ap as (cycle, message).

    buses holds one ChannelBus, or the lanes of a channel that share one
    ready (RSP in), which are reported in lane order. listeners are called
    with (cycle, message) before ap is written. For a slice output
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
        clock_reset.on_edge(self._edge, MONITOR_ORDER)

    def busy(self):
        """True while a message is offered and not yet taken."""
        return any(message is not None for message in self.waiting)

    def _edge(self):
        in_reset = self.clock_reset.in_reset
        ready = self.buses[0].ready.value
        if not ready.is_resolvable:
            if not in_reset:
                raise AssertionError(f"{self.buses[0].prefix}: ready is unknown out of reset")
            return
        ready = int(ready)
        for lane, bus in enumerate(self.buses):
            valid = bus.valid.value
            if not valid.is_resolvable:
                if not in_reset:
                    raise AssertionError(f"{bus.prefix}: valid is unknown out of reset")
                continue
            waiting = self.waiting[lane]
            if not int(valid):
                if waiting is not None and self.check_stable and not in_reset:
                    raise AssertionError(f"{bus.prefix}: valid dropped before ready ({waiting})")
                self.waiting[lane] = None
                continue
            msg = bus.sample()
            if waiting is not None and self.check_stable and msg != waiting:
                raise AssertionError(f"{bus.prefix}: payload changed while stalled, {waiting} became {msg}")
            if not ready:
                self.waiting[lane] = msg
                continue
            self.waiting[lane] = None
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
    until ready, as the channel requires. A message put while rst_n is low
    is offered as rst_n rises, so it meets the first cycle after reset.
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
        clock_reset.on_edge(self._edge, SOURCE_ORDER)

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
        elif self.queue:
            self._offer(paced=False)

    def start_of_simulation_phase(self):
        self.bus.valid.value = 0

    def _next(self):
        if self.queue:
            return self.queue.popleft()
        if self.supplier is not None:
            return self.supplier()
        return None

    def _edge(self):
        if self.clock_reset.in_reset:
            return
        if self.current is not None:
            if not self.bus.ready.value:
                return
            event = self._done.pop(id(self.current), None)
            if event is not None:
                event.set()
            self.current = None
            self._hold = self.pacing.next_delay()
        if self._hold:
            self._hold -= 1
            self.bus.valid.value = 0
            return
        self._offer()

    def _offer(self, paced=True):
        msg = None if paced and self.pacing.stalled() else self._next()
        if msg is None:
            self.bus.valid.value = 0
            return
        self.current = msg
        self.bus.drive(msg)
        self.bus.valid.value = 1


class ChannelSink(uvm_component):
    """Takes a slice output channel, with random backpressure.

    The sink drives ready only. Messages are taken from the channel's monitor
    and passed to receiver(cycle, msg) when set, else kept in inbox (a deque).
    """

    def __init__(self, name, parent, clock_reset, bus, monitor, pacing=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.bus = bus
        self.pacing = pacing or Pacing()
        self.receiver = None
        self.inbox = collections.deque()
        self._hold = 0
        self._ready = False
        monitor.listeners.append(self._deliver)
        clock_reset.add_hook(self._on_reset)
        clock_reset.on_edge(self._edge, SINK_ORDER)

    def _deliver(self, cycle, msg):
        if self.receiver is not None:
            self.receiver(cycle, msg)
        else:
            self.inbox.append(msg)

    def _on_reset(self, asserted):
        if asserted:
            self.inbox.clear()
            self._hold = 0

    def start_of_simulation_phase(self):
        self.bus.ready.value = 0

    def _edge(self):
        if self._ready and self.bus.valid.value:
            self._hold = self.pacing.next_delay()
        if self._hold:
            self._hold -= 1
            self._ready = False
        else:
            self._ready = not self.pacing.stalled()
        self.bus.ready.value = int(self._ready)


class RspInSource(uvm_component):
    """Drives RSP in: up to two responses per beat, lane 0 first, one ready.

    supplier(count), when set, returns a list of at most count responses.
    lone_second_lane is the chance that a beat with one response carries it
    on lane 1, with lane 0 idle.
    """

    LANES = 2

    def __init__(self, name, parent, clock_reset, lanes, pacing=None):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.lanes = lanes
        self.pacing = pacing or Pacing()
        self.lone_second_lane = 0.0
        self.supplier = None
        self.queue = collections.deque()
        self.current = []
        self._hold = 0
        clock_reset.add_hook(self._on_reset)
        clock_reset.on_edge(self._edge, SOURCE_ORDER)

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

    def _take(self, count):
        taken = []
        while self.queue and len(taken) < count:
            taken.append(self.queue.popleft())
        if self.supplier is not None and len(taken) < count:
            taken += self.supplier(count - len(taken))
        return taken

    def _edge(self):
        if self.clock_reset.in_reset:
            return
        if self.current:
            if not self.lanes[0].ready.value:
                return
            self.current = []
            self._hold = self.pacing.next_delay()
        if self._hold:
            self._hold -= 1
            msgs = []
        elif self.pacing.stalled():
            msgs = []
        else:
            msgs = self._take(1 if self.pacing.stalled() else self.LANES)
        self.current = msgs
        placed = list(msgs)
        if len(placed) == 1 and self.lone_second_lane > 0.0 and random.random() < self.lone_second_lane:
            placed.insert(0, None)
        for index, lane in enumerate(self.lanes):
            if index < len(placed) and placed[index] is not None:
                lane.drive(placed[index])
                lane.valid.value = 1
            else:
                lane.valid.value = 0
