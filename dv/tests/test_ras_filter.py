import pyuvm
from cocotb.triggers import RisingEdge

from test_secded import SF_CE_STATUS, SF_UE_STATUS, SecdedTest

BUILDS = ("default",)
SEEDS = [6613]
SOURCES = ["secded_macros.vlt"]

IRQ_STATUS = 0x0008
IRQ_ENABLE = 0x000C
SF_CORRECTED = 1 << 0
SF_UNCORRECTED = 1 << 1


@pyuvm.test()
class RasFilterErrors(SecdedTest):
    """A corrected and then an uncorrected filter error, each logged once in
    its own part with COUNT 1, and irq high at the port while the enabled
    status bit is set and low after the W1C write."""

    async def irq_level(self, cycles=3):
        for _ in range(cycles):
            await RisingEdge(self.env.dut.clk)
        return int(self.env.dut.irq.value)

    async def body(self):
        apb = self.env.apb
        await apb.write(IRQ_ENABLE, SF_CORRECTED | SF_UNCORRECTED)
        found = await self.entry_bits(2)
        assert await apb.read(SF_CE_STATUS) == 1 | 1 << 16
        assert await apb.read(SF_UE_STATUS) == 0
        assert await apb.read(IRQ_STATUS) == SF_CORRECTED
        assert await self.irq_level() == 1, "irq low with SF_CORRECTED set and enabled"
        await apb.write(SF_CE_STATUS, 1)
        await apb.write(IRQ_STATUS, SF_CORRECTED)
        assert await self.irq_level() == 0, "irq high after IRQ_STATUS was cleared"

        await self.bench.evict(3, self.line, silent=True)
        self.flip(*(location for location, _ in found))
        await self.clear_logs()
        assert await self.irq_level() == 0
        await self.lookup()
        status = await apb.read(SF_UE_STATUS)
        assert status == 1 | 1 << 16, f"SF_UE_STATUS {status:#x} after one double error"
        assert await apb.read(IRQ_STATUS) & SF_UNCORRECTED
        assert await self.irq_level() == 1, "irq low with SF_UNCORRECTED set and enabled"
        await self.clear_logs()
        assert await self.irq_level() == 0
        self.bench.model.filter.drop(self.line)
        await self.finish()
