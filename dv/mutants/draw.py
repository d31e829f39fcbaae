#!/usr/bin/env python3
import argparse
import csv
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
SEED = "morganite-hn mutants"
COUNT = 30
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "waiver"]
BANNER = "# deliberate test bugs, each applied by run.py to a copy of rtl/, never to rtl/ itself\n"

# a unit with its own testbench runs it whole, the others a top-level test
TESTS = {
    "atomic": "atomic/test_atomic.*",
    "backinv": "backinv/test_backinv.*",
    "filter": "filter/test_filter.*",
    "ingress": "ingress/test_ingress.*",
    "io": "io/test_io.*",
    "memory": "memory/test_memory.*",
    "regs": "regs/test_regs.*",
    "trace": "trace/test_trace.*",
    "tracker": "tracker/test_tracker.*",
    "databuf": "databuf/test_databuf.*",
    "snoop": "test_readshared.*",
    "top": "test_readshared.*",
}

# shared cells go to the narrowest testbench whose top contains them
COMMON_TESTS = {
    "mhn_fifo.sv": "io/test_io.*",
    "mhn_rr_arbiter.sv": "tracker/test_tracker.*",
    "mhn_secded_enc.sv": "filter/test_filter.*",
    "mhn_secded_dec.sv": "filter/test_filter.*",
    "mhn_ram_sp.sv": "trace/test_trace.*",
    "mhn_ram_1r1w.sv": "tracker/test_tracker.*",
    "mhn_reset_sync.sv": "test_smoke.*",
}

CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "flag", "flags", "count", "cnt", "ptr", "pointer",
    "head", "tail", "enable", "en", "grant", "gnt",
}

SKIP_START = re.compile(
    r"^(end\b|begin\b|else\b\s*(begin)?\s*$|end\s+else\s+begin|module\b|endmodule|import\b|function\b|endfunction"
    r"|task\b|endtask|always_ff\b|always_comb\b|always_latch\b|for\s*\(|case\b|casez\b|unique\b|priority\b"
    r"|endcase|endgenerate|generate\b|initial\b|default\s*:\s*(begin)?\s*$|`|\.|\)"
    r"|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|localparam\b|parameter\b|typedef\b|input\b|output\b"
    r"|inout\b|genvar\b|automatic\b|static\b|struct\b|enum\b|\w+_t\b|\w+::\w+_t\b)"
)
SKIP_ANY = re.compile(r"rst_n|\$(display|error|fatal|warning|info)|\bassert\b|\bassume\b|\bcover\b")
ASSIGNMENT = re.compile(r"(?<![=!<>])(<=|[-+|&^]?=)(?!=)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
OPEN, CLOSE = "([{", ")]}"


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def region(code):
    """Span of the expression that faults may touch: an if condition, or the
    right-hand side of an assignment or return, or a whole continuation line."""
    match = CONDITION.match(code)
    if match:
        end = closing(code, match.end() - 1)
        return (match.end(), end) if end else None
    if code.startswith("return "):
        return len("return "), len(code)
    match = ASSIGNMENT.search(code)
    if match and depth_at(code, match.start()) == 0:
        return match.end(), len(code)
    return 0, len(code)


def depth_at(code, position):
    depth = 0
    for char in code[:position]:
        depth += (char in OPEN) - (char in CLOSE)
    return depth


def closing(code, start):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] in OPEN) - (code[index] in CLOSE)
        if depth == 0:
            return index
    return None


def operand_end(code, start, stops, limit):
    """First index after start where the operand ends at its own depth."""
    depth = 0
    index = start
    while index < limit:
        char = code[index]
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and (char in ";," or any(code.startswith(stop, index) for stop in stops)):
            return index
        index += 1
    return limit


def substitute(pattern, replace):
    def operator(code, span):
        match = re.compile(pattern).search(code, *span)
        if not match:
            return None
        return code[: match.start()] + match.expand(replace) + code[match.end():]
    return operator


def invert_condition(code, span):
    start, end = span
    if CONDITION.match(code):
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    question = ternary(code, span)
    if question:
        condition_start = question[0]
        return code[:condition_start] + "!(" + code[condition_start:question[1]].strip() + ") " + code[question[1]:]
    return None


def ternary(code, span):
    """Condition start, '?', ':' and end of a ternary inside span."""
    start, end = span
    question = code.find("?", start, end)
    if question < 0:
        return None
    depth = depth_at(code, question) - depth_at(code, start)
    condition_start = start
    level = 0
    for index in range(question - 1, start - 1, -1):
        char = code[index]
        if char in CLOSE:
            level += 1
        elif char in OPEN:
            if level == 0:
                condition_start = index + 1
                break
            level -= 1
        elif level == 0 and char in ",?:":
            condition_start = index + 1
            break
    colon = None
    level = 0
    nested = 0
    for index in range(question + 1, end):
        char = code[index]
        if char in OPEN:
            level += 1
        elif char in CLOSE:
            level -= 1
            if level < 0:
                return None
        elif level == 0 and char == "?":
            nested += 1
        elif level == 0 and char == ":" and code[index - 1] != ":" and code[index + 1:index + 2] != ":":
            if nested == 0:
                colon = index
                break
            nested -= 1
    if colon is None or depth < 0:
        return None
    tail = operand_end(code, colon + 1, (), end)
    while condition_start < question and code[condition_start] == " ":
        condition_start += 1
    return condition_start, question, colon, tail


def swap_ternary(code, span):
    parts = ternary(code, span)
    if not parts:
        return None
    _, question, colon, tail = parts
    first = code[question + 1:colon].strip()
    second = code[colon + 1:tail].strip()
    if not first or not second or first == second:
        return None
    return code[:question + 1] + " " + second + " : " + first + code[tail:]


def drop_or_term(code, span):
    match = re.compile(r"\|\||(?<=[\w)\]}'] )\|(?![|=])").search(code, *span)
    if not match:
        return None
    stops = ("||", "?", ":") if match.group() == "||" else ("||", "&&", "|", "?", ":")
    index = match.end()
    while index < span[1] and code[index] == " ":
        index += 1
    end = operand_end(code, index, stops, span[1])
    if end == index:
        return None
    before = code[:match.start()].rstrip()
    if not before or before.endswith(("(", "=", "{", ",")):
        return None
    rest = code[end:]
    return before + ("" if rest[:1] in ("", ")", "]", "}", ";", ",") else " ") + rest


def invert_value(code, span):
    start, end = span
    if CONDITION.match(code) or not code.endswith(";"):
        return None
    expression = code[start:end - 1].strip()
    if not expression or start == 0 or expression.startswith("'{"):
        return None
    if re.fullmatch(r"(\d*'[bdh]?)?[0-9a-fA-F]+", expression):
        return None
    return code[:start] + " ~(" + expression + ");"


def swap_and_or(code, span):
    match = re.compile(r"&&|\|\|").search(code, *span)
    if not match:
        return None
    swapped = "||" if match.group() == "&&" else "&&"
    return code[:match.start()] + swapped + code[match.end():]


# fixed operator list, in this order
OPERATORS = [
    ("invert condition", invert_condition),
    ("swap && and ||", swap_and_or),
    ("== to !=", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", substitute(r"!=(?!=)", "==")),
    ("< to <=", substitute(r"(?<![<>=!])<(?![<=])", "<=")),
    ("<= to <", substitute(r"(?<![<>=!])<=(?!=)", "<")),
    ("> to >=", substitute(r"(?<![<>=!-])>(?![>=])", ">=")),
    (">= to >", substitute(r"(?<![<>=!])>=(?!=)", ">")),
    ("+1 to -1", substitute(r"\+(\s*)(1'b1|1'd1|'d1|1)\b", r"-\1\2")),
    ("-1 to +1", substitute(r"(?<![\w'])-(\s*)(1'b1|1'd1|'d1|1)\b", r"+\1\2")),
    ("drop OR term", drop_or_term),
    ("constant 0 to 1", substitute(r"(1'b|(?<![\w'])')0\b", r"\g<1>1")),
    ("constant 1 to 0", substitute(r"(1'b|(?<![\w'])')1\b", r"\g<1>0")),
    ("swap ternary operands", swap_ternary),
    ("& to |", substitute(r"(?<=[\w)\]}'] )&(?![&=])", "|")),
    ("| to &", substitute(r"(?<=[\w)\]}'] )\|(?![|=])", "&")),
    ("invert value", invert_value),
]


def mutations(code):
    span = region(code)
    if not span:
        return {}
    found = {}
    for name, operator in OPERATORS:
        new = operator(code, span)
        if new and new != code:
            found[name] = new
    return found


def is_control(code):
    if CONDITION.match(code):
        return True
    words = re.findall(r"[A-Za-z_]\w*", code)
    return any(part.lower() in CONTROL_WORDS for word in words for part in word.split("_"))


def candidates(exclude):
    rows = []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        unit = path.parent.name
        if unit == "macros" or path.name.endswith(("_chk.sv", "_pkg.sv")):
            continue
        lines = path.read_text().splitlines()
        codes = [code_part(line).strip() for line in lines]
        in_header = in_comment = False
        for number, code in enumerate(codes, 1):
            if in_comment:
                in_comment = "*/" not in code
                continue
            if code.startswith("/*"):
                in_comment = "*/" not in code
                continue
            if code.startswith("module"):
                in_header = True
            if in_header:
                in_header = not code.endswith(");")
                continue
            if not code or SKIP_START.match(code) or SKIP_ANY.search(code):
                continue
            if codes.count(code) != 1:
                continue
            relative = str(path.relative_to(ROOT))
            if (relative, code) in exclude:
                continue
            found = mutations(code)
            if found:
                kind = "control" if is_control(code) else "data"
                rows.append((unit, relative, number, kind, lines[number - 1].strip(), code, found))
    return rows


def random_source(label):
    stream = b"".join(hashlib.sha256(f"{SEED}/{label}/{block}".encode()).digest() for block in range(2048))
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuf(items, count, label):
    source = random_source(label)
    try:
        text = "".join(f"{index}\n" for index in range(len(items)))
        chosen = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input=text, capture_output=True, text=True, check=True,
        ).stdout.split()
    finally:
        Path(source).unlink()
    return [items[int(index)] for index in chosen]


def apportion(weights, total):
    """Largest remainder split of total over the keys of weights."""
    whole = sum(weights.values())
    shares = {key: total * weight / whole for key, weight in weights.items()}
    counts = {key: int(share) for key, share in shares.items()}
    for key in sorted(shares, key=lambda key: (counts[key] - shares[key], key))[: total - sum(counts.values())]:
        counts[key] += 1
    return counts


def test_for(unit, relative):
    if unit == "common":
        return COMMON_TESTS[Path(relative).name]
    return TESTS[unit]


def draw(control, data, label, exclude, unit=None):
    pool = [row for row in candidates(exclude) if unit is None or row[0] == unit]
    picked = []
    for kind, total in (("control", control), ("data", data)):
        if not total:
            continue
        weights = {}
        for row in pool:
            if row[3] == kind:
                weights[row[0]] = weights.get(row[0], 0) + 1
        for unit, number in apportion(weights, total).items():
            lines = [row for row in pool if row[0] == unit and row[3] == kind]
            picked += shuf(lines, number, f"{label}/{kind}/{unit}")
    picked.sort(key=lambda row: (row[0], row[1], row[2]))

    rows = []
    for unit, relative, number, kind, old, code, found in picked:
        # invert value is kept for lines that no other operator fits
        names = sorted(name for name in found if name != "invert value") or ["invert value"]
        operator = shuf(names, 1, f"{label}/{relative}/{number}")[0]
        new = old.replace(code, found[operator], 1)
        rows.append({
            "unit": unit, "file": relative, "line": number, "kind": kind, "operator": operator,
            "old": old, "new": new, "test": test_for(unit, relative), "status": "drawn", "waiver": "",
        })
    return rows


def read_table(path):
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        handle.write(BANNER)
        writer = csv.DictWriter(handle, COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant lines and their faults.")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--units", default="", help="comma-separated units that each get --add rows of their own")
    args = parser.parse_args()

    # the first draw is kept, later draws only add rows
    if TABLE.exists():
        if not args.add:
            parser.error(f"{TABLE.name} exists, so only --add may draw more rows")
        rows = read_table(TABLE)
    else:
        rows = []

    # ids are never reused, so a row that left the table keeps its number
    last = max((int(row["id"][1:]) for row in rows), default=0)
    # added rows restore the even split of control and data
    count = args.add or COUNT
    exclude = {(row["file"], code_part(row["old"]).strip()) for row in rows}
    if args.units:
        if not args.add:
            parser.error("--units needs --add")
        added = []
        for unit in args.units.split(","):
            own = [row for row in rows if row["unit"] == unit]
            held = sum(row["kind"] == "control" for row in own)
            control = min(count, max(0, (len(own) + count + 1) // 2 - held))
            # a unit with few control lines takes data rows instead
            available = sum(row[0] == unit and row[3] == "control" for row in candidates(exclude))
            control = min(control, available)
            added += draw(control, count - control, f"after{last}/{unit}", exclude, unit)
    else:
        held = sum(row["kind"] == "control" for row in rows)
        control = min(count, max(0, (len(rows) + count + 1) // 2 - held))
        added = draw(control, count - control, f"after{last}" if rows else "first", exclude)
    for number, row in enumerate(added, last + 1):
        row["id"] = f"M{number:02d}"
        rows.append(row)
    write_table(TABLE, rows)
    print(f"{len(added)} rows drawn, {len(rows)} in {TABLE.name}")


if __name__ == "__main__":
    main()
