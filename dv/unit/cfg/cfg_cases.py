# =============================================================================
# cfg_cases.py : csw_cfg register and request tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit_run import BRIDGE_CFG, BRIDGE_CFG_BITS, CFG_REQ, CPL_GEN, pack, unpack

CPL_SC = 0
CPL_UR = 1
CLS_NP = 1
NUM_PORTS = 5
WAIT_CYCLES = 200                                # cycle watchdog of every handshake

BRIDGE_ERR_CFG = [("bdf", 16), ("serr_en", 1), ("parity_resp", 1), ("bc_serr_en", 1),
                  ("bc_parity_resp", 1), ("cor_rep_en", 1), ("nonfatal_rep_en", 1),
                  ("fatal_rep_en", 1), ("ur_rep_en", 1), ("link_disable", 1)]
BRIDGE_ERR_SET = [("status", 16), ("sec_status", 16), ("dev_status", 4)]
ERR_CNT = [("malformed", 16), ("unsupported", 16), ("flush_drop", 16), ("flush_ur", 16)]

SLOT_WR = [("ctl_wr", 4), ("cap_wr", 4), ("be", 4), ("data", 32)]
SLOT_CTL_BITS = 0x017F_37FF                      # bits of 68h that section 11.2 defines

ERR_CFG_BITS = sum(width for _, width in BRIDGE_ERR_CFG)
ERR_SET_BITS = sum(width for _, width in BRIDGE_ERR_SET)
ERR_CNT_BITS = sum(width for _, width in ERR_CNT)


# -----------------------------------------------------------------------------
# Register map of the interface specification, section 9
# -----------------------------------------------------------------------------
def max_speed(bridge: int) -> int:
    return 0b0101 if bridge == 0 else 0b0100


def slot_capabilities(bridge: int) -> int:
    """Section 11.2: every slot feature but surprise, 25 W, slot number k."""
    return (bridge << 19) | (0b00 << 15) | (0x19 << 7) | 0b101_1111


def has_interrupt(bridge: int, hotplug: int, intx: int) -> bool:
    return bool(bridge != 0 and hotplug and intx)


def reset_map(bridge: int, hotplug: int, intx: int) -> dict:
    """Non-zero dwords after reset, by byte offset, with every link down and
    the port services inputs at zero."""
    up = bridge == 0
    slot = hotplug and not up
    return {
        0x000: (0x0001 if up else 0x0002) << 16,
        0x004: 1 << 20,
        0x008: 0x0604_0000,
        0x00C: 0x0001_0000,
        0x01C: 0x0000_0101,
        0x024: 0x0001_0001,
        0x034: 0x40,
        0x03C: int(has_interrupt(bridge, hotplug, intx)) << 8,
        0x040: 0x0003_5001,
        0x044: 1 << 3,
        0x050: (int(slot) << 24) | ((5 if up else 6) << 20) | (2 << 16) | 0x10,
        0x054: 0x0000_8022,
        0x058: 0x0000_2810,
        0x05C: (bridge << 24) | (int(not up) << 20) | (4 << 4) | max_speed(bridge),
        0x064: slot_capabilities(bridge) if slot else 0,
        0x07C: (0b0011111 if up else 0b0001111) << 1,
        0x080: max_speed(bridge),
        0x100: 0x0001_000B,
        0x104: 0x0180_0001,
    }


def rw_mask(bridge: int, hotplug: int, intx: int) -> dict:
    own_int = has_interrupt(bridge, hotplug, intx)
    return {
        0x004: 0x0000_0147 | (0x400 if own_int else 0), 0x00C: 0x0000_00FF, 0x018: 0x00FF_FFFF,
        0x01C: 0x0000_F0F0, 0x020: 0xFFF0_FFF0, 0x024: 0xFFF0_FFF0, 0x028: 0xFFFF_FFFF,
        0x02C: 0xFFFF_FFFF, 0x030: 0xFFFF_FFFF, 0x03C: 0x0043_0000 | (0xFF if own_int else 0),
        0x058: 0x0000_79FF,
        0x060: 0x0000_00C0 if bridge == 0 else 0x0000_00D0, 0x080: 0x0000_003F,
    }


W1C_MASK = {0x004: 0xC100_0000, 0x01C: 0xC100_0000, 0x058: 0x000F_0000}
CHECKED_OFFSETS = list(range(0x000, 0x0A0, 4)) + list(range(0x0F8, 0x120, 4)) + [0x200, 0x800, 0xFFC]


class CfgEnv:
    def __init__(self, dut):
        self.dut = dut
        self.tag = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 1666, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_sticky_rst_n.value = 0
        self.dut.i_err_set.value = 0
        self.dut.i_err_cnt.value = 0
        self.dut.i_req_valid.value = 0
        self.dut.i_req.value = 0
        self.dut.i_cpl_ready.value = 0
        self.dut.i_link_up.value = 0
        self.dut.i_slot_ctl.value = 0
        self.dut.i_int_pending.value = 0
        self.dut.i_captured_power.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.dut.i_sticky_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    def bridge(self, index: int) -> dict:
        word = int(self.dut.o_bridge_cfg.value) >> (index * BRIDGE_CFG_BITS)
        return unpack(BRIDGE_CFG, word & ((1 << BRIDGE_CFG_BITS) - 1))

    def err_cfg(self, index: int) -> dict:
        word = int(self.dut.o_err_cfg.value) >> (index * ERR_CFG_BITS)
        return unpack(BRIDGE_ERR_CFG, word & ((1 << ERR_CFG_BITS) - 1))

    def set_word(self, bridge: int, **fields) -> int:
        return pack(BRIDGE_ERR_SET, fields) << (bridge * ERR_SET_BITS)

    async def pulse_set(self, bridge: int, **fields):
        self.dut.i_err_set.value = self.set_word(bridge, **fields)
        await RisingEdge(self.dut.i_clk)
        self.dut.i_err_set.value = 0

    def set_counters(self, counts: list[dict]):
        word = 0
        for bridge, fields in enumerate(counts):
            word |= pack(ERR_CNT, fields) << (bridge * ERR_CNT_BITS)
        self.dut.i_err_cnt.value = word

    @staticmethod
    def target(bridge: int) -> dict:
        return dict(bus=1) if bridge == 0 else dict(type1=1, bus=2, dev=bridge - 1)

    async def read_at(self, bridge: int, offset: int) -> int:
        return await self.read(offset >> 2, **self.target(bridge))

    async def write_at(self, bridge: int, offset: int, data: int, be: int = 0xF, err_set: int = 0):
        cpl = await self.access(True, offset >> 2, data, be=be, err_set=err_set, **self.target(bridge))
        assert cpl["status"] == CPL_SC

    async def core_reset(self, sticky: bool = False, cycles: int = 8):
        """Core reset alone, or with the sticky reset as a block reset does."""
        self.dut.i_rst_n.value = 0
        if sticky:
            self.dut.i_sticky_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.dut.i_sticky_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    async def access(self, write: bool, reg: int, data: int = 0, be: int = 0xF, type1: int = 0,
                     bus: int = 0, dev: int = 0, func: int = 0, ready_delay: int = 0,
                     check_visible=None, err_set: int = 0) -> dict:
        self.tag = (self.tag + 1) & 0x3FF
        request = dict(head_cell=(0x155 + self.tag) & 0x3FF, type1=type1, bus=bus, dev=dev, func=func,
                       reg_num=reg, first_be=be, write=int(write), wdata=data,
                       req_id=0x0100, tag=self.tag, tc=0, attr=0b010, req_data=1 if write else 0)
        self.dut.i_req.value = pack(CFG_REQ, request)
        self.dut.i_req_valid.value = 1
        # An error set pulse is driven in the cycle the request is taken
        self.dut.i_err_set.value = err_set
        for _ in range(WAIT_CYCLES):
            await ReadOnly()
            accepted = int(self.dut.o_req_ready.value)
            assert accepted or not err_set, "request with a set pulse not taken at once"
            await RisingEdge(self.dut.i_clk)
            if accepted:
                break
        assert accepted, f"request not accepted in {WAIT_CYCLES} cycles"
        self.dut.i_req_valid.value = 0
        self.dut.i_err_set.value = 0
        if check_visible:
            await ReadOnly()
            check_visible(self)
            await RisingEdge(self.dut.i_clk)

        waited = 0
        for cycle in range(WAIT_CYCLES + 1):
            assert cycle < WAIT_CYCLES, f"no completion in {WAIT_CYCLES} cycles"
            await ReadOnly()
            if int(self.dut.o_cpl_valid.value):
                if waited >= ready_delay:
                    break
                waited += 1
                assert not int(self.dut.o_req_ready.value), "second request taken while busy"
            await RisingEdge(self.dut.i_clk)
            self.dut.i_cpl_ready.value = 0
        cpl = unpack(CPL_GEN, int(self.dut.o_cpl.value))
        await RisingEdge(self.dut.i_clk)
        self.dut.i_cpl_ready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.dut.i_cpl_ready.value = 0

        assert cpl["head_cell"] == request["head_cell"]
        assert cpl["port"] == 0
        assert (cpl["req_id"], cpl["tag"], cpl["tc"], cpl["attr"]) == (0x0100, self.tag, 0, 0b010)
        assert (cpl["ret_src"], cpl["ret_cls"], cpl["ret_data"]) == (0, CLS_NP, request["req_data"])
        assert cpl["lower_addr"] == 0
        if cpl["status"] == CPL_SC and not write:
            assert cpl["with_data"] == 1 and cpl["byte_count"] == 4
        else:
            assert cpl["with_data"] == 0 and cpl["byte_count"] == 0
        return cpl

    async def read(self, reg: int, **kwargs) -> int:
        cpl = await self.access(False, reg, **kwargs)
        assert cpl["status"] == CPL_SC, f"read of {reg:#x} got status {cpl['status']}"
        return cpl["data"]


@cocotb.test()
async def test_identity_and_reset_values(dut):
    env = CfgEnv(dut)
    await env.start()
    assert await env.read(0x00) == 0x0001_0000
    assert await env.read(0x02) == 0x0604_0000
    assert await env.read(0x03) == 0x0001_0000
    assert await env.read(0x07) == 0x0000_0101
    assert await env.read(0x09) == 0x0001_0001
    assert await env.read(0x0F) == 0, "the upstream bridge has no interrupt pin"
    assert await env.read(0x00, type1=1, dev=3) == 0x0002_0000
    assert await env.read(0x10) == 0x0003_5001
    assert await env.read(0x3FF) == 0


@cocotb.test()
async def test_bus_numbers_and_ids(dut):
    env = CfgEnv(dut)
    await env.start()

    def bus_visible(env):
        cfg = env.bridge(0)
        assert (cfg["pri_bus"], cfg["sec_bus"], cfg["sub_bus"]) == (3, 4, 9), cfg

    cpl = await env.access(True, 0x06, 0x0009_0403, bus=3, check_visible=bus_visible)
    assert cpl["status"] == CPL_SC and cpl["cpl_id"] == 3 << 8
    assert await env.read(0x06, bus=3) == 0x0009_0403

    # Byte enables: only the secondary bus changes
    await env.access(True, 0x06, 0x7777_0577, be=0b0010, bus=3)
    assert await env.read(0x06, bus=3) == 0x0009_0503
    await env.access(True, 0x06, 0x0000_0400, be=0b0010, bus=3)

    # Downstream bridge 3 is device 2 on the internal bus
    cpl = await env.access(True, 0x06, 0x0006_0504, type1=1, bus=4, dev=2)
    assert cpl["cpl_id"] == (4 << 8) | (2 << 3)
    assert await env.read(0x06, type1=1, bus=4, dev=2) == 0x0006_0504
    assert env.bridge(3)["sec_bus"] == 5


@cocotb.test()
async def test_windows_and_enables(dut):
    env = CfgEnv(dut)
    await env.start()

    def command_visible(env):
        cfg = env.bridge(2)
        assert (cfg["io_en"], cfg["mem_en"], cfg["bus_master"], cfg["parity_resp"], cfg["serr_en"]) \
            == (1, 1, 1, 1, 1)

    await env.access(True, 0x01, 0xFFFF_FFFF, type1=1, dev=1, check_visible=command_visible)
    own_int = has_interrupt(2, int(dut.HOTPLUG_EN.value), int(dut.INTX_EN.value))
    assert await env.read(0x01, type1=1, dev=1) == 0x0010_0147 | (0x400 if own_int else 0)

    await env.access(True, 0x08, 0xBEEF_C0DE, type1=1, dev=1)
    assert await env.read(0x08, type1=1, dev=1) == 0xBEE0_C0D0
    cfg = env.bridge(2)
    assert (cfg["mem_base"], cfg["mem_limit"]) == (0xC0D, 0xBEE)

    await env.access(True, 0x09, 0x1230_4560, type1=1, dev=1)
    await env.access(True, 0x0A, 0x0000_0012, type1=1, dev=1)
    await env.access(True, 0x0B, 0x0000_0034, type1=1, dev=1)
    assert await env.read(0x09, type1=1, dev=1) == 0x1231_4561
    cfg = env.bridge(2)
    assert cfg["pref_base"] == (0x12 << 12) | 0x456
    assert cfg["pref_limit"] == (0x34 << 12) | 0x123

    await env.access(True, 0x07, 0xFFFF_A0B0, type1=1, dev=1)
    await env.access(True, 0x0C, 0x5678_1234, type1=1, dev=1)
    assert await env.read(0x07, type1=1, dev=1) == 0x0000_A1B1
    cfg = env.bridge(2)
    assert cfg["io_base"] == (0x1234 << 4) | 0xB
    assert cfg["io_limit"] == (0x5678 << 4) | 0xA
    assert cfg["mps"] == 0b000 and cfg["d3hot"] == 0

    # Read-only registers ignore writes
    await env.access(True, 0x02, 0xFFFF_FFFF, type1=1, dev=1)
    assert await env.read(0x02, type1=1, dev=1) == 0x0604_0000
    assert env.bridge(1)["mem_en"] == 0


@cocotb.test()
async def test_secondary_bus_reset(dut):
    env = CfgEnv(dut)
    await env.start()
    await env.access(True, 0x0F, 0x0043_00AA, type1=1, dev=3)
    own_int = has_interrupt(4, int(dut.HOTPLUG_EN.value), int(dut.INTX_EN.value))
    assert await env.read(0x0F, type1=1, dev=3) == 0x0043_0000 | (0x01AA if own_int else 0)
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 1 << 4
    await RisingEdge(dut.i_clk)
    await env.access(True, 0x0F, 0x0000_0000, be=0b0100, type1=1, dev=3)
    await ReadOnly()
    assert int(dut.o_hot_reset.value) == 0


@cocotb.test()
async def test_unsupported(dut):
    env = CfgEnv(dut)
    await env.start()
    await env.access(True, 0x06, 0x0002_0201, bus=7)
    for kwargs in (dict(func=1), dict(type1=1, dev=4), dict(type1=1, dev=0, func=2),
                   dict(type1=1, dev=31)):
        for write in (False, True):
            cpl = await env.access(write, 0x06, 0x00FF_FFFF, bus=2, ready_delay=3, **kwargs)
            assert cpl["status"] == CPL_UR, f"{kwargs}: status {cpl['status']}"
            assert cpl["cpl_id"] == 7 << 8, f"{kwargs}: completer {cpl['cpl_id']:#x}"
    for index in range(1, 5):
        assert env.bridge(index)["sub_bus"] == 0, "a UR write reached a bridge"


@cocotb.test()
async def test_extended_tags(dut):
    """Read, write and UR completions of requests with Tag[9:8] = 01b, 10b
    and 11b carry the whole tag."""
    env = CfgEnv(dut)
    await env.start()
    for tag in (0x15A, 0x2A5, 0x3C3):
        env.tag = tag - 1
        cpl = await env.access(False, 0x00)
        assert cpl["tag"] == tag and cpl["status"] == CPL_SC
        env.tag = tag - 1
        cpl = await env.access(True, 0x06, 0x0002_0201, bus=1)
        assert cpl["tag"] == tag and cpl["status"] == CPL_SC
        env.tag = tag - 1
        cpl = await env.access(False, 0x00, type1=1, bus=2, dev=31)
        assert cpl["tag"] == tag and cpl["status"] == CPL_UR


# -----------------------------------------------------------------------------
# Capabilities and register attributes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_register_reset_values(dut):
    env = CfgEnv(dut)
    await env.start()
    hotplug, intx = int(dut.HOTPLUG_EN.value), int(dut.INTX_EN.value)
    for bridge in range(NUM_PORTS):
        expected = reset_map(bridge, hotplug, intx)
        for offset in CHECKED_OFFSETS:
            value = await env.read_at(bridge, offset)
            assert value == expected.get(offset, 0), \
                f"bridge {bridge} {offset:#05x}: {value:#010x}, expected {expected.get(offset, 0):#010x}"
        cfg, err = env.bridge(bridge), env.err_cfg(bridge)
        assert (cfg["mps"], cfg["d3hot"]) == (0, 0)
        assert {name: err[name] for name in err if name != "bdf"} == {name: 0 for name in err if name != "bdf"}


@cocotb.test()
async def test_register_attributes(dut):
    """All ones then all zeros into every dword: RW bits follow, RO and RW1C bits do not."""
    env = CfgEnv(dut)
    await env.start()
    hotplug, intx = int(dut.HOTPLUG_EN.value), int(dut.INTX_EN.value)
    for bridge in range(NUM_PORTS):
        expected = reset_map(bridge, hotplug, intx)
        writable = rw_mask(bridge, hotplug, intx)
        for offset in CHECKED_OFFSETS:
            fixed = expected.get(offset, 0) & ~writable.get(offset, 0)
            if offset == 0x044:
                fixed |= 0b11
            await env.write_at(bridge, offset, 0xFFFF_FFFF)
            value = await env.read_at(bridge, offset)
            assert value == fixed | writable.get(offset, 0), f"bridge {bridge} {offset:#05x} ones: {value:#010x}"
            await env.write_at(bridge, offset, 0)
            value = await env.read_at(bridge, offset)
            assert value == fixed & ~0b11 if offset == 0x044 else value == fixed, \
                f"bridge {bridge} {offset:#05x} zeros: {value:#010x}"


@cocotb.test()
async def test_power_state(dut):
    env = CfgEnv(dut)
    await env.start()
    for bridge in (0, 3):
        await env.write_at(bridge, 0x044, 0x0000_0003)
        assert await env.read_at(bridge, 0x044) == 0x0000_000B
        assert env.bridge(bridge)["d3hot"] == 1
        assert [env.bridge(other)["d3hot"] for other in range(NUM_PORTS)].count(1) == 1

        # D1 and D2 are not supported and leave the state alone
        for unsupported in (0b01, 0b10):
            await env.write_at(bridge, 0x044, unsupported)
            assert await env.read_at(bridge, 0x044) == 0x0000_000B
        await env.write_at(bridge, 0x044, 0, be=0b1110)
        assert env.bridge(bridge)["d3hot"] == 1

        # Configuration requests to a bridge in D3hot are served
        await env.write_at(bridge, 0x018, 0x0003_0302)
        assert await env.read_at(bridge, 0x018) == 0x0003_0302
        await env.write_at(bridge, 0x044, 0xFFFF_FF00)
        assert await env.read_at(bridge, 0x044) == 0x0000_0008
        assert env.bridge(bridge)["d3hot"] == 0


@cocotb.test()
async def test_device_control(dut):
    env = CfgEnv(dut)
    await env.start()

    def mps_visible(env):
        assert env.bridge(2)["mps"] == 0b010

    cpl = await env.access(True, 0x16, 0x0000_2850, type1=1, bus=2, dev=1, check_visible=mps_visible)
    assert cpl["status"] == CPL_SC
    assert [env.bridge(bridge)["mps"] for bridge in range(NUM_PORTS)] == [0, 0, 2, 0, 0]

    # Encodings above 512 bytes are kept as written
    for mps in (0b001, 0b111, 0b011, 0b000):
        await env.write_at(4, 0x058, 0x0000_2810 | (mps << 5))
        assert await env.read_at(4, 0x058) == 0x0000_2810 | (mps << 5)
        assert env.bridge(4)["mps"] == mps

    # Reporting enables, one at a time
    names = ("cor_rep_en", "nonfatal_rep_en", "fatal_rep_en", "ur_rep_en")
    for index, name in enumerate(names):
        await env.write_at(0, 0x058, 1 << index, be=0b0001)
        err = env.err_cfg(0)
        assert [err[other] for other in names] == [int(other == name) for other in names], err
    await env.write_at(0, 0x058, 0x0F, be=0b0010)
    assert env.err_cfg(0)["ur_rep_en"] == 1, "byte 1 write reached byte 0"


@cocotb.test()
async def test_error_controls(dut):
    env = CfgEnv(dut)
    await env.start()
    await env.write_at(0, 0x018, 0x0008_0201)
    await env.access(True, 0x06, 0x0008_0201, bus=6)
    for bridge in range(NUM_PORTS):
        bdf = (6 << 8) if bridge == 0 else (2 << 8) | ((bridge - 1) << 3)
        assert env.err_cfg(bridge)["bdf"] == bdf, f"bridge {bridge}: {env.err_cfg(bridge)}"

    await env.write_at(2, 0x004, 1 << 8)
    await env.write_at(2, 0x03C, 1 << 16)
    err = env.err_cfg(2)
    assert (err["serr_en"], err["parity_resp"], err["bc_serr_en"], err["bc_parity_resp"]) == (1, 0, 0, 1)
    await env.write_at(2, 0x004, 1 << 6)
    await env.write_at(2, 0x03C, 1 << 17)
    err = env.err_cfg(2)
    assert (err["serr_en"], err["parity_resp"], err["bc_serr_en"], err["bc_parity_resp"]) == (0, 1, 1, 0)
    assert env.bridge(2)["bc_serr_en"] == 1 and env.bridge(2)["parity_resp"] == 1

    # Link Disable exists on the downstream bridges only
    await env.write_at(0, 0x060, 1 << 4)
    assert env.err_cfg(0)["link_disable"] == 0
    await env.write_at(3, 0x060, 1 << 4)
    assert [env.err_cfg(bridge)["link_disable"] for bridge in range(NUM_PORTS)] == [0, 0, 0, 1, 0]
    assert await env.read_at(3, 0x060) == 1 << 4
    await env.write_at(3, 0x060, 0)
    assert env.err_cfg(3)["link_disable"] == 0


@cocotb.test()
async def test_upstream_secondary_reset(dut):
    env = CfgEnv(dut)
    await env.start()
    await env.write_at(0, 0x03C, 1 << 22)
    await ReadOnly()
    assert int(dut.o_up_sec_reset.value) == 1
    assert int(dut.o_hot_reset.value) == 0, "the upstream bridge drives no hot reset of its own"
    await RisingEdge(dut.i_clk)
    await env.write_at(0, 0x03C, 0)
    await ReadOnly()
    assert int(dut.o_up_sec_reset.value) == 0


@cocotb.test()
async def test_status_bits(dut):
    env = CfgEnv(dut)
    await env.start()

    # Status bits 24, 30, 31 set, other bits are not stored
    await env.pulse_set(0, status=0xFFFF)
    assert await env.read_at(0, 0x004) == 0xC110_0000
    await env.pulse_set(2, sec_status=0xFFFF, dev_status=0b1111)
    assert await env.read_at(2, 0x01C) == 0xC100_0101
    assert await env.read_at(2, 0x058) == 0x000F_2810
    for bridge in (1, 3, 4):
        assert await env.read_at(bridge, 0x058) == 0x0000_2810

    # Write one to clear, write zero leaves the bit
    await env.write_at(0, 0x004, 0x4000_0000)
    assert await env.read_at(0, 0x004) == 0x8110_0000
    await env.write_at(2, 0x058, 0x0005_2810)
    assert await env.read_at(2, 0x058) == 0x000A_2810
    await env.write_at(2, 0x058, 0x000F_2810, be=0b1011)
    assert await env.read_at(2, 0x058) == 0x000A_2810, "byte 2 cleared without its enable"

    # A set in the cycle of the clearing write wins
    await env.write_at(2, 0x058, 0x000F_2810, err_set=env.set_word(2, dev_status=0b0010))
    assert await env.read_at(2, 0x058) == 0x0002_2810
    await env.write_at(2, 0x01C, 0xFFFF_0000, err_set=env.set_word(2, sec_status=0x8000))
    assert await env.read_at(2, 0x01C) == 0x8000_0101

    # Core reset clears the status bits
    await env.core_reset()
    assert await env.read_at(2, 0x058) == 0x0000_2810
    assert await env.read_at(2, 0x01C) == 0x0000_0101


@cocotb.test()
async def test_link_status(dut):
    env = CfgEnv(dut)
    await env.start()
    for pattern in (0b00001, 0b10110, 0b11111, 0b00000):
        dut.i_link_up.value = pattern
        for bridge in range(NUM_PORTS):
            up = (pattern >> bridge) & 1
            expected = 0
            if up:
                expected = (max_speed(bridge) << 16) | (4 << 20) | (int(bridge != 0) << 29)
            value = await env.read_at(bridge, 0x060)
            assert value == expected, f"links {pattern:05b} bridge {bridge}: {value:#010x}"


@cocotb.test()
async def test_sticky_link_control2(dut):
    env = CfgEnv(dut)
    await env.start()
    for bridge in range(NUM_PORTS):
        await env.write_at(bridge, 0x080, 0x0000_0031 + bridge)
        await env.write_at(bridge, 0x058, 0x0000_2850)
        await env.write_at(bridge, 0x044, 0x3)
    await env.write_at(0, 0x018, 0x0009_0201)

    # The core reset alone keeps Link Control 2
    await env.core_reset()
    for bridge in range(NUM_PORTS):
        assert await env.read_at(bridge, 0x080) == 0x0000_0031 + bridge
        assert await env.read_at(bridge, 0x058) == 0x0000_2810
        assert await env.read_at(bridge, 0x044) == 0x0000_0008
        assert env.bridge(bridge)["d3hot"] == 0
    assert await env.read_at(0, 0x018) == 0

    # Byte enables apply to the sticky fields too
    await env.write_at(1, 0x080, 0xFFFF_FF00, be=0b1110)
    assert await env.read_at(1, 0x080) == 0x0000_0032

    # The block reset clears them
    await env.core_reset(sticky=True)
    for bridge in range(NUM_PORTS):
        assert await env.read_at(bridge, 0x080) == max_speed(bridge)


@cocotb.test()
async def test_counters(dut):
    env = CfgEnv(dut)
    await env.start()
    counts = [dict(malformed=0x100 * b + 1, unsupported=0x100 * b + 2, flush_drop=0x100 * b + 3,
                   flush_ur=0x100 * b + 4) for b in range(NUM_PORTS)]
    counts[4] = dict(malformed=0xFFFF, unsupported=0x8000, flush_drop=0xFFFF, flush_ur=0x0001)
    env.set_counters(counts)
    for bridge in range(NUM_PORTS):
        fields = counts[bridge]
        expected = [fields["malformed"], fields["unsupported"],
                    0 if bridge == 0 else fields["flush_drop"], 0 if bridge == 0 else fields["flush_ur"]]
        for index, offset in enumerate((0x108, 0x10C, 0x110, 0x114)):
            value = await env.read_at(bridge, offset)
            assert value == expected[index], f"bridge {bridge} {offset:#05x}: {value:#x}"

        # Read only
        await env.write_at(bridge, 0x108, 0)
        assert await env.read_at(bridge, 0x108) == fields["malformed"]

    # The counters are read as they stand at the request
    counts[1]["unsupported"] = 0x1234
    env.set_counters(counts)
    assert await env.read_at(1, 0x10C) == 0x1234


@cocotb.test()
async def test_extended_space(dut):
    env = CfgEnv(dut)
    await env.start()
    for offset in (0x118, 0x11C, 0x140, 0x400, 0xFFC):
        await env.write_at(2, offset, 0xFFFF_FFFF)
        assert await env.read_at(2, offset) == 0
    assert await env.read_at(2, 0x100) == 0x0001_000B
    for offset in (0x048, 0x04C, 0x068, 0x06C, 0x070, 0x074, 0x078, 0x084, 0x088, 0x08C, 0x0FC):
        await env.write_at(4, offset, 0xFFFF_FFFF)
        assert await env.read_at(4, offset) == 0


# -----------------------------------------------------------------------------
# Port services fields
# -----------------------------------------------------------------------------
def expected_slot_write(request: dict, hotplug: int) -> dict:
    """Slot write the request must produce in its accept cycle."""
    expected = dict(ctl_wr=0, cap_wr=0, be=0, data=0)
    if not (hotplug and request["write"] and request["type1"] and request["dev"] < NUM_PORTS - 1
            and request["func"] == 0 and request["reg_num"] in (0x19, 0x1A)):
        return expected
    name = "cap_wr" if request["reg_num"] == 0x19 else "ctl_wr"
    expected[name] = 1 << request["dev"]
    expected["be"] = request["first_be"]
    expected["data"] = request["wdata"]
    return expected


async def watch_slot_writes(dut, seen: list):
    """Checks o_slot_wr in every cycle against the request accepted in it."""
    hotplug = int(dut.HOTPLUG_EN.value)
    while True:
        await ReadOnly()
        accepted = int(dut.i_req_valid.value) and int(dut.o_req_ready.value)
        pulse = unpack(SLOT_WR, int(dut.o_slot_wr.value))
        expected = dict(ctl_wr=0, cap_wr=0, be=0, data=0)
        if accepted:
            expected = expected_slot_write(unpack(CFG_REQ, int(dut.i_req.value)), hotplug)
        assert pulse == expected, f"slot write {pulse}, expected {expected}"
        if pulse["ctl_wr"] or pulse["cap_wr"]:
            seen.append(pulse)
        await RisingEdge(dut.i_clk)


@cocotb.test()
async def test_slot_registers(dut):
    """64h reads the constant Slot Capabilities and 68h reads i_slot_ctl of
    its port, on downstream bridges with hot-plug; both read 0 elsewhere."""
    env = CfgEnv(dut)
    await env.start()
    hotplug = int(dut.HOTPLUG_EN.value)
    rng = random.Random(21)
    for _ in range(3):
        values = [rng.randrange(1 << 32) for _ in range(NUM_PORTS - 1)]
        dut.i_slot_ctl.value = sum(value << (32 * index) for index, value in enumerate(values))
        for bridge in range(NUM_PORTS):
            slot = hotplug and bridge != 0
            assert await env.read_at(bridge, 0x064) == (slot_capabilities(bridge) if slot else 0)
            control = await env.read_at(bridge, 0x068)
            assert control == ((values[bridge - 1] & SLOT_CTL_BITS) if slot else 0), \
                f"bridge {bridge} 68h: {control:#010x}"
            status = await env.read_at(bridge, 0x050)
            assert (status >> 24) & 1 == int(slot), "Slot Implemented"

    # Writes reach no register of the bridge itself
    dut.i_slot_ctl.value = 0
    for bridge in range(NUM_PORTS):
        await env.write_at(bridge, 0x064, 0xFFFF_FFFF)
        await env.write_at(bridge, 0x068, 0xFFFF_FFFF)
        assert await env.read_at(bridge, 0x068) == 0
        assert await env.read_at(bridge, 0x064) == (slot_capabilities(bridge) if hotplug and bridge else 0)


@cocotb.test()
async def test_slot_write_pulses(dut):
    """Random accesses around the slot registers: each accepted write to 64h
    or 68h of a downstream bridge gives one pulse with its byte enables and
    data in the accept cycle, and nothing else does."""
    env = CfgEnv(dut)
    await env.start()
    hotplug = int(dut.HOTPLUG_EN.value)
    seen = []
    cocotb.start_soon(watch_slot_writes(dut, seen))
    rng = random.Random(22)
    expected = 0
    sweep = [(reg, dict(type1=1, dev=dev)) for dev in range(NUM_PORTS - 1) for reg in (0x19, 0x1A)]
    for trial in range(120):
        write = trial < len(sweep) or rng.random() < 0.7
        reg = rng.choice((0x19, 0x1A, 0x19, 0x1A, 0x18, 0x1B, 0x01, 0x119, 0x11A))
        target = rng.choice((dict(), dict(func=1), dict(type1=1, dev=0), dict(type1=1, dev=1),
                             dict(type1=1, dev=2), dict(type1=1, dev=3), dict(type1=1, dev=4),
                             dict(type1=1, dev=1, func=3)))
        if trial < len(sweep):
            reg, target = sweep[trial]
        be = rng.randrange(16)
        data = rng.randrange(1 << 32)
        await env.access(write, reg, data, be=be, bus=2, ready_delay=rng.randrange(3), **target)
        request = dict(type1=target.get("type1", 0), dev=target.get("dev", 0), func=target.get("func", 0),
                       reg_num=reg, write=int(write), first_be=be, wdata=data)
        pulse = expected_slot_write(request, hotplug)
        if pulse["ctl_wr"] or pulse["cap_wr"]:
            expected += 1
    await RisingEdge(dut.i_clk)
    assert len(seen) == expected, f"{len(seen)} slot writes seen, {expected} expected"
    if hotplug:
        assert expected > 10, "too few slot writes drawn"
        for k in range(NUM_PORTS - 1):
            assert any(p["ctl_wr"] == 1 << k for p in seen), f"no 68h write of bridge {k + 1}"
            assert any(p["cap_wr"] == 1 << k for p in seen), f"no 64h write of bridge {k + 1}"


@cocotb.test()
async def test_interrupt_fields(dut):
    """Interrupt Pin, Line, Disable and Status exist on the downstream
    bridges when both hot-plug and INTx are built, and read 0 elsewhere."""
    env = CfgEnv(dut)
    await env.start()
    hotplug, intx = int(dut.HOTPLUG_EN.value), int(dut.INTX_EN.value)
    for bridge in range(NUM_PORTS):
        own = has_interrupt(bridge, hotplug, intx)
        assert await env.read_at(bridge, 0x03C) == (0x100 if own else 0), f"bridge {bridge} pin"
        await env.write_at(bridge, 0x03C, 0x0000_FF5A)
        assert await env.read_at(bridge, 0x03C) == (0x15A if own else 0), f"bridge {bridge} line"
        await env.write_at(bridge, 0x03C, 0x0000_00C3, be=0b0010)
        assert await env.read_at(bridge, 0x03C) == (0x15A if own else 0), "line written without its enable"

        # Interrupt Disable drives o_int_disable of its own port
        await env.write_at(bridge, 0x004, 0x0000_0400)
        await ReadOnly()
        assert int(dut.o_int_disable.value) == ((1 << (bridge - 1)) if own else 0), \
            f"bridge {bridge}: int_disable {int(dut.o_int_disable.value):#x}"
        await RisingEdge(dut.i_clk)
        assert await env.read_at(bridge, 0x004) == (0x0010_0400 if own else 0x0010_0000)
        await env.write_at(bridge, 0x004, 0x0000_0000, be=0b0010)
        await ReadOnly()
        assert int(dut.o_int_disable.value) == 0
        await RisingEdge(dut.i_clk)

    # Interrupt Status follows the pending input of each port
    for pattern in (0b0001, 0b1010, 0b1111, 0b0000):
        dut.i_int_pending.value = pattern
        for bridge in range(NUM_PORTS):
            pending = bridge != 0 and (pattern >> (bridge - 1)) & 1
            status = await env.read_at(bridge, 0x004)
            expected = 0x0010_0000 | ((1 << 19) if pending and has_interrupt(bridge, hotplug, intx) else 0)
            assert status == expected, f"pending {pattern:04b} bridge {bridge}: {status:#010x}"

    # Interrupt Disable and Line are core-reset registers
    for bridge in range(1, NUM_PORTS):
        await env.write_at(bridge, 0x004, 0x0000_0400)
        await env.write_at(bridge, 0x03C, 0x0000_0077)
    await env.core_reset()
    await ReadOnly()
    assert int(dut.o_int_disable.value) == 0
    await RisingEdge(dut.i_clk)
    for bridge in range(1, NUM_PORTS):
        assert await env.read_at(bridge, 0x03C) == (0x100 if has_interrupt(bridge, hotplug, intx) else 0)


@cocotb.test()
async def test_captured_slot_power(dut):
    """Device Capabilities bits 27:18 of the upstream bridge read the captured
    slot power limit; the downstream bridges read 0 there."""
    env = CfgEnv(dut)
    await env.start()
    for power in (0x019, 0x3FF, 0x2A5, 0x000):
        dut.i_captured_power.value = power
        assert await env.read_at(0, 0x054) == 0x0000_8022 | (power << 18)
        for bridge in range(1, NUM_PORTS):
            assert await env.read_at(bridge, 0x054) == 0x0000_8022
        await env.write_at(0, 0x054, 0)
        assert await env.read_at(0, 0x054) == 0x0000_8022 | (power << 18)
