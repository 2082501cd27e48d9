# =============================================================================
# test_errors.py : malformed, overflow and unsupported requests
# =============================================================================

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model import tlp_build as build
from model.harness import (
    check_credits, credit_report, expect_outcome, inject, last_outcome, prove_port, settle, sync_limits,
)
from model.errors import DEV_COR, DEV_FATAL, DEV_NONFATAL, DEV_UR, ST_DET_PARITY, ST_MASTER_PARITY
from model.tlp_fields import CLS_NAMES, decode, summary
from test_err_report import (
    REG_CNT_MALFORM, REG_CNT_UNSUPP, check_status, clear_status, error_bench, model_status, raise_event,
    read_register, set_bridge_control, set_command,
)

# -----------------------------------------------------------------------------
# Malformed cases
# -----------------------------------------------------------------------------
HOST = 0x1000_0000


def target(port):
    """An address the port would route, and the requester ID it uses."""
    if port == 0:
        return build.DOWNSTREAM[1]["mem"][0] + 0x1000, build.RC_ID
    return HOST + 0x1000, build.endpoint_id(port)


def io_target(port):
    return (build.DOWNSTREAM[1]["io"][0] + 0x10) if port == 0 else 0x9010


def config_target(port):
    return build.cfg_read(build.DOWNSTREAM[1]["sec"], 0, 0, 0x00, requester=target(port)[1], tag=0x11)


def malformed_cases(port):
    address, requester = target(port)
    write = build.mem_write(address, bytes(range(16)), requester, tag=0x21)
    read = build.mem_read(address, 8, requester, tag=0x22)
    io = build.io_read(io_target(port), requester, tag=0x23)
    config = config_target(port)
    page_end = (address | 0xFFF) - 7
    return {
        "length below payload":   build.set_length(write, 3),
        "length above payload":   build.set_length(write, 5),
        "digest flag, no digest": build.set_digest(write)[:-4],
        "extra dword":            write + b"\0\0\0\0",
        "payload above MPS":      build.mem_write(address, bytes(516), requester, tag=0x24),
        "write crosses 4 KB":     build.mem_write(page_end, bytes(16), requester, tag=0x25),
        "read crosses 4 KB":      build.mem_read(page_end - 0xF8, 512, requester, tag=0x26),
        "reserved type":          build.set_fmt_type(write, 0b010, 0b00011),
        "reserved fmt":           build.set_fmt_type(write, 0b110, 0b00000),
        "4 dword config":         build.set_fmt_type(config + b"\0\0\0\0", 0b001, 0b00101),
        "3 dword message":        build.set_fmt_type(read, 0b000, 0b10000),
        "TLP prefix":             build.with_prefix(write),
        "config length 2":        build.set_length(config, 2),
        "config last BE":         build.set_byte_enables(config, 0xF, 0x1),
        "config TC 1":            build.set_tc(config, 1),
        "I/O length 2":           build.set_length(io, 2),
        "I/O last BE":            build.set_byte_enables(io, 0xF, 0x8),
        "I/O TC 7":               build.set_tc(io, 7),
        "length 1 with last BE":  build.set_byte_enables(build.mem_read(address, 4, requester, tag=0x27), 0xF, 0x3),
        "first BE zero":          build.set_byte_enables(read, 0x0, 0xF),
        "last BE zero":           build.set_byte_enables(write, 0xF, 0x0),
    }


async def widen_posted(env, port):
    """Let a downstream posted window grow past one largest TLP.

    A 512-byte write is held in the switch by backpressure so the port's
    posted class runs dry and grows, and its return then leaves room for a
    TLP above Max_Payload_Size to be judged on its fields instead of credits.
    """
    env.set_backpressure(1.0, ports=[0])
    await inject(env, port, build.mem_write(HOST, bytes(512), build.endpoint_id(port), tag=0x30))

    # The hold lasts until one growth step has reached the partner, which can
    # take until the periodic UpdateFC (interface specification, section 4.1)
    link = env.ports[port].link

    def grown():
        view = link.core_view[0]
        return view is not None and view.available()[1] >= 32

    await env.wait_until(grown, 20_000, f"port {port}'s posted window to grow")
    env.set_backpressure(0.0, ports=[0])
    await settle(env)


async def run_malformed(env, port, finish=True):
    failures = []
    for name, tlp in malformed_cases(port).items():
        if name == "payload above MPS" and port != 0:
            await widen_posted(env, port)
        sync_limits(env, [port])
        outcome = await (send_counted(env, port, tlp) if decode(tlp).kind == "prefix" else inject(env, port, tlp))
        try:
            expect_outcome(outcome, "drop", "malformed", what=f"port {port} {name}")
            await prove_port(env, port)
        except AssertionError as error:
            failures.append(f"{name}: {error}")
            env.log.error("port %d case %s: %s", port, name, error)
            if env.errors:
                raise
    assert not failures, f"port {port} malformed cases failed:\n" + "\n".join(failures)
    assert env.model.counters["malformed"][port] == len(malformed_cases(port))
    if finish:
        env.finish()


@cocotb.test()
async def test_malformed_upstream(dut):
    """Every malformed rule on port 0, each followed by a forwarded write."""
    env = await error_bench(dut)
    await run_malformed(env, 0)


@cocotb.test()
async def test_malformed_downstream(dut):
    """Every malformed rule on port 2, each followed by a forwarded write."""
    env = await error_bench(dut)
    await run_malformed(env, 2)


@cocotb.test()
async def test_malformed_other_ports(dut):
    """Every malformed rule on ports 1, 3 and 4."""
    env = await error_bench(dut)
    for port in (1, 3, 4):
        await run_malformed(env, port, finish=False)
    env.finish()


@cocotb.test()
async def test_malformed_overlong(dut):
    """A write whose payload runs 2,100 dwords past its Length of 4, on port 0 and port 2, dropped as malformed."""
    env = await error_bench(dut)
    for port in (0, 2):
        address, requester = target(port)
        write = build.mem_write(address, bytes(range(16)), requester, tag=0x28)
        sync_limits(env, [port])
        outcome = await inject(env, port, write + bytes(4 * 2100))
        expect_outcome(outcome, "drop", "malformed", what=f"port {port} write with 2,100 extra dwords")
        await prove_port(env, port)
    env.finish()


# -----------------------------------------------------------------------------
# Receiver overflow
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_overflow_headers(dut):
    """Five reads against four non-posted headers on port 0, the fifth past the gate."""
    env = await error_bench(dut)
    env.set_backpressure(1.0, ports=[1])
    await env.cycles(50)
    sync_limits(env)

    base = build.DOWNSTREAM[1]["mem"][0]
    outcomes = []
    for index in range(5):
        read = build.mem_read(base + 0x100 * index, 4, tag=0x50 + index)
        outcomes.append(await inject(env, 0, read, gate=index < 4))
    for outcome in outcomes[:4]:
        expect_outcome(outcome, "forward", egress=1, what="read within credits")
    expect_outcome(outcomes[4], "drop", "overflow", what="fifth read")

    await env.cycles(500)
    env.set_backpressure(0.0, ports=[1])
    await settle(env)
    check_credits(env)
    await prove_port(env, 0)
    assert env.model.counters["overflow"][0] == 1
    env.finish()


@cocotb.test()
async def test_overflow_data(dut):
    """Three I/O writes against two non-posted data credits on port 3."""
    env = await error_bench(dut)
    env.set_backpressure(1.0, ports=[0])
    await env.cycles(50)
    sync_limits(env)

    outcomes = []
    for index in range(3):
        tlp = build.io_write(0x9000 + 4 * index, index, requester=build.endpoint_id(3), tag=0x60 + index)
        outcomes.append(await inject(env, 3, tlp, gate=index < 2))
    expect_outcome(outcomes[0], "forward", egress=0, what="first I/O write")
    expect_outcome(outcomes[1], "forward", egress=0, what="second I/O write")
    expect_outcome(outcomes[2], "drop", "overflow", what="third I/O write")

    await env.cycles(500)
    env.set_backpressure(0.0, ports=[0])
    await settle(env)
    check_credits(env)
    await prove_port(env, 3)
    env.finish()


# -----------------------------------------------------------------------------
# TLP prefixes
# -----------------------------------------------------------------------------
PREFIXES      = (0x9100_0001, 0x9000_0000, 0x8E00_0000, 0x9E00_1234)  # PASID, TPH, local and end-end vendor
RETURN_LIMIT  = 2000                             # cycles for a returned credit to reach the partner


def with_prefixes(tlp, count):
    for index in range(count):
        tlp = build.with_prefix(tlp, PREFIXES[index])
    return tlp


async def send_counted(env, port, tlp, limit=5000):
    """Send a TLP that the link partner charges to the class of the header behind its prefixes.

    The partner's own gate gives a prefixed TLP no class, so its credits are
    counted here, as a real transmitter would count them.
    """
    hdr = decode(tlp)
    counter = env.ports[port].link.core_view[hdr.cls]
    await env.wait_until(lambda: counter.covers(hdr.data_credits), limit,
                         f"port {port} credits for {summary(tlp)}")
    counter.consume(hdr.data_credits)
    offer = env.send(port, tlp, gate=False)
    await env.wait_until(lambda: offer.accepted >= 0, limit, f"port {port} to accept {summary(tlp)}")
    return last_outcome(env, port)


def window(env, port, cls):
    return env.ports[port].link.core_view[cls].available()


async def prefix_returned(env, port, tlp, what):
    """A prefixed TLP is dropped as malformed and the partner's window of its class comes back.

    Returns what went wrong, or an empty string.
    """
    cls = decode(tlp).cls
    before = window(env, port, cls)
    sync_limits(env, [port])
    outcome = await send_counted(env, port, tlp)
    expect_outcome(outcome, "drop", "malformed", what=what)

    # Growth may add to the window meanwhile, so it must come back at least whole
    start = env.cycle
    while any(now < then for now, then in zip(window(env, port, cls), before)):
        if env.cycle - start > RETURN_LIMIT:
            return (f"port {port}: {what}: the partner's {CLS_NAMES[cls]} window is {window(env, port, cls)} "
                    f"{RETURN_LIMIT} cycles after the drop, {before} before it; the core presents "
                    f"{credit_report(env, port)}")
        await env.cycles(1)
    return ""


async def expect_prefix_returned(env, port, tlp, what):
    problem = await prefix_returned(env, port, tlp, what)
    assert not problem, problem


def prefix_cases(port, count):
    """A one-dword write, a read and a one-dword completion from a port, each behind prefixes."""
    address, requester = target(port)
    cpl_to = build.endpoint_id(1) if port == 0 else build.RC_ID
    return [
        ("posted", with_prefixes(build.mem_write(address, bytes(4), requester, tag=0x61), count)),
        ("non-posted", with_prefixes(build.mem_read(address, 4, requester, tag=0x62), count)),
        ("completion", with_prefixes(build.completion(cpl_to, requester, 0x63, bytes(4)), count)),
    ]


@cocotb.test()
async def test_prefix_credits_downstream(dut):
    """A one-dword write behind a prefix on port 2 returns its credit, so the initial posted window of 1/32 reopens."""
    env = await error_bench(dut)
    port = 2
    assert window(env, port, 0) == (1, 32), f"port {port} posted window {window(env, port, 0)} before the test"
    address, requester = target(port)
    write = with_prefixes(build.mem_write(address, bytes(4), requester, tag=0x60), 1)
    await expect_prefix_returned(env, port, write, "one-dword write behind one prefix")
    await read_register(env, port, REG_CNT_MALFORM)
    await prove_port(env, port)
    env.finish()


@cocotb.test()
async def test_prefix_credits_upstream(dut):
    """A write, a read and a completion behind a prefix on port 0 each return their credits."""
    env = await error_bench(dut)
    problems = []
    for kind, tlp in prefix_cases(0, 1):
        problems.append(await prefix_returned(env, 0, tlp, f"{kind} TLP behind one prefix"))
    problems = [problem for problem in problems if problem]
    assert not problems, "\n".join(problems)
    await read_register(env, 0, REG_CNT_MALFORM)
    await prove_port(env, 0)
    env.finish()


@cocotb.test()
async def test_prefix_credits_several(dut):
    """One to four prefixes, which push the header into the second beat of a 128-bit port, on every port."""
    env = await error_bench(dut)
    plan = [(2, count) for count in (2, 3, 4)] + [(port, 4) for port in (1, 3, 4, 0)]
    for port, count in plan:
        for kind, tlp in prefix_cases(port, count):
            await expect_prefix_returned(env, port, tlp, f"{kind} TLP behind {count} prefixes")
        address, requester = target(port)
        wide = with_prefixes(build.mem_write(address | 0x4_0000_0000, bytes(range(36)), requester, tag=0x64), count)
        await expect_prefix_returned(env, port, wide, f"64-bit write of nine dwords behind {count} prefixes")
        await prove_port(env, port)
    for port in range(5):
        await read_register(env, port, REG_CNT_MALFORM)
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Unsupported requests
# -----------------------------------------------------------------------------
def received_ur(env, port, request):
    """The completion on a port that answers a request, checked field by field."""
    req = decode(request)
    for tlp in reversed(env.received(port)):
        cpl = decode(tlp.data)
        if cpl.kind == "cpl" and cpl.requester_id == req.requester_id and cpl.tag == req.tag:
            return tlp.data
    raise AssertionError(f"no completion for tag {req.tag:#x} on port {port}")


async def expect_ur(env, port, request, completer, what):
    outcome = await inject(env, port, request)
    expect_outcome(outcome, "ur", egress=port, what=what)
    await settle(env)
    seen = received_ur(env, port, request)
    wanted = build.ur_completion(request, completer)
    assert seen == wanted, f"{what}: UR completion {seen.hex()}, expected {wanted.hex()}"
    await prove_port(env, port)


@cocotb.test()
async def test_unroutable_nonposted(dut):
    """Unclaimed reads and I/O get UR completions with the request's fields."""
    env = await error_bench(dut)
    upstream = PcieId(build.UP_BUS, 0, 0)
    odd = PcieId(0, 7, 3)

    await expect_ur(env, 0, build.mem_read(0x9000_0000, 64, odd, tag=0x2C5, attr=0b110, tc=5), upstream,
                    "read outside every window")
    await expect_ur(env, 0, build.mem_read(0x5_0000_0000, 4, odd, tag=0x1C6, attr=0b010), upstream,
                    "64-bit read above every window")
    await expect_ur(env, 0, build.io_read(0x6000, odd, tag=0x47), upstream, "I/O read outside every window")
    for port in (1, 4):
        requester = build.endpoint_id(port)
        completer = PcieId(build.INTERNAL_BUS, port - 1, 0)
        own = build.DOWNSTREAM[port]["mem"][0] + 0x80
        await expect_ur(env, port, build.mem_read(own, 16, requester, tag=0x48, tc=2), completer,
                        f"port {port} read of its own window")
        await expect_ur(env, port, build.mem_read(0x8600_0000, 16, requester, tag=0x49), completer,
                        f"port {port} read of the upstream window only")
    check_credits(env)
    assert env.model.counters["ur_np"] == [3, 2, 0, 0, 2]
    env.finish()


@cocotb.test()
async def test_unroutable_posted(dut):
    """Unclaimed writes and unroutable completions are dropped."""
    env = await error_bench(dut)

    cases = [
        (0, build.mem_write(0x9000_0000, bytes(64), tag=1), "ur_posted"),
        (0, build.mem_write(0x5_0000_0000, bytes(8), tag=2), "ur_posted"),
        (2, build.mem_write(0x8600_0000, bytes(8), build.endpoint_id(2)), "ur_posted"),
        (2, build.mem_write(build.DOWNSTREAM[2]["pref"][0], bytes(8), build.endpoint_id(2)), "ur_posted"),
        (3, build.completion(PcieId(build.INTERNAL_BUS, 1, 0), build.endpoint_id(3), 4, bytes(4)), "cpl_dropped"),
        (3, build.completion(build.endpoint_id(3), build.endpoint_id(3), 5, bytes(4)), "cpl_dropped"),
        (0, build.completion(PcieId(0x40, 0, 0), build.RC_ID, 6, bytes(8)), "cpl_dropped"),
    ]
    for port, tlp, reason in cases:
        outcome = await inject(env, port, tlp)
        expect_outcome(outcome, "drop", reason, what=f"port {port} unroutable")
        await prove_port(env, port)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_config_on_downstream_ports(dut):
    """Configuration requests on ports 1 to 4 get UR from their bridge."""
    env = await error_bench(dut)
    for port in range(1, 5):
        requester = build.endpoint_id(port)
        completer = PcieId(build.INTERNAL_BUS, port - 1, 0)
        await expect_ur(env, port, build.cfg_read(build.INTERNAL_BUS, 0, 0, 0, type1=True, requester=requester,
                                                  tag=0x70 + port), completer, f"Type 1 read on port {port}")
        await expect_ur(env, port, build.cfg_write(0, 0, 0, 1, 0x7, type1=False, requester=requester,
                                                   tag=0x78 + port), completer, f"Type 0 write on port {port}")
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_type1_outside_bus_ranges(dut):
    """Type 1 above the subordinate bus, below the internal bus, or to device 1 to 31 gets UR."""
    env = await error_bench(dut)
    upstream = PcieId(build.UP_BUS, 0, 0)
    cases = [
        (build.SUB_BUS + 1, 0, "bus above every subordinate bus"),
        (0xFF, 0, "bus 255"),
        (build.UP_BUS, 0, "upstream bus"),
        (0, 0, "bus 0"),
        (build.DOWNSTREAM[1]["sec"], 1, "device 1 on a secondary bus"),
        (build.DOWNSTREAM[3]["sec"], 31, "device 31 on a secondary bus"),
        (build.DOWNSTREAM[4]["sec"], 16, "device 16 on a secondary bus"),
        (build.INTERNAL_BUS, 4, "device 4 on the internal bus"),
    ]
    for index, (bus, device, what) in enumerate(cases):
        await expect_ur(env, 0, build.cfg_read(bus, device, 0, 0, tag=0x90 + index), upstream, what)
        await expect_ur(env, 0, build.cfg_write(bus, device, 0, 4, 0x1234, tag=0xA0 + index), upstream,
                        what + ", write")

    # Narrow bridge 2's range and retry a bus that was inside it
    await inject(env, 0, build.cfg_write(build.INTERNAL_BUS, 1, 0, 0x06, 0x050502, tag=0xB0))
    await settle(env)
    await expect_ur(env, 0, build.cfg_read(6, 0, 0, 0, tag=0xB1), upstream, "bus above a narrowed subordinate")
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Poisoned and digest
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_poisoned_and_digest_forwarded(dut):
    """Poisoned TLPs and TLPs with a digest leave unchanged in both directions."""
    env = await error_bench(dut)
    base = build.DOWNSTREAM[3]["mem"][0]
    requester = build.endpoint_id(3)
    cases = [
        (0, build.mem_write(base, bytes(range(64)), ep=True, tag=1), 3),
        (0, build.set_digest(build.mem_write(base + 0x100, bytes(range(20)), tag=2)), 3),
        (0, build.set_digest(build.mem_read(base + 0x200, 64, tag=3), 0xDEAD_BEEF), 3),
        (3, build.mem_write(HOST, bytes(range(128)), requester, ep=True), 0),
        (3, build.set_digest(build.completion(build.RC_ID, requester, 4, bytes(range(16)))), 0),
        (0, build.set_digest(build.cfg_read(build.DOWNSTREAM[2]["sub"], 0, 0, 0, tag=5)), 2),
    ]
    for port, tlp, egress in cases:
        outcome = await inject(env, port, tlp)
        expect_outcome(outcome, "forward", egress=egress, what=f"port {port} {decode(tlp).kind}")
    await settle(env)
    check_credits(env)
    assert env.model.counters["poisoned"][0] == 1 and env.model.counters["poisoned"][3] == 1
    env.finish()


# -----------------------------------------------------------------------------
# Every port
# -----------------------------------------------------------------------------
def poison(tlp):
    raw = bytearray(tlp)
    raw[2] |= 0x40
    return bytes(raw)


@cocotb.test()
async def test_errors_every_port(dut):
    """UR, unroutable posted and completion, malformed and overflow from each of the five ports."""
    env = await error_bench(dut)
    for port in range(5):
        completer = PcieId(build.UP_BUS, 0, 0) if port == 0 else PcieId(build.INTERNAL_BUS, port - 1, 0)
        requester = build.RC_ID if port == 0 else build.endpoint_id(port)
        address = 0x9000_0000 if port == 0 else 0x8600_0000
        await expect_ur(env, port, build.mem_read(address, 32, requester, tag=0x10 + port, tc=port % 8),
                        completer, f"port {port} unclaimed read")
        await expect_ur(env, port, build.io_read(0x6000, requester, tag=0x18 + port),
                        completer, f"port {port} unclaimed I/O read")
        for event in ("ur_posted", "cpl_drop", "malformed", "overflow"):
            await raise_event(env, port, event)
        await prove_port(env, port)

    counters = env.model.counters
    for port in range(5):
        assert counters["ur_np"][port] == 2, f"port {port}: {counters['ur_np'][port]} UR completions"
        assert counters["ur_posted"][port] == 1 and counters["cpl_dropped"][port] == 1
        assert counters["malformed"][port] == 1 and counters["overflow"][port] == 1
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_nonposted_exactly_once_burst(dut):
    """Unclaimed and forwarded reads interleaved back to back on every port, each answered once."""
    env = await error_bench(dut)
    env.set_backpressure(0.3)
    offers = []
    for round_index in range(2):
        for port in range(5):
            requester = build.RC_ID if port == 0 else build.endpoint_id(port)
            bad = 0x9000_0000 if port == 0 else 0x8600_0000
            good = build.DOWNSTREAM[1 + (round_index + port) % 4]["mem"][0] if port == 0 else HOST
            tag = 0x40 + 8 * round_index
            offers.append(env.send(port, build.mem_read(bad + 0x40 * tag, 8, requester, tag=tag)))
            offers.append(env.send(port, build.mem_read(good + 0x40 * tag, 8, requester, tag=tag + 1)))
            offers.append(env.send(port, build.mem_write(bad, bytes(4), requester, tag=tag + 2)))
    await env.wait_until(lambda: all(offer.accepted >= 0 for offer in offers), 20_000, "reads accepted")
    env.set_backpressure(0.0)
    await settle(env)
    assert env.model.counters["ur_np"] == [2] * 5
    assert env.model.counters["ur_posted"] == [2] * 5
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_poisoned_status_every_port(dut):
    """Poisoned requests and completions from each port forwarded unchanged, with the status bits."""
    env = await error_bench(dut)
    for port in range(5):
        requester = build.RC_ID if port == 0 else build.endpoint_id(port)
        peer = 1 + port % 4
        write_to = build.DOWNSTREAM[peer]["mem"][0] + 0x300 if port == 0 else HOST + 0x300
        poisoned_write = build.mem_write(write_to, bytes(range(48)), requester, tag=0x31, ep=True)
        cpl_to = build.endpoint_id(peer) if port == 0 else build.RC_ID
        plain_cpl = build.completion(cpl_to, requester, 0x32 + port, bytes(range(16)))
        poisoned_cpl = poison(plain_cpl)
        io_to = build.DOWNSTREAM[peer]["io"][0] + 0x40 if port == 0 else 0x9040
        poisoned_io = poison(build.io_write(io_to, 0x5A5A_0000 + port, requester, tag=0x38 + port))
        egress = peer if port == 0 else 0

        # Parity Error Response off: Detected Parity Error only
        for tlp in (poisoned_write, poisoned_cpl, poisoned_io):
            expect_outcome(await inject(env, port, tlp), "forward", egress=egress, what=f"poisoned on port {port}")
        await settle(env)
        for tlp in (poisoned_write, poisoned_cpl, poisoned_io):
            assert any(seen.data == tlp for seen in env.received(egress)), f"port {port}: poisoned TLP changed"
        await check_status(env, port)

        # Parity Error Response on: Master Data Parity Error for the completion
        if port == 0:
            await set_command(env, 0, parity=True)
        else:
            await set_bridge_control(env, port, parity=True)
        expect_outcome(await inject(env, port, poisoned_cpl), "forward", egress=egress,
                       what=f"second poisoned completion on port {port}")
        await settle(env)
        await check_status(env, port)
        dev_status, status, sec_status = model_status(env, port)
        assert dev_status == 0
        assert (status if port == 0 else sec_status) == ST_DET_PARITY | ST_MASTER_PARITY
        await clear_status(env, port)
        await check_status(env, port)
        if port == 0:
            await set_command(env, 0)
        else:
            await set_bridge_control(env, port)
    await settle(env)
    check_credits(env)
    env.finish()


@cocotb.test()
async def test_error_counters_every_port(dut):
    """Status and counters read back after the error cases of each port."""
    env = await error_bench(dut)
    for port in range(5):
        for event in ("ur_np", "ur_posted", "cpl_drop", "malformed", "overflow"):
            await raise_event(env, port, event)
        await settle(env)
        await check_status(env, port)
        await read_register(env, port, REG_CNT_MALFORM)
        await read_register(env, port, REG_CNT_UNSUPP)
        bridge = env.model.errors.bridges[port]
        assert bridge.counters == {"malformed": 2, "unsupported": 3}
        assert bridge.dev_status == DEV_COR | DEV_NONFATAL | DEV_FATAL | DEV_UR
    await settle(env)
    check_credits(env)
    env.finish()
