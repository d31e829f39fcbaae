import pyuvm

from mhn_tb.benchtest import BenchTest
from mhn_tb.cases import CaseRunner

SEEDS = [1414]


class CaseTest(BenchTest):
    """Runs the directed case file of the same name from dv/tests/cases."""

    case = None

    async def body(self):
        runner = CaseRunner(self, self.case)
        await runner.run()
        await self.finish()


@pyuvm.test()
class Dr1AtomicOnOwnM(CaseTest):
    case = "dr1_atomic_on_own_m"


@pyuvm.test()
class Dr1ReadexBehindSelfInvalidate(CaseTest):
    case = "dr1_readex_behind_self_invalidate"


@pyuvm.test()
class Dr1UpgradeRace(CaseTest):
    case = "dr1_upgrade_race"


@pyuvm.test()
class Dr2ForcedWbNowhere(CaseTest):
    case = "dr2_forced_wb_nowhere"


@pyuvm.test()
class Dr4TailRetireSweep(CaseTest):
    case = "dr4_tail_retire_sweep"


@pyuvm.test()
class Dr5WbpullOvertakesInvalidate(CaseTest):
    case = "dr5_wbpull_overtakes_invalidate"


@pyuvm.test()
class Dr5WbpullOvertakesInvalidateTimed(CaseTest):
    case = "dr5_wbpull_overtakes_invalidate_timed"


@pyuvm.test()
class Mc1SlotBehindRetiringHead(CaseTest):
    case = "mc1_slot_behind_retiring_head"


@pyuvm.test()
class Mc2SlotInsertedBeforeLink(CaseTest):
    case = "mc2_slot_inserted_before_link"


@pyuvm.test()
class Mc3BackToBackSameSet(CaseTest):
    case = "mc3_back_to_back_same_set"


@pyuvm.test()
class Mc4DrainDuringSkippedRead(CaseTest):
    case = "mc4_drain_during_skipped_read"


@pyuvm.test()
class Sr1RefusedWritebackInvalidate(CaseTest):
    case = "sr1_refused_writeback_invalidate"


@pyuvm.test()
class Sr3ReadexclusiveDirtyEvict(CaseTest):
    case = "sr3_readexclusive_dirty_evict"


@pyuvm.test()
class Sr5EvictLookupInPipeline(CaseTest):
    case = "sr5_evict_lookup_in_pipeline"


@pyuvm.test()
class Sr5EvictLookupInPipelineSweep(CaseTest):
    case = "sr5_evict_lookup_in_pipeline_sweep"


@pyuvm.test()
class Sr5EvictWithWaiters(CaseTest):
    case = "sr5_evict_with_waiters"


@pyuvm.test()
class Sr5EvictWithWaitersServed(CaseTest):
    case = "sr5_evict_with_waiters_served"


@pyuvm.test()
class PulledWritebackEvictedAtHead(CaseTest):
    case = "pulled_writeback_evicted_at_head"
