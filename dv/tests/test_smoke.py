import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from mhn_tb import MhnTest, TbConfig, regs
from mhn_tb.ports import OUTPUTS, TOP_PORTS

VALID_OUTPUTS = ["snp_valid", "rsp_out_valid", "dat_out_valid", "m_axi_awvalid", "m_axi_wvalid",
                 "m_axi_arvalid", "s_axi_bvalid", "s_axi_rvalid"]
READY_OUTPUTS = ["req_ready", "rsp_in_ready", "dat_in_ready", "m_axi_bready", "m_axi_rready",
                 "s_axi_awready", "s_axi_wready", "s_axi_arready"]


def unknown_outputs(dut):
    return [name for name in OUTPUTS if not getattr(dut, name).value.is_resolvable]


@pyuvm.test()
class SmokeTest(MhnTest):
    """Reset, init walk, status read, and every output known after reset."""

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
        busy = [name for name in VALID_OUTPUTS if int(getattr(dut, name).value)]
        assert not busy, f"valid asserted right after reset: {busy}"

        init_cycles = await env.wait_init()
        self.logger.info("REQ ready %d cycles after reset", init_cycles)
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
        self.drop_objection()
