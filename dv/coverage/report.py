#!/usr/bin/env python3
"""Merge the coverage data of every bench and check it against the goals."""

import argparse
import re
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
DEFAULT_EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN_MISSES = ROOT / "dv" / "coverage" / "known_misses.txt"
TEST_PLAN = ROOT / "doc" / "verification.rst"

# Kinds of Verilator coverage point, by the o= field. Every arm of an if, else-if chain,
# case or ?: is a branch. An if without else still gets an else point. A cover property
# (t=user) carries its label in o= instead.
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = {"block"}
POINT_TYPES = {"line", "branch", "user"}


class ReportError(Exception):
    pass


# READING VERILATOR DATA

def run_tool(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"{' '.join(command[:2])} failed with {result.returncode}: "
                          f"{result.stderr.strip()[-400:]}")
    return result.stdout


def read_points(path):
    """Every point of a coverage.dat file as a dict of its key fields plus its count."""
    points = []
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise ReportError(f"{path}: no SystemC::Coverage header")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(lines[1:], 2):
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path} line {number} cannot be parsed: {line[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path} line {number}: field without value {item!r}")
            fields[key] = value
        for key in ("f", "l", "n", "t", "o"):
            if key not in fields:
                raise ReportError(f"{path} line {number}: no {key}= field")
        if fields["t"] not in POINT_TYPES:
            raise ReportError(f"{path} line {number}: point type {fields['t']!r} not expected "
                              "(only line, branch and user coverage are built)")
        if fields["t"] != "user" and fields["o"] not in BRANCH_KINDS | LINE_KINDS:
            raise ReportError(f"{path} line {number}: point kind {fields['o']!r} not known")
        fields["count"] = int(match.group(2))
        fields["line"] = int(fields["l"])
        points.append(fields)
    return points


def read_info(path):
    """Line counts (DA records) per source file from an lcov file of verilator_coverage."""
    lines = defaultdict(dict)
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = raw.partition(":")
        if raw == "end_of_record":
            current = None
        elif tag == "TN":
            continue
        elif tag == "SF":
            current = value
        elif tag == "DA" and current is not None:
            line, _, count = value.partition(",")
            if not (line.isdigit() and count.isdigit()):
                raise ReportError(f"{path} line {number} cannot be parsed: {raw!r}")
            lines[current][int(line)] = int(count)
        elif tag in ("BRDA", "BRF", "BRH", "LF", "LH") and current is not None:
            continue
        else:
            raise ReportError(f"{path} line {number} cannot be parsed: {raw!r}")
    return lines


def files_read(folder):
    """Sources that Verilator read for the build in a bench folder."""
    names = set()
    for listing in folder.glob("V*__verFiles.dat"):
        for raw in listing.read_text().splitlines():
            if raw.startswith("S "):
                names.add(raw.rsplit('"', 2)[-2])
    return names


def unit_of(source):
    """The RTL unit file name of a source path, or None for checkers and includes."""
    path = Path(source)
    if not path.is_absolute():
        path = ROOT / path
    path = path.resolve()
    if path.parent == RTL.resolve() and re.fullmatch(r"rfa_\w+\.v", path.name):
        return path.name
    return None


# EXCLUSIONS

def read_exclusions(path):
    """Exclusions as (file, first line, last line, reason, text of the entry)."""
    if not path.is_file():
        raise ReportError(f"exclusion file {path} is missing")
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4:
            raise ReportError(f"{path.name} line {number}: expected "
                              "'file | first line text | last line text | reason'")
        name, first_text, last_text, reason = parts
        if len(reason.split()) < 4:
            raise ReportError(f"{path.name} line {number}: the reason is missing or too short")
        source = RTL / name
        if not source.is_file():
            raise ReportError(f"{path.name} line {number}: rtl/{name} does not exist")
        text = source.read_text().splitlines()
        starts = [index for index, row in enumerate(text, 1) if first_text in row]
        if len(starts) != 1:
            raise ReportError(f"{path.name} line {number}: {first_text!r} matches "
                              f"{len(starts)} lines of rtl/{name}, not exactly one")
        first = starts[0]
        last = first
        if last_text:
            ends = [index for index in range(first, len(text) + 1) if last_text in text[index - 1]]
            if not ends:
                raise ReportError(f"{path.name} line {number}: {last_text!r} not found after "
                                  f"line {first} of rtl/{name}")
            last = ends[0]
        entries.append(dict(file=name, first=first, last=last, reason=reason, number=number,
                            lines=0, branches=0))
    return entries


def excluded_by(entries, name, line):
    for entry in entries:
        if entry["file"] == name and entry["first"] <= line <= entry["last"]:
            return entry
    return None


# FUNCTIONAL COVERAGE

def read_known_misses(path):
    """Cover points known not to be hit: '<sva file:label | bin point:label>  <reason>'."""
    known = {}
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        # The name may hold single spaces (tuple bins), so two or more spaces end it.
        parts = re.split(r"\s{2,}", line, maxsplit=1)
        kind, _, name = parts[0].partition(" ")
        if len(parts) < 2 or kind not in ("sva", "bin") or not name:
            raise ReportError(f"{path} line {number} is not '<sva|bin> <name>  <reason>'")
        known[f"{kind} {name}"] = parts[1]
    return known


def test_plan_cover_points():
    """Cover point names listed in the Cover points table of the verification plan."""
    if not TEST_PLAN.is_file():
        raise ReportError(f"{TEST_PLAN.relative_to(ROOT)} is missing")
    lines = TEST_PLAN.read_text().splitlines()
    underline = re.compile(r"^([-=~^])\1{2,}$")
    start = next((index for index in range(len(lines) - 1) if lines[index] == "Cover points"
                  and underline.match(lines[index + 1])), None)
    if start is None:
        raise ReportError("the verification plan has no Cover points section")
    end = next((index for index in range(start + 2, len(lines) - 1)
                if lines[index].strip() and underline.match(lines[index + 1])), len(lines))
    section = "\n".join(lines[start:end])
    names = sorted(set(re.findall(r"``(rfa\.\w+)``", section)))
    if not names:
        raise ReportError("no cover point names found in the Cover points section")
    return names


def merge_functional(files, merged_path):
    from cocotb_coverage.coverage import merge_coverage

    labels = {}
    for path in files:
        for element in ET.parse(path).getroot().iter():
            if "bin" in element.attrib:
                known = labels.setdefault(element.attrib["abs_name"], element.attrib["bin"])
                if known != element.attrib["bin"]:
                    raise ReportError(f"{path}: bin {element.attrib['abs_name']} is "
                                      f"{element.attrib['bin']}, elsewhere {known}")
    merge_coverage(lambda message: None, str(merged_path), *[str(f) for f in files])
    points = {}
    for element in ET.parse(merged_path).getroot().iter():
        if "at_least" not in element.attrib:
            continue
        name = element.attrib["abs_name"]
        if name.startswith("top."):
            name = name[len("top."):]
        at_least = int(element.attrib["at_least"])
        bins = []
        for child in element:
            if "bin" not in child.attrib or "hits" not in child.attrib:
                raise ReportError(f"{merged_path}: {name} has an element without bin and hits")
            bins.append((child.attrib["bin"], int(child.attrib["hits"]), at_least))
        points[name] = bins
    return points


# REPORT

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="build folder of run_tests.py --coverage")
    parser.add_argument("--exclusions", default=str(DEFAULT_EXCLUSIONS))
    parser.add_argument("--test-status", help="file holding the exit status of the test run")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    out = build / "report"
    out.mkdir(parents=True, exist_ok=True)
    failures = []
    report_lines = []

    def say(text=""):
        print(text)
        report_lines.append(text)

    # BENCHES
    benches, problems = run_tests.discover()
    for where, problem in problems:
        failures.append(f"bench {where}: {problem}")
    say("Benches")
    say(f"  {'bench':<22} {'pass':>5} {'fail':>5}  code data  functional data")
    dat_files = []
    xml_files = []
    read = set()
    for bench in benches:
        folder = build / bench["name"]
        results = folder / "results.xml"
        tests = run_tests.parse_junit(results) if results.is_file() else []
        passed = sum(1 for _, status in tests if status == "pass")
        dat = folder / "coverage.dat"
        # Benches that share a model read its source list from the shared model folder.
        model = build / "models" / run_tests.model_key(bench, dict(coverage=True))
        read |= {unit_of(source) for source in files_read(folder) | files_read(model)}
        xmls = sorted(folder.glob("coverage_*.xml"))
        if dat.is_file():
            dat_files.append(dat)
        else:
            failures.append(f"bench {bench['name']} wrote no coverage.dat")
        xml_files += xmls
        say(f"  {bench['name']:<22} {passed:5d} {len(tests) - passed:5d}  "
            f"{'yes' if dat.is_file() else 'MISSING':<9}  {len(xmls) and 'yes' or 'none'}")
    if args.test_status:
        status_path = Path(args.test_status)
        status = status_path.read_text().strip() if status_path.is_file() else "missing"
        say(f"  test run exit status: {status} (failing tests are reported by make test)")
    say()

    if not dat_files:
        raise ReportError("no coverage.dat in any bench folder; run the benches with "
                          "dv/run_tests.py --coverage first")

    # MERGE
    merged = out / "merged.dat"
    info = out / "merged.info"
    run_tool(["verilator_coverage", "--write", str(merged)] + [str(f) for f in dat_files])
    run_tool(["verilator_coverage", "--write-info", str(info), str(merged)])
    run_tool(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)])
    points = read_points(merged)
    line_counts = read_info(info)

    exclusions = read_exclusions(Path(args.exclusions))

    # LINES
    units = sorted(path.name for path in RTL.glob("rfa_*.v"))
    line_total = defaultdict(int)
    line_hit = defaultdict(int)
    missed_lines = defaultdict(list)
    for source, counts in line_counts.items():
        name = unit_of(source)
        if name is None:
            continue
        for line, count in counts.items():
            entry = excluded_by(exclusions, name, line)
            if entry:
                entry["lines"] += 1
                continue
            line_total[name] += 1
            if count:
                line_hit[name] += 1
            else:
                missed_lines[name].append(line)

    # BRANCHES
    # Instances of one module are merged, so an arm is hit when any instance took it.
    arms = defaultdict(int)
    covers = defaultdict(int)
    for point in points:
        if point["t"] == "user":
            covers[(point["f"], point["line"], point["o"])] += point["count"]
            continue
        name = unit_of(point["f"])
        if name is None or point["o"] not in BRANCH_KINDS:
            continue
        arms[(name, point["line"], point["n"], point["o"])] += point["count"]
    branch_total = defaultdict(int)
    branch_hit = defaultdict(int)
    for (name, line, _, _), count in arms.items():
        entry = excluded_by(exclusions, name, line)
        if entry:
            entry["branches"] += 1
            continue
        branch_total[name] += 1
        if count:
            branch_hit[name] += 1

    say("Code coverage per unit (excluded lines and arms left out)")
    say(f"  {'unit':<22} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name in units:
        if not line_total[name] and not branch_total[name]:
            if name in read:
                say(f"  {name:<22} nothing to measure (instances and assigns only, or excluded)")
            else:
                failures.append(f"unit {name} was built by no bench")
                say(f"  {name:<22} NOT BUILT")
            continue
        branches = "     -" if not branch_total[name] else \
            f"{percent(branch_hit[name], branch_total[name]):6.1f}"
        say(f"  {name:<22} {line_hit[name]:6d}/{line_total[name]:<6d} "
            f"{percent(line_hit[name], line_total[name]):6.1f} "
            f"{branch_hit[name]:6d}/{branch_total[name]:<6d} {branches}")
    lines_hit = sum(line_hit.values())
    lines_all = sum(line_total.values())
    branches_hit = sum(branch_hit.values())
    branches_all = sum(branch_total.values())
    say(f"  {'total':<22} {lines_hit:6d}/{lines_all:<6d} {percent(lines_hit, lines_all):6.1f} "
        f"{branches_hit:6d}/{branches_all:<6d} {percent(branches_hit, branches_all):6.1f}")
    say(f"  unhit lines and arms are marked in {out / 'annotated'}")
    say()

    say("Exclusions")
    for entry in exclusions:
        say(f"  rtl/{entry['file']} lines {entry['first']}-{entry['last']}: "
            f"{entry['lines']} lines, {entry['branches']} arms. {entry['reason']}")
        if not entry["lines"] and not entry["branches"]:
            failures.append(f"exclusion on line {entry['number']} removes nothing")
    if not exclusions:
        say("  none")
    say()

    known = read_known_misses(KNOWN_MISSES)
    used_known = set()

    say("SystemVerilog cover properties")
    covers_hit = 0
    covers_known = 0
    for (source, line, label), count in sorted(covers.items()):
        covers_hit += bool(count)
        key = f"sva {Path(source).name}:{label}"
        note = ""
        if not count and key in known:
            covers_known += 1
            used_known.add(key)
            note = f"  known miss: {known[key]}"
        say(f"  {Path(source).name + ':' + str(line):<28} {label:<26} {count:9d}{note}")
    if not covers:
        say("  none built")
    say()

    say("Functional cover points of the verification plan")
    wanted = test_plan_cover_points()
    functional = merge_functional(xml_files, out / "functional.xml") if xml_files else {}
    functional_rows = []
    for name in wanted:
        if name not in functional:
            failures.append(f"cover point {name} has no data")
            say(f"  {name:<24} no data")
            functional_rows.append((name, 0, 0, 0))
            continue
        bins = functional[name]
        hit = sum(1 for _, hits, at_least in bins if hits >= at_least)
        listed = 0
        say(f"  {name:<24} {hit:3d}/{len(bins):<3d} bins hit")
        for label, hits, at_least in bins:
            if hits < at_least:
                key = f"bin {name}:{label}"
                if key in known:
                    listed += 1
                    used_known.add(key)
                    say(f"      missed {label} (known miss: {known[key]})")
                else:
                    say(f"      missed {label}")
        functional_rows.append((name, hit, len(bins), listed))
    if not xml_files:
        failures.append("no coverage_<bench>.xml was written by any bench")
    say()

    # SUMMARY
    line_percent = percent(lines_hit, lines_all)
    branch_percent = percent(branches_hit, branches_all)
    checks = [
        ("line", f"{line_percent:5.1f}% ({lines_hit}/{lines_all})", f"{LINE_GOAL:.0f}%",
         line_percent >= LINE_GOAL and lines_all > 0),
        ("branch", f"{branch_percent:5.1f}% ({branches_hit}/{branches_all})",
         f"{BRANCH_GOAL:.0f}%", branch_percent >= BRANCH_GOAL and branches_all > 0),
        ("sva cover", f"{covers_hit}/{len(covers)} hit, {covers_known} known miss",
         "every one", covers_hit + covers_known == len(covers)),
    ]
    for name, hit, size, listed in functional_rows:
        checks.append((name, f"{hit}/{size} bins, {listed} known miss", "every bin",
                       size > 0 and hit + listed == size))
    for key in sorted(set(known) - used_known):
        say(f"  listed as a known miss but hit or not present: {key}")
    say("Summary (make coverage)")
    for name, measured, goal, ok in checks:
        say(f"  {name:<24} {measured:<22} goal {goal:<10} {'PASS' if ok else 'FAIL'}")
        if not ok:
            failures.append(f"{name} {measured.strip()} under the goal of {goal}")
    for failure in dict.fromkeys(failures):
        say(f"  fail: {failure}")
    say(f"make coverage: {'FAIL' if failures else 'PASS'}")
    (out / "report.txt").write_text("\n".join(report_lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ImportError, ET.ParseError, UnicodeDecodeError) as error:
        print(f"make coverage: FAIL ({error})")
        sys.exit(1)
