#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.csv to a copy of the tree and run its test.

A mutant is killed when its test fails in simulation, a cycle watchdog included. A
build error or a wall-clock time-out is no kill. A row whose test reads eqy::<name> is
proved equivalent by eqy with dv/mutants/eqy/<name>.eqy instead. Only the units listed
in dv/mutants/units_in_ci.txt are run unless --all is given.
"""
import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
UNITS = ROOT / "dv" / "mutants" / "units_in_ci.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQY_SETUPS = ROOT / "dv" / "mutants" / "eqy"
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


def make_copy(work, name, parts=("rtl", "dv")):
    copy = work / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in parts:
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
    return copy


def test_pattern(tests):
    return rf"(^|\.)({'|'.join(sorted(tests))})$"


def run_bench(copy, bench, tests, timeout, seed_models):
    """Run one bench, or only the named tests of it, in a copy. The model build starts from
    the unchanged model, so only the C++ that the fault changed is compiled again.

    Returns (verdicts, note, output)."""
    build = copy / "build"
    command = [sys.executable, "dv/run_tests.py", "--bench", bench, "-j", "1",
               "--build", str(build), "--relative", "--seed-models", str(seed_models)]
    if tests:
        command += ["--test", test_pattern(tests)]
    # The bench's own time-out ends its process group. This one is a last resort.
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, "no result (wall-clock time-out, no kill)", ""
    finally:
        drop_models(build)
    results = build / bench / "results.xml"
    if not results.exists():
        if "timed out after" in output:
            return None, "no result (bench time-out, no kill)", output[-2000:]
        return None, "does not build", output[-2000:]
    return read_verdicts(results), "", output


def drop_models(build):
    """Keep the build log of a mutant model and remove the rest, which is about 300 MB."""
    for model in (build / "models").glob("*"):
        log = model / "build.log"
        if log.exists():
            shutil.copy(log, build / f"{model.name}.build.log")
        shutil.rmtree(model, ignore_errors=True)


def read_verdicts(results):
    verdicts = {}
    for case in ET.parse(results).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        verdicts[case.get("name")] = failed
    return verdicts


def run_baseline(wanted, work, timeout, jobs):
    """Build the unchanged models and run the named tests of every bench on them, in one
    copy of the tree. The mutant builds start from these models. Returns {bench: verdicts},
    the model folder and a note."""
    copy = make_copy(work, "baseline")
    build = copy / "build"
    command = [sys.executable, "dv/run_tests.py", "--bench", ",".join(sorted(wanted)),
               "-j", str(jobs), "--build", str(build), "--relative"]
    if all(tests is not None for tests in wanted.values()):
        command += ["--test", test_pattern(set().union(*wanted.values()))]
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout * len(wanted))
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return {}, None, "wall-clock time-out"
    verdicts = {}
    for bench in wanted:
        results = build / bench / "results.xml"
        if not results.exists():
            return {}, None, f"{bench} has no results\n{output[-2000:]}"
        verdicts[bench] = read_verdicts(results)
    return verdicts, build / "models", ""


def run_eqy(row, work, timeout):
    _, _, setup = row["test"].partition("::")
    template = EQY_SETUPS / f"{setup}.eqy"
    if not template.exists():
        return row, f"eqy set-up {template.relative_to(ROOT)} is missing", ""
    copy = make_copy(work, f"m{row['id']}", parts=("rtl",))
    if not apply_mutant(copy, row):
        return row, "line gone", ""
    config = copy / f"{setup}.eqy"
    config.write_text(template.read_text().replace("@GOLD@", str(ROOT / "rtl"))
                      .replace("@GATE@", str(copy / "rtl")))
    command = ["eqy", "-f", str(config), "-d", str(copy / "eqy"), "-j", "2"]
    # A proof gets twice the limit of a bench. Row 44 took 810 s of the 900 s on a loaded
    # machine, and a proof cut short fails the run.
    try:
        process = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                                 timeout=2 * timeout,
                                 env=dict(run_tests.child_environment(), TMPDIR="/tmp"))
    except FileNotFoundError:
        return row, "not proved (eqy is not installed)", ""
    except subprocess.TimeoutExpired:
        return row, "not proved (eqy time-out)", ""
    # eqy marks its result with an empty file named after it.
    marks = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
             if (copy / "eqy" / name).exists()]
    verdict = marks[0] if len(marks) == 1 else "MISSING"
    if process.returncode == 0 and verdict == "PASS":
        return row, f"proved equivalent by eqy::{setup}", ""
    return row, f"not proved (eqy status {verdict})", process.stdout[-2000:]


def apply_mutant(copy, row):
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_one(row, work, timeout, baseline, seed_models):
    bench, _, test = row["test"].partition("::")
    if bench == "eqy":
        return run_eqy(row, work, timeout)
    test = test or None
    copy = make_copy(work, f"m{row['id']}")
    if not apply_mutant(copy, row):
        return row, "line gone", ""

    verdicts, note, output = run_bench(copy, bench, [test] if test else None, timeout,
                                       seed_models)
    if verdicts is None:
        return row, note, output
    # Only a test that passes on the unchanged tree can kill.
    clean = baseline.get(bench) or {}
    failing = sorted(name for name, failed in verdicts.items()
                     if failed and clean.get(name) is False)
    if test is None:
        return row, f"killed by {', '.join(failing)}" if failing else "survived", ""
    if test not in verdicts:
        return row, f"test {test} did not run", output[-2000:]
    return row, "killed" if failing else "survived", ""


def report_baseline(wanted_tests, baseline):
    for bench, tests in sorted(wanted_tests.items()):
        verdicts = baseline[bench]
        broken = sorted(name for name, failed in verdicts.items()
                        if failed and (tests is None or name in tests))
        missing = sorted(set(tests or ()) - set(verdicts))
        print(f"baseline {bench}: {len(tests) if tests else len(verdicts)} tests, "
              f"{len(broken)} failing on the unchanged tree {broken if broken else ''}"
              f"{' missing ' + str(missing) if missing else ''}")


def timed(function):
    def run(*args):
        started = time.time()
        row, verdict, detail = function(*args)
        return row, verdict, detail, time.time() - started
    return run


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
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2,
                        help="mutants run side by side")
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
    started = time.time()

    # BASELINE
    # One run on the unchanged tree, with every test that a row names. Its models are the
    # starting point of every mutant build.
    wanted_tests = {}
    for row in chosen:
        bench, _, test = row["test"].partition("::")
        if bench == "eqy":
            continue
        if not test:
            wanted_tests[bench] = None
        elif wanted_tests.get(bench, set()) is not None:
            wanted_tests.setdefault(bench, set()).add(test)

    def baseline_task():
        return "baseline", run_baseline(wanted_tests, work, args.timeout, args.j)

    def row_task(row, baseline, seed_models):
        return "row", timed(run_one)(row, work, args.timeout, baseline, seed_models)

    # ORDER
    # The baseline goes first, and the eqy proofs, which need no model, start beside it
    # because they are the longest rows. The simulated rows follow the baseline, top-level
    # rows first because their builds are the longest. Every task holds one job of the
    # job server, and the baseline run takes more for its own builds and tests.
    proofs = [row for row in chosen if row["test"].startswith("eqy::")]
    simulated = sorted((row for row in chosen if not row["test"].startswith("eqy::")),
                       key=lambda row: (not row["test"].startswith("top_"), int(row["id"])))
    waiting = [(baseline_task, ())] if wanted_tests else []
    waiting += [(row_task, (row, {}, None)) for row in proofs]

    server = run_tests.serve_jobs(args.j, work)
    slots = run_tests.JobSlots(args.j)
    bad = 0
    killed = 0
    proved = 0
    baseline_failed = False
    running = set()
    try:
        with ThreadPoolExecutor(max_workers=slots.limit) as pool:
            while waiting or running:
                while waiting and slots.take(len(running)):
                    function, arguments = waiting.pop(0)
                    running.add(pool.submit(function, *arguments))
                done, running = wait(running, timeout=1 if waiting else None,
                                     return_when=FIRST_COMPLETED)
                slots.give_back(len(running))
                for future in done:
                    kind, result = future.result()
                    if kind == "baseline":
                        baseline, seed_models, note = result
                        if note:
                            print(f"baseline: {note}", flush=True)
                            baseline_failed = True
                            continue
                        report_baseline(wanted_tests, baseline)
                        print(f"baseline done after {time.time() - started:.0f} s", flush=True)
                        waiting += [(row_task, (row, baseline, seed_models)) for row in simulated]
                        continue
                    row, verdict, detail, seconds = result
                    note = ""
                    if verdict.startswith("killed"):
                        killed += 1
                    elif verdict.startswith("proved"):
                        proved += 1
                    elif verdict.startswith("survived") and row["id"] in waivers:
                        note = f" (waived: {waivers[row['id']]})"
                    else:
                        bad += 1
                    print(f"m{row['id']:<4} {row['unit']:<12} {row['file']}:{row['line']:<5} "
                          f"{row['operator']:<14} {row['test']:<48} {seconds:5.0f} s  "
                          f"{verdict}{note}", flush=True)
                    if detail:
                        print(detail)
    finally:
        slots.give_back(0)
        if server is not None:
            os.close(server)
    if baseline_failed:
        return 1
    print(f"mutants: {killed} killed, {proved} proved equivalent, "
          f"{len(chosen) - killed - proved} neither, {waived} waived, {bad} unexplained, "
          f"{time.time() - started:.0f} s")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
