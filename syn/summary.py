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
    "bus": re.compile(
        rf"^bus (\S+) (\S+) (\S+) (\d+) (\d+) (\d+) (\d+) ({NUMBER}|none) (\S+) (\S+)$"),
}
REQUIRED = {
    "synth": ["cells", "macros", "area_um2", "setup_slack_ps", "hold_slack_ps"],
    "pnr": ["cells", "area_um2", "setup_slack_ps", "hold_slack_ps", "unrouted_nets",
            "drc_violations", "port_hold"],
    "boundary": ["arrival_limit_ps", "default_share_ps", "share_ps", "bus"],
}
CORNERS = ("WC", "BC")
# OpenSTA numbers its messages (Warning 198: ...) and OpenROAD tags them ([WARNING STA-0198]).
# A cell or module that is not found is linked as a black box, so it fails the target.
LOG_ERRORS = re.compile(r"^(Error|ERROR|\[ERROR)|"
                        r"(Warning( \d+)?:|\[WARNING [A-Z]+-\d+\]) .*(not found|unknown|unsupported)")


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
    limit = int(found["arrival_limit_ps"][0][0])
    default_share = int(found["default_share_ps"][0][0])
    shares = {signal: int(share) for signal, share in found["share_ps"]}

    def worst_first(bus):
        arrival = bus[7]
        return (arrival == "none", -float(arrival) if arrival != "none" else 0, bus[0], bus[2])

    print(f"make {target}: {design} on ASAP7 at 2350 ps, arrivals at the slow corner")
    print(f"  {'sender':16s} {'receiver':16s} {'signal':22s} {'timed':>9s} {'arrival':>8s} "
          f"{'share':>6s}")
    problems = []
    timed = set()
    above_share = 0
    for bus in sorted(found["bus"], key=worst_first):
        signal, sender, receiver, bits, unread, constant, untimed, arrival, pin, start = bus
        bits, unread, constant, untimed = int(bits), int(unread), int(constant), int(untimed)
        share = shares.get(signal, default_share)
        allowed = max(share, limit)
        note = ""
        if untimed:
            problems.append(f"{untimed} bits of {signal} from {sender} to {receiver} have no "
                            "arrival")
        if arrival == "none":
            arrival_text = "none"
            if unread == bits:
                note = "not read"
            elif constant == bits:
                note = "constant"
            else:
                note = "not read or constant"
        else:
            timed.add(signal)
            arrival_text = f"{float(arrival):.1f}"
            if float(arrival) > allowed:
                note = f"FAIL, over {allowed} ps"
                problems.append(f"{signal} from {sender} to {receiver} arrives at {arrival_text} "
                                f"ps, over {allowed} ps ({start} to {pin})")
            elif share > limit:
                note = "exception"
            elif float(arrival) > share:
                note = "above its share"
                above_share += 1
        count = f"{bits - unread - constant - untimed}/{bits}"
        if note and arrival != "none":
            note += f", from {start}"
        print(f"  {sender:16s} {receiver:16s} {signal:22s} {count:>9s} {arrival_text:>8s} "
              f"{share:6d}  {note}".rstrip())

    for signal in sorted(shares):
        if signal not in timed:
            problems.append(f"no timed pin of {signal}, which has a share in the constraints")
    print(f"  {len(found['bus'])} buses, {above_share} above their share and within {limit} ps")
    if problems:
        fail(target, ", ".join(problems))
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
