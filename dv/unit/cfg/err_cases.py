# =============================================================================
# err_cases.py : csw_err local writer and flush sequence tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from unit_run import CPL_GEN, DESC, LINK, pack, unpack

SRC_LOCAL = 5
CLS_P = 0
CLS_NP = 1
CLS_CPL = 2
PORTS = 5
CPL_UR = 1
LOCAL_CELLS = 8
WAIT_CYCLES = 200                                # cycle watchdog of every handshake

UR_REQ = [("head_cell", 10), ("ret_src", 3), ("ret_cls", 2), ("ret_data", 6), ("req_id", 16),
          ("tag", 8), ("tc", 3), ("attr", 3)]
ERR_CFG = [("bdf", 16), ("serr_en", 1), ("parity_resp", 1), ("bc_serr_en", 1),
           ("bc_parity_resp", 1), ("cor_rep_en", 1), ("nonfatal_rep_en", 1), ("fatal_rep_en", 1),
           ("ur_rep_en", 1), ("link_disable", 1)]
MSG_GEN = [("port", 3), ("routing", 3), ("code", 8), ("req_id", 16), ("with_data", 1), ("data", 32)]
ING_EVT = [("malformed", 1), ("overflow", 1), ("ur_np", 1), ("ur_posted", 1), ("cpl_drop", 1),
           ("poisoned", 1), ("poisoned_cpl", 1), ("sys_err_rx", 1)]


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
                 "i_ing_evt", "i_free_count", "i_link_up", "i_link_live", "i_sticky_rst_n", "i_ur_valid",
                 "i_ur", "i_drop_valid", "i_drop_cls", "i_egr_idle", "i_port_empty",
                 "i_ing_busy", "i_ing_route_up", "i_rx_idle", "i_err_cfg", "i_cfg_ur",
                 "i_svc_msg_valid", "i_svc_msg"):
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
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_wr_req.value):
                break
            assert not int(dut.o_cpl_ready.value), "completion released before its write"
        assert int(dut.o_wr_req.value), f"completion not taken in {WAIT_CYCLES} cycles"

        # Write request held until a late grant, no enqueue before it, and the
        # completion held by its source until the enqueue
        gnt_delay = rng.randrange(4)
        for _ in range(gnt_delay):
            assert int(dut.o_wr_req.value) and not int(dut.o_enq_valid.value)
            assert not int(dut.o_cpl_ready.value)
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
            assert not int(dut.o_cpl_ready.value)
            await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_enq_valid.value)
        assert not int(dut.o_cpl_ready.value)
        assert int(dut.o_enq_port.value) == cpl["port"]
        assert int(dut.o_enq_cls.value) == CLS_CPL
        desc = unpack(DESC, int(dut.o_enq_desc.value))
        assert desc == dict(cell0=cpl["head_cell"], cell1=0, dwords=4 if with_data else 3,
                            tx_data=with_data, ro=(cpl["attr"] >> 1) & 1, stamp_src=SRC_LOCAL,
                            stamp=0, ret_src=cpl["ret_src"], ret_cls=1, ret_data=cpl["ret_data"])
        await RisingEdge(dut.i_clk)
        dut.i_enq_ready.value = 1
        await ReadOnly()
        assert int(dut.o_cpl_ready.value), "completion not released at its enqueue"
        await RisingEdge(dut.i_clk)
        dut.i_enq_ready.value = 0
        dut.i_cpl_valid.value = 0
        await ReadOnly()
        assert not int(dut.o_enq_valid.value) and not int(dut.o_disc_valid.value)


# -----------------------------------------------------------------------------
# Environment for the flush and the writer
# -----------------------------------------------------------------------------
def ur_completion(ur: dict, cpl_id: int) -> dict:
    return dict(head_cell=ur["head_cell"], port=ur["ret_src"], cpl_id=cpl_id, status=CPL_UR,
                with_data=0, data=0, byte_count=0, lower_addr=0, req_id=ur["req_id"], tag=ur["tag"],
                tc=ur["tc"], attr=ur["attr"], ret_src=ur["ret_src"], ret_cls=ur["ret_cls"],
                ret_data=ur["ret_data"])


def expected_msg(routing: int, code: int, req_id: int) -> bytes:
    dw0 = (0b001 << 29) | (0b10 << 27) | (routing << 24)
    dw1 = (req_id << 16) | code
    return b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, 0, 0))


class ErrEnv:
    """Drives csw_err with every flush condition met and a store and queue that
    grant writes and take enqueues after random delays; records each write at
    its grant and each enqueue at its handshake."""

    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed)
        # Bridge 0 on bus 1, the downstream bridges on the internal bus 2
        self.err_cfg = [dict(bdf=0x0100)] + [dict(bdf=0x0200 | ((p - 1) << 3)) for p in range(1, PORTS)]
        self.writes = []
        self.enqueues = []
        self.restarts = []
        self.flush_ur = []
        self.cycle = 0
        self.next_cell = 100
        self.departures = []
        self.max_delay = 3
        self.block_writes = False
        self.stale = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 1666, unit="ps").start())
        dut.i_rst_n.value = 0
        dut.i_sticky_rst_n.value = 0
        for name in ("i_cpl_valid", "i_cpl", "i_wr_gnt", "i_disc_ready", "i_enq_ready",
                     "i_egr_ret_valid", "i_egr_ret_src", "i_egr_ret_data", "i_ing_evt", "i_free_count",
                     "i_ur_valid", "i_ur", "i_drop_valid", "i_drop_cls", "i_ing_busy",
                     "i_ing_route_up", "i_cfg_ur", "i_svc_msg_valid", "i_svc_msg"):
            getattr(dut, name).value = 0
        # Vectors written bit by bit are kept here, because a write is not
        # seen by a read in the same time step
        self.shadow = dict(i_link_up=(1 << PORTS) - 1, i_egr_idle=(1 << PORTS) - 1,
                           i_port_empty=(1 << PORTS) - 1, i_rx_idle=(1 << PORTS) - 1,
                           i_ing_busy=0, i_ing_route_up=0, i_ur_valid=0, i_ur=0)
        for name, value in self.shadow.items():
            getattr(dut, name).value = value
        self.drive_cfg()
        self.drive_pre()
        dut.i_link_live.value = 0
        cocotb.start_soon(self._live())
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_sticky_rst_n.value = 1
        cocotb.start_soon(self._store())
        cocotb.start_soon(self._monitor())
        await self.cycles(2)

    async def _live(self):
        """The live link of csw_rst: link_up and link_enable high and the link
        not stale. A stale port stays stale until its link_up is low."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            link_up = self.shadow["i_link_up"]
            dut.i_link_live.value = link_up & int(dut.o_link_enable.value) & ~self.stale
            self.stale &= link_up

    def drive_cfg(self):
        word = 0
        for p in reversed(range(PORTS)):
            word = (word << 25) | pack(ERR_CFG, self.err_cfg[p])
        self.dut.i_err_cfg.value = word

    def drive_pre(self):
        cells = [self.next_cell, self.next_cell + 1, self.next_cell + 2]
        self.dut.i_pre_cell.value = (cells[2] << 20) | (cells[1] << 10) | cells[0]
        self.dut.i_pre_valid.value = 1

    def set_bit(self, name: str, index: int, value: int):
        word = self.shadow[name]
        self.shadow[name] = (word | (1 << index)) if value else (word & ~(1 << index))
        getattr(self.dut, name).value = self.shadow[name]

    def bit(self, name: str, index: int) -> int:
        return (int(getattr(self.dut, name).value) >> index) & 1

    async def cycles(self, count: int):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def _store(self):
        """Write grants and enqueue readies after random delays, and egress
        departures of local cells some cycles after their enqueue."""
        dut = self.dut
        wr_wait = enq_wait = None
        while True:
            await ReadOnly()
            # A request granted in this cycle is gone in the next
            wr_req = int(dut.o_wr_req.value) and not int(dut.i_wr_gnt.value)
            enq_valid = int(dut.o_enq_valid.value) and not int(dut.i_enq_ready.value)
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if wr_req and wr_wait is None:
                wr_wait = self.rng.randrange(self.max_delay + 1)
            if enq_valid and enq_wait is None:
                enq_wait = self.rng.randrange(self.max_delay + 1)
            dut.i_wr_gnt.value = int(wr_req and wr_wait == 0 and not self.block_writes)
            dut.i_enq_ready.value = int(enq_valid and enq_wait == 0)
            if wr_wait is not None and not self.block_writes:
                wr_wait = None if wr_wait == 0 else wr_wait - 1
            if enq_wait is not None:
                enq_wait = None if enq_wait == 0 else enq_wait - 1
            due = [item for item in self.departures if item <= self.cycle]
            self.departures = [item for item in self.departures if item > self.cycle]
            dut.i_egr_ret_valid.value = (1 << len(due)) - 1 if due else 0
            dut.i_egr_ret_src.value = sum(SRC_LOCAL << (3 * e) for e in range(len(due)))
            dut.i_egr_ret_data.value = sum(1 << (6 * e) for e in range(len(due)))

    async def _monitor(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if int(dut.o_wr_req.value) and int(dut.i_wr_gnt.value):
                pop = int(dut.o_wr_pop.value)
                cell = int(dut.o_wr_cell.value)
                if pop:
                    assert cell == self.next_cell, "popped cell is not the first preallocated"
                self.writes.append(dict(cell=cell, pop=pop, data=int(dut.o_wr_data.value).to_bytes(32, "little"),
                                        link=unpack(LINK, int(dut.o_wr_link.value)), cycle=self.cycle))
            if int(dut.o_enq_valid.value) and int(dut.i_enq_ready.value):
                self.enqueues.append(dict(port=int(dut.o_enq_port.value), cls=int(dut.o_enq_cls.value),
                                          desc=unpack(DESC, int(dut.o_enq_desc.value)), cycle=self.cycle))
            restart = int(dut.o_fc_restart.value)
            for p in range(PORTS):
                if (restart >> p) & 1:
                    self.restarts.append((p, self.cycle))
            flush_ur = int(dut.u_writer.o_flush_ur.value)
            for p in range(PORTS):
                if (flush_ur >> p) & 1:
                    self.flush_ur.append(p)
            pop_now = int(dut.o_wr_pop.value) and int(dut.i_wr_gnt.value)
            await RisingEdge(dut.i_clk)
            if pop_now:
                self.next_cell += 1
                self.drive_pre()

    async def offer_ur(self, port: int, ur: dict):
        """One UR handoff from egress port, held until taken."""
        dut = self.dut
        mask = ((1 << 51) - 1) << (51 * port)
        self.shadow["i_ur"] = (self.shadow["i_ur"] & ~mask) | (pack(UR_REQ, ur) << (51 * port))
        dut.i_ur.value = self.shadow["i_ur"]
        self.set_bit("i_ur_valid", port, 1)
        for _ in range(5 * WAIT_CYCLES):
            await ReadOnly()
            taken = self.bit("o_ur_ready", port)
            await RisingEdge(dut.i_clk)
            if taken:
                break
        assert taken, f"UR of port {port} not taken"
        self.set_bit("i_ur_valid", port, 0)

    async def offer_cpl(self, cpl: dict):
        dut = self.dut
        dut.i_cpl.value = pack(CPL_GEN, cpl)
        dut.i_cpl_valid.value = 1
        for _ in range(5 * WAIT_CYCLES):
            await ReadOnly()
            taken = int(dut.o_cpl_ready.value)
            await RisingEdge(dut.i_clk)
            if taken:
                break
        assert taken, "completion not taken"
        dut.i_cpl_valid.value = 0

    async def link_down(self, port: int):
        await RisingEdge(self.dut.i_clk)
        self.set_bit("i_link_up", port, 0)
        await self.cycles(2)
        await ReadOnly()
        assert self.bit("o_flush", port), f"port {port} not flushing after link-down"
        assert not self.bit("o_link_enable", port), f"port {port} enabled while flushing"
        await RisingEdge(self.dut.i_clk)


def random_ur(rng: random.Random, port: int) -> dict:
    return dict(head_cell=rng.randrange(1024), ret_src=rng.choice([p for p in range(PORTS) if p != port]),
                ret_cls=CLS_NP, ret_data=rng.randrange(3), req_id=rng.randrange(1 << 16),
                tag=rng.randrange(256), tc=rng.randrange(8), attr=rng.randrange(8))


def random_cpl(rng: random.Random) -> dict:
    with_data = rng.randrange(2)
    return dict(head_cell=rng.randrange(1024), port=0, cpl_id=rng.randrange(1 << 16),
                status=rng.choice((0, 1)), with_data=with_data,
                data=rng.randrange(1 << 32) if with_data else 0, byte_count=4 if with_data else 0,
                lower_addr=0, req_id=rng.randrange(1 << 16), tag=rng.randrange(256), tc=rng.randrange(8),
                attr=rng.randrange(8), ret_src=0, ret_cls=CLS_NP, ret_data=rng.randrange(2))


def check_completion(env: ErrEnv, cpl: dict, stamp_src: int, ro: int):
    """The completion was written into its own cell and then enqueued once."""
    writes = [w for w in env.writes if w["cell"] == cpl["head_cell"] and not w["pop"]]
    assert len(writes) == 1, f"cell {cpl['head_cell']} written {len(writes)} times"
    tlp = expected_cell(cpl)
    cell = writes[0]["data"]
    assert cell[:len(tlp)] == tlp and cell[len(tlp):] == bytes(32 - len(tlp)), \
        f"cell {cpl['head_cell']}: {cell.hex()} expected {tlp.hex()}"
    assert writes[0]["link"] == dict(next0=0, next1=0, last=1, dw_count=len(tlp) // 4)
    enqs = [e for e in env.enqueues if e["desc"]["cell0"] == cpl["head_cell"] and e["cls"] == CLS_CPL]
    assert len(enqs) == 1, f"cell {cpl['head_cell']} enqueued {len(enqs)} times"
    assert enqs[0]["cycle"] > writes[0]["cycle"], "enqueued before its write was granted"
    assert enqs[0]["port"] == cpl["port"]
    assert enqs[0]["desc"] == dict(cell0=cpl["head_cell"], cell1=0, dwords=len(tlp) // 4,
                                   tx_data=cpl["with_data"], ro=ro, stamp_src=stamp_src, stamp=0,
                                   ret_src=cpl["ret_src"], ret_cls=cpl["ret_cls"],
                                   ret_data=cpl["ret_data"])


# -----------------------------------------------------------------------------
# Flush sequence
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_flush_sequence(dut):
    """Link-down of port 3: flush, no UR before the ingress was idle, the UR
    completion written in place, no restart while any end condition is
    false, then one restart and the link enabled again."""
    env = ErrEnv(dut, 11)
    await env.start()
    port = 3
    await ReadOnly()
    assert int(dut.o_link_enable.value) == 0b11111 and int(dut.o_flush.value) == 0
    await RisingEdge(dut.i_clk)

    # The ingress still holds TLPs of the old link, the lists are not empty
    env.set_bit("i_ing_busy", port, 1)
    env.set_bit("i_port_empty", port, 0)
    env.set_bit("i_egr_idle", port, 0)
    env.set_bit("i_rx_idle", port, 0)
    await env.link_down(port)
    assert int(dut.o_link_enable.value) == 0b10111, "other ports disturbed"

    ur = random_ur(env.rng, port)
    handoff = cocotb.start_soon(env.offer_ur(port, ur))
    for _ in range(30):
        await ReadOnly()
        assert not env.bit("o_ur_ready", port), "UR taken before the ingress was seen idle"
        assert not int(dut.o_wr_req.value)
        await RisingEdge(dut.i_clk)
    env.set_bit("i_ing_busy", port, 0)
    await handoff
    await env.cycles(20)
    check_completion(env, ur_completion(ur, env.err_cfg[port]["bdf"]), stamp_src=port, ro=0)
    assert env.flush_ur == [port], f"flush UR pulses {env.flush_ur}"
    assert int(dut.o_link_enable.value) == 0b10111

    # Each end condition alone holds the restart back
    env.set_bit("i_port_empty", port, 1)
    env.set_bit("i_egr_idle", port, 1)
    holds = [("i_ing_route_up", 5 * 1 + port), ("i_ing_route_up", 5 * 4 + port), ("i_ing_route_up", 5 * port + port),
             ("i_port_empty", port), ("i_egr_idle", port), ("i_rx_idle", port), ("i_link_up", port)]
    for name, index in holds:
        value = 1 if name in ("i_ing_route_up", "i_link_up") else 0
        env.set_bit("i_rx_idle", port, 1)
        env.set_bit(name, index, value)
        await env.cycles(12)
        await ReadOnly()
        assert not env.restarts, f"restart while {name}[{index}] = {value}"
        assert env.bit("o_flush", port) and not env.bit("o_link_enable", port)
        await RisingEdge(dut.i_clk)
        env.set_bit(name, index, 1 - value)
        if name != "i_rx_idle":
            env.set_bit("i_rx_idle", port, 0)

    # A UR held in the writer holds the restart back as well. The egress
    # keeps offering it until the writer has enqueued its completion.
    env.block_writes = True
    ur = random_ur(env.rng, port)
    handoff = cocotb.start_soon(env.offer_ur(port, ur))
    await env.cycles(2)
    env.set_bit("i_rx_idle", port, 1)
    await env.cycles(12)
    await ReadOnly()
    assert int(dut.o_wr_req.value) and int(dut.o_wr_cell.value) == ur["head_cell"], \
        "UR not held in the writer"
    assert not env.restarts, "restart while a UR of the port is being written"
    await RisingEdge(dut.i_clk)
    env.block_writes = False
    await handoff
    env.set_bit("i_rx_idle", port, 0)
    await env.cycles(12)
    check_completion(env, ur_completion(ur, env.err_cfg[port]["bdf"]), stamp_src=port, ro=0)

    # Every condition met: one restart, the enable follows a cycle later
    env.set_bit("i_rx_idle", port, 1)
    await env.cycles(3)
    await ReadOnly()
    assert [p for p, _ in env.restarts] == [port], f"restarts {env.restarts}"
    assert not env.bit("o_flush", port)
    restart_cycle = env.restarts[0][1]
    assert env.bit("o_link_enable", port), "link not enabled after the restart"
    await RisingEdge(dut.i_clk)
    assert env.cycle - restart_cycle >= 2

    # The link returns and falls again while the ingress is idle throughout
    env.set_bit("i_link_up", port, 1)
    await env.cycles(5)
    await env.link_down(port)
    await env.cycles(6)
    await ReadOnly()
    assert [p for p, _ in env.restarts] == [port, port], "second flush did not end"
    assert env.bit("o_link_enable", port)


@cocotb.test()
async def test_link_disable(dut):
    """Link Disable holds link_enable low, flushes a port whose link is up,
    and the flush ends only once the link has gone down."""
    env = ErrEnv(dut, 12)
    await env.start()
    port = 2
    await RisingEdge(dut.i_clk)
    env.err_cfg[port]["link_disable"] = 1
    env.drive_cfg()
    await env.cycles(2)
    await ReadOnly()
    assert not env.bit("o_link_enable", port) and env.bit("o_flush", port)
    await RisingEdge(dut.i_clk)
    await env.cycles(20)
    assert not env.restarts, "restart while the disabled link is still up"
    env.set_bit("i_link_up", port, 0)
    await env.cycles(5)
    await ReadOnly()
    assert [p for p, _ in env.restarts] == [port]
    assert not env.bit("o_link_enable", port) and not env.bit("o_flush", port)
    await RisingEdge(dut.i_clk)
    await env.cycles(10)
    await ReadOnly()
    assert not env.bit("o_link_enable", port), "enabled while Link Disable is set"
    await RisingEdge(dut.i_clk)

    # A disabled port whose link is down is not flushed again
    env.err_cfg[port]["link_disable"] = 0
    env.drive_cfg()
    await env.cycles(2)
    await ReadOnly()
    assert env.bit("o_link_enable", port) and not env.bit("o_flush", port)
    assert len(env.restarts) == 1


@cocotb.test()
async def test_stale_link(dut):
    """Links still up from before the reset are stale: link_enable rises at the
    first edge after reset, the late fall of a stale link_up flushes nothing,
    Link Disable on a stale link does not flush, and the next link is flushed
    at its fall as usual."""
    env = ErrEnv(dut, 15)
    env.stale = 0b11110
    await env.start()
    await ReadOnly()
    assert int(dut.o_link_enable.value) == 0b11111 and int(dut.o_flush.value) == 0
    assert int(dut.i_link_live.value) == 0b00001
    await RisingEdge(dut.i_clk)

    # Late falls of the stale links, one port at a time
    for port in (2, 4, 1):
        env.set_bit("i_link_up", port, 0)
        await env.cycles(6)
        await ReadOnly()
        assert not env.bit("o_flush", port), f"late fall of stale port {port} started a flush"
        assert env.bit("o_link_enable", port), f"port {port} disabled by a stale fall"
        await RisingEdge(dut.i_clk)

    # Link Disable while port 3's stale link is still up does not flush
    port = 3
    env.err_cfg[port]["link_disable"] = 1
    env.drive_cfg()
    await env.cycles(4)
    await ReadOnly()
    assert not env.bit("o_link_enable", port) and not env.bit("o_flush", port)
    await RisingEdge(dut.i_clk)
    env.set_bit("i_link_up", port, 0)
    await env.cycles(3)
    env.err_cfg[port]["link_disable"] = 0
    env.drive_cfg()
    await env.cycles(2)
    await ReadOnly()
    assert env.bit("o_link_enable", port) and not env.bit("o_flush", port)
    await RisingEdge(dut.i_clk)
    assert not env.restarts, f"restarts {env.restarts}"

    # New links come up and are flushed at their fall
    for port in (2, 3):
        env.set_bit("i_link_up", port, 1)
        await env.cycles(4)
        await ReadOnly()
        assert env.bit("i_link_live", port), f"new link of port {port} not live"
        await RisingEdge(dut.i_clk)
        await env.link_down(port)
        await env.cycles(6)
        await ReadOnly()
        assert [p for p, _ in env.restarts][-1:] == [port], f"flush of port {port} did not end"
        assert env.bit("o_link_enable", port)
        await RisingEdge(dut.i_clk)
    assert [p for p, _ in env.restarts] == [2, 3]


# -----------------------------------------------------------------------------
# Writer
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_completions_and_flush_ur_interleaved(dut):
    """Configuration completions and the flush UR of all four downstream
    ports offered together, with random grant and enqueue delays: each is
    written in place and enqueued exactly once, and none waits forever."""
    env = ErrEnv(dut, 13)
    await env.start()
    for port in range(1, PORTS):
        env.set_bit("i_rx_idle", port, 0)
        await env.link_down(port)
    cpls = []
    urs = {port: [] for port in range(1, PORTS)}
    used = set()

    def fresh(item):
        while item["head_cell"] in used:
            item["head_cell"] = env.rng.randrange(1024)
        used.add(item["head_cell"])
        return item

    async def cpl_source():
        for _ in range(12):
            cpl = fresh(random_cpl(env.rng))
            cpls.append(cpl)
            await env.offer_cpl(cpl)

    async def ur_source(port):
        for _ in range(6):
            ur = fresh(random_ur(env.rng, port))
            urs[port].append(ur)
            await env.offer_ur(port, ur)
            await env.cycles(env.rng.randrange(3))

    tasks = [cocotb.start_soon(cpl_source())] + [cocotb.start_soon(ur_source(p)) for p in range(1, PORTS)]
    for task in tasks:
        await task
    await env.cycles(30)
    for cpl in cpls:
        check_completion(env, cpl, stamp_src=SRC_LOCAL, ro=(cpl["attr"] >> 1) & 1)
    for port, items in urs.items():
        for ur in items:
            check_completion(env, ur_completion(ur, env.err_cfg[port]["bdf"]), stamp_src=port, ro=0)
    assert sorted(env.flush_ur) == sorted(p for p in range(1, PORTS) for _ in range(6))
    assert len(env.enqueues) == len(cpls) + 24 and len(env.writes) == len(cpls) + 24
    assert not any(w["pop"] for w in env.writes), "a completion took a new cell"


@cocotb.test()
async def test_flush_ur_bus_taken_at_grant(dut):
    """A bus number written while a flush UR waits for its cell write does not
    change the UR's Completer ID, which names the bus at the grant."""
    env = ErrEnv(dut, 17)
    await env.start()
    port = 2
    env.set_bit("i_rx_idle", port, 0)
    await env.link_down(port)
    old_bdf = env.err_cfg[port]["bdf"]
    env.block_writes = True
    ur = random_ur(env.rng, port)
    handoff = cocotb.start_soon(env.offer_ur(port, ur))
    for _ in range(WAIT_CYCLES):
        await ReadOnly()
        if int(dut.o_wr_req.value):
            break
        await RisingEdge(dut.i_clk)
    assert int(dut.o_wr_req.value), "UR not taken"
    await RisingEdge(dut.i_clk)
    for p in range(1, PORTS):
        env.err_cfg[p]["bdf"] = 0x3700 | ((p - 1) << 3)
    env.drive_cfg()
    await env.cycles(6)
    env.block_writes = False
    await handoff
    await env.cycles(12)
    check_completion(env, ur_completion(ur, old_bdf), stamp_src=port, ro=0)

    # The next UR takes the new bus
    ur = random_ur(env.rng, port)
    await env.offer_ur(port, ur)
    await env.cycles(12)
    check_completion(env, ur_completion(ur, env.err_cfg[port]["bdf"]), stamp_src=port, ro=0)


async def raise_events(env: ErrEnv, events: list[tuple[int, str]]):
    dut = env.dut
    for port, name in events:
        await RisingEdge(dut.i_clk)
        dut.i_ing_evt.value = pack(ING_EVT, {name: 1}) << (8 * port)
    await RisingEdge(dut.i_clk)
    dut.i_ing_evt.value = 0


@cocotb.test()
async def test_messages_and_local_cell_limit(dut):
    """ERR_ messages from error events are written into new cells from the
    preallocation and enqueued posted on port 0; at most eight local cells
    are in use, and each departure lets one more message through."""
    env = ErrEnv(dut, 14)
    await env.start()
    for p in range(PORTS):
        env.err_cfg[p].update(cor_rep_en=1, nonfatal_rep_en=1, fatal_rep_en=1, ur_rep_en=1)
    env.drive_cfg()
    codes = {"malformed": 0x33, "ur_posted": 0x31, "cpl_drop": 0x30}
    events = [(p, name) for p in range(PORTS) for name in codes]
    await raise_events(env, events)
    await env.cycles(150)
    msgs = [w for w in env.writes if w["pop"]]
    assert len(msgs) == LOCAL_CELLS, f"{len(msgs)} messages written with no departure, limit {LOCAL_CELLS}"
    assert len(env.enqueues) == LOCAL_CELLS

    # Cells leave one by one, each lets one more message in
    for count in range(LOCAL_CELLS + 1, len(events) + 1):
        env.departures.append(env.cycle + 1)
        await env.cycles(40)
        assert len([w for w in env.writes if w["pop"]]) == count, f"message {count} not written"
    env.departures.extend(env.cycle + 1 + k for k in range(LOCAL_CELLS))
    await env.cycles(100)

    expected = sorted(expected_msg(0, codes[name], env.err_cfg[p]["bdf"]) for p, name in events)
    written = sorted(w["data"][:16] for w in env.writes if w["pop"])
    assert written == expected, "message contents"
    cells = [w["cell"] for w in env.writes if w["pop"]]
    assert len(set(cells)) == len(cells), "a new cell was used twice"
    for write in env.writes:
        assert write["data"][16:] == bytes(16)
        assert write["link"]["last"] == 1 and write["link"]["dw_count"] == 4
    for enq in env.enqueues:
        assert enq["port"] == 0 and enq["cls"] == CLS_P
        desc = enq["desc"]
        assert desc["cell0"] in cells
        assert (desc["dwords"], desc["tx_data"], desc["stamp_src"], desc["ret_src"], desc["ret_cls"],
                desc["ret_data"]) == (4, 0, SRC_LOCAL, SRC_LOCAL, CLS_P, 1)


# -----------------------------------------------------------------------------
# Port services messages
# -----------------------------------------------------------------------------
def expected_svc_msg(msg: dict) -> bytes:
    """A 4-dword Msg, or a MsgD whose one data dword follows the header."""
    with_data = msg["with_data"]
    dw0 = ((0b011 if with_data else 0b001) << 29) | (0b10 << 27) | (msg["routing"] << 24) | with_data
    dw1 = (msg["req_id"] << 16) | msg["code"]
    tlp = b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, 0, 0))
    if with_data:
        tlp += msg["data"].to_bytes(4, "little")
    return tlp


def random_svc_msg(rng: random.Random) -> dict:
    with_data = rng.randrange(2)
    return dict(port=rng.randrange(PORTS), routing=rng.choice((0b100, 0b101)),
                code=rng.choice((0x20, 0x21, 0x24, 0x27, 0x1B, 0x50)), req_id=rng.randrange(1 << 16),
                with_data=with_data, data=rng.randrange(1 << 32))


async def offer_svc(env: ErrEnv, msg: dict):
    """One port services message, held until taken."""
    dut = env.dut
    dut.i_svc_msg.value = pack(MSG_GEN, msg)
    dut.i_svc_msg_valid.value = 1
    for _ in range(10 * WAIT_CYCLES):
        await ReadOnly()
        taken = int(dut.o_svc_msg_ready.value)
        await RisingEdge(dut.i_clk)
        if taken:
            break
    assert taken, "port services message not taken"
    dut.i_svc_msg_valid.value = 0
    # The data of an idle request may change freely
    dut.i_svc_msg.value = pack(MSG_GEN, dict(data=env.rng.randrange(1 << 32)))


async def depart_messages(env: ErrEnv, delay: int):
    """Each posted enqueue leaves its egress port some cycles later."""
    seen = 0
    while True:
        await RisingEdge(env.dut.i_clk)
        for enq in env.enqueues[seen:]:
            if enq["cls"] == CLS_P:
                env.departures.append(env.cycle + delay)
        seen = len(env.enqueues)


def check_message(env: ErrEnv, write: dict, expected: bytes, port: int):
    """A message cell and its one posted enqueue."""
    assert write["pop"] == 1
    assert write["data"][:len(expected)] == expected, f"cell {write['data'].hex()} expected {expected.hex()}"
    assert write["data"][len(expected):] == bytes(32 - len(expected))
    assert write["link"] == dict(next0=0, next1=0, last=1, dw_count=len(expected) // 4)
    enqs = [e for e in env.enqueues if e["desc"]["cell0"] == write["cell"]]
    assert len(enqs) == 1, f"message cell {write['cell']} enqueued {len(enqs)} times"
    assert enqs[0]["cycle"] > write["cycle"]
    assert (enqs[0]["port"], enqs[0]["cls"]) == (port, CLS_P)
    assert enqs[0]["desc"] == dict(cell0=write["cell"], cell1=0, dwords=len(expected) // 4,
                                   tx_data=int(len(expected) > 16), ro=0, stamp_src=SRC_LOCAL, stamp=0,
                                   ret_src=SRC_LOCAL, ret_cls=CLS_P, ret_data=1)


@cocotb.test()
async def test_svc_messages_with_data(dut):
    """Port services messages with and without a data dword, to every port:
    each gets a new cell, a MsgD carries Length 1 and its data as dword 4,
    and is enqueued posted with one data credit."""
    env = ErrEnv(dut, 15)
    await env.start()
    cocotb.start_soon(depart_messages(env, 12))
    msgs = [random_svc_msg(env.rng) for _ in range(24)]
    msgs[0].update(port=2, routing=0b100, code=0x50, req_id=0x0208, with_data=1, data=0x0000_0019)
    msgs[1].update(port=0, routing=0b101, code=0x1B, req_id=0x0100, with_data=0)
    for msg in msgs:
        await offer_svc(env, msg)
        await env.cycles(env.rng.randrange(3))
    await env.cycles(60)
    writes = [w for w in env.writes if w["pop"]]
    assert len(writes) == len(msgs), f"{len(writes)} cells written for {len(msgs)} messages"
    for write, msg in zip(writes, msgs):
        check_message(env, write, expected_svc_msg(msg), msg["port"])
    assert writes[0]["data"][16:20] == bytes((0x19, 0, 0, 0)), "slot power data byte 0"
    assert len(env.enqueues) == len(msgs)


@cocotb.test()
async def test_message_arbitration(dut):
    """Error messages and port services messages offered together while the
    store, the queue and the local cell limit hold the writer back: every
    message is written once, the port services order is kept, and a source
    passed over is served next."""
    env = ErrEnv(dut, 16)
    env.max_delay = 5
    await env.start()
    for p in range(PORTS):
        env.err_cfg[p].update(cor_rep_en=1, nonfatal_rep_en=1, fatal_rep_en=1, ur_rep_en=1)
    env.drive_cfg()
    cocotb.start_soon(depart_messages(env, 40))

    handovers = []

    async def watch():
        while True:
            await ReadOnly()
            if int(dut.u_writer.o_msg_ready.value):
                both = int(dut.i_svc_msg_valid.value) and int(dut.rep_msg_valid.value)
                handovers.append((int(dut.pick_svc.value), both))
            await RisingEdge(dut.i_clk)

    cocotb.start_soon(watch())
    msgs = [random_svc_msg(env.rng) for _ in range(20)]

    async def svc_source():
        for msg in msgs:
            await offer_svc(env, msg)

    codes = {"malformed": 0x33, "ur_posted": 0x31, "cpl_drop": 0x30}
    events = [(p, name) for p in range(PORTS) for name in codes]
    source = cocotb.start_soon(svc_source())
    await raise_events(env, events)
    await source
    await env.cycles(300)

    writes = [w for w in env.writes if w["pop"]]
    assert len(writes) == len(msgs) + len(events), f"{len(writes)} messages written"
    assert [source for source, _ in handovers].count(1) == len(msgs)
    svc_writes = [w for w, (source, _) in zip(writes, handovers) if source]
    for write, msg in zip(svc_writes, msgs):
        check_message(env, write, expected_svc_msg(msg), msg["port"])
    err_writes = [w for w, (source, _) in zip(writes, handovers) if not source]
    expected = sorted(expected_msg(0, codes[name], env.err_cfg[p]["bdf"]) for p, name in events)
    assert sorted(w["data"][:16] for w in err_writes) == expected, "error message contents"
    for write in err_writes:
        check_message(env, write, write["data"][:16], 0)

    # A source passed over at a handover is served at the next one
    contested = 0
    for index in range(len(handovers) - 1):
        if handovers[index][1]:
            contested += 1
            assert handovers[index + 1][0] != handovers[index][0], \
                f"handover {index + 1}: one source served twice while the other waited"
    assert contested >= 10, f"only {contested} handovers with both sources waiting"
