#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.csv to a copy of the tree and run its test.

A mutant is killed when its test fails in simulation, a cycle watchdog included. A
build error or a wall-clock time-out is no kill. Only the units listed in
dv/mutants/units_in_ci.txt are run unless --all is given.
"""
import argparse
import csv
import os
import shutil
import signal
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


def make_copy(work, name):
    copy = work / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
    return copy


def run_bench(copy, bench, test, timeout):
    """Run one bench (or one test of it) in a copy. Returns (verdicts, note, output)."""
    build = copy / "build"
    command = [sys.executable, "dv/run_tests.py", "--filter", bench, "-j", "1", "--build", str(build)]
    if test:
        command += ["--test", rf"(^|\.){test}$"]
    # The bench's own time-out ends its process group. This one is a last resort.
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, "no result (wall-clock time-out, no kill)", ""
    results = build / bench / "results.xml"
    if not results.exists():
        if "timed out after" in output:
            return None, "no result (bench time-out, no kill)", output[-2000:]
        return None, "does not build", output[-2000:]
    verdicts = {}
    for case in ET.parse(results).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        verdicts[case.get("name")] = failed
    return verdicts, "", output


def run_baseline(key, work, timeout):
    bench, test = key
    copy = make_copy(work, f"baseline_{bench}_{test or 'all'}")
    verdicts, note, output = run_bench(copy, bench, test, timeout)
    return key, verdicts, note


def run_one(row, work, timeout, baseline):
    bench, _, test = row["test"].partition("::")
    test = test or None
    copy = make_copy(work, f"m{row['id']}")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return row, "line gone", ""
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    verdicts, note, output = run_bench(copy, bench, test, timeout)
    if verdicts is None:
        return row, note, output
    # Only a test that passes on the unchanged tree can kill.
    clean = baseline.get((bench, test)) or {}
    failing = sorted(name for name, failed in verdicts.items()
                     if failed and clean.get(name) is False)
    if test is None:
        return row, f"killed by {', '.join(failing)}" if failing else "survived", ""
    if test not in verdicts:
        return row, f"test {test} did not run", output[-2000:]
    return row, "killed" if failing else "survived", ""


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
    parser.add_argument("--ids", default="", help="comma-separated row ids to run, default all")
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
    if args.ids:
        wanted = set(args.ids.split(","))
        chosen = [row for row in chosen if row["id"] in wanted]
    for row in [row for row in chosen if row["id"] in waivers]:
        print(f"m{row['id']:<4} {row['unit']:<12} {row['file']}:{row['line']:<5} "
              f"{row['operator']:<14} waived, not run: {waivers[row['id']]}")
    waived = len([row for row in chosen if row["id"] in waivers])
    chosen = [row for row in chosen if row["id"] not in waivers]
    if not chosen:
        print("no mutant rows selected")
        return 1

    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    bad = 0
    killed = 0
    keys = sorted({(row["test"].partition("::")[0], row["test"].partition("::")[2] or None)
                   for row in chosen}, key=str)
    baseline = {}
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        for key, verdicts, note in pool.map(lambda k: run_baseline(k, work, args.timeout), keys):
            if verdicts is None:
                print(f"baseline {key[0]} {key[1] or ''}: {note}")
                return 1
            broken = sorted(name for name, failed in verdicts.items() if failed)
            print(f"baseline {key[0]} {key[1] or ''}: {len(verdicts)} tests, "
                  f"{len(broken)} failing on the unchanged tree {broken if broken else ''}")
            baseline[key] = verdicts

    with ThreadPoolExecutor(max_workers=args.j) as pool:
        for row, verdict, detail in pool.map(lambda r: run_one(r, work, args.timeout, baseline),
                                             chosen):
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
    print(f"mutants: {killed} killed, {len(chosen) - killed} not killed, {waived} waived, "
          f"{bad} unexplained")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
