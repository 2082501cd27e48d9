# =============================================================================
# test_fc_rate.py : upstream write rate run on csw_top
# =============================================================================

import shlex
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import VerilatorControlFile, get_runner

CASE_DIR = Path(__file__).resolve().parent
DV_DIR   = CASE_DIR.parents[1]
for entry in (str(DV_DIR), str(CASE_DIR)):
    if entry not in sys.path:
        sys.path.insert(0, entry)

from test_top import (BUILD, COVERAGE, SEED, SELECTION, TOPLEVEL, VERILATOR_ARGS, WAIVERS,  # noqa: E402
                      build_dir, coverage_file, file_list, rtl_dir, sim_plusargs)

NAMES = ("fc_rate", "test_one_endpoint_upstream", "test_four_endpoints_upstream",
         "test_four_endpoints_after_one")


@pytest.mark.skipif(bool(SELECTION) and not set(SELECTION) & set(NAMES),
                    reason="not selected by TESTS")
def test_fc_rate(capsys):
    directory = rtl_dir()
    sources, includes = file_list(directory)
    if WAIVERS.is_file():
        sources = [VerilatorControlFile(WAIVERS)] + sources
    out = build_dir(directory)
    runner = get_runner("verilator")
    runner.build(sources=sources, includes=includes, hdl_toplevel=TOPLEVEL,
                 build_args=VERILATOR_ARGS + shlex.split(BUILD), build_dir=out,
                 timescale=("1ps", "1ps"), log_file=out / "build.log")

    names = [name for name in SELECTION if name.startswith("test_")]
    results = out / "fc_rate.results.xml"
    results.unlink(missing_ok=True)
    plusargs = sim_plusargs(out, "fc_rate")
    try:
        runner.test(test_module="fc_rate", hdl_toplevel=TOPLEVEL, hdl_toplevel_lang="verilog",
                    build_dir=out, test_dir=out / "fc_rate", results_xml=str(results), seed=SEED,
                    test_filter=(r"\.(" + "|".join(names) + r")$") if names else None,
                    plusargs=plusargs, log_file=out / "fc_rate.log")
    except BaseException:
        pass

    text = (out / "fc_rate.log").read_text(errors="replace") if (out / "fc_rate.log").is_file() else ""
    with capsys.disabled():
        for line in text.splitlines():
            if "RATE " in line:
                print(f"\nfc_rate: RATE{line.split('RATE', 1)[1]}", end="")
        print()
    assert results.is_file(), "the simulator did not finish"
    failures = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        for bad in list(case.iter("failure")) + list(case.iter("error")):
            failures.append(f"{case.get('name')}: {bad.get('message') or ''}")
    stops = [line.strip() for line in text.splitlines() if "%Error" in line][:5]
    assert not failures and not stops, "\n".join(stops + failures)
    if COVERAGE:
        assert coverage_file(out, "fc_rate").is_file(), "no coverage data written"
