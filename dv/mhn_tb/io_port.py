import cocotb
from cocotbext.axi import AxiBus, AxiMaster, AxiResp
from pyuvm import uvm_component


class IoMaster(uvm_component):
    """cocotbext-axi AxiMaster on s_axi, the I/O-coherent port.

    read and write are the AxiMaster calls (any burst type, size and
    alignment). backpressure sets the pacing of the R and B ready signals.
    """

    def __init__(self, name, parent, clock_reset):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.master = None

    def build_phase(self):
        dut = cocotb.top
        self.master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        for part in (self.master.write_if, self.master.read_if):
            part.log.setLevel("WARNING")

    def backpressure(self, r=None, b=None):
        for channel, pacing in ((self.master.read_if.r_channel, r), (self.master.write_if.b_channel, b)):
            if pacing is None:
                # clearing the generator leaves the last pause in force
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(pacing.pause_generator())

    def pace(self, aw=None, w=None, ar=None):
        """Random gaps in AW, W and AR valid; None leaves a channel free."""
        write_if, read_if = self.master.write_if, self.master.read_if
        for channel, pacing in ((write_if.aw_channel, aw), (write_if.w_channel, w), (read_if.ar_channel, ar)):
            if pacing is None:
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(pacing.pause_generator())

    def busy(self):
        return self.master is not None and not (self.master.write_if.idle() and self.master.read_if.idle())

    async def read(self, address, length, **kwargs):
        return await self.master.read(address, length, **kwargs)

    async def write(self, address, data, **kwargs):
        return await self.master.write(address, data, **kwargs)


OKAY = AxiResp.OKAY
