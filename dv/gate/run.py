#!/usr/bin/env python3
# =============================================================================
# run.py : Icarus runs of the synthesized csw_top netlist
# =============================================================================

import argparse
import os
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
GATE_DIR  = Path(__file__).resolve().parent
DV_DIR    = GATE_DIR.parent
REPO_DIR  = DV_DIR.parent
TOPLEVEL  = "csw_top"
TOP_RTL   = REPO_DIR / "rtl" / "csw_top.sv"
MACROS    = GATE_DIR / "fakeram7_models.v"

# Standard cells as the platform ships them; empty.v stands in for tap and
# filler cells. dff.v is left out because it repeats the flops of the SEQ file
# without their unknown-state handling.
CELL_GLOB = "asap7sc7p5t_*_RVT_*.v"
CELL_DIR  = Path("platforms") / "asap7" / "verilog" / "stdcell"

for entry in (DV_DIR, DV_DIR / "tests", GATE_DIR):
    if str(entry) not in sys.path:
        sys.path.insert(0, str(entry))


# -----------------------------------------------------------------------------
# Top-level ports, read from the RTL so that a new port is checked too
# -----------------------------------------------------------------------------
def top_ports(direction: str) -> list[str]:
    """Names of the ports of csw_top in one direction, in RTL order."""
    text = TOP_RTL.read_text()
    header = text[text.index("module csw_top"):text.index(");")]
    return re.findall(rf"^\s*{direction}\s+logic\s*(?:\[[^\]]*\])?\s*(\w+)", header, re.M)


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def cell_files() -> list[Path]:
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("gate: FLOW_HOME is not set")
    directory = Path(flow) / CELL_DIR
    cells = sorted(directory.glob(CELL_GLOB))
    if not cells or not (directory / "empty.v").is_file():
        sys.exit(f"gate: no standard cell models under {directory}")
    return cells + [directory / "empty.v"]


def main() -> int:
    parser = argparse.ArgumentParser(description="Run a cocotb module on the gate-level netlist")
    parser.add_argument("module", help="cocotb test module in dv/gate")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if not args.netlist.is_file():
        sys.exit(f"gate: no netlist at {args.netlist}")
    build = args.build.resolve()
    runner = get_runner("icarus")

    start = time.monotonic()
    runner.build(
        sources=[args.netlist.resolve(), MACROS] + cell_files(),
        hdl_toplevel=TOPLEVEL,
        build_dir=build,
        timescale=("1ps", "1ps"),
        log_file=build / "build.log",
    )
    print(f"gate: Icarus build {time.monotonic() - start:.0f} s")

    results = build / f"{args.module}.results.xml"
    results.unlink(missing_ok=True)
    start = time.monotonic()
    try:
        runner.test(
            test_module=args.module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=build,
            test_dir=build / args.module,
            results_xml=str(results),
            seed=args.seed,
            log_file=build / f"{args.module}.log",
        )
    except BaseException:
        # The runner exits on failed tests; the results file tells the rest
        pass
    print(f"gate: {args.module} {time.monotonic() - start:.0f} s, log in {build / (args.module + '.log')}")

    if not results.is_file():
        print(f"gate: {args.module} did not finish")
        return 1
    failed = 0
    count = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        count += 1
        for bad in list(case.iter("failure")) + list(case.iter("error")):
            failed += 1
            print(f"gate: {case.get('name')} FAIL: {bad.get('message') or (bad.text or '').strip()[:2000]}")
    if count == 0:
        print(f"gate: {args.module} ran no test")
        return 1
    print(f"gate: {args.module} {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
