# =============================================================================
# test_targets.py : posted throughput and idle latency targets
# =============================================================================

import cocotb

from model import tlp_build as build
from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import UP_RATE
from tb.pcie import mem_read, mem_window, mem_write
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
SMALL_WRITES    = 29                             # port 0 posted header window
POSTED_WINDOW_DATA = 464
CREDIT_SETTLE   = 300                            # credit loop with UpdateFC scheduling


def report(log, name: str, value, limit, passed: bool, unit: str = "cycles", extra: str = ""):
    verdict = "PASS" if passed else "FAIL"
    log.info(f"TARGET {name} {unit}={value} limit={limit} {verdict}{extra}")


# -----------------------------------------------------------------------------
# Target 1: posted writes at the upstream's full rate
# -----------------------------------------------------------------------------
async def posted_rate(dut, env, name: str = "posted_rate"):
    """Offer 256-byte writes at the upstream's full rate for the window and check both figures."""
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
    accepted_before = source.accepted_tlps
    top_up()
    await env.wait_until(lambda: source.accepted_tlps > accepted_before, 2000, "the first write to be accepted")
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
    report(dut._log, f"{name}_stall", stalls, 0, stalls == 0,
           extra=f" tlps={tlps} cycles={cycles} rx_ready_low_cycles={ready_low}")
    report(dut._log, f"{name}_link", f"{wire_gbps:.1f}", f"{RATE_SHARE * offered_gbps:.1f}", rate_ok,
           unit="gbps", extra=f" offered_gbps={offered_gbps:.1f}")
    assert stalls == 0, f"port 0 partner lacked credits in {stalls} of {cycles} cycles"
    assert rate_ok, (f"port 0 took {wire_gbps:.1f} Gb/s of the {offered_gbps:.1f} Gb/s offered, "
                     f"rx_ready low in {ready_low} cycles")


@cocotb.test()
async def test_target_posted_rate(dut):
    """256-byte writes from the root complex side to four ports never stall port 0 for credits."""
    env = await raw_bench(dut, watchdog=WINDOW_CYCLES + 40_000)
    await posted_rate(dut, env)
    env.finish()


@cocotb.test()
async def test_target_posted_rate_after_small_writes(dut):
    """A burst of one-dword writes fills port 0's posted headers and must give the whole window back."""
    env = await raw_bench(dut, watchdog=WINDOW_CYCLES + 60_000)
    window = (SMALL_WRITES, POSTED_WINDOW_DATA)

    # One header per write, one cell each, spread over the downstream ports
    for index in range(SMALL_WRITES):
        port = 1 + index % 4
        address = mem_window(port)[0] + 0x40 * index
        env.send(0, mem_write(address, bytes([index]) * 4, requester(0), tag=index))
    await env.drain(limit=20_000)
    await env.cycles(3 * CREDIT_SETTLE)

    # Growth may have added to the window during the burst, but nothing may be missing
    available = env.ports[0].link.core_view[0].available()
    whole = available[0] >= window[0] and available[1] >= window[1]
    report(dut._log, "posted_window_after_small_writes", f"{available[0]}/{available[1]}",
           f"{window[0]}/{window[1]}", whole, unit="credits")
    assert whole, f"port 0 posted credits after the burst: {available}, expected at least {window}"

    await posted_rate(dut, env, "posted_rate_after_small")
    env.finish()


# -----------------------------------------------------------------------------
# Idle latency
# -----------------------------------------------------------------------------
def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(size))


async def one_latency(env, source_port: int, target_port: int, tlp: bytes) -> int:
    sink = env.ports[target_port].sink
    before = len(sink.received)
    offer = env.send(source_port, tlp)
    await env.wait_until(lambda: len(sink.received) > before, 2000, f"the TLP from port {source_port} to leave")
    await env.drain(limit=2000)
    return sink.received[before].first_valid - offer.accepted


def write_to(source_port: int, target_port: int, size: int) -> bytes:
    if target_port == 0:
        address = HOST_BASE + 0x100
    else:
        address = mem_window(target_port)[0] + 0x100
    return mem_write(address, bytes(range(size)), requester(source_port))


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
            worst = max(worst, await one_latency(env, source_port, target_port,
                                                 write_to(source_port, target_port, size)))
            await env.cycles(30)
        report(dut._log, name, worst, LATENCY_LIMIT, worst <= LATENCY_LIMIT)
        if worst > LATENCY_LIMIT:
            failures.append(f"{name} {worst} cycles")
    env.finish()
    assert not failures, "idle latency above the limit: " + ", ".join(failures)


@cocotb.test()
async def test_idle_latency_more_paths(dut):
    """Peer writes of many beats, reads both ways and completions of one and many beats."""
    env = await raw_bench(dut)
    cases = (
        ("latency_peer_multibeat", 2, 3,
         lambda tag: mem_write(mem_window(3)[0] + 0x100, payload(tag, 256), requester(2), tag)),
        ("latency_peer_pair_multibeat", 1, 2,
         lambda tag: mem_write(mem_window(2)[0] + 0x100, payload(tag, 256), requester(1), tag)),
        ("latency_peer_pair_1beat", 4, 3,
         lambda tag: mem_write(mem_window(3)[0] + 0x200, payload(tag, 4), requester(4), tag)),
        ("latency_read_down_1beat", 0, 1,
         lambda tag: mem_read(mem_window(1)[0] + 0x100, 64, requester(0), tag)),
        ("latency_read_up_1beat", 3, 0,
         lambda tag: mem_read(HOST_BASE + 0x100, 64, requester(3), tag)),
        ("latency_cpl_down_1beat", 0, 2,
         lambda tag: build.completion(requester(2), requester(0), tag, payload(tag, 4))),
        ("latency_cpl_down_multibeat", 0, 4,
         lambda tag: build.completion(requester(4), requester(0), tag, payload(tag, 256))),
        ("latency_cpl_up_multibeat", 1, 0,
         lambda tag: build.completion(requester(0), requester(1), tag, payload(tag, 256))),
    )
    failures = []
    for name, source_port, target_port, make in cases:
        worst = 0
        for tag in range(4):
            worst = max(worst, await one_latency(env, source_port, target_port, make(tag)))
            await env.cycles(30)
        report(dut._log, name, worst, LATENCY_LIMIT, worst <= LATENCY_LIMIT)
        if worst > LATENCY_LIMIT:
            failures.append(f"{name} {worst} cycles")
    env.finish()
    assert not failures, "idle latency above the limit: " + ", ".join(failures)


# -----------------------------------------------------------------------------
# Initial advertisement
# -----------------------------------------------------------------------------
INITIAL_CREDITS = {
    0: ((29, 464), (4, 2), (17, 544)),
    1: ((1, 32), (4, 2), (1, 32)),
}


@cocotb.test()
async def test_initial_advertisement(dut):
    """InitFC values of every port, the windows the credit budget is built on."""
    env = await raw_bench(dut, configure=False)
    failures = []
    for port, agent in enumerate(env.ports):
        expected = INITIAL_CREDITS[min(port, 1)]
        seen = tuple(tuple(values) for values in agent.link.core_initial)
        passed = seen == expected
        report(dut._log, f"initfc_port{port}", seen, expected, passed, unit="credits")
        if not passed:
            failures.append(f"port {port}: {seen}")

    # Each downstream link-up sends a Set_Slot_Power_Limit that the model awaits
    await env.drain(limit=5000)
    env.finish()
    assert not failures, "initial advertisement differs: " + ", ".join(failures)
