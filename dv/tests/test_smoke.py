import pyuvm
from cocotb.triggers import RisingEdge

from mhn_tb import MhnTest, TbConfig, regs
from mhn_tb.ports import OUTPUTS, TOP_PORTS

VALID_OUTPUTS = ["snp_valid", "rsp_out_valid", "dat_out_valid", "m_axi_awvalid", "m_axi_wvalid",
                 "m_axi_arvalid", "s_axi_bvalid", "s_axi_rvalid"]
READY_OUTPUTS = ["req_ready", "rsp_in_ready", "dat_in_ready", "m_axi_bready", "m_axi_rready",
                 "s_axi_awready", "s_axi_wready", "s_axi_arready"]
WALK_SLACK = 16


def unknown_outputs(dut):
    return [name for name in OUTPUTS if not getattr(dut, name).value.is_resolvable]


def high_outputs(dut, names):
    return [name for name in names if getattr(dut, name).value.is_resolvable and int(getattr(dut, name).value)]


@pyuvm.test()
class SmokeTest(MhnTest):
    """Reset, init walk, status read, every output known after reset, and
    every valid, ready and irq output low during a second reset."""

    def configure(self):
        return TbConfig(slice_id=2)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        dut = env.dut

        widths = {name: len(getattr(dut, name)) for name, _, _ in TOP_PORTS}
        wrong = {name: (widths[name], width) for name, width, _ in TOP_PORTS if widths[name] != width}
        assert not wrong, f"port widths differ from the interface (actual, expected): {wrong}"

        await env.start()
        await RisingEdge(dut.clk)
        assert not unknown_outputs(dut), f"unknown after reset: {unknown_outputs(dut)}"
        busy = high_outputs(dut, VALID_OUTPUTS)
        assert not busy, f"valid asserted right after reset: {busy}"

        init_cycles = await env.wait_init()
        self.logger.info("REQ ready %d cycles after reset", init_cycles)
        walk = env.build_config.init_walk_cycles
        assert init_cycles <= walk + WALK_SLACK, f"init walk took {init_cycles} cycles, specified {walk}"
        assert not unknown_outputs(dut), f"unknown after init walk: {unknown_outputs(dut)}"

        status = await env.apb.read(regs.STATUS)
        self.logger.info("status %#010x", status)
        assert status & regs.STATUS_INIT_DONE, f"REQ ready but STATUS reads {status:#010x}"
        assert status & regs.STATUS_SLICE_ID == 2, f"STATUS reads {status:#010x} with strap 2"

        build = env.build_config
        fields = regs.build_fields(await env.apb.read(regs.BUILD))
        expected = {
            "trackers": build.trackers,
            "set_bits": build.sf_sets.bit_length() - 1,
            "reserved": build.reserved_per_requester,
            "shared": build.trackers - 17 * build.reserved_per_requester,
        }
        wrong = {name: (fields[name], value) for name, value in expected.items() if fields[name] != value}
        assert not wrong, f"BUILD fields differ (read, expected): {wrong}"

        reset = env.clock_reset.reset_soon(cycles=4)
        await RisingEdge(dut.clk)
        high = high_outputs(dut, VALID_OUTPUTS + READY_OUTPUTS + ["irq"])
        assert not high, f"high while rst_n is low: {high}"
        await reset
        self.drop_objection()
