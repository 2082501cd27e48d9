# =============================================================================
# slots.py : test steps for slots and INTx wires
# =============================================================================

from model import tlp_build as build
from model.bridge_regs import REG_CMD_STATUS, REG_SLOT_CTL
from model.harness import expect_outcome, inject, read_register, write_register
from model.hotplug import MSG_ASSERT_INTA, MSG_DEASSERT_INTA, MSG_SET_SLOT_PWR, upstream_wire
from model.tlp_fields import MSG_RT_LOCAL, decode

DOWN_PORTS = (1, 2, 3, 4)
LINK_LIMIT = 3000


def services(env):
    return env.model.services


async def read_slot(env, port):
    """68h of bridge port; the scoreboard compares every bit with the model."""
    value = await read_register(env, port, REG_SLOT_CTL)
    expected = env.model.bridges[port].read(REG_SLOT_CTL)[0]
    assert value == expected, f"bridge {port} 68h read {value:#010x}, model {expected:#010x}"
    return value


async def slot_control(env, port, value):
    """A command: write Slot Control (bytes 0 and 1) only."""
    await write_register(env, port, REG_SLOT_CTL, value, first_be=0x3)


async def clear_slot_status(env, port, bits=0x011F_0000):
    """RW1C write to Slot Status alone (bytes 2 and 3), which is not a command."""
    await write_register(env, port, REG_SLOT_CTL, bits, first_be=0xC)


async def set_interrupt_disable(env, port, disable):
    await write_register(env, port, REG_CMD_STATUS, build.CMD_ALL | (0x400 if disable else 0), first_be=0x3)


async def interrupt_status(env, port):
    value = await read_register(env, port, REG_CMD_STATUS)
    return (value >> 19) & 1


def check_outputs(env, ports=DOWN_PORTS):
    problems = []
    for port in ports:
        seen = env.slot_outputs(port)
        expected = services(env).outputs(port)
        if seen != expected:
            problems.append(f"port {port}: power_on, attn_ind, power_ind {seen}, expected {expected}")
    assert not problems, "slot outputs:\n  " + "\n  ".join(problems)


# -----------------------------------------------------------------------------
# INTx
# -----------------------------------------------------------------------------
def intx(port, wire, level):
    code = (MSG_ASSERT_INTA if level else MSG_DEASSERT_INTA) + wire
    return build.message(MSG_RT_LOCAL, code, build.endpoint_id(port))


async def send_intx(env, port, wire, level):
    outcome = await inject(env, port, intx(port, wire, level))
    expect_outcome(outcome, "drop", "intx", what=f"INTx message on port {port}")


def intx_sent(env, start=0):
    """(code) of every INTx message port 0 sent, from an index of its received list."""
    codes = []
    for item in env.received(0)[start:]:
        hdr = decode(item.data)
        if hdr.kind == "msg" and hdr.msg_route == MSG_RT_LOCAL and 0x20 <= hdr.msg_code <= 0x27:
            codes.append(hdr.msg_code)
    return codes


def code_name(code):
    return f"{'Assert' if code < MSG_DEASSERT_INTA else 'Deassert'}_INT{'ABCD'[code & 3]}"


def expect_intx(env, start, wanted, what):
    """The exact INTx messages port 0 sent since start, or none in a build without INTx."""
    seen = intx_sent(env, start)
    if not services(env).intx:
        wanted = []
    assert seen == wanted, (f"{what}: port 0 sent {[code_name(code) for code in seen]}, "
                            f"expected {[code_name(code) for code in wanted]}")


def assert_code(port, wire):
    return MSG_ASSERT_INTA + upstream_wire(port, wire)


def deassert_code(port, wire):
    return MSG_DEASSERT_INTA + upstream_wire(port, wire)


# -----------------------------------------------------------------------------
# Slot power messages and links
# -----------------------------------------------------------------------------
def slot_power_sent(env, port, start=0):
    count = 0
    for item in env.received(port)[start:]:
        hdr = decode(item.data)
        if hdr.kind == "msg" and hdr.msg_code == MSG_SET_SLOT_PWR:
            count += 1
    return count


async def bounce(env, port, down_cycles=1):
    link = env.ports[port].link
    link.drop(down_cycles)
    await env.wait_until(lambda: not link.up, 100, f"port {port} link to drop")
    await env.wait_until(lambda: link.up, LINK_LIMIT, f"port {port} link to return")


async def quiet(env, limit=30_000):
    """Drain, then check that the sent INTx state equals the aggregate."""
    await env.drain(limit=limit)
    await env.cycles(100)
    if env.errors:
        raise AssertionError(env.errors[0])
    services(env).check_quiescent()
