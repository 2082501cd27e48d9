# =============================================================================
# test_report_unit.py : csw_err_report unit run
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402


def test_report_unit():
    failures = run_unit("err_report", "csw_err_report", ["csw_pkg.sv", "csw_err_report.sv"],
                        "err_report_cases", Path(__file__).resolve().parent)
    assert not failures, "\n".join(failures)
