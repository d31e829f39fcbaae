import os
import resource
import shutil
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
SEED = 4242


def stop(message):
    print(f"gls: {message}", file=sys.stderr)
    sys.exit(1)


def peak_gb():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20


def sources(netlist):
    if not netlist.is_file() or netlist.stat().st_size == 0:
        stop(f"no netlist at {netlist}, run make synth-small first")
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        stop("FLOW_HOME is not set, the ASAP7 cell models are found through it")
    cell_dir = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(cell_dir.glob("*RVT*.v"))
    if not cells or not (cell_dir / "empty.v").is_file():
        stop(f"ASAP7 cell models (*RVT*.v, empty.v) not found in {cell_dir}")
    macros = [ROOT / line.strip() for line in (ROOT / "rtl" / "macros" / "sim.f").read_text().splitlines()
              if line.strip()]
    missing = [str(path) for path in macros if not path.is_file()]
    if missing:
        stop(f"macro models missing: {', '.join(missing)}")
    return [netlist, *macros, *cells, cell_dir / "empty.v"]


def main():
    netlist = Path(sys.argv[1] if len(sys.argv) > 1 else
                   ROOT / "build/syn/small/results/asap7/mhn_slice_small/base/1_2_yosys.v").resolve()
    files = sources(netlist)
    build_dir = ROOT / "build" / "gls" / netlist.stem
    log_dir = build_dir.relative_to(ROOT)
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            stop(f"{tool} not found on PATH")

    # compile the netlist
    runner = get_runner("icarus")
    started = time.monotonic()
    try:
        runner.build(
            sources=files,
            hdl_toplevel="mhn_slice",
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=build_dir / "build.log",
        )
    except (RuntimeError, SystemExit) as error:
        stop(f"the netlist did not compile: {error} (log: {log_dir}/build.log)")
    built = time.monotonic() - started
    build_peak = peak_gb()
    print(f"gls: compiled {netlist.name} in {built:.0f} s, peak {build_peak:.1f} GB", flush=True)

    # run the netlist test
    sys.path[:0] = [str(HERE), str(ROOT / "dv")]
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    started = time.monotonic()
    try:
        runner.test(
            test_module="test_gls",
            hdl_toplevel="mhn_slice",
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=build_dir,
            seed=SEED,
            results_xml=str(results),
            log_file=build_dir / "sim.log",
            extra_env={"MHN_BUILD": "small"},
        )
    except (RuntimeError, SystemExit):
        pass
    ran = time.monotonic() - started

    # read the verdict
    if not results.exists():
        stop(f"the simulation left no results (log: {log_dir}/sim.log)")
    verdicts = [all(case.find(tag) is None for tag in ("failure", "error", "skipped"))
                for case in ElementTree.parse(results).getroot().iter("testcase")]
    print(f"gls: simulated in {ran:.0f} s, peak {max(build_peak, peak_gb()):.1f} GB", flush=True)
    if not verdicts or not all(verdicts):
        stop(f"the netlist test failed (log: {log_dir}/sim.log)")
    print("gls: the netlist test passed")


if __name__ == "__main__":
    main()
