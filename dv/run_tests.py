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
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
import zlib
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
SVA_LIST = "rtl/rfa_sva.f"
OUTCOMES = "outcomes.json"
BUILD_TIME_LIMIT = 1800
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


# JOB SLOTS

class JobSlots:
    """Up to limit tasks at once. Under a parallel make, every task past the first takes a
    token of make's job server and gives it back when it ends, so the runner shares make's
    jobs with the targets beside it and grows as they finish."""

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.tokens = []
        self.server = None
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            if not flag.startswith("--jobserver-auth="):
                continue
            try:
                self.server = os.open(flag.partition("fifo:")[2], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                # A job server that cannot be reached gets one task at a time, as in sby.
                print(f"cannot reach make's job server ({flag}), running one task at a time",
                      flush=True)
                self.limit = 1

    def take(self, busy):
        """True when one more task may start beside busy running ones."""
        if busy >= self.limit:
            return False
        if self.server is None or busy < 1 + len(self.tokens):
            return True
        try:
            token = os.read(self.server, 1)
        except BlockingIOError:
            return False
        if not token:
            return False
        self.tokens.append(token)
        return True

    def give_back(self, busy):
        while self.server is not None and len(self.tokens) > max(0, busy - 1):
            os.write(self.server, self.tokens.pop())


def serve_jobs(limit, folder):
    """Give this process and its children a job server of limit jobs, unless make's is
    there. The fifo keeps its tokens only while a descriptor is open, so the descriptor is
    returned and must stay open for the whole run."""
    if "--jobserver-auth=" in os.environ.get("MAKEFLAGS", ""):
        return None
    path = Path(folder) / "jobserver.fifo"
    path.unlink(missing_ok=True)
    os.mkfifo(path)
    server = os.open(path, os.O_RDWR | os.O_NONBLOCK)
    os.write(server, b"+" * (max(1, limit) - 1))
    os.environ["MAKEFLAGS"] = f" -j{max(1, limit)} --jobserver-auth=fifo:{path}"
    return server


def child_environment():
    """The environment of a build or simulation. Make's job server stays with the runner,
    because the model build runs its own make with a fixed -j."""
    return {name: value for name, value in os.environ.items()
            if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


# ONE BENCH, IN ITS OWN PROCESS

def bench_seed(bench):
    return int(bench.get("seed", zlib.crc32(bench["name"].encode()) & 0x7FFFFFFF))


def build_setup(bench, settings):
    """Sources, includes and Verilator arguments of a bench. With relative set, the paths
    are relative to the repository root, so that every copy of the tree generates the same
    C++ and a mutant build can start from the objects of the unchanged one."""
    sources = list(bench.get("sources", []))
    if bench.get("sva", False):
        sources.append(SVA_LIST)
    files, includes = expand_sources(sources)
    vlt = ROOT / "rtl" / "lint" / "verilator.vlt"
    if vlt.is_file():
        files.insert(0, str(vlt))
    if settings.get("relative"):
        files = [os.path.relpath(f, ROOT) for f in files]
        includes = [os.path.relpath(i, ROOT) for i in includes]

    build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
    if bench.get("wno_fatal", False):
        build_args.append("-Wno-fatal")
    build_args += list(bench.get("build_args", []))
    if settings.get("coverage"):
        build_args += ["--coverage-line", "--coverage-user"]
    return files, includes, build_args


def model_key(bench, settings):
    """Benches with the same key share one Verilator model."""
    files, includes, build_args = build_setup(bench, settings)
    text = repr((bench["toplevel"], files, includes, build_args,
                 sorted(bench.get("parameters", {}).items()),
                 sorted(bench.get("defines", {}).items())))
    return f"{bench['toplevel']}_{zlib.crc32(text.encode()):08x}"


def generated_files(model_dir):
    return {path.name: path.read_bytes() for path in model_dir.iterdir()
            if path.suffix in (".cpp", ".h", ".mk")}


def seed_model(model_dir, seed_dir, runner):
    """Start a build from a copy of an earlier model folder. Verilator rewrites every
    output, so each file whose content it left unchanged gets its old time back, and make
    then compiles only what the change touched."""
    shutil.copytree(seed_dir, model_dir, dirs_exist_ok=True,
                    ignore=shutil.ignore_patterns("build.log"))
    before = {name: (data, (model_dir / name).stat().st_mtime_ns)
              for name, data in generated_files(model_dir).items()}
    execute = runner._execute_cmds

    def verilate_then_make(cmds, cwd, stdout=None):
        execute(cmds[:1], cwd, stdout)
        kept = 0
        after = generated_files(model_dir)
        for name, data in after.items():
            if name in before and before[name][0] == data:
                os.utime(model_dir / name, ns=(before[name][1], before[name][1]))
                kept += 1
        print(f"seeded from {seed_dir}: {kept} of {len(after)} generated files unchanged",
              flush=True)
        execute(cmds[1:], cwd, stdout)

    runner._execute_cmds = verilate_then_make


def run_single(bench, build_root, make_jobs, settings, test_filter=None, phase="build"):
    """Build the bench's model, or run its tests on it. Called through --single."""
    import cocotb_tools.runner as runner_api

    runner_api.MAX_PARALLEL_BUILD_JOBS = make_jobs
    files, includes, build_args = build_setup(bench, settings)
    key = model_key(bench, settings)
    model_dir = Path(build_root) / "models" / key
    bench_dir = Path(build_root) / bench["name"]
    test_path = Path(bench["path"])
    # The runner hands sys.path to the simulator as PYTHONPATH.
    sys.path[:0] = [str(test_path.parent), str(ROOT / "dv")]
    runner = runner_api.get_runner("verilator")
    if phase == "build":
        sources = dict(sources=files, includes=includes, build_args=build_args)
        if settings.get("relative"):
            # The runner makes sources absolute, so relative ones go in as arguments.
            sources = dict(sources=[], includes=[], cwd=ROOT,
                           build_args=build_args + [f"+incdir+{i}" for i in includes] + files)
        seed_dir = Path(settings["seed_models"]) / key if settings.get("seed_models") else None
        if seed_dir is not None and seed_dir.is_dir():
            seed_model(model_dir, seed_dir, runner)
        runner.build(
            hdl_toplevel=bench["toplevel"],
            parameters=bench.get("parameters", {}),
            defines=bench.get("defines", {}),
            build_dir=model_dir,
            waves=False,
            **sources,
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


def run_child(command, log, timeout):
    """Run one phase in its own process group, so that a time-out also ends the
    simulator and compiler processes below it. Returns the exit code, None on time-out."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                               env=child_environment(), start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def child_command(bench, settings, phase):
    command = [sys.executable, str(Path(__file__).resolve()), "--single", bench["path"],
               "--name", bench["name"], "--build", str(settings["build_root"]),
               "--make-jobs", str(settings["make_jobs"]), "--phase", phase]
    if settings["test"]:
        command += ["--test", settings["test"]]
    if settings["coverage"]:
        command.append("--coverage")
    if settings["relative"]:
        command.append("--relative")
    if settings["seed_models"]:
        command += ["--seed-models", str(settings["seed_models"])]
    return command


def build_model(key, benches, settings):
    """Build one model for every bench that shares it. Returns (key, outcome)."""
    model_dir = settings["build_root"] / "models" / key
    model_dir.mkdir(parents=True, exist_ok=True)
    log_path = model_dir / "build.log"
    # A build gets at least BUILD_TIME_LIMIT, because the time limit of a short bench is no
    # measure of its model. An rfa_top build ran past 600 s on a loaded 8-core machine.
    timeout = max([BUILD_TIME_LIMIT] + [bench.get("timeout_s", 600) for bench in benches])
    started = time.time()
    with open(log_path, "w") as log:
        code = run_child(child_command(benches[0], settings, "build"), log, timeout)
    outcome = dict(log=str(log_path), seconds=time.time() - started, code=code, error=None)
    if code is None:
        outcome["error"] = f"build timed out after {timeout} s"
    elif code:
        outcome["error"] = "build failed"
    return key, outcome


def clear_bench(bench, settings):
    """Remove what an earlier run left in the bench folder, so that no stale result or
    coverage file is read as this run's."""
    bench_dir = settings["build_root"] / bench["name"]
    bench_dir.mkdir(parents=True, exist_ok=True)
    for pattern in ("results.xml", "coverage.dat", "coverage_*.xml", "run.log"):
        for path in bench_dir.glob(pattern):
            path.unlink()


def run_bench(bench, settings, built):
    """Run the tests of a bench on its built model. Returns (bench, outcome)."""
    bench_dir = settings["build_root"] / bench["name"]
    results = bench_dir / "results.xml"
    log_path = bench_dir / "run.log"
    timeout = bench.get("timeout_s", 600)
    started = time.time()
    with open(log_path, "w") as log:
        log.write(f"model {built['log']}\n")
        log.flush()
        if built["error"]:
            code = built["code"]
        else:
            code = run_child(child_command(bench, settings, "test"), log, timeout)
    timed_out = code is None and not built["error"]
    outcome = dict(log=str(log_path), seconds=time.time() - started, code=code,
                   timed_out=timed_out, tests=[], failures={}, error=None)
    if built["error"]:
        outcome["error"] = f"{built['error']} (log {built['log']})"
        outcome["log"] = built["log"]
    elif timed_out:
        outcome["error"] = f"timed out after {timeout} s"
    if results.exists():
        try:
            outcome["tests"] = parse_junit(results)
            outcome["failures"] = failure_messages(results)
        except ET.ParseError as error:
            outcome["error"] = f"unreadable results: {error}"
    if not outcome["tests"] and outcome["error"] is None:
        outcome["error"] = "simulation failed" if code else "no tests ran"
    if code not in (0, None) and outcome["tests"] and outcome["error"] is None:
        outcome["error"] = f"simulator exited with {code}"
    return bench, outcome


def run_all(benches, settings, jobs):
    """Build every distinct model first, the largest first, and start the benches of a
    model as soon as it is built, the longest first. Returns ({bench name: outcome},
    {model key: build outcome})."""
    groups = {}
    for bench in benches:
        key = model_key(bench, settings)
        groups.setdefault(key, []).append(bench)
    for bench in benches:
        clear_bench(bench, settings)

    def size(key):
        return (groups[key][0]["toplevel"] != "rfa_top", -len(groups[key]))

    waiting = [(build_model, (key, groups[key], settings)) for key in sorted(groups, key=size)]
    outcomes = {}
    models = {}
    running = set()
    slots = JobSlots(jobs)
    try:
        with ThreadPoolExecutor(max_workers=slots.limit) as pool:
            while waiting or running:
                while waiting and slots.take(len(running)):
                    function, arguments = waiting.pop(0)
                    running.add(pool.submit(function, *arguments))
                # A token of make's job server can turn up at any time, so look again soon.
                done, running = wait(running, timeout=1 if waiting else None,
                                     return_when=FIRST_COMPLETED)
                slots.give_back(len(running))
                for future in done:
                    result = future.result()
                    if isinstance(result[0], str):
                        key, built = result
                        models[key] = dict(toplevel=groups[key][0]["toplevel"],
                                           seconds=built["seconds"], error=built["error"])
                        print(f"  {'model ' + key:<36} {built['seconds']:6.1f} s  "
                              f"{built['error'] or ''}", flush=True)
                        order = sorted(groups[key], key=lambda b: -b.get("timeout_s", 600))
                        waiting += [(run_bench, (bench, settings, built)) for bench in order]
                        continue
                    bench, outcome = result
                    outcomes[bench["name"]] = outcome
                    print(f"  {bench['name']:<24} {len(outcome['tests']):3d} tests "
                          f"{outcome['seconds']:6.1f} s  {outcome['error'] or ''}", flush=True)
    finally:
        slots.give_back(0)
    return outcomes, models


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


def failure_messages(path):
    """Test name -> [exception type, message] of every failed test. A test scored after
    the simulator stopped carries cocotb's SimFailure."""
    failures = {}
    for case in ET.parse(path).getroot().iter("testcase"):
        element = case.find("failure")
        if element is None:
            element = case.find("error")
        if element is not None:
            failures[case.get("name")] = [element.get("type", ""), element.get("message", "")]
    return failures


# KNOWN FAILURES

def read_known_failures():
    """<bench>::<test> -> (regular expression, reason). An entry starts with the test name
    at the start of a line, and indented message: and reason: lines follow it. The
    message stays on one line, and an indented line without a key continues the reason."""
    listed = {}
    problems = []
    if not KNOWN_FAILURES.exists():
        return listed, [f"{KNOWN_FAILURES.relative_to(ROOT)} is missing"]
    entries = []
    field = None
    for number, raw in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            field = None
            continue
        if not raw[0].isspace():
            if "::" not in line or " " in line:
                problems.append(f"known_failures.txt line {number} is not '<bench>::<test>'")
                entries.append(None)
                continue
            entries.append(dict(name=line, number=number, fields={}))
            field = None
            continue
        entry = entries[-1] if entries else None
        if entry is None:
            problems.append(f"known_failures.txt line {number} belongs to no test")
            continue
        key, colon, value = line.partition(":")
        if colon and key in ("message", "reason"):
            if key in entry["fields"]:
                problems.append(f"known_failures.txt line {number} repeats {key}:")
            field = key
            entry["fields"][key] = value.strip()
        elif field == "reason":
            entry["fields"][field] += " " + line
        else:
            problems.append(f"known_failures.txt line {number} is not 'message:' or 'reason:', "
                            f"or continues a message")
    for entry in filter(None, entries):
        where = f"known_failures.txt line {entry['number']} ({entry['name']})"
        missing = [key for key in ("message", "reason") if not entry["fields"].get(key)]
        if missing:
            problems.append(f"{where} has no {' or '.join(missing)}")
            continue
        if entry["name"] in listed:
            problems.append(f"{where} is listed twice")
            continue
        try:
            pattern = re.compile(entry["fields"]["message"])
        except re.error as error:
            problems.append(f"{where}: bad message expression ({error})")
            continue
        listed[entry["name"]] = (pattern, entry["fields"]["reason"])
    return listed, problems


def known_failure(listed, key, failure):
    """True when a failed test is listed and failed with the message it is listed with. A
    test scored after the simulator stopped is never a known failure, because the stop
    may have come from an assertion."""
    if key not in listed or failure is None:
        return False
    kind, message = failure
    return kind != "SimFailure" and listed[key][0].search(message) is not None


# RESULTS

def newest_source():
    newest = 0.0
    for part in ("rtl", "dv"):
        for path in (ROOT / part).rglob("*"):
            if path.is_file() and "__pycache__" not in path.parts:
                newest = max(newest, path.stat().st_mtime)
    return newest


def read_run(build_root, benches, test_filter):
    """Outcomes of the last run in a build folder, for the report of make test."""
    path = build_root / OUTCOMES
    if not path.is_file():
        raise BenchError(f"no test run in {build_root} ({OUTCOMES} is missing)")
    if path.stat().st_mtime < newest_source():
        raise BenchError(f"the test run in {build_root} is older than a file under rtl/ or dv/")
    run = json.loads(path.read_text())
    if run["test"] != test_filter:
        raise BenchError(f"the test run in {build_root} was made with --test {run['test']!r}")
    missing = [bench["name"] for bench in benches if bench["name"] not in run["outcomes"]]
    if missing:
        raise BenchError(f"the test run in {build_root} has no result for {', '.join(missing)}")
    return run["outcomes"]


def summarize(benches, problems, outcomes):
    listed, list_problems = read_known_failures()
    rows = []
    failed_benches = []
    for bench in benches:
        outcome = outcomes[bench["name"]]
        failures = outcome.get("failures", {})
        for test, status in outcome["tests"]:
            rows.append((bench["name"], test, status, failures.get(test)))
        # A stopped simulator fails its bench even when every test in it is listed, because
        # the stop is most often an assertion, and the tests after it did not run.
        if outcome["error"]:
            error = outcome["error"]
            stopped = [test for test, status in outcome["tests"]
                       if (failures.get(test) or [""])[0] == "SimFailure"]
            if stopped:
                error += f", stopped in {stopped[0]}"
            failed_benches.append((bench["name"], error, outcome["log"]))

    passed = 0
    failed = 0
    known = 0
    unexpected = 0
    listed_passing = []
    print()
    print(f"{'bench::test':<60} result")
    for bench_name, test, status, failure in rows:
        key = f"{bench_name}::{test}"
        if status == "pass":
            passed += 1
            result = "pass"
            if key in listed:
                result = "pass (listed but passing)"
                listed_passing.append(key)
        else:
            failed += 1
            message = failure[1].splitlines()[0] if failure and failure[1] else ""
            if known_failure(listed, key, failure):
                known += 1
                result = f"known failure ({status}): {listed[key][1]}"
            elif failure and failure[0] == "SimFailure":
                unexpected += 1
                result = "fail: the simulator had stopped"
            else:
                unexpected += 1
                result = status if status == "fail" else f"fail ({status})"
                if key in listed:
                    result += ", not with its listed message"
                if message:
                    result += f": {message}"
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
    print(f"known failures: {known} (listed in dv/known_failures.txt with their messages)")
    if listed_passing:
        print(f"listed but passing: {len(listed_passing)} ({', '.join(listed_passing)})")
    if not rows:
        print("no tests ran")
    print(f"{passed} passed, {failed} failed")
    return 1 if (unexpected or not rows) else 0


# MAIN

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--filter", default="", help="run only benches whose name contains this")
    parser.add_argument("--bench", help="run only the benches of exactly these names, "
                        "separated by commas")
    parser.add_argument("-j", type=int, default=int(os.environ.get("JOBS", "2")),
                        help="models built and benches run in parallel")
    parser.add_argument("--build", help="build folder (default build, or build/coverage "
                        "with --coverage)")
    parser.add_argument("--make-jobs", type=int, default=2, help="make -j inside one build")
    parser.add_argument("--coverage", action="store_true",
                        help="build with Verilator line and user coverage")
    parser.add_argument("--relative", action="store_true",
                        help="give Verilator source paths relative to the repository root")
    parser.add_argument("--seed-models", default="",
                        help="start each model build from the same model in this folder")
    parser.add_argument("--test", default=None,
                        help="run only the tests whose name matches this regular expression")
    parser.add_argument("--report", action="store_true",
                        help="run nothing and report the last run in the build folder")
    parser.add_argument("--no-report", action="store_true",
                        help="run and keep the results for a later --report, and pass "
                        "whenever the run finished")
    parser.add_argument("--single", help=argparse.SUPPRESS)
    parser.add_argument("--phase", choices=("build", "test"), help=argparse.SUPPRESS)
    parser.add_argument("--name", help=argparse.SUPPRESS)
    args = parser.parse_args()
    default_build = ROOT / "build" / "coverage" if args.coverage else ROOT / "build"
    build_root = Path(args.build or default_build).resolve()

    settings = dict(build_root=build_root, make_jobs=args.make_jobs, coverage=args.coverage,
                    relative=args.relative, seed_models=args.seed_models, test=args.test)
    if args.single:
        declared = read_bench(Path(args.single))
        entries = declared if isinstance(declared, list) else [declared]
        for entry in entries:
            bench = dict(entry)
            bench.setdefault("name", Path(args.single).stem[len("test_"):])
            if bench["name"] == args.name:
                bench["path"] = args.single
                run_single(bench, build_root, args.make_jobs, settings, args.test, args.phase)
                return 0
        print(f"bench {args.name} not found in {args.single}")
        return 1

    benches, problems = discover()
    if args.bench:
        wanted = args.bench.split(",")
        unknown = sorted(set(wanted) - {b["name"] for b in benches})
        if unknown:
            print(f"fail: no bench named {', '.join(unknown)}")
            return 1
        benches = [b for b in benches if b["name"] in wanted]
    benches = [b for b in benches if args.filter in b["name"]]

    if args.report:
        try:
            outcomes = read_run(build_root, benches, args.test)
        except (BenchError, OSError, ValueError, KeyError) as error:
            print(f"fail: {error}")
            return 1
        return summarize(benches, problems, outcomes)

    (build_root / OUTCOMES).unlink(missing_ok=True)
    build_root.mkdir(parents=True, exist_ok=True)
    outcomes, models = run_all(benches, settings, args.j)
    run = dict(test=args.test, coverage=args.coverage, outcomes=outcomes, models=models)
    (build_root / OUTCOMES).write_text(json.dumps(run, indent=1) + "\n")
    if args.no_report:
        print(f"results kept in {build_root / OUTCOMES}")
        return 0
    return summarize(benches, problems, outcomes)


if __name__ == "__main__":
    sys.exit(main())
