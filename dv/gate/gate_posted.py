# =============================================================================
# gate_posted.py : one posted-write test on the netlist
# =============================================================================

import logging

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import test_posted
from gate_reset import Watch, control_outputs, drive_idle
from tb.env import CLOCK_PS, NUM_PORTS

# Markers and dword enables mean something only while tx_valid is high
QUALIFIED = ("_tx_sop", "_tx_eop", "_tx_dwen")

log = logging.getLogger("cocotb.gate")


# -----------------------------------------------------------------------------
# Unknown-value monitor
# -----------------------------------------------------------------------------
def known(bits: str) -> bool:
    return set(bits) <= {"0", "1"}


async def watch_known(dut, seen: dict):
    """After reset, every control output known in every cycle, and the markers,
    dword enables and enabled data dwords known whenever tx_valid is high."""
    always = Watch(dut, [name for name in control_outputs() if not name.endswith(QUALIFIED)])
    streams = []
    for port in range(NUM_PORTS):
        prefix = f"o_p{port}_tx"
        streams.append((
            port,
            getattr(dut, f"{prefix}_valid")._handle.get_signal_val_binstr,
            Watch(dut, [f"{prefix}_sop", f"{prefix}_eop", f"{prefix}_dwen"]),
            getattr(dut, f"{prefix}_dwen")._handle.get_signal_val_binstr,
            getattr(dut, f"{prefix}_data")._handle.get_signal_val_binstr,
        ))
    reset = dut.i_rst_n._handle.get_signal_val_binstr

    def record(name: str):
        first, count = seen.get(name, (get_sim_time("ns"), 0))
        seen[name] = (first, count + 1)

    released = False
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if released:
            for name in always.unknown():
                record(name)
            for port, valid, markers, dwen, data in streams:
                if valid() != "1":
                    continue
                for name in markers.unknown():
                    record(name)
                enables = dwen()
                if not known(enables):
                    continue
                bits = data()
                width = len(bits)
                for dword, enable in enumerate(reversed(enables)):
                    if enable == "1" and not known(bits[width - 32 * (dword + 1):width - 32 * dword]):
                        record(f"o_p{port}_tx_data dword {dword}")
        released = reset() == "1"


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_gate_posted_raw_back_to_back(dut):
    """test_posted_raw_back_to_back of the top-level suite, with inputs idle from time 0."""
    # The environment's clock starts high, and the time-0 transition from X
    # counts as its first edge, when no flop has seen reset yet. Holding the
    # clock high already makes its first edge a real one.
    drive_idle(dut)
    dut.i_clk.value = 1
    await Timer(1, "step")

    seen = {}
    monitor = cocotb.start_soon(watch_known(dut, seen))
    await test_posted.test_posted_raw_back_to_back.func(dut)
    monitor.cancel()
    log.info("%d cycles from time 0", get_sim_time("ps") // CLOCK_PS)

    faults = [f"{name} unknown in {count} cycles from {first:.0f} ns" for name, (first, count) in seen.items()]
    assert not faults, "outputs unknown outside reset:\n" + "\n".join(faults)
