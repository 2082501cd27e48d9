# =============================================================================
# test_cfg.py : csw_cfg and csw_err unit runs
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

CASE_DIR = Path(__file__).resolve().parent


@pytest.mark.parametrize("hotplug_en,intx_en", [(1, 1), (0, 0), (1, 0), (0, 1)])
def test_cfg(hotplug_en, intx_en):
    files = ["csw_pkg.sv", "csw_cfg_pkg.sv", "csw_cfg_bridge.sv", "csw_cfg.sv"]
    failures = run_unit(f"cfg-hotplug{hotplug_en}-intx{intx_en}", "csw_cfg", files, "cfg_cases",
                        CASE_DIR, parameters={"INTX_EN": intx_en, "HOTPLUG_EN": hotplug_en})
    assert not failures, "\n".join(failures)


def test_err():
    files = ["csw_pkg.sv", "csw_err_report.sv", "csw_err_writer.sv", "csw_err_flush.sv", "csw_err.sv"]
    failures = run_unit("err", "csw_err", files, "err_cases", CASE_DIR)
    assert not failures, "\n".join(failures)
