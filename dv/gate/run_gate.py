#!/usr/bin/env python3
"""Run the reset check and the top-level smoke test on a synthesized netlist."""

import argparse
import glob
import os
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TESTS = {
    "test_gate_reset": ROOT / "dv" / "gate",
    "test_top_smoke": ROOT / "dv" / "tests" / "top",
}

# Single-bit outputs checked in a unit run. rfa_err has no valid or ready output, so the
# interrupt is its control output.
CONTROL = re.compile(r"(_valid|_credit|_ready|_err)$|^irq$")


def cell_models(flow_home):
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(glob.glob(str(folder / "*RVT*.v"))) + [str(folder / "empty.v")]
    missing = [model for model in models if not Path(model).is_file()]
    if len(models) < 2 or missing:
        sys.exit(f"run_gate: no ASAP7 cell models in {folder}")
    return models


def unit_ports(netlist, top):
    """Inputs and control outputs of a unit, from the netlist that Yosys wrote."""
    text = Path(netlist).read_text()
    body = re.search(rf"^module {re.escape(top)}\s*\(.*?^endmodule", text, re.S | re.M)
    if body is None:
        sys.exit(f"run_gate: no module {top} in {netlist}")
    inputs, outputs = [], []
    for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[[^]]+\]\s*)?(\w+);",
                                             body.group(0), re.M):
        if direction == "input" and name not in ("clk", "rst_n"):
            inputs.append(name)
        elif direction == "output" and not width and CONTROL.search(name):
            outputs.append(name)
    if not inputs or not outputs:
        sys.exit(f"run_gate: no ports of {top} found in {netlist}")
    return inputs, outputs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", nargs="+", help="netlist, or RTL files with --define")
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", default="rfa_top",
                        help="a unit gets the reset check alone, on its valid, credit, "
                        "ready and error outputs")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--define", action="append", default=[],
                        help="define for an RTL run of the same set-up")
    args = parser.parse_args()

    import cocotb_tools.runner as runner_api

    sources = [str(Path(path).resolve()) for path in args.netlist]
    missing = [path for path in sources if not Path(path).is_file()]
    if missing:
        sys.exit(f"run_gate: missing {missing}")
    sources += cell_models(args.flow_home)
    sources += sorted(str(path) for path in (ROOT / "syn" / "models").glob("*.v"))

    tests = TESTS
    environment = {}
    if args.top != "rfa_top":
        tests = {"test_gate_reset": TESTS["test_gate_reset"]}
        inputs, outputs = unit_ports(sources[0], args.top)
        environment = {"RFA_GATE_INPUTS": " ".join(inputs),
                       "RFA_GATE_OUTPUTS": " ".join(outputs)}

    build = Path(args.build).resolve()
    sys.path[:0] = [str(folder) for folder in TESTS.values()] + [str(ROOT / "dv")]

    # The cell models carry their own timescale. Everything else takes the same one, so
    # the testbench clock of 10 ns keeps its meaning.
    runner = runner_api.get_runner("icarus")
    runner.build(
        sources=sources,
        includes=[str(ROOT / "rtl")],
        defines={name: 1 for name in args.define},
        hdl_toplevel=args.top,
        build_dir=build,
        timescale=("1ns", "10ps"),
        always=True,
    )

    # ONE SIMULATION PER MODULE
    # The reset check needs a netlist that has never been clocked, so it cannot follow
    # another test in the same simulation.
    failed = []
    for module in tests:
        results = build / module / "results.xml"
        if results.exists():
            results.unlink()
        runner.test(
            test_module=module,
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            build_dir=build,
            test_dir=build / module,
            seed=1,
            results_xml=str(results),
            timescale=("1ns", "10ps"),
            extra_env=environment,
        )
        cases = list(ET.parse(results).getroot().iter("testcase")) if results.exists() else []
        if not cases:
            failed.append(f"{module} (no results)")
        for case in cases:
            passed = case.find("failure") is None and case.find("error") is None
            print(f"run_gate: {module}.{case.get('name')} {'PASS' if passed else 'FAIL'}")
            if not passed:
                failed.append(f"{module}.{case.get('name')}")

    if failed:
        sys.exit(f"run_gate: FAIL: {', '.join(failed)}")
    print("run_gate: PASS")

if __name__ == "__main__":
    main()
