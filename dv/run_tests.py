#!/usr/bin/env python3
"""Build and run every cocotb testbench under dv/tests on Verilator.

A testbench is a module dv/tests/**/test_*.py that declares BENCH at module level, either
one dict or a list of dicts that each carry a distinct name:

    BENCH = dict(toplevel="rfa_fifo", sources=["rtl/rfa.f"], parameters={"DEPTH": 4},
                 defines={}, sva=True, timeout_s=120)

Optional keys are name (default: the module name without test_), wno_fatal, seed and
build_args. Paths are relative to the repository root, and .f file lists are expanded.
"""

import argparse
import ast
import importlib.util
import os
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
SVA_LIST = "rtl/rfa_sva.f"
BENCH_KEYS = {
    "name", "toplevel", "sources", "parameters", "defines", "sva", "timeout_s",
    "wno_fatal", "seed", "build_args",
}


class BenchError(Exception):
    pass


# BENCH DISCOVERY

def read_bench_literal(path):
    tree = ast.parse(path.read_text(), filename=str(path))
    for node in tree.body:
        if isinstance(node, ast.Assign) and any(
                isinstance(t, ast.Name) and t.id == "BENCH" for t in node.targets):
            return ast_value(node.value)
    raise BenchError("no module-level BENCH")


def ast_value(node):
    if isinstance(node, ast.Call) and isinstance(node.func, ast.Name) and node.func.id == "dict":
        if node.args:
            raise ValueError("positional dict() arguments")
        return {kw.arg: ast_value(kw.value) for kw in node.keywords}
    if isinstance(node, ast.List):
        return [ast_value(item) for item in node.elts]
    return ast.literal_eval(node)


def read_bench(path):
    """Take BENCH as a literal, or import the module when it is computed."""
    try:
        return read_bench_literal(path)
    except ValueError:
        spec = importlib.util.spec_from_file_location(path.stem, path)
        module = importlib.util.module_from_spec(spec)
        sys.path.insert(0, str(path.parent))
        try:
            spec.loader.exec_module(module)
        finally:
            sys.path.pop(0)
        if not hasattr(module, "BENCH"):
            raise BenchError("no module-level BENCH")
        return module.BENCH


def discover():
    benches = []
    problems = []
    for path in sorted(TESTS.rglob("test_*.py")):
        rel = path.relative_to(ROOT)
        try:
            declared = read_bench(path)
        except BenchError:
            continue
        except Exception as error:  # a bench that cannot be read is a failed bench
            problems.append((str(rel), f"cannot read BENCH: {error}"))
            continue
        entries = declared if isinstance(declared, list) else [declared]
        for entry in entries:
            if not isinstance(entry, dict):
                problems.append((str(rel), "BENCH entry is not a dict"))
                continue
            unknown = set(entry) - BENCH_KEYS
            if unknown or "toplevel" not in entry:
                problems.append((str(rel), f"bad BENCH keys {sorted(unknown)} or no toplevel"))
                continue
            if len(entries) > 1 and "name" not in entry:
                problems.append((str(rel), "a BENCH list needs a name in every entry"))
                continue
            bench = dict(entry)
            bench.setdefault("name", path.stem[len("test_"):])
            bench["path"] = str(path)
            benches.append(bench)
    names = [b["name"] for b in benches]
    for name in sorted({n for n in names if names.count(n) > 1}):
        problems.append((name, "bench name used twice"))
    return benches, problems


# FILE LISTS

def expand_sources(items):
    files = []
    includes = []

    def add_list(list_path, depth):
        if depth > 8:
            raise BenchError(f"file lists nest too deep at {list_path}")
        for raw in (ROOT / list_path).read_text().splitlines():
            line = raw.split("//")[0].split("#")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                for directory in line[len("+incdir+"):].split("+"):
                    if directory:
                        includes.append(str(ROOT / directory))
            elif line.startswith("-f "):
                add_list(line[3:].strip(), depth + 1)
            elif line.startswith(("-", "+")):
                raise BenchError(f"unsupported line in {list_path}: {line}")
            else:
                files.append(str(ROOT / line))

    for item in items:
        if item.endswith(".f"):
            add_list(item, 0)
        else:
            files.append(str(ROOT / item))
    missing = [f for f in files if not Path(f).is_file()]
    if missing:
        raise BenchError(f"missing sources: {missing}")
    unique = []
    for f in files:
        if f not in unique:
            unique.append(f)
    return unique, includes


# ONE BENCH, IN ITS OWN PROCESS

def bench_seed(bench):
    return int(bench.get("seed", zlib.crc32(bench["name"].encode()) & 0x7FFFFFFF))


def build_setup(bench, coverage):
    """Sources, includes and Verilator arguments of a bench."""
    sources = list(bench.get("sources", []))
    if bench.get("sva", False):
        sources.append(SVA_LIST)
    files, includes = expand_sources(sources)
    vlt = ROOT / "rtl" / "lint" / "verilator.vlt"
    if vlt.is_file():
        files.insert(0, str(vlt))

    build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
    if bench.get("wno_fatal", False):
        build_args.append("-Wno-fatal")
    build_args += list(bench.get("build_args", []))
    if coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    return files, includes, build_args


def model_key(bench, coverage):
    """Benches with the same key share one Verilator model."""
    files, includes, build_args = build_setup(bench, coverage)
    text = repr((bench["toplevel"], files, includes, build_args,
                 sorted(bench.get("parameters", {}).items()),
                 sorted(bench.get("defines", {}).items())))
    return f"{bench['toplevel']}_{zlib.crc32(text.encode()):08x}"


def run_single(bench, build_root, make_jobs, coverage=False, test_filter=None, phase="build"):
    """Build the bench's model, or run its tests on it. Called through --single."""
    import cocotb_tools.runner as runner_api

    runner_api.MAX_PARALLEL_BUILD_JOBS = make_jobs
    files, includes, build_args = build_setup(bench, coverage)
    model_dir = Path(build_root) / "models" / model_key(bench, coverage)
    bench_dir = Path(build_root) / bench["name"]
    test_path = Path(bench["path"])
    # The runner hands sys.path to the simulator as PYTHONPATH.
    sys.path[:0] = [str(test_path.parent), str(ROOT / "dv")]
    runner = runner_api.get_runner("verilator")
    if phase == "build":
        runner.build(
            sources=files,
            includes=includes,
            hdl_toplevel=bench["toplevel"],
            parameters=bench.get("parameters", {}),
            defines=bench.get("defines", {}),
            build_args=build_args,
            build_dir=model_dir,
            waves=False,
        )
        return
    seed = bench_seed(bench)
    runner.test(
        test_module=test_path.stem,
        hdl_toplevel=bench["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=model_dir,
        test_dir=bench_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        results_xml=str(bench_dir / "results.xml"),
        waves=False,
        test_filter=test_filter,
    )


MODEL_LOCKS = {}
MODEL_BUILT = set()
MODEL_LOCKS_GUARD = threading.Lock()


def run_child(command, log, timeout):
    """Run one phase in its own process group, so that a time-out also ends the
    simulator and compiler processes below it. Returns the exit code, None on time-out."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                               start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def launch(bench, build_root, make_jobs, coverage=False, test_filter=None):
    """Build (or reuse) the bench's model and run its tests. Returns (bench, outcome)."""
    build_dir = Path(build_root) / bench["name"]
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()
    log_path = build_dir / "run.log"
    command = [sys.executable, str(Path(__file__).resolve()), "--single", bench["path"],
               "--name", bench["name"], "--build", str(build_root), "--make-jobs", str(make_jobs)]
    if test_filter:
        command += ["--test", test_filter]
    if coverage:
        command.append("--coverage")
    timeout = bench.get("timeout_s", 600)
    key = model_key(bench, coverage)
    with MODEL_LOCKS_GUARD:
        lock = MODEL_LOCKS.setdefault(key, threading.Lock())
    started = time.time()
    timed_out = False
    with open(log_path, "w") as log:
        # Each model is built once per run. A bench that finds it built goes straight to
        # its tests, because a second build would relink the binary under a running test.
        with lock:
            if key in MODEL_BUILT:
                code = 0
                log.write(f"model {key} already built in this run\n")
                log.flush()
            else:
                code = run_child(command + ["--phase", "build"], log, timeout)
                if code == 0:
                    MODEL_BUILT.add(key)
        if code is None:
            timed_out = True
        elif code == 0:
            code = run_child(command + ["--phase", "test"], log, timeout)
            timed_out = code is None
    outcome = dict(log=str(log_path), seconds=time.time() - started, code=code,
                   timed_out=timed_out, tests=[], error=None)
    if timed_out:
        outcome["error"] = f"timed out after {timeout} s"
    if results.exists():
        try:
            outcome["tests"] = parse_junit(results)
        except ET.ParseError as error:
            outcome["error"] = f"unreadable results: {error}"
    if not outcome["tests"] and outcome["error"] is None:
        outcome["error"] = "build or simulation failed" if code else "no tests ran"
    if code not in (0, None) and outcome["tests"] and outcome["error"] is None:
        outcome["error"] = f"simulator exited with {code}"
    return bench, outcome


def parse_junit(path):
    tests = []
    for case in ET.parse(path).getroot().iter("testcase"):
        name = case.get("name")
        if case.find("failure") is not None or case.find("error") is not None:
            status = "fail"
        elif case.find("skipped") is not None:
            status = "skipped"
        else:
            status = "pass"
        tests.append((name, status))
    return tests


# KNOWN FAILURES

def read_known_failures():
    listed = {}
    problems = []
    if not KNOWN_FAILURES.exists():
        return listed, [f"{KNOWN_FAILURES.relative_to(ROOT)} is missing"]
    for number, raw in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if "::" not in parts[0] or len(parts) < 2:
            problems.append(f"known_failures.txt line {number} is not '<bench>::<test>  <reason>'")
            continue
        listed[parts[0]] = parts[1].strip()
    return listed, problems


# MAIN

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--filter", default="", help="run only benches whose name contains this")
    parser.add_argument("--bench", help="run only the benches of exactly these names, "
                        "separated by commas")
    parser.add_argument("-j", type=int, default=int(os.environ.get("JOBS", "2")),
                        help="benches built and run in parallel")
    parser.add_argument("--build", help="build folder (default build, or build/coverage "
                        "with --coverage)")
    parser.add_argument("--make-jobs", type=int, default=2, help="make -j inside one build")
    parser.add_argument("--coverage", action="store_true",
                        help="build with Verilator line and user coverage")
    parser.add_argument("--test", default=None,
                        help="run only the tests whose name matches this regular expression")
    parser.add_argument("--single", help=argparse.SUPPRESS)
    parser.add_argument("--phase", choices=("build", "test"), help=argparse.SUPPRESS)
    parser.add_argument("--name", help=argparse.SUPPRESS)
    args = parser.parse_args()
    default_build = ROOT / "build" / "coverage" if args.coverage else ROOT / "build"
    build_root = Path(args.build or default_build).resolve()

    if args.single:
        declared = read_bench(Path(args.single))
        entries = declared if isinstance(declared, list) else [declared]
        for entry in entries:
            bench = dict(entry)
            bench.setdefault("name", Path(args.single).stem[len("test_"):])
            if bench["name"] == args.name:
                bench["path"] = args.single
                run_single(bench, build_root, args.make_jobs, args.coverage, args.test, args.phase)
                return 0
        print(f"bench {args.name} not found in {args.single}")
        return 1

    benches, problems = discover()
    benches = [b for b in benches if args.filter in b["name"]]
    if args.bench:
        benches = [b for b in benches if b["name"] in args.bench.split(",")]
    listed, list_problems = read_known_failures()

    rows = []
    failed_benches = []
    with ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        for bench, outcome in pool.map(
                lambda b: launch(b, build_root, args.make_jobs, args.coverage, args.test), benches):
            for test, status in outcome["tests"]:
                rows.append((bench["name"], test, status))
            # An assertion stops the simulator, so a listed test that trips one is still known
            stopped_on_listed = (outcome["error"] or "").startswith("simulator exited") and all(
                status == "pass" or f"{bench['name']}::{test}" in listed
                for test, status in outcome["tests"])
            if outcome["error"] and not stopped_on_listed:
                failed_benches.append((bench["name"], outcome["error"], outcome["log"]))
            print(f"  {bench['name']:<24} {len(outcome['tests']):3d} tests "
                  f"{outcome['seconds']:6.1f} s  {outcome['error'] or ''}", flush=True)

    passed = 0
    failed = 0
    known = 0
    unexpected = 0
    listed_passing = []
    print()
    print(f"{'bench::test':<60} result")
    for bench_name, test, status in rows:
        key = f"{bench_name}::{test}"
        if status == "pass":
            passed += 1
            result = "pass"
            if key in listed:
                result = "pass (listed but passing)"
                listed_passing.append(key)
        else:
            failed += 1
            if key in listed:
                known += 1
                result = f"known failure ({status}): {listed[key]}"
            else:
                unexpected += 1
                result = status if status == "fail" else f"fail ({status})"
        print(f"{key:<60} {result}")
    for bench_name, error, log in failed_benches:
        failed += 1
        unexpected += 1
        print(f"{bench_name + '::<bench>':<60} fail: {error} (log {log})")
    for where, problem in problems:
        failed += 1
        unexpected += 1
        print(f"{where + '::<bench>':<60} fail: {problem}")
    for problem in list_problems:
        unexpected += 1
        print(f"known failures list: {problem}")

    print()
    print(f"known failures: {known} (listed in dv/known_failures.txt)")
    if listed_passing:
        print(f"listed but passing: {len(listed_passing)} ({', '.join(listed_passing)})")
    if not rows:
        print("no tests ran")
    print(f"{passed} passed, {failed} failed")
    return 1 if (unexpected or not rows) else 0


if __name__ == "__main__":
    sys.exit(main())
