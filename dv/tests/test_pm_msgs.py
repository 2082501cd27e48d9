# =============================================================================
# test_pm_msgs.py : power management messages and unsupported message rows
# =============================================================================

import random

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model import tlp_build as build
from model.broadcast import (
    MSG_ASSERT_INTA, MSG_PM_ASPM_NAK, MSG_PME_TO_ACK, MSG_PME_TURN_OFF, MSG_SET_SLOT_PWR,
)
from model.bridge_regs import REG_DEV_CAP, REG_PMCSR
from model.errors import DEV_NONFATAL, DEV_UR, ERR_NONFATAL, REG_CNT_FDROP, REG_CNT_UNSUPP
from model.harness import check_credits, expect_outcome, inject, settle
from model.tlp_fields import (
    MSG_PM_PME, MSG_RT_BCAST, MSG_RT_GATH, MSG_RT_ID, MSG_RT_LOCAL, MSG_RT_RC, MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1,
)
from tb.starve import CreditHold, tap_tx
from tb.stream import CLS_P
from test_err_report import (
    WINDOW_TARGETS, check_messages, error_bench, read_register, reset_window_bench, run_to_root, set_reporting,
    write_register,
)

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN          = (1, 2, 3, 4)
HOST          = 0x1000_0000
ACK_LIMIT     = 5_000
LINK_LIMIT    = 5_000
ACK_QUIET     = 400                              # cycles in which no early PME_TO_Ack may show
RANDOM_SEED   = 0x7E0F
BACK_TO_BACK  = 3
RANDOM_STEPS  = 400
PARTNER_POSTED = 32                              # posted headers of the link model's InitFC


# -----------------------------------------------------------------------------
# Messages
# -----------------------------------------------------------------------------
def turn_off():
    return build.message(MSG_RT_BCAST, MSG_PME_TURN_OFF, build.RC_ID)


def ack_from(port):
    return build.message(MSG_RT_GATH, MSG_PME_TO_ACK, build.endpoint_id(port))


def acks_sent(env):
    """PME_TO_Ack messages transmitted on port 0 so far."""
    return sum(1 for item in env.received(0)
               if len(item.data) == 16 and item.data[0] == 0x35 and item.data[7] == MSG_PME_TO_ACK)


def copies_seen(env, port):
    return sum(1 for item in env.received(port) if item.data == turn_off())


async def wait_copies(env, ports, before):
    """Each listed port has received one more PME_Turn_Off than it had before."""
    await env.wait_until(lambda: all(copies_seen(env, port) > before[port] for port in ports), ACK_LIMIT,
                         f"PME_Turn_Off on ports {list(ports)}")


def copy_counts(env):
    return {port: copies_seen(env, port) for port in DOWN}


async def send_ack(env, port):
    outcome = await inject(env, port, ack_from(port))
    expect_outcome(outcome, "drop", what=f"PME_TO_Ack from port {port}")
    return outcome


async def expect_no_ack(env, before, what):
    await env.cycles(ACK_QUIET)
    assert acks_sent(env) == before, f"PME_TO_Ack sent on port 0 {what}"


async def expect_one_ack(env, before, what):
    await env.wait_until(lambda: acks_sent(env) > before, ACK_LIMIT, f"PME_TO_Ack on port 0 {what}")
    await env.cycles(ACK_QUIET)
    assert acks_sent(env) == before + 1, f"{acks_sent(env) - before} PME_TO_Ack messages {what}"


async def hold_links(env, ports):
    for port in DOWN:
        env.ports[port].link.hold_down = port in ports
    await env.wait_until(lambda: all(env.ports[port].up != (port in ports) for port in DOWN),
                         LINK_LIMIT, f"links {sorted(set(DOWN) - set(ports))} up and the rest down")


# -----------------------------------------------------------------------------
# PME_Turn_Off and PME_TO_Ack gathering
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pm_turn_off_acks(dut):
    """PME_Turn_Off reaches every port; acks in random order give one PME_TO_Ack only after the last."""
    env = await error_bench(dut)
    chooser = random.Random(RANDOM_SEED)
    for round_number in range(3):
        before = copy_counts(env)
        acks = acks_sent(env)
        await inject(env, 0, turn_off())
        await wait_copies(env, DOWN, before)
        order = list(DOWN)
        chooser.shuffle(order)
        for position, port in enumerate(order):
            await env.cycles(chooser.randrange(1, 200))
            await send_ack(env, port)
            if position < len(order) - 1:
                await expect_no_ack(env, acks, f"before the ack of port {order[-1]} (round {round_number})")
        await expect_one_ack(env, acks, f"after the acks of ports {order}")
    await settle(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_turn_off_link_down(dut):
    """A link that falls in place of its ack ends the wait for that port."""
    env = await error_bench(dut)
    before = copy_counts(env)
    acks = acks_sent(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, DOWN, before)
    for port in (1, 4):
        await send_ack(env, port)
    await expect_no_ack(env, acks, "with ports 2 and 3 awaited")
    env.ports[3].link.drop(cycles=50)
    await expect_no_ack(env, acks, "with port 2 awaited")
    env.ports[2].link.drop(cycles=50)
    await expect_one_ack(env, acks, "after the last awaited link fell")
    await env.wait_link_up(limit=LINK_LIMIT)

    # An ack from a port whose link came back is a stray one
    await send_ack(env, 2)
    await expect_no_ack(env, acks + 1, "for an ack after the gathering ended")
    await settle(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_turn_off_starved_port(dut):
    """A PME_Turn_Off copy stuck on a starved port keeps it awaited; its link-down flushes the copy and ends the wait."""
    starved = 2
    env = await error_bench(dut)
    hold = CreditHold(env, starved, CLS_P)
    hold.start()
    spend = [build.mem_write(build.DOWNSTREAM[starved]["mem"][0] + 0x100 * index, bytes(4), tag=index)
             for index in range(PARTNER_POSTED)]
    for write in spend:
        env.send(0, write)
    await env.wait_until(lambda: sum(1 for item in env.received(starved) if item.data in spend) == len(spend),
                         ACK_LIMIT, "the posted headers spent")

    before = copy_counts(env)
    acks = acks_sent(env)
    await inject(env, 0, turn_off())
    others = [port for port in DOWN if port != starved]
    await wait_copies(env, others, before)
    for port in others:
        await send_ack(env, port)
    await expect_no_ack(env, acks, f"with port {starved} awaited behind its credits")
    assert copies_seen(env, starved) == before[starved], f"a copy reached port {starved} without credits"

    link = env.ports[starved].link
    link.drop(cycles=50)
    await env.wait_until(lambda: not link.up, LINK_LIMIT, f"port {starved} link down")
    hold.active = False
    hold.held = []
    del link.schedule_pfc
    await expect_one_ack(env, acks, f"after the link of port {starved} fell")
    await env.wait_link_up(limit=LINK_LIMIT)
    await settle(env)
    await read_register(env, starved, REG_CNT_FDROP)
    await settle(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_turn_off_no_port(dut):
    """A PME_Turn_Off that no downstream port receives is answered at once."""
    env = await error_bench(dut)
    await hold_links(env, DOWN)
    await settle(env)
    acks = acks_sent(env)
    outcome = await inject(env, 0, turn_off())
    expect_outcome(outcome, "drop", "broadcast_none", what="PME_Turn_Off with every link down")
    await expect_one_ack(env, acks, "for a PME_Turn_Off with every link down")

    # Back to back while port 0 holds its egress: each one is answered by its own PME_TO_Ack
    acks = acks_sent(env)
    env.set_backpressure(1.0, ports=[0])
    for _ in range(BACK_TO_BACK):
        env.send(0, turn_off())
    await env.cycles(ACK_QUIET)
    env.set_backpressure(0.0, ports=[0])
    await settle(env)
    assert acks_sent(env) == acks + BACK_TO_BACK, \
        f"{acks_sent(env) - acks} PME_TO_Ack messages for {BACK_TO_BACK} PME_Turn_Off with every link down"

    # With one port up only that port is awaited
    await hold_links(env, (1, 2, 4))
    await settle(env)
    before = copy_counts(env)
    acks = acks_sent(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, (3,), before)
    await expect_no_ack(env, acks, "before the ack of port 3")
    await send_ack(env, 3)
    await expect_one_ack(env, acks, "after the ack of the only port up")
    await hold_links(env, ())
    await settle(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_stray_ack(dut):
    """PME_TO_Ack on a port that is not awaited is discarded without an error."""
    env = await error_bench(dut)
    for port in range(5):
        await set_reporting(env, port, DEV_UR | DEV_NONFATAL)
    acks = acks_sent(env)
    for port in DOWN:
        await send_ack(env, port)
    await expect_no_ack(env, acks, "for acks with no PME_Turn_Off")

    # A repeated ack during a gathering changes nothing
    before = copy_counts(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, DOWN, before)
    for port in (2, 2, 1, 3, 1):
        await send_ack(env, port)
    await expect_no_ack(env, acks, "with port 4 awaited")
    await send_ack(env, 4)
    await expect_one_ack(env, acks, "after the ack of port 4")
    for port in DOWN:
        await read_register(env, port, REG_CNT_UNSUPP)
    await settle(env)
    check_messages(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_turn_off_twice(dut):
    """A second PME_Turn_Off before the acks adds its ports, and one PME_TO_Ack answers both."""
    env = await error_bench(dut)
    before = copy_counts(env)
    acks = acks_sent(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, DOWN, before)
    for port in (1, 2):
        await send_ack(env, port)
    await expect_no_ack(env, acks, "after two acks")

    before = copy_counts(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, DOWN, before)
    for port in (3, 4, 2):
        await send_ack(env, port)
    await expect_no_ack(env, acks, "with port 1 awaited again")
    await send_ack(env, 1)
    await expect_one_ack(env, acks, "for two PME_Turn_Off messages")
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# PM_PME, PM_Active_State_Nak and Set_Slot_Power_Limit
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pm_pme_forwarded(dut):
    """PM_PME from every downstream port reaches port 0 unchanged, behind the port's earlier writes, also in D3hot."""
    env = await error_bench(dut)
    env.set_backpressure(0.3, ports=[0])
    for round_number in range(3):
        for port in DOWN:
            requester = build.endpoint_id(port, function=round_number)
            for index in range(2):
                address = HOST + 0x1000 * port + 0x100 * index
                env.send(port, build.mem_write(address, bytes(range(64)), requester, tag=index))
            env.send(port, build.message(MSG_RT_RC, MSG_PM_PME, requester))
        await settle(env)

    # A message to the root complex passes bridges in D3hot, which is when a PM_PME matters
    for index in (0, 2):
        await write_register(env, index, REG_PMCSR, 0b11, first_be=0x1)
    env.send(2, build.message(MSG_RT_RC, MSG_PM_PME, build.endpoint_id(2)))
    await settle(env)
    for index in (0, 2):
        await write_register(env, index, REG_PMCSR, 0b00, first_be=0x1)
    await settle(env)
    pmes = [item for item in env.received(0) if item.data[0] == 0x30 and item.data[7] == MSG_PM_PME]
    assert len(pmes) == 13, f"{len(pmes)} PM_PME messages reached port 0, 13 sent"
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_aspm_nak_discarded(dut):
    """PM_Active_State_Nak on port 0 is discarded without an error."""
    env = await error_bench(dut)
    await set_reporting(env, 0, DEV_UR | DEV_NONFATAL)
    for _ in range(3):
        outcome = await inject(env, 0, build.message(MSG_RT_LOCAL, MSG_PM_ASPM_NAK, build.RC_ID))
        expect_outcome(outcome, "drop", "pm_discard", what="PM_Active_State_Nak on port 0")
    await read_register(env, 0, REG_CNT_UNSUPP)
    await settle(env)
    check_messages(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_pm_slot_power_captured(dut):
    """Set_Slot_Power_Limit on port 0 sets Captured Slot Power Limit Value and Scale of the upstream bridge."""
    env = await error_bench(dut)
    await read_register(env, 0, REG_DEV_CAP)
    for data in (bytes([0x19, 0x00, 0, 0]), bytes([0xA5, 0x03, 0x5A, 0xFF]), bytes([0xFF, 0xFE, 0, 0]),
                 bytes([0x00, 0x01, 0, 0])):
        outcome = await inject(env, 0, build.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, build.RC_ID, data=data))
        expect_outcome(outcome, "drop", "pm_discard", what=f"Set_Slot_Power_Limit {data.hex()}")
        value = await read_register(env, 0, REG_DEV_CAP)
        captured = (value >> 18) & 0xFF, (value >> 26) & 0x3
        assert captured == env.model.broadcast.captured_power(), \
            f"54h reads {value:#010x} after Set_Slot_Power_Limit {data.hex()}"

    # The downstream bridges capture nothing
    for port in DOWN:
        await read_register(env, port, REG_DEV_CAP)
    await read_register(env, 0, REG_CNT_UNSUPP)
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Bytes 8 to 15 of messages not routed by address
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pm_pme_reset_window(dut):
    """PM_PME from below goes to port 0 while bridge 3's memory window is at reset (0 to FFFFFh)."""
    env = await reset_window_bench(dut)
    await run_to_root(env, (MSG_PM_PME,))


@cocotb.test()
async def test_pm_pme_no_memory_space(dut):
    """PM_PME goes to port 0 while bridge 3's window is at reset and its Memory Space Enable is clear."""
    env = await reset_window_bench(dut, "no memory space")
    await run_to_root(env, (MSG_PM_PME,))


@cocotb.test()
async def test_pm_pme_prefetchable_at_zero(dut):
    """PM_PME goes to port 0 while bridge 3's prefetchable window covers address 0."""
    env = await reset_window_bench(dut, "prefetchable at zero")
    await run_to_root(env, (MSG_PM_PME,))


@cocotb.test()
async def test_pm_pme_address_bytes(dut):
    """PM_PME and a vendor-defined message to the root complex with bytes 8 to 15 in a window go to port 0."""
    env = await reset_window_bench(dut)
    await run_to_root(env, (MSG_PM_PME, MSG_VENDOR_TYPE0), WINDOW_TARGETS)


def vendor_bytes(destination, vendor, low):
    """Bytes 8 to 15 of a vendor-defined message: destination ID, vendor ID and four vendor bytes."""
    return (int(destination) << 48) | (vendor << 32) | low


def bus_id(bus):
    return PcieId(bus, 0, 0)


async def expect_everywhere(env, tlp, what):
    """A broadcast from port 0 reaches every downstream port unchanged."""
    before = {port: sum(1 for item in env.received(port) if item.data == tlp) for port in DOWN}
    await inject(env, 0, tlp)
    await env.wait_until(lambda: all(sum(1 for item in env.received(port) if item.data == tlp) > before[port]
                                     for port in DOWN), ACK_LIMIT, f"{what} on every downstream port")


@cocotb.test()
async def test_pm_routes_reserved_bytes(dut):
    """Messages routed by ID, broadcast, local or gathered keep their own routes when bytes 8 to 15 hit a window."""
    env = await reset_window_bench(dut)

    # Routed by ID: the destination bus decides, whatever the address the bytes would make
    by_id = [
        (2, vendor_bytes(bus_id(build.DOWNSTREAM[4]["sec"]), 0x1AB4, 0x8000_0040), 4),
        (2, vendor_bytes(bus_id(0), 0x0004, 0x1000_0040), 0),         # 4_1000_0040h, bridge 3's prefetchable
        (4, vendor_bytes(bus_id(build.DOWNSTREAM[1]["sec"]), 0x0000, 0x0000_0040), 1),
        (1, vendor_bytes(bus_id(0x40), 0x1AB4, build.DOWNSTREAM[4]["mem"][0]), 0),
        (0, vendor_bytes(bus_id(build.DOWNSTREAM[3]["sec"]), 0x1AB4, build.DOWNSTREAM[1]["mem"][0]), 3),
        (0, vendor_bytes(bus_id(build.DOWNSTREAM[2]["sub"]), 0x0000, 0x0000_0100), 2),
    ]
    for index, (port, target, egress) in enumerate(by_id):
        requester = build.RC_ID if port == 0 else build.endpoint_id(port)
        data = bytes(range(4 * (index % 2)))
        tlp = build.message(MSG_RT_ID, MSG_VENDOR_TYPE0, requester, target, data)
        what = f"vendor message by ID from port {port}, bytes 8-15 {target:#018x}"
        outcome = await inject(env, port, tlp)
        expect_outcome(outcome, "forward", egress=egress, what=what)
        await env.wait_until(lambda: outcome.expect not in env.model.pending[egress], 3000, f"{what} on port {egress}")

    # Broadcast from the root complex, and the PME_TO_Ack messages gathered from below
    acks = acks_sent(env)
    broadcast = build.message(MSG_RT_BCAST, MSG_PME_TURN_OFF, build.RC_ID, build.DOWNSTREAM[2]["mem"][0])
    await expect_everywhere(env, broadcast, "PME_Turn_Off with bytes 8-15 in bridge 2's window")
    for port in DOWN:
        target = 0x40 if port != 3 else build.DOWNSTREAM[1]["mem"][0]
        ack = build.message(MSG_RT_GATH, MSG_PME_TO_ACK, build.endpoint_id(port), target)
        expect_outcome(await inject(env, port, ack), "drop", what=f"PME_TO_Ack from port {port}, bytes {target:#x}")
    await expect_one_ack(env, acks, "after PME_TO_Ack messages with bytes 8-15 in a window")
    vendor = build.message(MSG_RT_BCAST, MSG_VENDOR_TYPE0, build.RC_ID, vendor_bytes(0, 0x1AB4, 0x40), bytes(8))
    await expect_everywhere(env, vendor, "vendor-defined broadcast with bytes 12-15 in bridge 3's window")

    # Local: terminated or served by the switch
    nak = build.message(MSG_RT_LOCAL, MSG_PM_ASPM_NAK, build.RC_ID, build.DOWNSTREAM[2]["mem"][0])
    expect_outcome(await inject(env, 0, nak), "drop", "pm_discard", what="PM_Active_State_Nak with bytes 8-15 set")
    power = build.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, build.RC_ID, build.DOWNSTREAM[4]["mem"][0],
                          data=bytes([0x2A, 0x01, 0, 0]))
    expect_outcome(await inject(env, 0, power), "drop", "pm_discard", what="Set_Slot_Power_Limit with bytes 8-15 set")
    await read_register(env, 0, REG_DEV_CAP)
    terminated = build.message(MSG_RT_LOCAL, MSG_VENDOR_TYPE1, build.endpoint_id(2), vendor_bytes(0, 0x1AB4, 0x40))
    expect_outcome(await inject(env, 2, terminated), "drop", "vendor_local",
                   what="vendor-defined Type 1 local message with bytes 12-15 in bridge 3's window")
    for code in (MSG_ASSERT_INTA, MSG_ASSERT_INTA + 4):
        intx = build.message(MSG_RT_LOCAL, code, build.endpoint_id(2), build.DOWNSTREAM[1]["mem"][0])
        expect_outcome(await inject(env, 2, intx), "drop", "intx", what=f"INTx code {code:#x} with bytes 8-15 set")
        await env.cycles(100)
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Rows that are unsupported
# -----------------------------------------------------------------------------
def unsupported_rows():
    """(port, TLP, description) of every message the tables do not serve where it arrives."""
    rows = []
    for code in (MSG_ASSERT_INTA, MSG_ASSERT_INTA + 3, MSG_ASSERT_INTA + 4):
        rows.append((0, build.message(MSG_RT_LOCAL, code, build.RC_ID), f"INTx code {code:#x} on port 0"))
    rows.append((0, build.message(MSG_RT_GATH, MSG_PME_TO_ACK, build.RC_ID), "PME_TO_Ack on port 0"))
    rows.append((0, build.message(MSG_RT_RC, MSG_PM_PME, build.RC_ID), "PM_PME on port 0"))
    for port in DOWN:
        requester = build.endpoint_id(port)
        rows.append((port, build.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, requester, data=bytes([0x19, 0, 0, 0])),
                     f"Set_Slot_Power_Limit on port {port}"))
        rows.append((port, build.message(MSG_RT_BCAST, MSG_PME_TURN_OFF, requester), f"PME_Turn_Off on port {port}"))
        rows.append((port, build.message(MSG_RT_BCAST, MSG_VENDOR_TYPE0, requester, data=bytes(8)),
                     f"vendor Type 0 broadcast on port {port}"))
        rows.append((port, build.message(MSG_RT_LOCAL, MSG_PM_ASPM_NAK, requester),
                     f"PM_Active_State_Nak on port {port}"))
    return rows


@cocotb.test()
async def test_pm_unsupported_rows(dut):
    """Messages received where the tables do not list them are counted and reported as unsupported."""
    env = await error_bench(dut)
    for port in range(5):
        await set_reporting(env, port, DEV_UR | DEV_NONFATAL)
    errors = env.model.errors
    missing = []
    for port, tlp, what in unsupported_rows():
        sent = errors.sent(port, ERR_NONFATAL)
        outcome = await inject(env, port, tlp)
        expect_outcome(outcome, "drop", "ur_posted", what=what)
        await env.cycles(300)
        if errors.sent(port, ERR_NONFATAL) == sent:
            missing.append(what)
            expect = errors.outstanding.get((port, ERR_NONFATAL))
            if expect in env.model.pending[0]:
                env.model.pending[0].remove(expect)
    assert not missing, "no ERR_NONFATAL for: " + ", ".join(missing)

    # A vendor-defined Type 1 broadcast from below is discarded without an error
    for port in DOWN:
        outcome = await inject(env, port, build.message(MSG_RT_BCAST, MSG_VENDOR_TYPE1, build.endpoint_id(port)))
        expect_outcome(outcome, "drop", "vendor_local", what=f"vendor Type 1 broadcast on port {port}")
    await settle(env)
    for port in range(5):
        await read_register(env, port, REG_CNT_UNSUPP)
    await settle(env)
    check_messages(env, exact=True)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Upstream link-down
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pm_upstream_link_down(dut):
    """The core reset after an upstream link-down ends a gathering without a PME_TO_Ack and clears 54h."""
    env = await error_bench(dut)
    power = build.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, build.RC_ID, data=bytes([0x3C, 0x01, 0, 0]))
    await inject(env, 0, power)
    await read_register(env, 0, REG_DEV_CAP)
    before = copy_counts(env)
    await inject(env, 0, turn_off())
    await wait_copies(env, DOWN, before)
    await send_ack(env, 1)
    await settle(env)
    acks = acks_sent(env)

    link = env.ports[0].link
    link.hold_down = True
    await env.wait_until(lambda: not any(agent.up for agent in env.ports), LINK_LIMIT, "every link down")
    await env.cycles(40)
    link.hold_down = False
    await env.wait_link_up(limit=LINK_LIMIT)
    for write in build.setup_writes():
        env.send(0, write)
    await settle(env)

    for port in (2, 3, 4):
        await send_ack(env, port)
    await expect_no_ack(env, acks, "after the core reset ended the gathering")
    value = await read_register(env, 0, REG_DEV_CAP)
    assert (value >> 18) & 0x3FF == 0, f"54h reads {value:#010x} after the core reset"
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Gatherings among random traffic
# -----------------------------------------------------------------------------
async def ack_later(env, port, delay):
    await env.cycles(delay)
    env.send(port, ack_from(port))


def start_responders(env, chooser):
    """Each endpoint answers every PME_Turn_Off it receives with a PME_TO_Ack after a random delay."""
    def listener_for(port):
        def listener(data):
            if bytes(data) == turn_off():
                cocotb.start_soon(ack_later(env, port, chooser.randrange(1, 300)))
        return listener
    for port in DOWN:
        tap_tx(env, port, listener_for(port))


def gathering_idle(env, offer):
    """The last PME_Turn_Off was taken, no port is awaited and its PME_TO_Ack has left."""
    if offer is not None and offer.accepted < 0:
        return False
    if env.model.broadcast.awaited:
        return False
    return not any(expect.kind == "pme_ack" for expect in env.model.pending[0])


@cocotb.test()
async def test_pm_turn_off_random_traffic(dut):
    """PME_Turn_Off gatherings answered by every endpoint among random writes, reads and broadcasts."""
    env = await error_bench(dut, watchdog=600_000)
    chooser = random.Random(RANDOM_SEED)
    start_responders(env, chooser)
    env.set_backpressure(0.25)
    acks = acks_sent(env)
    offer = None
    turn_offs = 0
    for step in range(RANDOM_STEPS):
        pick = chooser.random()
        if step % 40 == 20:
            await env.wait_until(lambda: gathering_idle(env, offer), ACK_LIMIT, "the previous gathering")
            offer = env.send(0, turn_off())
            turn_offs += 1
        elif pick < 0.3:
            port = chooser.choice(DOWN)
            address = build.DOWNSTREAM[port]["mem"][0] + 0x200 * chooser.randrange(0x800)
            env.send(0, build.mem_write(address, bytes(chooser.choice((4, 64, 256))), tag=step & 0xFF))
        elif pick < 0.4:
            target = (0x1AB4 << 16) | step
            data = bytes(chooser.choice((0, 4, 128)))
            env.send(0, build.message(MSG_RT_BCAST, MSG_VENDOR_TYPE0, build.RC_ID, target, data))
        elif pick < 0.5:
            port = chooser.choice(DOWN)
            address = build.DOWNSTREAM[port]["mem"][0] + 0x200 * chooser.randrange(0x800)
            env.send(0, build.mem_read(address, 4, tag=step & 0xFF))
        else:
            port = chooser.choice(DOWN)
            address = HOST + 0x200 * chooser.randrange(0x800)
            env.send(port, build.mem_write(address, bytes(64), build.endpoint_id(port), tag=step & 0xFF))
        if chooser.random() < 0.3:
            await env.cycles(chooser.randrange(1, 60))
    await env.wait_until(lambda: gathering_idle(env, offer), ACK_LIMIT * 4, "the last gathering")
    await settle(env, limit=60_000)
    assert acks_sent(env) == acks + turn_offs, \
        f"{acks_sent(env) - acks} PME_TO_Ack messages for {turn_offs} PME_Turn_Off"
    env.log.info("random: %d gatherings among %d TLPs", turn_offs, RANDOM_STEPS)
    check_credits(env)
    env.finish()
