import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

PERIOD_NS = 3.0


class ClockReset:
    """Clock and active-low reset of the slice.

    Every model that holds state registers a hook with add_hook. The hook is
    called with True when rst_n falls and with False when it rises, so the
    testbench resets its models together with the slice.
    """

    def __init__(self, dut, period_ns=PERIOD_NS):
        self.dut = dut
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.period_ns = period_ns
        self.in_reset = True
        self.reset_count = 0
        self._hooks = []
        self._edge_handlers = []
        self._cycle = 0
        self._clock = None

        # Verilator gives every input a random value at time 0, and a random
        # clk of 1 is taken as a rising edge. Writing clk and rst_n before
        # the first evaluation keeps that edge and any out-of-reset cycle away
        self.clk.set(Immediate(0))
        self.rst_n.set(Immediate(0))

    def start(self):
        self.rst_n.value = 0
        self._clock = Clock(self.clk, self.period_ns, unit="ns")
        self._clock.start(start_high=False)
        cocotb.start_soon(self._edges())

    async def _edges(self):
        edge = RisingEdge(self.clk)
        while True:
            await edge
            self._cycle += 1
            for _, _, handler in self._edge_handlers:
                handler()

    def add_hook(self, hook):
        self._hooks.append(hook)

    def on_edge(self, handler, order):
        """Call handler() after every rising edge of clk, lowest order first.

        One task serves every handler, which keeps the testbench fast and the
        order fixed: monitors (0), sinks (1), interconnect (2), sources (3),
        memory (4). Signal values read in a handler are those before the
        edge, and values written take effect for the next one.
        """
        self._edge_handlers.append((order, len(self._edge_handlers), handler))
        self._edge_handlers.sort()

    @property
    def cycle(self):
        """Rising edges of clk so far."""
        return self._cycle

    async def cycles(self, count):
        await ClockCycles(self.clk, count)

    async def reset(self, cycles=8, offset_ns=None):
        """Assert rst_n, hold it for whole cycles, release it after a falling edge.

        Assertion is asynchronous: offset_ns places it inside the current
        cycle (default right away), which is how a reset lands in mid-traffic.
        """
        if offset_ns:
            await Timer(offset_ns, unit="ns")
        self.rst_n.value = 0
        self.in_reset = True
        self.reset_count += 1
        for hook in self._hooks:
            hook(True)
        await ClockCycles(self.clk, cycles)
        await FallingEdge(self.clk)
        self.rst_n.value = 1
        self.in_reset = False
        for hook in self._hooks:
            hook(False)
        await RisingEdge(self.clk)

    def reset_soon(self, cycles=8, offset_ns=None):
        return cocotb.start_soon(self.reset(cycles, offset_ns))
