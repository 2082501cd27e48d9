# =============================================================================
# unit_run.py : Verilator build and cocotb run of one unit
# =============================================================================

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

UNIT_DIR = Path(__file__).resolve().parent
REPO_DIR = UNIT_DIR.parents[1]
SEED     = int(os.environ.get("SEED", "1") or "1")
COVERAGE = os.environ.get("CSW_COVERAGE", "") not in ("", "0")

VERILATOR_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-CFLAGS", "-O2",
]
if COVERAGE:
    VERILATOR_ARGS += ["--coverage-line", "--coverage-user"]


def rtl_dir() -> Path:
    given = Path(os.environ.get("CSW_RTL_DIR", "rtl"))
    return given if given.is_absolute() else (REPO_DIR / given).resolve()


def build_root() -> Path:
    given = os.environ.get("CSW_UNIT_BUILD_DIR", "")
    return Path(given).resolve() if given else REPO_DIR / "build" / ("unit-coverage" if COVERAGE else "unit")


def run_unit(name: str, toplevel: str, files: list[str], module: str, case_dir: Path,
             parameters: dict | None = None, testcase: str | None = None) -> list[str]:
    """Build toplevel from rtl files and run cocotb module; return failures."""
    if str(case_dir) not in sys.path:
        sys.path.insert(0, str(case_dir))
    if str(UNIT_DIR) not in sys.path:
        sys.path.insert(0, str(UNIT_DIR))

    out = build_root() / name
    runner = get_runner("verilator")
    runner.build(
        sources=[rtl_dir() / item for item in files],
        hdl_toplevel=toplevel,
        build_args=VERILATOR_ARGS,
        parameters=parameters or {},
        build_dir=out,
        always=True,
        timescale=("1ps", "1ps"),
        log_file=out / "build.log",
    )

    results = out / "results.xml"
    results.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
    coverage = out / "coverage.dat"
    if COVERAGE:
        coverage.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage}")
    try:
        runner.test(
            test_module=module,
            testcase=testcase,
            hdl_toplevel=toplevel,
            build_dir=out,
            test_dir=out,
            results_xml=str(results),
            seed=SEED,
            plusargs=plusargs,
            log_file=out / "sim.log",
        )
    except BaseException:
        # A failed test ends the runner; the results file holds the verdicts.
        pass

    if not results.is_file():
        return ["no results file: the simulator did not finish"]
    failures = []
    count = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        count += 1
        for bad in list(case.iter("failure")) + list(case.iter("error")):
            failures.append(f"{case.get('name')}: {bad.get('message') or (bad.text or '')[:300]}")
    if count == 0:
        failures.append("no test ran")
    if COVERAGE and not coverage.is_file():
        failures.append("no coverage data written")
    return failures


# -----------------------------------------------------------------------------
# Packed struct helpers, fields listed from the most significant
# -----------------------------------------------------------------------------
def pack(fields: list[tuple[str, int]], values: dict) -> int:
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} exceeds {width} bits"
        word = (word << width) | value
    return word


def unpack(fields: list[tuple[str, int]], word: int) -> dict:
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def field(word: int, index: int, width: int) -> int:
    return (word >> (index * width)) & ((1 << width) - 1)


CFG_REQ = [("head_cell", 10), ("type1", 1), ("bus", 8), ("dev", 5), ("func", 3),
           ("reg_num", 10), ("first_be", 4), ("write", 1), ("wdata", 32), ("req_id", 16),
           ("tag", 10), ("tc", 3), ("attr", 3), ("req_data", 6)]

CPL_GEN = [("head_cell", 10), ("port", 3), ("cpl_id", 16), ("status", 3), ("with_data", 1),
           ("data", 32), ("byte_count", 12), ("lower_addr", 7), ("req_id", 16), ("tag", 10),
           ("tc", 3), ("attr", 3), ("ret_src", 3), ("ret_cls", 2), ("ret_data", 6)]

BRIDGE_CFG = [("io_en", 1), ("mem_en", 1), ("bus_master", 1), ("serr_en", 1),
              ("parity_resp", 1), ("pri_bus", 8), ("sec_bus", 8), ("sub_bus", 8),
              ("io_base", 20), ("io_limit", 20), ("mem_base", 12), ("mem_limit", 12),
              ("pref_base", 44), ("pref_limit", 44), ("mps", 3), ("d3hot", 1),
              ("bc_serr_en", 1)]

DESC = [("cell0", 10), ("cell1", 10), ("dwords", 8), ("tx_data", 6), ("ro", 1),
        ("stamp_src", 3), ("stamp", 11), ("ret_src", 3), ("ret_cls", 2), ("ret_data", 6)]

LINK = [("next0", 10), ("next1", 10), ("last", 1), ("dw_count", 4)]

BRIDGE_CFG_BITS = sum(width for _, width in BRIDGE_CFG)
