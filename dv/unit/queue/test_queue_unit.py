# =============================================================================
# test_queue_unit.py : pytest runner for the csw_queue unit tests
# =============================================================================

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

UNIT_DIR = Path(__file__).resolve().parent
REPO     = UNIT_DIR.parents[2]
RTL_DIR  = Path(os.environ.get("CSW_RTL_DIR", REPO / "rtl"))
RTL_DIR  = (RTL_DIR if RTL_DIR.is_absolute() else REPO / RTL_DIR).resolve()
SEED     = int(os.environ.get("SEED", "1") or "1")

SOURCES = [
    "csw_pkg.sv",
    "csw_rr_arb.sv",
    "csw_ram_sp.sv",
    "csw_queue.sv",
]

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS = {
    "full":  {"PORTS": 5, "CELLS": 1024, "BANKS": 4},
    "small": {"PORTS": 2, "CELLS": 4,    "BANKS": 2},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_queue(build):
    parameters = BUILDS[build]
    root       = os.environ.get("CSW_UNIT_BUILD_DIR", "")
    build_dir  = (Path(root).resolve() if root else REPO / "build" / "unit") / f"queue_{build}"
    runner     = get_runner("verilator")
    runner.build(
        sources=[RTL_DIR / name for name in SOURCES],
        hdl_toplevel="csw_queue",
        parameters=parameters,
        build_args=["--assert", "--x-initial", "unique", "--x-assign", "unique",
                    "-Wno-fatal", "-O2"],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        hdl_toplevel="csw_queue",
        test_module="queue_tests",
        test_dir=build_dir,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(UNIT_DIR), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} queue tests failed"
