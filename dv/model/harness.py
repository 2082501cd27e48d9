# =============================================================================
# harness.py : raw-TLP test steps on the switch testbench
# =============================================================================

import itertools

from tb.bench import raw_bench

from . import tlp_build as build
from .tlp_fields import CLS_NAMES, decode, summary

SETTLE = 300

_tags = itertools.count()


# -----------------------------------------------------------------------------
# Bring-up
# -----------------------------------------------------------------------------
async def bring_up(dut, watchdog=400_000, skip=()):
    """Raw testbench with the test topology programmed by configuration writes.

    skip lists (bridge, register) pairs left at their reset value.
    """
    env = await raw_bench(dut, watchdog=watchdog, configure=False)
    for write in build.setup_writes(skip=skip):
        env.send(0, write)
    await env.drain(limit=40_000)
    return env


# -----------------------------------------------------------------------------
# Injection and outcomes

# -----------------------------------------------------------------------------
# Bridge registers, every read checked by the scoreboard against the model
# -----------------------------------------------------------------------------
def next_tag():
    return 0x80 | (next(_tags) % 0x80)


def bridge_address(env, index):
    """Bus, device and Type 1 flag of a bridge's configuration space."""
    if index == 0:
        return build.UP_BUS, 0, False
    return env.model.bridges[0].sec_bus, index - 1, True


async def read_register(env, index, register):
    """Read one dword of a bridge and return the completion's data."""
    bus, device, type1 = bridge_address(env, index)
    tag = next_tag()
    outcome = await inject(env, 0, build.cfg_read(bus, device, 0, register, type1=type1, tag=tag))
    expect_outcome(outcome, "local", what=f"read of bridge {index} register {register * 4:#x}")
    await env.wait_until(lambda: outcome.expect not in env.model.pending[0], 5000,
                         f"completion of bridge {index} register {register * 4:#x}")
    for tlp in reversed(env.received(0)):
        cpl = decode(tlp.data)
        if cpl.kind == "cpl" and cpl.tag == tag and len(tlp.data) == 16:
            return int.from_bytes(tlp.data[12:16], "little")
    raise AssertionError(f"no completion with data for the read of bridge {index} register {register * 4:#x}")


async def write_register(env, index, register, value, first_be=0xF):
    """Write one dword of a bridge and wait for its completion.

    TLPs on ports 1 to 4 are not ordered behind a configuration write, so a
    test that depends on the write waits for it here.
    """
    bus, device, type1 = bridge_address(env, index)
    request = build.cfg_write(bus, device, 0, register, value, type1=type1, tag=next_tag(), first_be=first_be)
    outcome = await inject(env, 0, request)
    expect_outcome(outcome, "local", what=f"write of bridge {index} register {register * 4:#x}")
    await env.wait_until(lambda: outcome.expect not in env.model.pending[0], 5000,
                         f"completion of the write of bridge {index} register {register * 4:#x}")

# -----------------------------------------------------------------------------
async def inject(env, port, tlp, gate=True, limit=5000):
    """Send one TLP and wait until the core has taken its last beat."""
    offer = env.send(port, tlp, gate=gate)
    await env.wait_until(lambda: offer.accepted >= 0, limit, f"port {port} to accept {summary(tlp)}")
    return last_outcome(env, port)


def last_outcome(env, port):
    for seen, outcome in reversed(env.model.history):
        if seen == port:
            return outcome
    raise AssertionError(f"model saw no TLP on port {port}")


def expect_outcome(outcome, action, reason="", egress=None, what=""):
    text = f"{what}: model decided {outcome.action} {outcome.egress} ({outcome.reason})"
    assert outcome.action == action, f"{text}, test meant {action}"
    assert outcome.reason.startswith(reason), f"{text}, test meant reason {reason}"
    if egress is not None:
        assert outcome.egress == egress, f"{text}, test meant port {egress}"


async def settle(env, limit=50_000, cycles=SETTLE):
    """Drain every expected TLP, then idle long enough for a stray one to show."""
    await env.drain(limit=limit)
    await env.cycles(cycles)
    if env.errors:
        raise AssertionError(env.errors[0])


# -----------------------------------------------------------------------------
# Credits
# -----------------------------------------------------------------------------
def read_limits(env, port):
    link = env.ports[port].link
    return {cls: link._read_limit(cls) for cls in range(3)}


def sync_limits(env, ports=range(5)):
    """Give the model the limits presented now, for overflow prediction."""
    for port in ports:
        for cls, (hdr, data) in read_limits(env, port).items():
            env.model.set_credit_limit(port, cls, hdr, data)


def check_credits(env, ports=range(5)):
    problems = []
    for port in ports:
        problems += env.model.check_credits(port, read_limits(env, port))
    assert not problems, "credits did not come back:\n  " + "\n  ".join(problems)


def credit_report(env, port):
    limits = read_limits(env, port)
    return ", ".join(f"{CLS_NAMES[cls]} {hdr}/{data}" for cls, (hdr, data) in limits.items())


# -----------------------------------------------------------------------------
# Follow-up traffic
# -----------------------------------------------------------------------------
def good_tlp(port, tag=0x3C):
    """A write that must be forwarded, showing the port still works."""
    if port == 0:
        return build.mem_write(build.DOWNSTREAM[1]["mem"][0] + 0x40, bytes(range(32)), tag=tag)
    return build.mem_write(0x1000_0040, bytes(range(32)), requester=build.endpoint_id(port), tag=tag)


async def prove_port(env, port):
    outcome = await inject(env, port, good_tlp(port))
    expect_outcome(outcome, "forward", what=f"follow-up write on port {port}")
    await settle(env)
    check_credits(env, [port])
