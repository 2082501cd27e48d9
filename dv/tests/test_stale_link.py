# =============================================================================
# test_stale_link.py : link_up left high across a reset or Link Disable
# =============================================================================

import random

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model.errors import DEV_NONFATAL, DEV_UR
from tb.bench import HOST_BASE, requester
from tb.pcie import INTERNAL_BUS, LAST_BUS, UP_BUS, mem_read, mem_window, mem_write, secondary_bus
from tb.starve import Pump
from test_link_down import (
    HOST_SPAN, QUIET_AFTER_UP, completion, configure, flush_bench, payload, read_counters, recover, wait_for,
)

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN               = (1, 2, 3, 4)
CORE_RESET_LINGER  = (9, 120)                    # cycles link_up outlives link_enable
LATE_LINGER        = (110, 120)                  # one port in the core reset, past port 0's return
BLOCK_RESET_LINGER = (12, 150)
DISABLE_LINGER     = (1, 4)
BLOCK_RESET_CYCLES = (6, 10)
UPSTREAM_LATE      = (100, 150)                  # port 0 in the block reset, past the early port's return
EARLY_LINGER       = (12, 20)
BUSY_CYCLES        = (300, 900)
DISABLED_CYCLES    = 300
CREDIT_RETURN      = 600                         # cycles for a quiet partner's credits to come home
BURST_BYTES        = 512
QUEUE_DEPTH        = 3
RETURN_LIMIT       = 2_000
BACKPRESSURE       = 0.1
REG_BUS_NUMBERS    = 0x18
REG_DEVICE_STATUS  = 0x58
REG_LINK_CONTROL   = 0x60
LINK_DISABLE       = 1 << 4
LINK_ACTIVE        = 1 << 29                     # Link Status bit 13
ERROR_BITS         = (DEV_UR | DEV_NONFATAL) << 16
BUS_NUMBERS        = UP_BUS | INTERNAL_BUS << 8 | LAST_BUS << 16


def bridge_id(port: int) -> PcieId:
    return PcieId(UP_BUS, 0, 0) if port == 0 else PcieId(INTERNAL_BUS, port - 1, 0)


# -----------------------------------------------------------------------------
# Traffic
# -----------------------------------------------------------------------------
class Traffic:
    """Writes, reads and completions between every pair of usable ports, a few queued at each source.

    A port is left alone while its link is closing or down, and for a few
    cycles after it comes up, because the interface specification leaves
    open whether a TLP arriving as a link comes up is routed to it.
    """

    def __init__(self, env):
        self.env = env
        self.running = False
        self.quiet = set()
        self.count = 0

    def usable(self, port: int, cycle: int) -> bool:
        link = self.env.ports[port].link
        return link.up and not link.closing and bool(link.enable_seen) and cycle - link.up_cycle > QUIET_AFTER_UP

    def tick(self, cycle: int):
        if not self.running:
            return
        usable = [port for port in range(5) if self.usable(port, cycle)]
        for port in usable:
            targets = [target for target in usable if target != port]
            if port in self.quiet or not targets or len(self.env.ports[port].source.queue) >= QUEUE_DEPTH:
                continue
            self.env.send(port, self.one(port, random.choice(targets)))

    def one(self, source: int, target: int) -> bytes:
        number = self.count
        self.count += 1
        tag = number & 0xFF
        size = random.choice((4, 32, 64, 128, 256, 512))
        kind = random.choice(("write", "write", "read", "cpl"))
        offset = (number * 0x200) % HOST_SPAN
        address = HOST_BASE + offset if target == 0 else mem_window(target)[0] + offset
        if kind == "write":
            return mem_write(address, payload(number, size), requester(source), tag)
        if kind == "read":
            return mem_read(address, size, requester(source), tag)
        if target == 0:
            return completion(PcieId(0, 0, 0), tag, size, completer=requester(source))
        return completion(requester(target), tag, size, completer=requester(source))


# -----------------------------------------------------------------------------
# Bench and link helpers
# -----------------------------------------------------------------------------
async def stale_bench(dut):
    """Configured switch with the strict port checks and the UpdateFC growth check on every link."""
    env = await flush_bench(dut, watchdog=400_000)
    env.strict = True
    for agent in env.ports:
        agent.link.check_growth = True
    env.set_backpressure(BACKPRESSURE)
    traffic = Pump(env).add(Traffic(env))
    return env, traffic


def linger(env, ports, cycles):
    for port in ports:
        env.ports[port].link.late_drop = cycles


def up_counts(env) -> list:
    return [agent.link.up_count for agent in env.ports]


def fresh(env, port: int, before: list) -> bool:
    """The port's link has come up again since the counts were taken, and is usable."""
    link = env.ports[port].link
    return link.up_count > before[port] and link.up and not link.closing


async def wait_fresh(env, ports, before: list, limit: int = RETURN_LIMIT):
    await wait_for(env, lambda: all(fresh(env, port, before) for port in ports), limit,
                   f"the links of ports {list(ports)} to come up again")


def closed_offers(env) -> int:
    return sum(agent.closed_offers for agent in env.ports)


def check_offered(env, before: int):
    """Some partner offered a beat while its link was closing, so the case was exercised."""
    count = closed_offers(env) - before
    env.log.info(f"{count} beats offered on closing links")
    assert count > 0, "no partner offered a beat while its link was closing"


def check_lingered(env, ports, cycles, since: int):
    """Each closing link dropped link_up at its own time, so the case really had a stale link."""
    for port in ports:
        link = env.ports[port].link
        closings = [entry for entry in link.closings if entry[0] >= since]
        assert len(closings) == 1, f"port {port}: link_enable fell with link_up high {len(closings)} times"
        fell, due = closings[0]
        assert cycles[0] <= due - fell <= cycles[1] and link.down_cycle >= due, (
            f"port {port}: link_enable fell in cycle {fell}, link_up fell in cycle {link.down_cycle}, "
            f"planned for {due}")
        env.log.info(f"port {port}: link_enable fell in cycle {fell}, link_up {due - fell} cycles later")


async def mid_traffic(env, traffic):
    traffic.running = True
    await env.cycles(random.randint(*BUSY_CYCLES))
    traffic.running = False


async def traffic_after(env, traffic, cycles: int = 2000):
    """Traffic on every port after the links came back, then every expected TLP drained."""
    await configure(env)
    traffic.running = True
    await env.cycles(cycles)
    traffic.running = False
    await recover(env, full_rate=False)


# -----------------------------------------------------------------------------
# Core reset from the upstream link-down
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_stale_core_reset(dut):
    """Port 0's link falls in mid-traffic and ports 1 to 4 keep link_up 9 to 120 cycles past link_enable.

    Port 0 returns while one downstream link is still stale. A completion
    routed to that port is dropped, and its bridge reports the link down.
    """
    env, traffic = await stale_bench(dut)
    await mid_traffic(env, traffic)
    before = up_counts(env)
    late = random.choice(DOWN)
    linger(env, DOWN, CORE_RESET_LINGER)
    linger(env, [late], LATE_LINGER)
    since = env.cycle
    offered = closed_offers(env)
    env.ports[0].link.drop(1)

    # Bus numbers down to the stale port, then a completion for it behind them
    await wait_fresh(env, [0], before)
    bus = secondary_bus(late)
    for request in (env.config._request(bridge_id(0), REG_BUS_NUMBERS, BUS_NUMBERS),
                    env.config._request(bridge_id(late), REG_BUS_NUMBERS, INTERNAL_BUS | bus << 8 | bus << 16)):
        env.send(0, bytes(request.pack()))
    offer = env.send(0, completion(requester(late), 0x72, 64))
    await wait_for(env, lambda: offer.accepted >= 0, 500, "port 0 to take the completion")
    stale = env.ports[late].link
    assert stale.closing, f"port {late}'s link_up fell in cycle {stale.down_cycle}, before the completion was taken"
    env.log.info(f"completion for port {late} taken in cycle {offer.accepted}, its stale link_up falls in cycle "
                 f"{stale.drop_due}")
    status = await env.config.config_read(bridge_id(late), REG_LINK_CONTROL)
    assert not status & LINK_ACTIVE, f"bridge {late} reports Data Link Layer Link Active on a stale link"

    await wait_fresh(env, range(5), before)
    check_lingered(env, DOWN, CORE_RESET_LINGER, since)
    check_offered(env, offered)
    linger(env, DOWN, None)
    await traffic_after(env, traffic)


# -----------------------------------------------------------------------------
# Block reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_stale_block_reset(dut):
    """i_rst_n low 6 to 10 cycles in mid-traffic, every link keeps link_up 12 to 150 cycles past link_enable.

    One downstream link returns long before port 0's and takes an unsupported
    write, which sets its bridge's Device Status. That status, the hot_reset
    outputs and the early link show that port 0's late fall resets nothing.
    """
    env, traffic = await stale_bench(dut)
    await mid_traffic(env, traffic)
    before = up_counts(env)
    hot = [agent.link.hot_reset_cycles for agent in env.ports]
    early = random.choice(DOWN)
    linger(env, DOWN, BLOCK_RESET_LINGER)
    linger(env, [0], UPSTREAM_LATE)
    linger(env, [early], EARLY_LINGER)
    since = env.cycle
    offered = closed_offers(env)
    await env.block_reset(random.randint(*BLOCK_RESET_CYCLES))
    upstream = env.ports[0].link
    assert upstream.up and upstream.closing, "port 0's link_up was not left high at the end of the reset"

    # An unsupported write on the early link while port 0's is still stale
    await wait_fresh(env, [early], before)
    offer = env.send(early, mem_write(HOST_BASE, payload(1, 64), requester(early), tag=0x11))
    await wait_for(env, lambda: offer.accepted >= 0, 200, f"port {early} to take its write")
    assert upstream.closing, f"port 0's link fell in cycle {upstream.down_cycle}, before port {early}'s write"
    early_downs = env.ports[early].link.down_count

    await wait_fresh(env, range(5), before)
    await env.cycles(50)
    for port in DOWN:
        cycles = env.ports[port].link.hot_reset_cycles - hot[port]
        assert cycles == 0, (f"port {port}: hot_reset high for {cycles} cycles after the block reset, "
                             f"port 0's stale link_up fell in cycle {upstream.down_cycle}")
    assert env.ports[early].link.down_count == early_downs, (
        f"port {early}'s link fell again in cycle {env.ports[early].link.down_cycle}, after port 0's stale "
        f"link_up fell in cycle {upstream.down_cycle}")
    check_lingered(env, range(5), BLOCK_RESET_LINGER, since)
    check_offered(env, offered)

    # The status set before port 0's late fall is still there
    await env.config.config_write(bridge_id(0), REG_BUS_NUMBERS, BUS_NUMBERS)
    status = await env.config.config_read(bridge_id(early), REG_DEVICE_STATUS)
    assert status & ERROR_BITS == ERROR_BITS, (
        f"bridge {early} Device Status reads {status >> 16:#06x}, the unsupported write set UR and Non-Fatal")
    linger(env, range(5), None)
    await traffic_after(env, traffic)


# -----------------------------------------------------------------------------
# Link Disable with a link layer a few cycles late
# -----------------------------------------------------------------------------
async def disable_round(env, traffic, port: int):
    """Link Disable set in mid-traffic, held, checked and cleared.

    The port's own partner goes quiet until its credits are home, and starts
    a long write and a long completion when the configuration write is taken,
    so it is in mid-TLP when link_enable falls. Its link layer holds them
    whole already, so it offers a beat in every cycle.
    """
    link = env.ports[port].link
    source = env.ports[port].source
    link.late_drop = DISABLE_LINGER
    traffic.running = True
    await env.cycles(random.randint(*BUSY_CYCLES))
    traffic.quiet = {port}
    await wait_for(env, source.idle, 20_000, f"port {port}'s partner to send what it had")
    await env.cycles(CREDIT_RETURN)

    def burst(offer):
        source.rate_limit = False
        env.send(port, mem_write(HOST_BASE, payload(port, BURST_BYTES), requester(port), tag=0x70))
        env.send(port, completion(PcieId(0, 0, 0), 0x71, BURST_BYTES, completer=requester(port)))
    since = env.cycle
    downs = link.down_count
    request = env.config._request(bridge_id(port), REG_LINK_CONTROL, LINK_DISABLE)
    env.send(0, bytes(request.pack()), on_accept=burst)
    await wait_for(env, lambda: link.down_count > downs, 2000, f"port {port}'s link to fall")
    check_lingered(env, [port], DISABLE_LINGER, since)
    source.rate_limit = True
    traffic.quiet = set()
    await env.cycles(DISABLED_CYCLES)
    assert not link.up and not link.enable_seen, f"port {port}'s link returned while Link Disable was set"
    traffic.running = False
    await read_counters(env, port)

    before = up_counts(env)
    await env.config.config_write(bridge_id(port), REG_LINK_CONTROL, 0)
    await wait_fresh(env, [port], before, limit=20_000)
    link.late_drop = None


@cocotb.test()
async def test_stale_link_disable(dut):
    """Link Disable of each downstream bridge in mid-traffic, its link_up falling 1 to 4 cycles after link_enable."""
    env, traffic = await stale_bench(dut)
    ports = list(DOWN)
    random.shuffle(ports)
    for port in ports:
        offered = closed_offers(env)
        await disable_round(env, traffic, port)
        check_offered(env, offered)
    traffic.running = True
    await env.cycles(2000)
    traffic.running = False
    await recover(env, full_rate=False)


# -----------------------------------------------------------------------------
# First access after each reset
# -----------------------------------------------------------------------------
def first_access(env, port: int, tag: int):
    """A one-beat TLP that waits for the port's link and is offered in its first link_up cycle."""
    if port == 0:
        # Bus numbers of the upstream bridge, read back after the reset
        request = env.config._request(bridge_id(0), REG_BUS_NUMBERS, BUS_NUMBERS)
        return env.send(0, bytes(request.pack()))
    return env.send(port, mem_write(HOST_BASE + 0x40 * port, bytes(4), requester(port), tag=tag))


async def access_each_link(env, ports, before: list, tag: int):
    """Queue one access on each port while its link is down, and check it in the first cycle of the new link."""
    offers = {}
    rises = {}

    def step():
        for port in ports:
            link = env.ports[port].link
            if link.up_count > before[port]:
                rises.setdefault(port, link.up_cycle)
                continue

            # A link layer that falls back out of training drops what waits for it, so the access is queued again
            offer = offers.get(port)
            queue = env.ports[port].source.queue
            if not link.up and (offer is None or (offer.start < 0 and all(item is not offer for item in queue))):
                offers[port] = first_access(env, port, tag + port)
        return len(rises) == len(ports)
    await wait_for(env, step, RETURN_LIMIT, f"the links of ports {list(ports)} to go down and come up again")
    await env.cycles(2)
    for port, rise in rises.items():
        offer = offers[port]
        assert offer.start == rise and offer.accepted in (rise, rise + 1), (
            f"port {port}: one-beat TLP offered in cycle {offer.start}, accepted in cycle {offer.accepted}, "
            f"link_up rose in cycle {rise}")
    await wait_fresh(env, ports, before)


async def check_bus_numbers(env):
    bus = await env.config.config_read(bridge_id(0), REG_BUS_NUMBERS)
    assert bus & 0xFFFFFF == BUS_NUMBERS, f"upstream bridge bus numbers read back as {bus:#x}"


@cocotb.test()
async def test_stale_first_access(dut):
    """After a block reset and a core reset, a link low in the last reset cycle and each stale link are used at once.

    One downstream link layer drops link_up in the cycle after link_enable
    falls, so its link is low when the reset ends, and so is port 0's after
    its own link-down. The other links are stale. Each port is offered a
    one-beat TLP in the first cycle its new link is up.
    """
    env, traffic = await stale_bench(dut)

    # Block reset
    await mid_traffic(env, traffic)
    quick = random.choice(DOWN)
    before = up_counts(env)
    linger(env, [port for port in range(5) if port != quick], BLOCK_RESET_LINGER)
    await env.block_reset(random.randint(*BLOCK_RESET_CYCLES))
    assert not env.ports[quick].up, f"port {quick}'s link was up at the end of the reset"
    await access_each_link(env, range(5), before, tag=0x20)
    await env.drain(limit=5000)
    await check_bus_numbers(env)
    linger(env, range(5), None)
    await configure(env)

    # Core reset
    await mid_traffic(env, traffic)
    quick = random.choice(DOWN)
    before = up_counts(env)
    linger(env, [port for port in DOWN if port != quick], CORE_RESET_LINGER)
    env.ports[0].link.drop(1)
    await access_each_link(env, range(5), before, tag=0x30)
    await env.drain(limit=5000)
    await check_bus_numbers(env)
    linger(env, DOWN, None)
    await traffic_after(env, traffic, cycles=500)
