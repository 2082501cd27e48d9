# =============================================================================
# fc_cases.py : csw_fc smoke tests
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit_run import field

# -----------------------------------------------------------------------------
# Figures from the specification
# -----------------------------------------------------------------------------
PORTS   = 5
P, NP, CPL = 0, 1, 2
HDR_W   = 8
DATA_W  = 12
POOL    = 209
INIT    = {0: {P: (29, 464), NP: (4, 2), CPL: (17, 544)}}
for port in range(1, PORTS):
    INIT[port] = {P: (1, 32), NP: (4, 2), CPL: (1, 32)}


def reserve(hdr: int, data: int) -> int:
    return hdr + (data + min(hdr, data)) // 2


def cap(port: int) -> int:
    return 300 if port == 0 else 160


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class FcEnv:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cr = {p: {c: [0, 0] for c in (P, NP, CPL)} for p in range(PORTS)}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 1666, unit="ps").start())
        self.idle()
        self.dut.i_rst_n.value = 0
        self.dut.i_link_up.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def idle(self):
        for name in ("i_upd_ack", "i_ing_ret_valid", "i_ing_ret_cls", "i_ing_ret_data",
                     "i_egr_ret_valid", "i_egr_ret_src", "i_egr_ret_cls", "i_egr_ret_data",
                     "i_pfc_valid", "i_pfc_init", "i_pfc_cls", "i_pfc_hdr", "i_pfc_data",
                     "i_tx_cons_valid", "i_tx_cons_cls", "i_tx_cons_data"):
            getattr(self.dut, name).value = 0
        self.drive_cr()

    def drive_cr(self):
        hdr = 0
        data = 0
        for p in range(PORTS):
            for c in (P, NP, CPL):
                hdr |= self.cr[p][c][0] << ((p * 3 + c) * HDR_W)
                data |= self.cr[p][c][1] << ((p * 3 + c) * DATA_W)
        self.dut.i_cr_hdr.value = hdr
        self.dut.i_cr_data.value = data

    async def step(self):
        """Finish this cycle; inputs written after the return belong to the next."""
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.idle()

    def cl(self, port: int, cls: int) -> tuple[int, int]:
        return (field(int(self.dut.o_cl_hdr.value), port * 3 + cls, HDR_W),
                field(int(self.dut.o_cl_data.value), port * 3 + cls, DATA_W))

    def upd_req(self, port: int, cls: int) -> int:
        return (int(self.dut.o_upd_req.value) >> (port * 3 + cls)) & 1

    def avail(self, port: int, cls: int) -> tuple[int, int, int, int]:
        index = port * 3 + cls
        return ((int(self.dut.o_tx_hdr_inf.value) >> index) & 1,
                field(int(self.dut.o_tx_hdr_avail.value), index, HDR_W),
                (int(self.dut.o_tx_data_inf.value) >> index) & 1,
                field(int(self.dut.o_tx_data_avail.value), index, DATA_W))


async def settle(env: FcEnv, cycles: int):
    for _ in range(cycles):
        await env.step()


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_initial_advertisement(dut):
    env = FcEnv(dut)
    await env.start()
    await settle(env, 3)
    await ReadOnly()
    for p in range(PORTS):
        for c in (P, NP, CPL):
            assert env.cl(p, c) == INIT[p][c], f"port {p} class {c}: {env.cl(p, c)}"
            assert env.upd_req(p, c) == 0
            assert env.avail(p, c) == (0, 0, 0, 0)


@cocotb.test()
async def test_returns_and_update_spacing(dut):
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)

    # Partner spends port 2's whole non-posted window, then all of it returns in one cycle
    env.cr[2][NP] = [4, 2]
    env.drive_cr()
    await env.step()
    dut.i_ing_ret_valid.value = 1 << 2
    dut.i_ing_ret_cls.value = NP << 4
    dut.i_ing_ret_data.value = 1 << 18
    dut.i_egr_ret_valid.value = 0b11001
    dut.i_egr_ret_src.value = (2 << 0) | (5 << 3) | (2 << 9) | (2 << 12)
    dut.i_egr_ret_cls.value = (NP << 0) | (CPL << 2) | (NP << 6) | (NP << 8)
    dut.i_egr_ret_data.value = 1 << 0
    await settle(env, 3)
    await ReadOnly()
    assert env.cl(2, NP) == (8, 4), f"summed returns: {env.cl(2, NP)}"
    assert env.cl(2, CPL) == INIT[2][CPL], "a local return reached a port"

    # Request rises and holds until the acknowledge
    for _ in range(4):
        await env.step()
        await ReadOnly()
        if env.upd_req(2, NP):
            break
    assert env.upd_req(2, NP), "no UpdateFC request after the limit grew"
    await settle(env, 5)
    await ReadOnly()
    assert env.upd_req(2, NP), "request dropped before the acknowledge"
    await env.step()
    dut.i_upd_ack.value = 1 << (2 * 3 + NP)
    ack_cycle = env.cycle

    # Another return right after the acknowledge waits out the spacing
    await env.step()
    env.cr[2][NP] = [5, 2]
    env.drive_cr()
    await env.step()
    dut.i_ing_ret_valid.value = 1 << 2
    dut.i_ing_ret_cls.value = NP << 4
    rise = None
    for _ in range(40):
        await env.step()
        await ReadOnly()
        if env.upd_req(2, NP):
            rise = env.cycle
            break
    assert rise is not None, "no request after the second return"
    assert rise - ack_cycle >= 17, f"request {rise - ack_cycle} cycles after the acknowledge"
    assert env.cl(2, NP) == (9, 4)


async def consume_everything(env: FcEnv, classes: list[tuple[int, int]], cycles: int):
    """Partner spends every credit it is given, and no TLP leaves the switch."""
    for _ in range(cycles):
        await ReadOnly()
        for p, c in classes:
            env.cr[p][c] = list(env.cl(p, c))
        await RisingEdge(env.dut.i_clk)
        env.cycle += 1
        env.idle()


@cocotb.test()
async def test_growth_to_cap(dut):
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)
    await consume_everything(env, [(1, P)], 200)
    await ReadOnly()
    hdr, data = env.cl(1, P)
    assert (hdr, data) == (9, 288), f"grown window {hdr}/{data}"
    assert reserve(hdr, data) <= cap(1) < reserve(hdr + 1, data + 32)
    assert env.cl(1, CPL) == INIT[1][CPL], "an idle class grew"


@cocotb.test()
async def test_growth_pool_limit(dut):
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)
    classes = [(p, c) for p in range(PORTS) for c in (P, CPL)]
    await consume_everything(env, classes, 600)
    await ReadOnly()

    used = 0
    for p, c in classes:
        hdr, data = env.cl(p, c)
        floor = reserve(*INIT[p][c])
        assert reserve(hdr, data) <= cap(p), f"port {p} class {c} beyond its cap"
        used += reserve(hdr, data) - floor
    assert used <= POOL, f"pool overdrawn: {used} cells"
    for p, c in classes:
        hdr, data = env.cl(p, c)
        step = reserve(hdr + 1, data + 32) - reserve(hdr, data)
        assert reserve(hdr + 1, data + 32) > cap(p) or used + step > POOL, \
            f"port {p} class {c} could still grow ({used} cells used)"
    for p in range(PORTS):
        assert env.cl(p, NP) == INIT[p][NP], "non-posted grew"
    dut._log.info("pool cells used by growth: %d of %d", used, POOL)


@cocotb.test()
async def test_partner_credits(dut):
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = 1 << 3
    await settle(env, 2)

    async def pfc(init, cls, hdr, data):
        dut.i_pfc_valid.value = 1 << 3
        dut.i_pfc_init.value = init << 3
        dut.i_pfc_cls.value = cls << 6
        dut.i_pfc_hdr.value = hdr << 24
        dut.i_pfc_data.value = data << 36
        await env.step()

    await pfc(1, P, 0, 100)
    await pfc(1, NP, 4, 0)
    await pfc(1, CPL, 10, 200)
    await ReadOnly()
    assert env.avail(3, P) == (1, 0, 0, 100)
    assert env.avail(3, NP)[0:3] == (0, 4, 1)
    assert env.avail(3, CPL) == (0, 10, 0, 200)

    # Consumption shows in the next cycle
    await env.step()
    dut.i_tx_cons_valid.value = 1 << 3
    dut.i_tx_cons_cls.value = P << 6
    dut.i_tx_cons_data.value = 10 << 18
    await env.step()
    await ReadOnly()
    assert env.avail(3, P)[2:] == (0, 90)

    # UpdateFC of a finite counter, infinite header unchanged
    await env.step()
    await pfc(0, P, 5, 150)
    await ReadOnly()
    assert env.avail(3, P)[0] == 1 and env.avail(3, P)[2:] == (0, 140)

    # UpdateFC and consumption of one class in one cycle
    await env.step()
    dut.i_tx_cons_valid.value = 1 << 3
    dut.i_tx_cons_cls.value = CPL << 6
    dut.i_tx_cons_data.value = 8 << 18
    await pfc(0, CPL, 12, 260)
    await ReadOnly()
    assert env.avail(3, CPL) == (0, 11, 0, 252)

    # Link-down clears everything
    await env.step()
    dut.i_link_up.value = 0
    await settle(env, 2)
    await ReadOnly()
    for c in (P, NP, CPL):
        assert env.avail(3, c) == (0, 0, 0, 0)


@cocotb.test()
async def test_periodic_refresh(dut):
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = 1
    seen = set()
    for _ in range(18_010):
        await env.step()
        await ReadOnly()
        for c in (P, NP, CPL):
            if env.upd_req(0, c):
                seen.add(c)
        if len(seen) == 3:
            break
    assert seen == {P, NP, CPL}, f"refresh reached only {sorted(seen)}"
    assert env.cycle > 17_000, f"refresh came early, cycle {env.cycle}"
    await env.step()
    dut.i_link_up.value = 1
    dut.i_upd_ack.value = 0b111
    await settle(env, 2)
    await ReadOnly()
    assert all(env.upd_req(0, c) == 0 for c in (P, NP, CPL))


# -----------------------------------------------------------------------------
# UpdateFC timing after link-up
# -----------------------------------------------------------------------------
async def return_to_request(env: FcEnv, port: int, cls: int) -> int:
    """Partner spends one header and it returns in this cycle; cycles to o_upd_req."""
    dut = env.dut
    env.cr[port][cls][0] += 1
    env.drive_cr()
    dut.i_ing_ret_valid.value = 1 << port
    dut.i_ing_ret_cls.value = cls << (2 * port)
    start = env.cycle
    for _ in range(40):
        await env.step()
        await ReadOnly()
        if env.upd_req(port, cls):
            return env.cycle - start
    raise AssertionError(f"port {port} class {cls}: no UpdateFC request after a return")


async def acknowledge(env: FcEnv, port: int, cls: int):
    await env.step()
    env.dut.i_upd_ack.value = 1 << (port * 3 + cls)
    await env.step()
    await ReadOnly()
    assert env.upd_req(port, cls) == 0, "request held after its acknowledge"


@cocotb.test()
async def test_first_update_after_link_up(dut):
    env = FcEnv(dut)
    await env.start()
    port, cls = 2, NP
    dut.i_link_up.value = 1 << port
    await settle(env, 4)

    # Reference distance, long after an acknowledge
    await return_to_request(env, port, cls)
    await acknowledge(env, port, cls)
    await settle(env, 40)
    steady = await return_to_request(env, port, cls)
    await acknowledge(env, port, cls)
    assert env.cl(port, cls)[0] == INIT[port][cls][0] + 2

    # Returns in the first cycles of a new link
    for offset in range(4):
        await env.step()
        dut.i_link_up.value = 0
        env.cr[port][cls] = [0, 0]
        await settle(env, 3)
        dut.i_link_up.value = 1 << port
        await settle(env, offset)
        distance = await return_to_request(env, port, cls)
        assert distance == steady, \
            f"return {offset} cycles after link-up: request after {distance} cycles, " \
            f"{steady} long after an acknowledge"
        assert env.cl(port, cls)[0] == INIT[port][cls][0] + 1
        await acknowledge(env, port, cls)
    dut._log.info("return to UpdateFC request: %d cycles", steady)
