#!/usr/bin/env python3
import argparse
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
PATTERNS = {
    "cells": re.compile(rf"^cells (\d+)$"),
    "macros": re.compile(rf"^macros (\d+)$"),
    "area_um2": re.compile(rf"^area_um2 ({NUMBER})$"),
    "setup_slack_ps": re.compile(rf"^setup_slack_ps (WC|BC) ({NUMBER})$"),
    "hold_slack_ps": re.compile(rf"^hold_slack_ps (WC|BC) ({NUMBER})$"),
    "reset_setup_slack_ps": re.compile(rf"^reset_setup_slack_ps (WC|BC) ({NUMBER})$"),
    "setup_path": re.compile(rf"^setup_path (WC|BC) ({NUMBER}) (\S+) (\S+)$"),
    "register_path": re.compile(rf"^register_path (WC|BC) ({NUMBER}) (\S+) (\S+)$"),
    "hold_path": re.compile(rf"^hold_path (WC|BC) ({NUMBER}) (\S+) (\S+)$"),
    "unit": re.compile(rf"^unit (\S+) (\d+) ({NUMBER}) ({NUMBER}|none) ({NUMBER}|none)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets (\d+)$"),
    "drc_violations": re.compile(r"^drc_violations (\d+)$"),
    "port_hold": re.compile(r"^port_hold (\d+) (\d+) (\d+)$"),
    "arrival_limit_ps": re.compile(r"^arrival_limit_ps (\d+)$"),
    "default_share_ps": re.compile(r"^default_share_ps (\d+)$"),
    "share_ps": re.compile(r"^share_ps (\S+) (\d+)$"),
    "unit_instance": re.compile(r"^unit_instance (\S+) (kept|flattened)$"),
    "bus": re.compile(
        rf"^bus (\S+) (\S+) (\S+) (\d+) (\d+) (\d+) (\d+) ({NUMBER}|none) (\S+) (\S+) "
        r"(register|macro|port|other|none)$"),
}
REQUIRED = {
    "synth": ["cells", "macros", "area_um2", "setup_slack_ps", "hold_slack_ps"],
    "pnr": ["cells", "area_um2", "setup_slack_ps", "hold_slack_ps", "unrouted_nets",
            "drc_violations", "port_hold"],
    "boundary": ["arrival_limit_ps", "default_share_ps", "share_ps", "unit_instance", "bus"],
}
CORNERS = ("WC", "BC")
# OpenSTA 3 numbers its warnings, so a cell without a library is caught by the black box it
# links in its place. Numbered warnings are not matched on "not found", because the fast
# libraries lack a few arcs of the slow ones (Warning 1111) in every run.
LOG_ERRORS = re.compile(r"^(Error|ERROR|\[ERROR)|Warning: .*(not found|unknown|unsupported)|"
                        r"Creating black box")


def fail(target, message):
    print(f"make {target}: FAIL: {message}")
    sys.exit(1)


def parse(target, path):
    found = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(target, f"no metrics file {path} ({error.strerror})")
    for number, line in enumerate(lines, 1):
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                found.setdefault(key, []).append(match.groups())
                break
        else:
            fail(target, f"unparsed line {number} of {path}: {line!r}")
    return found


def boundary(target, design, found):
    for key in ("arrival_limit_ps", "default_share_ps"):
        if len(found[key]) != 1:
            fail(target, f"metric {key} given {len(found[key])} times")
    limit = int(found["arrival_limit_ps"][0][0])
    default_share = int(found["default_share_ps"][0][0])
    shares = {signal: int(share) for signal, share in found["share_ps"]}
    keys = [(bus[0], bus[1], bus[2]) for bus in found["bus"]]
    if len(set(keys)) != len(keys):
        fail(target, "a bus is given twice for one sender and receiver")

    def worst_first(bus):
        arrival = bus[7]
        return (arrival == "none", -float(arrival) if arrival != "none" else 0, bus[0], bus[2])

    print(f"make {target}: {design} on ASAP7 at 2350 ps, arrivals at the slow corner")
    print(f"  {'sender':16s} {'receiver':16s} {'signal':22s} {'bits':>5s} {'timed':>5s} "
          f"{'unread':>6s} {'const':>5s} {'arrival':>8s} {'share':>6s}")
    problems = []
    timed = set()
    above_share = 0
    other_starts = []
    for bus in sorted(found["bus"], key=worst_first):
        signal, sender, receiver, bits, unread, constant, untimed, arrival, pin, start, kind = bus
        bits, unread, constant, untimed = int(bits), int(unread), int(constant), int(untimed)
        share = shares.get(signal, default_share)
        allowed = max(share, limit)
        notes = []
        if untimed:
            notes.append(f"FAIL, {untimed} bits untimed")
            problems.append(f"{untimed} bits of {signal} from {sender} to {receiver} have no "
                            "arrival")
        if arrival == "none":
            arrival_text = "none"
            if not untimed:
                notes.append("not read" if unread == bits else
                             "constant" if constant == bits else "not read or constant")
        else:
            timed.add(signal)
            arrival_text = f"{float(arrival):.1f}"
            if float(arrival) > allowed:
                notes.append(f"FAIL, over {allowed} ps")
                problems.append(f"{signal} from {sender} to {receiver} arrives at {arrival_text} "
                                f"ps, over {allowed} ps ({start} to {pin})")
            elif share > limit:
                notes.append("exception")
            elif float(arrival) > share:
                notes.append("above its share")
                above_share += 1
            if kind != "register":
                other_starts.append(signal)
                notes.append(f"starts at a {kind}")
            if notes:
                notes.append(f"from {start}")
        timed_bits = bits - unread - constant - untimed
        print(f"  {sender:16s} {receiver:16s} {signal:22s} {bits:5d} {timed_bits:5d} "
              f"{unread:6d} {constant:5d} {arrival_text:>8s} {share:6d}  "
              f"{', '.join(notes)}".rstrip())

    # Every unit must send and receive, or its ports were not found on the nets of the top.
    for unit, _ in found["unit_instance"]:
        for role, index in (("sends", 1), ("receives", 2)):
            if not any(bus[index] == unit for bus in found["bus"]):
                problems.append(f"{unit} {role} no bus")
    for signal in sorted(shares):
        if signal not in timed:
            problems.append(f"no timed pin of {signal}, which has a share in the constraints")
    flattened = [unit for unit, how in found["unit_instance"] if how == "flattened"]
    print(f"  {len(found['bus'])} buses, {above_share} above their share and within {limit} ps, "
          f"{len(other_starts)} with a latest path that does not start at a register"
          + (f", top-level cells counted in {', '.join(flattened)}" if flattened else ""))
    if problems:
        for problem in problems:
            print(f"  {problem}")
        fail(target, f"{len(problems)} of the problems above")
    print(f"make {target}: PASS")


def main():
    parser = argparse.ArgumentParser(
        description="Print the synthesis, layout or boundary summary and fail on a missing or "
        "unparsed metric.")
    parser.add_argument("--target", choices=sorted(REQUIRED), required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--log", help="tool log to scan for errors")
    parser.add_argument("metrics")
    args = parser.parse_args()
    target = args.target

    if args.log:
        try:
            log_lines = open(args.log).read().splitlines()
        except OSError as error:
            fail(target, f"no tool log {args.log} ({error.strerror})")
        for line in log_lines:
            if LOG_ERRORS.search(line):
                fail(target, f"tool log {args.log}: {line.strip()}")

    found = parse(target, args.metrics)
    for key in REQUIRED[target]:
        if key not in found:
            fail(target, f"metric {key} missing from {args.metrics}")
    if target == "boundary":
        boundary(target, args.design, found)
        return
    for key in ("setup_slack_ps", "hold_slack_ps"):
        if key in REQUIRED[target]:
            corners = {groups[0] for groups in found[key]}
            for corner in CORNERS:
                if corner not in corners:
                    fail(target, f"metric {key} has no {corner} corner")

    print(f"make {target}: {args.design} on ASAP7 at 2350 ps")
    print(f"  cells {found['cells'][0][0]}, area {float(found['area_um2'][0][0]):.1f} um2"
          + (f", RAM macros {found['macros'][0][0]}" if "macros" in found else ""))
    for corner in CORNERS:
        setup = dict(found["setup_slack_ps"])[corner]
        line = f"  {corner} worst setup slack {float(setup):.1f} ps"
        if "hold_slack_ps" in found:
            line += f", worst hold slack {float(dict(found['hold_slack_ps'])[corner]):.1f} ps"
        if "reset_setup_slack_ps" in found:
            reset = dict(found["reset_setup_slack_ps"]).get(corner)
            if reset is not None:
                line += f" (rst_n {float(reset):.1f} ps, unbuffered)"
        print(line)
    if "unit" in found:
        print("  unit              cells    area um2  WC setup ps  BC hold ps")
    for unit, cells, area, setup, hold in found.get("unit", []):
        print(f"  {unit:16s} {int(cells):7d} {float(area):10.1f} {setup:>12s} {hold:>11s}")
    for key, title in (("setup_path", "worst paths"),
                       ("register_path", "worst register-to-register paths"),
                       ("hold_path", "worst hold paths")):
        if key in found:
            print(f"  {title}:")
        for corner, slack, start, end in found.get(key, []):
            print(f"    {corner} {float(slack):8.1f} ps  {start} -> {end}")

    if target == "pnr":
        timed, unused, without_hold = found["port_hold"][0]
        print(f"  ports with a hold path {timed}, without a timing path {unused}")
        problems = []
        if int(without_hold) != 0:
            problems.append(f"{without_hold} ports with a setup path and no hold path")
        if int(found["unrouted_nets"][0][0]) != 0:
            problems.append(f"{found['unrouted_nets'][0][0]} unrouted nets")
        if int(found["drc_violations"][0][0]) != 0:
            problems.append(f"{found['drc_violations'][0][0]} router DRC violations")
        for key in ("setup_slack_ps", "hold_slack_ps"):
            for corner, slack in found[key]:
                if float(slack) < 0:
                    problems.append(f"negative {key.split('_')[0]} slack at {corner}")
        if problems:
            fail(target, ", ".join(problems))
        print(f"make {target}: PASS")


if __name__ == "__main__":
    main()
