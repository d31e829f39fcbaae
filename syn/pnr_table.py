#!/usr/bin/env python3
"""Prints the routed result of each unit laid out by make pnr."""
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CORNERS = ("WC", "BC")
TIMING = {
    "setup": re.compile(r"^worst slack max (-?[\d.]+)$", re.M),
    "hold": re.compile(r"^worst slack min (-?[\d.]+)$", re.M),
    "setup_tns": re.compile(r"^tns max (-?[\d.]+)$", re.M),
    "hold_tns": re.compile(r"^tns min (-?[\d.]+)$", re.M),
}


def flow_make(*targets):
    command = ["make", "-s", "--no-print-directory", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={ROOT}/syn/config.mk", "BUILD=small", *targets]
    return subprocess.run(command, check=True, capture_output=True, text=True).stdout


def corner_libs():
    libs = {}
    for line in flow_make(*(f"print-{corner}_LIB_FILES" for corner in CORNERS)).splitlines():
        name, _, value = line.partition(": ")
        libs[name.removesuffix("_LIB_FILES")] = value
    return libs


def metrics(path, keys):
    values = json.loads(path.read_text())
    missing = [key for key in keys if key not in values]
    if missing:
        raise ValueError(f"{path.name} lacks {', '.join(missing)}")
    return [values[key] for key in keys]


# slacks of the routed netlist with its parasitics, one corner at a time
def corner_timing(unit, results, libs):
    environment = dict(os.environ, LIB_FILES=libs, RESULTS_DIR=str(results), DESIGN_NAME=unit)
    output = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(ROOT / "syn" / "pnr_timing.tcl")],
                            env=environment, capture_output=True, text=True).stdout
    found = {name: pattern.findall(output) for name, pattern in TIMING.items()}
    if any(len(values) != 1 for values in found.values()):
        raise ValueError(f"sta on {results.name} printed no complete timing summary")
    return {name: float(values[0]) for name, values in found.items()}


def unit_row(unit, libs):
    base = Path("asap7") / unit / "base"
    work = ROOT / "build" / "pnr" / unit
    logs, reports, results = (work / kind / base for kind in ("logs", "reports", "results"))
    for path in (logs / "6_report.json", logs / "5_2_route.json", reports / "6_finish.rpt",
                 results / "6_final.v", results / "6_final.spef", results / "6_final.sdc"):
        if not path.is_file():
            raise ValueError(f"{path.relative_to(ROOT)} is missing")
    die, core, utilization, power = metrics(logs / "6_report.json", (
        "finish__design__die__area", "finish__design__core__area",
        "finish__design__instance__utilization", "finish__power__total"))
    drc, antenna = metrics(logs / "5_2_route.json", (
        "detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"))
    timing = {corner: corner_timing(unit, results, libs[corner]) for corner in CORNERS}
    tns = sum(t["setup_tns"] + t["hold_tns"] for t in timing.values())
    return [unit, f"{die:,.0f}", f"{core:,.0f}", f"{100 * utilization:.1f}",
            *(f"{timing[corner][kind]:.1f}" for corner in CORNERS for kind in ("setup", "hold")),
            f"{tns:.1f}", str(drc), str(antenna), f"{1000 * power:.2f}"]


def main(units):
    header = ["module", "die_um2", "core_um2", "util_%", "wc_setup_ps", "wc_hold_ps", "bc_setup_ps",
              "bc_hold_ps", "tns_ps", "drc", "antenna", "power_mw"]
    libs = corner_libs()
    rows, errors = [header], []
    for unit in units:
        try:
            rows.append(unit_row(unit, libs))
        except (ValueError, OSError, subprocess.CalledProcessError) as error:
            errors.append(f"error: {unit}: {error}")
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for error in errors:
        print(error, file=sys.stderr)
    return 1 if errors or len(rows) == 1 else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
