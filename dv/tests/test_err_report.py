# =============================================================================
# test_err_report.py : ERR_ messages, error status bits and counters
# =============================================================================

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model import tlp_build as build
from model.errors import (
    BC_PARITY, BC_SERR, CMD_PARITY, CMD_SERR, DEV_COR, DEV_FATAL, DEV_NONFATAL, DEV_UR,
    ERR_COR, ERR_FATAL, ERR_NAMES, ERR_NONFATAL, ErrorScoreboard,
    REG_BRIDGE_CTL, REG_CMD_STATUS, REG_CNT_FDROP, REG_CNT_FUR, REG_CNT_MALFORM, REG_CNT_UNSUPP,
    REG_DEV_CTL, REG_IO_SECSTATUS, ST_DET_PARITY, ST_MASTER_PARITY, ST_SYSTEM,
)
from model.harness import (
    bring_up, check_credits, expect_outcome, inject, next_tag, read_register, settle, sync_limits, write_register,
)
from model.bridge_regs import CMD_MEM_EN, REG_MEM, REG_PREF, REG_PREF_BASE, REG_PREF_LIMIT
from model.tlp_fields import MSG_RT_RC

# -----------------------------------------------------------------------------
# Test topology
# -----------------------------------------------------------------------------
HOST       = 0x1000_0000
LOCAL_CELLS = 8                                  # local writer cells in use at most
DEVCTL_LOW = 0x10 | (0b010 << 5)                 # Relaxed Ordering on, Max_Payload_Size 512 bytes
EVENT_CODE = {"malformed": ERR_FATAL, "overflow": ERR_FATAL, "ur_posted": ERR_NONFATAL,
              "ur_np": ERR_COR, "cpl_drop": ERR_COR}

def requester(port):
    return build.RC_ID if port == 0 else build.endpoint_id(port)


def routable(port):
    """An address the port forwards."""
    return build.DOWNSTREAM[1]["mem"][0] + 0x2000 if port == 0 else HOST + 0x2000


def unclaimed(port):
    """An address the port answers with UR."""
    return 0x9000_0000 if port == 0 else 0x8600_0000


def error_tlp(port, event):
    tag = next_tag()
    if event == "malformed":
        return build.set_length(build.mem_write(routable(port), bytes(16), requester(port), tag=tag), 3)
    if event == "ur_posted":
        return build.mem_write(unclaimed(port), bytes(8), requester(port), tag=tag)
    if event == "ur_np":
        return build.mem_read(unclaimed(port), 8, requester(port), tag=tag)
    if event == "cpl_drop":
        return build.completion(PcieId(build.INTERNAL_BUS, 1, 0), requester(port), tag, bytes(4))
    raise ValueError(event)


def err_from(port, code):
    return build.message(MSG_RT_RC, code, build.endpoint_id(port))


# -----------------------------------------------------------------------------
# Bring-up and register access
# -----------------------------------------------------------------------------
async def error_bench(dut, watchdog=400_000, skip=()):
    """Test topology, Max_Payload_Size 512 bytes on every bridge, and a scoreboard for merged errors."""
    env = await bring_up(dut, watchdog=watchdog, skip=skip)
    board = ErrorScoreboard(env.model, log=env.log)
    board.seen = env.scoreboard.seen
    env.scoreboard = board
    for index in range(5):
        await set_reporting(env, index, 0)
    await env.drain(limit=20_000)
    return env


async def set_command(env, index, serr=False, parity=False):
    value = build.CMD_ALL | (CMD_SERR if serr else 0) | (CMD_PARITY if parity else 0)
    await write_register(env, index, REG_CMD_STATUS, value, first_be=0x3)


async def set_bridge_control(env, index, serr=False, parity=False):
    value = ((BC_SERR if serr else 0) | (BC_PARITY if parity else 0)) << 16
    await write_register(env, index, REG_BRIDGE_CTL, value, first_be=0x4)


async def set_reporting(env, index, enables):
    await write_register(env, index, REG_DEV_CTL, DEVCTL_LOW | enables, first_be=0x1)


async def clear_status(env, index):
    """Write ones to every RW1C bit of Status, Secondary Status and Device Status."""
    await write_register(env, index, REG_CMD_STATUS, 0xFFFF_0000, first_be=0xC)
    await write_register(env, index, REG_IO_SECSTATUS, 0xFFFF_0000, first_be=0xC)
    await write_register(env, index, REG_DEV_CTL, 0x000F_0000, first_be=0x4)


async def check_status(env, index):
    """Read back the status registers and error controls of a bridge against the model."""
    values = {}
    for register in (REG_CMD_STATUS, REG_IO_SECSTATUS, REG_BRIDGE_CTL, REG_DEV_CTL):
        values[register] = await read_register(env, index, register)
    return values


def model_status(env, index):
    bridge = env.model.errors.bridges[index]
    return bridge.dev_status, bridge.status, bridge.sec_status


# -----------------------------------------------------------------------------
# Error events
# -----------------------------------------------------------------------------
async def raise_event(env, port, event):
    """Make one error of a kind on a port and check the switch model's decision."""
    if event == "overflow":
        await raise_overflow(env, port)
        return
    tlp = error_tlp(port, event)
    outcome = await inject(env, port, tlp)
    if event == "ur_np":
        expect_outcome(outcome, "ur", egress=port, what=f"port {port} {event}")
    else:
        wanted = {"malformed": "malformed", "ur_posted": "ur_posted", "cpl_drop": "cpl_dropped"}[event]
        expect_outcome(outcome, "drop", wanted, what=f"port {port} {event}")


async def raise_overflow(env, port):
    """Five reads against the four non-posted headers of a port, its egress held."""
    held = 1 if port == 0 else 0
    await env.drain(limit=20_000)
    env.set_backpressure(1.0, ports=[held])
    sync_limits(env, [port])
    address = routable(port)
    outcomes = []
    for index in range(5):
        read = build.mem_read(address + 0x100 * index, 4, requester(port), tag=next_tag())
        outcomes.append(await inject(env, port, read, gate=index < 4))
    for outcome in outcomes[:4]:
        expect_outcome(outcome, "forward", egress=held, what=f"port {port} read within credits")
    expect_outcome(outcomes[4], "drop", "overflow", what=f"port {port} fifth read")
    await env.cycles(100)
    env.set_backpressure(0.0, ports=[held])
    await env.drain(limit=20_000)


def check_messages(env, exact=True):
    """Messages sent against errors raised, per bridge and severity."""
    errors = env.model.errors
    problems = []
    for (port, code), raised in sorted(errors.events.items()):
        sent = errors.sent(port, code)
        name = f"bridge {port} {ERR_NAMES[code]}"
        if exact and sent != raised:
            problems.append(f"{name}: {sent} messages for {raised} spaced errors")
        if not exact and not 1 <= sent <= raised:
            problems.append(f"{name}: {sent} messages for {raised} errors")
    assert not problems, "ERR_ messages:\n  " + "\n  ".join(problems)
    env.log.info("ERR_ messages: %s", errors.describe())


# -----------------------------------------------------------------------------
# Reporting enables
# -----------------------------------------------------------------------------
# Event, Command SERR# Enable, Device Control enables, and whether a message is due
ENABLE_CASES = [
    ("malformed", False, 0,                                         False),
    ("malformed", False, DEV_FATAL,                                 True),
    ("malformed", True,  0,                                         True),
    ("malformed", True,  DEV_FATAL,                                 True),
    ("malformed", False, DEV_COR | DEV_NONFATAL | DEV_UR,           False),
    ("overflow",  False, DEV_FATAL,                                 True),
    ("overflow",  True,  0,                                         True),
    ("ur_posted", False, 0,                                         False),
    ("ur_posted", False, DEV_UR,                                    False),
    ("ur_posted", False, DEV_NONFATAL,                              False),
    ("ur_posted", False, DEV_UR | DEV_NONFATAL,                     True),
    ("ur_posted", True,  0,                                         False),
    ("ur_posted", True,  DEV_UR,                                    True),
    ("ur_posted", False, DEV_UR | DEV_COR | DEV_FATAL,              False),
    ("ur_posted", True,  DEV_UR | DEV_NONFATAL | DEV_COR | DEV_FATAL, True),
    ("ur_np",     False, 0,                                         False),
    ("ur_np",     False, DEV_UR,                                    False),
    ("ur_np",     False, DEV_COR,                                   False),
    ("ur_np",     False, DEV_UR | DEV_COR,                          True),
    ("ur_np",     True,  DEV_UR | DEV_NONFATAL | DEV_FATAL,         False),
    ("cpl_drop",  False, 0,                                         False),
    ("cpl_drop",  False, DEV_COR,                                   True),
    ("cpl_drop",  True,  DEV_UR | DEV_NONFATAL | DEV_FATAL,         False),
]


async def run_enable_cases(env, cases):
    for index, (port, event, serr, enables, due) in enumerate(cases):
        errors = env.model.errors
        code = EVENT_CODE[event]
        before = errors.raised(port, code)
        await set_command(env, port, serr=serr)
        await set_reporting(env, port, enables)
        await raise_event(env, port, event)
        await env.drain(limit=20_000)

        raised = errors.raised(port, code) - before
        assert raised == (1 if due else 0), \
            f"case {index}: model raised {raised} {ERR_NAMES[code]} for {event} on bridge {port}, table says {due}"
        await check_status(env, port)
        await clear_status(env, port)
        await set_command(env, port)
        await set_reporting(env, port, 0)
    await settle(env)
    check_messages(env, exact=True)
    check_credits(env)


@cocotb.test()
async def test_err_enables_rotating(dut):
    """Every enable combination of the error table, each on a different detecting bridge."""
    env = await error_bench(dut)
    cases = [(index % 5,) + case for index, case in enumerate(ENABLE_CASES)]
    await run_enable_cases(env, cases)
    env.finish()


@cocotb.test()
async def test_err_enables_every_bridge(dut):
    """Each message kind on and off, with SERR# Enable, on all five bridges."""
    env = await error_bench(dut)
    picks = [ENABLE_CASES[i] for i in (1, 2, 10, 12, 11, 18, 17, 21)]
    cases = [(port,) + case for port in range(5) for case in picks]
    await run_enable_cases(env, cases)
    env.finish()


# -----------------------------------------------------------------------------
# Message fields
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_message_fields(dut):
    """Requester ID, code and routing of each message, and the captured bus of the upstream bridge."""
    env = await error_bench(dut)
    for port in range(5):
        await set_reporting(env, port, DEV_COR | DEV_NONFATAL | DEV_FATAL | DEV_UR)
    for port in range(5):
        for event in ("ur_np", "ur_posted", "malformed"):
            await raise_event(env, port, event)
            await env.drain(limit=20_000)

    # A Type 0 write on another bus moves the upstream bridge's captured bus
    moved = 0x21
    request = build.cfg_write(moved, 0, 0, 0x06, (build.SUB_BUS << 16) | (build.INTERNAL_BUS << 8) | moved,
                              type1=False, tag=next_tag())
    expect_outcome(await inject(env, 0, request), "local", what="write on bus 0x21")
    await env.drain(limit=20_000)
    assert int(env.model.errors.requester(0)) == moved << 8
    for port in (0, 3):
        await raise_event(env, port, "malformed")
        await env.drain(limit=20_000)
    await settle(env)

    seen = [tlp.data for tlp in env.received(0) if env.model.errors.message_key(tlp.data)]
    kinds = {env.model.errors.message_key(data) for data in seen}
    for port in range(5):
        for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL):
            assert (port, code) in kinds, f"no {ERR_NAMES[code]} from bridge {port}"
    check_messages(env, exact=True)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Repeated errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_repeats_one_per_flag(dut):
    """Repeated errors while a message is pending make one message per bridge and severity."""
    env = await error_bench(dut)
    await set_reporting(env, 2, DEV_FATAL)
    await set_reporting(env, 3, DEV_COR | DEV_UR)
    await set_reporting(env, 1, DEV_FATAL)
    await env.drain(limit=20_000)

    # A burst of malformed TLPs back to back on port 2
    offers = [env.send(2, error_tlp(2, "malformed")) for _ in range(6)]
    await env.wait_until(lambda: all(offer.accepted >= 0 for offer in offers), 5000, "burst accepted")
    await settle(env)
    check_messages(env, exact=False)

    # Port 0 held, so local cells fill and later errors meet their pending flag
    env.set_backpressure(1.0, ports=[0])
    counts = {}
    for key in ((1, ERR_FATAL), (3, ERR_COR)):
        counts[key] = env.model.errors.sent(*key), env.model.errors.raised(*key)
    for _ in range(12):
        await raise_event(env, 1, "malformed")
        await raise_event(env, 3, "ur_np")
        await env.cycles(60)
    await env.cycles(300)
    env.set_backpressure(0.0, ports=[0])
    await settle(env)
    check_messages(env, exact=False)

    sent_held = 0
    for key, (sent, raised) in counts.items():
        new_sent = env.model.errors.sent(*key) - sent
        new_raised = env.model.errors.raised(*key) - raised
        env.log.info("bridge %d %s while held: %d errors, %d messages", key[0], ERR_NAMES[key[1]],
                     new_raised, new_sent)
        assert 1 <= new_sent < new_raised, \
            f"bridge {key[0]} {ERR_NAMES[key[1]]}: {new_sent} messages for {new_raised} errors while held"
        sent_held += new_sent
    assert sent_held <= LOCAL_CELLS + len(counts), \
        f"{sent_held} messages made while port 0 was held, beyond {LOCAL_CELLS} local cells and one flag each"
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# ERR_ messages from downstream
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_forwarding(dut):
    """ERR_ messages from ports 1 to 4 under every SERR# enable combination, Received System Error."""
    env = await error_bench(dut)
    current = {}
    for combo in range(16):
        port = 1 + combo % 4
        own_bc, up_bc, own_cmd, up_cmd = [(combo >> bit) & 1 == 1 for bit in range(4)]
        wanted = {(port, "bc"): own_bc, (0, "bc"): up_bc, (port, "cmd"): own_cmd, (0, "cmd"): up_cmd}
        for (index, kind), value in wanted.items():
            if current.get((index, kind), False) != value:
                if kind == "bc":
                    await set_bridge_control(env, index, serr=value)
                else:
                    await set_command(env, index, serr=value)
                current[(index, kind)] = value

        forwarded = len(env.model.errors.forwarded)
        for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL):
            outcome = await inject(env, port, err_from(port, code))
            due = own_bc and up_bc and (code == ERR_COR or (own_cmd and up_cmd))
            expect_outcome(outcome, "forward" if due else "drop", "" if due else "err_discarded",
                           what=f"{ERR_NAMES[code]} from port {port}, enables {combo:04b}")
        await env.drain(limit=20_000)
        assert len(env.model.errors.forwarded) - forwarded == (1 if own_bc and up_bc else 0) + \
            (2 if own_bc and up_bc and own_cmd and up_cmd else 0)
        own = await check_status(env, port)
        up = await check_status(env, 0)
        if own_bc and up_bc and own_cmd and up_cmd:
            # The specification leaves Signaled System Error of forwarding bridges open, so it is only logged
            env.log.info("Signaled System Error after forwarding from port %d: bridge %d %d, bridge 0 %d", port,
                         port, own[REG_CMD_STATUS] >> 30 & 1, up[REG_CMD_STATUS] >> 30 & 1)
        await clear_status(env, port)
        await clear_status(env, 0)

    # With data the codes are ordinary messages to the root complex
    for index in (0, 2):
        await set_bridge_control(env, index)
        await set_command(env, index)
    outcome = await inject(env, 2, build.message(MSG_RT_RC, ERR_NONFATAL, build.endpoint_id(2), data=bytes(range(4))))
    expect_outcome(outcome, "forward", egress=0, what="ERR_NONFATAL code with data from port 2")

    # Messages routed to the root complex are unsupported on port 0
    for code in (ERR_COR, ERR_FATAL):
        outcome = await inject(env, 0, build.message(MSG_RT_RC, code, build.RC_ID))
        expect_outcome(outcome, "drop", "ur_posted", what=f"{ERR_NAMES[code]} received on port 0")
    await check_status(env, 0)
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Messages to the root complex beside a window at its reset value
# -----------------------------------------------------------------------------
OPEN_BRIDGE  = 3                                 # memory window left at reset, 0 to FFFFFh
ROOT_SOURCES = (2, 1, 4)
WINDOW_CASES = ("reset window", "no memory space", "prefetchable at zero")
CLOSED_MEM   = 0x0000_FFF0                       # base FFF00000h above limit 000FFFFFh


async def reset_window_bench(dut, case="reset window"):
    """Bridges numbered and enabled, every SERR# enable set, and bridge 3's memory window at reset.

    With "no memory space" bridge 3's Memory Space Enable is clear, and with
    "prefetchable at zero" its memory window is closed and its prefetchable
    window covers 0 to FFFFFh instead.
    """
    assert case in WINDOW_CASES, case
    env = await error_bench(dut, skip=((OPEN_BRIDGE, REG_MEM),))
    for index in range(5):
        await set_command(env, index, serr=True)
        await set_bridge_control(env, index, serr=True)
    if case == "no memory space":
        command = (build.CMD_ALL & ~CMD_MEM_EN) | CMD_SERR
        await write_register(env, OPEN_BRIDGE, REG_CMD_STATUS, command, first_be=0x3)
    if case == "prefetchable at zero":
        await write_register(env, OPEN_BRIDGE, REG_MEM, CLOSED_MEM)
        for register in (REG_PREF, REG_PREF_BASE, REG_PREF_LIMIT):
            await write_register(env, OPEN_BRIDGE, register, 0)
    bridge = env.model.bridges[OPEN_BRIDGE]
    assert bridge.in_memory_windows(0), f"bridge {OPEN_BRIDGE} claims no address 0 ({case})"
    await settle(env)
    return env


async def expect_upstream(env, port, tlp, what):
    """A message received on a downstream port leaves on port 0 unchanged, and nowhere else."""
    outcome = await inject(env, port, tlp)
    expect_outcome(outcome, "forward", egress=0, what=what)
    await env.wait_until(lambda: outcome.expect not in env.model.pending[0], 3000, f"{what} on port 0")


async def run_to_root(env, codes, targets=(0,)):
    """Each message code from each source port, with each value of bytes 8 to 15."""
    for target in targets:
        for port in ROOT_SOURCES:
            for code in codes:
                tlp = build.message(MSG_RT_RC, code, build.endpoint_id(port), target)
                await expect_upstream(env, port, tlp, f"message {code:#04x} from port {port}, bytes 8-15 {target:#x}")
    await settle(env)
    check_credits(env)
    env.finish()


ERR_CODES = (ERR_COR, ERR_NONFATAL, ERR_FATAL)
# Bytes 8 to 15 in bridge 1's memory window and in bridge 3's prefetchable window
WINDOW_TARGETS = (build.DOWNSTREAM[1]["mem"][0], build.DOWNSTREAM[3]["pref"][0] + 0x40)


@cocotb.test()
async def test_err_to_root_reset_window(dut):
    """ERR_ messages from below go to port 0 while bridge 3's memory window is at reset (0 to FFFFFh)."""
    env = await reset_window_bench(dut)
    await run_to_root(env, ERR_CODES)


@cocotb.test()
async def test_err_to_root_no_memory_space(dut):
    """ERR_ messages go to port 0 while bridge 3's window is at reset and its Memory Space Enable is clear."""
    env = await reset_window_bench(dut, "no memory space")
    await run_to_root(env, ERR_CODES)


@cocotb.test()
async def test_err_to_root_prefetchable_at_zero(dut):
    """ERR_ messages go to port 0 while bridge 3's prefetchable window covers address 0."""
    env = await reset_window_bench(dut, "prefetchable at zero")
    await run_to_root(env, ERR_CODES)


@cocotb.test()
async def test_err_to_root_address_bytes(dut):
    """ERR_ messages whose bytes 8 to 15 fall in a downstream window go to port 0."""
    env = await reset_window_bench(dut)
    await run_to_root(env, ERR_CODES, WINDOW_TARGETS)


# -----------------------------------------------------------------------------
# Status bits
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_status_rw1c(dut):
    """Device Status, Status and Secondary Status bits set, read back and cleared by writing ones."""
    env = await error_bench(dut)
    for port in (0, 3):
        # Device Status: every bit, then cleared one byte lane and one bit at a time
        for event in ("ur_np", "ur_posted", "malformed"):
            await raise_event(env, port, event)
        await env.drain(limit=20_000)
        assert model_status(env, port)[0] == DEV_COR | DEV_NONFATAL | DEV_FATAL | DEV_UR
        await read_register(env, port, REG_DEV_CTL)
        await write_register(env, port, REG_DEV_CTL, 0x0000_0000, first_be=0xC)
        await read_register(env, port, REG_DEV_CTL)
        await write_register(env, port, REG_DEV_CTL, DEVCTL_LOW | (DEV_COR << 16), first_be=0x5)
        await read_register(env, port, REG_DEV_CTL)
        await write_register(env, port, REG_DEV_CTL, (DEV_FATAL | DEV_UR) << 16, first_be=0x4)
        await read_register(env, port, REG_DEV_CTL)
        await write_register(env, port, REG_DEV_CTL, 0xFFFF_0000, first_be=0x8)
        await read_register(env, port, REG_DEV_CTL)
        await write_register(env, port, REG_DEV_CTL, 0xFFFF_0000 | DEVCTL_LOW, first_be=0xD)
        await read_register(env, port, REG_DEV_CTL)
        assert model_status(env, port)[0] == 0

        # Status and Secondary Status
        poisoned_cpl = build.completion(requester(1 if port == 0 else 0), requester(port), next_tag(),
                                        bytes(range(8)))
        poisoned_cpl = bytes([poisoned_cpl[0], poisoned_cpl[1], poisoned_cpl[2] | 0x40]) + poisoned_cpl[3:]
        await set_command(env, port, serr=True, parity=True)
        await set_bridge_control(env, port, serr=True, parity=True)
        await raise_event(env, port, "malformed")
        outcome = await inject(env, port, poisoned_cpl)
        expect_outcome(outcome, "forward", what=f"poisoned completion on port {port}")
        if port != 0:
            outcome = await inject(env, port, err_from(port, ERR_NONFATAL))
        await env.drain(limit=20_000)
        await check_status(env, port)
        dev_status, status, sec_status = model_status(env, port)
        assert status & ST_SYSTEM, "Signaled System Error not predicted"
        assert (status if port == 0 else sec_status) & (ST_DET_PARITY | ST_MASTER_PARITY) == \
            ST_DET_PARITY | ST_MASTER_PARITY
        await write_register(env, port, REG_CMD_STATUS, 0x0000_0000, first_be=0xC)
        await write_register(env, port, REG_IO_SECSTATUS, 0x0000_0000, first_be=0xC)
        await check_status(env, port)
        await write_register(env, port, REG_CMD_STATUS, ST_SYSTEM << 16, first_be=0x8)
        await write_register(env, port, REG_IO_SECSTATUS, ST_DET_PARITY << 16, first_be=0x8)
        await check_status(env, port)
        await clear_status(env, port)
        await check_status(env, port)
        assert model_status(env, port) == (0, 0, 0)
        await set_command(env, port)
        await set_bridge_control(env, port)
    await settle(env)
    check_messages(env, exact=True)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_counters(dut):
    """Malformed and unsupported counters of every bridge; read only; far from saturation."""
    env = await error_bench(dut)
    plan = {port: {"malformed": port + 1, "overflow": 1 if port in (0, 2) else 0,
                   "ur_np": 2 + port % 2, "ur_posted": 4 - port % 3, "cpl_drop": 1 + port // 2}
            for port in range(5)}
    for port, events in plan.items():
        for event, count in events.items():
            for _ in range(count):
                await raise_event(env, port, event)
    await settle(env)

    for port, events in plan.items():
        bridge = env.model.errors.bridges[port]
        malformed = events["malformed"] + events["overflow"]
        unsupported = events["ur_np"] + events["ur_posted"] + events["cpl_drop"]
        assert bridge.counters == {"malformed": malformed, "unsupported": unsupported}, \
            f"bridge {port}: model counted {bridge.counters}"
        await read_register(env, port, REG_CNT_MALFORM)
        await read_register(env, port, REG_CNT_UNSUPP)

        # Read only: writes change nothing
        await write_register(env, port, REG_CNT_MALFORM, 0xFFFF_FFFF)
        await write_register(env, port, REG_CNT_UNSUPP, 0)
        await read_register(env, port, REG_CNT_MALFORM)
        await read_register(env, port, REG_CNT_UNSUPP)

        # No link went down, so the flush counters read zero
        for register in (REG_CNT_FDROP, REG_CNT_FUR):
            value = await read_register(env, port, register)
            assert value == 0, f"bridge {port} register {register * 4:#x} reads {value:#x} with no flush"
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Unsupported configuration requests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_err_config_ur_reported(dut):
    """Configuration requests answered with UR count and report at the bridge of their ingress port."""
    env = await error_bench(dut)
    for port in range(5):
        await set_reporting(env, port, DEV_COR | DEV_UR)
    cases = [
        (0, build.cfg_read(build.UP_BUS, 0, 3, 0x00, type1=False, tag=next_tag()), "Type 0 function 3"),
        (0, build.cfg_write(build.UP_BUS, 0, 7, 0x01, 0x7, type1=False, tag=next_tag()), "Type 0 write function 7"),
        (0, build.cfg_read(build.INTERNAL_BUS, 4, 0, 0x00, tag=next_tag()), "internal bus device 4"),
        (0, build.cfg_read(build.INTERNAL_BUS, 1, 2, 0x00, tag=next_tag()), "internal bus function 2"),
        (0, build.cfg_read(build.DOWNSTREAM[2]["sec"], 5, 0, 0x00, tag=next_tag()), "secondary bus device 5"),
        (0, build.cfg_read(build.SUB_BUS + 1, 0, 0, 0x00, tag=next_tag()), "bus above the subordinate bus"),
    ] + [(port, build.cfg_read(build.INTERNAL_BUS, 0, 0, 0x00, requester=build.endpoint_id(port), tag=next_tag()),
          f"configuration read on port {port}") for port in range(1, 5)]
    # Each case runs on, so that one report lists every case without its message
    errors = env.model.errors
    missing = []
    for port, request, what in cases:
        sent = errors.sent(port, ERR_COR)
        outcome = await inject(env, port, request)
        expect_outcome(outcome, "ur", egress=port, what=what)
        await env.wait_until(lambda: outcome.expect not in env.model.pending[port], 5000, f"UR completion, {what}")
        await env.cycles(300)
        if errors.sent(port, ERR_COR) == sent:
            missing.append(what)
            env.model.pending[0].remove(errors.outstanding[(port, ERR_COR)])
    assert not missing, "no ERR_COR for the UR completion of: " + ", ".join(missing)
    for port in range(5):
        await check_status(env, port)
        await read_register(env, port, REG_CNT_UNSUPP)
    assert env.model.errors.bridges[0].counters["unsupported"] == 6
    await settle(env)
    check_messages(env, exact=True)
    check_credits(env)
    env.finish()
