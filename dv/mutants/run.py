#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
WORK = ROOT / "build" / "mutants"
TABLE = HERE / "table.csv"
DUE = HERE / "due.txt"
MAX_WAIVED = 2
WALL_LIMIT = "wall-clock limit reached"
RESULT = re.compile(r"^(PASS|FAIL|KNOWN FAIL|SKIP)\S*\s+(?:\(listed as known issue\)\s+)?default/(\S+)/s\d+ ([\d.]+) s(.*)$")


def read_table():
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_statuses(statuses):
    lines = TABLE.read_text().splitlines(keepends=True)
    banner = [line for line in lines if line.startswith("#")]
    rows = read_table()
    for row in rows:
        row["status"] = statuses.get(row["id"], row["status"])
    with TABLE.open("w", newline="") as handle:
        handle.writelines(banner)
        writer = csv.DictWriter(handle, list(rows[0]), lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(destination):
    """rtl/ and dv/ are copied, since the runner finds the RTL next to
    itself; the rest of the checkout is linked for the tests that read it."""
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", destination / "rtl")
    shutil.copytree(ROOT / "dv", destination / "dv", ignore=shutil.ignore_patterns("mutants", "__pycache__"))
    for entry in ROOT.iterdir():
        if entry.name not in ("rtl", "dv", "build") and not entry.name.startswith("."):
            (destination / entry.name).symlink_to(entry)


def apply(row, tree):
    """Replace the row's line, found by its text; the nearest match to the
    recorded line number wins if the text occurs more than once."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda index: abs(index + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_tests(tree, pattern, jobs, timeout):
    command = [sys.executable, "dv/run_tests.py", "--builds", "default", "--tests", pattern, "--jobs", str(jobs)]
    log = tree / "run.log"
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # the runner forks simulators, so its whole session goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\n{WALL_LIMIT}\n")
    return outcome(tree)


def elapsed_times(tree):
    times = {}
    for line in (tree / "run.log").read_text(errors="replace").splitlines():
        match = RESULT.match(line)
        if match:
            times[match.group(2)] = float(match.group(3))
    return times


def outcome(tree):
    """State of the run and, per test name, True when it passed and None
    when it gave no result without an assertion (a time-out or a crash)."""
    output = (tree / "run.log").read_text(errors="replace")
    if WALL_LIMIT in output:
        return "timeout", {}
    if "BUILD FAILED" in output:
        return "no-build", {}
    verdicts = {}
    for line in output.splitlines():
        match = RESULT.match(line)
        if not match:
            continue
        label, name, _, note = match.groups()
        if label == "PASS":
            verdicts[name] = True
        elif "no results" in note and not assertion_fired(tree, name):
            verdicts[name] = None
        elif label != "SKIP":
            verdicts[name] = False
    return "ran", verdicts


def assertion_fired(tree, name):
    logs = (tree / "build" / "sim" / "default" / "run").glob(f"{name}.s*/sim.log")
    return any("%Error" in log.read_text(errors="replace") for log in logs)


def classify(outcome, baseline):
    state, verdicts = outcome
    if state != "ran":
        return state
    base_state, base_verdicts = baseline
    passing = [name for name, verdict in base_verdicts.items() if verdict]
    if base_state != "ran" or not passing:
        return "baseline fails"
    killers = [name for name in passing if verdicts.get(name) is False]
    if killers:
        return f"killed by {','.join(killers)}"
    if any(verdicts.get(name) is None for name in passing):
        return "timeout"
    return "survived"


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant of the table to a copy of rtl/ and run its test.")
    parser.add_argument("--ids", default="", help="comma-separated row ids (default: rows of the due units)")
    parser.add_argument("--all", action="store_true", help="every row, due or not")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "0")) or len(os.sched_getaffinity(0)),
                        help="mutants at once")
    parser.add_argument("--sims", type=int, default=1, help="simulators per mutant")
    parser.add_argument("--tests", default="", help="glob run against every selected row instead of its own test, "
                        "to find the tests that kill it")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--record", action="store_true", help="write the outcomes to the status column")
    parser.add_argument("--work", default=str(WORK), help="folder of the copies")
    args = parser.parse_args()
    work = Path(args.work).resolve()

    rows = read_table()
    waived = [row for row in rows if row["waiver"].strip()]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} waived rows, at most {MAX_WAIVED} allowed")
        print("0 passed, 1 failed")
        return 1

    due = {line.split()[0] for line in DUE.read_text().splitlines() if line.strip() and not line.startswith("#")}
    if args.ids:
        chosen = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in chosen]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in due]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    if args.tests:
        for row in rows:
            row["test"] = args.tests

    # every model goes through one compiler cache, so a mutant recompiles only the C++ its line changes
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

    # an unmutated copy runs alongside, since only tests that pass on it can kill
    started = time.monotonic()
    base_tree = work / "base"
    copy_tree(base_tree)
    patterns = sorted({pattern for row in rows for pattern in row["test"].split(",")})
    trees = {}
    statuses = {}
    for row in rows:
        tree = work / row["id"]
        copy_tree(tree)
        if apply(row, tree):
            trees[row["id"]] = tree
        else:
            statuses[row["id"]] = "line gone"

    # mutants of the whole slice build longest, so they start first
    order = sorted((row for row in rows if row["id"] in trees), key=lambda row: "/" in row["test"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline_future = pool.submit(run_tests, base_tree, ",".join(patterns), args.jobs, 2 * args.timeout)
        futures = {
            pool.submit(run_tests, trees[row["id"]], row["test"], args.sims, args.timeout): row
            for row in order
        }
        baseline_state, baseline_verdicts = baseline_future.result()
        base_times = elapsed_times(base_tree)
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            baseline = (baseline_state, {
                name: verdict for name, verdict in baseline_verdicts.items()
                if any(fnmatch.fnmatch(name, pattern) for pattern in row["test"].split(","))
            })
            statuses[row["id"]] = classify(future.result(), baseline)
            if statuses[row["id"]].startswith("killed by "):
                killers = statuses[row["id"]][len("killed by "):].split(",")
                killers.sort(key=lambda name: base_times.get(name, 0.0))
                print(f"{row['id']} killers, shortest first: "
                      + ", ".join(f"{name} {base_times.get(name, 0.0):.1f} s" for name in killers), flush=True)

    return report(statuses, args.record and not args.tests, started)


def listed_survivors():
    path = Path(__file__).with_name("survivors.txt")
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}


def report(statuses, record, started):
    passed = failed = 0
    listed = listed_survivors()
    known = []
    for row in read_table():
        if row["id"] not in statuses:
            continue
        status, _, killer = statuses[row["id"]].partition(" by ")
        killer = killer.split(",")[0]
        statuses[row["id"]] = status
        waived = status == "survived" and bool(row["waiver"].strip())
        # a listed survivor waits for its test and is reported, not counted
        if status == "survived" and not waived and row["id"] in listed:
            known.append(row["id"])
            print(f"{'KNOWN SURVIVOR':<14} {row['id']} {row['file']}:{row['line']} {row['operator']} ({row['test']})",
                  flush=True)
            continue
        ok = status == "killed" or waived
        passed += ok
        failed += not ok
        label = "WAIVED" if waived else status.upper()
        detail = f" by {killer}" if killer else f" ({row['test']})"
        print(f"{label:<14} {row['id']} {row['file']}:{row['line']} {row['operator']}{detail}", flush=True)

    if record:
        write_statuses(statuses)
    print(f"wall time {time.monotonic() - started:.0f} s")
    if known:
        print(f"listed survivors: {', '.join(known)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
