import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from mhn_tb.benchtest import BenchTest, busy_config
from mhn_tb.cluster import Op, RandomWorkload
from mhn_tb.memory import MemoryConfig
from mhn_tb.messages import ReqMsg, ReqOp

SEEDS = [3307]

WEIGHTS = 0x0180
BURST_ALLOWANCE = 0x0184
UNKNOWN_OPCODE = 9
UNKNOWN_AMO_OP = 12
STEP_WEIGHT_1 = 4096
# under the 32-cycle activity window, so that counting them would keep cluster 1 active
DROPPED_PERIOD = 20


@pyuvm.test()
class RetryAndCredit(BenchTest):
    """Slow memory and deep request queues exhaust the trackers: refused
    requests get a Retry, each Retry a CreditGrant, and each credit one
    credited REQ message, which is accepted. Afterwards the counts are idle
    again, so every cluster's next request is accepted at once."""

    def configure(self):
        config = busy_config(memory_latency=(200, 200), stall=0.1)
        config.memory = MemoryConfig(read_latency=(200, 200), write_latency=(20, 20))
        config.watchdog_cycles = 20000
        return config

    def prepare(self):
        self.working_set = self.lines(256, stride=3)
        self.bench.init_lines(self.working_set)

    async def body(self):
        bench = self.bench
        running = [True]
        for cluster in bench.clusters:
            cluster.workload = RandomWorkload(cluster.rng, self.working_set, mix={"load": 80, "silent": 20},
                                              depth=12, rate=1.0, stop=lambda: not running[0])
        await ClockCycles(self.env.dut.clk, 2500)
        running[0] = False
        await self.finish(limit=40000)
        admission = bench.model.admission
        retries = sum(len(sent) for sent in admission.retries_sent)
        grants = sum(len(sent) for sent in admission.grants_sent)
        self.logger.info("%d acceptances, %d Retries, %d CreditGrants", len(admission.acceptances), retries, grants)
        assert retries > 0, "the trackers never ran out; no Retry was seen"
        assert retries == grants, f"{retries} Retries but {grants} CreditGrants"

        refused_before = len(admission.refusals)
        fresh = self.lines(16, base=self.working_set[-1] + 0x1000)
        bench.init_lines(fresh)
        for cluster in range(16):
            bench.start(cluster, Op("load", fresh[cluster]))
        await self.finish()
        assert len(admission.refusals) == refused_before, \
            "a first request after the slice went idle was refused; a tracker or credit was not returned"


@pyuvm.test()
class DroppedMessagesLeaveActivity(BenchTest):
    """Cluster 1 has one request accepted and from then on sends only
    messages that are dropped: unknown opcodes, Atomics with an unknown
    operation and uncredited CreditReturns. None of them makes it active, so
    the system virtual time follows cluster 0 alone, and with a burst
    allowance of one step none of cluster 0's requests, sent two at a time,
    is refused. Were the dropped messages counted, cluster 1's virtual time
    would hold the system time back, and cluster 0 would be refused as ahead
    from its third request on."""

    async def body(self):
        bench = self.bench
        env = self.env
        lines = self.lines(25, base=0x4E000)
        bench.init_lines(lines)
        await bench.write_register(WEIGHTS, 0x1111)
        await bench.write_register(BURST_ALLOWANCE, STEP_WEIGHT_1)
        await bench.load(1, lines[0])
        await ClockCycles(env.dut.clk, 60)

        running = [True]
        port = env.cluster(1)

        async def dropped():
            kinds = [
                lambda txn_id: ReqMsg(UNKNOWN_OPCODE, 1, txn_id, lines[0] << 6),
                lambda txn_id: ReqMsg(int(ReqOp.ATOMIC), 1, txn_id, lines[0] << 6, amo_op=UNKNOWN_AMO_OP),
                lambda txn_id: ReqMsg(int(ReqOp.CREDIT_RETURN), 1, txn_id, 0),
            ]
            sent = 0
            while running[0]:
                port.send_req(kinds[sent % len(kinds)](0x80 + sent % 0x40))
                sent += 1
                await ClockCycles(env.dut.clk, DROPPED_PERIOD)

        sender = cocotb.start_soon(dropped())
        await ClockCycles(env.dut.clk, 40)
        admission = bench.model.admission
        for first in range(1, len(lines), 2):
            pair = [bench.start(0, Op("load", line)) for line in lines[first:first + 2]]
            for done in pair:
                await done.wait()
        running[0] = False
        await sender
        await self.finish()
        dropped_count = len([error for error in bench.model.protocol_errors if error[2].src == 1])
        self.logger.info("%d dropped messages from cluster 1, %d Retries to cluster 0", dropped_count,
                         len(admission.retries_sent[0]))
        assert dropped_count >= 10, f"only {dropped_count} dropped messages from cluster 1 were seen"
        assert not admission.retries_sent[0], \
            f"cluster 0 was refused {len(admission.retries_sent[0])} times while cluster 1 sent only dropped messages"
