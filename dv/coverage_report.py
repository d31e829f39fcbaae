#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

os.environ["MHN_COVERAGE"] = "1"
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
COV_DIR = run_tests.SIM_DIR
MERGED = COV_DIR / "merged.dat"
REPORT = COV_DIR / "coverage.txt"
DOC = ROOT / "doc" / "microarchitecture.rst"
TARGET = 90.0

# mhn_slice.sv holds only instances and continuous assignments, which carry
# no line or branch point in Verilator
NO_POINTS = {"top"}

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def unit_of(path):
    """rtl/<unit>/ folder of a design file, or None for files left out."""
    parts = Path(path).parts
    if len(parts) != 3 or parts[0] != "rtl":
        return None
    name = parts[2]
    if parts[1] == "macros" or name.endswith("_chk.sv") or name.endswith("_pkg.sv"):
        return None
    return parts[1]


def parse(path):
    points = []
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError(f"{path}:{number}: unparsed field")
            fields[key] = value
        for key in ("f", "l", "n", "t", "o"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: no '{key}' field")
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def span(text, first):
    """Source lines of a point, from its S field (for example 5-6,10)."""
    if not text:
        return [first]
    result = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        result.extend(range(int(low), int(high or low) + 1))
    return result


def test_files(cases):
    """Coverage file of every case; a case without one, or with one older
    than its model, is named instead."""
    files, missing = [], []
    for case in cases:
        folder = run_tests.run_folder(case)
        data = folder / "coverage.dat"
        model = run_tests.model_folder(run_tests.model_key(case)) / case.toplevel
        if not (folder / "results.xml").exists() or not data.exists():
            missing.append(f"{case.full_name}: no coverage file")
        elif not model.exists():
            missing.append(f"{case.full_name}: no model at {model.relative_to(ROOT)}")
        elif data.stat().st_mtime < model.stat().st_mtime:
            missing.append(f"{case.full_name}: coverage file older than its model")
        else:
            files.append(data)
    return files, missing


def verification_section():
    text = DOC.read_text() if DOC.exists() else ""
    start = text.find("\nVerification\n")
    return text[start:] if start >= 0 else ""


def documented_names():
    """Cover points listed as not reached in the verification section."""
    rows = re.findall(r"\* - ``(c_\w+)``\s*\n\s+- (?:Unreachable|Not yet tested)", verification_section())
    return set(rows)


BLOCK_ROW = re.compile(r"\* - ``(rtl/[\w/]+\.sv)``,? lines? ([\d, -]+?)\s*\n\s+- (Unreachable|Not yet tested)")


def listed_blocks():
    """Blocks of the verification section, as {(file, line): unreachable}."""
    blocks = {}
    for path, lines, status in BLOCK_ROW.findall(verification_section()):
        for source_line in span(lines.replace(" ", ""), 0):
            blocks[(path, source_line)] = status == "Unreachable"
    return blocks


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage that make test left and report it per unit.")
    run_tests.selection_arguments(parser)
    args = parser.parse_args()
    builds = [b for b in args.builds.split(",") if b]

    cases = run_tests.select(builds, args.tests, args.exclude, args.seeds, args.first_seed)
    if not cases:
        print("error: no test selected")
        return 1
    files, missing = test_files(cases)
    for name in missing:
        print(f"error: {name}")
    if not files:
        print("error: no coverage data at all")
        return 1

    # every file is read once on its own, so a broken one is named
    for path in files:
        parse(path)
    listing = COV_DIR / "merged.list"
    listing.write_text("".join(f"{path}\n" for path in files))
    merge = subprocess.run(
        ["sh", "-c", f'xargs verilator_coverage --write "{MERGED}" < "{listing}"'],
        capture_output=True, text=True,
    )
    if merge.returncode != 0 or not MERGED.exists():
        print(f"error: verilator_coverage failed: {merge.stderr.strip()}")
        return 1
    points = parse(MERGED)

    # instances of one point are added up, by file, line, column and kind
    merged = defaultdict(int)
    spans = {}
    covers = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "user":
            # a cover point inside a generate loop is counted per index
            tail = fields.get("h", "").partition("_chk")[2]
            name = fields["o"] + "".join(f"[{i}]" for i in re.findall(r"\[(\d+)\]", tail))
            covers[(fields["f"], int(fields["l"]), name)] += count
            continue
        if unit_of(fields["f"]) is None:
            continue
        key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["o"])
        merged[key] += count
        spans[key] = span(fields.get("S", ""), int(fields["l"]))

    units = sorted({p.parent.name for p in (ROOT / "rtl").glob("*/*.sv") if unit_of(p.relative_to(ROOT))})
    blocks = listed_blocks()
    line_hits = defaultdict(lambda: True)
    branch = defaultdict(lambda: [0, 0])
    excluded = defaultdict(int)
    unreached, wrongly_excluded = [], []
    for key, count in merged.items():
        path, line, column, kind = key
        unit = unit_of(path)
        # a point is excluded when its own line is in a block listed as unreachable
        if blocks.get((path, line)):
            excluded[unit] += 1
            if count:
                wrongly_excluded.append(f"{path}:{line}:{column} {kind} reached {count} times")
            continue
        for source_line in spans[key]:
            line_hits[(unit, path, source_line)] &= count > 0
        if kind in BRANCH_KINDS:
            branch[unit][1] += 1
            branch[unit][0] += count > 0
        if count == 0:
            listed = (path, line) in blocks
            unreached.append(f"{path}:{line}:{column} {kind}{'' if listed else '  not listed'}")
    line = defaultdict(lambda: [0, 0])
    for (unit, _, _), hit in line_hits.items():
        line[unit][1] += 1
        line[unit][0] += hit

    out = []
    failed = bool(missing)
    out.append(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    for unit in units:
        if unit in NO_POINTS:
            empty = not line[unit][1] and not branch[unit][1]
            out.append(f"{unit:<10} {'no point in its files' if empty else 'has points, expected none'}")
            failed |= not empty
            continue
        if not line[unit][1] or not branch[unit][1]:
            out.append(f"{unit:<10} no data")
            failed = True
            continue
        line_pct = 100.0 * line[unit][0] / line[unit][1]
        branch_pct = 100.0 * branch[unit][0] / branch[unit][1]
        below = line_pct < TARGET or branch_pct < TARGET
        failed |= below
        out.append(
            f"{unit:<10} {line[unit][0]:>7}/{line[unit][1]:<7} {line_pct:>6.1f} "
            f"{branch[unit][0]:>7}/{branch[unit][1]:<7} {branch_pct:>6.1f} {excluded[unit]:>9}"
            f"{'  below target' if below else ''}"
        )

    out.append("")
    out.append("cover points")
    documented = documented_names()
    if not covers:
        out.append("no cover point")
        failed = True
    for (path, line_number, name), count in sorted(covers.items()):
        note = ""
        if count == 0:
            listed = name.partition("[")[0] in documented
            note = "  listed" if listed else "  not reached and not listed"
            failed |= not listed
        out.append(f"{count:>10} {name} {path}:{line_number}{note}")

    out.append("")
    out.append(f"unreached points: {len(unreached)}, {sum(1 for u in unreached if u.endswith('not listed'))} not listed")
    out.extend(sorted(unreached))
    failed |= any(u.endswith("not listed") for u in unreached)
    if wrongly_excluded:
        out.append("")
        out.append("reached points in blocks listed as unreachable")
        out.extend(sorted(wrongly_excluded))
        failed = True
    out.append("")
    out.append(f"{len(files)} coverage files, {len(missing)} tests without coverage data")
    REPORT.write_text("\n".join(out) + "\n")

    shown = out[: out.index("") + 1] + [o for o in out if o.startswith("unreached points")]
    shown += [o for o in out if o.endswith("not listed") and o not in shown]
    if wrongly_excluded:
        shown += ["reached points in blocks listed as unreachable"] + sorted(wrongly_excluded)
    print("\n".join(shown))
    print(f"{len(covers)} cover points, {sum(1 for c in covers.values() if c == 0)} at zero; full list in {REPORT.relative_to(ROOT)}")
    print("coverage FAIL" if failed else "coverage PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, UnicodeDecodeError, ValueError) as error:
        print(f"error: {error}")
        sys.exit(1)
