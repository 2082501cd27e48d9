# =============================================================================
# fc_rate.py : upstream posted write rate from the downstream floors
# =============================================================================

import cocotb

from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import DN_RATE, UP_RATE
from tb.pcie import mem_write
from tb.stream import FRAMING_BYTES

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
CLOCK_HZ    = 600e6
WRITE_BYTES = 512
BACKLOG     = 4
RAMP_CYCLES = 3000                               # growth from the floor
WINDOW      = 12_000
ONE_SHARE   = 0.90                               # of one downstream link
FOUR_SHARE  = 0.85                               # of the upstream link
FAIR_SHARE  = 0.80                               # of an equal share, every port


def gbps(source, start: tuple[int, int], cycles: int) -> float:
    tlps = source.accepted_tlps - start[0]
    data = source.accepted_bytes - start[1]
    return (data + tlps * FRAMING_BYTES) * 8 * CLOCK_HZ / cycles / 1e9


async def upstream_writes(dut, env, ports: tuple[int, ...], name: str,
                          first: tuple[int, ...] = ()) -> dict[int, float]:
    """Keep every port's queue full of 512-byte writes to host memory, after
    the ports of first have written alone for a ramp."""
    issued = {port: 0 for port in ports}

    def top_up():
        for port in ports:
            source = env.ports[port].source
            while len(source.queue) < BACKLOG:
                count = issued[port]
                address = HOST_BASE + port * 0x10_0000 + (count * WRITE_BYTES) % 0x8_0000
                env.send(port, mem_write(address, bytes([count & 0xFF]) * WRITE_BYTES,
                                         requester(port), tag=count & 0xFF))
                issued[port] += 1

    writers = ports
    ports = first or ports
    start_cycle = env.cycle
    while env.cycle - start_cycle < RAMP_CYCLES:
        top_up()
        await env.cycles(1)
    if first:
        ports = writers
        start_cycle = env.cycle
        while env.cycle - start_cycle < RAMP_CYCLES:
            top_up()
            await env.cycles(1)
    marks = {port: (env.ports[port].source.accepted_tlps, env.ports[port].source.accepted_bytes)
             for port in ports}
    window_start = env.cycle
    while env.cycle - window_start < WINDOW:
        top_up()
        await env.cycles(1)
    cycles = env.cycle - window_start

    rates = {port: gbps(env.ports[port].source, marks[port], cycles) for port in ports}
    total = sum(rates.values())
    for port in ports:
        env.ports[port].source.queue.clear()
    await env.drain(limit=40_000)
    detail = " ".join(f"port{port}={rate:.1f}" for port, rate in rates.items())
    dut._log.info(f"RATE {name} gbps={total:.1f} {detail} cycles={cycles}")
    return rates


@cocotb.test()
async def test_one_endpoint_upstream(dut):
    """One endpoint writing upstream approaches its own link rate."""
    env = await raw_bench(dut, watchdog=RAMP_CYCLES + WINDOW + 60_000)
    rate = sum((await upstream_writes(dut, env, (2,), "one_endpoint_upstream")).values())
    limit = ONE_SHARE * DN_RATE * 8 * CLOCK_HZ / 1e9
    env.finish()
    assert rate >= limit, f"one endpoint wrote {rate:.1f} Gb/s upstream, expected {limit:.1f}"


@cocotb.test()
async def test_four_endpoints_upstream(dut):
    """Four endpoints writing upstream share the upstream link."""
    env = await raw_bench(dut, watchdog=RAMP_CYCLES + WINDOW + 60_000)
    rates = await upstream_writes(dut, env, (1, 2, 3, 4), "four_endpoints_upstream")
    rate = sum(rates.values())
    limit = FOUR_SHARE * UP_RATE * 8 * CLOCK_HZ / 1e9
    env.finish()
    assert rate >= limit, f"four endpoints wrote {rate:.1f} Gb/s upstream, expected {limit:.1f}"
    fair = {port: value * len(rates) / rate for port, value in rates.items()}
    assert min(fair.values()) >= FAIR_SHARE, f"shares of an equal share {fair}, limit {FAIR_SHARE}"


@cocotb.test()
async def test_four_endpoints_after_one(dut):
    """Port 1 writes alone until its window reaches the cap, then all four
    write; the pool is shared again, and every port gets its part."""
    env = await raw_bench(dut, watchdog=3 * RAMP_CYCLES + WINDOW + 60_000)
    rates = await upstream_writes(dut, env, (1, 2, 3, 4), "four_endpoints_after_one", first=(1,))
    rate = sum(rates.values())
    env.finish()
    fair = {port: value * len(rates) / rate for port, value in rates.items()}
    assert min(fair.values()) >= FAIR_SHARE, f"shares of an equal share {fair}, limit {FAIR_SHARE}"
