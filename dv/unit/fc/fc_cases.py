# =============================================================================
# fc_cases.py : csw_fc unit tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from unit_run import field

# -----------------------------------------------------------------------------
# Figures from the specification
# -----------------------------------------------------------------------------
PORTS      = 5
P, NP, CPL = 0, 1, 2
HDR_W      = 8
DATA_W     = 12
HDR_MOD    = 1 << HDR_W
DATA_MOD   = 1 << DATA_W
POOL       = 211
STEP_CELLS = 17
MAX_CELLS  = 17                                 # one TLP of 512 bytes or less
POOL_STEPS = POOL // STEP_CELLS
LINK_LOOP  = 240
SPACING    = 17                                 # acknowledge to the next UpdateFC request
P0_SPACING = 5                                  # the same for port 0 posted
INIT       = {0: {P: (29, 464), NP: (4, 2), CPL: (17, 544)}}
for port in range(1, PORTS):
    INIT[port] = {P: (1, 32), NP: (4, 2), CPL: (1, 32)}
GROWABLE   = [(p, c) for p in range(1, PORTS) for c in (P, CPL)]


def reserve(hdr: int, data: int) -> int:
    return min(hdr + (data + min(hdr, data)) // 2, MAX_CELLS * hdr)


def cap(port: int) -> int:
    return 300 if port == 0 else 160


def steps_of(port: int, cls: int, hdr: int) -> int:
    return hdr - INIT[port][cls][0]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class FcEnv:
    """Drives csw_fc; returners hold each return until ready, and an optional
    link model acknowledges UpdateFC requests and lets partners spend what
    they have heard of."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cr = {p: {c: [0, 0] for c in (P, NP, CPL)} for p in range(PORTS)}
        self.ing_q = {p: [] for p in range(PORTS)}
        self.egr_q = {e: [] for e in range(PORTS)}
        self.offered = {p: {} for p in range(2 * PORTS)}
        self.returned = {(p, c): [0, 0] for p in range(PORTS) for c in (P, NP, CPL)}
        self.longest_wait = 0
        self.ready_at_offer = 0
        self.link_prev = 0
        self.track_cr = False
        self.next_ack = 0

        # Link model
        self.auto_ack = False
        self.ack_now = 0
        self.heard = {(p, c): list(INIT[p][c]) for p in range(PORTS) for c in (P, NP, CPL)}
        self.in_flight = []
        self.spenders = set()
        self.loop = LINK_LOOP
        self.depart = 40
        self.departures = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 1666, unit="ps").start())
        self.idle()
        self.dut.i_rst_n.value = 0
        self.dut.i_link_up.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        cocotb.start_soon(self._monitor())

    def idle(self):
        for name in ("i_upd_ack", "i_ing_ret_valid", "i_ing_ret_cls", "i_ing_ret_data",
                     "i_egr_ret_valid", "i_egr_ret_src", "i_egr_ret_cls", "i_egr_ret_data",
                     "i_pfc_valid", "i_pfc_init", "i_pfc_cls", "i_pfc_hdr", "i_pfc_data",
                     "i_tx_cons_valid", "i_tx_cons_cls", "i_tx_cons_data", "i_restart", "i_ing_busy"):
            getattr(self.dut, name).value = 0
        self.drive_cr()

    def drive_cr(self):
        hdr = 0
        data = 0
        for p in range(PORTS):
            for c in (P, NP, CPL):
                hdr |= (self.cr[p][c][0] % HDR_MOD) << ((p * 3 + c) * HDR_W)
                data |= (self.cr[p][c][1] % DATA_MOD) << ((p * 3 + c) * DATA_W)
        self.dut.i_cr_hdr.value = hdr
        self.dut.i_cr_data.value = data

    # Returns, held until ready
    def ret_ing(self, port: int, cls: int, data: int):
        self.ing_q[port].append((cls, data))
        self.drive_returns()

    def ret_egr(self, egress: int, src: int, cls: int, data: int):
        self.egr_q[egress].append((src, cls, data))
        self.drive_returns()

    def pending(self) -> int:
        return sum(len(q) for q in self.ing_q.values()) + sum(len(q) for q in self.egr_q.values())

    def drive_returns(self):
        valid = cls_word = data_word = 0
        for p, queue in self.ing_q.items():
            if queue:
                cls, data = queue[0]
                valid |= 1 << p
                cls_word |= cls << (2 * p)
                data_word |= data << (9 * p)
                self.offered[p].setdefault(id(queue[0]), self.cycle)
        self.dut.i_ing_ret_valid.value = valid
        self.dut.i_ing_ret_cls.value = cls_word
        self.dut.i_ing_ret_data.value = data_word
        valid = src_word = cls_word = data_word = 0
        for e, queue in self.egr_q.items():
            if queue:
                src, cls, data = queue[0]
                valid |= 1 << e
                src_word |= src << (3 * e)
                cls_word |= cls << (2 * e)
                data_word |= data << (6 * e)
                self.offered[PORTS + e].setdefault(id(queue[0]), self.cycle)
        self.dut.i_egr_ret_valid.value = valid
        self.dut.i_egr_ret_src.value = src_word
        self.dut.i_egr_ret_cls.value = cls_word
        self.dut.i_egr_ret_data.value = data_word

    def _transfer(self, index: int, queue: list, src: int, cls: int, data: int):
        start = self.offered[index].pop(id(queue[0]))
        if start == self.cycle:
            self.ready_at_offer += 1
        self.longest_wait = max(self.longest_wait, self.cycle - start)
        queue.pop(0)
        if src < PORTS:
            entry = self.returned[(src, cls)]
            entry[0] += 1
            entry[1] += data
            if self.track_cr:
                self.cr[src][cls] = list(entry)

    async def _monitor(self):
        """Samples each cycle just before its clock edge: handshakes and acknowledges."""
        while True:
            await ReadOnly()
            link = int(self.dut.i_link_up.value)
            ing_ready = int(self.dut.o_ing_ret_ready.value)
            egr_ready = int(self.dut.o_egr_ret_ready.value)
            for p, queue in self.ing_q.items():
                if queue and (ing_ready >> p) & 1:
                    cls, data = queue[0]
                    self._transfer(p, queue, p, cls, data)
            for e, queue in self.egr_q.items():
                if queue and (egr_ready >> e) & 1:
                    src, cls, data = queue[0]
                    self._transfer(PORTS + e, queue, src, cls, data)

            # UpdateFC sent with the limits of the acknowledge cycle; a link
            # that falls in that cycle drops it
            requests = int(self.dut.o_upd_req.value)
            for index in range(PORTS * 3):
                if (self.ack_now >> index) & 1 and (link >> (index // 3)) & 1:
                    port, cls = divmod(index, 3)
                    self.in_flight.append((self.cycle + self.loop, (port, cls), self.cl(port, cls)))
            self.next_ack = (requests & ~self.ack_now) if self.auto_ack else 0
            self.link_prev = link
            await RisingEdge(self.dut.i_clk)

    async def step(self):
        """Finish this cycle; inputs written after the return belong to the next."""
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.idle()
        self.drive_returns()

        # Partner hears limits one loop after they were sent and spends them
        arrived = [item for item in self.in_flight if item[0] <= self.cycle]
        self.in_flight = [item for item in self.in_flight if item[0] > self.cycle]
        for _, key, limit in arrived:
            self.heard[key] = list(limit)
        for key in self.spenders:
            port, cls = key
            spent = (self.heard[key][0] - self.cr[port][cls][0]) % HDR_MOD
            self.departures += [(self.cycle + self.depart, port, cls)] * spent
            self.cr[port][cls] = list(self.heard[key])
        self.drive_cr()

        # Spent credits leave the switch and return through egress 0
        due = [item for item in self.departures if item[0] <= self.cycle]
        self.departures = [item for item in self.departures if item[0] > self.cycle]
        for _, port, cls in due:
            self.ret_egr(0, port, cls, 32)
        self.ack_now = self.next_ack
        self.dut.i_upd_ack.value = self.next_ack

    def pending_for(self, port: int) -> bool:
        return bool(self.ing_q[port]) or any(item[0] == port for queue in self.egr_q.values()
                                              for item in queue)

    async def restart(self, port: int, limit: int = 200):
        """Restart a port whose link is down once its returns have been taken
        and a growth request decided before the link-down has landed, as the
        flush does; the port then starts again from its initial limits."""
        await settle(self, 12)
        for _ in range(limit):
            if not self.pending_for(port):
                break
            await self.step()
        assert not self.pending_for(port), f"port {port}: returns still pending"
        self.dut.i_restart.value = 1 << port
        await self.step()
        for c in (P, NP, CPL):
            self.returned[(port, c)] = [0, 0]

    async def drain(self, limit: int = 200):
        for _ in range(limit):
            if not self.pending():
                break
            await self.step()
        assert not self.pending(), "returns still pending"
        await settle(self, 3)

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


def expected_limit(env: FcEnv, port: int, cls: int, grown: int = 0) -> tuple[int, int]:
    hdr, data = env.returned[(port, cls)]
    return ((INIT[port][cls][0] + hdr + grown) % HDR_MOD,
            (INIT[port][cls][1] + data + 32 * grown) % DATA_MOD)


# -----------------------------------------------------------------------------
# Advertisement and returns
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
    assert int(dut.o_ing_ret_ready.value) == 0 and int(dut.o_egr_ret_ready.value) == 0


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
    env.ret_ing(2, NP, 1)
    env.ret_egr(0, 2, NP, 1)
    env.ret_egr(1, 5, CPL, 0)
    env.ret_egr(3, 2, NP, 0)
    env.ret_egr(4, 2, NP, 0)
    await env.drain()
    await ReadOnly()
    assert env.cl(2, NP) == (8, 4), f"serialized returns: {env.cl(2, NP)}"
    assert env.cl(2, CPL) == INIT[2][CPL], "a local return reached a port"
    assert env.ready_at_offer == 0, "ready rose in the cycle a return was offered"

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
    env.ret_ing(2, NP, 0)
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


@cocotb.test()
async def test_same_source_returns(dut):
    """Every egress and the ingress return port 0's posted credits in the same
    cycles, over and over; nothing is lost and nobody waits past one round."""
    env = FcEnv(dut)
    await env.start()
    env.track_cr = True
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)
    random.seed(3)

    for burst in range(60):
        env.ret_ing(0, P, random.randint(0, 32))
        for e in range(PORTS):
            env.ret_egr(e, 0, P, random.randint(0, 32))
        await settle(env, random.choice((1, 2, 6, 12)))
    await env.drain(400)
    await ReadOnly()
    assert env.cl(0, P) == expected_limit(env, 0, P), \
        f"limit {env.cl(0, P)}, returned {env.returned[(0, P)]}"
    assert env.ready_at_offer == 0, "ready rose in the cycle a return was offered"
    assert env.longest_wait <= 2 * PORTS + 1, f"a return waited {env.longest_wait} cycles"
    dut._log.info("longest wait for ready: %d cycles", env.longest_wait)


@cocotb.test()
async def test_broadcast_copy_returns(dut):
    """Returns of broadcast copies (source 6, counted in cells) mixed with
    port returns on every egress: each is taken within one round and none
    reaches a credit limit."""
    env = FcEnv(dut)
    await env.start()
    env.track_cr = True
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)
    rng = random.Random(9)
    for _ in range(400):
        for e in range(PORTS):
            if len(env.egr_q[e]) < 3 and rng.random() < 0.4:
                src = rng.choice((0, 6, 6, 5, rng.randrange(1, PORTS)))
                data = rng.randint(1, 17) if src == 6 else rng.randint(0, 32)
                env.ret_egr(e, src, P if src >= 5 else rng.choice((P, CPL)), data)
        await env.step()
    await env.drain(400)
    await ReadOnly()
    for p in range(PORTS):
        for c in (P, NP, CPL):
            grown = 0
            if (p, c) in GROWABLE:
                grown = (env.cl(p, c)[0] - expected_limit(env, p, c)[0]) % HDR_MOD
            assert env.cl(p, c) == expected_limit(env, p, c, grown), \
                f"port {p} class {c}: limit {env.cl(p, c)}, returned {env.returned[(p, c)]}"
    assert env.longest_wait <= 2 * PORTS + 1, f"a return waited {env.longest_wait} cycles"


@cocotb.test()
async def test_random_returns_with_backpressure(dut):
    """Random returns from all ten returners to random sources and classes,
    with link-downs on some ports; every accepted credit counts exactly once."""
    env = FcEnv(dut)
    await env.start()
    env.track_cr = True
    link = (1 << PORTS) - 1
    dut.i_link_up.value = link
    await settle(env, 4)
    random.seed(7)

    down = None
    for cycle in range(3000):
        for p in range(PORTS):
            if p != down and len(env.ing_q[p]) < 3 and random.random() < 0.15:
                env.ret_ing(p, random.choice((P, NP, CPL)), random.randint(0, 256))
            if len(env.egr_q[p]) < 3 and random.random() < 0.3:
                src = random.choice([q for q in range(6) if q != down])
                env.ret_egr(p, src, random.choice((P, NP, CPL)), random.randint(0, 32))
        if cycle in (1000, 2000):
            down = random.randint(1, PORTS - 1)
            link &= ~(1 << down)
            dut.i_link_up.value = link
            await env.step()
            await env.restart(down)
            for c in (P, NP, CPL):
                env.cr[down][c] = [0, 0]
            env.drive_cr()
            await settle(env, random.randint(1, 3))
            link |= 1 << down
            dut.i_link_up.value = link
            down = None
        await env.step()
    await env.drain(400)
    await ReadOnly()
    for p in range(PORTS):
        for c in (P, NP, CPL):
            grown = 0
            if (p, c) in GROWABLE:
                grown = (env.cl(p, c)[0] - expected_limit(env, p, c)[0]) % HDR_MOD
                assert grown <= 8, f"port {p} class {c} grew {grown} steps"
            assert env.cl(p, c) == expected_limit(env, p, c, grown), \
                f"port {p} class {c}: limit {env.cl(p, c)}, returned {env.returned[(p, c)]}"
    dut._log.info("longest wait for ready: %d cycles", env.longest_wait)


# -----------------------------------------------------------------------------
# Growth
# -----------------------------------------------------------------------------
async def run_until_grown(env: FcEnv, port: int, cls: int, hdr: int, limit: int) -> int | None:
    for _ in range(limit):
        await env.step()
        await ReadOnly()
        if env.cl(port, cls)[0] - env.returned[(port, cls)][0] >= hdr:
            return env.cycle
    return None


@cocotb.test()
async def test_growth_to_cap(dut):
    """A partner that spends whatever it has heard of, with its TLPs leaving
    the switch, grows to the cap of 160 cells within a few link loops, and an
    idle class does not grow."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = {(1, P)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 2)
    start = env.cycle
    done = await run_until_grown(env, 1, P, 9, 3000)
    assert done is not None, f"window reached only {env.cl(1, P)}"
    await settle(env, 1200)
    await ReadOnly()
    grown = (env.cl(1, P)[0] - expected_limit(env, 1, P)[0]) % HDR_MOD
    assert env.cl(1, P) == expected_limit(env, 1, P, grown)
    hdr, data = INIT[1][P][0] + grown, INIT[1][P][1] + 32 * grown
    assert (hdr, data) == (9, 288), f"grown window {hdr}/{data}"
    assert reserve(hdr, data) <= cap(1) < reserve(hdr + 1, data + 32)
    assert env.cl(1, CPL) == INIT[1][CPL], "an idle class grew"
    dut._log.info("floor to cap in %d cycles (%.1f link loops)",
                  done - start, (done - start) / LINK_LOOP)


@cocotb.test()
async def test_growth_pool_limit(dut):
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = set(GROWABLE)
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4000)
    await ReadOnly()

    used = 0
    steps = 0
    for p, c in GROWABLE:
        grown = steps_of(p, c, env.cl(p, c)[0] - env.returned[(p, c)][0])
        assert env.cl(p, c) == expected_limit(env, p, c, grown), f"port {p} class {c}: {env.cl(p, c)}"
        hdr, data = INIT[p][c][0] + grown, INIT[p][c][1] + 32 * grown
        assert reserve(hdr, data) <= cap(p), f"port {p} class {c} beyond its cap"
        used += reserve(hdr, data) - reserve(*INIT[p][c])
        steps += grown
    assert used <= POOL, f"pool overdrawn: {used} cells"
    assert steps == POOL_STEPS, f"{steps} steps granted, the pool holds {POOL_STEPS}"
    for p in range(PORTS):
        assert env.cl(p, NP) == INIT[p][NP], "non-posted grew"
    assert env.cl(0, P) == INIT[0][P] and env.cl(0, CPL) == INIT[0][CPL], "port 0 grew"
    dut._log.info("pool cells used by growth: %d of %d in %d steps", used, POOL, steps)

    # A restart after link-down gives the steps back, and the others take them
    freed = [steps_of(3, c, env.cl(3, c)[0] - env.returned[(3, c)][0]) for c in (P, CPL)]
    await env.step()
    dut.i_link_up.value = ((1 << PORTS) - 1) & ~(1 << 3)
    env.spenders -= {(3, P), (3, CPL)}
    env.departures = [item for item in env.departures if item[1] != 3]
    for c in (P, NP, CPL):
        env.cr[3][c] = [0, 0]
        env.heard[(3, c)] = list(INIT[3][c])
    await env.restart(3)
    await settle(env, 3000)
    await ReadOnly()
    grown = {(p, c): steps_of(p, c, env.cl(p, c)[0] - env.returned[(p, c)][0]) for p, c in GROWABLE}
    steps = sum(grown[key] for key in GROWABLE if key[0] != 3)
    at_cap = all(grown[key] == 8 for key in GROWABLE if key[0] != 3)
    assert steps == POOL_STEPS or at_cap, f"{steps} steps after port 3 freed {sum(freed)}"


@cocotb.test()
async def test_growth_with_link_flaps(dut):
    """Growth on every class while links drop for a dozen cycles at random;
    the pool and window assertions watch every cycle."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = set(GROWABLE)
    link = (1 << PORTS) - 1
    dut.i_link_up.value = link
    random.seed(11)
    for _ in range(12):
        await settle(env, random.randint(50, 700))
        port = random.randint(1, PORTS - 1)
        link &= ~(1 << port)
        dut.i_link_up.value = link
        env.spenders -= {(port, P), (port, CPL)}
        for c in (P, NP, CPL):
            env.cr[port][c] = [0, 0]
            env.heard[(port, c)] = list(INIT[port][c])
            env.returned[(port, c)] = [0, 0]
        env.departures = [item for item in env.departures if item[1] != port]
        env.in_flight = [item for item in env.in_flight if item[1][0] != port]
        queue = env.egr_q[0]
        env.egr_q[0] = queue[:1] + [item for item in queue[1:] if item[0] != port]
        # Down long enough for a return already offered to be taken
        await settle(env, random.randint(12, 16))
        await env.restart(port)
        link |= 1 << port
        dut.i_link_up.value = link
        env.spenders |= {(port, P), (port, CPL)}
    await settle(env, 2000)
    await ReadOnly()
    grown = {(p, c): (env.cl(p, c)[0] - expected_limit(env, p, c)[0]) % HDR_MOD for p, c in GROWABLE}
    for p, c in GROWABLE:
        assert env.cl(p, c) == expected_limit(env, p, c, grown[(p, c)]), f"port {p} class {c}"
        assert grown[(p, c)] <= 8, f"port {p} class {c} beyond its cap"
    assert sum(grown.values()) <= POOL_STEPS, f"{sum(grown.values())} steps granted"
    dut._log.info("steps after link flaps: %s", [grown[key] for key in GROWABLE])


@cocotb.test()
async def test_growth_needs_acknowledge(dut):
    """Growth follows what the partner has heard of: with no UpdateFC sent,
    a class grows once from its floor (heard in InitFC) and then waits."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = False
    env.spenders = {(2, CPL)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 2500)
    await ReadOnly()
    assert env.cl(2, CPL) in (expected_limit(env, 2, CPL), expected_limit(env, 2, CPL, 1)), \
        f"unheard class grew to {env.cl(2, CPL)}, returned {env.returned[(2, CPL)]}"


@cocotb.test()
async def test_no_growth_with_credits_to_spare(dut):
    """After one step from its floor, a partner that keeps one header of what
    it has heard in hand is not stalled, and its class stays as it is."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = {(4, P)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 2)
    assert await run_until_grown(env, 4, P, 2, 1000) is not None, "no first step"
    env.spenders = set()

    owed = 0
    for _ in range(3000):
        heard = env.heard[(4, P)]
        spent = env.cr[4][P]
        if heard[0] - 1 > spent[0]:
            owed += heard[0] - 1 - spent[0]
            env.cr[4][P] = [heard[0] - 1, heard[1] - 32]
            env.drive_cr()
        if owed and not env.egr_q[1]:
            env.ret_egr(1, 4, P, 32)
            owed -= 1
        await env.step()
    await env.drain()
    await ReadOnly()
    assert env.returned[(4, P)][0] > 5, "the loop did not run"
    assert env.cl(4, P) == expected_limit(env, 4, P, 1), f"class grew: {env.cl(4, P)}"


# -----------------------------------------------------------------------------
# Partner credits and refresh
# -----------------------------------------------------------------------------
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

    # UpdateFC of one class and consumption of another in one cycle
    await env.step()
    dut.i_tx_cons_valid.value = 1 << 3
    dut.i_tx_cons_cls.value = CPL << 6
    dut.i_tx_cons_data.value = 2 << 18
    await pfc(0, NP, 6, 0)
    await ReadOnly()
    assert env.avail(3, CPL) == (0, 10, 0, 250)
    assert env.avail(3, NP)[0:3] == (0, 6, 1)

    # Modular limits across the wrap of the fields
    await env.step()
    for _ in range(3):
        dut.i_tx_cons_valid.value = 1 << 3
        dut.i_tx_cons_cls.value = CPL << 6
        dut.i_tx_cons_data.value = 32 << 18
        await env.step()
    await pfc(0, CPL, (15 + 250) % HDR_MOD, (354 + 4000) % DATA_MOD)
    await ReadOnly()
    assert env.avail(3, CPL) == (0, (15 + 250 - 5) % HDR_MOD, 0, (354 + 4000 - 8 - 2 - 96) % DATA_MOD)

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
    env.cr[port][cls][0] += 1
    env.drive_cr()
    env.ret_ing(port, cls, 0)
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
        await env.restart(port)
        dut.i_link_up.value = 1 << port
        await settle(env, offset)
        distance = await return_to_request(env, port, cls)
        assert distance == steady, \
            f"return {offset} cycles after link-up: request after {distance} cycles, " \
            f"{steady} long after an acknowledge"
        assert env.cl(port, cls)[0] == INIT[port][cls][0] + 1
        await acknowledge(env, port, cls)
    dut._log.info("return to UpdateFC request: %d cycles", steady)


async def request_after_ack(env: FcEnv, port: int, cls: int) -> int:
    """A return in the cycle after an acknowledge; cycles from the acknowledge to o_upd_req."""
    await return_to_request(env, port, cls)
    await env.step()
    env.dut.i_upd_ack.value = 1 << (port * 3 + cls)
    ack_cycle = env.cycle
    await env.step()
    await return_to_request(env, port, cls)
    return env.cycle - ack_cycle


@cocotb.test()
async def test_tight_update_spacing(dut):
    """Port 0's posted class is requested 5 cycles after its acknowledge, every other class 17."""
    env = FcEnv(dut)
    await env.start()
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)

    expected = {(0, P): P0_SPACING, (0, CPL): SPACING, (3, NP): SPACING}
    for (port, cls), spacing in expected.items():
        distance = await request_after_ack(env, port, cls)
        assert distance == spacing, \
            f"port {port} class {cls}: request {distance} cycles after the acknowledge, expected {spacing}"
        await acknowledge(env, port, cls)
        await settle(env, 20)
        dut._log.info("port %d class %d: request %d cycles after the acknowledge", port, cls, distance)


# -----------------------------------------------------------------------------
# Receive idle and restart
# -----------------------------------------------------------------------------
def rx_idle(env: FcEnv, port: int) -> int:
    return (int(env.dut.o_rx_idle.value) >> port) & 1


@cocotb.test()
async def test_rx_idle_and_restart(dut):
    """A port is idle when every TLP counted by its ingress has been returned,
    returns in flight and a receipt in the last cycle of the link included.
    Limits keep counting while the link is down, and a restart loads them."""
    env = FcEnv(dut)
    await env.start()
    port = 2
    dut.i_link_up.value = 1 << port
    await settle(env, 4)
    await ReadOnly()
    assert all(rx_idle(env, p) for p in range(PORTS)), "busy after reset"

    # One TLP of each class, one per cycle, as the ingress counts them
    for cls in (P, NP, CPL):
        env.cr[port][cls][0] += 1
        env.cr[port][cls][1] += 1
        await env.step()
    await settle(env, 2)
    await ReadOnly()
    assert not rx_idle(env, port), "idle with three TLPs held"

    # Returned from both sides; idle only once the last one is added
    await env.step()
    env.ret_ing(port, P, 1)
    env.ret_egr(0, port, NP, 1)
    await env.drain()
    await ReadOnly()
    assert not rx_idle(env, port), "idle with a completion held"

    # The posted and completion floors were spent, so each grew one step
    assert env.cl(port, P) == (INIT[port][P][0] + 2, INIT[port][P][1] + 33)
    assert env.cl(port, NP) == (INIT[port][NP][0] + 1, INIT[port][NP][1] + 1)

    # A receipt in the last cycle of the link, then the ingress clears its
    # counts at the end of the cycle in which link-up falls
    await env.step()
    env.cr[port][NP][0] += 1
    env.cr[port][NP][1] += 1
    await env.step()
    dut.i_link_up.value = 0
    for c in (P, NP, CPL):
        env.cr[port][c] = [0, 0]
    await settle(env, 4)
    await ReadOnly()
    assert not rx_idle(env, port), "idle with two TLPs of the old link held"

    # Returns while the link is down still count
    await env.step()
    env.ret_egr(1, port, CPL, 1)
    await env.drain()
    await ReadOnly()
    assert not rx_idle(env, port), "the last receipt of the link was missed"
    await env.step()
    env.ret_egr(3, port, NP, 1)
    for _ in range(20):
        await env.step()
        await ReadOnly()
        if rx_idle(env, port):
            break
        assert env.pending() or int(dut.o_egr_ret_ready.value), "idle before the return was added"
    assert rx_idle(env, port), "not idle after every return"
    assert env.cl(port, NP) == (INIT[port][NP][0] + 2, INIT[port][NP][1] + 2)
    assert env.cl(port, CPL) == (INIT[port][CPL][0] + 2, INIT[port][CPL][1] + 33)

    # Restart: initial limits, partner credits cleared
    await env.step()
    dut.i_restart.value = 1 << port
    await env.step()
    await ReadOnly()
    for c in (P, NP, CPL):
        assert env.cl(port, c) == INIT[port][c], f"class {c} not restarted"
        assert env.avail(port, c) == (0, 0, 0, 0)
    assert rx_idle(env, port)

    # The new link counts from zero
    await env.step()
    dut.i_link_up.value = 1 << port
    await settle(env, 2)
    env.cr[port][P] = [1, 4]
    await settle(env, 3)
    await ReadOnly()
    assert not rx_idle(env, port)
    await env.step()
    env.ret_ing(port, P, 4)
    await env.drain()
    await ReadOnly()
    assert rx_idle(env, port)
    assert env.cl(port, P) == (INIT[port][P][0] + 2, INIT[port][P][1] + 36)


# -----------------------------------------------------------------------------
# Spent windows, shared growth and long loops
# -----------------------------------------------------------------------------
SPENT_BOUND = 1500                              # cycles, spend to grown UpdateFC


async def spend_window(env: FcEnv, port: int, cls: int):
    """The partner sends one TLP per cycle until it has spent the whole limit."""
    limit = env.cl(port, cls)[0]
    while env.cr[port][cls][0] != limit:
        await env.step()
        env.cr[port][cls][0] += 1
        env.cr[port][cls][1] += 32
        env.drive_cr()


@cocotb.test()
async def test_spent_window_grows(dut):
    """A partner spends its whole window while its TLPs stay stored, and the
    limit has not changed since the last acknowledged UpdateFC. An UpdateFC
    with a grown limit is requested within the bound, at every phase of the
    deadline, for each growable class in turn."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 4)

    holds = (40, 260, 701, 1111, 1500, 1999, 2417, 3001)
    distances = []
    for (port, cls), hold in zip(GROWABLE, holds):
        # One TLP goes through, so the last UpdateFC carries a changed limit.
        # It spends the floor, which grows one step first.
        await env.step()
        env.cr[port][cls] = [1, 32]
        env.drive_cr()
        await env.step()
        env.ret_egr(0, port, cls, 32)
        await env.drain()
        await settle(env, hold)
        await ReadOnly()
        assert env.upd_req(port, cls) == 0, "an UpdateFC is still pending before the spend"
        before = env.cl(port, cls)[0] - INIT[port][cls][0] - env.returned[(port, cls)][0]

        # Spend everything; nothing returns while the TLPs are held
        await spend_window(env, port, cls)
        spent_at = env.cycle
        grown_at = None
        while env.cycle - spent_at <= SPENT_BOUND:
            await env.step()
            await ReadOnly()
            grown = env.cl(port, cls)[0] - INIT[port][cls][0] - env.returned[(port, cls)][0]
            if env.upd_req(port, cls) and grown > before:
                grown_at = env.cycle
                break
        assert grown_at is not None, \
            f"port {port} class {cls}: no grown UpdateFC within {SPENT_BOUND} cycles of the spend"
        distances.append(grown_at - spent_at)

        # The held TLPs leave, and the grown window stays with the partner
        await env.step()
        for _ in range(env.cr[port][cls][0] - env.returned[(port, cls)][0]):
            env.ret_egr(1, port, cls, 32)
        await env.drain()
        await ReadOnly()
        grown = env.cl(port, cls)[0] - INIT[port][cls][0] - env.returned[(port, cls)][0]
        assert grown > before and env.cl(port, cls) == expected_limit(env, port, cls, grown), \
            f"port {port} class {cls}: {env.cl(port, cls)} after {before} steps"

        # The link restarts, which gives the steps back to the pool
        await env.step()
        dut.i_link_up.value = ((1 << PORTS) - 1) & ~(1 << port)
        for c in (P, NP, CPL):
            env.cr[port][c] = [0, 0]
            env.heard[(port, c)] = list(INIT[port][c])
        env.in_flight = [item for item in env.in_flight if item[1][0] != port]
        await env.restart(port)
        dut.i_link_up.value = (1 << PORTS) - 1
        await settle(env, 4)
    dut._log.info("spend to grown UpdateFC request: %s cycles", distances)


@cocotb.test()
async def test_growth_shared_evenly(dut):
    """Four posted classes stalled together share the pool evenly: each
    reaches the same window, and together they take the whole pool."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = {(p, P) for p in range(1, PORTS)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 3000)
    await ReadOnly()
    grown = {p: steps_of(p, P, env.cl(p, P)[0] - env.returned[(p, P)][0]) for p in range(1, PORTS)}
    assert sum(grown.values()) == POOL_STEPS, f"steps {grown}, the pool holds {POOL_STEPS}"
    assert max(grown.values()) - min(grown.values()) <= 1, f"uneven steps {grown}"
    dut._log.info("posted steps of ports 1 to 4: %s", list(grown.values()))


@cocotb.test()
async def test_growth_with_long_loop(dut):
    """A link loop of 340 cycles, beyond the former 288-cycle judgement, still
    grows a spending partner to its cap."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.loop = 340
    env.spenders = {(3, CPL)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 2)
    start = env.cycle
    done = await run_until_grown(env, 3, CPL, 9, 6000)
    assert done is not None, f"window reached only {env.cl(3, CPL)} with a 340-cycle loop"
    dut._log.info("floor to cap with a 340-cycle loop in %d cycles", done - start)


@cocotb.test()
async def test_reclaim_for_late_classes(dut):
    """Port 1's posted class grows alone to its cap, then ports 2 to 4 stall
    too. Port 1 gives steps back through its departing writes until the four
    classes hold the pool evenly, and every credit is still accounted."""
    env = FcEnv(dut)
    await env.start()
    env.auto_ack = True
    env.spenders = {(1, P)}
    dut.i_link_up.value = (1 << PORTS) - 1
    await settle(env, 2)
    assert await run_until_grown(env, 1, P, 9, 3000) is not None, f"port 1 reached only {env.cl(1, P)}"
    env.spenders |= {(p, P) for p in range(2, PORTS)}
    await settle(env, 5000)
    await ReadOnly()
    grown = {p: steps_of(p, P, env.cl(p, P)[0] - env.returned[(p, P)][0]) for p in range(1, PORTS)}
    windows = {p: (env.cl(p, P)[0] - env.cr[p][P][0] + (env.cr[p][P][0] - env.returned[(p, P)][0])) % HDR_MOD
               for p in range(1, PORTS)}
    dut._log.info("posted steps after the late start: %s, windows %s", grown, windows)
    assert max(windows.values()) - min(windows.values()) <= 1, f"uneven windows {windows}"
    assert sum(windows.values()) - 4 == POOL_STEPS, f"windows {windows}, the pool holds {POOL_STEPS}"


# -----------------------------------------------------------------------------
# Received counts seen one cycle late
# -----------------------------------------------------------------------------
COUNT_TO_LIMIT = 4                              # count on i_cr_hdr to grown o_cl_hdr


async def spend_one(env: FcEnv, port: int, cls: int) -> int:
    """The partner spends one more header; the cycle in which the count shows."""
    await env.step()
    env.cr[port][cls] = [env.cr[port][cls][0] + 1, env.cr[port][cls][1] + 32]
    env.drive_cr()
    return env.cycle


async def limits_after(env: FcEnv, port: int, cls: int, cycles: int) -> list[tuple[int, int]]:
    seen = []
    for _ in range(cycles):
        await env.step()
        await ReadOnly()
        seen.append(env.cl(port, cls))
    return seen


@cocotb.test()
async def test_spent_count_seen_late(dut):
    """The judgement reads the received counts one cycle late. A spent floor
    grows 4 cycles after its count shows, a link that falls in the cycle
    after the spend takes no step, and counts of the old link still present
    at the restart and in the last cycle before link-up grow nothing."""
    env = FcEnv(dut)
    await env.start()
    everything = (1 << PORTS) - 1
    dut.i_link_up.value = everything
    await settle(env, 4)
    floor = INIT[1][P]
    grown = (floor[0] + 1, floor[1] + 32)
    held = [floor] * (COUNT_TO_LIMIT - 1)

    # Floor spent within the deadline of the InitFC snapshot
    await spend_one(env, 1, P)
    limits = await limits_after(env, 1, P, 6)
    assert limits == held + [grown] * 3, f"limits after the spend: {limits}"

    # Port 3 runs 40 TLPs through, so its count is far from any snapshot
    for _ in range(40):
        await spend_one(env, 3, P)
        env.ret_ing(3, P, 32)
        await env.drain()
    await settle(env, 20)

    # Port 2's link falls in the cycle after its floor is spent
    await spend_one(env, 2, P)
    await env.step()
    dut.i_link_up.value = everything & ~0b1100
    limits = await limits_after(env, 2, P, 10)
    assert limits == [INIT[2][P]] * 10, f"step taken for a link that fell: {limits}"
    await env.step()
    env.ret_egr(1, 2, P, 32)
    await env.drain()
    await ReadOnly()
    assert env.cl(2, P) == expected_limit(env, 2, P)

    # Restart with the old counts in place; they clear at the end of the
    # last cycle before link-up
    await env.restart(2)
    await env.restart(3)
    await env.step()
    for port in (2, 3):
        for c in (P, NP, CPL):
            env.cr[port][c] = [0, 0]
    env.drive_cr()
    dut.i_link_up.value = everything
    await settle(env, 320)
    await ReadOnly()
    for port in (2, 3):
        assert env.cl(port, P) == INIT[port][P], f"port {port} grew on the new link: {env.cl(port, P)}"

    # The new link grows from its own count once the InitFC deadline is over
    await spend_one(env, 2, P)
    limits = await limits_after(env, 2, P, 6)
    assert limits == held + [grown] * 3, f"limits after the spend on the new link: {limits}"
