# =============================================================================
# test_routing.py : address, ID and configuration routing
# =============================================================================

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model import tlp_build as build
from model.harness import bring_up, check_credits, expect_outcome, inject, settle
from model.tlp_fields import MSG_RT_ADDR, MSG_VENDOR_TYPE0, decode

HOST = 0x1000_0000
DOWN = (1, 2, 3, 4)


async def expect_route(env, port, tlp, action, egress=None, what=""):
    outcome = await inject(env, port, tlp)
    expect_outcome(outcome, action, egress=egress, what=what or f"port {port}")
    return outcome


async def finish(env):
    await settle(env)
    check_credits(env)
    env.finish()


def edges(base, limit):
    """Addresses at and just outside both ends of a window."""
    return [(base, True), (limit - 3, True), (base + (limit - base) // 2 & ~3, True),
            (base - 4, False), (limit + 1, False)]


# -----------------------------------------------------------------------------
# Memory and I/O windows from the upstream port
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_memory_windows(dut):
    """Writes and reads at both edges of every 32-bit memory window."""
    env = await bring_up(dut)
    tag = 0
    for port in DOWN:
        base, limit = build.DOWNSTREAM[port]["mem"]
        for address, inside in edges(base, limit):
            tag += 1
            owner = next((k for k in DOWN if build.DOWNSTREAM[k]["mem"][0] <= address <= build.DOWNSTREAM[k]["mem"][1]),
                         None)
            write = build.mem_write(address, bytes([tag]) * 4, tag=tag)
            read = build.mem_read(address, 4, tag=tag)
            if owner is None:
                await expect_route(env, 0, write, "drop", what=f"write at {address:#x}")
                await expect_route(env, 0, read, "ur", egress=0, what=f"read at {address:#x}")
            else:
                assert owner == port or not inside
                await expect_route(env, 0, write, "forward", owner, f"write at {address:#x}")
                await expect_route(env, 0, read, "forward", owner, f"read at {address:#x}")
    await finish(env)


@cocotb.test()
async def test_prefetchable_windows(dut):
    """64-bit prefetchable windows, one of them crossing 4 GB."""
    env = await bring_up(dut)
    cases = [
        (0xF000_0000, 2), (0xFFFF_FFFC, 2), (0x1_0000_0000, 2), (0x1_0FFF_FFFC, 2), (0x1_1000_0000, None),
        (0x4_0000_0000, 1), (0x4_0FFF_FFFC, 1), (0x4_1000_0000, 3), (0x4_2FFF_FFFC, 4), (0x4_3000_0000, None),
        (0xEFFF_FFFC, None), (0x3_FFFF_FFFC, None),
    ]
    for index, (address, owner) in enumerate(cases):
        write = build.mem_write(address, bytes(range(4)), tag=index)
        read = build.mem_read(address & ~0xFFF, 256, tag=0x40 + index)
        if owner is None:
            await expect_route(env, 0, write, "drop", what=f"write at {address:#x}")
            await expect_route(env, 0, read, "ur", 0, f"read at {address:#x}")
        else:
            await expect_route(env, 0, write, "forward", owner, f"write at {address:#x}")
            await expect_route(env, 0, read, "forward", owner, f"read at {address:#x}")
    await finish(env)


@cocotb.test()
async def test_io_windows(dut):
    """I/O reads and writes at the edges of every I/O window."""
    env = await bring_up(dut)
    tag = 0
    for port in DOWN:
        base, limit = build.DOWNSTREAM[port]["io"]
        for address in (base, limit - 3):
            tag += 1
            await expect_route(env, 0, build.io_write(address, tag, tag=tag), "forward", port, f"I/O write {address:#x}")
            await expect_route(env, 0, build.io_read(address, tag=0x80 + tag), "forward", port, f"I/O read {address:#x}")
    await expect_route(env, 0, build.io_read(0x5000, tag=0xF0), "ur", 0, "I/O read above the windows")
    await expect_route(env, 0, build.io_read(0x0FFC, tag=0xF1), "ur", 0, "I/O read below the windows")
    await expect_route(env, 2, build.io_read(0x9000, build.endpoint_id(2), tag=0xF2), "forward", 0, "I/O read upstream")
    await expect_route(env, 2, build.io_read(0x6000, build.endpoint_id(2), tag=0xF3), "ur", 2,
                       "I/O read in the upstream window only")
    await expect_route(env, 2, build.io_write(0x3004, 1, build.endpoint_id(2), tag=0xF4), "forward", 3,
                       "I/O write peer to peer")
    await finish(env)


# -----------------------------------------------------------------------------
# Traffic from the downstream ports
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_inverse_decode_upstream(dut):
    """Addresses outside every window go upstream, inside only the upstream window get UR."""
    env = await bring_up(dut)
    for port in DOWN:
        requester = build.endpoint_id(port)
        for address in (HOST, 0x7FFF_FFF0, 0x8800_0000, 0xDFFF_FFF0, 0x4_4000_0000, 0xFFFF_0000_0000_0000):
            await expect_route(env, port, build.mem_write(address, bytes(range(16)), requester, tag=port),
                               "forward", 0, f"port {port} write to {address:#x}")
        await expect_route(env, port, build.mem_read(HOST + 0x100, 128, requester, tag=0x10 + port),
                           "forward", 0, f"port {port} read upstream")
        for address in (0x8400_0000, 0x87FF_FFF0, 0xE000_0000, 0x4_3FFF_FFF0):
            await expect_route(env, port, build.mem_read(address, 4, requester, tag=0x20 + port),
                               "ur", port, f"port {port} read at {address:#x} in the upstream window only")
            await expect_route(env, port, build.mem_write(address, bytes(4), requester),
                               "drop", what=f"port {port} write at {address:#x} in the upstream window only")
    await finish(env)


@cocotb.test()
async def test_peer_to_peer(dut):
    """Every downstream port writes and reads every other one's windows."""
    env = await bring_up(dut)
    for source in DOWN:
        requester = build.endpoint_id(source)
        for target in DOWN:
            if target == source:
                continue
            mem = build.DOWNSTREAM[target]["mem"][0] + 0x100 * source
            pref = build.DOWNSTREAM[target]["pref"][1] - 0xFF
            await expect_route(env, source, build.mem_write(mem, bytes(range(64)), requester),
                               "forward", target, f"{source} to {target} write")
            await expect_route(env, source, build.mem_read(mem, 64, requester, tag=target),
                               "forward", target, f"{source} to {target} read")
            await expect_route(env, source, build.mem_write(pref, bytes(range(64)), requester),
                               "forward", target, f"{source} to {target} prefetchable write")
    await finish(env)


@cocotb.test()
async def test_own_window(dut):
    """A request for the ingress bridge's own windows is never turned around."""
    env = await bring_up(dut)
    for port in DOWN:
        requester = build.endpoint_id(port)
        bridge = build.DOWNSTREAM[port]
        await expect_route(env, port, build.mem_read(bridge["mem"][0], 4, requester, tag=1), "ur", port, "own memory")
        await expect_route(env, port, build.mem_read(bridge["pref"][0], 4, requester, tag=2), "ur", port,
                           "own prefetchable")
        await expect_route(env, port, build.io_read(bridge["io"][0], requester, tag=3), "ur", port, "own I/O")
        await expect_route(env, port, build.mem_write(bridge["mem"][1] - 3, bytes(4), requester), "drop",
                           what="own memory write")
    await finish(env)


# -----------------------------------------------------------------------------
# Command register enables
# -----------------------------------------------------------------------------
async def set_command(env, bridge, value, tag):
    if bridge == 0:
        write = build.cfg_write(build.UP_BUS, 0, 0, 0x01, value, type1=False, tag=tag)
    else:
        write = build.cfg_write(build.INTERNAL_BUS, bridge - 1, 0, 0x01, value, tag=tag)
    await expect_route(env, 0, write, "local", 0, f"command of bridge {bridge}")
    # Other ports are ordered behind the write only by its completion
    await settle(env)


@cocotb.test()
async def test_command_enables(dut):
    """Memory Space, I/O Space and Bus Master Enable gate forwarding."""
    env = await bring_up(dut)
    mem2 = build.DOWNSTREAM[2]["mem"][0]
    io2 = build.DOWNSTREAM[2]["io"][0]
    requester3 = build.endpoint_id(3)

    # Downstream bridge 2 with Memory Space off, I/O on
    await set_command(env, 2, 0x0005, 0xC0)
    await expect_route(env, 0, build.mem_read(mem2, 4, tag=1), "ur", 0, "read, bridge 2 Memory Space off")
    await expect_route(env, 0, build.mem_write(mem2, bytes(4)), "drop", what="write, bridge 2 Memory Space off")
    await expect_route(env, 0, build.io_read(io2, tag=2), "forward", 2, "I/O read, bridge 2 I/O on")
    await expect_route(env, 0, build.mem_read(build.DOWNSTREAM[1]["mem"][0], 4, tag=3), "forward", 1, "bridge 1")

    # Downstream bridge 2 with I/O Space off
    await set_command(env, 2, 0x0006, 0xC1)
    await expect_route(env, 0, build.io_read(io2, tag=4), "ur", 0, "I/O read, bridge 2 I/O Space off")
    await expect_route(env, 0, build.mem_read(mem2, 4, tag=5), "forward", 2, "read, bridge 2 Memory Space on")

    # Bridge 3 without Bus Master Enable
    await set_command(env, 3, 0x0003, 0xC2)
    await expect_route(env, 3, build.mem_read(HOST, 4, requester3, tag=6), "ur", 3, "read, bridge 3 master off")
    await expect_route(env, 3, build.mem_write(HOST, bytes(4), requester3), "drop", what="write, bridge 3 master off")
    cpl = build.completion(build.RC_ID, requester3, 7, bytes(4))
    await expect_route(env, 3, cpl, "forward", 0, "completion, bridge 3 master off")
    await set_command(env, 3, 0x0007, 0xC3)
    await expect_route(env, 3, build.mem_read(HOST, 4, requester3, tag=8), "forward", 0, "read, bridge 3 master on")

    # Upstream bridge without Bus Master Enable, then without Memory Space
    await set_command(env, 0, 0x0003, 0xC4)
    await expect_route(env, 3, build.mem_read(HOST, 4, requester3, tag=9), "ur", 3, "read, upstream master off")
    await expect_route(env, 3, build.mem_write(mem2, bytes(4), requester3), "forward", 2,
                       "peer write, upstream master off")
    await set_command(env, 0, 0x0004, 0xC5)
    await expect_route(env, 0, build.mem_read(mem2, 4, tag=10), "ur", 0, "read, upstream Memory Space off")
    await expect_route(env, 3, build.mem_read(HOST, 4, requester3, tag=11), "forward", 0, "read, upstream master on")
    await set_command(env, 0, 0x0007, 0xC6)
    await expect_route(env, 0, build.mem_read(mem2, 4, tag=12), "forward", 2, "read, upstream Memory Space on")
    await finish(env)


# -----------------------------------------------------------------------------
# Configuration and ID routing
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_type1_conversion(dut):
    """Type 1 to device 0 of a secondary bus leaves as Type 0, deeper buses unchanged."""
    env = await bring_up(dut)
    for port in DOWN:
        bridge = build.DOWNSTREAM[port]
        read = build.cfg_read(bridge["sec"], 0, 0, 0x04, tag=port)
        outcome = await expect_route(env, 0, read, "forward", port, f"Type 1 read to bus {bridge['sec']}")
        assert decode(outcome.expect.data).kind == "cfg0"
        write = build.set_digest(build.cfg_write(bridge["sec"], 0, 0, 0x3F, 0xA5A5_0000 | port, tag=0x10 + port))
        await expect_route(env, 0, write, "forward", port, "Type 1 write with digest")
        deeper = build.cfg_read(bridge["sub"], 3, 2, 0x40, tag=0x20 + port)
        outcome = await expect_route(env, 0, deeper, "forward", port, f"Type 1 read to bus {bridge['sub']}")
        assert outcome.expect.data == deeper
    await finish(env)


@cocotb.test()
async def test_completion_routing(dut):
    """Completions follow the bus number of their requester."""
    env = await bring_up(dut)
    cases = [
        (0, PcieId(3, 0, 0), 1), (0, PcieId(4, 31, 7), 1), (0, PcieId(6, 0, 0), 2), (0, PcieId(10, 0, 0), 4),
        (2, build.RC_ID, 0), (2, PcieId(0xFF, 0, 0), 0), (2, PcieId(9, 0, 1), 4), (4, PcieId(3, 0, 0), 1),
        (1, PcieId(build.UP_BUS, 0, 0), 0),
    ]
    for index, (port, requester, egress) in enumerate(cases):
        completer = build.RC_ID if port == 0 else build.endpoint_id(port)
        cpl = build.completion(requester, completer, index, bytes(range(4 * (index + 1))), lower_address=index * 4)
        await expect_route(env, port, cpl, "forward", egress, f"completion for {requester} from port {port}")
        status = build.completion(requester, completer, 0x80 + index, b"", byte_count=4, status=1)
        await expect_route(env, port, status, "forward", egress, "completion without data")
    await finish(env)


@cocotb.test()
async def test_config_read_back(dut):
    """Registers written during setup read back through Type 0 and Type 1 requests."""
    env = await bring_up(dut)
    tag = 0
    for register in (0x01, 0x02, 0x03, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x00):
        tag += 1
        await expect_route(env, 0, build.cfg_read(build.UP_BUS, 0, 0, register, type1=False, tag=tag),
                           "local", 0, f"upstream register {register:#x}")
        for port in DOWN:
            tag += 1
            await expect_route(env, 0, build.cfg_read(build.INTERNAL_BUS, port - 1, 0, register, tag=tag),
                               "local", 0, f"bridge {port} register {register:#x}")
    await finish(env)


@cocotb.test()
async def test_switch_completion_order(dut):
    """A configuration completion and a later UR completion both leave port 0, in either order."""
    env = await bring_up(dut)
    for round_index in range(8):
        tag = 0x10 * round_index
        env.send(0, build.cfg_read(build.INTERNAL_BUS, round_index % 4, 0, 0x06, tag=tag))
        env.send(0, build.mem_read(0x9000_0000, 4, tag=tag + 1))
        env.send(0, build.cfg_read(build.UP_BUS, 0, 0, 0x06, type1=False, tag=tag + 2))
        env.send(0, build.io_read(0x6000, tag=tag + 3))
        await settle(env)
    await finish(env)


# -----------------------------------------------------------------------------
# Window rewrites
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_config_write_barrier(dut):
    """A window rewrite applies to the very next TLP and not to earlier ones."""
    env = await bring_up(dut)
    old_base = build.DOWNSTREAM[1]["mem"][0]
    new_base = 0x8600_0000
    moved = ((new_base >> 16) & 0xFFF0) | (((new_base + 0xF_FFFF) >> 16) & 0xFFF0) << 16
    restored = build.window_registers(build.DOWNSTREAM[1])[0x08]

    for round_index in range(4):
        tag = 0x20 * round_index
        before = build.mem_write(old_base + 0x40 * round_index, bytes(range(32)), tag=tag)
        rewrite = build.cfg_write(build.INTERNAL_BUS, 0, 0, 0x08, moved, tag=tag + 1)
        after_new = build.mem_write(new_base + 0x40 * round_index, bytes(range(32)), tag=tag + 2)
        after_old = build.mem_read(old_base, 4, tag=tag + 3)
        back = build.cfg_write(build.INTERNAL_BUS, 0, 0, 0x08, restored, tag=tag + 4)
        again = build.mem_read(old_base + 0x100, 4, tag=tag + 5)
        for tlp in (before, rewrite, after_new, after_old, back, again):
            env.send(0, tlp)
        await settle(env)

    actions = [(outcome.action, outcome.egress) for port, outcome in env.model.history if port == 0][-6:]
    assert actions == [("forward", 1), ("local", 0), ("forward", 1), ("ur", 0), ("local", 0), ("forward", 1)], actions
    await finish(env)


@cocotb.test()
async def test_limit_rewrite_with_queued_writes(dut):
    """Writes queued for a port keep their route when its memory limit shrinks."""
    env = await bring_up(dut)
    base = build.DOWNSTREAM[4]["mem"][0]
    env.set_backpressure(1.0, ports=[4])
    for index in range(6):
        env.send(0, build.mem_write(base + 0x10_0000 + 0x200 * index, bytes(range(256)), tag=index))
    shrink = ((base >> 16) & 0xFFF0) | ((base >> 16) & 0xFFF0) << 16
    env.send(0, build.cfg_write(build.INTERNAL_BUS, 3, 0, 0x08, shrink, tag=0x30))
    env.send(0, build.mem_write(base + 0x10_0000, bytes(16), tag=0x31))
    env.send(0, build.mem_read(base + 0x10_0000, 16, tag=0x32))
    env.send(0, build.mem_write(base + 0x100, bytes(16), tag=0x33))
    await env.cycles(2000)
    env.set_backpressure(0.0, ports=[4])
    await settle(env)

    actions = [(outcome.action, outcome.egress) for port, outcome in env.model.history if port == 0][-10:]
    assert actions == [("forward", 4)] * 6 + [("local", 0), ("drop", None), ("ur", 0), ("forward", 4)], actions
    await finish(env)


# -----------------------------------------------------------------------------
# Messages routed by address
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_message_routed_by_address(dut):
    """Vendor-defined messages routed by address follow the memory windows, with and without data."""
    env = await bring_up(dut)
    payload = bytes(range(4))
    for port in DOWN:
        base, limit = build.DOWNSTREAM[port]["mem"]
        for address in (base, limit - 3):
            await expect_route(env, 0, build.message(MSG_RT_ADDR, MSG_VENDOR_TYPE0, build.RC_ID, address),
                               "forward", port, f"message to {address:#x}")
            await expect_route(env, 0, build.message(MSG_RT_ADDR, MSG_VENDOR_TYPE0, build.RC_ID, address, payload),
                               "forward", port, f"message with data to {address:#x}")
        requester = build.endpoint_id(port)
        await expect_route(env, port, build.message(MSG_RT_ADDR, MSG_VENDOR_TYPE0, requester, HOST),
                           "forward", 0, f"port {port} message upstream")
        peer = DOWN[port % len(DOWN)]
        await expect_route(env, port, build.message(MSG_RT_ADDR, MSG_VENDOR_TYPE0, requester,
                                                    build.DOWNSTREAM[peer]["mem"][0]),
                           "forward", peer, f"port {port} message to port {peer}")
    await expect_route(env, 0, build.message(MSG_RT_ADDR, MSG_VENDOR_TYPE0, build.RC_ID, HOST),
                       "drop", what="message from port 0 outside every window")
    await finish(env)
