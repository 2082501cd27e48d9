# =============================================================================
# test_completion_rate.py : upstream completion rate for endpoint reads
# =============================================================================

import cocotb

from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import UP_RATE
from tb.pcie import mem_write
from tb.starve import Completer, Pump, Requester, tap_rx
from tb.stream import CLS_CPL, FRAMING_BYTES, tlp_class

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
READ_BYTES     = 512
WARMUP_CYCLES  = 5_000
WINDOW_CYCLES  = 20_000
RATE_SHARE     = 0.95
HOST_LATENCY   = 100                             # cycles from read to first completion
ENDPOINT_TAGS  = 32
HOST_SPAN      = 0x10_0000
DOWN           = (1, 2, 3, 4)
WRITE_CYCLES   = 10_000
WRITE_BYTES    = 256


class UpstreamMeter:
    """Completions accepted on port 0 and the reasons the stream was not busy."""

    def __init__(self, env):
        self.env = env
        self.source = env.ports[0].source
        self.tlps = 0
        self.bytes = 0
        self.empty_cycles = 0
        tap_rx(env, 0, self._accepted)

    def _accepted(self, data: bytes):
        if tlp_class(data[0]) == CLS_CPL:
            self.tlps += 1
            self.bytes += len(data)

    def tick(self, cycle: int):
        if not self.source.queue and self.source.current is None:
            self.empty_cycles += 1

    def snapshot(self, endpoints):
        np_stalls = sum(self.env.ports[port].source.credit_stalls for port in endpoints)
        return dict(cycle=self.env.cycle, tlps=self.tlps, bytes=self.bytes, empty=self.empty_cycles,
                    credit=self.source.credit_stalls, ready=self.source.ready_stalls, np=np_stalls)


def limit_reason(delta, cycles):
    """Name the largest cause of idle upstream receive cycles."""
    causes = {
        "port 0 partner out of completion credits": delta["credit"],
        "rx_ready low on port 0": delta["ready"],
        "no completion waiting at the root complex (endpoints out of non-posted credits "
        f"for {delta['np']} endpoint-cycles)": delta["empty"],
    }
    worst = max(causes, key=causes.get)
    return f"{worst}: {causes[worst]} of {cycles} cycles"


# -----------------------------------------------------------------------------
# Target: completions of endpoint reads fill the upstream receive rate
# -----------------------------------------------------------------------------
async def completion_rate(dut, env, name: str = "completion_rate"):
    """Run the read load for the warm-up and the window, then check the share of port 0."""
    pump = Pump(env)
    meter = pump.add(UpstreamMeter(env))
    pump.add(Completer(env, 0, requester(0), chunk=READ_BYTES, latency=HOST_LATENCY))

    readers = []
    for port in DOWN:
        reader = Requester(env, port, requester(port), tags=ENDPOINT_TAGS)
        source = env.ports[port].source
        base = HOST_BASE + (port - 1) * HOST_SPAN
        addresses = (base + (index * READ_BYTES) % HOST_SPAN for index in range(10**9))
        reader.stream(addresses, READ_BYTES, backlog=lambda source=source: len(source.queue) < 2)
        readers.append(pump.add(reader))

    # Window after the credit windows have grown
    await env.cycles(WARMUP_CYCLES)
    before = meter.snapshot(DOWN)
    await env.cycles(WINDOW_CYCLES)
    after = meter.snapshot(DOWN)

    for reader in readers:
        reader.stop()
    await env.wait_until(lambda: all(reader.idle() for reader in readers), 20_000, "the last completions")
    await env.drain(limit=20_000)

    delta = {key: after[key] - before[key] for key in after}
    cycles = delta["cycle"]
    wire_bytes = delta["bytes"] + delta["tlps"] * FRAMING_BYTES
    share = wire_bytes / (cycles * UP_RATE)
    gbps = wire_bytes * 8 * 600e6 / cycles / 1e9
    passed = share >= RATE_SHARE
    verdict = "PASS" if passed else "FAIL"
    dut._log.info(f"TARGET {name} share={share:.4f} limit={RATE_SHARE} {verdict} "
                  f"gbps={gbps:.1f} tlps={delta['tlps']} cycles={cycles} "
                  f"cpl_credit_stall_cycles={delta['credit']} rx_ready_low_cycles={delta['ready']} "
                  f"no_completion_cycles={delta['empty']} endpoint_np_stall_cycles={delta['np']}")
    dut._log.info("reads per endpoint: " + ", ".join(
        f"port {reader.port} {reader.completed}" for reader in readers))
    env.finish()
    assert passed, (f"completions filled {share:.1%} of the upstream receive rate, limit {RATE_SHARE:.0%}; "
                    f"limited by {limit_reason(delta, cycles)}")


@cocotb.test()
async def test_target_completion_rate(dut):
    """Four endpoints read host memory in 512-byte requests; completions must fill port 0."""
    env = await raw_bench(dut, watchdog=WARMUP_CYCLES + WINDOW_CYCLES + 60_000)
    await completion_rate(dut, env)


@cocotb.test()
async def test_completion_rate_after_writes(dut):
    """Long writes from ports 1 to 3 first, so their posted windows grow, then the read load."""
    env = await raw_bench(dut, watchdog=WRITE_CYCLES + WARMUP_CYCLES + WINDOW_CYCLES + 80_000)
    issued = 0
    start = env.cycle
    while env.cycle - start < WRITE_CYCLES:
        for port in (1, 2, 3):
            source = env.ports[port].source
            while len(source.queue) < 2:
                address = HOST_BASE + (port - 1) * HOST_SPAN + (issued * WRITE_BYTES) % HOST_SPAN
                env.send(port, mem_write(address, bytes([issued & 0xFF]) * WRITE_BYTES, requester(port)))
                issued += 1
        await env.cycles(1)
    await env.drain(limit=20_000)
    await completion_rate(dut, env, "completion_rate_after_writes")
