# =============================================================================
# test_svc_unit.py : csw_svc unit runs on every build
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

# The cases read the build from the environment the simulator inherits
BUILDS = {
    "default": (1, 1),
    "minimum": (0, 0),
    "hotplug": (1, 0),
    "intx":    (0, 1),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_svc_unit(build, monkeypatch):
    hotplug, intx = BUILDS[build]
    monkeypatch.setenv("SVC_HOTPLUG_EN", str(hotplug))
    monkeypatch.setenv("SVC_INTX_EN", str(intx))
    failures = run_unit(f"svc-{build}", "csw_svc", ["csw_pkg.sv", "csw_sync.sv", "csw_svc.sv"],
                        "svc_cases", Path(__file__).resolve().parent,
                        parameters={"HOTPLUG_EN": hotplug, "INTX_EN": intx})
    assert not failures, "\n".join(failures)
