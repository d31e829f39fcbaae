import cocotb
from cocotbext.axi import AxiResp
from cocotbext.axi.apb import ApbBus, ApbMaster
from pyuvm import uvm_component


class ApbError(AssertionError):
    pass


class ApbDriver(uvm_component):
    """APB4 master for the register block (cocotbext-axi ApbMaster).

    read and write take 32-bit word addresses and check PSLVERR against
    expect_error; read_raw and write_raw return the error flag instead.
    """

    def __init__(self, name, parent, clock_reset):
        super().__init__(name, parent)
        self.clock_reset = clock_reset
        self.master = None

    def build_phase(self):
        dut = cocotb.top
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, dut.rst_n, reset_active_level=False)
        self.master.log.setLevel("WARNING")

    def busy(self):
        return self.master is not None and not self.master.idle()

    async def read_raw(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp != AxiResp.OKAY

    async def write_raw(self, address, value, strobe=0xF):
        if strobe == 0xF:
            response = await self.master.write(address, value.to_bytes(4, "little"))
        else:
            low = (strobe & -strobe).bit_length() - 1
            high = strobe.bit_length()
            if strobe != ((1 << high) - 1) & ~((1 << low) - 1):
                raise ValueError("strobe must be one contiguous byte range")
            data = value.to_bytes(4, "little")[low:high]
            response = await self.master.write(address + low, data)
        return response.resp != AxiResp.OKAY

    async def read(self, address, expect_error=False):
        value, error = await self.read_raw(address)
        if error != expect_error:
            raise ApbError(f"APB read {address:#06x}: PSLVERR {int(error)}, expected {int(expect_error)}")
        return value

    async def write(self, address, value, expect_error=False, strobe=0xF):
        error = await self.write_raw(address, value, strobe)
        if error != expect_error:
            raise ApbError(f"APB write {address:#06x}: PSLVERR {int(error)}, expected {int(expect_error)}")
