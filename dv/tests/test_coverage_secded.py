import pyuvm

from test_secded import SF_CE_LOCATION, SF_CE_STATUS, SF_UE_LOCATION, SF_UE_STATUS, SecdedTest

BUILDS = ("default", "small")
SEEDS = [4421]
SOURCES = ["secded_macros.vlt"]

VALID = 1 << 0
OVERFLOW = 1 << 1
BANKS = 4


class SecdedBank(SecdedTest):
    """A corrected error twice in a row and a double error twice in a row, in
    a set of one filter bank, so that each error log overflows. The bank is
    the low two bits of the set."""

    bank = 0

    def prepare(self):
        self.line = self.same_set(1, set_index=84 + self.bank)[0]
        self.bench.init_lines([self.line])
        self.set_index = self.line & (self.env.build_config.sf_sets - 1)
        assert self.set_index % BANKS == self.bank

    async def body(self):
        apb = self.env.apb
        found = await self.entry_bits(2)

        # second corrected error while the first is still logged
        await self.clear_logs()
        for _ in range(2):
            self.flip(found[0][0])
            await self.lookup()
        status = await apb.read(SF_CE_STATUS)
        assert status == VALID | OVERFLOW | 2 << 16, f"SF_CE_STATUS {status:#x} after two corrected errors"
        where = await apb.read(SF_CE_LOCATION)
        assert where & 0xFFF == self.set_index, f"SF_CE_LOCATION {where:#x}"

        # uncorrectable
        await self.bench.evict(3, self.line, silent=True)
        self.flip(*(location for location, _ in found))
        await self.clear_logs()
        await self.lookup()
        status = await apb.read(SF_UE_STATUS)
        assert status == VALID | 1 << 16, f"SF_UE_STATUS {status:#x} after one double error"
        where = await apb.read(SF_UE_LOCATION)
        assert where & 0xFFF == self.set_index, f"SF_UE_LOCATION {where:#x}"
        self.bench.model.filter.drop(self.line)

        # second double error while the first is still logged
        await self.bench.load(6, self.line)
        await self.bench.evict(6, self.line, silent=True)
        self.flip(*(location for location, _ in found))
        await self.lookup()
        status = await apb.read(SF_UE_STATUS)
        assert status == VALID | OVERFLOW | 2 << 16, f"SF_UE_STATUS {status:#x} after two double errors"
        self.bench.model.filter.drop(self.line)
        await self.finish()


@pyuvm.test()
class SecdedBank0(SecdedBank):
    bank = 0


@pyuvm.test()
class SecdedBank1(SecdedBank):
    bank = 1


@pyuvm.test()
class SecdedBank2(SecdedBank):
    bank = 2


@pyuvm.test()
class SecdedBank3(SecdedBank):
    bank = 3
