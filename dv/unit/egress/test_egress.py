# =============================================================================
# test_egress.py : csw_egress unit runs, upstream and downstream widths
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

FILES = ["csw_pkg.sv", "csw_egress_launch.sv", "csw_egress_reader.sv", "csw_egress_slots.sv", "csw_egress.sv"]


def test_egress_up():
    failures = run_unit("egress_up", "csw_egress", FILES, "egress_cases",
                        Path(__file__).resolve().parent, {"PORT_ID": 0, "BEAT_DW": 8})
    assert not failures, "\n".join(failures)


def test_egress_dn():
    failures = run_unit("egress_dn", "csw_egress", FILES, "egress_cases",
                        Path(__file__).resolve().parent, {"PORT_ID": 3, "BEAT_DW": 4})
    assert not failures, "\n".join(failures)
