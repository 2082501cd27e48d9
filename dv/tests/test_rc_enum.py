# =============================================================================
# test_rc_enum.py : root complex enumeration through the switch
# =============================================================================

import random

import cocotb
from cocotbext.pcie.core.caps import PciCapId, PciExtCapId
from cocotbext.pcie.core.utils import PcieId

from model import bridge_regs as regs
from tb.env import Env
from tb.pcie import Platform

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN          = (1, 2, 3, 4)
ENUM_TIMEOUT  = 40                               # us per configuration request
READ_TIMEOUT  = 40                               # us per memory read
BAR_CASES     = ((0x0, 4), (0x13, 1), (0x101, 3), (0x204, 64), (0x340, 128), (0x402, 255), (0x800, 256),
                 (0x1000, 512), (0x1FFC, 8), (0x2F80, 200), (0xFFE00, 512))
BARS          = (0, 1)                           # 32-bit memory, 64-bit prefetchable
EXPECTED_CAPS = [(PciCapId.PM, regs.PM_CAP), (PciCapId.EXP, regs.EXP_CAP)]
EXPECTED_EXT  = [(PciExtCapId.VSEC, regs.VSEC_CAP)]


async def enumerated(dut):
    """Root complex and four endpoints, enumerated by cocotbext-pcie."""
    env = Env(dut, watchdog=900_000)
    platform = Platform(env, enumerate=True)
    await env.start()
    await env.wait_link_up()
    env.config = platform
    await platform.rc.enumerate(timeout=ENUM_TIMEOUT, timeout_unit="us")
    await env.drain(limit=20_000)
    return env, platform


def tree(platform):
    """PciDevice objects of the switch, keyed by port, and of the endpoints."""
    rc = platform.rc
    root_port = rc.host_bridge.bus.devices[0]
    up_bus = root_port.subordinate
    assert up_bus is not None and len(up_bus.devices) == 1, \
        f"root port found {len(up_bus.devices) if up_bus else 0} devices below it, expected the upstream bridge"
    upstream = up_bus.devices[0]
    internal = upstream.subordinate
    assert internal is not None, "the upstream bridge got no secondary bus"
    bridges = {0: upstream}
    for dev in internal.devices:
        bridges[dev.device_num + 1] = dev
    assert sorted(bridges) == [0, 1, 2, 3, 4], \
        f"internal bus holds devices {[dev.pcie_id for dev in internal.devices]}, expected devices 0 to 3"
    endpoints = {}
    for port in DOWN:
        child = bridges[port].subordinate
        assert child is not None and len(child.devices) == 1, \
            f"bridge {port} found {len(child.devices) if child else 0} devices below it, expected one endpoint"
        endpoints[port] = child.devices[0]
    return bridges, endpoints


# -----------------------------------------------------------------------------
# Enumeration and BARs
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_rc_enum(dut):
    """Enumeration finds five bridges and four endpoints, and every BAR is reachable."""
    env, platform = await enumerated(dut)
    dut._log.info("device tree:\n%s", platform.rc.host_bridge.to_str().strip())
    bridges, endpoints = tree(platform)
    check_numbering(platform, bridges, endpoints)
    await enable_endpoints(env, endpoints)
    await check_bars(env, platform, endpoints)
    env.finish()


def check_numbering(platform, bridges, endpoints):
    """Buses depth first from the internal bus, and every endpoint BAR assigned."""
    problems = []
    expected_sec = bridges[0].subordinate.bus_num + 1
    for port in DOWN:
        child = bridges[port].subordinate
        if child.bus_num != expected_sec or child.last_bus_num != expected_sec:
            problems.append(f"bridge {port}: buses {child.bus_num}-{child.last_bus_num}, expected {expected_sec}")
        if endpoints[port].pcie_id != PcieId(expected_sec, 0, 0):
            problems.append(f"endpoint of port {port} at {endpoints[port].pcie_id}")
        expected_sec += 1

    for port in DOWN:
        dev = endpoints[port]
        function = platform.endpoints[port]
        for bar in BARS:
            if dev.bar_addr[bar] is None:
                problems.append(f"endpoint of port {port}: BAR{bar} never assigned")
                continue
            held = function.bar[bar] & ~0xF
            if bar == BARS[1]:
                held |= function.bar[bar + 1] << 32
            if held != dev.bar_addr[bar]:
                problems.append(f"endpoint of port {port}: BAR{bar} holds {held:#x}, "
                                f"enumeration wrote {dev.bar_addr[bar]:#x}")
    assert not problems, "enumeration:\n  " + "\n  ".join(problems)


async def enable_endpoints(env, endpoints):
    """Memory Space and Bus Master Enable, as a driver sets them, on the way down."""
    for port in DOWN:
        await endpoints[port].enable_device()
        await endpoints[port].set_master()
    await env.drain(limit=20_000)


async def check_bars(env, platform, endpoints):
    """Writes and reads of several sizes and offsets in every BAR."""
    rc = platform.rc
    rng = random.Random(11)
    written = []
    for port in DOWN:
        for bar in BARS:
            for offset, length in BAR_CASES:
                data = bytes(rng.randrange(256) for _ in range(length))
                await rc.mem_write(endpoints[port].bar_addr[bar] + offset, data)
                written.append((port, bar, offset, data))
    await env.drain(limit=50_000)

    problems = []
    for port, bar, offset, data in written:
        address = endpoints[port].bar_addr[bar] + offset
        held = bytes(await platform.endpoints[port].read_region(bar, offset, len(data)))
        seen = bytes(await rc.mem_read(address, len(data), timeout=READ_TIMEOUT, timeout_unit="us"))
        if held != data:
            problems.append(f"port {port} BAR{bar} +{offset:#x}: endpoint memory {held[:8].hex()}..., "
                            f"written {data[:8].hex()}...")
        if seen != data:
            problems.append(f"port {port} BAR{bar} +{offset:#x}: read {seen[:8].hex()}..., "
                            f"written {data[:8].hex()}...")
    await env.drain(limit=50_000)
    assert not problems, "BAR accesses:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_rc_enum_bridge_registers(dut):
    """Bus numbers and windows read back as enumeration set them."""
    env, platform = await enumerated(dut)
    bridges, _ = tree(platform)
    await check_bridge_registers(env, platform, bridges)
    env.finish()


async def check_bridge_registers(env, platform, bridges):
    rc = platform.rc
    problems = []
    for port, dev in bridges.items():
        child = dev.subordinate
        model = env.model.bridges[port]
        expected = {
            0x18: (child.primary | child.bus_num << 8 | child.last_bus_num << 16, 0x00FF_FFFF),
            0x1C: (((dev.io_base >> 8) & 0xF0) | ((dev.io_limit >> 8) & 0xF0) << 8, 0x0000_F0F0),
            0x20: (((dev.mem_base >> 16) & 0xFFF0) | ((dev.mem_limit >> 16) & 0xFFF0) << 16, 0xFFF0_FFF0),
            0x24: (((dev.prefetchable_mem_base >> 16) & 0xFFF0) |
                   ((dev.prefetchable_mem_limit >> 16) & 0xFFF0) << 16, 0xFFF0_FFF0),
            0x28: (dev.prefetchable_mem_base >> 32, 0xFFFF_FFFF),
            0x2C: (dev.prefetchable_mem_limit >> 32, 0xFFFF_FFFF),
            0x30: ((dev.io_base >> 16) & 0xFFFF | ((dev.io_limit >> 16) & 0xFFFF) << 16, 0xFFFF_FFFF),
        }
        for offset, (value, mask) in expected.items():
            seen = await rc.config_read_dword(dev.pcie_id, offset)
            if (seen ^ value) & mask:
                problems.append(f"bridge {port} register {offset:#04x}: read {seen:#010x}, "
                                f"enumeration wrote {value:#010x} (mask {mask:#010x})")
            predicted, known = model.read(offset >> 2)
            if (seen ^ predicted) & known:
                problems.append(f"bridge {port} register {offset:#04x}: read {seen:#010x}, "
                                f"model {predicted:#010x} (mask {known:#010x})")

        # Bridge Control SERR# Enable, set by enumeration
        control = await rc.config_read_dword(dev.pcie_id, 0x3C)
        if not control & (1 << 17):
            problems.append(f"bridge {port}: Bridge Control SERR# Enable not set by enumeration ({control:#010x})")
    await env.drain(limit=20_000)
    assert not problems, "bridge registers:\n  " + "\n  ".join(problems)


# -----------------------------------------------------------------------------
# Capabilities as enumeration sees them
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_rc_enum_capabilities(dut):
    """Enumeration walks PM at 0x40 and PCI Express at 0x50 and reads the port types and MPS."""
    env, platform = await enumerated(dut)
    bridges, endpoints = tree(platform)
    await check_capabilities(env, bridges, endpoints)
    env.finish()


async def check_capabilities(env, bridges, endpoints):
    problems = []
    for port, dev in bridges.items():
        name = f"bridge {port}"
        if dev.capabilities != EXPECTED_CAPS:
            problems.append(f"{name}: capability list {dev.capabilities}, expected {EXPECTED_CAPS}")
        if dev.ext_capabilities != EXPECTED_EXT:
            problems.append(f"{name}: extended capability list {dev.ext_capabilities}, expected {EXPECTED_EXT}")
        if not dev.is_pcie():
            problems.append(f"{name}: no PCI Express capability found")
            continue
        port_type = regs.TYPE_UPSTREAM if port == 0 else regs.TYPE_DOWNSTREAM
        if dev.pcie_type() != port_type:
            problems.append(f"{name}: Device/Port Type {dev.pcie_type():#x}, expected {port_type:#x}")
        if (dev.pcie_capabilities_reg & 0xF) != 2:
            problems.append(f"{name}: capability version {dev.pcie_capabilities_reg & 0xF}, expected 2")
        if dev.pcie_mpss != regs.MPS_512:
            problems.append(f"{name}: Max_Payload_Size Supported {dev.pcie_mpss}, expected {regs.MPS_512}")
        if port and not dev.is_downstream_port():
            problems.append(f"{name}: not seen as a downstream port, so enumeration scans all 32 devices below it")

        # Device Control as enumeration left it: 512-byte MPS, extended tags, and
        # the reset values of the other fields
        control = await dev.capability_read_dword(PciCapId.EXP, 0x8)
        if (control >> 5) & 0x7 != regs.MPS_512:
            problems.append(f"{name}: Max_Payload_Size {(control >> 5) & 7} after enumeration, expected 2")
        if not control & (1 << 8):
            problems.append(f"{name}: Extended Tag Field Enable not set by enumeration")
        predicted, known = env.model.bridges[port].read(regs.EXP_CAP // 4 + 2)
        if (control ^ predicted) & known:
            problems.append(f"{name}: Device Control/Status {control:#010x}, model {predicted:#010x}")

        # Link Capabilities and Status
        link_cap = await dev.capability_read_dword(PciCapId.EXP, 0xC)
        link_status = await dev.capability_read_dword(PciCapId.EXP, 0x10)
        for offset, seen in ((0xC, link_cap), (0x10, link_status)):
            predicted, known = env.model.bridges[port].read((regs.EXP_CAP + offset) // 4)
            if (seen ^ predicted) & known:
                problems.append(f"{name}: PCI Express capability +{offset:#x} read {seen:#010x}, "
                                f"model {predicted:#010x} (mask {known:#010x})")

    # Endpoints got the same payload size as the switch
    for port, dev in endpoints.items():
        mps = await dev.get_mps()
        if mps != regs.MPS_512:
            problems.append(f"endpoint of port {port}: Max_Payload_Size {mps}, expected 2")

    await env.drain(limit=20_000)
    assert not problems, "capabilities:\n  " + "\n  ".join(problems)
