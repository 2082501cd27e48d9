# =============================================================================
# test_queue_unit.py : pytest runner for the csw_queue unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

SOURCES = [
    "csw_pkg.sv",
    "csw_ram_sp.sv",
    "csw_queue_enq.sv",
    "csw_queue_stamp.sv",
    "csw_queue_ram.sv",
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
    failures = run_unit(f"queue_{build}", "csw_queue", SOURCES, "queue_tests",
                        Path(__file__).resolve().parent, BUILDS[build])
    assert not failures, "\n".join(failures)
