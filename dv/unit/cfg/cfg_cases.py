# =============================================================================
# cfg_cases.py : csw_cfg smoke tests
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit_run import BRIDGE_CFG, BRIDGE_CFG_BITS, CFG_REQ, CPL_GEN, pack, unpack

CPL_SC = 0
CPL_UR = 1
CLS_NP = 1
WAIT_CYCLES = 200                                # cycle watchdog of every handshake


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
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.dut.i_sticky_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    def bridge(self, index: int) -> dict:
        word = int(self.dut.o_bridge_cfg.value) >> (index * BRIDGE_CFG_BITS)
        return unpack(BRIDGE_CFG, word & ((1 << BRIDGE_CFG_BITS) - 1))

    async def access(self, write: bool, reg: int, data: int = 0, be: int = 0xF, type1: int = 0,
                     bus: int = 0, dev: int = 0, func: int = 0, ready_delay: int = 0,
                     check_visible=None) -> dict:
        self.tag = (self.tag + 1) & 0xFF
        request = dict(head_cell=0x155 + self.tag, type1=type1, bus=bus, dev=dev, func=func,
                       reg_num=reg, first_be=be, write=int(write), wdata=data,
                       req_id=0x0100, tag=self.tag, tc=0, attr=0b010, req_data=1 if write else 0)
        self.dut.i_req.value = pack(CFG_REQ, request)
        self.dut.i_req_valid.value = 1
        for _ in range(WAIT_CYCLES):
            await ReadOnly()
            accepted = int(self.dut.o_req_ready.value)
            await RisingEdge(self.dut.i_clk)
            if accepted:
                break
        assert accepted, f"request not accepted in {WAIT_CYCLES} cycles"
        self.dut.i_req_valid.value = 0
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
    assert await env.read(0x0F) == int(dut.INTX_EN.value) << 8
    assert await env.read(0x00, type1=1, dev=3) == 0x0002_0000
    assert await env.read(0x40) == 0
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
    assert await env.read(0x01, type1=1, dev=1) == 0x0000_0547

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
    assert cfg["mps"] == 0b010 and cfg["d3hot"] == 0

    # Read-only registers ignore writes
    await env.access(True, 0x02, 0xFFFF_FFFF, type1=1, dev=1)
    assert await env.read(0x02, type1=1, dev=1) == 0x0604_0000
    assert env.bridge(1)["mem_en"] == 0


@cocotb.test()
async def test_secondary_bus_reset(dut):
    env = CfgEnv(dut)
    await env.start()
    await env.access(True, 0x0F, 0x0043_00AA, type1=1, dev=3)
    assert await env.read(0x0F, type1=1, dev=3) == 0x0043_00AA | (int(dut.INTX_EN.value) << 8)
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
