# =============================================================================
# harness.py : raw-TLP test steps on the switch testbench
# =============================================================================

from tb.bench import raw_bench

from . import tlp_build as build
from .tlp_fields import CLS_NAMES, summary

SETTLE = 300


# -----------------------------------------------------------------------------
# Bring-up
# -----------------------------------------------------------------------------
async def bring_up(dut, watchdog=400_000):
    """Raw testbench with the test topology programmed by configuration writes."""
    env = await raw_bench(dut, watchdog=watchdog, configure=False)
    for write in build.setup_writes():
        env.send(0, write)
    await env.drain(limit=40_000)
    return env


# -----------------------------------------------------------------------------
# Injection and outcomes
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
