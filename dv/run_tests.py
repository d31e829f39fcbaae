import argparse
import ast
import concurrent.futures
import fnmatch
import multiprocessing
import os
import re
import resource
import shutil
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from dataclasses import dataclass
from pathlib import Path

from cocotb_tools.runner import Verilator, get_runner

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
SIM_DIR = ROOT / "build" / "sim"
COVERAGE = os.environ.get("MHN_COVERAGE", "0") == "1"
WAIVERS = ROOT / "rtl" / "lint_waivers.vlt"

BUILD_LISTS = {
    "default": "rtl/mhn_slice_sim.f",
    "small": "rtl/mhn_slice_small_sim.f",
}

# random initial state and assertions on, warnings left to make lint
VERILATOR_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]
PLUSARGS = ["+verilator+rand+reset+2"]

# make test: line and cover-point coverage, models kept apart from build/sim
if COVERAGE:
    SIM_DIR = ROOT / "build" / "cov"
    VERILATOR_ARGS += ["--coverage-line", "--coverage-user"]

# the slice's generated C++ takes minutes at the default -Os, and these
# levels build it several times faster for tests that are short
COMPILE_LEVELS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
DEFAULT_TIMEOUT = 900

# every top-level model shows the filter macros' arrays, which test_secded
# and test_ras_filter write, so one model per build serves all top-level tests
TOP_SOURCES = ["secded_macros.vlt"]


class TopPortsVerilator(Verilator):
    """Verilator runner that makes only the top module visible to cocotb.

    The stock runner passes --public-flat-rw, which keeps every internal net
    and slows the model down; tests of the slice see its ports only.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


@dataclass(frozen=True)
class TestCase:
    build: str
    toplevel: str
    directory: str
    module: str
    name: str
    seed: int
    timeout: int
    extra_sources: tuple = ()
    parameters: tuple = ()
    internals: bool = False
    unit: str = ""

    @property
    def short_name(self):
        prefix = f"{self.unit}/" if self.unit else ""
        return f"{prefix}{self.module}.{self.name}"

    @property
    def full_name(self):
        return f"{self.build}/{self.short_name}/s{self.seed}"


def module_constants(path):
    """Literal module-level settings and the names of the cocotb and pyuvm tests."""
    tree = ast.parse(path.read_text(), filename=str(path))
    constants, tests = {}, []
    for node in tree.body:
        if isinstance(node, ast.Assign) and len(node.targets) == 1 and isinstance(node.targets[0], ast.Name):
            try:
                constants[node.targets[0].id] = ast.literal_eval(node.value)
            except ValueError:
                pass
        if isinstance(node, (ast.FunctionDef, ast.AsyncFunctionDef, ast.ClassDef)):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                label = ast.unparse(target)
                if label in ("cocotb.test", "pyuvm.test", "test"):
                    name = node.name
                    if isinstance(decorator, ast.Call):
                        for keyword in decorator.keywords:
                            if keyword.arg == "name":
                                name = ast.literal_eval(keyword.value)
                    tests.append(name)
    return constants, tests


def seed_list(text):
    """Seeds given as a comma-separated list of numbers and ranges (1000-1039)."""
    seeds = []
    for part in text.split(","):
        low, _, high = part.strip().partition("-")
        if low:
            seeds.extend(range(int(low), int(high or low) + 1))
    return seeds


def discover(builds, seeds=None, first_seed=False):
    """Top-level tests in dv/tests run on every build; a unit's tests in
    dv/unit/<unit> run on the default build against mhn_<unit> and may see
    internal signals. A module can set TOPLEVEL, BUILDS, SEEDS, TIMEOUT,
    SOURCES, PARAMETERS and INTERNALS."""
    cases = []
    groups = [(path, "mhn_slice", ("default", "small"), False) for path in sorted((DV / "tests").glob("test_*.py"))]
    for path in sorted((DV / "unit").glob("*/test_*.py")):
        groups.append((path, f"mhn_{path.parent.name}", ("default",), True))
    for path, toplevel, default_builds, internals in groups:
        constants, tests = module_constants(path)
        toplevel = constants.get("TOPLEVEL", toplevel)
        sources = constants.get("SOURCES", [])
        if not internals:
            sources = sorted(set(sources) | set(TOP_SOURCES))
        sources = tuple(str((path.parent / source).resolve()) for source in sources)
        parameters = tuple(sorted(constants.get("PARAMETERS", {}).items()))
        for build in constants.get("BUILDS", default_builds):
            if build not in builds:
                continue
            for name in tests:
                fixed = constants.get("SEEDS", [zlib.crc32(f"{path.stem}.{name}".encode()) % 100000 + 1])
                if first_seed:
                    fixed = fixed[:1]
                else:
                    fixed = fixed + constants.get("EXTRA_SEEDS", {}).get(name, [])
                for seed in seeds or fixed:
                    cases.append(
                        TestCase(
                            build, toplevel, str(path.parent), path.stem, name, seed,
                            constants.get("TIMEOUT", DEFAULT_TIMEOUT), sources, parameters,
                            constants.get("INTERNALS", internals),
                            path.parent.name if internals else "",
                        )
                    )
    return cases


def matches(case, patterns):
    return any(
        fnmatch.fnmatch(case.full_name, p) or fnmatch.fnmatch(case.short_name, p) or p == case.module
        for p in patterns
    )


def select(builds, tests="", exclude="", seeds="", first_seed=False):
    """The cases of one run, as make test and make coverage both pick them."""
    cases = discover(builds, seed_list(seeds), first_seed)
    if tests:
        cases = [c for c in cases if matches(c, tests.split(","))]
    if exclude:
        cases = [c for c in cases if not matches(c, exclude.split(","))]
    return cases


def selection_arguments(parser):
    """The options that pick the cases, shared with the coverage report."""
    parser.add_argument("--builds", default=os.environ.get("BUILDS", "default,small"))
    parser.add_argument("--tests", default=os.environ.get("TESTS", ""), help="comma-separated glob patterns")
    parser.add_argument("--exclude", default=os.environ.get("EXCLUDE", ""), help="comma-separated glob patterns left out")
    parser.add_argument("--first-seed", action="store_true", default=os.environ.get("FIRST_SEED", "0") == "1",
                        help="only the first fixed seed of each test")
    parser.add_argument("--seeds", default=os.environ.get("SEEDS", ""),
                        help="seeds to run instead of each test's own, for example 1000-1039,77")


def model_key(case):
    return case.build, case.toplevel, case.extra_sources, case.parameters, case.internals


def model_name(key, waves):
    _, toplevel, sources, parameters, internals = key
    name = toplevel if internals else f"{toplevel}.ports"
    if sources or parameters:
        name += f".{zlib.crc32(repr((sources, parameters)).encode()):08x}"
    return name + (".waves" if waves else "")


def model_folder(key, waves=False):
    return SIM_DIR / key[0] / model_name(key, waves)


def run_folder(case):
    return SIM_DIR / case.build / "run" / f"{case.short_name}.s{case.seed}"


def build_model(key, waves):
    build, toplevel, sources, parameters, internals = key
    directory = model_folder(key, waves)
    directory.mkdir(parents=True, exist_ok=True)
    waiver = [str(WAIVERS)] if WAIVERS.exists() else []
    if internals:
        runner = get_runner("verilator")
    else:
        runner = TopPortsVerilator()
        public = directory / "public.vlt"
        text = f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n'
        if not public.exists() or public.read_text() != text:
            public.write_text(text)
        waiver.append(str(public))
    os.environ["MAKEFLAGS"] = COMPILE_LEVELS
    # the C++ of every model goes through ccache where it is installed, so
    # files that a rebuild or another model leaves unchanged are not compiled again
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
        os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    started = time.monotonic()
    try:
        runner.build(
            sources=list(sources),
            hdl_toplevel=toplevel,
            build_dir=directory,
            cwd=ROOT,
            build_args=VERILATOR_ARGS + waiver + ["-f", BUILD_LISTS[build]],
            parameters=dict(parameters),
            waves=waves,
            log_file=directory / "build.log",
        )
    except (RuntimeError, SystemExit) as error:
        return False, f"{error} (log: {(directory / 'build.log').relative_to(ROOT)})"
    return True, f"{time.monotonic() - started:.0f} s"


def run_case(case, waves):
    run_dir = run_folder(case)
    run_dir.mkdir(parents=True, exist_ok=True)
    results = run_dir / "results.xml"
    log = run_dir / "sim.log"
    results.unlink(missing_ok=True)
    (run_dir / "coverage.dat").unlink(missing_ok=True)

    # the simulator inherits the limit, so a hung model is killed
    used = int(resource.getrusage(resource.RUSAGE_SELF).ru_utime + resource.getrusage(resource.RUSAGE_SELF).ru_stime)
    # coverage counters slow the model down, so a coverage run allows twice the time
    limit = case.timeout * (2 if COVERAGE else 1)
    resource.setrlimit(resource.RLIMIT_CPU, (used + limit, resource.RLIM_INFINITY))

    sys.path[:] = [case.directory, str(DV)] + [p for p in sys.path if p not in (case.directory, str(DV))]
    os.environ["MHN_BUILD"] = case.build
    runner = get_runner("verilator")
    started = time.monotonic()
    try:
        runner.test(
            test_module=case.module,
            hdl_toplevel=case.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=model_folder(model_key(case), waves),
            test_dir=run_dir,
            test_filter=f"^{re.escape(case.module)}\\.{re.escape(case.name)}(/.*)?$",
            seed=case.seed,
            plusargs=PLUSARGS + [f"+verilator+seed+{case.seed}"],
            results_xml=str(results),
            log_file=log,
            waves=waves,
        )
    except (RuntimeError, SystemExit):
        pass
    elapsed = time.monotonic() - started
    return case, outcome(results, log), elapsed


def outcome(results, log):
    if not results.exists():
        return "FAIL", "no results (simulator crashed or was killed)"
    cases = ElementTree.parse(results).getroot().iter("testcase")
    verdicts = []
    for testcase in cases:
        if testcase.find("failure") is not None or testcase.find("error") is not None:
            verdicts.append("FAIL")
        elif testcase.find("skipped") is not None:
            verdicts.append("SKIP")
        else:
            verdicts.append("PASS")
    # a parametrized test reports one result per parameter set
    if not verdicts:
        return "FAIL", "the simulator ran no test"
    if "FAIL" in verdicts:
        return "FAIL", ""
    if all(verdict == "SKIP" for verdict in verdicts):
        return "SKIP", ""
    return "PASS", ""


def load_known_issues(path):
    issues = {}
    if not path.exists():
        return issues
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        issues[name] = reason.strip()
    return issues


def known_issue(case, issues):
    for pattern in issues:
        if fnmatch.fnmatch(case.full_name, pattern) or fnmatch.fnmatch(case.short_name, pattern):
            return pattern
    return None


def main():
    parser = argparse.ArgumentParser(description="Build the simulation models and run the cocotb tests.")
    selection_arguments(parser)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "0")) or len(os.sched_getaffinity(0)))
    parser.add_argument("--waves", action="store_true", default=os.environ.get("WAVES", "0") == "1")
    args = parser.parse_args()

    builds = [b for b in args.builds.split(",") if b]
    cases = select(builds, args.tests, args.exclude, args.seeds, args.first_seed)
    if not cases:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    issues = load_known_issues(DV / "known_issues.txt")
    failed_builds = {}
    # each build runs make -j4, so a few builds at once fill the machine
    keys = sorted({model_key(c) for c in cases})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 4)) as pool:
        for key, (ok, note) in zip(keys, pool.map(lambda key: build_model(key, args.waves), keys)):
            print(f"{'BUILT' if ok else 'BUILD FAILED'} {key[0]}/{model_name(key, args.waves)} {note}", flush=True)
            if not ok:
                failed_builds[key] = note

    counts = {"PASS": 0, "FAIL": 0, "SKIP": 0}
    known_failed, known_passed = [], []

    def record(case, verdict, note, elapsed, listed=True):
        issue = listed and known_issue(case, issues)
        label = verdict
        if issue and verdict == "FAIL":
            known_failed.append(case.full_name)
            label = "KNOWN FAIL"
        elif issue and verdict == "PASS":
            known_passed.append(case.full_name)
            counts["PASS"] += 1
            label = "PASS (listed as known issue)"
        else:
            counts[verdict] += 1
        detail = f" {note}" if note else ""
        print(f"{label:<6} {case.full_name} {elapsed:.1f} s{detail}", flush=True)

    runnable = []
    for case in cases:
        if model_key(case) in failed_builds:
            record(case, "FAIL", "model did not build", 0.0, listed=False)
        else:
            runnable.append(case)

    context = multiprocessing.get_context("fork")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs, mp_context=context) as pool:
        futures = [pool.submit(run_case, case, args.waves) for case in runnable]
        for future in concurrent.futures.as_completed(futures):
            case, (verdict, note), elapsed = future.result()
            if verdict == "FAIL" and not note:
                note = f"(log: {(run_folder(case) / 'sim.log').relative_to(ROOT)})"
            record(case, verdict, note, elapsed)

    if known_failed:
        print(f"known issues failed as listed: {len(known_failed)}")
    if known_passed:
        print(f"known issues that now pass: {', '.join(known_passed)}")
    summary = f"{counts['PASS']} passed, {counts['FAIL']} failed"
    if counts["SKIP"]:
        summary += f", {counts['SKIP']} skipped"
    print(summary)
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
