# =============================================================================
# test_reset.py : block reset under traffic
# =============================================================================

import random

import cocotb
from cocotbext.pcie.core.utils import PcieId

from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import UP_BUS, configure_switch, mem_window, mem_write

DOWN = (1, 2, 3, 4)

# Initial advertisement per class, (header, data)
INITIAL_CREDITS = {
    0: [(29, 464), (4, 2), (17, 544)],
    **{port: [(1, 32), (4, 2), (1, 32)] for port in DOWN},
}


def check_initial_credits(env):
    """The InitFC values sampled at link training restart from the initial advertisement."""
    for port in range(5):
        seen = [tuple(pair) for pair in env.ports[port].link.core_initial]
        assert seen == INITIAL_CREDITS[port], f"port {port} advertised {seen} at link-up, expected {INITIAL_CREDITS[port]}"


def traffic(env, count: int):
    """Posted writes on every port: downstream, upstream and peer to peer."""
    for number in range(count):
        source = number % 5
        if source == 0:
            target = random.choice(DOWN)
        else:
            target = random.choice([port for port in range(5) if port != source])
        length = random.choice((4, 16, 64, 128, 256, 512))
        base = random.randrange(0, 0x4_0000, 0x1000)
        address = HOST_BASE + base if target == 0 else mem_window(target)[0] + base
        payload = bytes(random.randrange(256) for _ in range(length))
        env.send(source, mem_write(address, payload, requester(source), tag=number & 0xFF))


async def check_reset_outputs(env, cycles: int):
    """Every port holds its outputs low through reset, and link_enable returns after it."""
    dut = env.dut
    for _ in range(cycles):
        await env.cycles(1)
        for port in range(5):
            names = ["link_enable", "rx_ready", "tx_valid", "updfc_req"] + (["hot_reset"] if port else [])
            for name in names:
                handle = getattr(dut, f"o_p{port}_{name}")
                assert int(handle.value) == 0, f"port {port} {name} high in reset in cycle {env.cycle}"


async def reset_in_traffic(env, busy_cycles: int):
    traffic(env, 200)
    await env.cycles(busy_cycles)

    # Reset with TLPs in flight on every port
    await env.cycles(1)
    env.rst_n.value = 0
    env.in_reset = True
    await env.cycles(1)
    if env.model is not None:
        env.model.reset()
    await check_reset_outputs(env, 6)
    env.rst_n.value = 1
    env.in_reset = False

    # link_enable rises in the first cycle after reset
    await env.cycles(2)
    for port in range(5):
        value = int(getattr(env.dut, f"o_p{port}_link_enable").value)
        assert value == 1, f"port {port} link_enable still low in cycle {env.cycle}, two cycles after reset"


async def first_cycle_after_link_up(env):
    """A TLP waits on every port and is offered in the cycle link_up rises, where it must be taken."""
    offers = {}
    for port in range(5):
        if port == 0:
            data = mem_write(mem_window(1)[0] + 0x40, bytes(4), requester(0))
        else:
            data = mem_write(HOST_BASE + 0x40 * port, bytes(4), requester(port))
        offers[port] = env.send(port, data)
    await env.wait_link_up()
    await env.cycles(2)
    check_initial_credits(env)
    for port, offer in offers.items():
        up_cycle = env.ports[port].link.up_cycle
        assert offer.start == up_cycle, f"port {port}: TLP first offered in cycle {offer.start}, link_up rose in {up_cycle}"
        assert offer.accepted == up_cycle, (
            f"port {port}: one-beat TLP offered in the first link_up cycle {up_cycle} "
            f"was accepted in cycle {offer.accepted}")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Block reset with traffic on all ports, then traffic again from a clean switch."""
    env = await raw_bench(dut)
    check_initial_credits(env)
    env.set_backpressure(0.2)
    await reset_in_traffic(env, 400)
    await first_cycle_after_link_up(env)

    # Registers are back at reset values, so the unrouted writes above were dropped
    await configure_switch(env.config)
    traffic(env, 300)
    await env.drain(limit=100_000)
    env.finish()


@cocotb.test()
async def test_reset_repeated(dut):
    """Resets at random points of traffic, including during link training."""
    env = await raw_bench(dut)
    for round_number in range(3):
        await reset_in_traffic(env, random.randrange(20, 600))
        if round_number == 1:
            # Again while the links are training
            await env.cycles(random.randrange(3, 12))
            await env.block_reset()
        await env.wait_link_up()
        await configure_switch(env.config)
        traffic(env, 100)
        await env.drain(limit=100_000)
    env.finish()


@cocotb.test()
async def test_reset_config_first(dut):
    """A configuration write is the first TLP after reset; the upstream bridge answers it."""
    env = await raw_bench(dut, configure=False)
    await env.block_reset()
    request = env.config._request(PcieId(UP_BUS, 0, 0), 0x18, UP_BUS | 2 << 8 | 8 << 16)
    offer = env.send(0, bytes(request.pack()))
    await env.wait_link_up()
    await env.cycles(2)
    assert offer.accepted == env.ports[0].link.up_cycle, "configuration write not taken in the first link_up cycle"
    await env.drain(limit=5000)
    bus = await env.config.config_read(PcieId(UP_BUS, 0, 0), 0x18)
    assert bus & 0xFFFFFF == UP_BUS | 2 << 8 | 8 << 16, f"bus numbers read back as {bus:#x}"
    env.finish()
