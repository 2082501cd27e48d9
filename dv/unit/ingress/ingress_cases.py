# =============================================================================
# ingress_cases.py : csw_ingress unit tests against a fake store and queue
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from unit_run import BRIDGE_CFG, CFG_REQ, DESC, LINK, pack, unpack

# Cycle watchdog of every wait on the design
WAIT_LIMIT = 20_000

# -----------------------------------------------------------------------------
# Figures from the specification
# -----------------------------------------------------------------------------
PORTS      = 5
P, NP, CPL = 0, 1, 2
CELL_DW    = 8
PREALLOC_UP = 9
SRC_REPL   = 6
REPL_CELLS = 51
SVC_EVT    = [("kind", 3), ("intx", 2), ("power", 10), ("copies", 4)]
SVC_NONE, SVC_ASSERT, SVC_DEASSERT, SVC_PME_ACK, SVC_TURN_OFF, SVC_SLOT_POWER = range(6)
EVT_BITS   = ["sys_err_rx", "poisoned_cpl", "poisoned", "cpl_drop", "ur_posted", "ur_np", "overflow", "malformed"]   # lsb first
UP_BUS     = 0x10
INT_BUS    = 0x11


# -----------------------------------------------------------------------------
# One member of a decoder pair
# -----------------------------------------------------------------------------
# Signals of one port are slices of the pair's packed vectors. Writes of both
# members land in one time step, so inputs are composed from a shadow copy
# instead of read back from the simulator.
MEMBER_SIGNALS = {
    "i_rx_valid", "o_rx_ready", "i_rx_data", "i_rx_dwen", "i_rx_sop", "i_rx_eop",
    "i_cl_hdr", "i_cl_data", "o_cr_hdr", "o_cr_data", "o_ret_valid", "o_ret_cls",
    "o_ret_data", "i_ret_ready", "i_pre_cell", "i_pre_valid", "o_wr_req", "o_wr_cell",
    "o_wr_data", "o_wr_link", "o_wr_pop", "i_wr_gnt", "o_disc_valid", "o_disc_cell0",
    "o_disc_cell1", "o_disc_cells", "i_disc_ready", "o_enq_valid", "i_enq_ready",
    "o_enq_port", "o_enq_cls", "o_enq_desc", "o_evt", "o_svc_evt", "o_busy", "o_route_up",
}


class MemberSignal:
    def __init__(self, view, name: str):
        self.view = view
        self.name = name
        self.handle = getattr(view.dut, name)
        self.width = len(self.handle) // view.members
        self.shift = view.member * self.width
        self.mask = (1 << self.width) - 1

    @property
    def value(self) -> int:
        return int(self.handle.value) >> self.shift & self.mask

    @value.setter
    def value(self, value: int):
        shadow = self.view.shadow
        word = shadow.get(self.name, 0) & ~(self.mask << self.shift)
        word |= (int(value) & self.mask) << self.shift
        shadow[self.name] = word
        self.handle.value = word


class MemberView:
    """The design as one port sees it; shared signals pass through."""

    def __init__(self, dut, member: int):
        self.dut = dut
        self.member = member
        self.members = int(dut.MEMBERS.value)
        if not hasattr(dut, "_csw_shadow"):
            dut._csw_shadow = {}
        self.shadow = dut._csw_shadow
        self.signals = {}

    def __getattr__(self, name: str):
        if name in MEMBER_SIGNALS:
            if name not in self.signals:
                self.signals[name] = MemberSignal(self, name)
            return self.signals[name]
        return getattr(self.dut, name)


def bridge_cfgs() -> list[dict]:
    """Upstream bus 0x10, internal bus 0x11, port k owns buses 0x20*k to 0x20*k+0x0f."""
    cfgs = [dict(io_en=1, mem_en=1, bus_master=1, pri_bus=UP_BUS, sec_bus=INT_BUS, sub_bus=0x9f,
                 mem_base=0x800, mem_limit=0x8ff, pref_base=0x100000, pref_limit=0x1000ff,
                 io_base=0x1, io_limit=0x4, mps=0b010)]
    for k in range(1, PORTS):
        cfgs.append(dict(io_en=1, mem_en=1, bus_master=1, pri_bus=INT_BUS, sec_bus=0x20 * k,
                         sub_bus=0x20 * k + 0x0f,
                         mem_base=0x800 + 0x10 * k, mem_limit=0x80f + 0x10 * k,
                         pref_base=0x100000 + 0x10 * k, pref_limit=0x10000f + 0x10 * k,
                         io_base=k, io_limit=k, mps=0b010))
    return cfgs


def mem_addr(k: int) -> int:
    return (0x800 + 0x10 * k) << 20


class IngressEnv:
    def __init__(self, dut, member: int | None = None):
        members = int(dut.MEMBERS.value)
        self.member = members - 1 if member is None else member
        self.dut = MemberView(dut, self.member)
        self.port = int(dut.PORT_ID.value) + self.member
        self.beat_dw = int(dut.BEAT_DW.value)
        self.rng = random.Random(7 + self.port + 1000 * (cocotb.RANDOM_SEED - 1))
        self.cfgs = bridge_cfgs()
        self.cl = [[200, 2000] for _ in range(3)]
        self.cr = [[0, 0] for _ in range(3)]
        self.next_cell = 0
        self.pre = [self.alloc() for _ in range(PREALLOC_UP)]
        self.up_rate = 1.0
        self.up_short = 0
        self.repl_out = []
        self.repl_hold = False
        self.repl_peak = 0
        self.cells = {}
        self.enq = []
        self.disc = []
        self.cfg = []
        self.ret = []
        self.evt = []
        self.svc = []
        self.repl_ret = []
        self.beats = []
        self.gnt_rate = 1.0
        self.gnt_wait = 0
        self.waited = 0
        self.hold_rewrite = False
        self.ready_rate = 1.0
        self.ret_rate = None
        self.writes = []
        self.link = True
        self.enq_hold = False
        self.stalls = 0
        self.errors = []

    def alloc(self) -> int:
        cell = self.next_cell
        self.next_cell = (self.next_cell + 1) % 1024
        return cell

    def init_inputs(self):
        dut = self.dut
        dut.i_rx_valid.value = 0
        dut.i_rx_data.value = 0
        dut.i_rx_dwen.value = 0
        dut.i_rx_sop.value = 0
        dut.i_rx_eop.value = 0
        dut.i_port_up.value = (1 << PORTS) - 1
        dut.i_pre_valid.value = 1
        dut.i_wr_gnt.value = 0
        dut.i_disc_ready.value = 0
        dut.i_enq_ready.value = 0
        dut.i_cfg_ready.value = 0
        dut.i_ret_ready.value = 0
        dut.i_repl_ret_valid.value = 0
        dut.i_repl_ret_cells.value = 0
        self.drive_cfg()
        self.drive_cl()
        self.drive_pre()

    async def start(self, partner=None):
        """Reset and run the fake units; a partner shares the pair's write slot."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 1666, unit="ps").start())
        dut.i_rst_n.value = 0
        self.init_inputs()
        if partner is not None:
            partner.init_inputs()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        if partner is None:
            cocotb.start_soon(self.run())
        else:
            cocotb.start_soon(run_pair(sorted([self, partner], key=lambda env: env.member)))

    def drive_cfg(self):
        word = 0
        for k in range(PORTS):
            word |= pack(BRIDGE_CFG, self.cfgs[k]) << (k * sum(w for _, w in BRIDGE_CFG))
        self.dut.i_bridge_cfg.value = word

    def drive_cl(self):
        hdr = data = 0
        for c in range(3):
            hdr |= (self.cl[c][0] & 0xff) << (8 * c)
            data |= (self.cl[c][1] & 0xfff) << (12 * c)
        self.dut.i_cl_hdr.value = hdr
        self.dut.i_cl_data.value = data

    def drive_pre(self):
        """Preallocated cells, and on port 0 the lookahead of nine."""
        self.dut.i_pre_cell.value = self.pre[0] | (self.pre[1] << 10) | (self.pre[2] << 20)
        if self.port == 0:
            self.dut.i_pre_up_cell.value = sum(cell << (10 * k) for k, cell in enumerate(self.pre))
            # The store refills the lookahead late after some pops, never
            # taking it away without one
            self.dut.i_pre_up_valid.value = int(self.up_short == 0)
            self.up_short = max(0, self.up_short - 1)
        else:
            self.dut.i_pre_up_cell.value = 0
            self.dut.i_pre_up_valid.value = 0

    # -------------------------------------------------------------------------
    # Stream
    # -------------------------------------------------------------------------
    def send(self, data: bytes, cut: int = 0):
        """Queue one TLP of raw bytes; cut drops that many trailing dwords."""
        dwords = [data[i:i + 4].ljust(4, b"\0") for i in range(0, len(data), 4)]
        if cut:
            dwords = dwords[:-cut]
        for start in range(0, len(dwords), self.beat_dw):
            chunk = dwords[start:start + self.beat_dw]
            word = int.from_bytes(b"".join(chunk), "little")
            self.beats.append(dict(data=word, dwen=(1 << len(chunk)) - 1, sop=int(start == 0),
                                   eop=int(start + self.beat_dw >= len(dwords))))

    # -------------------------------------------------------------------------
    # Fake store, queue, configuration space and credit counter
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.drive_pre()
            await FallingEdge(dut.i_clk)
            self.step(True)

    def step(self, slot: bool) -> bool:
        """One cycle of the fake units; slot says the store's write slot is free.
        Returns whether a write was granted."""
        dut = self.dut
        if self.beats and self.link:
            beat = self.beats[0]
            dut.i_rx_valid.value = 1
            dut.i_rx_data.value = beat["data"]
            dut.i_rx_dwen.value = beat["dwen"]
            dut.i_rx_sop.value = beat["sop"]
            dut.i_rx_eop.value = beat["eop"]
            if int(dut.o_rx_ready.value):
                self.beats.pop(0)
            else:
                self.stalls += 1
        else:
            dut.i_rx_valid.value = 0

        grant = False
        held = self.hold_rewrite and not int(dut.o_wr_pop.value)
        if int(dut.o_wr_req.value) and slot and not held:
            if self.waited < self.gnt_wait:
                self.waited += 1
            else:
                grant = self.rng.random() < self.gnt_rate
        if grant:
            self.waited = self.rng.randrange(self.gnt_wait + 1) if self.gnt_wait else 0
            dut.i_wr_gnt.value = 1
            cell = int(dut.o_wr_cell.value)
            link = unpack(LINK, int(dut.o_wr_link.value))
            if int(dut.o_wr_pop.value):
                named = [(self.pre[k], self.pre[2 * k]) for k in range(1, PORTS)]
                if cell != self.pre[0] or (link["next0"], link["next1"]) not in named \
                        or (link["next0"], link["next1"]) != named[0] and self.port != 0:
                    self.errors.append("append write does not use the preallocated cells")
                self.pre = self.pre[1:] + [self.alloc()]
                if self.rng.random() >= self.up_rate:
                    self.up_short = self.rng.randint(1, 5)
                self.writes.append(cell)
            self.cells[cell] = (int(dut.o_wr_data.value), link)
        else:
            dut.i_wr_gnt.value = 0

        enq_ready = int(self.rng.random() < self.ready_rate and not self.enq_hold)
        dut.i_enq_ready.value = enq_ready
        if int(dut.o_enq_valid.value) and enq_ready:
            self.enq.append(dict(port=int(dut.o_enq_port.value), cls=int(dut.o_enq_cls.value),
                                 desc=unpack(DESC, int(dut.o_enq_desc.value))))
            if self.enq[-1]["desc"]["ret_src"] == SRC_REPL:
                self.repl_out.append((self.enq[-1]["port"], self.enq[-1]["desc"]["ret_data"]))
                self.repl_peak = max(self.repl_peak, sum(c for _, c in self.repl_out))

        # Copies leave their egress ports and return their reserve cells
        valid = cells = 0
        if self.port == 0 and not self.repl_hold:
            for port, count in list(self.repl_out):
                if not valid >> port & 1 and self.rng.random() < 0.3:
                    valid |= 1 << port
                    cells |= count << (6 * port)
                    self.repl_out.remove((port, count))
        dut.i_repl_ret_valid.value = valid
        dut.i_repl_ret_cells.value = cells
        disc_ready = int(self.rng.random() < self.ready_rate)
        dut.i_disc_ready.value = disc_ready
        if int(dut.o_disc_valid.value) and disc_ready:
            self.disc.append((int(dut.o_disc_cell0.value), int(dut.o_disc_cell1.value),
                              int(dut.o_disc_cells.value)))
        cfg_ready = int(self.rng.random() < self.ready_rate)
        dut.i_cfg_ready.value = cfg_ready
        if int(dut.o_cfg_valid.value) and cfg_ready:
            self.cfg.append(unpack(CFG_REQ, int(dut.o_cfg_req.value)))
        ret_rate = self.ready_rate if self.ret_rate is None else self.ret_rate
        ret_ready = int(self.rng.random() < ret_rate)
        dut.i_ret_ready.value = ret_ready
        if int(dut.o_ret_valid.value) and ret_ready:
            self.ret.append((int(dut.o_ret_cls.value), int(dut.o_ret_data.value)))
        evt = int(dut.o_evt.value)
        for i, name in enumerate(EVT_BITS):
            if evt >> i & 1:
                self.evt.append(name)
        svc = unpack(SVC_EVT, int(dut.o_svc_evt.value))
        if svc["kind"]:
            self.svc.append(svc)
        return grant

    async def cut_link(self, after_beats: int, down_cycles: int = 20):
        """Drop link-up once after_beats beats of the queued TLP have been taken."""
        dut = self.dut
        queued = len(self.beats)
        waited = 0
        while queued - len(self.beats) < after_beats:
            await RisingEdge(dut.i_clk)
            waited = self.watchdog(waited, "beats before the link cut")
        await FallingEdge(dut.i_clk)
        self.link = False
        dut.i_rx_valid.value = 0
        dut.i_port_up.value = ((1 << PORTS) - 1) & ~(1 << self.port)
        while self.beats and not self.beats[0]["sop"]:
            self.beats.pop(0)
        for _ in range(down_cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_port_up.value = (1 << PORTS) - 1
        self.link = True

    def watchdog(self, waited: int, what: str) -> int:
        """Count one cycle of a wait, and fail the case once it has gone on too long."""
        if waited >= WAIT_LIMIT:
            raise AssertionError(f"watchdog: {what} not seen in {WAIT_LIMIT} cycles")
        return waited + 1

    async def idle(self, cycles: int = 30):
        waited = 0
        while self.beats:
            await RisingEdge(self.dut.i_clk)
            waited = self.watchdog(waited, "queued beats taken")
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)

    def chain(self, cell0: int, dwords: int) -> bytes:
        out = b""
        cell = cell0
        while True:
            data, link = self.cells[cell]
            out += data.to_bytes(32, "little")[:4 * link["dw_count"]]
            if link["last"] or len(out) >= 4 * dwords:
                break
            cell = link["next0"]
        return out

    def check(self):
        assert not self.errors, self.errors


async def run_pair(envs: list):
    """Both members of a pair write through one store slot, taking turns."""
    dut = envs[0].dut
    turn = 0
    while True:
        await RisingEdge(dut.i_clk)
        for env in envs:
            env.drive_pre()
        await FallingEdge(dut.i_clk)
        asks = [int(env.dut.o_wr_req.value) for env in envs]
        pick = turn if asks[turn] or not asks[1 - turn] else 1 - turn
        for m, env in enumerate(envs):
            if env.step(m == pick) and m == pick:
                turn = 1 - m


def mwr(addr: int, length_dw: int, tag: int = 1, td: bool = False, ep: bool = False) -> Tlp:
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if addr >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = tag
    tlp.set_addr_be_data(addr, bytes((i * 7 + tag) & 0xff for i in range(4 * length_dw)))
    tlp.td = td
    tlp.ep = ep
    return tlp


def mrd(addr: int, length_dw: int, tag: int = 2) -> Tlp:
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if addr >> 32 else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(0x0208)
    tlp.tag = tag
    tlp.tc = 3
    tlp.attr = 2
    tlp.set_addr_be(addr, 4 * length_dw)
    return tlp


def cfg(tlp_type: TlpType, bus: int, dev: int, reg: int, data: bytes = b"") -> Tlp:
    tlp = Tlp()
    tlp.fmt_type = tlp_type
    tlp.requester_id = PcieId.from_int(0)
    tlp.tag = 5
    tlp.completer_id = PcieId(bus, dev, 0)
    tlp.address = reg * 4
    tlp.first_be = 0xf
    tlp.length = 1
    if data:
        tlp.data = bytearray(data)
    return tlp


def wire(tlp: Tlp) -> bytes:
    data = bytes(tlp.pack())
    if tlp.td:
        data += b"\xde\xad\xbe\xef"
    return data


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_forward_writes(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 3 if env.port != 3 else 1
    sent = []
    credits = []
    for length in (1, 4, 5, 12, 64, 128):
        tlp = mwr(mem_addr(target) + 0x100, length, tag=length, td=(length == 5))
        sent.append(wire(tlp))
        credits.append((length + 3) // 4)
        env.send(sent[-1])
    tlp64 = mwr(((0x100000 + 0x10 * target) << 20) + 0x40, 8, tag=9)
    sent.append(wire(tlp64))
    credits.append(2)
    env.send(sent[-1])
    await env.idle()
    env.check()
    assert len(env.enq) == len(sent), env.enq
    for item, data, credit in zip(env.enq, sent, credits):
        desc = item["desc"]
        assert item["port"] == target and item["cls"] == P
        assert desc["dwords"] == len(data) // 4
        assert desc["tx_data"] == desc["ret_data"] == credit
        assert desc["stamp_src"] == desc["ret_src"] == env.port and desc["ret_cls"] == P
        assert env.chain(desc["cell0"], desc["dwords"]) == data, "stored bytes differ"
    assert not env.ret and not env.disc and not env.evt


@cocotb.test()
async def test_back_to_back_single_beats(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 4 if env.port != 4 else 1
    for i in range(40):
        env.send(wire(mwr(mem_addr(target) + 4 * i, 1, tag=i)))
    await env.idle()
    env.check()
    assert env.stalls == 0, f"{env.stalls} stalled beats with the store always granting"
    assert [item["desc"]["cell0"] for item in env.enq] == sorted(item["desc"]["cell0"] for item in env.enq)
    assert len(env.enq) == 40


@cocotb.test()
async def test_backpressure_mix(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.gnt_rate = 0.5
    env.ready_rate = 0.6
    target = 1 if env.port != 1 else 2
    sent = []
    for i in range(30):
        length = env.rng.choice([1, 2, 7, 16, 33, 100])
        sent.append(wire(mwr(mem_addr(target) + 0x200, length, tag=i)))
        env.send(sent[-1])
    await env.idle(200)
    env.check()
    assert len(env.enq) == len(sent)
    for item, data in zip(env.enq, sent):
        assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == data


@cocotb.test()
async def test_unsupported_read_gets_ur(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    req = mrd(0x8800_0000, 4, tag=0x33)
    env.send(wire(req))
    await env.idle()
    env.check()
    assert len(env.enq) == 1 and env.evt == ["ur_np"], (env.enq, env.evt)
    item = env.enq[0]
    desc = item["desc"]
    assert item["port"] == env.port and item["cls"] == CPL
    assert desc["dwords"] == 3 and desc["tx_data"] == 0 and desc["ret_cls"] == NP
    assert desc["ro"] == 1
    data, link = env.cells[desc["cell0"]]
    assert link["last"] == 1 and link["dw_count"] == 3
    cpl = Tlp.unpack_header(data.to_bytes(32, "little")[:12])
    expected_cpl_id = (UP_BUS << 8) if env.port == 0 else (INT_BUS << 8) | ((env.port - 1) << 3)
    assert cpl.fmt_type == TlpType.CPL and cpl.status == CplStatus.UR
    assert int(cpl.requester_id) == 0x0208 and cpl.tag == 0x33 and int(cpl.tc) == 3
    assert int(cpl.completer_id) == expected_cpl_id
    raw = data.to_bytes(32, "little")
    assert raw[6] & 0x0f == 0 and raw[7] == 0 and cpl.lower_address == 0


@cocotb.test()
async def test_ur_rewrite_held_while_beats_arrive(dut):
    """A UR completion's head rewrite waits for the store while the next TLP's
    beat enters the empty cell buffer; the request stays stable meanwhile
    (a_req_held) and both TLPs come out right."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 3 if env.port != 3 else 4
    env.hold_rewrite = True
    env.send(wire(mrd(0x8800_0000, 1, tag=0x21)))
    waited = 0
    while not (int(dut.o_wr_req.value) and not int(dut.o_wr_pop.value)):
        await FallingEdge(dut.i_clk)
        waited = env.watchdog(waited, "head rewrite requested")
    data = wire(mwr(mem_addr(target) + 0x80, 1, tag=0x22))
    env.send(data)
    for _ in range(8):
        await RisingEdge(dut.i_clk)
    env.hold_rewrite = False
    await env.idle()
    env.check()
    assert [(item["port"], item["cls"]) for item in env.enq] == [(env.port, CPL), (target, P)], env.enq
    cpl = env.cells[env.enq[0]["desc"]["cell0"]]
    assert cpl[1]["last"] == 1 and cpl[1]["dw_count"] == 3
    assert env.chain(env.enq[1]["desc"]["cell0"], len(data) // 4) == data, "stored bytes differ"


@cocotb.test()
async def test_malformed_and_overflow(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 2 if env.port != 2 else 3
    env.send(wire(mwr(mem_addr(target), 16)), cut=3)
    env.send(wire(mwr(mem_addr(target) + 0xff8, 4)))
    await env.idle()
    assert env.evt == ["malformed", "malformed"], env.evt
    assert env.ret == [(P, 4), (P, 1)], env.ret
    assert len(env.disc) == 1 and not env.enq
    env.cl[P] = [200, (int(dut.o_cr_data.value) & 0xfff) + 4]
    env.drive_cl()
    await env.idle(4)
    env.send(wire(mwr(mem_addr(target), 64)))
    await env.idle()
    assert env.evt[-1] == "overflow" and len(env.disc) == 1 and not env.enq
    env.check()


@cocotb.test()
async def test_configuration_port0(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.send(wire(cfg(TlpType.CFG_WRITE_0, UP_BUS, 0, 6, b"\x12\x34\x56\x78")))
    env.send(wire(cfg(TlpType.CFG_READ_1, INT_BUS, 1, 0)))
    env.send(wire(cfg(TlpType.CFG_READ_1, 0x40, 0, 0)))
    env.send(wire(cfg(TlpType.CFG_READ_1, 0x43, 0, 0)))
    env.send(wire(cfg(TlpType.CFG_READ_1, 0x40, 2, 0)))
    env.send(wire(cfg(TlpType.CFG_READ_1, 0xa5, 0, 0)))
    await env.idle()
    env.check()
    if env.port != 0:
        assert len(env.enq) == 6 and all(e["port"] == env.port and e["cls"] == CPL for e in env.enq)
        return
    assert len(env.cfg) == 2, env.cfg
    assert env.cfg[0]["write"] == 1 and env.cfg[0]["type1"] == 0 and env.cfg[0]["reg_num"] == 6
    assert env.cfg[0]["wdata"] == 0x78563412
    assert env.cfg[1]["type1"] == 1 and env.cfg[1]["dev"] == 1 and env.cfg[1]["req_data"] == 0
    fwd = [e for e in env.enq if e["cls"] == NP]
    urs = [e for e in env.enq if e["cls"] == CPL]
    assert [e["port"] for e in fwd] == [2, 2], fwd
    assert len(urs) == 2 and env.evt.count("ur_np") == 2
    first = Tlp.unpack_header(env.cells[fwd[0]["desc"]["cell0"]][0].to_bytes(32, "little")[:12])
    second = Tlp.unpack_header(env.cells[fwd[1]["desc"]["cell0"]][0].to_bytes(32, "little")[:12])
    assert first.fmt_type == TlpType.CFG_READ_0, "Type 1 to the secondary bus not converted"
    assert second.fmt_type == TlpType.CFG_READ_1, "Type 1 beyond the secondary bus changed"


@cocotb.test()
async def test_type1_bus0_unnamed(dut):
    """An upstream bridge whose Secondary Bus Number is still 0 claims no bus, so
    Type 1 requests to bus 0 get UR and reach no downstream bridge."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port != 0:
        return
    env.cfgs[0].update(pri_bus=1, sec_bus=0, sub_bus=6)
    for k in range(1, PORTS):
        env.cfgs[k].update(pri_bus=0, sec_bus=0, sub_bus=0)
    env.drive_cfg()
    failures = []
    cases = [
        ("Type 1 read, bus 0 device 0", wire(cfg(TlpType.CFG_READ_1, 0, 0, 0))),
        ("Type 1 write, bus 0 device 0", wire(cfg(TlpType.CFG_WRITE_1, 0, 0, 1, b"\x06\x00\x00\x00"))),
        ("Type 1 read, bus 0 device 3", wire(cfg(TlpType.CFG_READ_1, 0, 3, 0))),
    ]
    for what, data in cases:
        cfg_mark = len(env.cfg)
        enq, evt, disc = await outcome_of(env, data)
        if len(env.cfg) != cfg_mark or len(enq) != 1 or enq[0]["port"] != 0 or enq[0]["cls"] != CPL \
                or evt != ["ur_np"]:
            failures.append(f"{what}: {env.cfg[cfg_mark:]} {enq} {evt} {disc}")
            continue
        cpl = Tlp.unpack_header(env.cells[enq[0]["desc"]["cell0"]][0].to_bytes(32, "little")[:12])
        if cpl.fmt_type != TlpType.CPL or cpl.status != CplStatus.UR:
            failures.append(f"{what}: completion {cpl.fmt_type} status {cpl.status}")

    # Type 0 still reaches the upstream bridge, and bus 1 once it is named
    cfg_mark = len(env.cfg)
    enq, evt, disc = await outcome_of(env, wire(cfg(TlpType.CFG_READ_0, 0, 0, 0)))
    if len(env.cfg) != cfg_mark + 1 or enq or evt:
        failures.append(f"Type 0 read: {env.cfg[cfg_mark:]} {enq} {evt}")
    env.cfgs[0].update(sec_bus=1)
    env.drive_cfg()
    enq, evt, disc = await outcome_of(env, wire(cfg(TlpType.CFG_READ_1, 1, 0, 0)))
    if len(env.cfg) != cfg_mark + 2 or env.cfg[-1]["dev"] != 0 or enq or evt:
        failures.append(f"Type 1 read of bus 1 once named: {env.cfg[cfg_mark:]} {enq} {evt}")
    assert not failures, "\n".join(failures)
    env.check()


@cocotb.test()
async def test_completion_routing(dut):
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    for bus in (0x05, 0x25, 0x45, INT_BUS):
        req = mrd(0x1000, 1)
        req.requester_id = PcieId(bus, 0, 0)
        cpl = Tlp.create_completion_data_for_tlp(req, PcieId.from_int(0x2000))
        cpl.set_data(b"\x01\x02\x03\x04")
        env.send(wire(cpl))
    await env.idle()
    env.check()
    expected = {0x05: 0, 0x25: 1, 0x45: 2}
    got = [e["port"] for e in env.enq]
    want = [port for bus, port in expected.items() if port != env.port]
    assert got == want, (got, want)
    assert env.evt.count("cpl_drop") == 4 - len(want)


@cocotb.test()
async def test_grant_waits(dut):
    """Store grants after up to five cycles, with credit returns held back."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.gnt_wait = 5
    env.ready_rate = 0.7
    env.ret_rate = 0.3
    target = 3 if env.port != 3 else 4
    sent = []
    for i in range(40):
        length = env.rng.choice([1, 1, 3, 4, 8, 9, 32, 64])
        addr = mem_addr(target) + 0x400 if i % 3 else ((0x100000 + 0x10 * target) << 20) + 0x80
        sent.append(wire(mwr(addr, length, tag=i, td=(i % 5 == 0))))
        env.send(sent[-1])
    for i in range(6):
        env.send(wire(mwr(mem_addr(target) + 0xffc, 2, tag=100 + i)))
    await env.idle(400)
    env.check()
    assert env.stalls > 0, "grant waits never back-pressured the stream"
    assert len(env.enq) == len(sent), (len(env.enq), len(sent))
    for item, data in zip(env.enq, sent):
        assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == data, "stored bytes differ"
    assert env.evt == ["malformed"] * 6, env.evt
    assert env.ret == [(P, 1)] * 6, env.ret
    assert not env.disc, env.disc


async def cut_case(env, target, beats, length, tag):
    """Send a write, drop link-up after beats beats, return the cells written for it."""
    await env.idle()
    mark = len(env.writes)
    disc_mark = len(env.disc)
    ret_mark = len(env.ret)
    env.send(wire(mwr(mem_addr(target) + 0x100, length, tag=tag)))
    await env.cut_link(beats)
    await env.idle(60)
    written = env.writes[mark:]
    # The header is parsed in the cycle after its transfer, so a TLP cut in
    # that cycle is never charged and stores nothing.
    # Under grant waits the last beat can still sit in the beat register when
    # the link drops, and is then not written.
    charged = beats > 1
    cells_per_beat = 1 if env.beat_dw == CELL_DW else 0.5
    expected = int(beats * cells_per_beat) if charged else 0
    fewest = expected - 1 if env.gnt_wait and expected else expected
    assert fewest <= len(written) <= expected, (beats, written)
    disc = env.disc[disc_mark:]
    if written:
        assert len(disc) == 1, disc
        assert disc[0][0] == written[0] and disc[0][2] == len(written), (disc, written)
        if len(written) > 1:
            assert disc[0][1] == written[1], (disc, written)
    else:
        assert not disc, disc
    assert env.ret[ret_mark:] == ([(P, (length + 3) // 4)] if charged else []), env.ret[ret_mark:]
    return written


@cocotb.test()
async def test_link_down_cut(dut):
    """A TLP cut by link-down hands the discard engine exactly the cells written."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.ret_rate = 0.5
    target = 1 if env.port != 1 else 2
    await cut_case(env, target, 5, 64, tag=1)
    await cut_case(env, target, 1, 64, tag=2)
    await cut_case(env, target, 4, 100, tag=3)
    await cut_case(env, target, 3, 32, tag=4)
    env.gnt_wait = 3
    await cut_case(env, target, 6, 120, tag=5)
    env.gnt_wait = 0
    after = wire(mwr(mem_addr(target) + 0x40, 16, tag=6))
    env.send(after)
    await env.idle()
    env.check()
    assert len(env.enq) == 1 and env.chain(env.enq[0]["desc"]["cell0"], len(after) // 4) == after
    assert not env.evt, env.evt


@cocotb.test()
async def test_short_payload(dut):
    """A payload shorter than Length is malformed and every written cell is discarded."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.gnt_wait = 2
    env.ret_rate = 0.4
    target = 4 if env.port != 4 else 3
    for length, cut in ((40, 20), (64, 1), (9, 5), (128, 100)):
        await env.idle()
        mark = len(env.writes)
        disc_mark = len(env.disc)
        data = wire(mwr(mem_addr(target) + 0x200, length, tag=length))
        env.send(data, cut=cut)
        await env.idle(60)
        written = env.writes[mark:]
        stored_dw = len(data) // 4 - cut
        beats = -(-stored_dw // env.beat_dw)
        cells = beats if env.beat_dw == CELL_DW else -(-beats // 2)
        assert len(written) == cells, (length, cut, written)
        disc = env.disc[disc_mark:]
        assert len(disc) == 1 and disc[0][0] == written[0] and disc[0][2] == cells, (disc, written)
        if cells > 1:
            assert disc[0][1] == written[1], (disc, written)
    env.check()
    assert env.evt == ["malformed"] * 4 and not env.enq, (env.evt, env.enq)
    assert env.ret == [(P, (n + 3) // 4) for n in (40, 64, 9, 128)], env.ret


@cocotb.test()
async def test_link_down_while_stalled(dut):
    """A header held back by full slots across a link-down is abandoned."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 2 if env.port != 2 else 3
    env.enq_hold = True
    kept = [wire(mwr(mem_addr(target) + 0x10 * i, 4, tag=i)) for i in range(4)]
    for data in kept:
        env.send(data)
    for _ in range(30):
        await RisingEdge(dut.i_clk)
    assert not env.beats
    env.send(wire(mwr(mem_addr(target) + 0x80, 16, tag=9)))
    await env.cut_link(1, down_cycles=10)
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    env.enq_hold = False
    after = wire(mwr(mem_addr(target) + 0xc0, 8, tag=10))
    env.send(after)
    await env.idle(60)
    env.check()
    sent = kept + [after]
    assert len(env.enq) == len(sent), env.enq
    for item, data in zip(env.enq, sent):
        assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == data, "stored bytes differ"
    assert not env.ret and not env.evt, (env.ret, env.evt)


async def count_receipts(env, tally: list):
    """Receipts as csw_fc counts them: a change of bit 0 of a header count
    while the link was up or the ingress busy in the cycle before."""
    dut = env.dut
    own = 1 << env.port
    lsb = None
    gate = False
    while True:
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        hdr = int(dut.o_cr_hdr.value)
        now = tuple(hdr >> (8 * c) & 1 for c in range(3))
        if lsb is not None and gate and now != lsb:
            tally[0] += 1
        lsb = now
        gate = bool(int(dut.i_port_up.value) & own) or bool(int(dut.o_busy.value))


@cocotb.test()
async def test_link_down_after_whole_tlp(dut):
    """A one-beat TLP taken just before link-down is enqueued and counted once."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 1 if env.port != 1 else 3
    tally = [0]
    cocotb.start_soon(count_receipts(env, tally))
    await env.idle()

    # Parsed in the first cycle with the link down
    data = wire(mwr(mem_addr(target) + 0x20, 1, tag=3))
    env.send(data)
    await env.cut_link(1, down_cycles=20)
    await env.idle(40)
    assert len(env.enq) == 1 and env.enq[0]["port"] == target and env.enq[0]["cls"] == P, env.enq
    assert env.chain(env.enq[0]["desc"]["cell0"], len(data) // 4) == data, "stored bytes differ"
    assert tally[0] == 1, f"{tally[0]} receipts counted for one TLP"

    # Held back by full slots across the link-down, parsed once they drain
    env.enq_hold = True
    kept = [wire(mwr(mem_addr(target) + 0x40 + 0x10 * i, 1, tag=8 + i)) for i in range(5)]
    for item in kept:
        env.send(item)
    waited = 0
    while len(env.beats) > 1:
        await RisingEdge(dut.i_clk)
        waited = env.watchdog(waited, "beats taken")
    down = cocotb.start_soon(env.cut_link(1, down_cycles=40))
    for _ in range(12):
        await RisingEdge(dut.i_clk)
    assert not int(dut.i_port_up.value) >> env.port & 1 and int(dut.o_busy.value), "the held TLP was lost"
    env.enq_hold = False
    await down
    await env.idle(40)
    assert int(dut.o_cr_hdr.value) == 0 and int(dut.o_cr_data.value) == 0, "counts not cleared"
    env.check()
    sent = [data] + kept
    assert len(env.enq) == len(sent), env.enq
    for item, tlp in zip(env.enq, sent):
        assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == tlp, "stored bytes differ"
    assert tally[0] == len(sent), f"{tally[0]} receipts counted for {len(sent)} TLPs"
    assert not env.ret and not env.disc and not env.evt, (env.ret, env.disc, env.evt)


# -----------------------------------------------------------------------------
# Error messages, poisoned TLPs and D3hot
# -----------------------------------------------------------------------------
ERR_COR, ERR_NONFATAL, ERR_FATAL = 0x30, 0x31, 0x33
VENDOR_TYPE0 = 0x7E
RT_RC, RT_ADDR, RT_ID = 0b000, 0b001, 0b010


def msg(route: int, code: int, requester: int, target: int = 0) -> bytes:
    """Message without data; target is the address or the ID in the upper bits."""
    dw0 = (0b001 << 29) | ((0b10000 | route) << 24)
    dw1 = (requester << 16) | code
    return b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, target >> 32, target & 0xFFFF_FFFF))


def completion(bus: int, tag: int, ep: bool = False) -> bytes:
    req = mrd(0x1000, 1, tag=tag)
    req.requester_id = PcieId(bus, 0, 0)
    cpl = Tlp.create_completion_data_for_tlp(req, PcieId.from_int(0x2000))
    cpl.set_data(b"\x01\x02\x03\x04")
    cpl.ep = ep
    return wire(cpl)


def err_forwarded(code: int, serr: list, bc_serr: list) -> bool:
    """The rule of the interface specification for an ERR_ message from below."""
    bridge_control = bc_serr[0] and bc_serr[1]
    command = serr[0] and serr[1]
    return bool(bridge_control and (code == ERR_COR or command))


async def outcome_of(env, data: bytes) -> tuple:
    """Send one TLP on an idle port and return (enqueues, events, discards)."""
    await env.idle(4)
    marks = (len(env.enq), len(env.evt), len(env.disc))
    env.send(data)
    await env.idle(40)
    return env.enq[marks[0]:], env.evt[marks[1]:], env.disc[marks[2]:]


@cocotb.test()
async def test_err_message_gate(dut):
    """ERR_ messages from below go upstream only under both bridges' SERR# Enables."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    requester = 0x2100
    failures = []
    if env.port == 0:
        for on in (0, 1):
            for k in range(PORTS):
                env.cfgs[k].update(serr_en=on, bc_serr_en=on)
            env.drive_cfg()
            for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL):
                enq, evt, disc = await outcome_of(env, msg(RT_RC, code, requester))
                if enq or evt != ["ur_posted"] or len(disc) != 1:
                    failures.append(f"port 0 code {code:#x} enables {on}: {enq} {evt} {disc}")
        assert not failures, "\n".join(failures)
        env.check()
        return

    for combo in range(16):
        serr = [combo >> 0 & 1, combo >> 1 & 1]
        bc_serr = [combo >> 2 & 1, combo >> 3 & 1]
        for index, bridge in enumerate((env.port, 0)):
            env.cfgs[bridge].update(serr_en=serr[index], bc_serr_en=bc_serr[index])
        env.drive_cfg()
        for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL):
            enq, evt, disc = await outcome_of(env, msg(RT_RC, code, requester))
            forward = err_forwarded(code, serr, bc_serr)
            want_evt = [] if code == ERR_COR else ["sys_err_rx"]
            what = f"code {code:#x} serr {serr} bridge control {bc_serr}"
            if evt != want_evt:
                failures.append(f"{what}: events {evt}, expected {want_evt}")
            if forward:
                if len(enq) != 1 or enq[0]["port"] != 0 or enq[0]["cls"] != P or disc:
                    failures.append(f"{what}: not forwarded upstream ({enq}, {disc})")
                elif env.chain(enq[0]["desc"]["cell0"], 4) != msg(RT_RC, code, requester):
                    failures.append(f"{what}: forwarded bytes differ")
            elif enq or len(disc) != 1:
                failures.append(f"{what}: not discarded ({enq}, {disc})")

    # Other messages to the root complex pass with every enable off
    for k in range(PORTS):
        env.cfgs[k].update(serr_en=0, bc_serr_en=0)
    env.drive_cfg()
    enq, evt, disc = await outcome_of(env, msg(RT_RC, VENDOR_TYPE0, requester))
    if len(enq) != 1 or enq[0]["port"] != 0 or evt or disc:
        failures.append(f"vendor message to the root complex: {enq} {evt} {disc}")

    # With the enables on and port 0 down the message is discarded quietly
    for k in range(PORTS):
        env.cfgs[k].update(serr_en=1, bc_serr_en=1)
    env.drive_cfg()
    dut.i_port_up.value = ((1 << PORTS) - 1) & ~1
    for code in (ERR_COR, ERR_FATAL):
        enq, evt, disc = await outcome_of(env, msg(RT_RC, code, requester))
        want_evt = [] if code == ERR_COR else ["sys_err_rx"]
        if enq or evt != want_evt or len(disc) != 1:
            failures.append(f"code {code:#x} with port 0 down: {enq} {evt} {disc}")
    dut.i_port_up.value = (1 << PORTS) - 1
    await env.idle(4)

    assert not failures, "\n".join(failures)
    discarded = 2 + sum(not err_forwarded(code, [c & 1, c >> 1 & 1], [c >> 2 & 1, c >> 3 & 1])
                        for c in range(16) for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL))
    assert all(item == (P, 0) for item in env.ret) and len(env.ret) == discarded, env.ret
    env.check()


@cocotb.test()
async def test_messages_to_root_complex(dut):
    """Messages routed to the root complex leave on port 0 whatever their address
    bytes hold and whichever downstream window claims that address."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port == 0:
        return
    other = 3 if env.port != 3 else 1
    requester = 0x2100
    settings = [
        ("reset memory window", dict(mem_base=0, mem_limit=0)),
        ("reset memory window, Memory Space Enable clear", dict(mem_base=0, mem_limit=0, mem_en=0)),
        ("prefetchable window at 0", dict(pref_base=0, pref_limit=0)),
        ("programmed windows", {}),
    ]
    failures = []
    for name, setting in settings:
        env.cfgs = bridge_cfgs()
        for k in range(PORTS):
            env.cfgs[k].update(serr_en=1, bc_serr_en=1)
        env.cfgs[other].update(setting)
        env.drive_cfg()
        targets = [0] if setting else [mem_addr(other), ((0x100000 + 0x10 * other) << 20) + 0x40]
        for target in targets:
            for code in (PM_PME, ERR_COR, ERR_NONFATAL, ERR_FATAL, VENDOR_TYPE0):
                data = msg(RT_RC, code, requester, target)
                enq, evt, disc = await outcome_of(env, data)
                want_evt = ["sys_err_rx"] if code in (ERR_NONFATAL, ERR_FATAL) else []
                what = f"{name}, code {code:#x}, address {target:#x}"
                if len(enq) != 1 or enq[0]["port"] != 0 or enq[0]["cls"] != P or evt != want_evt or disc:
                    failures.append(f"{what}: {enq} {evt} {disc}")
                elif env.chain(enq[0]["desc"]["cell0"], 4) != data:
                    failures.append(f"{what}: forwarded bytes differ")
    env.cfgs = bridge_cfgs()
    env.drive_cfg()
    assert not failures, "\n".join(failures)
    env.check()


@cocotb.test()
async def test_poisoned_events(dut):
    """Poisoned requests and poisoned completions raise their own events."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    target = 3 if env.port != 3 else 1
    if env.port == 0:
        cpl_bus, cpl_port = 0x20 * target + 1, target
    else:
        cpl_bus, cpl_port = 0x05, 0
    write_addr = mem_addr(target) + 0x40
    cases = [
        (wire(mwr(write_addr, 8, tag=1, ep=True)), target, ["poisoned"]),
        (wire(mwr(write_addr, 8, tag=2)), target, []),
        (completion(cpl_bus, 3, ep=True), cpl_port, ["poisoned_cpl"]),
        (completion(cpl_bus, 4), cpl_port, []),
        (wire(mwr(write_addr, 1, tag=5, td=True, ep=True)), target, ["poisoned"]),
    ]
    for data, egress, want in cases:
        enq, evt, disc = await outcome_of(env, data)
        assert len(enq) == 1 and enq[0]["port"] == egress and not disc, (enq, disc)
        assert env.chain(enq[0]["desc"]["cell0"], len(data) // 4) == data, "forwarded bytes differ"
        assert evt == want, (evt, want)
    env.check()


@cocotb.test()
async def test_d3hot_forwarding(dut):
    """Requests routed by address and Type 1 requests through a bridge in D3hot are unsupported."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    failures = []

    async def expect(data, outcome, egress=None, what=""):
        cfg_mark = len(env.cfg)
        enq, evt, disc = await outcome_of(env, data)
        if outcome == "forward":
            good = len(enq) == 1 and enq[0]["port"] == egress and enq[0]["cls"] != CPL and not evt
        elif outcome == "forward_cpl":
            good = len(enq) == 1 and enq[0]["port"] == egress and not evt
        elif outcome == "local":
            good = not enq and not evt and len(env.cfg) == cfg_mark + 1
        elif outcome == "ur_np":
            good = len(enq) == 1 and enq[0]["port"] == env.port and enq[0]["cls"] == CPL \
                and evt == ["ur_np"]
        else:
            good = not enq and evt == ["ur_posted"] and len(disc) == 1
        if not good:
            failures.append(f"{what}: expected {outcome}, got {enq} {evt} {disc}")

    def d3hot(bridges):
        for k in range(PORTS):
            env.cfgs[k]["d3hot"] = int(k in bridges)
        env.drive_cfg()

    if env.port == 0:
        k, other = 2, 4
        d3hot([0])
        await expect(wire(mwr(mem_addr(k), 4, tag=1)), "ur_posted", what="write, upstream bridge in D3hot")
        await expect(wire(mrd(mem_addr(k), 4, tag=2)), "ur_np", what="read, upstream bridge in D3hot")
        await expect(msg(RT_ADDR, VENDOR_TYPE0, 0, mem_addr(k)), "ur_posted",
                     what="message by address, upstream bridge in D3hot")
        await expect(completion(0x20 * k, 3), "forward_cpl", k, "completion, upstream bridge in D3hot")
        await expect(wire(cfg(TlpType.CFG_READ_0, UP_BUS, 0, 0)), "local", what="Type 0 to the upstream bridge")
        await expect(wire(cfg(TlpType.CFG_READ_1, INT_BUS, k - 1, 0)), "local",
                     what="Type 1 to a downstream bridge, upstream bridge in D3hot")
        await expect(wire(cfg(TlpType.CFG_READ_1, 0x20 * k, 0, 0)), "forward", k,
                     what="Type 1 below, only the upstream bridge in D3hot")

        d3hot([k])
        await expect(wire(mwr(mem_addr(k), 4, tag=4)), "ur_posted", what="write to a bridge in D3hot")
        await expect(wire(mrd(((0x100000 + 0x10 * k) << 20) + 0x80, 2, tag=5)), "ur_np",
                     what="64-bit read to a bridge in D3hot")
        await expect(msg(RT_ADDR, VENDOR_TYPE0, 0, mem_addr(k)), "ur_posted",
                     what="message by address to a bridge in D3hot")
        await expect(wire(cfg(TlpType.CFG_READ_1, 0x20 * k, 0, 0)), "ur_np",
                     what="Type 1 converted through a bridge in D3hot")
        await expect(wire(cfg(TlpType.CFG_WRITE_1, 0x20 * k + 3, 0, 1, b"\x01\x00\x00\x00")), "ur_np",
                     what="Type 1 unchanged through a bridge in D3hot")
        await expect(wire(cfg(TlpType.CFG_READ_1, INT_BUS, k - 1, 0)), "local",
                     what="Type 1 to the bridge in D3hot itself")
        await expect(completion(0x20 * k, 6), "forward_cpl", k, "completion to a bridge in D3hot")
        await expect(msg(RT_ID, VENDOR_TYPE0, 0, (0x20 * k) << 56), "forward", k,
                     what="message by ID to a bridge in D3hot")
        await expect(wire(mwr(mem_addr(other), 4, tag=7)), "forward", other, what="write to a bridge in D0")
        await expect(wire(cfg(TlpType.CFG_READ_1, 0x20 * other, 0, 0)), "forward", other,
                     what="Type 1 through a bridge in D0")
    else:
        peer = 3 if env.port != 3 else 1
        host = 0x1000_0000
        d3hot([env.port])
        await expect(wire(mwr(host, 4, tag=1)), "ur_posted", what="write upstream, own bridge in D3hot")
        await expect(wire(mrd(host, 4, tag=2)), "ur_np", what="read upstream, own bridge in D3hot")
        await expect(wire(mwr(mem_addr(peer), 4, tag=3)), "ur_posted", what="peer write, own bridge in D3hot")
        await expect(msg(RT_ADDR, VENDOR_TYPE0, 0x2100, mem_addr(peer)), "ur_posted",
                     what="message by address, own bridge in D3hot")
        await expect(completion(0x05, 4), "forward_cpl", 0, "completion, own bridge in D3hot")
        await expect(msg(RT_RC, VENDOR_TYPE0, 0x2100), "forward", 0, "message to the root complex")

        d3hot([0])
        await expect(wire(mwr(host, 4, tag=5)), "ur_posted", what="write upstream, upstream bridge in D3hot")
        await expect(wire(mrd(host, 4, tag=6)), "ur_np", what="read upstream, upstream bridge in D3hot")
        await expect(wire(mwr(mem_addr(peer), 4, tag=7)), "forward", peer,
                     what="peer write, only the upstream bridge in D3hot")

        d3hot([peer])
        await expect(wire(mwr(mem_addr(peer), 4, tag=8)), "ur_posted", what="peer write to a bridge in D3hot")
        await expect(wire(mrd(mem_addr(peer), 4, tag=9)), "ur_np", what="peer read to a bridge in D3hot")
        await expect(wire(mwr(host, 4, tag=10)), "forward", 0, what="write upstream, a peer in D3hot")
    d3hot([])
    assert not failures, "\n".join(failures)
    env.check()


# -----------------------------------------------------------------------------
# Local messages
# -----------------------------------------------------------------------------
RT_BCAST, RT_LOCAL, RT_GATHER = 0b011, 0b100, 0b101
PM_NAK, PM_PME, PME_TURN_OFF, PME_TO_ACK, SET_SLOT_POWER = 0x14, 0x18, 0x19, 0x1B, 0x50


def msgd(route: int, code: int, requester: int, payload: bytes, target: int = 0) -> bytes:
    """Message with data; payload is whole dwords in wire order."""
    dw0 = (0b011 << 29) | ((0b10000 | route) << 24) | (len(payload) // 4 & 0x3ff)
    dw1 = (requester << 16) | code
    head = b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, target >> 32, target & 0xFFFF_FFFF))
    return head + payload


async def message_outcome(env, data: bytes, cut: int = 0) -> tuple:
    """Send one TLP on an idle port and return (enqueues, events, discards, service events)."""
    await env.idle(4)
    marks = (len(env.enq), len(env.evt), len(env.disc), len(env.svc))
    env.send(data, cut=cut)
    await env.idle(40)
    return env.enq[marks[0]:], env.evt[marks[1]:], env.disc[marks[2]:], env.svc[marks[3]:]


@cocotb.test()
async def test_local_messages(dut):
    """INTx, power management and slot power messages by port and routing."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    failures = []
    requester = 0x2100 if env.port else 0x0000
    power_data = bytes([0x7A, 0x02, 0x00, 0x00])

    def discard(kind=SVC_NONE, **fields):
        return ("discard", kind, fields)

    unsupported = ("ur", SVC_NONE, {})
    upstream = ("upstream", SVC_NONE, {})
    if env.port == 0:
        cases = [
            ("PM_Active_State_Nak", msg(RT_LOCAL, PM_NAK, requester), discard()),
            ("Set_Slot_Power_Limit", msgd(RT_LOCAL, SET_SLOT_POWER, requester, power_data),
             discard(SVC_SLOT_POWER, power=0x27A)),
            ("Set_Slot_Power_Limit, scale 3", msgd(RT_LOCAL, SET_SLOT_POWER, requester,
                                                   bytes([0x19, 0xFF, 0xFF, 0xFF])),
             discard(SVC_SLOT_POWER, power=0x319)),
            ("Set_Slot_Power_Limit without data", msg(RT_LOCAL, SET_SLOT_POWER, requester), unsupported),
            ("Set_Slot_Power_Limit, Length 2", msgd(RT_LOCAL, SET_SLOT_POWER, requester, power_data * 2),
             unsupported),
            ("Assert_INTA", msg(RT_LOCAL, 0x20, requester), unsupported),
            ("Deassert_INTC", msg(RT_LOCAL, 0x26, requester), unsupported),
            ("PME_TO_Ack", msg(RT_GATHER, PME_TO_ACK, requester), unsupported),
            ("PM_PME", msg(RT_RC, PM_PME, requester), unsupported),
            ("vendor Type 1, local", msg(RT_LOCAL, 0x7F, requester), discard()),
        ]
    else:
        cases = [
            ("Assert_INTA", msg(RT_LOCAL, 0x20, requester), discard(SVC_ASSERT, intx=0)),
            ("Assert_INTB", msg(RT_LOCAL, 0x21, requester), discard(SVC_ASSERT, intx=1)),
            ("Deassert_INTC", msg(RT_LOCAL, 0x26, requester), discard(SVC_DEASSERT, intx=2)),
            ("Deassert_INTD", msg(RT_LOCAL, 0x27, requester), discard(SVC_DEASSERT, intx=3)),
            ("PME_TO_Ack", msg(RT_GATHER, PME_TO_ACK, requester), discard(SVC_PME_ACK)),
            ("PM_PME", msg(RT_RC, PM_PME, requester), upstream),
            ("vendor Type 1 broadcast", msg(RT_BCAST, 0x7F, requester), discard()),
            ("vendor Type 0 broadcast", msg(RT_BCAST, 0x7E, requester), unsupported),
            ("PME_Turn_Off", msg(RT_BCAST, PME_TURN_OFF, requester), unsupported),
            ("Set_Slot_Power_Limit", msgd(RT_LOCAL, SET_SLOT_POWER, requester, power_data), unsupported),
            ("PM_Active_State_Nak", msg(RT_LOCAL, PM_NAK, requester), unsupported),
            ("Assert_INTA to the root complex", msg(RT_RC, 0x20, requester), unsupported),
            ("PME_TO_Ack, local", msg(RT_LOCAL, PME_TO_ACK, requester), unsupported),
            ("PM_PME, local", msg(RT_LOCAL, PM_PME, requester), unsupported),
            ("PME_TO_Ack by ID", msg(RT_ID, PME_TO_ACK, requester, 0x40 << 56), unsupported),
        ]
    for what, data, (outcome, kind, fields) in cases:
        enq, evt, disc, svc = await message_outcome(env, data)
        if outcome == "discard":
            good = not enq and not evt and len(disc) == 1
        elif outcome == "upstream":
            good = len(enq) == 1 and enq[0]["port"] == 0 and enq[0]["cls"] == P and not evt and not disc \
                and env.chain(enq[0]["desc"]["cell0"], len(data) // 4) == data
        else:
            good = not enq and evt == ["ur_posted"] and len(disc) == 1
        if not good:
            failures.append(f"{what}: expected {outcome}, got {enq} {evt} {disc}")
        if kind == SVC_NONE:
            if svc:
                failures.append(f"{what}: unexpected service event {svc}")
        elif len(svc) != 1 or svc[0]["kind"] != kind or any(svc[0][k] != v for k, v in fields.items()) \
                or svc[0]["copies"] != 0:
            failures.append(f"{what}: service event {svc}, expected kind {kind} {fields}")

    # Malformed and overflowing local messages raise no service event
    local = msgd(RT_LOCAL, SET_SLOT_POWER, requester, power_data) if env.port == 0 \
        else msg(RT_LOCAL, 0x23, requester)
    enq, evt, disc, svc = await message_outcome(env, local + b"\0\0\0\0")
    if enq or evt != ["malformed"] or svc:
        failures.append(f"malformed local message: {enq} {evt} {svc}")
    env.cl[P] = [int(dut.o_cr_hdr.value) & 0xff, 2000]
    env.drive_cl()
    enq, evt, disc, svc = await message_outcome(env, local)
    if enq or evt != ["overflow"] or svc or disc:
        failures.append(f"overflowing local message: {enq} {evt} {disc} {svc}")
    env.cl[P] = [200, 2000]
    env.drive_cl()
    enq, evt, disc, svc = await message_outcome(env, local)
    if enq or evt or len(svc) != 1:
        failures.append(f"local message after the overflow: {enq} {evt} {svc}")
    assert not failures, "\n".join(failures)
    env.check()


# -----------------------------------------------------------------------------
# Broadcast copies, port 0
# -----------------------------------------------------------------------------
def copy_cells(data: bytes) -> int:
    return -(-len(data) // 32)


def vendor_broadcast(length_dw: int, tag: int) -> bytes:
    payload = bytes((i * 13 + tag) & 0xff for i in range(4 * length_dw))
    return msgd(RT_BCAST, 0x7E, 0x0000, payload, target=0x1234_0000_0000_0000 | tag)


async def settle(env, cycles: int = 60):
    await env.idle(cycles)
    waited = 0
    while env.repl_out and not env.repl_hold:
        await RisingEdge(env.dut.i_clk)
        waited = env.watchdog(waited, "copies returned")


def check_copies(env, enq, data, mask, failures, what):
    """Copies of data in port order, each a whole chain of its own cells."""
    ports = [k for k in range(1, PORTS) if mask >> k & 1]
    credits = (len(data) // 4 - 4 + 3) // 4
    if [e["port"] for e in enq] != ports:
        failures.append(f"{what}: copies went to {[e['port'] for e in enq]}, expected {ports}")
        return
    seen = set()
    for index, item in enumerate(enq):
        desc = item["desc"]
        want_src, want_data = (0, credits) if index == 0 else (SRC_REPL, copy_cells(data))
        if item["cls"] != P or desc["dwords"] != len(data) // 4 or desc["tx_data"] != credits \
                or desc["stamp_src"] != 0 or desc["ret_cls"] != P \
                or (desc["ret_src"], desc["ret_data"]) != (want_src, want_data):
            failures.append(f"{what}: copy {index} descriptor {item}")
        if env.chain(desc["cell0"], desc["dwords"]) != data:
            failures.append(f"{what}: copy {index} bytes differ")
        cells = [desc["cell0"]]
        while len(cells) < copy_cells(data):
            cells.append(env.cells[cells[-1]][1]["next0"])
        if len(cells) > 1 and desc["cell1"] != cells[1]:
            failures.append(f"{what}: copy {index} names {desc['cell1']} as its second cell")
        if any(env.cells[cells[i]][1]["next1"] != cells[i + 2] for i in range(len(cells) - 2)):
            failures.append(f"{what}: copy {index} links two cells ahead wrongly")
        if seen & set(cells):
            failures.append(f"{what}: copy {index} shares cells with another copy")
        seen |= set(cells)


@cocotb.test()
async def test_broadcast_copies(dut):
    """Broadcasts to every link mask, header only and with data up to 512 bytes."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port != 0:
        return
    env.gnt_rate = 0.7
    env.up_rate = 0.8
    failures = []
    tag = 0
    for mask in range(0, 1 << PORTS, 2):
        for length in (0, 1, 8, 128):
            tag += 1
            data = msg(RT_BCAST, PME_TURN_OFF, 0x0000) if length == 0 else vendor_broadcast(length, tag)
            await settle(env)
            dut.i_port_up.value = mask | 1
            marks = (len(env.enq), len(env.evt), len(env.disc), len(env.svc), len(env.ret))
            env.send(data)
            await settle(env)
            enq, evt, disc, svc, ret = (env.enq[marks[0]:], env.evt[marks[1]:], env.disc[marks[2]:],
                                        env.svc[marks[3]:], env.ret[marks[4]:])
            what = f"mask {mask:05b} length {length}"
            if evt or disc:
                failures.append(f"{what}: events {evt} discards {disc}")
            if mask:
                check_copies(env, enq, data, mask, failures, what)
                if ret:
                    failures.append(f"{what}: credits returned {ret}")
            elif enq or ret != [(P, (length + 3) // 4)]:
                failures.append(f"{what}: not discarded quietly ({enq}, {ret})")
            want_svc = [dict(kind=SVC_TURN_OFF, intx=0, power=0, copies=mask >> 1)] if length == 0 else []
            if svc != want_svc:
                failures.append(f"{what}: service events {svc}, expected {want_svc}")
    dut.i_port_up.value = (1 << PORTS) - 1
    assert env.repl_peak <= REPL_CELLS, f"{env.repl_peak} reserve cells out"
    assert not failures, "\n".join(failures[:10])
    env.check()


@cocotb.test()
async def test_broadcast_then_requests(dut):
    """Copies are enqueued before the TLPs that follow the broadcast at once."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port != 0:
        return
    env.ready_rate = 0.5
    data = vendor_broadcast(16, 3)
    write = wire(mwr(mem_addr(4) + 0x40, 4, tag=4))
    read = wire(mrd(mem_addr(2) + 0x80, 4, tag=5))
    for item in (data, write, read, data):
        env.send(item)
    await settle(env)
    env.check()
    order = [(e["port"], e["cls"]) for e in env.enq]
    want = [(k, P) for k in range(1, PORTS)] + [(4, P), (2, NP)] + [(k, P) for k in range(1, PORTS)]
    assert order == want, order
    failures = []
    check_copies(env, env.enq[:4], data, 0b11110, failures, "first broadcast")
    check_copies(env, env.enq[6:], data, 0b11110, failures, "second broadcast")
    assert env.chain(env.enq[4]["desc"]["cell0"], len(write) // 4) == write
    assert not failures, "\n".join(failures)
    assert not env.evt and not env.disc


@cocotb.test()
async def test_broadcast_reserve(dut):
    """A broadcast whose copies do not fit the reserve waits, and later TLPs behind it."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port != 0:
        return
    env.repl_hold = True
    big = vendor_broadcast(128, 1)
    small = vendor_broadcast(1, 2)
    write = wire(mwr(mem_addr(3) + 0x40, 4, tag=3))
    env.send(big)
    await env.idle(80)
    assert len(env.enq) == 4 and sum(c for _, c in env.repl_out) == REPL_CELLS, env.enq
    env.send(small)
    env.send(write)
    for _ in range(300):
        await RisingEdge(dut.i_clk)
    assert len(env.enq) == 4, "a broadcast went ahead with the reserve full"
    assert env.stalls > 0
    env.repl_hold = False
    await settle(env)
    env.check()
    assert [e["port"] for e in env.enq] == [1, 2, 3, 4, 1, 2, 3, 4, 3], env.enq
    failures = []
    check_copies(env, env.enq[4:8], small, 0b11110, failures, "broadcast after the wait")
    assert not failures, "\n".join(failures)
    assert env.chain(env.enq[8]["desc"]["cell0"], len(write) // 4) == write


@cocotb.test()
async def test_broadcast_malformed(dut):
    """A malformed broadcast discards every copy's chain and returns credits and reserve."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    if env.port != 0:
        return
    env.gnt_rate = 0.6
    failures = []
    for mask, length, cut in ((0b11110, 128, 3), (0b10100, 40, 20), (0b01000, 9, 1), (0b11010, 1, 0)):
        await settle(env)
        dut.i_port_up.value = mask | 1
        marks = (len(env.enq), len(env.evt), len(env.disc), len(env.svc), len(env.ret), len(env.writes))
        data = msgd(RT_BCAST, PME_TURN_OFF, 0, bytes(i & 0xff for i in range(4 * length)))
        if cut == 0:
            data += b"\0" * 8
        env.send(data, cut=cut)
        await settle(env)
        enq, evt, disc, svc, ret, written = (env.enq[marks[0]:], env.evt[marks[1]:], env.disc[marks[2]:],
                                             env.svc[marks[3]:], env.ret[marks[4]:], env.writes[marks[5]:])
        copies = bin(mask).count("1")
        what = f"mask {mask:05b} length {length} cut {cut}"
        if enq or svc or evt != ["malformed"] or ret != [(P, (length + 3) // 4)]:
            failures.append(f"{what}: {enq} {svc} {evt} {ret}")
        per_copy = len(written) // copies
        if len(disc) != copies or len(written) != per_copy * copies:
            failures.append(f"{what}: {len(disc)} discards of {len(written)} written cells")
            continue
        freed = set()
        for cell0, cell1, count in disc:
            chain = [cell0]
            while len(chain) < count:
                chain.append(env.cells[chain[-1]][1]["next0"])
            if count != per_copy or (count > 1 and cell1 != chain[1]):
                failures.append(f"{what}: discard {(cell0, cell1, count)} of chain {chain}")
            freed |= set(chain)
        if freed != set(written):
            failures.append(f"{what}: discarded {sorted(freed)}, written {sorted(written)}")
    dut.i_port_up.value = (1 << PORTS) - 1
    await settle(env)
    # The whole reserve is back: a 512-byte broadcast to four ports goes through
    env.repl_hold = True
    env.send(vendor_broadcast(128, 9))
    await env.idle(120)
    assert len(env.enq) == 4, "reserve not returned by the discarded copies"
    env.repl_hold = False
    await settle(env)
    assert not failures, "\n".join(failures)
    env.check()


# -----------------------------------------------------------------------------
# TLP prefixes
# -----------------------------------------------------------------------------
def prefixed(data: bytes, count: int) -> bytes:
    """count TLP prefix dwords (Fmt 100b), End-End and Local in turn, ahead of data."""
    return b"".join(bytes([0x9E if i % 2 else 0x8E, 0x5A, i, 0xC3]) for i in range(count)) + data


def received(dut) -> list:
    """Header and data credits received per class, from the receive counts."""
    hdr = int(dut.o_cr_hdr.value)
    data = int(dut.o_cr_data.value)
    return [(hdr >> (8 * c) & 0xff, data >> (12 * c) & 0xfff) for c in range(3)]


async def prefix_outcomes(env, cases: list, overflow_counts: tuple) -> list:
    """Send each prefixed case on an idle port and check the credits it consumes
    and returns; then the overflow cases with no posted header credit left, and
    an ordinary write. Returns the failures."""
    dut = env.dut
    target = 2 if env.port != 2 else 3
    failures = []
    for what, data, cls, credits in cases:
        before = received(dut)
        ret_mark = len(env.ret)
        enq, evt, disc = await outcome_of(env, data)
        after = received(dut)
        ret = env.ret[ret_mark:]
        want = list(before)
        if cls is not None:
            want[cls] = ((before[cls][0] + 1) & 0xff, (before[cls][1] + credits) & 0xfff)
        want_ret = [] if cls is None else [(cls, credits)]
        if enq or disc or evt != ["malformed"] or ret != want_ret or after != want:
            failures.append(f"{what}: {enq} {disc} {evt}, returned {ret}, counts {before} to {after}")

    env.cl[P] = [received(dut)[P][0], 2000]
    env.drive_cl()
    for count in overflow_counts:
        before = received(dut)
        ret_mark = len(env.ret)
        enq, evt, disc = await outcome_of(env, prefixed(wire(mwr(mem_addr(target), 1)), count))
        if enq or evt != ["overflow"] or env.ret[ret_mark:] or received(dut) != before:
            failures.append(f"{count} prefixes beyond the credits: {enq} {evt} {env.ret[ret_mark:]}")
    env.cl[P] = [200, 2000]
    env.drive_cl()

    data = wire(mwr(mem_addr(target) + 0x40, 9, tag=9))
    enq, evt, disc = await outcome_of(env, data)
    if len(enq) != 1 or evt or env.chain(enq[0]["desc"]["cell0"], len(data) // 4) != data:
        failures.append(f"write after the prefixed TLPs: {enq} {evt}")
    return failures


@cocotb.test()
async def test_prefix_credits(dut):
    """A TLP behind prefix dwords is malformed and consumes and returns the
    credits of the header behind them, or is a receiver overflow beyond the
    advertisement. A TLP that ends before that header consumes nothing."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.ret_rate = 0.5
    last = env.beat_dw - 1
    target = 2 if env.port != 2 else 3
    cpl_bus = 0x20 * target + 1 if env.port == 0 else 0x05
    reserved = bytes([0x03, 0, 0, 1]) + bytes(8)
    cases = [(f"{count} prefixes, one-dword write", prefixed(wire(mwr(mem_addr(target), 1)), count), P, 1)
             for count in sorted({1, 2, last})]
    cases += [
        ("1 prefix, 64-dword write", prefixed(wire(mwr(mem_addr(target), 64, tag=3)), 1), P, 16),
        (f"{last} prefixes, 4-dword read", prefixed(wire(mrd(mem_addr(target), 4, tag=4)), last), NP, 0),
        ("2 prefixes, completion", prefixed(completion(cpl_bus, 5), 2), CPL, 1),
        (f"{last} prefixes, message", prefixed(msg(RT_RC, VENDOR_TYPE0, 0x2100), last), P, 0),
        ("1 prefix, message with data", prefixed(msgd(RT_RC, VENDOR_TYPE0, 0x2100, bytes(40)), 1), P, 3),
        ("2 prefixes, one-dword write with digest", prefixed(wire(mwr(mem_addr(target), 1, td=True)), 2),
         P, 1),
        ("prefixes only", prefixed(b"", 2), None, 0),
        ("1 prefix, reserved Type", prefixed(reserved, 1), None, 0),
    ]
    failures = await prefix_outcomes(env, cases, (1,))
    assert not failures, "\n".join(failures)
    env.check()


@cocotb.test()
async def test_prefix_credits_later_beat(dut):
    """As test_prefix_credits, with the header behind the prefixes starting in
    the second beat or later."""
    env = IngressEnv(dut)
    dut = env.dut
    await env.start()
    env.ret_rate = 0.5
    beat = env.beat_dw
    target = 2 if env.port != 2 else 3
    cpl_bus = 0x20 * target + 1 if env.port == 0 else 0x05
    cases = [(f"{count} prefixes, one-dword write", prefixed(wire(mwr(mem_addr(target), 1)), count), P, 1)
             for count in (beat, beat + 1, 2 * beat - 1, 2 * beat, 2 * beat + 3)]
    cases += [
        (f"{beat} prefixes, 4-dword read", prefixed(wire(mrd(mem_addr(target), 4, tag=4)), beat), NP, 0),
        (f"{beat + 2} prefixes, completion", prefixed(completion(cpl_bus, 5), beat + 2), CPL, 1),
        ("prefixes only, three beats", prefixed(b"", 2 * beat + 1), None, 0),
    ]
    failures = await prefix_outcomes(env, cases, (beat + 1,))
    assert not failures, "\n".join(failures)
    env.check()


@cocotb.test()
async def test_prefix_mixed_traffic(dut):
    """Prefixed TLPs of every length among ordinary writes, with grant waits and
    backpressure, and on a pair from both members at once, so later beats
    compete with the partner's headers for the decoder."""
    if int(dut.MEMBERS.value) > 1:
        envs = await pair_envs(dut)
    else:
        envs = [IngressEnv(dut)]
        await envs[0].start()
    plans = []
    for env in envs:
        env.gnt_rate = 0.7
        env.ready_rate = 0.7
        env.ret_rate = 0.5
        target = 2 if env.port != 2 else 3
        sent, returns, forwarded = [], [], 0
        for i in range(60):
            if env.rng.random() < 0.5:
                length = env.rng.choice([1, 4, 9, 33])
                data = wire(mwr(mem_addr(target) + 0x10 * i, length, tag=i))
                sent.append(data)
                forwarded += (length + 3) // 4
            else:
                count = env.rng.randint(1, 2 * env.beat_dw + 2)
                length = env.rng.choice([1, 8, 40])
                data = prefixed(wire(mwr(mem_addr(target), length, tag=i)), count)
                returns.append((P, (length + 3) // 4))
            env.send(data)
        plans.append((env, sent, returns, forwarded))
    for env in envs:
        await env.idle(300)
    for env, sent, returns, forwarded in plans:
        env.check()
        assert len(env.enq) == len(sent), f"port {env.port}: {len(env.enq)} of {len(sent)} enqueued"
        for item, data in zip(env.enq, sent):
            assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == data, "stored bytes differ"
        assert env.ret == returns, f"port {env.port}: returned {env.ret}, expected {returns}"
        assert env.evt == ["malformed"] * len(returns) and not env.disc, (env.evt, env.disc)
        want = sum(credits for _, credits in returns) + forwarded
        assert received(env.dut)[P] == ((len(sent) + len(returns)) & 0xff, want & 0xfff)


# -----------------------------------------------------------------------------
# Shared decoder of a downstream pair
# -----------------------------------------------------------------------------
PAIR_RATE = 0.9          # TLPs per cycle, both members at full stream rate


async def pair_envs(dut):
    """Both members of a pair, or None on a single-port build."""
    if int(dut.MEMBERS.value) < 2:
        dut._log.info("single-port build, the pair cases do not apply")
        return None
    first = IngressEnv(dut, 0)
    second = IngressEnv(dut, 1)
    await second.start(partner=first)
    return first, second


def check_single_beats(env, target: int, sent: list):
    env.check()
    assert len(env.enq) == len(sent), f"port {env.port}: {len(env.enq)} of {len(sent)} enqueued"
    for item, data in zip(env.enq, sent):
        assert item["port"] == target and item["cls"] == P
        assert item["desc"]["stamp_src"] == env.port
        assert env.chain(item["desc"]["cell0"], item["desc"]["dwords"]) == data, "stored bytes differ"


@cocotb.test()
async def test_pair_alone_at_stream_rate(dut):
    """Each member alone takes one-beat TLPs every cycle through the shared decoder."""
    envs = await pair_envs(dut)
    if envs is None:
        return
    for env in envs:
        target = 3 if env.port != 3 else 4
        sent = [wire(mwr(mem_addr(target) + 4 * i, 1, tag=i)) for i in range(60)]
        for data in sent:
            env.send(data)
        await env.idle()
        assert env.stalls == 0, f"port {env.port} alone stalled {env.stalls} beats"
        check_single_beats(env, target, sent)


@cocotb.test()
async def test_pair_back_to_back(dut):
    """Both members offer one-beat requests every cycle, the write slot is granted
    every cycle, and the pair together takes at least PAIR_RATE TLPs per cycle."""
    envs = await pair_envs(dut)
    if envs is None:
        return
    count = 200
    sent = []
    for env in envs:
        target = 4 if env.port != 4 else 3
        sent.append([wire(mwr(mem_addr(target) + 4 * i, 1, tag=i & 0xff)) for i in range(count)])
        for data in sent[-1]:
            env.send(data)
    cycles = 0
    while any(env.beats for env in envs):
        await RisingEdge(dut.i_clk)
        cycles = envs[0].watchdog(cycles, "both members' beats taken")
    rate = 2 * count / cycles
    dut._log.info(f"pair rate: {2 * count} one-beat TLPs in {cycles} cycles, "
                  f"{rate:.3f} per cycle (stalls {envs[0].stalls} and {envs[1].stalls})")
    for env in envs:
        await env.idle()
    for env, data in zip(envs, sent):
        check_single_beats(env, 4 if env.port != 4 else 3, data)
    assert rate >= PAIR_RATE, f"pair rate {rate:.3f} below {PAIR_RATE}"
    # Neither member starves: each gets close to half of the headers
    assert abs(envs[0].stalls - envs[1].stalls) <= count // 10, "the decoder favours one member"


@cocotb.test()
async def test_pair_mixed_traffic(dut):
    """Random lengths, classes and targets on both members with grant waits and
    backpressure; every TLP is decided once with its own port's routing."""
    envs = await pair_envs(dut)
    if envs is None:
        return
    sent = [[], []]
    for env in envs:
        env.gnt_rate = 0.7
        env.ready_rate = 0.7
        for i in range(40):
            kind = env.rng.randrange(4)
            if kind == 0:
                # Its own bridge's window lies inside the upstream bridge's,
                # so the read is answered with UR on the port's own list
                data = wire(mrd(mem_addr(env.port), 1, tag=i))
                expect = ("fwd", env.port, CPL)
            elif kind == 1:
                other = env.port ^ 3 if env.port in (1, 2) else env.port ^ 7
                data = wire(mrd(mem_addr(other), 2, tag=i))
                expect = ("fwd", other, NP)
            else:
                target = env.rng.choice([k for k in range(1, PORTS) if k != env.port])
                data = wire(mwr(mem_addr(target) + 8, env.rng.choice([1, 3, 9, 40]), tag=i))
                expect = ("fwd", target, P)
            sent[env.member].append(expect)
            env.send(data)
    for env in envs:
        await env.idle(300)
    for env in envs:
        env.check()
        got = [("fwd", item["port"], item["cls"]) for item in env.enq]
        assert got == sent[env.member], f"port {env.port}: {got} against {sent[env.member]}"
        assert all(item["desc"]["stamp_src"] == env.port for item in env.enq)


@cocotb.test()
async def test_pair_link_down_while_waiting(dut):
    """Both members take a one-beat write in the same cycle, so one header waits
    for the decoder, and one member's link falls 0 to 3 cycles later. The
    waiting header still counts as busy, is decided on the old link and is
    counted as received exactly once, and the counts clear after it."""
    envs = await pair_envs(dut)
    if envs is None:
        return
    tallies = [[0], [0]]
    for env, tally in zip(envs, tallies):
        cocotb.start_soon(count_receipts(env, tally))
    sent = [[], []]
    tag = 0
    for offset in range(4):
        for victim in (envs[1], envs[0], envs[1], envs[0]):
            for env in envs:
                target = 3 if env.port != 3 else 4
                data = wire(mwr(mem_addr(target) + 4 * tag, 1, tag=tag & 0xff))
                sent[env.member].append(data)
                env.send(data)
                tag += 1
            waited = 0
            while any(env.beats for env in envs):
                await RisingEdge(dut.i_clk)
                waited = victim.watchdog(waited, "both beats taken")
            for _ in range(offset):
                await FallingEdge(dut.i_clk)
            await FallingEdge(dut.i_clk)
            victim.link = False
            dut.i_port_up.value = ((1 << PORTS) - 1) & ~(1 << victim.port)
            for _ in range(20):
                await RisingEdge(dut.i_clk)
            await FallingEdge(dut.i_clk)
            assert int(victim.dut.o_cr_hdr.value) == 0, f"port {victim.port}: counts not cleared"
            dut.i_port_up.value = (1 << PORTS) - 1
            victim.link = True
            for env in envs:
                await env.idle(10)
    for env in envs:
        await env.idle(40)
    for env, tally in zip(envs, tallies):
        check_single_beats(env, 3 if env.port != 3 else 4, sent[env.member])
        assert tally[0] == len(sent[env.member]), \
            f"port {env.port}: {tally[0]} receipts counted for {len(sent[env.member])} TLPs"
        assert not env.ret and not env.disc and not env.evt, (env.ret, env.disc, env.evt)
