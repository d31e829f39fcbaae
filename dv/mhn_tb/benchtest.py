import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from .bench import Bench
from .env import MhnTest, TbConfig
from .interconnect import InterconnectConfig
from .memory import MemoryConfig
from .pacing import Pacing

ROOT = Path(__file__).resolve().parents[2]
LINE_BASE = 0x40000


def results_dir():
    path = ROOT / "build" / "results"
    path.mkdir(parents=True, exist_ok=True)
    return path


def busy_config(memory_latency=(20, 60), stall=0.25, transit=(0, 8), watchdog=8000):
    """Backpressure and random timing on every port."""
    pacing = Pacing(stall=stall, delay=(0, 2))
    config = TbConfig(
        req=Pacing(stall=stall / 2),
        rsp_in=Pacing(stall=stall / 2),
        dat_in=Pacing(stall=stall / 2),
        snp=pacing,
        rsp_out=pacing,
        dat_out=pacing,
        memory=MemoryConfig(read_latency=memory_latency, write_latency=(10, 30),
                            ar=Pacing(stall=stall), aw=Pacing(stall=stall), w=Pacing(stall=stall),
                            r=Pacing(stall=stall), b=Pacing(stall=stall)),
        watchdog_cycles=watchdog,
    )
    config.interconnect = InterconnectConfig()
    config.interconnect.set_latency(*transit)
    return config


class BenchTest(MhnTest):
    """Base of the top-level tests that use the reference model: the bench is
    built before reset, and the end-of-test checks run after body()."""

    def configure(self):
        return TbConfig()

    def seed(self):
        return cocotb.RANDOM_SEED if hasattr(cocotb, "RANDOM_SEED") else random.getrandbits(32)

    async def run_phase(self):
        self.raise_objection()
        self.bench = Bench(self.env, seed=self.seed(), log=self.logger)
        self.prepare()
        await self.env.start()
        await self.env.wait_init()
        await self.body()
        self.drop_objection()

    def prepare(self):
        pass

    async def body(self):
        pass

    def lines(self, count, base=LINE_BASE, stride=1):
        return [base + stride * index for index in range(count)]

    def same_set(self, count, set_index=5, first_tag=1):
        """Lines that all map to one filter set."""
        set_bits = self.env.build_config.sf_sets.bit_length() - 1
        return [((first_tag + k) << set_bits) | set_index for k in range(count)]

    async def until(self, condition, limit=3000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"{what} not reached in {limit} cycles")

    async def finish(self, limit=20000):
        await self.bench.quiesce(limit)
        self.bench.final_checks()

    def send_directly(self, cluster, op):
        """Starts the op with its REQ put straight into the REQ source, not
        through the interconnect, so that it is driven from a known cycle."""
        model = self.bench.cluster(cluster)
        port = model.port
        source = self.env.req

        class Direct:
            def __getattr__(self, name):
                return getattr(port, name)

            def send_req(self, msg):
                source.put(msg)

        model.port = Direct()
        done = self.bench.start(cluster, op)
        model.port = port
        return done


def build_name():
    return os.environ.get("MHN_BUILD", "default")
