import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.handle import Immediate

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
PERIOD_NS = 3

VERILATOR_ARGS = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint",
                  "-Wno-style"]
PLUSARGS = ["+verilator+rand+reset+2"]


def pack(fields, values):
    """Pack (name, width) fields, first field most significant."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def byte_merge(old, new, mask):
    """Bytes of new where the 64-bit mask is set, of old elsewhere."""
    for index in range(64):
        if mask >> index & 1:
            field = 0xFF << (8 * index)
            old = (old & ~field) | (new & field)
    return old


def width(fields):
    return sum(field_width for _, field_width in fields)


class Layout:
    """Packed struct, fields listed most significant first.

    Unlike pack(), values wider than their field are cut to it.
    """

    def __init__(self, *fields):
        self.fields = fields
        self.width = width(fields)

    def pack(self, **values):
        word = 0
        for name, field_width in self.fields:
            word = (word << field_width) | (values.get(name, 0) & ((1 << field_width) - 1))
        return word

    def unpack(self, word):
        return unpack(self.fields, word)


def start_clock(dut, period_ns=PERIOD_NS):
    return Clock(dut.clk, period_ns, unit="ns").start()


async def hold_reset(dut, cycles, inputs=(), clock=True, period_ns=PERIOD_NS, check=None):
    """Hold rst_n low for cycles rising edges with the named inputs at 0.

    check() runs in the read-only phase of every edge but the last, so that
    rst_n can be released right after the last edge.
    """
    # a random initial clk of 1 would count as an edge at time 0
    dut.rst_n.set(Immediate(0))
    if clock:
        dut.clk.set(Immediate(0))
    for name in inputs:
        getattr(dut, name).value = 0
    if clock:
        start_clock(dut, period_ns)
    for edge in range(cycles):
        await RisingEdge(dut.clk)
        if check and edge < cycles - 1:
            await ReadOnly()
            check()
    dut.rst_n.value = 1


def run_standalone(test_file, toplevel, file_lists, builds=None):
    """Build the unit with Verilator under build/unit and run the cocotb tests of test_file.

    builds maps each build to its extra Verilator arguments. A unit with more
    than one build gets a folder per build.
    """
    from cocotb_tools.runner import get_runner

    test_file = Path(test_file).resolve()
    builds = builds or {"default": []}
    search = [str(test_file.parent), str(DV), os.environ.get("PYTHONPATH", "")]
    sources = [arg for file_list in file_lists for arg in ("-f", file_list)]
    for build, extra in builds.items():
        build_dir = ROOT / "build" / "unit" / test_file.parent.name
        if len(builds) > 1:
            build_dir = build_dir / build
        runner = get_runner("verilator")
        runner.build(
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=extra + VERILATOR_ARGS + sources,
            always=True,
            cwd=ROOT,
        )
        results = runner.test(
            hdl_toplevel=toplevel,
            test_module=test_file.stem,
            hdl_toplevel_lang="verilog",
            test_dir=build_dir,
            build_dir=build_dir,
            plusargs=PLUSARGS,
            results_xml=str(build_dir / "results.xml"),
            extra_env={"MHN_BUILD": build, "PYTHONPATH": os.pathsep.join(search)},
        )
        failures = [case.get("name") for case in ElementTree.parse(results).getroot().iter("testcase")
                    if case.find("failure") is not None or case.find("error") is not None]
        assert not failures, f"failed on the {build} build: {failures}"
