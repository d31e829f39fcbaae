import logging
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_env, uvm_test

from .apb import ApbDriver
from .channel import ChannelBus, ChannelMonitor, ChannelSink, ChannelSource, RspInSource
from .clock_reset import ClockReset
from .config import current_build
from .interconnect import Interconnect, InterconnectConfig
from .io_port import IoMaster
from .memory import MemoryConfig, MemoryModel
from .messages import DatInMsg, DatOutMsg, ReqMsg, RspInMsg, RspOutMsg, SnpMsg
from .pacing import Pacing
from .ports import TOP_PORTS
from .watchdog import Watchdog


@dataclass
class TbConfig:
    """Everything a test may set before the environment is built."""

    slice_id: int = 0
    req: Pacing = field(default_factory=Pacing)
    rsp_in: Pacing = field(default_factory=Pacing)
    dat_in: Pacing = field(default_factory=Pacing)
    snp: Pacing = field(default_factory=Pacing)
    rsp_out: Pacing = field(default_factory=Pacing)
    dat_out: Pacing = field(default_factory=Pacing)
    interconnect: InterconnectConfig = field(default_factory=InterconnectConfig)
    memory: MemoryConfig = field(default_factory=MemoryConfig)
    watchdog_cycles: int = 5000
    reset_cycles: int = 8


class MhnEnv(uvm_env):
    """The slice's testbench: cluster channels behind the interconnect model,
    memory on m_axi, the I/O master on s_axi, APB, clock, reset and watchdog."""

    def __init__(self, name, parent, config=None):
        super().__init__(name, parent)
        self.config = config or TbConfig()
        self.build_config = current_build()
        self.dut = cocotb.top
        self.clock_reset = ClockReset(self.dut)

    def build_phase(self):
        dut, clock_reset, config = self.dut, self.clock_reset, self.config
        for prefix in ("m_axi", "s_axi", "apb"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(logging.WARNING)
        req_bus = ChannelBus(dut, "req", ReqMsg)
        rsp_in_lanes = [
            ChannelBus(dut, f"rsp_in{lane}", RspInMsg, ready="rsp_in_ready") for lane in range(RspInSource.LANES)
        ]
        dat_in_bus = ChannelBus(dut, "dat_in", DatInMsg)
        snp_bus = ChannelBus(dut, "snp", SnpMsg)
        rsp_out_bus = ChannelBus(dut, "rsp_out", RspOutMsg)
        dat_out_bus = ChannelBus(dut, "dat_out", DatOutMsg)

        self.monitors = {
            "req": ChannelMonitor("req_monitor", self, clock_reset, req_bus),
            "rsp_in": ChannelMonitor("rsp_in_monitor", self, clock_reset, rsp_in_lanes),
            "dat_in": ChannelMonitor("dat_in_monitor", self, clock_reset, dat_in_bus),
            "snp": ChannelMonitor("snp_monitor", self, clock_reset, snp_bus, check_stable=True),
            "rsp_out": ChannelMonitor("rsp_out_monitor", self, clock_reset, rsp_out_bus, check_stable=True),
            "dat_out": ChannelMonitor("dat_out_monitor", self, clock_reset, dat_out_bus, check_stable=True),
        }

        self.req = ChannelSource("req", self, clock_reset, req_bus, config.req)
        self.rsp_in = RspInSource("rsp_in", self, clock_reset, rsp_in_lanes, config.rsp_in)
        self.dat_in = ChannelSource("dat_in", self, clock_reset, dat_in_bus, config.dat_in)
        self.snp = ChannelSink("snp", self, clock_reset, snp_bus, self.monitors["snp"], config.snp)
        self.rsp_out = ChannelSink("rsp_out", self, clock_reset, rsp_out_bus, self.monitors["rsp_out"], config.rsp_out)
        self.dat_out = ChannelSink("dat_out", self, clock_reset, dat_out_bus, self.monitors["dat_out"], config.dat_out)

        self.interconnect = Interconnect("interconnect", self, clock_reset, config.interconnect)
        self.memory = MemoryModel("memory", self, clock_reset, config.memory)
        self.io = IoMaster("io", self, clock_reset)
        self.apb = ApbDriver("apb", self, clock_reset)
        self.watchdog = Watchdog("watchdog", self, clock_reset, config.watchdog_cycles)

    def connect_phase(self):
        self.interconnect.connect_slice(self.req, self.rsp_in, self.dat_in, self.snp, self.rsp_out, self.dat_out)
        for monitor in self.monitors.values():
            self.watchdog.add_progress(lambda monitor=monitor: monitor.count)
            self.watchdog.add_busy(monitor.busy)
        self.watchdog.add_progress(lambda: self.memory.event_count)
        for source in (self.req, self.rsp_in, self.dat_in, self.interconnect, self.memory, self.io, self.apb):
            self.watchdog.add_busy(source.busy)

    def cluster(self, index):
        return self.interconnect.ports[index]

    async def start(self):
        """Drive the inputs to idle, start the clock, reset the slice."""
        for name, _, direction in TOP_PORTS:
            if direction == "in" and name != "clk":
                getattr(self.dut, name).value = 0
        self.dut.strap_slice_id.value = self.config.slice_id
        self.clock_reset.start()
        await self.clock_reset.reset(self.config.reset_cycles)

    async def wait_init(self, limit=None):
        """Wait for REQ ready after the filter init walk; return the cycles taken."""
        limit = limit or self.build_config.init_walk_cycles + 256
        for cycle in range(limit):
            await RisingEdge(self.clock_reset.clk)
            if self.dut.req_ready.value.is_resolvable and int(self.dut.req_ready.value):
                return cycle
        raise AssertionError(f"REQ not ready {limit} cycles after reset")

    async def cycles(self, count):
        await ClockCycles(self.clock_reset.clk, count)


class MhnTest(uvm_test):
    """Base test: builds MhnEnv from configure(), resets the slice, waits for
    the init walk, then runs body()."""

    def configure(self):
        return TbConfig()

    def build_phase(self):
        self.env = MhnEnv("env", self, self.configure())

    async def run_phase(self):
        self.raise_objection()
        await self.env.start()
        await self.env.wait_init()
        await self.body()
        self.drop_objection()

    async def body(self):
        pass

