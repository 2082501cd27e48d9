# =============================================================================
# test_ingress.py : csw_ingress unit runs, port 0 and a downstream pair
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

FILES = ["csw_pkg.sv", "csw_ingress_pkg.sv", "csw_ingress_decode.sv", "csw_ingress_wbuf.sv",
         "csw_ingress_bcast.sv", "csw_ingress_decide.sv", "csw_ingress_port.sv",
         "csw_ingress.sv"]


def test_ingress_up():
    failures = run_unit("ingress_up", "csw_ingress", FILES, "ingress_cases",
                        Path(__file__).resolve().parent, {"PORT_ID": 0, "MEMBERS": 1, "BEAT_DW": 8})
    assert not failures, "\n".join(failures)


def test_ingress_dn():
    failures = run_unit("ingress_dn", "csw_ingress", FILES, "ingress_cases",
                        Path(__file__).resolve().parent, {"PORT_ID": 1, "MEMBERS": 2, "BEAT_DW": 4})
    assert not failures, "\n".join(failures)
