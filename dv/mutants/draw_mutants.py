#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.csv.

Lines are drawn once with shuf from a seed that is recorded in
dv/mutants/draws.txt. Each drawn line takes the first operator of OPERATORS
that matches it. Later draws only add rows: rows already in the table are kept
as they are, and a line already in the table is not drawn again.
"""
import argparse
import csv
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
DRAWS = ROOT / "dv" / "mutants" / "draws.txt"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
UNITS = ["rfa_ingress", "rfa_dedupe", "rfa_tracker", "rfa_cache", "rfa_alu", "rfa_coh",
         "rfa_sync", "rfa_resp", "rfa_err", "rfa_regs"]

# Fixed operator list, tried in this order on each drawn line.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("not_drop", r"!\s*(?=[A-Za-z_(])", ""),
    ("inv_drop", r"~\s*(?=[A-Za-z_(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("lt_to_le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt_to_ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("bitand_to_or", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor_to_and", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|ok|hit|pin|head|tail|ptr|count|credit|busy|full|empty|grant|sel|en)\b|_valid|_ready|_ok|_en\b|state")


# A wire declared with its assignment is faulted on the right-hand side only. An equals
# sign inside a trailing comment is no assignment.
WIRE_ASSIGN = re.compile(r"^(\s*wire\b(?:(?!//)[^=])*=)(?!=)(.*)$")


def faultable(text, wires):
    """The part of a line that operators may change, or None."""
    stripped = text.strip()
    if wires:
        match = WIRE_ASSIGN.match(text)
        if match:
            return match.group(2)
    if re.match(r"(module|input|output|localparam|parameter|wire|reg|integer|genvar|endmodule)\b", stripped):
        return None
    return text


def candidate_lines(path, ranges=None, wires=False):
    out = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if ranges and not any(first <= number <= last for first, last in ranges):
            continue
        stripped = text.strip()
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if faultable(text, wires) is None:
            continue
        # A fault in a loop header makes a loop that never ends, which hangs the
        # simulator at time zero (rows 8 and 14), so loop headers are not drawn.
        if re.match(r"for\s*\(", stripped):
            continue
        code = faultable(text, wires).split("//")[0]
        for name, pattern, new in OPERATORS:
            if re.search(pattern, code):
                out.append((number, text))
                break
    return out


def mutate(text, wires=False):
    tail = faultable(text, wires)
    head = text[: len(text) - len(tail)]
    code, sep, comment = tail.partition("//")
    for name, pattern, new in OPERATORS:
        if re.search(pattern, code):
            return name, head + re.sub(pattern, new, code, count=1) + sep + comment
    return None, None


def parse_file(item):
    name, _, spans = item.partition(":")
    ranges = []
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        ranges.append((int(first), int(last or first)))
    return name, ranges


def shuf(items, count, seed):
    lines = "\n".join(items) + "\n"
    source = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=lines, capture_output=True, text=True, check=True)
    return [line for line in source.stdout.splitlines() if line]


def unit_of(name):
    stem = Path(name).stem
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    sys.exit(f"{name} belongs to no unit")


def bench_of(unit, tests):
    plain = [item for item in tests if "=" not in item]
    named = dict(item.split("=", 1) for item in tests if "=" in item)
    if unit in named:
        return named[unit]
    if plain:
        return plain[0]
    sys.exit(f"no test given for {unit}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="unit of every file, default from each file name")
    parser.add_argument("--files", nargs="+", required=True,
                        help="RTL files to draw from, each optionally with line ranges "
                             "(rtl/rfa_dedupe.v:400-405,419-491)")
    parser.add_argument("--count", type=int, required=True, help="rows to add, half control")
    parser.add_argument("--control-only", action="store_true", help="draw control lines only")
    parser.add_argument("--test", nargs="+", required=True,
                        help="bench or bench::test that must catch them, or unit=bench")
    parser.add_argument("--wires", action="store_true",
                        help="also draw wire declarations that carry an assignment")
    parser.add_argument("--seed", default="ribbonfish")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    drawn = {(row["file"], row["old"]) for row in rows}

    control, data = [], []
    for item in args.files:
        name, ranges = parse_file(item)
        for number, text in candidate_lines(ROOT / name, ranges, args.wires):
            if (name, text.strip()) in drawn:
                continue
            key = f"{name}:{number}"
            (control if CONTROL_WORDS.search(text) else data).append(key)

    want_control = args.count if args.control_only else (args.count + 1) // 2
    picks = [("control", key) for key in shuf(control, want_control, args.seed + "-c")]
    if not args.control_only:
        picks += [("data", key) for key in shuf(data, args.count - len(picks), args.seed + "-d")]

    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    first_id = next_id
    for kind, key in picks:
        name, number = key.rsplit(":", 1)
        unit = args.unit or unit_of(name)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text, args.wires)
        rows.append(dict(id=next_id, unit=unit, file=name, line=number, **{"class": kind},
                         operator=operator, old=text.strip(), new=new.strip(),
                         test=bench_of(unit, args.test), status="not run"))
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    command = " ".join(shlex.quote(part) for part in ["dv/mutants/draw_mutants.py"] + sys.argv[1:])
    with DRAWS.open("a") as handle:
        handle.write(f"rows {first_id}-{next_id - 1}: {command}\n")
    print(f"{len(picks)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
