# =============================================================================
# test_ordering_cases.py : ordering table rows and model counterexamples
# =============================================================================

import heapq
import random

import cocotb
from cocotb.triggers import RisingEdge

from model import tlp_build as build
from model.harness import check_credits, read_limits
from model.switch_model import INIT_CREDITS
from tb.bench import HOST_BASE, requester
from tb.env import Env
from tb.pcie import RawConfig, configure_switch, mem_read, mem_window, mem_write, pref_window
from tb.starve import Feeder, Pump
from tb.stream import CLS_CPL, CLS_NP, CLS_P, credit_need, tlp_class

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
EGRESS          = 3
FIRST           = 0                              # ingress of A and B
SECOND          = 2                              # the other ingress
THIRD           = 1
FILLER          = 4                              # spends the held class's first credit
CLASS_NAMES     = ("P", "NP", "CPL")
ONE_HEADER      = {CLS_P: (1, 32), CLS_NP: (1, 8), CLS_CPL: (1, 32)}
RO_ATTR         = 0b010

# Design specification, sections 4.5 and 6.6, on an idle path
ENQUEUE_DELAY   = 4                              # last ingress beat to enqueue taken
LAUNCH_TO_VALID = 3                              # launch to first tx_valid

HOLD_CYCLES     = 600                            # more than two credit loops
LEAVE_LIMIT     = 2_000
PROMPT          = 20                             # cycles a free head may take to leave
DRAIN_LIMIT     = 20_000
SPACINGS        = range(-2, 4)                   # enqueue relative to the dequeue
TARGETS         = range(-4, 6)
SPREADS         = ((1, 2, 3), (0, 1, 2), (1, 3, 5), (2, 4, 6), (1, 2, 6), (3, 4, 5), (0, 3, 6))

# DR-08
MIX_COUNTS      = {0: 220, 1: 110, 2: 110, 4: 110}
MIX_HOLD        = 20_000                         # past the 18,000-cycle UpdateFC of every class
CELL_BYTES      = 32
POOL_STEPS = 12
GROWING         = [(port, cls) for port in (1, 2, 3, 4) for cls in (CLS_P, CLS_CPL)]


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
async def bench(dut, partner=None, watchdog: int = 200_000) -> Env:
    """Raw testbench, with one header of partner credit in the listed classes of the listed ports."""
    env = Env(dut, watchdog=watchdog)
    for port, classes in (partner or {}).items():
        init = dict(env.ports[port].link.partner_init)
        for cls in classes:
            init[cls] = ONE_HEADER[cls]
        env.ports[port].link.partner_init = init
    await env.start()
    await env.wait_link_up()
    env.config = RawConfig(env)
    await configure_switch(env.config)
    await env.drain(limit=5000)
    return env


def exact_timing(env, ports):
    """Streams at one beat per cycle, so injection and launch times are exact."""
    for port in ports:
        env.ports[port].source.rate_limit = False
        env.ports[port].sink.rate_limit = False


# -----------------------------------------------------------------------------
# TLPs, each one unique
# -----------------------------------------------------------------------------
def target(port: int, serial: int) -> int:
    if port == 0:
        return HOST_BASE + 0x40 * (serial % 0x1_0000)
    return mem_window(port)[0] + 0x1_0000 + 0x40 * (serial % 0x1_0000)


def stamp_bytes(serial: int, size: int) -> bytes:
    return bytes((serial * 37 + index * 11) & 0xFF for index in range(size))


class Maker:
    def __init__(self):
        self.serial = 0

    def _next(self) -> int:
        self.serial += 1
        return self.serial

    def write(self, src: int, dst: int) -> bytes:
        serial = self._next()
        return mem_write(target(dst, serial), stamp_bytes(serial, 4), requester(src), tag=serial & 0xFF)

    def read(self, src: int, dst: int) -> bytes:
        serial = self._next()
        return mem_read(target(dst, serial), 4, requester(src), tag=serial & 0xFF)

    def completion(self, src: int, dst: int, ro: bool = False) -> bytes:
        serial = self._next()
        return build.completion(requester(dst), requester(src), serial & 0xFF, data=stamp_bytes(serial, 4),
                                attr=RO_ATTR if ro else 0)

    def make(self, cls: int, src: int, dst: int, ro: bool = False) -> bytes:
        if cls == CLS_P:
            return self.write(src, dst)
        if cls == CLS_NP:
            return self.read(src, dst)
        return self.completion(src, dst, ro)


def name(cls: int, ro: bool = False) -> str:
    return CLASS_NAMES[cls] + (" with RO" if ro else "")


# -----------------------------------------------------------------------------
# Injection and transmit records
# -----------------------------------------------------------------------------
def inject(env, port: int, data: bytes):
    offer = env.send(port, data)
    offer.sent_cycle = env.cycle
    return offer


async def accepted(env, *offers):
    await env.wait_until(lambda: all(offer.accepted >= 0 for offer in offers), LEAVE_LIMIT, "TLPs to be accepted")


def sent(env, port: int, data: bytes):
    for item in env.ports[port].sink.received:
        if item.data == data:
            return item
    return None


async def wait_sent(env, port: int, data: bytes, limit: int = LEAVE_LIMIT, what: str = "a TLP"):
    await env.wait_until(lambda: sent(env, port, data) is not None, limit, f"{what} to leave port {port}")
    return sent(env, port, data)


def launch(item) -> int:
    return item.first_valid - LAUNCH_TO_VALID


def enqueue(offer) -> int:
    return offer.accepted + ENQUEUE_DELAY


async def at_cycles(env, actions):
    """Run (cycle, action) pairs in cycle order."""
    for cycle, action in sorted(actions, key=lambda pair: pair[0]):
        while env.cycle < cycle:
            await RisingEdge(env.dut.i_clk)
        action()


# -----------------------------------------------------------------------------
# Partner credits returned only when granted
# -----------------------------------------------------------------------------
class CreditGate:
    """The partner of one port frees buffers of one class only when told.

    Its limits are counted here as absolute values, so a grant can run ahead
    of the TLPs the partner has received, and on opening the partner's own
    count is raised to match, so no later UpdateFC lowers a limit. Gates on
    one link chain their filters, so an open gate stays in the chain and
    passes everything.
    """

    def __init__(self, env, port: int, cls: int):
        self.env = env
        self.port = port
        self.cls = cls
        self.link = env.ports[port].link
        self.original = self.link.schedule_pfc

        kept = [event for event in self.link.events if event[2] != cls or event[5]]
        heapq.heapify(kept)
        self.link.events = kept
        self.link.schedule_pfc = self._schedule
        self.active = True

        # Returns already on their way are delivered now
        self.hdr, self.data = self.link.partner_alloc[cls]
        self.grant_cycle = -1
        self.original(env.cycle, cls, self.hdr, self.data)

    def _schedule(self, cycle, cls, hdr, data, init=False):
        if self.active and cls == self.cls and not init:
            return
        self.original(cycle, cls, hdr, data, init)

    def available(self) -> int:
        return self.link.partner_view[self.cls].available()[0]

    def grant(self, headers: int = 1):
        self.hdr += headers
        self.data += 64 * headers
        self.grant_cycle = self.env.cycle
        self.original(self.env.cycle, self.cls, self.hdr, self.data)

    def open(self):
        freed = self.link.partner_alloc[self.cls]
        freed[0] = max(freed[0], self.hdr)
        freed[1] = max(freed[1], self.data)
        self.active = False
        self.original(self.env.cycle, self.cls, freed[0], freed[1])


async def hold_class(env, maker, port: int, cls: int) -> CreditGate:
    """Gate a class and spend its one partner header with a TLP from the filler port."""
    gate = CreditGate(env, port, cls)
    source = FILLER if port != FILLER else SECOND
    filler = maker.make(cls, source, port)
    await ingress_ready(env, [(source, cls, 1)])
    inject(env, source, filler)
    await wait_sent(env, port, filler, what="the filler")
    await env.wait_until(lambda: gate.available() == 0, 100, f"port {port} {CLASS_NAMES[cls]} credits to run out")
    return gate


async def ingress_ready(env, needs):
    """Wait until each (port, class, headers) has that many of the core's headers left at the partner."""
    def ready():
        for port, cls, headers in needs:
            view = env.ports[port].link.core_view[cls]
            if view is None or view.available()[0] < headers:
                return False
        return True
    await env.wait_until(ready, LEAVE_LIMIT, "the core's credits to return to the sending ports")


async def calibrate(env, maker, gate, cls: int, source: int) -> tuple[int, int]:
    """Cycles from a grant to the launch it allows, and from a send to its last beat accepted."""
    data = maker.make(cls, source, gate.port)
    await ingress_ready(env, [(source, cls, 1)])
    offer = inject(env, source, data)
    await accepted(env, offer)
    await env.cycles(12)
    gate.grant(1)
    item = await wait_sent(env, gate.port, data, what="the calibration TLP")
    await env.cycles(12)
    return launch(item) - gate.grant_cycle, offer.accepted - offer.sent_cycle


# -----------------------------------------------------------------------------
# Ordering table rows
# -----------------------------------------------------------------------------
async def row_phase(env, maker, cls_a: int, cls_b: int, held: int, b_passes: bool, ro: bool = False):
    """A then B from FIRST and B's class from SECOND to EGRESS, with one class held.

    Returns True when A left first.
    """
    gate = await hold_class(env, maker, EGRESS, held)
    await ingress_ready(env, [(FIRST, cls_a, 1), (FIRST, cls_b, 2), (SECOND, cls_b, 1)])
    first = maker.make(cls_a, FIRST, EGRESS)
    other = maker.make(cls_b, SECOND, EGRESS, ro)
    later = maker.make(cls_b, FIRST, EGRESS, ro)

    # SECOND's TLP goes ahead of B in B's list
    offers = [inject(env, FIRST, first), inject(env, SECOND, other)]
    await accepted(env, *offers)
    await env.cycles(16)
    await accepted(env, inject(env, FIRST, later))
    await env.cycles(HOLD_CYCLES)

    def seen(data):
        return sent(env, EGRESS, data) is not None

    row = f"{name(cls_a)} then {name(cls_b, ro)} with {CLASS_NAMES[held]} held"
    problems = []
    if seen(first) != (held != cls_a):
        problems.append(f"A ({name(cls_a)}) {'left' if seen(first) else 'did not leave'} during the hold")
    if seen(other) != (held != cls_b):
        problems.append(f"the {name(cls_b, ro)} TLP from port {SECOND} "
                        f"{'left' if seen(other) else 'did not leave'} during the hold")
    if held == cls_a and cls_b != cls_a:
        if seen(later) != b_passes:
            problems.append(f"B ({name(cls_b, ro)}) {'passed' if seen(later) else 'did not pass'} the held A")
    elif held == cls_b and seen(later):
        problems.append("B left with its own class held")

    gate.open()
    await env.drain(limit=DRAIN_LIMIT)
    order = [item.data for item in env.ports[EGRESS].sink.received]
    a_first = order.index(first) < order.index(later)
    env.log.info(f"row {row}: {'A' if a_first else 'B'} left first")
    assert not problems, f"{row}: " + "; ".join(problems)
    return a_first


async def ordering_row(dut, phases):
    held = {phase[2] for phase in phases}
    env = await bench(dut, partner={EGRESS: tuple(held)})
    maker = Maker()
    orders = []
    for cls_a, cls_b, held, b_passes, ro in phases:
        orders.append(await row_phase(env, maker, cls_a, cls_b, held, b_passes, ro))
    env.finish()
    check_credits(env)
    return orders


@cocotb.test()
async def test_order_posted_posted(dut):
    """Row 1: a write held by posted credits keeps a later write of its port behind it."""
    orders = await ordering_row(dut, [(CLS_P, CLS_P, CLS_P, False, False)])
    assert orders == [True]


@cocotb.test()
async def test_order_posted_nonposted(dut):
    """Row 2: a read waits for an earlier held write of its port, not for one of another port."""
    orders = await ordering_row(dut, [(CLS_P, CLS_NP, CLS_P, False, False)])
    assert orders == [True]


@cocotb.test()
async def test_order_posted_completion(dut):
    """Row 3: a completion waits for an earlier held write of its port unless it has Relaxed Ordering."""
    orders = await ordering_row(dut, [(CLS_P, CLS_CPL, CLS_P, False, False), (CLS_P, CLS_CPL, CLS_P, True, True)])
    assert orders == [True, False]


@cocotb.test()
async def test_order_nonposted_posted(dut):
    """Row 4: a write passes an earlier read held by non-posted credits."""
    orders = await ordering_row(dut, [(CLS_NP, CLS_P, CLS_NP, True, False)])
    assert orders == [False]


@cocotb.test()
async def test_order_nonposted_nonposted(dut):
    """Row 5: reads of one port leave in order."""
    orders = await ordering_row(dut, [(CLS_NP, CLS_NP, CLS_NP, False, False)])
    assert orders == [True]


@cocotb.test()
async def test_order_nonposted_completion(dut):
    """Row 6: a completion passes an earlier read held by non-posted credits."""
    orders = await ordering_row(dut, [(CLS_NP, CLS_CPL, CLS_NP, True, False)])
    assert orders == [False]


@cocotb.test()
async def test_order_completion_posted(dut):
    """Row 7: a write passes an earlier completion held by completion credits."""
    orders = await ordering_row(dut, [(CLS_CPL, CLS_P, CLS_CPL, True, False)])
    assert orders == [False]


@cocotb.test()
async def test_order_completion_nonposted(dut):
    """Row 8: a completion and a later read leave in either order, as either class is held."""
    orders = await ordering_row(dut, [(CLS_CPL, CLS_NP, CLS_CPL, True, False),
                                      (CLS_CPL, CLS_NP, CLS_NP, False, False)])
    assert orders == [False, True]


@cocotb.test()
async def test_order_completion_completion(dut):
    """Row 9: forwarded completions of one port leave in order."""
    orders = await ordering_row(dut, [(CLS_CPL, CLS_CPL, CLS_CPL, False, False)])
    assert orders == [True]


# -----------------------------------------------------------------------------
# Enqueue next to a dequeue on one list (counterexamples 1 and 9, DR-03)
# -----------------------------------------------------------------------------
async def spacing_sweep(env, maker, cls: int, depth: int, one_credit: bool = False, source: int = 0):
    """Heads queued, then the next TLP enqueued from 4 cycles before to 5 after the first launch.

    With one_credit the partner returns one header per queued head only, and
    the next TLP must wait for a later grant. Returns the spacings reached.
    """
    gate = await hold_class(env, maker, EGRESS, cls)
    grant_delay, lag = await calibrate(env, maker, gate, cls, source)
    label = f"{CLASS_NAMES[cls]} list, depth {depth}{', one credit' if one_credit else ''}"
    reached = {}
    for spacing in TARGETS:
        heads = [maker.make(cls, source, EGRESS) for _ in range(depth)]
        await ingress_ready(env, [(source, cls, depth + 1)])
        await accepted(env, *[inject(env, source, data) for data in heads])
        await env.cycles(12)

        later = maker.make(cls, source, EGRESS)
        grant_cycle = env.cycle + 20
        send_cycle = grant_cycle + grant_delay + spacing - ENQUEUE_DELAY - lag
        offer = {}
        await at_cycles(env, [
            (grant_cycle, lambda: gate.grant(depth if one_credit else depth + 1)),
            (send_cycle, lambda: offer.update(later=inject(env, source, later))),
        ])
        await accepted(env, offer["later"])
        items = [await wait_sent(env, EGRESS, data, what="a queued head") for data in heads]
        reached_spacing = enqueue(offer["later"]) - launch(items[0])

        # Without a credit the next TLP waits for the partner's UpdateFC
        if one_credit:
            await env.cycles(60)
            assert sent(env, EGRESS, later) is None, \
                f"{label}: TLP enqueued at spacing {reached_spacing} left without a partner credit"
            gate.grant(1)
            item = await wait_sent(env, EGRESS, later, what="the TLP behind the heads")
            assert launch(item) > gate.grant_cycle, f"{label}: TLP launched before its credit was granted"
            wait = launch(item) - gate.grant_cycle - grant_delay
        else:
            item = await wait_sent(env, EGRESS, later, what="the TLP behind the heads")
            wait = launch(item) - max(enqueue(offer["later"]) + 1, launch(items[-1]) + 1)
        copies = [entry.data for entry in env.ports[EGRESS].sink.received].count(later)
        assert copies == 1, f"{label}: TLP enqueued at spacing {reached_spacing} sent {copies} times"
        reached[reached_spacing] = wait
        assert wait <= PROMPT, (f"{label}: TLP enqueued at spacing {reached_spacing} launched {wait} cycles "
                                f"after it could have")
        await env.cycles(12)

    env.log.info(f"{label}: spacing -> extra launch wait {dict(sorted(reached.items()))}")
    missing = [spacing for spacing in SPACINGS if spacing not in reached]
    assert not missing, f"{label}: spacings {missing} not reached (reached {sorted(reached)})"
    gate.open()
    return reached


@cocotb.test()
async def test_cex01_bypass_at_dequeue(dut):
    """Counterexample 1: a write enqueued from 2 cycles before to 3 after the launch of the write ahead."""
    env = await bench(dut, partner={EGRESS: (CLS_P,)})
    exact_timing(env, (0, EGRESS))
    maker = Maker()
    for depth in (1, 2):
        await spacing_sweep(env, maker, CLS_P, depth)
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


@cocotb.test()
async def test_cex09_credit_seen_at_once(dut):
    """Counterexample 9: with one posted credit, a write made head by the bypass waits for UpdateFC."""
    env = await bench(dut, partner={EGRESS: (CLS_P,)})
    exact_timing(env, (0, EGRESS))
    maker = Maker()
    await spacing_sweep(env, maker, CLS_P, 1, one_credit=True)
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


@cocotb.test()
async def test_dr03_back_to_back_one_list(dut):
    """DR-03: reads and completions to one endpoint at every enqueue-to-dequeue spacing."""
    env = await bench(dut, partner={EGRESS: (CLS_NP, CLS_CPL)})
    exact_timing(env, (0, EGRESS))
    maker = Maker()
    for cls in (CLS_NP, CLS_CPL):
        for depth in (1, 2, 3):
            await spacing_sweep(env, maker, cls, depth)
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


# -----------------------------------------------------------------------------
# Counterexample 2: stamp compared for equality
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cex02_request_after_posted_passes(dut):
    """Counterexample 2: a read held for credits, a later write of its port passes, the read still leaves."""
    env = await bench(dut, partner={0: (CLS_NP,)})
    exact_timing(env, (THIRD, 0))
    maker = Maker()
    gate = await hold_class(env, maker, 0, CLS_NP)
    grant_delay, _ = await calibrate(env, maker, gate, CLS_NP, THIRD)

    reached = {}
    for step in range(1, 9):
        await ingress_ready(env, [(THIRD, CLS_NP, 1), (THIRD, CLS_P, 1)])
        request = maker.read(THIRD, 0)
        await accepted(env, inject(env, THIRD, request))
        await env.cycles(12)
        write = maker.write(THIRD, 0)
        offer = inject(env, THIRD, write)
        await accepted(env, offer)

        # The request's credit allows its launch step cycles after the write's launch
        write_launch = enqueue(offer) + 1
        await at_cycles(env, [(write_launch + step - grant_delay, gate.grant)])
        item = await wait_sent(env, 0, request, what="the request")
        passed = await wait_sent(env, 0, write, what="the write")
        assert passed.first_valid < item.first_valid, \
            f"step {step}: the write did not pass the request held for credits"
        reached[launch(item) - launch(passed)] = launch(item) - gate.grant_cycle - grant_delay
        wait = launch(item) - gate.grant_cycle - grant_delay
        assert wait <= PROMPT, f"step {step}: request launched {wait} cycles after its credit allowed"
        await env.cycles(20)
    env.log.info(f"counterexample 2: request launch after the write's -> extra wait {dict(sorted(reached.items()))}")

    gate.open()
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


# -----------------------------------------------------------------------------
# Counterexample 10: RAM write over an entry still to be read
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cex10_write_over_entry_to_read(dut):
    """Counterexample 10: three enqueues within six cycles of a launch, on each list."""
    env = await bench(dut, partner={EGRESS: (CLS_P, CLS_NP, CLS_CPL)})
    exact_timing(env, (FIRST, SECOND, THIRD, EGRESS))
    maker = Maker()
    for cls in (CLS_NP, CLS_P, CLS_CPL):
        gate = await hold_class(env, maker, EGRESS, cls)
        grant_delay, lag = await calibrate(env, maker, gate, cls, FIRST)
        reached = []
        for spread in SPREADS:
            last = SECOND if cls == CLS_NP else THIRD
            await ingress_ready(env, [(FIRST, cls, 3), (SECOND, cls, 2 if last == SECOND else 1), (last, cls, 1)])
            first, second = maker.make(cls, FIRST, EGRESS), maker.make(cls, FIRST, EGRESS)
            await accepted(env, inject(env, FIRST, first), inject(env, FIRST, second))
            await env.cycles(12)

            grant_cycle = env.cycle + 20
            start = grant_cycle + grant_delay - ENQUEUE_DELAY - lag
            plan = [(FIRST, maker.make(cls, FIRST, EGRESS)), (SECOND, maker.make(cls, SECOND, EGRESS)),
                    (last, maker.make(cls, last, EGRESS))]
            offers = []
            actions = [(grant_cycle, lambda: gate.grant(1))]
            for offset, (port, data) in zip(spread, plan):
                actions.append((start + offset, lambda port=port, data=data: offers.append(inject(env, port, data))))
            await at_cycles(env, actions)
            await accepted(env, *offers)
            head = await wait_sent(env, EGRESS, first, what="the first head")
            reached.append(tuple(enqueue(offer) - launch(head) for offer in offers))
            await env.cycles(20)

            gate.grant(4)
            for _, data in plan:
                await wait_sent(env, EGRESS, data, what="an enqueued TLP")
            await wait_sent(env, EGRESS, second, what="the second TLP")
            order = [item.data for item in env.ports[EGRESS].sink.received]
            position = order.index(first)
            assert order[position + 1] == second, \
                f"{CLASS_NAMES[cls]} list, spread {spread}: the next head after the launch was not the second TLP"
            await env.cycles(12)
        env.log.info(f"{CLASS_NAMES[cls]} list: enqueue cycles after the launch {reached}")
        gate.open()
        await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


# -----------------------------------------------------------------------------
# Counterexamples 11 to 13: a read head's eligibility next to a posted departure
# -----------------------------------------------------------------------------
async def eligibility_rounds(env, maker, label, plan, gates, lead_class, follow_offsets, needed):
    """Rounds in which the held lead class is granted and a posted departure follows at an offset.

    plan(maker) gives the TLPs of a round as (port, data, role) with roles
    lead, posted and waiter, and follow_offsets the cycles from the lead's
    launch to the posted grant or enqueue. The waiter must leave promptly.
    """
    delays = {}
    for cls, gate in gates.items():
        delays[cls] = await calibrate(env, maker, gate, cls, FIRST)
    reached = {}
    for offset in follow_offsets:
        tlps = plan(maker)
        roles = {role: (port, data) for port, data, role in tlps}
        queued = [(port, data) for port, data, role in tlps if role != "late_posted"]
        needs = {}
        for port, data, _ in tlps:
            key = (port, tlp_class(data[0]))
            needs[key] = needs.get(key, 0) + 1
        await ingress_ready(env, [(port, cls, count) for (port, cls), count in needs.items()])
        for port, data in queued:
            await accepted(env, inject(env, port, data))
        await env.cycles(12)

        grant_cycle = env.cycle + 20
        lead_delay, lag = delays[lead_class]
        launch_cycle = grant_cycle + lead_delay
        actions = [(grant_cycle, lambda: gates[lead_class].grant(2))]
        offer = {}
        if CLS_P in gates:
            posted_delay = delays[CLS_P][0]
            actions.append((launch_cycle + offset - posted_delay, lambda: gates[CLS_P].grant(1)))
        else:
            port, data = roles["late_posted"]
            actions.append((launch_cycle + offset - ENQUEUE_DELAY - lag,
                            lambda: offer.update(posted=inject(env, port, data))))
        await at_cycles(env, actions)

        lead = await wait_sent(env, EGRESS, roles["lead"][1], what="the lead TLP")
        posted_key = "posted" if CLS_P in gates else "late_posted"
        posted = await wait_sent(env, EGRESS, roles[posted_key][1], what="the posted TLP")
        waiter = await wait_sent(env, EGRESS, roles["waiter"][1], what="the waiting TLP")
        if CLS_P in gates:
            reached_offset = launch(posted) - launch(lead)
        else:
            reached_offset = enqueue(offer["posted"]) - launch(lead)
        earliest = max(launch(lead) + 4, launch(posted) + 1)
        wait = launch(waiter) - earliest
        reached[reached_offset] = wait
        assert wait <= PROMPT, (f"{label}: posted TLP at offset {reached_offset} after the lead's launch, "
                                f"the waiting TLP launched {wait} cycles after it could have")
        await env.cycles(20)

    env.log.info(f"{label}: posted offset -> extra launch wait {dict(sorted(reached.items()))}")
    assert needed in reached, f"{label}: offset {needed} of the counterexample not reached (reached {sorted(reached)})"


@cocotb.test()
async def test_cex11_departure_while_read_leaves_macro(dut):
    """Counterexample 11: read B behind read A, its port's write W launched two cycles after A."""
    env = await bench(dut, partner={EGRESS: (CLS_P, CLS_NP)})
    exact_timing(env, (FIRST, SECOND, EGRESS))
    maker = Maker()
    gates = {CLS_NP: await hold_class(env, maker, EGRESS, CLS_NP),
             CLS_P: await hold_class(env, maker, EGRESS, CLS_P)}

    def plan(maker):
        return [(SECOND, maker.read(SECOND, EGRESS), "lead"), (FIRST, maker.write(FIRST, EGRESS), "posted"),
                (FIRST, maker.read(FIRST, EGRESS), "waiter")]

    await eligibility_rounds(env, maker, "counterexample 11", plan, gates, CLS_NP, range(0, 7), 2)
    for gate in gates.values():
        gate.open()
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


@cocotb.test()
async def test_cex12_equality_on_read_path(dut):
    """Counterexample 12: read B behind read A, its port's write W enqueued as A launches."""
    env = await bench(dut, partner={EGRESS: (CLS_NP,)})
    exact_timing(env, (FIRST, SECOND, EGRESS))
    maker = Maker()
    gates = {CLS_NP: await hold_class(env, maker, EGRESS, CLS_NP)}

    def plan(maker):
        return [(SECOND, maker.read(SECOND, EGRESS), "lead"), (FIRST, maker.read(FIRST, EGRESS), "waiter"),
                (FIRST, maker.write(FIRST, EGRESS), "late_posted")]

    await eligibility_rounds(env, maker, "counterexample 12", plan, gates, CLS_NP, range(-3, 5), 0)
    gates[CLS_NP].open()
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


@cocotb.test()
async def test_cex13_departure_at_head_load(dut):
    """Counterexample 13: completion B behind completion A and its port's write W launched three cycles after A."""
    env = await bench(dut, partner={EGRESS: (CLS_P, CLS_CPL)})
    exact_timing(env, (FIRST, SECOND, EGRESS))
    maker = Maker()
    gates = {CLS_CPL: await hold_class(env, maker, EGRESS, CLS_CPL),
             CLS_P: await hold_class(env, maker, EGRESS, CLS_P)}

    def plan(maker):
        return [(FIRST, maker.completion(FIRST, EGRESS), "lead"), (FIRST, maker.write(FIRST, EGRESS), "posted"),
                (FIRST, maker.completion(FIRST, EGRESS), "waiter")]

    await eligibility_rounds(env, maker, "counterexample 13", plan, gates, CLS_CPL, range(0, 7), 3)
    for gate in gates.values():
        gate.open()
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)


# -----------------------------------------------------------------------------
# DR-08: odd data credits and digests with the store nearly full
# -----------------------------------------------------------------------------
def odd_credit_dwords(rng) -> int:
    # One data credit with a 4-dword header and a digest is the case of the finding
    credits = 1 if rng.random() < 0.4 else rng.randrange(15, 32, 2)
    return 4 * credits - rng.randrange(0, 4)


def mix_tlp(rng, maker, port: int) -> bytes:
    serial = maker._next()
    tag = serial & 0xFF
    wide = rng.random() < 0.5
    base = pref_window(EGRESS)[0] if wide else mem_window(EGRESS)[0]
    address = base + 0x1000 * (serial % 0x400)
    choice = rng.random()
    if choice < 0.55:
        tlp = mem_write(address, stamp_bytes(serial, 4 * odd_credit_dwords(rng)), requester(port), tag)
    elif choice < 0.75:
        tlp = mem_read(address, 4 * odd_credit_dwords(rng), requester(port), tag)
    else:
        tlp = build.completion(requester(EGRESS), requester(port), tag,
                               data=stamp_bytes(serial, 4 * odd_credit_dwords(rng)),
                               attr=RO_ATTR if rng.random() < 0.3 else 0)
    if rng.random() < 0.5:
        tlp = build.set_digest(tlp, 0x5EED_0000 | serial)
    return tlp


@cocotb.test()
async def test_dr08_odd_credits_store_nearly_full(dut):
    """DR-08: writes, reads and completions of odd data credits, half with digests, queued for a held port."""
    env = await bench(dut, watchdog=150_000)
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    maker = Maker()
    holds = [CreditGate(env, EGRESS, cls) for cls in (CLS_P, CLS_NP, CLS_CPL)]

    pump = Pump(env)
    feeders = {port: pump.add(Feeder(env, port)) for port in MIX_COUNTS}
    for round_index in range(max(MIX_COUNTS.values())):
        for port, feeder in feeders.items():
            if round_index < MIX_COUNTS[port]:
                feeder.send(mix_tlp(rng, maker, port))

    # Every source spends its windows and the shared pool grows into the store
    await env.cycles(MIX_HOLD)
    queued = env.model.pending[EGRESS]
    cells = sum((len(expect.data) + CELL_BYTES - 1) // CELL_BYTES for expect in queued)
    backlog = {port: [len(queue) for queue in feeder.queues] for port, feeder in feeders.items()}
    dut._log.info(f"dr08: {len(queued)} TLPs of {cells} cells queued for port {EGRESS}, "
                  f"still unsent per source P/NP/CPL {backlog}")

    # Every class of every source waits for credits the core has not returned
    unspent = []
    for port, feeder in feeders.items():
        for cls, queue in enumerate(feeder.queues):
            view = env.ports[port].link.core_view[cls]
            if not queue or view.covers(credit_need(queue[0])[1]):
                unspent.append(f"port {port} {CLASS_NAMES[cls]}")
    assert not unspent, f"windows not spent: {', '.join(unspent)}"

    # Headers granted from the shared pool, from the presented limits and the TLPs still stored
    steps = {}
    for port, cls in GROWING:
        limit = read_limits(env, port)[cls][0]
        window = (limit - env.model.consumed[port][cls][0] + env.model.outstanding[port][cls][0]) % 256
        steps[(port, CLASS_NAMES[cls])] = window - INIT_CREDITS[port][cls][0]
    dut._log.info(f"dr08: pool steps granted {steps}")
    assert sum(steps.values()) == POOL_STEPS, f"{sum(steps.values())} pool steps granted, the pool holds {POOL_STEPS}"

    for hold in holds:
        hold.open()
    await env.wait_until(lambda: all(feeder.pending() == 0 for feeder in feeders.values()), 60_000,
                         "the sources to send everything")
    await env.drain(limit=60_000)
    await env.cycles(300)
    env.finish()
    check_credits(env)
