#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.csv.

Lines are drawn once with shuf from a fixed seed. Each drawn line takes the
first operator of OPERATORS that matches it. Later draws only add rows: rows
already in the table are kept as they are, and a file already drawn is not
drawn again.
"""
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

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


def candidate_lines(path):
    out = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if re.match(r"(module|input|output|localparam|parameter|wire|reg|integer|genvar|endmodule)\b", stripped):
            continue
        # A fault in a loop header makes a loop that never ends, which hangs the
        # simulator at time zero (rows 8 and 14), so loop headers are not drawn.
        if re.match(r"for\s*\(", stripped):
            continue
        code = stripped.split("//")[0]
        for name, pattern, new in OPERATORS:
            if re.search(pattern, code):
                out.append((number, text))
                break
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, new in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, new, code, count=1) + sep + comment
    return None, None


def shuf(items, count, seed):
    lines = "\n".join(items) + "\n"
    source = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=lines, capture_output=True, text=True, check=True)
    return [line for line in source.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name, e.g. rfa_tracker")
    parser.add_argument("--files", nargs="+", required=True, help="RTL files of the unit")
    parser.add_argument("--count", type=int, required=True, help="rows to add, half control")
    parser.add_argument("--test", required=True, help="bench::test that must catch them")
    parser.add_argument("--seed", default="ribbonfish")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    drawn_files = {row["file"] for row in rows}
    for name in args.files:
        if name in drawn_files:
            sys.exit(f"{name} was drawn before; later draws only add rows for new files")

    control, data = [], []
    for name in args.files:
        for number, text in candidate_lines(ROOT / name):
            key = f"{name}:{number}"
            (control if CONTROL_WORDS.search(text) else data).append(key)

    want_control = (args.count + 1) // 2
    picks = [("control", key) for key in shuf(control, want_control, args.seed + "-c")]
    picks += [("data", key) for key in shuf(data, args.count - len(picks), args.seed + "-d")]

    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for kind, key in picks:
        name, number = key.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text)
        rows.append(dict(id=next_id, unit=args.unit, file=name, line=number, **{"class": kind},
                         operator=operator, old=text.strip(), new=new.strip(), test=args.test,
                         status="not run"))
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picks)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
