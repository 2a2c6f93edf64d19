#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from tb.defs import D  # noqa: E402

DEFS_FILE = ROOT / "rtl" / "rfa_defs.vh"
WIDTHS_FILE = ROOT / "rtl" / "rfa_widths.vh"

LOCALPARAM = re.compile(
    r"^\s*localparam\s+(?:integer\s+|\[\s*\d+\s*:\s*0\s*\]\s*)?(\w+)\s*=\s*([^;]+);\s*$")
DEFINE = re.compile(r"^\s*`define\s+(\w+)\s+(\S+)\s*$")
GUARD = re.compile(r"^\s*`(?:ifndef|define|endif)\s*\w*\s*$")
INCLUDE = re.compile(r'^\s*`include\s+"[\w.]+"\s*$')
SIZED = re.compile(r"^(\d+)?'([bdhBDH])([0-9a-fA-F_]+)$")

# ENCODINGS AND CHANNEL COUNTS INSIDE THE UNIT, NOT IN THE SPECIFICATION
NOT_IN_SPEC = {
    "RFA_WAY_STATE_W", "RFA_WS_INV", "RFA_WS_PEND", "RFA_WS_VALID", "RFA_WS_HELD",
    "RFA_WS_SNOOPED", "RFA_WS_REACQ", "RFA_SNOOP_KIND_W", "RFA_SK_MISS", "RFA_SK_IDLE",
    "RFA_SK_CHAIN", "RFA_SK_PEND", "RFA_SK_GONE", "RFA_DQ_CLASS_W", "RFA_DQ_NEW",
    "RFA_DQ_MERGE", "RFA_DQ_REPLAY", "RFA_DQ_OUTSIDE", "RFA_ALU_TAG_W", "RFA_NUM_EVENT",
    "RFA_NUM_HOLD", "RFA_TAG_UPD_NUM", "RFA_TAG_UPD_DATA_W", "RFA_REPLAY_DEPTH",
    "RFA_RPL_FREE_W", "RFA_IMM_DEPTH",
}


class CheckError(Exception):
    pass


def evaluate(text, known, where):
    text = text.strip()
    sized = SIZED.match(text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    name = text[1:] if text.startswith("`") else text
    if name in known:
        return known[name]
    raise CheckError(f"{where}: cannot evaluate {text!r}")


def read_widths(path):
    macros = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if not code.strip():
            continue
        where = f"{path.name}:{number}"
        match = DEFINE.match(code)
        if match:
            macros[match.group(1)] = evaluate(match.group(2), macros, where)
        elif not GUARD.match(code):
            raise CheckError(f"{where}: unparsed line {line.strip()!r}")
    return macros


def read_defs(path, macros):
    params = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if not code.strip() or INCLUDE.match(code) or GUARD.match(code):
            continue
        where = f"{path.name}:{number}"
        match = LOCALPARAM.match(code)
        if not match:
            raise CheckError(f"{where}: unparsed line {line.strip()!r}")
        params[match.group(1)] = evaluate(match.group(2), {**macros, **params}, where)
    return params


# RFA_X in a header is D.X in the testbench
def testbench_name(header_name):
    if header_name.startswith("RFA_"):
        return header_name[4:]
    return None


def compare(values, source):
    errors = []
    checked = 0
    skipped = []
    for name, value in values.items():
        if name in NOT_IN_SPEC:
            skipped.append(name)
            continue
        target = testbench_name(name)
        if target is None or not hasattr(D, target):
            errors.append(f"{source} {name}: no testbench value to compare with")
            continue
        expected = getattr(D, target)
        if value != expected:
            errors.append(f"{source} {name} = {value}, testbench {target} = {expected}")
        checked += 1
    if skipped:
        print(f"check_defs: {source} not compared, not in the specification: "
              f"{' '.join(skipped)}")
    return checked, errors


def main():
    parser = argparse.ArgumentParser(
        description="Compare the RTL definitions headers with the testbench encodings.")
    parser.add_argument("--defs", type=Path, default=DEFS_FILE)
    parser.add_argument("--widths", type=Path, default=WIDTHS_FILE)
    args = parser.parse_args()
    try:
        macros = read_widths(args.widths)
        params = read_defs(args.defs, macros)
    except (OSError, CheckError) as error:
        print(f"check_defs: FAIL: {error}")
        return 1
    if not macros or not params:
        print("check_defs: FAIL: a header declares nothing")
        return 1
    macro_count, macro_errors = compare(macros, args.widths.name)
    param_count, param_errors = compare(params, args.defs.name)
    errors = macro_errors + param_errors
    for error in errors:
        print(f"check_defs: {error}")
    verdict = "FAIL" if errors else "PASS"
    print(f"check_defs: {verdict}: {macro_count} macros and {param_count} localparams "
          f"compared, {len(errors)} disagree or have no mapping")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
