# =============================================================================
# test_fc.py : csw_fc unit run
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

FILES = ["csw_pkg.sv", "csw_fc_pool.sv", "csw_fc_update.sv",
         "csw_fc_partner.sv", "csw_fc.sv"]


def test_fc():
    failures = run_unit("fc", "csw_fc", FILES, "fc_cases", Path(__file__).resolve().parent)
    assert not failures, "\n".join(failures)
