# =============================================================================
# test_reset.py : block, port and upstream resets under traffic
# =============================================================================

import random

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model.tlp_fields import CLS_NP, CLS_P
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import UP_BUS, mem_read, mem_window, mem_write
from test_link_down import (
    bounce, configure, flush_bench, hold_at_zero, read_counters, recover, send_taken, set_payload_size,
)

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
    await set_payload_size(env)
    check_initial_credits(env)
    env.set_backpressure(0.2)
    await reset_in_traffic(env, 400)
    await first_cycle_after_link_up(env)

    # Registers are back at reset values, so the unrouted writes above were dropped
    await configure(env)
    traffic(env, 300)
    await env.drain(limit=100_000)
    env.finish()


@cocotb.test()
async def test_reset_repeated(dut):
    """Resets at random points of traffic, including during link training."""
    env = await raw_bench(dut)
    await set_payload_size(env)
    for round_number in range(3):
        await reset_in_traffic(env, random.randrange(20, 600))
        if round_number == 1:
            # Again while the links are training
            await env.cycles(random.randrange(3, 12))
            await env.block_reset()
        await env.wait_link_up()
        await configure(env)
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


# -----------------------------------------------------------------------------
# Link-down, hot reset and Link Disable of one port or of all
# -----------------------------------------------------------------------------
REG_BRIDGE_CONTROL = 0x3C
REG_LINK_CONTROL   = 0x60
SECONDARY_RESET    = 1 << 22                     # Bridge Control bit 6
LINK_DISABLE       = 1 << 4
HOT_RESET_HOLD     = 300
CORE_RESET_CYCLES  = 8


def watch_core_reset(env):
    """Check every port's streams as in reset for the 8 cycles after port 0's link falls.

    rx_ready must then be low, and a transmit beat stalled when the reset
    starts may be withdrawn.
    """
    upstream = env.ports[0].link
    for agent in env.ports:
        original = agent.sample

        def sample(cycle, in_reset, original=original):
            fell = upstream.down_cycle
            inside = fell >= 0 and fell < cycle <= fell + CORE_RESET_CYCLES
            original(cycle, in_reset or inside)
        agent.sample = sample


def queue_first_access(env, ports) -> dict:
    """One write per port, waiting on a link that is down, to be taken in its first link_up cycle."""
    offers = {}
    for port in ports:
        if port == 0:
            data = mem_write(mem_window(1)[0] + 0x80, bytes(8), requester(0), tag=0xE0)
        else:
            # One beat of 128 bits, so the accepted cycle is the first beat's
            data = mem_write(HOST_BASE + 0x80 * port, bytes(4), requester(port), tag=0xE0 + port)
        offers[port] = env.send(port, data)
    return offers


def check_first_access(env, offers: dict):
    for port, offer in offers.items():
        up_cycle = env.ports[port].link.up_cycle
        assert offer.accepted == up_cycle, (
            f"port {port}: a write waiting for link_up was offered in cycle {offer.start} and accepted in "
            f"cycle {offer.accepted}, link_up rose in {up_cycle}")


async def senders_idle(env, *held):
    """Every other port has sent what it had, so nothing arrives for a held port as its link returns."""
    others = [port for port in range(5) if port not in held]
    await env.wait_until(lambda: all(env.ports[port].source.idle() for port in others), 20_000,
                         "the other ports to send their traffic")


async def wait_links(env, ports, up: bool, limit: int = 20_000):
    state = "up" if up else "down"
    await env.wait_until(lambda: all(env.ports[port].up == up for port in ports), limit, f"links {ports} {state}")


async def flush_some(env, port: int):
    """Writes and a read wait for a starved port whose link then falls, so its flush counters move."""
    holds = [await hold_at_zero(env, port, cls) for cls in (CLS_P, CLS_NP)]
    base = mem_window(port)[0]
    for index in range(3):
        env.send(0, mem_write(base + 0x100 * index, bytes(32), requester(0), tag=0x50 + index))
    await send_taken(env, 0, mem_read(base, 32, requester(0), tag=0x58))
    await bounce(env, port, holds)
    await env.drain(limit=20_000)


@cocotb.test()
async def test_reset_port_link_down(dut):
    """Each downstream port's link falls alone, then in mid-traffic, and is used in its first link_up cycle."""
    env = await flush_bench(dut, watchdog=300_000)
    for port in DOWN:
        # Alone, on an idle switch
        link = env.ports[port].link
        link.hold_down = True
        await wait_links(env, [port], up=False)
        offers = queue_first_access(env, [port])
        await env.cycles(random.randint(5, 50))
        link.hold_down = False
        await wait_links(env, [port], up=True)
        await env.cycles(2)
        check_first_access(env, offers)
        await env.drain(limit=20_000)

        # In mid-traffic
        traffic(env, 60)
        await env.cycles(random.randint(50, 500))
        link.hold_down = True
        await wait_links(env, [port], up=False)
        offers = queue_first_access(env, [port])
        await env.cycles(random.randint(5, 200))
        await senders_idle(env, port)
        link.hold_down = False
        await wait_links(env, [port], up=True)
        await env.cycles(2)
        check_first_access(env, offers)
        initial = [tuple(values) for values in link.core_initial]
        assert initial == INITIAL_CREDITS[port], f"port {port} advertised {initial} after link-down"
        await env.drain(limit=60_000)
    await recover(env)


@cocotb.test()
async def test_reset_upstream_link_down(dut):
    """Upstream link-down in mid-traffic resets the core but its sticky counters, with hot reset downstream."""
    env = await flush_bench(dut, watchdog=300_000)
    watch_core_reset(env)
    await flush_some(env, 2)
    before = await read_counters(env, 2)
    assert before[0] >= 3 and before[1] >= 1, f"bridge 2 flush counters read {before} before the reset"

    traffic(env, 200)
    await env.cycles(random.randint(100, 400))
    downs = [agent.link.down_count for agent in env.ports]
    hot = [agent.link.hot_reset_cycles for agent in env.ports]
    link = env.ports[0].link
    link.hold_down = True
    await wait_links(env, range(5), up=False, limit=200)
    offers = queue_first_access(env, [0])
    await env.cycles(40)
    for port in DOWN:
        assert env.ports[port].link.down_count > downs[port], f"port {port} link stayed up through the core reset"
        assert env.ports[port].link.hot_reset_cycles > hot[port], f"port {port} hot_reset never rose"
    link.hold_down = False
    await wait_links(env, range(5), up=True)
    await env.cycles(2)
    check_first_access(env, offers)
    check_initial_credits(env)

    # Configuration is back at its reset values, the counters are not
    await env.drain(limit=20_000)
    bus = await env.config.config_read(PcieId(UP_BUS, 0, 0), 0x18)
    assert bus & 0xFFFFFF == 0, f"upstream bridge bus numbers read {bus:#x} after the reset"
    await configure(env)
    after = await read_counters(env, 2)
    assert after == before, f"bridge 2 flush counters read {after}, {before} before the upstream link-down"
    traffic(env, 100)
    await env.drain(limit=60_000)
    await recover(env)


async def hot_reset_round(env, bridge: int, ports, register: int, value: int, what: str):
    """Set a control bit, hold it in mid-traffic, clear it, and use each port in its first link_up cycle."""
    traffic(env, 100)
    await env.cycles(random.randint(50, 300))
    hot = [agent.link.hot_reset_cycles for agent in env.ports]
    others = [port for port in range(5) if port not in ports]
    bridge_pcie = PcieId(UP_BUS, 0, 0) if bridge == 0 else PcieId(2, bridge - 1, 0)
    await env.config.config_write(bridge_pcie, register, value)
    await wait_links(env, ports, up=False, limit=500)
    offers = queue_first_access(env, ports)
    await env.cycles(HOT_RESET_HOLD)
    assert all(not env.ports[port].up for port in ports), f"a link returned while {what} was set"
    assert all(env.ports[port].up for port in others), f"{what} took down a link of ports {others}"
    for port in DOWN:
        rose = env.ports[port].link.hot_reset_cycles > hot[port]
        wanted = register == REG_BRIDGE_CONTROL and port in ports
        assert rose == wanted, f"port {port} hot_reset {'rose' if rose else 'stayed low'} under {what}"
    await senders_idle(env, *ports)
    await env.config.config_write(bridge_pcie, register, 0)
    await wait_links(env, ports, up=True)
    await env.cycles(2)
    check_first_access(env, offers)
    await env.drain(limit=60_000)


@cocotb.test()
async def test_reset_secondary_bus_reset(dut):
    """Secondary Bus Reset of a downstream bridge, then of the upstream bridge, in mid-traffic."""
    env = await flush_bench(dut, watchdog=300_000)
    await hot_reset_round(env, 3, [3], REG_BRIDGE_CONTROL, SECONDARY_RESET, "bridge 3 Secondary Bus Reset")
    await hot_reset_round(env, 0, list(DOWN), REG_BRIDGE_CONTROL, SECONDARY_RESET,
                          "upstream bridge Secondary Bus Reset")
    await recover(env)


@cocotb.test()
async def test_reset_link_disable(dut):
    """Link Disable of each downstream bridge in mid-traffic holds its link down until cleared."""
    env = await flush_bench(dut, watchdog=300_000)
    for port in DOWN:
        await hot_reset_round(env, port, [port], REG_LINK_CONTROL, LINK_DISABLE, f"bridge {port} Link Disable")
    await recover(env)


@cocotb.test()
async def test_reset_block_clears_counters(dut):
    """A block reset clears the sticky flush counters, which an upstream link-down keeps."""
    env = await flush_bench(dut, watchdog=200_000)
    await flush_some(env, 1)
    counts = await read_counters(env, 1)
    assert counts[0] >= 3 and counts[1] >= 1, f"bridge 1 flush counters read {counts}"
    await env.block_reset()
    await env.wait_link_up()
    await env.cycles(1)
    await configure(env)
    counts = await read_counters(env, 1)
    assert counts == (0, 0), f"bridge 1 flush counters read {counts} after a block reset"
    await recover(env)


@cocotb.test()
async def test_reset_enable_timing(dut):
    """link_enable rises in the first cycle after a block reset, and the upstream link-down holds 8 cycles."""
    env = await raw_bench(dut)

    # Block reset: every link_enable rises at the first clock edge that
    # samples i_rst_n high (interface specification, section 5.1)
    await env.cycles(1)
    env.rst_n.value = 0
    env.in_reset = True
    if env.model is not None:
        env.model.reset()
    await check_reset_outputs(env, 6)
    env.rst_n.value = 1
    env.in_reset = False
    released = env.cycle
    await env.cycles(3)
    for port in range(5):
        rise = env.ports[port].link.enable_rise
        assert rise == released + 2, (
            f"port {port}: reset released in cycle {released}, link_enable rose in cycle {rise}")
    await env.wait_link_up()

    # Upstream link-down: hot reset of ports 1 to 4 for exactly the 8 cycles of
    # the core reset, then link_enable rises as after a block reset
    await env.drain(limit=5000)
    hot = [agent.link.hot_reset_cycles for agent in env.ports]
    link = env.ports[0].link
    link.hold_down = True
    await wait_links(env, [0], up=False, limit=200)
    fall = env.cycle
    await env.cycles(20)
    for port in DOWN:
        cycles = env.ports[port].link.hot_reset_cycles - hot[port]
        assert cycles == 8, f"port {port}: hot_reset high for {cycles} cycles after the upstream link fell"
    for port in range(5):
        rise = env.ports[port].link.enable_rise
        assert rise == fall + 10, (
            f"port {port}: upstream link fell in cycle {fall}, link_enable rose in cycle {rise}")
    link.hold_down = False
    await wait_links(env, range(5), up=True)
