#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.csv to a copy of the tree and run its test.

A mutant is killed when its test fails in simulation, a cycle watchdog included. A
build error or a wall-clock time-out is no kill. Only the units listed in
dv/mutants/units_in_ci.txt are run unless --all is given.
"""
import argparse
import csv
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
UNITS = ROOT / "dv" / "mutants" / "units_in_ci.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
MAX_WAIVED = 2


def read_list(path):
    if not path.exists():
        return {}
    entries = {}
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def run_one(row, work, timeout):
    copy = work / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return row, "line gone", ""
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    bench, _, test = row["test"].partition("::")
    test = test or None
    build = copy / "build"
    command = [sys.executable, "dv/run_tests.py", "--filter", bench, "-j", "1", "--build", str(build)]
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out, no kill)", ""
    output = result.stdout + result.stderr
    results = build / bench / "results.xml"
    if not results.exists():
        return row, "build failed", output[-2000:]
    verdicts = {}
    for case in ET.parse(results).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        verdicts[case.get("name")] = failed
    failing = sorted(name for name, failed in verdicts.items() if failed)
    if test is None:
        return row, f"killed by {', '.join(failing)}" if failing else "survived", ""
    if test not in verdicts:
        return row, f"test {test} did not run", output[-2000:]
    return row, "killed" if verdicts[test] else "survived", ""


def locate(lines, number, old):
    """The drawn line, or the nearest line with the same text if edits moved it."""
    if number <= len(lines) and lines[number - 1].strip() == old:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda found: abs(found - number))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, not only units in CI")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    if not TABLE.exists():
        print(f"{TABLE.relative_to(ROOT)} is missing")
        return 1
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    units = read_list(UNITS)
    waivers = read_list(WAIVERS)
    if len(waivers) > MAX_WAIVED:
        print(f"{len(waivers)} waived survivors, at most {MAX_WAIVED} are allowed")
        return 1
    chosen = [row for row in rows if args.all or row["unit"] in units]
    if not chosen:
        print("no mutant rows selected")
        return 1

    work = Path(args.build)
    work.mkdir(parents=True, exist_ok=True)
    bad = 0
    killed = 0
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        for row, verdict, detail in pool.map(lambda r: run_one(r, work, args.timeout), chosen):
            note = ""
            if verdict.startswith("killed"):
                killed += 1
            elif verdict.startswith("survived") and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            else:
                bad += 1
            print(f"m{row['id']:<4} {row['unit']:<12} {row['file']}:{row['line']:<5} "
                  f"{row['operator']:<14} {verdict}{note}", flush=True)
            if detail:
                print(detail)
    print(f"mutants: {killed} killed, {len(chosen) - killed} not killed, {bad} unexplained")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
