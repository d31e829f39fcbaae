import pyuvm

from mhn_tb.cluster import I, M
from mhn_tb.flows import WORD, FlowTest
from mhn_tb.refmodel import Grant, Kind, Snoop

# valid, ready and status outputs that must never be unknown out of reset
CONTROL_OUTPUTS = [
    "req_ready",
    "snp_valid",
    "rsp_in_ready",
    "rsp_out_valid",
    "dat_in_ready",
    "dat_out_valid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_bvalid",
    "s_axi_arready",
    "s_axi_rvalid",
    "apb_pready",
    "apb_pslverr",
    "irq",
]

# the init walk of the reduced build takes 64 cycles and the flows about 230
MIN_CHECKED_CYCLES = 250

FIRST = 3
SECOND = 9
STORED = 0x5A5A_0F0F_C3C3_9696
OFFSET = 8


class KnownOutputs:
    """Fails the test at the first rising edge after reset release that
    samples an unknown bit on a control output."""

    def __init__(self, env):
        self.clock_reset = env.clock_reset
        self.signals = [(name, getattr(env.dut, name)) for name in CONTROL_OUTPUTS]
        self.checked = 0
        env.clock_reset.on_edge(self._sample, -1)

    def _sample(self):
        if self.clock_reset.in_reset:
            return
        self.checked += 1
        unknown = [f"{name}={signal.value}" for name, signal in self.signals if not signal.value.is_resolvable]
        if unknown:
            raise AssertionError(f"cycle {self.checked} after reset release: {', '.join(unknown)}")

    def check(self):
        assert self.checked >= MIN_CHECKED_CYCLES, \
            f"control outputs checked for {self.checked} cycles, at least {MIN_CHECKED_CYCLES} needed"


def hold_axi_in_reset(env):
    """cocotbext-axi notices a reset only at an edge of rst_n, which is low
    from time 0, so its channels are held in reset until rst_n rises."""
    parts = [env.memory.ar, env.memory.r, env.memory.aw, env.memory.w, env.memory.b, env.apb.master]
    for side in (env.io.master.write_if, env.io.master.read_if):
        parts.append(side)
        parts += [getattr(side, f"{name}_channel") for name in ("aw", "w", "b", "ar", "r")
                  if hasattr(side, f"{name}_channel")]
    for part in parts:
        part.assert_reset(True)
    env.clock_reset.add_hook(lambda asserted: [part.assert_reset(asserted) for part in parts])


@pyuvm.test()
class NetlistFlows(FlowTest):
    """A memory fill, a forward of the E line to a second cluster, its
    WriteBack and an I/O read of the line, on the synthesized netlist."""

    def prepare(self):
        super().prepare()
        self.bench.io_enabled = True
        self.known = KnownOutputs(self.env)
        hold_axi_in_reset(self.env)

    async def body(self):
        bench = self.bench
        env = self.env
        bench.check_every_cycle()
        line = self.fresh()
        original = self.memory(line)
        written = original & ~(WORD << 8 * OFFSET) | STORED << 8 * OFFSET

        # ReadShared from memory
        await bench.load(FIRST, line)
        await bench.quiesce()
        self.expect(self.last_lookup(line, Kind.READ_SHARED, FIRST), "I", f"E{{{FIRST}}}", grant=Grant.DATA_E)
        assert self.data(FIRST, line) == original, \
            f"cluster {FIRST} filled {self.data(FIRST, line):#x}, memory holds {original:#x}"

        # ReadExclusive forwarded to the owner
        await bench.store(SECOND, line, STORED, offset=OFFSET, readexclusive=True)
        await bench.quiesce()
        txn = self.last_lookup(line, Kind.READ_EXCLUSIVE, SECOND)
        self.expect(txn, f"E{{{FIRST}}}", f"E{{{SECOND}}}", Snoop.FWD_EXCLUSIVE, 1 << FIRST, Grant.DATA_E)
        assert txn.answers == {FIRST: "FwdAck clean"}, txn.answers
        assert not self.messages("DAT_OUT", cluster=SECOND, line=line), "the home sent data beside the forward"
        assert self.state(FIRST, line) == I and self.state(SECOND, line) == M
        assert self.data(SECOND, line) == written
        assert self.memory(line) == original, "memory changed before the WriteBack"

        # WriteBack of the modified line
        await bench.evict(SECOND, line)
        await bench.quiesce()
        self.expect(self.last_lookup(line, Kind.WRITE_BACK, SECOND), f"E{{{SECOND}}}", "I", grant=Grant.WB_PULL_OWN)
        assert self.memory(line) == written, f"memory holds {self.memory(line):#x} after the WriteBack"

        # I/O read of the line
        response = await env.io.read(line << 6, 64)
        assert response.resp == 0, f"I/O read RRESP {response.resp}"
        value = int.from_bytes(bytes(response.data), "little")
        assert value == written, f"I/O read returned {value:#x}, expected {written:#x}"

        await self.finish()
        self.known.check()
        self.logger.info("control outputs known in all %d cycles from reset release", self.known.checked)
