# =============================================================================
# gate_reset.py : netlist leaves reset with known control outputs
# =============================================================================

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from run import top_ports
from tb.env import CLOCK_PS

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
RESET_CYCLES  = 8
AFTER_CYCLES  = 2000

# Data lanes are qualified by tx_valid, so only they are left out
DATA_SUFFIXES = ("_tx_data", "_tx_dwen")

# Driven low while i_rst_n is low (interface specification, section 5.1)
LOW_SUFFIXES  = ("_link_enable", "_rx_ready", "_tx_valid", "_updfc_req", "_hot_reset")

log = logging.getLogger("cocotb.gate")


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def control_outputs() -> list[str]:
    return [name for name in top_ports("output") if not name.endswith(DATA_SUFFIXES)]


def drive_idle(dut):
    """Every input at its idle value: links down, nothing offered, slots occupied."""
    for name in top_ports("input"):
        if name == "i_clk":
            continue
        getattr(dut, name).value = 1 if name.endswith("_presence") else 0


class Watch:
    """Reads a set of outputs as binary strings, which is fast enough per cycle."""

    def __init__(self, dut, names):
        self.reads = [(name, getattr(dut, name)._handle.get_signal_val_binstr) for name in names]

    def unknown(self) -> list[str]:
        return [name for name, read in self.reads if not set(read()) <= {"0", "1"}]

    def high(self) -> list[str]:
        return [name for name, read in self.reads if "1" in read()]


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_gate_reset_known(dut):
    """From X, reset with idle inputs, then every control output known for AFTER_CYCLES cycles."""
    names = control_outputs()
    watch = Watch(dut, names)
    low = Watch(dut, [name for name in names if name.endswith(LOW_SUFFIXES)])
    drive_idle(dut)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))

    # Reset: note the first edge after which every control output is known
    known_from = None
    not_low = {}
    for edge in range(1, RESET_CYCLES + 1):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        unknown = watch.unknown()
        log.info("reset edge %d: %d of %d control outputs unknown", edge, len(unknown), len(names))
        if unknown:
            known_from = None
        elif known_from is None:
            known_from = edge
        for name in low.unknown() + low.high():
            not_low.setdefault(name, edge)
    in_reset = watch.unknown()

    # Released half a cycle after the last reset edge. Cycle 0 is the half
    # cycle before the first edge that samples i_rst_n high.
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    first_seen = {}
    cycles_seen = {}
    for cycle in range(AFTER_CYCLES + 1):
        await ReadOnly()
        for name in watch.unknown():
            first_seen.setdefault(name, cycle)
            cycles_seen[name] = cycles_seen.get(name, 0) + 1
        await RisingEdge(dut.i_clk)

    if known_from is None:
        log.info("in reset: %d control outputs still unknown at the last reset edge: %s",
                 len(in_reset), " ".join(in_reset))
    else:
        log.info("in reset: every control output known from reset edge %d of %d", known_from, RESET_CYCLES)
    log.info("after reset: %d control outputs checked for %d cycles, %d ever unknown",
             len(names), AFTER_CYCLES, len(first_seen))

    faults = [f"{name} unknown in {cycles_seen[name]} cycles from cycle {first_seen[name]}"
              for name in names if name in first_seen]
    faults += [f"{name} not low after reset edge {edge}" for name, edge in not_low.items()]
    assert not faults, "control outputs after reset:\n" + "\n".join(faults)
