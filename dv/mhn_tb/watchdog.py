import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_component


class WatchdogTimeout(AssertionError):
    pass


class Watchdog(uvm_component):
    """Fails the test when work is pending but nothing moves for limit cycles.

    Progress is any change in the sum of the registered progress counters
    (transfers seen by the monitors, memory beats, I/O and APB completions).
    Work is pending while any registered busy predicate returns True.
    """

    STEP = 32

    def __init__(self, name, parent, clock_reset, limit=5000):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.limit = limit
        self.enabled = True
        self.progress_sources = []
        self.busy_sources = []

    def add_progress(self, counter):
        self.progress_sources.append(counter)

    def add_busy(self, predicate):
        self.busy_sources.append(predicate)

    @staticmethod
    def _label(predicate):
        owner = getattr(predicate, "__self__", None)
        if owner is not None and hasattr(owner, "get_full_name"):
            return owner.get_full_name()
        return getattr(predicate, "__qualname__", repr(predicate))

    def start_of_simulation_phase(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        last = None
        idle_cycles = 0
        while True:
            await ClockCycles(self.clock_reset.clk, self.STEP)
            progress = sum(counter() for counter in self.progress_sources)
            busy = any(predicate() for predicate in self.busy_sources)
            if progress != last or not busy or self.clock_reset.in_reset or not self.enabled:
                idle_cycles = 0
                last = progress
                continue
            idle_cycles += self.STEP
            if idle_cycles >= self.limit:
                pending = [self._label(predicate) for predicate in self.busy_sources if predicate()]
                raise WatchdogTimeout(f"no progress for {idle_cycles} cycles while busy: {pending}")
