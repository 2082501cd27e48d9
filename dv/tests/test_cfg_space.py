# =============================================================================
# test_cfg_space.py : bridge registers, resets and configuration side effects
# =============================================================================

import itertools
import struct

import cocotb

from model import bridge_regs as regs
from model import tlp_build as build
from model.harness import bring_up, check_credits, expect_outcome, inject, settle
from model.tlp_fields import decode
from tb.bench import raw_bench
from tb.pcie import DEV_CTL_512

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN         = (1, 2, 3, 4)
BRIDGES      = (0, 1, 2, 3, 4)
HOST         = 0x1000_0000
HEADER_REGS  = list(range(0x00, 0x10))
CAP_REGS     = list(range(0x10, 0x40))
EXT_REGS     = list(range(0x40, 0x48)) + [0x4F, 0x7F, 0x100, 0x200, 0x3FF]
ALL_REGS     = HEADER_REGS + CAP_REGS + EXT_REGS
# Writes cover every listed dword and a sample of the empty ones, to bound the run time
WRITE_REGS   = HEADER_REGS + list(range(0x10, 0x24)) + [0x24, 0x3F, 0x40, 0x42, 0x45, 0x46, 0x3FF]
BATCH        = 96                                # requests in flight, tags stay unique

# Bits the all-ones write leaves clear, because they take a link down
HELD = {
    regs.REG_INT_BRCTL: regs.BC_SEC_RESET,
    regs.REG_LINK_CTL:  regs.LINKCTL_DISABLE,
}

BE_REGS      = (regs.REG_PREF_BASE, regs.REG_IO_UPPER, regs.REG_DEV_CTL, regs.REG_LINK_CTL2, regs.REG_PMCSR,
                regs.REG_MEM, regs.REG_CMD_STATUS)
BE_PATTERN   = 0xA5C3_5A3C


# -----------------------------------------------------------------------------
# Configuration requests on port 0, checked against the model
# -----------------------------------------------------------------------------
class ConfigPort:
    """Raw configuration requests to the bridges, many in flight, with strict read checks."""

    def __init__(self, env):
        self.env = env
        self.tags = itertools.count(0x10)
        self.problems = []

    def _request(self, bridge, register, value, first_be):
        up = self.env.model.bridges[0]
        if bridge == 0:
            bus, device, type1 = build.UP_BUS, 0, False
        else:
            bus, device, type1 = up.sec_bus, bridge - 1, True
        tag = next(self.tags) & 0xFF
        if value is None:
            tlp = bytearray(build.cfg_read(bus, device, 0, register, type1=type1, tag=tag))
            tlp[7] = first_be
            return bytes(tlp), tag
        return build.cfg_write(bus, device, 0, register, value, type1=type1, tag=tag, first_be=first_be), tag

    def _check(self, bridge, register, what):
        def accepted(offer):
            self.expected[id(offer)] = self.env.model.bridges[bridge].read(register, strict=True) + (what,)
        return accepted

    async def run(self, items, limit=20_000):
        """items: (bridge, register, value or None, first_be, what). Returns read data per item."""
        results = []
        for start in range(0, len(items), BATCH):
            results += await self._batch(items[start:start + BATCH], limit)
        return results

    async def _batch(self, items, limit):
        sink = self.env.ports[0].sink
        seen_from = len(sink.received)
        self.expected = {}
        sent = []
        for bridge, register, value, first_be, what in items:
            data, tag = self._request(bridge, register, value, first_be)
            check = self._check(bridge, register, what) if value is None else None
            offer = self.env.send(0, data, on_accept=check)
            sent.append((tag, offer, value is None))

        def completions():
            found = {}
            for item in sink.received[seen_from:]:
                if (item.data[0] & 0x1F) == 0b01010:
                    found[item.data[10]] = item.data
            return found

        wanted = {tag for tag, _, _ in sent}
        await self.env.wait_until(lambda: wanted <= set(completions()), limit, "configuration completions")
        found = completions()
        results = []
        for tag, offer, is_read in sent:
            cpl = found[tag]
            if not is_read:
                results.append(None)
                continue
            value = struct.unpack_from("<L", cpl, 12)[0] if len(cpl) >= 16 else None
            results.append(value)
            predicted, mask, what = self.expected[id(offer)]
            if value is None:
                self.problems.append(f"{what}: no data in completion {cpl[:12].hex()}")
            elif (value ^ predicted) & mask:
                self.problems.append(f"{what}: read {value:#010x}, expected {predicted:#010x} "
                                     f"(bits {(value ^ predicted) & mask:#010x} differ)")
        return results

    async def read_all(self, bridges=BRIDGES, registers=ALL_REGS, what=""):
        """Read every register listed, the upstream bridge first.

        The downstream bridges answer only on the internal bus, so an upstream
        bridge whose Secondary Bus Number is 0 is numbered after its own reads.
        """
        def items(group):
            return [(bridge, register, None, 0xF, f"{what}bridge {bridge} {register * 4:#05x}")
                    for bridge in group for register in registers]

        results = await self.run(items([bridge for bridge in bridges if bridge == 0]))
        below = [bridge for bridge in bridges if bridge != 0]
        if below and self.env.model.bridges[0].sec_bus == 0:
            await self.write(0, regs.REG_BUS, build.UP_BUS | build.INTERNAL_BUS << 8 | build.SUB_BUS << 16)
        return results + await self.run(items(below))

    async def write(self, bridge, register, value, first_be=0xF):
        await self.run([(bridge, register, value, first_be, f"bridge {bridge} {register * 4:#05x} write")])

    def check(self, title):
        problems, self.problems = self.problems, []
        assert not problems, f"{title}: {len(problems)} mismatches\n  " + "\n  ".join(problems[:40])


def sync_counters(env):
    """Copy the model's error counts into the bridges' counter registers."""
    counts = env.model.counters
    for port, bridge in enumerate(env.model.bridges):
        bridge.set_counter(regs.REG_CNT_MALFORMED, counts["malformed"][port] + counts["overflow"][port])
        bridge.set_counter(regs.REG_CNT_UNSUPPORTED,
                           counts["ur_np"][port] + counts["ur_posted"][port] + counts["cpl_dropped"][port])


def sync_status(env):
    """Device Status bits that the model's error counts imply."""
    counts = env.model.counters
    for port, bridge in enumerate(env.model.bridges):
        bits = 0
        if counts["malformed"][port] or counts["overflow"][port]:
            bits |= 1 << 18
        if counts["ur_posted"][port]:
            bits |= (1 << 19) | (1 << 17)
        if counts["ur_np"][port]:
            bits |= (1 << 19) | (1 << 16)
        if counts["cpl_dropped"][port]:
            bits |= 1 << 16
        bridge.set_status(regs.REG_DEV_CTL, bits)


async def bring_up_512(dut):
    """The test topology with every bridge's Max_Payload_Size at 512 bytes."""
    env = await bring_up(dut)
    config = ConfigPort(env)
    await config.run([(bridge, regs.REG_DEV_CTL, DEV_CTL_512, 0xF, f"bridge {bridge} MPS 512") for bridge in BRIDGES])
    config.check("Max_Payload_Size setup")
    await settle(env)
    return env


async def finish(env):
    await settle(env)
    check_credits(env)
    env.finish()


# -----------------------------------------------------------------------------
# Reset values and attributes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cfg_reset_values(dut):
    """Every register of the five bridges reads its reset value, extended space included."""
    env = await raw_bench(dut, configure=False)
    config = ConfigPort(env)
    await config.read_all(what="reset: ")
    config.check("reset values")
    await finish(env)


@cocotb.test()
async def test_cfg_write_attributes(dut):
    """All ones, all zeros and the old value written to every register, each read back."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    for bridge in BRIDGES:
        items = []
        for register in WRITE_REGS:
            model = env.model.bridges[bridge]
            old = model.regs.get(register, 0) & model.writable(register)
            ones = 0xFFFF_FFFF & ~HELD.get(register, 0)
            name = f"bridge {bridge} {register * 4:#05x}"
            items += [
                (bridge, register, ones, 0xF, f"{name} ones"),
                (bridge, register, None, 0xF, f"{name} after ones"),
                (bridge, register, 0, 0xF, f"{name} zeros"),
                (bridge, register, None, 0xF, f"{name} after zeros"),
                (bridge, register, old, 0xF, f"{name} restore"),
                (bridge, register, None, 0xF, f"{name} restored"),
            ]
            # The upstream bus numbers steer the requests that follow
            if bridge == 0 and register == regs.REG_BUS:
                await config.run(items)
                items = []
        await config.run(items)
    config.check("write attributes")
    await finish(env)


@cocotb.test()
async def test_cfg_byte_enables(dut):
    """Writes with one byte lane, no lane and two lanes change only those lanes."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    for bridge in BRIDGES:
        items = []
        for register in BE_REGS:
            model = env.model.bridges[bridge]
            old = model.regs.get(register, 0) & model.writable(register)
            name = f"bridge {bridge} {register * 4:#05x}"
            for first_be in (0x1, 0x2, 0x4, 0x8, 0x0, 0x5, 0xA):
                pattern = BE_PATTERN ^ (first_be * 0x1111_1111)
                items += [
                    (bridge, register, pattern, first_be, f"{name} BE {first_be:x}"),
                    (bridge, register, None, 0xF, f"{name} after BE {first_be:x}"),
                ]
            items += [(bridge, register, old, 0xF, f"{name} restore"),
                      (bridge, register, None, 0xF, f"{name} restored")]
        await config.run(items)
    config.check("byte enables")
    await finish(env)


# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# SERR# Enable in Command and the reporting enables stay off, so the errors
# below raise status bits but send no message
SETUP_VALUES = {
    regs.REG_CMD_STATUS: regs.CMD_MEM_EN | regs.CMD_BUS_MASTER | regs.CMD_PARITY,
    regs.REG_INT_BRCTL:  regs.BC_SERR | regs.BC_PARITY,
    regs.REG_PMCSR:      regs.D3HOT,
    regs.REG_DEV_CTL:    0x5F20,                 # MPS 256
    regs.REG_LINK_CTL:   regs.LINKCTL_CCC | regs.LINKCTL_ES,
    regs.REG_LINK_CTL2:  0x32,
    regs.REG_PREF_LIMIT: 0x1234_5678,
}


async def program_everything(env, config):
    """Non-reset values in RW and sticky fields of every bridge, and one error count on each."""
    items = [(bridge, register, value, 0xF, f"bridge {bridge} {register * 4:#05x} setup")
             for bridge in BRIDGES for register, value in SETUP_VALUES.items()]
    await config.run(items)

    # One malformed TLP per port and one unsupported request on each downstream port
    for port in BRIDGES:
        requester = build.RC_ID if port == 0 else build.endpoint_id(port)
        address = build.DOWNSTREAM[1]["mem"][0] if port == 0 else HOST
        outcome = await inject(env, port, build.mem_write(address, bytes(260), requester))
        expect_outcome(outcome, "drop", reason="malformed", what=f"oversize write on port {port}")
        if port:
            own = build.DOWNSTREAM[port]["mem"][0]
            outcome = await inject(env, port, build.mem_read(own, 4, requester, tag=0x70 + port))
            expect_outcome(outcome, "ur", what=f"read of its own window on port {port}")
    await settle(env)


async def upstream_link_down(env, hold: int = 40):
    """Take the upstream link down; the core resets everything but the sticky fields."""
    link = env.ports[0].link
    link.hold_down = True
    await env.wait_until(lambda: not link.up, 100, "upstream link down")
    env.model.bridges_core_reset()
    await env.cycles(hold)
    link.hold_down = False


@cocotb.test()
async def test_cfg_first_cycle_after_reset(dut):
    """A configuration write taken in the first link-up cycle after a block reset takes effect."""
    env = await raw_bench(dut, configure=False)
    config = ConfigPort(env)
    await env.block_reset()
    bus_value = build.UP_BUS | build.INTERNAL_BUS << 8 | build.SUB_BUS << 16
    offer = env.send(0, build.cfg_write(build.UP_BUS, 0, 0, regs.REG_BUS, bus_value, type1=False, tag=0x05))
    await env.wait_link_up()
    await env.cycles(2)
    assert offer.accepted == env.ports[0].link.up_cycle, \
        f"write offered before link-up taken in cycle {offer.accepted}, link up in {env.ports[0].link.up_cycle}"
    await settle(env)
    await config.read_all(what="after block reset: ")
    config.check("registers after a block reset")
    await finish(env)


@cocotb.test()
async def test_cfg_sticky_over_link_down(dut):
    """Upstream link-down resets every field but Link Control 2 and the counters; block reset clears all."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    await program_everything(env, config)
    sync_counters(env)
    sync_status(env)
    await config.read_all(what="programmed: ")
    config.check("programmed values")

    # Upstream link-down, with a write waiting for the first link-up cycle
    await upstream_link_down(env)
    offer = env.send(0, build.cfg_write(build.UP_BUS, 0, 0, regs.REG_PREF_BASE, 0x0000_00C3, type1=False, tag=0x06))
    await env.wait_link_up()
    await env.cycles(2)
    assert offer.accepted == env.ports[0].link.up_cycle, \
        f"write after link-down taken in cycle {offer.accepted}, link up in {env.ports[0].link.up_cycle}"
    await settle(env)
    sync_counters(env)
    await config.read_all(what="after upstream link-down: ")
    config.check("registers after the upstream link-down reset")

    # Block reset clears the sticky fields too
    await env.block_reset()
    await env.wait_link_up()
    await settle(env)
    await config.read_all(what="after block reset: ")
    config.check("registers after a block reset")
    await finish(env)


# -----------------------------------------------------------------------------
# Max_Payload_Size
# -----------------------------------------------------------------------------
def payload_target(port):
    if port == 0:
        return build.DOWNSTREAM[2]["mem"][0] + 0x4000, build.RC_ID
    return HOST + 0x4000 * port, build.endpoint_id(port)


@cocotb.test()
async def test_cfg_max_payload(dut):
    """After each Max_Payload_Size change a TLP at the size is forwarded and one above it is malformed."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    for port in BRIDGES:
        address, requester = payload_target(port)
        for code in (0b000, 0b001, 0b010, 0b111, 0b011, 0b000, 0b010):
            control = (regs.DEVCTL_RO_EN | regs.DEVCTL_NO_SNOOP | (0b010 << 12)) | (code << 5)
            sync_status(env)
            await config.run([(port, regs.REG_DEV_CTL, control, 0xF, f"bridge {port} MPS {code:03b}"),
                              (port, regs.REG_DEV_CTL, None, 0xF, f"bridge {port} MPS {code:03b} read")])
            size = 128 << min(code, regs.MPS_512)
            what = f"port {port}, MPS code {code:03b}"
            outcome = await inject(env, port, build.mem_write(address, bytes(range(256)) * (size // 256) +
                                                              bytes(range(size % 256)), requester))
            expect_outcome(outcome, "forward", what=f"{what}: {size}-byte write")
            # Ports 1 to 4 start with 32 data credits, so 516 bytes would be an overflow there
            if size < 512 or port == 0:
                outcome = await inject(env, port, build.mem_write(address, bytes(size + 4), requester))
                expect_outcome(outcome, "drop", reason="malformed", what=f"{what}: {size + 4}-byte write")
            if size < 512:
                outcome = await inject(env, port, build.mem_write(address, bytes(512), requester))
                expect_outcome(outcome, "drop", reason="malformed", what=f"{what}: 512-byte write")
            await settle(env)
    config.check("Max_Payload_Size read back")
    await finish(env)


# -----------------------------------------------------------------------------
# Barrier, D3hot and Type 1 ranges
# -----------------------------------------------------------------------------
def devctl_write(bridge, code, tag):
    control = regs.DEVCTL_RO_EN | regs.DEVCTL_NO_SNOOP | (0b010 << 12) | (code << 5)
    if bridge == 0:
        return build.cfg_write(build.UP_BUS, 0, 0, regs.REG_DEV_CTL, control, type1=False, tag=tag)
    return build.cfg_write(build.INTERNAL_BUS, bridge - 1, 0, regs.REG_DEV_CTL, control, tag=tag)


def pmcsr_write(bridge, state, tag):
    if bridge == 0:
        return build.cfg_write(build.UP_BUS, 0, 0, regs.REG_PMCSR, state, type1=False, tag=tag)
    return build.cfg_write(build.INTERNAL_BUS, bridge - 1, 0, regs.REG_PMCSR, state, tag=tag)


@cocotb.test()
async def test_cfg_write_barrier(dut):
    """Payload size and power state writes apply to the very next TLP on port 0 and not to earlier ones."""
    env = await bring_up_512(dut)
    window = build.DOWNSTREAM[3]["mem"][0]
    sequence = [
        ("forward", build.mem_write(window, bytes(256), tag=0x01)),
        ("local",   devctl_write(0, 0b000, 0x02)),
        ("drop",    build.mem_write(window + 0x100, bytes(256), tag=0x03)),
        ("forward", build.mem_write(window + 0x200, bytes(128), tag=0x04)),
        ("local",   devctl_write(0, 0b010, 0x05)),
        ("forward", build.mem_write(window + 0x300, bytes(256), tag=0x06)),
        ("local",   pmcsr_write(3, regs.D3HOT, 0x07)),
        ("ur",      build.mem_read(window, 4, tag=0x08)),
        ("drop",    build.mem_write(window + 0x400, bytes(4), tag=0x09)),
        ("local",   pmcsr_write(3, regs.D0, 0x0A)),
        ("forward", build.mem_read(window, 4, tag=0x0B)),
        ("local",   pmcsr_write(0, regs.D3HOT, 0x0C)),
        ("ur",      build.mem_read(window + 0x40, 4, tag=0x0D)),
        ("local",   pmcsr_write(0, regs.D0, 0x0E)),
        ("forward", build.mem_write(window + 0x500, bytes(64), tag=0x0F)),
    ]
    for round_index in range(3):
        for _, tlp in sequence:
            env.send(0, build.retag(tlp, tlp[6] + 0x20 * round_index))
        await settle(env)
        actions = [outcome.action for port, outcome in env.model.history if port == 0][-len(sequence):]
        assert actions == [action for action, _ in sequence], f"round {round_index}: {actions}"
    await finish(env)


@cocotb.test()
async def test_cfg_d3hot_forwarding(dut):
    """Address routes through a bridge in D3hot are unsupported; configuration and completions pass."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    tags = itertools.count(0x40)

    async def route(port, tlp, action, egress=None, what=""):
        outcome = await inject(env, port, build.retag(tlp, next(tags)))
        expect_outcome(outcome, action, egress=egress, what=what)

    for sleeper in BRIDGES:
        await config.write(sleeper, regs.REG_PMCSR, regs.D3HOT)
        await settle(env)
        name = f"bridge {sleeper} in D3hot"
        for target in DOWN:
            window = build.DOWNSTREAM[target]["mem"][0] + 0x80
            blocked = sleeper in (0, target)
            await route(0, build.mem_read(window, 4), "ur" if blocked else "forward", 0 if blocked else target,
                        f"{name}: read from port 0 to port {target}")
            await route(0, build.mem_write(window, bytes(8)), "drop" if blocked else "forward", None,
                        f"{name}: write from port 0 to port {target}")
            await route(0, build.io_read(build.DOWNSTREAM[target]["io"][0]), "ur" if blocked else "forward",
                        None, f"{name}: I/O read to port {target}")

            # Type 1 through a sleeping downstream bridge, converted or not
            sec, sub = build.DOWNSTREAM[target]["sec"], build.DOWNSTREAM[target]["sub"]
            blocked_cfg = sleeper == target
            await route(0, build.cfg_read(sec, 0, 0, 0x00), "ur" if blocked_cfg else "forward", None,
                        f"{name}: Type 1 to bus {sec}")
            await route(0, build.cfg_read(sub, 1, 0, 0x00), "ur" if blocked_cfg else "forward", None,
                        f"{name}: Type 1 to bus {sub}")

            # Requests from the endpoint: upstream and peer to peer
            requester = build.endpoint_id(target)
            blocked_up = sleeper in (0, target)
            await route(target, build.mem_read(HOST, 4, requester), "ur" if blocked_up else "forward",
                        target if blocked_up else 0, f"{name}: read from port {target} upstream")
            peer = DOWN[target % 4]
            blocked_peer = sleeper in (target, peer)
            await route(target, build.mem_write(build.DOWNSTREAM[peer]["mem"][0], bytes(16), requester),
                        "drop" if blocked_peer else "forward", None,
                        f"{name}: write from port {target} to port {peer}")

            # Completions and ID-routed traffic pass in D3hot
            await route(target, build.completion(build.RC_ID, requester, 0, bytes(4)), "forward", 0,
                        f"{name}: completion from port {target}")
            await route(0, build.completion(requester, build.RC_ID, 0, bytes(8)), "forward", target,
                        f"{name}: completion to port {target}")

        # The bridges themselves answer in D3hot
        values = await config.run([(bridge, regs.REG_PMCSR, None, 0xF, f"{name}: PMCSR of bridge {bridge}")
                                   for bridge in BRIDGES])
        await config.write(sleeper, regs.REG_PMCSR, regs.D0)
        await settle(env)
        assert values[sleeper] is not None and values[sleeper] & regs.PMCSR_STATE == regs.D3HOT, \
            f"{name}: PowerState read {values[sleeper]}"
    config.check("PMCSR in D3hot")
    await finish(env)


@cocotb.test()
async def test_cfg_power_state_values(dut):
    """PowerState takes D0 and D3hot only; D1 and D2 leave it unchanged."""
    env = await bring_up_512(dut)
    config = ConfigPort(env)
    for bridge in BRIDGES:
        items = []
        for state in (0b01, 0b11, 0b10, 0b01, 0b00, 0b10, 0b11, 0b00):
            items += [(bridge, regs.REG_PMCSR, 0xFFFF_FFF0 | state, 0xF, f"bridge {bridge} PowerState {state:02b}"),
                      (bridge, regs.REG_PMCSR, None, 0xF, f"bridge {bridge} after PowerState {state:02b}")]
        await config.run(items)
    config.check("PowerState")
    await finish(env)


@cocotb.test()
async def test_cfg_type1_bus_range(dut):
    """Type 1 requests above a subordinate bus, or below the internal bus, get UR."""
    env = await bring_up_512(dut)
    tags = itertools.count(0x20)
    cases = [
        (build.SUB_BUS + 1, "ur", 0), (0xFF, "ur", 0), (build.UP_BUS, "ur", 0), (0, "ur", 0),
        (4, "forward", 1), (10, "forward", 4), (9, "forward", 4),
    ]
    for bus, action, egress in cases:
        for write in (False, True):
            tlp = build.cfg_write(bus, 0, 0, 0x00, 0x1234, tag=next(tags)) if write else \
                build.cfg_read(bus, 0, 0, 0x00, tag=next(tags))
            outcome = await inject(env, 0, tlp)
            expect_outcome(outcome, action, egress=egress, what=f"Type 1 {'write' if write else 'read'} to bus {bus}")

    # Bridge 4's subordinate bus lowered to its secondary bus: bus 10 is now above it
    config = ConfigPort(env)
    await config.write(4, regs.REG_BUS, build.INTERNAL_BUS | 9 << 8 | 9 << 16)
    await settle(env)
    for bus, action, egress in ((10, "ur", 0), (9, "forward", 4), (11, "ur", 0)):
        outcome = await inject(env, 0, build.cfg_read(bus, 0, 0, 0x00, tag=next(tags)))
        expect_outcome(outcome, action, egress=egress, what=f"Type 1 read to bus {bus}, bridge 4 buses 9-9")
    await finish(env)


# -----------------------------------------------------------------------------
# Bus 0 before the upstream bridge has a secondary bus
# -----------------------------------------------------------------------------
UNNUMBERED = build.UP_BUS | 0 << 8 | 6 << 16     # primary 1, secondary 0, subordinate 6


async def expect_answer(env, tlp, action, what):
    """A configuration request on port 0 is answered as the model decides, and its completion leaves."""
    outcome = await inject(env, 0, tlp)
    expect_outcome(outcome, action, egress=0, what=what)
    await env.wait_until(lambda: outcome.expect not in env.model.pending[0], 3000, f"completion of {what}")


@cocotb.test()
async def test_cfg_bus_zero_unnumbered(dut):
    """Type 1 requests to bus 0 get UR from the upstream bridge while its Secondary Bus Number is 0."""
    env = await raw_bench(dut, configure=False)
    tags = itertools.count(0x30)
    numbers = build.cfg_write(build.UP_BUS, 0, 0, regs.REG_BUS, UNNUMBERED, type1=False, tag=next(tags))
    await expect_answer(env, numbers, "local", "Type 0 write of 00060001h to the upstream bridge's 18h")

    cases = [
        (build.cfg_read(0, 0, 0, regs.REG_ID, tag=next(tags)), "Type 1 read of bus 0 device 0 register 0"),
        (build.cfg_write(0, 0, 0, regs.REG_BUS, 0x0005_0302, tag=next(tags)), "Type 1 write of bus 0 device 0 18h"),
        (build.cfg_write(0, 0, 0, regs.REG_CMD_STATUS, build.CMD_ALL, tag=next(tags)),
         "Type 1 write of bus 0 device 0 04h"),
        (build.cfg_write(0, 0, 0, regs.REG_MEM, 0x80F0_8000, tag=next(tags)), "Type 1 write of bus 0 device 0 20h"),
        (build.cfg_read(0, 3, 0, regs.REG_ID, tag=next(tags)), "Type 1 read of bus 0 device 3"),
        (build.cfg_read(3, 0, 0, regs.REG_ID, tag=next(tags)), "Type 1 read of bus 3, inside the subordinate bus"),
    ]
    for tlp, what in cases:
        await expect_answer(env, tlp, "ur", what)

    # Numbered now, downstream bridge 1 still holds its reset values
    numbered = UNNUMBERED | build.INTERNAL_BUS << 8
    await expect_answer(env, build.cfg_write(build.UP_BUS, 0, 0, regs.REG_BUS, numbered, type1=False,
                                             tag=next(tags)), "local", "upstream bridge numbered")
    config = ConfigPort(env)
    await config.read_all(bridges=(1,), registers=HEADER_REGS, what="after Type 1 writes to bus 0: ")
    config.check("downstream bridge 1 after Type 1 writes to bus 0")
    await finish(env)


@cocotb.test()
async def test_cfg_extended_tags(dut):
    """Completions of configuration requests, UR completions included, carry the whole 10-bit tag."""
    env = await bring_up_512(dut)
    sub = build.DOWNSTREAM[4]["sub"]
    cases = [
        (build.cfg_read(build.UP_BUS, 0, 0, regs.REG_BUS, type1=False, tag=0x1A5), "local", "upstream read"),
        (build.cfg_write(build.UP_BUS, 0, 0, regs.REG_HDR_TYPE, 0x10, type1=False, tag=0x25A, first_be=0x1),
         "local", "upstream write"),
        (build.cfg_read(build.INTERNAL_BUS, 1, 0, regs.REG_BUS, tag=0x3FF), "local", "bridge 2 read"),
        (build.cfg_write(build.INTERNAL_BUS, 3, 0, regs.REG_HDR_TYPE, 0x20, tag=0x100, first_be=0x1),
         "local", "bridge 4 write"),
        (build.cfg_read(build.UP_BUS, 0, 3, regs.REG_ID, type1=False, tag=0x2C3), "ur", "Type 0 read of function 3"),
        (build.cfg_read(build.INTERNAL_BUS, 5, 0, regs.REG_ID, tag=0x31C), "ur", "internal bus device 5 read"),
        (build.cfg_write(sub + 1, 0, 0, regs.REG_ID, 0x1234, tag=0x2E1), "ur", "write above the subordinate bus"),
    ]
    for tlp, action, what in cases:
        await expect_answer(env, tlp, action, f"{what}, tag {decode(tlp).tag:#05x}")

    sent = sorted(decode(tlp).tag for tlp, _, _ in cases)
    seen = sorted(decode(item.data).tag for item in env.received(0) if decode(item.data).tag >> 8)
    assert seen == sent, f"completions carry tags {[hex(tag) for tag in seen]}, requests {[hex(tag) for tag in sent]}"
    await finish(env)


# -----------------------------------------------------------------------------
# Memory limit rewritten with TLPs queued
# -----------------------------------------------------------------------------
def mem_dword(base, limit):
    return ((base >> 16) & 0xFFF0) | (((limit >> 16) & 0xFFF0) << 16)


@cocotb.test()
async def test_cfg_limit_rewrite_queued(dut):
    """Queued writes and reads keep their route, later TLPs follow each new window, none is split."""
    env = await bring_up_512(dut)
    base, limit = build.DOWNSTREAM[4]["mem"]
    top = limit - 0xF_FFFF                           # last megabyte of bridge 4's window
    moved = (0x8500_0000, 0x85FF_FFFF)
    between = 0x8480_0000                            # in neither window, only in a mix of the two
    peer_requester = build.endpoint_id(1)

    def rewrite(window, tag):
        return build.cfg_write(build.INTERNAL_BUS, 3, 0, regs.REG_MEM, mem_dword(*window), tag=tag)

    env.set_backpressure(1.0, ports=[4])
    plan = [
        ("forward", 4, build.mem_write(top, bytes(range(256)), tag=0x01)),
        ("forward", 4, build.mem_read(top + 0x100, 64, tag=0x02)),
        ("forward", 4, build.mem_write(top + 0x200, bytes(range(128)), tag=0x03)),
        ("forward", 4, build.mem_read(base, 4, tag=0x04)),
        ("local", 0, rewrite((base, base + 0xF_FFFF), 0x05)),
        ("drop", None, build.mem_write(top + 0x300, bytes(16), tag=0x06)),
        ("ur", 0, build.mem_read(top + 0x300, 16, tag=0x07)),
        ("forward", 4, build.mem_write(base + 0x100, bytes(16), tag=0x08)),
        ("local", 0, rewrite(moved, 0x09)),
        ("forward", 4, build.mem_write(moved[0] + 0x40, bytes(range(32)), tag=0x0A)),
        ("forward", 4, build.mem_read(moved[1] - 0xFF, 64, tag=0x0B)),
        ("ur", 0, build.mem_read(base + 0x100, 4, tag=0x0C)),
        ("ur", 0, build.mem_read(between, 4, tag=0x0D)),
        ("local", 0, rewrite((base, limit), 0x0E)),
        ("forward", 4, build.mem_write(top + 0x400, bytes(range(64)), tag=0x0F)),
        ("ur", 0, build.mem_read(moved[0], 4, tag=0x10)),
    ]

    # Peer traffic from port 1 to an address no single window ever claims, in the middle of the rewrites
    for index, (_, _, tlp) in enumerate(plan):
        env.send(0, tlp)
        if index % 3 == 0:
            env.send(1, build.mem_read(between + 0x40 * index, 4, peer_requester, tag=0x80 + index))
            env.send(1, build.mem_write(between + 0x40 * index, bytes(8), peer_requester))
    await env.cycles(3000)
    queued = [outcome for port, outcome in env.model.history if port == 0][-len(plan):]
    env.set_backpressure(0.0, ports=[4])
    await settle(env)

    actions = [(outcome.action, outcome.egress) for outcome in queued]
    assert actions == [(action, egress) for action, egress, _ in plan], actions
    peer = [(outcome.action, outcome.egress) for port, outcome in env.model.history if port == 1]
    assert all(action in (("ur", 1), ("drop", None)) for action in peer), peer
    await finish(env)
