# =============================================================================
# test_store_unit.py : pytest runner for the csw_store unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_run import run_unit  # noqa: E402

SOURCES = [
    "csw_pkg.sv",
    "csw_ram_sp.sv",
    "csw_store_arb.sv",
    "csw_store_bank.sv",
    "csw_store_free.sv",
    "csw_store_discard.sv",
    "csw_store.sv",
]

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS = {
    "full":  ({"PORTS": 5, "CELLS": 1024, "BANKS": 4},
              "test_first_cycle_and_chain_rate,test_writer_full_rate,test_random_traffic,"
              "test_bank_contention,test_long_discards,test_pair_chain_rate,"
              "test_pair_contention,test_egress0_ahead_of_pairs,test_cut_chains,test_cut_chain_reuse"),
    "mid":   ({"PORTS": 3, "CELLS": 64, "BANKS": 2},
              "test_first_cycle_and_chain_rate,test_random_traffic,test_pair_chain_rate,"
              "test_egress0_ahead_of_pairs,test_cut_chains,test_cut_chain_reuse"),
    "small": ({"PORTS": 2, "CELLS": 4, "BANKS": 2},
              "test_small_store"),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_store(build):
    parameters, testcases = BUILDS[build]
    failures = run_unit(f"store_{build}", "csw_store", SOURCES, "store_tests",
                        Path(__file__).resolve().parent, parameters, testcases)
    assert not failures, "\n".join(failures)
