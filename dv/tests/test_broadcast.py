# =============================================================================
# test_broadcast.py : broadcast of messages from the root complex
# =============================================================================

import random

import cocotb

from model import tlp_build as build
from model.bridge_regs import REG_PMCSR
from model.harness import check_credits, credit_report, expect_outcome, inject, read_limits, settle
from model.switch_model import INIT_CREDITS
from model.tlp_fields import DATA_MOD, HDR_MOD
from model.tlp_fields import MSG_RT_BCAST, MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1
from tb.env import Env
from tb.pcie import RawConfig
from tb.starve import CreditHold
from tb.stream import CLS_P

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN          = (1, 2, 3, 4)
HOST          = 0x1000_0000
ONE_POSTED    = {CLS_P: (1, 32)}                 # one header, room for 512 bytes
SIZES         = (0, 4, 512)
CELL_BYTES    = 32
REPL_CELLS    = 51
HOLD_CYCLES   = 3_000
LINK_LIMIT    = 5_000
DRAIN_LIMIT   = 60_000
RANDOM_SEED   = 0xB0AD
RANDOM_COUNT  = 400


# -----------------------------------------------------------------------------
# Bench and TLPs
# -----------------------------------------------------------------------------
async def bench(dut, partner=None, watchdog=400_000):
    """Test topology with Max_Payload_Size 512 bytes, and the listed partner credits on the listed ports."""
    env = Env(dut, watchdog=watchdog)
    for port, init in (partner or {}).items():
        env.ports[port].link.partner_init = {**env.ports[port].link.partner_init, **init}
    await env.start()
    await env.wait_link_up()
    env.config = RawConfig(env)
    for write in build.setup_writes():
        env.send(0, write)
    await env.drain(limit=40_000)
    return env


class Maker:
    """Unique TLPs: a serial number goes into every tag, address and payload."""

    def __init__(self):
        self.serial = 0

    def _next(self):
        self.serial += 1
        return self.serial

    @staticmethod
    def _payload(serial, size):
        return bytes((serial * 29 + index * 7) & 0xFF for index in range(size))

    def broadcast(self, size=0, code=MSG_VENDOR_TYPE0):
        serial = self._next()
        target = (0x1AB4 << 16) | (serial & 0xFFFF)           # vendor ID and vendor bytes
        return build.message(MSG_RT_BCAST, code, build.RC_ID, target, self._payload(serial, size))

    @staticmethod
    def _address(dst, serial):
        base = HOST if dst == 0 else build.DOWNSTREAM[dst]["mem"][0] + 0x1_0000
        return base + 0x200 * (serial % 0x800)

    @staticmethod
    def _source(src):
        return build.RC_ID if src == 0 else build.endpoint_id(src)

    def write(self, src, dst, size=16):
        serial = self._next()
        return build.mem_write(self._address(dst, serial), self._payload(serial, size), self._source(src),
                               tag=serial & 0xFF)

    def read(self, src, dst, size=4):
        serial = self._next()
        return build.mem_read(self._address(dst, serial), size, self._source(src), tag=serial & 0xFF)


def seen(env, port, data):
    return sum(1 for item in env.received(port) if item.data == data)


def check_copies(env, tlp, ports):
    """Exactly one copy of a broadcast on each listed port and none elsewhere."""
    counts = {port: seen(env, port, tlp) for port in DOWN}
    wanted = {port: int(port in ports) for port in DOWN}
    assert counts == wanted, f"copies per port {counts}, expected {wanted}"


def check_returns(env):
    """Every credit check, and port 0's posted window exactly its initial one.

    Port 0 never grows, so a broadcast whose credits came back once per copy
    would show as a larger window here.
    """
    check_credits(env)
    limit = read_limits(env, 0)[CLS_P]
    used = env.model.consumed[0][CLS_P]
    window = ((limit[0] - used[0]) % HDR_MOD, (limit[1] - used[1]) % DATA_MOD)
    assert window == INIT_CREDITS[0][CLS_P], \
        f"port 0 posted window {window}, expected {INIT_CREDITS[0][CLS_P]}"


def cells(tlp):
    return -(-len(tlp) // CELL_BYTES)


async def hold_links(env, ports):
    """Hold the listed downstream links down, and the others up."""
    for port in DOWN:
        env.ports[port].link.hold_down = port in ports
    await env.wait_until(lambda: all(env.ports[port].up != (port in ports) for port in DOWN),
                         LINK_LIMIT, f"links {sorted(set(DOWN) - set(ports))} up and the rest down")


# -----------------------------------------------------------------------------
# DR-02: a broadcast followed at once by traffic to every port
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_broadcast_then_requests(dut):
    """Writes and reads right behind a broadcast never pass its copy, while each copy waits for credits."""
    env = await bench(dut, partner={port: ONE_POSTED for port in DOWN})
    make = Maker()

    for round_number, size in enumerate((0, 4, 512, 64)):
        # Spend the one posted header of every port, so each copy waits a credit loop
        for port in DOWN:
            env.send(0, make.write(0, port))
        broadcast = make.broadcast(size, MSG_VENDOR_TYPE1 if round_number % 2 else MSG_VENDOR_TYPE0)
        env.send(0, broadcast)
        for port in DOWN:
            env.send(0, make.read(0, port))
            env.send(0, make.write(0, port, size=32))
        await settle(env, limit=DRAIN_LIMIT)
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_burst(dut):
    """Broadcasts back to back, interleaved with traffic from port 0 and from below."""
    env = await bench(dut)
    env.set_backpressure(0.3)
    make = Maker()
    broadcasts = []
    for index in range(12):
        size = (0, 4, 64, 512)[index % 4]
        code = MSG_VENDOR_TYPE1 if index % 3 == 0 else MSG_VENDOR_TYPE0
        broadcast = make.broadcast(size, code)
        broadcasts.append(broadcast)
        env.send(0, broadcast)
        if index % 2:
            env.send(0, make.read(0, 1 + index % 4))
            env.send(1 + (index + 1) % 4, make.write(1 + (index + 1) % 4, 0, size=64))
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in broadcasts:
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


# -----------------------------------------------------------------------------
# Vendor-defined broadcasts, every size
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_broadcast_vendor_sizes(dut):
    """Vendor-defined Type 0 and Type 1 broadcasts with no data, 4 bytes and 512 bytes reach every port identical."""
    env = await bench(dut)
    make = Maker()
    for code in (MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1):
        for size in SIZES:
            broadcast = make.broadcast(size, code)
            outcome = await inject(env, 0, broadcast)
            expect_outcome(outcome, "forward", "broadcast", what=f"broadcast code {code:#x} with {size} bytes")
            await settle(env, limit=DRAIN_LIMIT)
            check_copies(env, broadcast, DOWN)

    # With a digest, which is copied unchanged
    broadcast = build.set_digest(make.broadcast(4))
    await inject(env, 0, broadcast)
    await settle(env, limit=DRAIN_LIMIT)
    check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


# -----------------------------------------------------------------------------
# Malformed broadcasts
# -----------------------------------------------------------------------------
DEV_CONTROL_256 = (build.DEV_CONTROL_512 & ~(0x7 << 5)) | (0b001 << 5)
REG_CNT_MALFORMED = 0x108 >> 2


@cocotb.test()
async def test_broadcast_malformed(dut):
    """A broadcast above port 0's Max_Payload_Size or with a wrong Length makes no copy and is counted."""
    env = await bench(dut)
    make = Maker()
    setting = build.cfg_write(build.UP_BUS, 0, 0, build.DEV_CONTROL_REG, DEV_CONTROL_256, type1=False, tag=0x21)
    await inject(env, 0, setting)
    await settle(env, limit=DRAIN_LIMIT)

    bad = [make.broadcast(512), make.broadcast(260), build.set_length(make.broadcast(64), 8)]
    good = [make.broadcast(256), make.broadcast(4)]
    for tlp in (bad[0], good[0], bad[1], bad[2], good[1]):
        outcome = await inject(env, 0, tlp)
        wanted = ("drop", "malformed") if tlp in bad else ("forward", "broadcast")
        expect_outcome(outcome, *wanted, what=f"broadcast of {len(tlp)} bytes")
    env.send(0, make.write(0, 2))
    await settle(env, limit=DRAIN_LIMIT)
    for tlp in bad:
        check_copies(env, tlp, [])
    for tlp in good:
        check_copies(env, tlp, DOWN)

    read = build.cfg_read(build.UP_BUS, 0, 0, REG_CNT_MALFORMED, type1=False, tag=0x22)
    await inject(env, 0, read)
    setting = build.cfg_write(build.UP_BUS, 0, 0, build.DEV_CONTROL_REG, build.DEV_CONTROL_512, type1=False,
                              tag=0x23)
    await inject(env, 0, setting)
    broadcast = make.broadcast(512)
    await inject(env, 0, broadcast)
    await settle(env, limit=DRAIN_LIMIT)
    check_copies(env, broadcast, DOWN)
    assert env.model.counters["malformed"][0] == len(bad), \
        f"model counted {env.model.counters['malformed'][0]} malformed TLPs on port 0"
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_poisoned(dut):
    """A poisoned broadcast is copied unchanged and sets Detected Parity Error of the upstream bridge."""
    env = await bench(dut)
    make = Maker()
    status = build.cfg_read(build.UP_BUS, 0, 0, 0x01, type1=False, tag=0x25)
    clear = build.cfg_write(build.UP_BUS, 0, 0, 0x01, 0xFFFF_0000, type1=False, tag=0x26, first_be=0xC)

    # A poisoned message routed by ID first, which the error tests do not send
    by_id = bytearray(build.message(0b010, MSG_VENDOR_TYPE0, build.RC_ID, build.DOWNSTREAM[3]["sec"] << 56,
                                    bytes(range(16))))
    by_id[2] |= 0x40
    outcome = await inject(env, 0, bytes(by_id))
    expect_outcome(outcome, "forward", egress=3, what="poisoned message routed by ID")
    await settle(env, limit=DRAIN_LIMIT)
    await inject(env, 0, status)
    await inject(env, 0, clear)
    await settle(env, limit=DRAIN_LIMIT)

    poisoned = bytearray(make.broadcast(64))
    poisoned[2] |= 0x40
    poisoned = bytes(poisoned)
    outcome = await inject(env, 0, poisoned)
    expect_outcome(outcome, "forward", "broadcast", what="poisoned broadcast")
    await settle(env, limit=DRAIN_LIMIT)
    check_copies(env, poisoned, DOWN)
    await inject(env, 0, build.cfg_read(build.UP_BUS, 0, 0, 0x01, type1=False, tag=0x24))
    await settle(env, limit=DRAIN_LIMIT)
    check_returns(env)
    env.finish()


def bridge_write(index, register, value, tag, first_be=0xF):
    if index == 0:
        return build.cfg_write(build.UP_BUS, 0, 0, register, value, type1=False, tag=tag, first_be=first_be)
    return build.cfg_write(build.INTERNAL_BUS, index - 1, 0, register, value, tag=tag, first_be=first_be)


@cocotb.test()
async def test_broadcast_d3hot_and_enables(dut):
    """A broadcast is copied with bridges in D3hot and with every Command enable off, as a message not routed by address."""
    env = await bench(dut)
    make = Maker()
    cases = (
        ("bridges 0 and 2 in D3hot", REG_PMCSR, (0, 2), 0b11, 0b00, 0x1),
        ("Command enables off", 0x01, (0, 1, 2, 3, 4), 0x0000, build.CMD_ALL, 0x3),
    )
    tag = 0x50
    for what, register, bridges, value, restore, first_be in cases:
        for index in bridges:
            tag += 1
            await inject(env, 0, bridge_write(index, register, value, tag, first_be))
        for size in (0, 64):
            broadcast = make.broadcast(size)
            outcome = await inject(env, 0, broadcast)
            expect_outcome(outcome, "forward", "broadcast", what=f"broadcast with {what}")
            await settle(env, limit=DRAIN_LIMIT)
            check_copies(env, broadcast, DOWN)
        for index in bridges:
            tag += 1
            await inject(env, 0, bridge_write(index, register, restore, tag, first_be))
        await settle(env, limit=DRAIN_LIMIT)
    check_returns(env)
    env.finish()


# -----------------------------------------------------------------------------
# Links up and down
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_broadcast_links_up(dut):
    """A broadcast reaches exactly the downstream ports whose link is up, for 0 to 4 of them."""
    env = await bench(dut)
    make = Maker()
    chooser = random.Random(RANDOM_SEED)
    for count in (4, 3, 2, 1, 0, 2, 4):
        up = sorted(chooser.sample(DOWN, count))
        await hold_links(env, [port for port in DOWN if port not in up])
        await settle(env, limit=DRAIN_LIMIT)
        for size in (0, 512):
            broadcast = make.broadcast(size)
            outcome = await inject(env, 0, broadcast)
            if up:
                expect_outcome(outcome, "forward", "broadcast", what=f"broadcast with ports {up} up")
            else:
                expect_outcome(outcome, "drop", "broadcast_none", what="broadcast with every link down")
            env.send(0, make.write(0, up[0] if up else 1))
            await settle(env, limit=DRAIN_LIMIT)
            check_copies(env, broadcast, up)
    await hold_links(env, [])
    await settle(env, limit=DRAIN_LIMIT)
    check_returns(env)
    env.finish()


# -----------------------------------------------------------------------------
# Starved port and the replication reserve
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_broadcast_reserve_full(dut):
    """Copies wait on a port starved of posted credits; once the reserve is full port 0 waits and loses nothing."""
    starved = 2
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    hold = CreditHold(env, starved, CLS_P)
    hold.start()

    # The one posted header of the starved port is spent
    filler = make.write(0, starved)
    env.send(0, filler)
    await env.wait_until(lambda: seen(env, starved, filler), LINK_LIMIT, "the filler write")

    # Copies to ports 2 to 4 come from the reserve, 17 cells each, so the
    # second broadcast cannot start while the first one's copy is stuck
    first = make.broadcast(512)
    second = make.broadcast(512)
    assert 3 * cells(first) == REPL_CELLS
    behind = [make.write(0, 3), make.read(0, 4), make.write(0, 1), make.write(0, starved)]
    for tlp in [first, second] + behind:
        env.send(0, tlp)

    await env.cycles(HOLD_CYCLES)
    check_copies(env, first, [1, 3, 4])
    early = [port for port in DOWN if seen(env, port, second)]
    assert not early, f"the second broadcast left on ports {early} while the reserve was full"
    passed = [port for port in DOWN for tlp in behind if seen(env, port, tlp)]
    assert not passed, f"TLPs behind a waiting broadcast left on ports {passed}"
    env.log.info("held for %d cycles; port 0 credits %s", HOLD_CYCLES, credit_report(env, 0))

    hold.release()
    await settle(env, limit=DRAIN_LIMIT)
    check_copies(env, first, DOWN)
    check_copies(env, second, DOWN)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_reserve_two_ports(dut):
    """With two ports up each 512-byte broadcast takes one reserve copy, so three stuck copies fill the reserve."""
    starved = 2
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    await hold_links(env, (3, 4))
    await settle(env, limit=DRAIN_LIMIT)
    hold = CreditHold(env, starved, CLS_P)
    hold.start()
    filler = make.write(0, starved)
    env.send(0, filler)
    await env.wait_until(lambda: seen(env, starved, filler), LINK_LIMIT, "the filler write")

    stuck = [make.broadcast(512) for _ in range(REPL_CELLS // cells(make.broadcast(512)))]
    waiting = make.broadcast(512)
    behind = make.write(0, 1)
    for tlp in stuck + [waiting, behind]:
        env.send(0, tlp)
    await env.cycles(HOLD_CYCLES)
    for broadcast in stuck:
        assert seen(env, 1, broadcast) == 1, "a copy to port 1 waited while the reserve had room"
    assert not seen(env, 1, waiting), "a broadcast left port 0 with the reserve full"
    assert not seen(env, 1, behind), "a write passed a broadcast waiting for the reserve"

    hold.release()
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in stuck + [waiting]:
        check_copies(env, broadcast, [1, starved])
    await hold_links(env, ())
    await settle(env, limit=DRAIN_LIMIT)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_starved_port(dut):
    """Small broadcasts pile up on a starved port while the other ports keep receiving theirs."""
    starved = 3
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    hold = CreditHold(env, starved, CLS_P)
    hold.start()

    others = [port for port in DOWN if port != starved]
    broadcasts = [make.broadcast(0 if index % 2 else 4) for index in range(12)]
    for index, broadcast in enumerate(broadcasts):
        env.send(0, broadcast)
        env.send(0, make.write(0, others[index % len(others)]))
    await env.cycles(HOLD_CYCLES)
    for broadcast in broadcasts:
        assert all(seen(env, port, broadcast) == 1 for port in others), "a copy to a port with credits waited"
    reached = sum(seen(env, starved, broadcast) for broadcast in broadcasts)
    assert reached <= 1, f"{reached} copies reached port {starved} on one posted header"

    hold.release()
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in broadcasts:
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


def abandon(hold):
    """End a credit hold without delivering its updates, whose link has gone."""
    hold.active = False
    hold.held = []
    del hold.link.schedule_pfc


@cocotb.test()
async def test_broadcast_flushed_copies(dut):
    """Copies stuck on a starved port are flushed and counted when its link falls, and the reserve comes back."""
    starved = 3
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    hold = CreditHold(env, starved, CLS_P)
    hold.start()
    filler = make.write(0, starved)
    env.send(0, filler)
    await env.wait_until(lambda: seen(env, starved, filler), LINK_LIMIT, "the filler write")

    stuck = [make.broadcast(size) for size in (0, 64, 4)]
    for broadcast in stuck:
        env.send(0, broadcast)
    await env.cycles(1_000)
    for broadcast in stuck:
        check_copies(env, broadcast, [1, 2, 4])

    # The copies still queued for port 3 are dropped by its flush
    link = env.ports[starved].link
    link.drop(cycles=50)
    await env.wait_until(lambda: not link.up, LINK_LIMIT, f"port {starved} link down")
    abandon(hold)
    await env.wait_link_up(limit=LINK_LIMIT)
    await settle(env, limit=DRAIN_LIMIT)
    assert env.model.counters["flush_drop"][starved] == len(stuck), \
        f"model flushed {env.model.counters['flush_drop'][starved]} copies, {len(stuck)} were queued"
    read = build.cfg_read(build.INTERNAL_BUS, starved - 1, 0, 0x110 >> 2, tag=0x31)
    await inject(env, 0, read)

    # Every reserve cell is free again, or a 512-byte broadcast would wait for ever
    after = [make.broadcast(512) for _ in range(3)]
    for broadcast in after:
        env.send(0, broadcast)
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in after:
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_copy_cut(dut):
    """A copy cut by link-down in mid-transmission is dropped and counted, on the first copy's port and another."""
    env = await bench(dut)
    make = Maker()
    for port in (1, 3):
        sink = env.ports[port].sink
        sink.backpressure = 0.9
        broadcast = make.broadcast(512)
        env.send(0, broadcast)
        await env.wait_until(lambda: sink.parts is not None and len(sink.parts) >= 4, LINK_LIMIT,
                             f"the copy in mid-transmission on port {port}")
        env.ports[port].link.drop(cycles=50)
        await env.wait_until(lambda: not env.ports[port].up, LINK_LIMIT, f"port {port} link down")
        sink.backpressure = 0.0
        await env.wait_link_up(limit=LINK_LIMIT)
        await settle(env, limit=DRAIN_LIMIT)
        check_copies(env, broadcast, [other for other in DOWN if other != port])
        read = build.cfg_read(build.INTERNAL_BUS, port - 1, 0, 0x110 >> 2, tag=0x40 + port)
        await inject(env, 0, read)

    after = [make.broadcast(512) for _ in range(3)]
    for broadcast in after:
        env.send(0, broadcast)
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in after:
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_full_rate(dut):
    """Broadcasts between one-beat writes and reads at one beat per cycle on port 0."""
    env = await bench(dut)
    env.ports[0].source.rate_limit = False
    for port in DOWN:
        env.ports[port].sink.rate_limit = False
    make = Maker()
    broadcasts = []
    for index in range(24):
        broadcast = make.broadcast((0, 4, 16)[index % 3], MSG_VENDOR_TYPE1 if index % 4 == 3 else MSG_VENDOR_TYPE0)
        broadcasts.append(broadcast)
        env.send(0, broadcast)
        env.send(0, make.read(0, 1 + index % 4))
        env.send(0, make.write(0, 1 + (index + 2) % 4, size=4))
        env.send(0, make.read(0, 1 + (index + 1) % 4))
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in broadcasts:
        check_copies(env, broadcast, DOWN)
    check_returns(env)
    env.finish()


async def stuck_and_waiting(env, make, starved):
    """A 512-byte broadcast stuck on a starved port, a second one waiting for the reserve, and a write behind."""
    hold = CreditHold(env, starved, CLS_P)
    hold.start()
    filler = make.write(0, starved)
    env.send(0, filler)
    await env.wait_until(lambda: seen(env, starved, filler), LINK_LIMIT, "the filler write")
    first = make.broadcast(512)
    second = make.broadcast(512)
    behind = make.write(0, 3)
    for tlp in (first, second, behind):
        env.send(0, tlp)
    await env.cycles(HOLD_CYCLES // 2)
    assert not any(seen(env, port, second) for port in DOWN), "the second broadcast left with the reserve full"
    assert not seen(env, 3, behind), "a write passed a broadcast waiting for the reserve"
    return hold, first, second, behind


async def reserve_whole(env, make):
    """Three 512-byte broadcasts in a row pass, which needs every reserve cell."""
    after = [make.broadcast(512) for _ in range(3)]
    for broadcast in after:
        env.send(0, broadcast)
    await settle(env, limit=DRAIN_LIMIT)
    for broadcast in after:
        check_copies(env, broadcast, DOWN)


@cocotb.test()
async def test_broadcast_waiting_link_down(dut):
    """The link of the port holding the reserve falls: its copy is flushed, and the waiting broadcast goes on."""
    starved = 2
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    hold, first, second, behind = await stuck_and_waiting(env, make, starved)

    link = env.ports[starved].link
    link.drop(cycles=200)
    await env.wait_until(lambda: not link.up, LINK_LIMIT, f"port {starved} link down")
    abandon(hold)
    await env.wait_link_up(limit=LINK_LIMIT)
    await settle(env, limit=DRAIN_LIMIT)

    # The second broadcast is admitted while port 2 is down, so it has no copy there
    check_copies(env, first, [1, 3, 4])
    check_copies(env, second, [1, 3, 4])
    assert seen(env, 3, behind) == 1, "the write behind the broadcasts was lost"
    await reserve_whole(env, make)
    check_returns(env)
    env.finish()


@cocotb.test()
async def test_broadcast_core_reset(dut):
    """The upstream link-down reset with a copy stuck and a broadcast waiting leaves the whole reserve free."""
    starved = 2
    env = await bench(dut, partner={starved: ONE_POSTED})
    make = Maker()
    hold, _, _, _ = await stuck_and_waiting(env, make, starved)

    upstream = env.ports[0].link
    upstream.hold_down = True
    await env.wait_until(lambda: not any(agent.up for agent in env.ports), LINK_LIMIT, "every link down")
    abandon(hold)
    await env.cycles(40)
    upstream.hold_down = False
    await env.wait_link_up(limit=LINK_LIMIT)
    for write in build.setup_writes():
        env.send(0, write)
    await settle(env, limit=DRAIN_LIMIT)
    await reserve_whole(env, make)
    check_returns(env)
    env.finish()


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_broadcast_random(dut):
    """Random writes, reads and peer traffic on every port with broadcasts mixed in, under backpressure."""
    env = await bench(dut, watchdog=600_000)
    chooser = random.Random(RANDOM_SEED)
    env.set_backpressure(0.25)
    env.set_pauses(0.1)
    make = Maker()
    broadcasts = []
    for _ in range(RANDOM_COUNT):
        pick = chooser.random()
        if pick < 0.12:
            size = chooser.choice((0, 4, 16, 128, 512))
            broadcast = make.broadcast(size, chooser.choice((MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1)))
            broadcasts.append(broadcast)
            env.send(0, broadcast)
        elif pick < 0.45:
            env.send(0, make.write(0, chooser.choice(DOWN), size=chooser.choice((4, 32, 128, 256))))
        elif pick < 0.6:
            env.send(0, make.read(0, chooser.choice(DOWN)))
        else:
            src = chooser.choice(DOWN)
            dst = chooser.choice([0, 0] + [port for port in DOWN if port != src])
            if chooser.random() < 0.8:
                env.send(src, make.write(src, dst, size=chooser.choice((4, 64, 256))))
            else:
                env.send(src, make.read(src, dst))
        if chooser.random() < 0.2:
            await env.cycles(chooser.randrange(1, 40))
    await settle(env, limit=DRAIN_LIMIT * 2)
    for broadcast in broadcasts:
        check_copies(env, broadcast, DOWN)
    env.log.info("random: %d broadcasts among %d TLPs", len(broadcasts), RANDOM_COUNT)
    check_returns(env)
    env.finish()
