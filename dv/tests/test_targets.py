# =============================================================================
# test_targets.py : posted throughput and idle latency targets
# =============================================================================

import cocotb

from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import UP_RATE
from tb.pcie import mem_window, mem_write
from tb.stream import FRAMING_BYTES

# -----------------------------------------------------------------------------
# Limits
# -----------------------------------------------------------------------------
WINDOW_CYCLES   = 50_000
CLOCK_HZ        = 600e6
LATENCY_LIMIT   = 10
BACKLOG         = 8
WRITE_BYTES     = 256
RATE_SHARE      = 0.99                           # of the offered link rate, framing included


def report(log, name: str, value, limit, passed: bool, unit: str = "cycles", extra: str = ""):
    verdict = "PASS" if passed else "FAIL"
    log.info(f"TARGET {name} {unit}={value} limit={limit} {verdict}{extra}")


# -----------------------------------------------------------------------------
# Target 1: posted writes at the upstream's full rate
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_target_posted_rate(dut):
    """256-byte writes from the root complex side to four ports never stall port 0 for credits."""
    env = await raw_bench(dut, watchdog=WINDOW_CYCLES + 40_000)
    source = env.ports[0].source
    issued = 0

    def top_up():
        nonlocal issued
        while len(source.queue) < BACKLOG:
            port = 1 + issued % 4
            address = mem_window(port)[0] + (issued * WRITE_BYTES) % 0x8_0000
            env.send(0, mem_write(address, bytes([issued & 0xFF]) * WRITE_BYTES, requester(0), tag=issued & 0xFF))
            issued += 1

    # Measure from the first accepted TLP of a full queue
    top_up()
    await env.wait_until(lambda: source.accepted_tlps > 0, 2000, "the first write to be accepted")
    start_cycle = env.cycle
    start_tlps = source.accepted_tlps
    start_bytes = source.accepted_bytes
    start_stalls = source.credit_stalls
    start_ready = source.ready_stalls
    while env.cycle - start_cycle < WINDOW_CYCLES:
        top_up()
        await env.cycles(1)

    cycles = env.cycle - start_cycle
    tlps = source.accepted_tlps - start_tlps
    tlp_bytes = source.accepted_bytes - start_bytes
    stalls = source.credit_stalls - start_stalls
    ready_low = source.ready_stalls - start_ready
    wire_gbps = (tlp_bytes + tlps * FRAMING_BYTES) * 8 * CLOCK_HZ / cycles / 1e9
    offered_gbps = UP_RATE * 8 * CLOCK_HZ / 1e9

    source.queue.clear()
    await env.drain(limit=20_000)
    # A core that lowers rx_ready instead of withholding credits stalls the link all the same
    rate_ok = wire_gbps >= RATE_SHARE * offered_gbps
    report(dut._log, "posted_rate_stall", stalls, 0, stalls == 0,
           extra=f" tlps={tlps} cycles={cycles} rx_ready_low_cycles={ready_low}")
    report(dut._log, "posted_rate_link", f"{wire_gbps:.1f}", f"{RATE_SHARE * offered_gbps:.1f}", rate_ok,
           unit="gbps", extra=f" offered_gbps={offered_gbps:.1f}")
    env.finish()
    assert stalls == 0, f"port 0 partner lacked credits in {stalls} of {cycles} cycles"
    assert rate_ok, (f"port 0 took {wire_gbps:.1f} Gb/s of the {offered_gbps:.1f} Gb/s offered, "
                     f"rx_ready low in {ready_low} cycles")


# -----------------------------------------------------------------------------
# Idle latency
# -----------------------------------------------------------------------------
async def one_latency(env, source_port: int, target_port: int, size: int) -> int:
    if target_port == 0:
        address = HOST_BASE + 0x100
    else:
        address = mem_window(target_port)[0] + 0x100
    sink = env.ports[target_port].sink
    before = len(sink.received)
    offer = env.send(source_port, mem_write(address, bytes(range(size)), requester(source_port)))
    await env.wait_until(lambda: len(sink.received) > before, 2000, "the write to leave the switch")
    await env.drain(limit=2000)
    return sink.received[before].first_valid - offer.accepted


@cocotb.test()
async def test_target_idle_latency(dut):
    """Last ingress beat to first egress valid on an idle switch, both directions."""
    env = await raw_bench(dut)
    cases = (
        ("latency_down_1beat", 0, 1, 4),
        ("latency_down_multibeat", 0, 2, 256),
        ("latency_up_1beat", 3, 0, 4),
        ("latency_up_multibeat", 4, 0, 256),
        ("latency_peer_1beat", 1, 4, 4),
    )
    failures = []
    for name, source_port, target_port, size in cases:
        worst = 0
        for _ in range(4):
            worst = max(worst, await one_latency(env, source_port, target_port, size))
            await env.cycles(30)
        report(dut._log, name, worst, LATENCY_LIMIT, worst <= LATENCY_LIMIT)
        if worst > LATENCY_LIMIT:
            failures.append(f"{name} {worst} cycles")
    env.finish()
    assert not failures, "idle latency above the limit: " + ", ".join(failures)
