# =============================================================================
# err_cases.py : csw_err local writer smoke tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit_run import CPL_GEN, DESC, LINK, pack, unpack

SRC_LOCAL = 5
CLS_CPL = 2
WAIT_CYCLES = 200                                # cycle watchdog of every handshake


def expected_cell(cpl: dict) -> bytes:
    """Completion TLP bytes in link order, as the base specification lays them out."""
    fmt = 0b010 if cpl["with_data"] else 0b000
    attr = cpl["attr"]
    dw0 = (fmt << 29) | (0b01010 << 24) | (cpl["tc"] << 20) | ((attr >> 2) << 18) \
        | ((attr & 3) << 12) | (1 if cpl["with_data"] else 0)
    dw1 = (cpl["cpl_id"] << 16) | (cpl["status"] << 13) | cpl["byte_count"]
    dw2 = (cpl["req_id"] << 16) | (cpl["tag"] << 8) | cpl["lower_addr"]
    tlp = b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, dw2))
    if cpl["with_data"]:
        tlp += cpl["data"].to_bytes(4, "little")
    return tlp


@cocotb.test()
async def test_write_then_enqueue(dut):
    cocotb.start_soon(Clock(dut.i_clk, 1666, unit="ps").start())
    rng = random.Random(5)
    dut.i_rst_n.value = 0
    for name in ("i_cpl_valid", "i_cpl", "i_pre_cell", "i_pre_valid", "i_wr_gnt", "i_disc_ready",
                 "i_enq_ready", "i_egr_ret_valid", "i_egr_ret_src", "i_egr_ret_data",
                 "i_ing_evt", "i_free_count", "i_link_up", "i_sticky_rst_n", "i_ur_valid",
                 "i_ur", "i_drop_valid", "i_drop_cls", "i_egr_idle", "i_port_empty",
                 "i_ing_busy", "i_ing_route_up", "i_rx_idle", "i_err_cfg"):
        getattr(dut, name).value = 0
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_link_enable.value) == 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_sticky_rst_n.value = 1
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_link_enable.value) == 0b11111

    for trial in range(40):
        with_data = rng.randrange(2)
        cpl = dict(head_cell=rng.randrange(1024), port=rng.randrange(5), cpl_id=rng.randrange(1 << 16),
                   status=rng.choice((0, 1)), with_data=with_data,
                   data=rng.randrange(1 << 32) if with_data else 0,
                   byte_count=4 if with_data else 0, lower_addr=0, req_id=rng.randrange(1 << 16),
                   tag=rng.randrange(256), tc=rng.randrange(8), attr=rng.randrange(8),
                   ret_src=rng.randrange(5), ret_cls=1, ret_data=rng.randrange(2))
        await RisingEdge(dut.i_clk)
        dut.i_cpl.value = pack(CPL_GEN, cpl)
        dut.i_cpl_valid.value = 1
        for _ in range(WAIT_CYCLES):
            await ReadOnly()
            taken = int(dut.o_cpl_ready.value)
            await RisingEdge(dut.i_clk)
            if taken:
                break
        assert taken, f"completion not taken in {WAIT_CYCLES} cycles"
        dut.i_cpl_valid.value = 0

        # Write request held until a late grant, no enqueue before it
        gnt_delay = rng.randrange(4)
        for _ in range(gnt_delay):
            await ReadOnly()
            assert int(dut.o_wr_req.value) and not int(dut.o_enq_valid.value)
            await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_wr_req.value)
        assert int(dut.o_wr_cell.value) == cpl["head_cell"]
        assert int(dut.o_wr_pop.value) == 0
        link = unpack(LINK, int(dut.o_wr_link.value))
        assert link == dict(next0=0, next1=0, last=1, dw_count=4 if with_data else 3)
        cell = int(dut.o_wr_data.value).to_bytes(32, "little")
        tlp = expected_cell(cpl)
        assert cell[:len(tlp)] == tlp, f"trial {trial}: cell {cell.hex()} expected {tlp.hex()}"
        assert cell[len(tlp):] == bytes(32 - len(tlp))
        await RisingEdge(dut.i_clk)
        dut.i_wr_gnt.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_wr_gnt.value = 0

        enq_delay = rng.randrange(3)
        for _ in range(enq_delay):
            await ReadOnly()
            assert int(dut.o_enq_valid.value) and not int(dut.o_wr_req.value)
            await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_enq_valid.value)
        assert int(dut.o_enq_port.value) == cpl["port"]
        assert int(dut.o_enq_cls.value) == CLS_CPL
        desc = unpack(DESC, int(dut.o_enq_desc.value))
        assert desc == dict(cell0=cpl["head_cell"], cell1=0, dwords=4 if with_data else 3,
                            tx_data=with_data, ro=(cpl["attr"] >> 1) & 1, stamp_src=SRC_LOCAL,
                            stamp=0, ret_src=cpl["ret_src"], ret_cls=1, ret_data=cpl["ret_data"])
        await RisingEdge(dut.i_clk)
        dut.i_enq_ready.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_enq_ready.value = 0
        await ReadOnly()
        assert not int(dut.o_enq_valid.value) and not int(dut.o_disc_valid.value)
