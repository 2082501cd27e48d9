# =============================================================================
# test_store_unit.py : pytest runner for the csw_store unit tests
# =============================================================================

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

UNIT_DIR = Path(__file__).resolve().parent
REPO     = UNIT_DIR.parents[2]
RTL_DIR  = Path(os.environ.get("CSW_RTL_DIR", REPO / "rtl")).resolve()
SEED     = int(os.environ.get("SEED", "1") or "1")

SOURCES = [
    "csw_pkg.sv",
    "csw_rr_arb.sv",
    "csw_ram_sp.sv",
    "csw_store_bank.sv",
    "csw_store_alloc.sv",
    "csw_store_discard.sv",
    "csw_store.sv",
]

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS = {
    "full":  ({"PORTS": 5, "CELLS": 1024, "BANKS": 4},
              "test_first_cycle_and_chain_rate,test_writer_full_rate,test_random_traffic,"
              "test_bank_contention,test_long_discards"),
    "small": ({"PORTS": 2, "CELLS": 4, "BANKS": 2},
              "test_small_store"),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_store(build):
    parameters, testcases = BUILDS[build]
    tag        = build if RTL_DIR == (REPO / "rtl").resolve() else f"{build}-{RTL_DIR.name}"
    root       = os.environ.get("CSW_UNIT_BUILD_DIR", "")
    build_dir  = (Path(root).resolve() if root else REPO / "build" / "unit") / f"store_{tag}"
    runner     = get_runner("verilator")
    runner.build(
        sources=[RTL_DIR / name for name in SOURCES],
        hdl_toplevel="csw_store",
        parameters=parameters,
        build_args=["--assert", "--x-initial", "unique", "--x-assign", "unique",
                    "-Wno-fatal", "-O2"],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        hdl_toplevel="csw_store",
        test_module="store_tests",
        testcase=testcases,
        test_dir=build_dir,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(UNIT_DIR), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} store tests failed"
