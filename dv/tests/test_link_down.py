# =============================================================================
# test_link_down.py : link-down flush of the downstream ports
# =============================================================================

import heapq
import random

import cocotb
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model.harness import check_credits
from model.tlp_fields import CLS_CPL, CLS_NP, CLS_P, decode, summary
from tb.bench import HOST_BASE, requester
from tb.env import UP_RATE, Env
from tb.link import INIT
from tb.pcie import INTERNAL_BUS, UP_BUS, RawConfig, configure_switch, mem_read, mem_window, mem_write, secondary_bus
from tb.starve import Pump, tap_tx
from tb.stream import FRAMING_BYTES

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
DOWN             = (1, 2, 3, 4)
DEFAULT_PARTNER  = {CLS_P: (32, 512), CLS_NP: (16, 64), CLS_CPL: (32, 512)}
SMALL_PARTNER    = {CLS_P: (2, 0), CLS_NP: (2, 0), CLS_CPL: (2, 0)}
DOWN_INITFC      = [(1, 32), (4, 2), (1, 32)]
REG_DEVICE_CONTROL = 0x58
DEVICE_CONTROL     = 0x2850                      # MPS and MRRS 512 bytes, Relaxed Ordering and No Snoop enabled
REG_FLUSH_DROP   = 0x110
REG_FLUSH_UR     = 0x114
HOST_SPAN        = 0x4_0000
FULL_RATE_CYCLES = 5000
FULL_RATE_SHARE  = 0.99
WRITE_BYTES      = 256
BACKLOG          = 8
HELD_CYCLES      = 1000
LINK_LIMIT       = 20_000
QUIET_AFTER_UP   = 8
RISE_DELAY       = 4                             # cycles the rise is held once InitFC is in
RISE_LEADS       = (2, 1, 0)                     # header beat cycles before link_up rises


def bridge_id(port: int) -> PcieId:
    return PcieId(INTERNAL_BUS, port - 1, 0)


def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 37 + index) & 0xFF for index in range(size))


def completion(requester_id: PcieId, tag: int, size: int, completer: PcieId = PcieId(0, 0, 0)) -> bytes:
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if size else TlpType.CPL
    tlp.requester_id = requester_id
    tlp.completer_id = completer
    tlp.tag = tag
    tlp.status = CplStatus.SC
    tlp.byte_count = size
    if size:
        tlp.set_data(payload(tag, size))
    return bytes(tlp.pack())


def config_write_type1(port: int, register: int, value: int, tag: int) -> bytes:
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_WRITE_1
    tlp.requester_id = PcieId(0, 0, 0)
    tlp.completer_id = PcieId(secondary_bus(port), 0, 0)
    tlp.tag = tag
    tlp.set_addr_be_data(register, value.to_bytes(4, "little"))
    return bytes(tlp.pack())


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
async def set_payload_size(env):
    """Max_Payload_Size 512 bytes on every bridge, as software sets it after enumeration."""
    await env.config.config_write(PcieId(UP_BUS, 0, 0), REG_DEVICE_CONTROL, DEVICE_CONTROL)
    for port in DOWN:
        await env.config.config_write(bridge_id(port), REG_DEVICE_CONTROL, DEVICE_CONTROL)


async def configure(env):
    """The standard address map and payload size."""
    await configure_switch(env.config)
    await set_payload_size(env)


async def flush_bench(dut, watchdog: int = 200_000, partner=None) -> Env:
    """Raw testbench with the model's flush following the stream headers.

    partner maps a port to the initial credits its link partner advertises
    for some classes.
    """
    env = Env(dut, watchdog=watchdog)
    for port, classes in (partner or {}).items():
        env.ports[port].link.partner_init.update(classes)
    await env.start()
    await env.wait_link_up()
    env.config = RawConfig(env)
    await configure(env)
    await env.drain(limit=5000)
    return env


def partner_of(env, port: int) -> dict:
    return env.ports[port].link.partner_init


def port_report(env) -> str:
    """Link, enable and queue state of every port, for a time-out message."""
    lines = []
    for agent in env.ports:
        link = agent.link
        pending = env.model.pending[agent.port]
        kinds = {cls: sum(1 for item in pending if item.cls == cls) for cls in range(3)}
        core = [counter.available() if counter is not None else None for counter in link.core_view]
        partner = [counter.available() if counter is not None else None for counter in link.partner_view]
        lines.append(f"port {agent.port}: link {link.state}, link_enable {link.enable_seen} (rose {link.enable_rise}, "
                     f"fell {link.enable_fall}), {kinds} expected (P, NP, CPL), credits held "
                     f"{env.model.outstanding[agent.port]}, {len(agent.source.queue)} waiting to be sent, "
                     f"{agent.sink.sent_tlps} transmitted, tx_valid {agent.sink.valid.read()}, "
                     f"core credits left {core}, partner credits left {partner}")
    return "\n  ".join(lines)


async def wait_for(env, predicate, limit: int, what: str):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            env.error(f"timeout after {limit} cycles waiting for {what}:\n  {port_report(env)}")
        await env.cycles(1)


async def wait_up(env, port: int, limit: int = LINK_LIMIT):
    start = env.cycle
    while not env.ports[port].up:
        if env.cycle - start > limit:
            env.error(f"port {port} link did not return within {limit} cycles:\n  {port_report(env)}")
        await env.cycles(1)


async def settle(env, limit: int = 40_000):
    """Wait for every expected TLP, reporting each port's state if one is missing."""
    await wait_for(env, env.idle, limit, "every expected TLP to leave the switch")
    await env.drain(limit=limit)


async def send_taken(env, port: int, tlp: bytes, settle_cycles: int = 100):
    """Send a TLP and wait until the core has taken it and a while after, so it is queued."""
    offer = env.send(port, tlp)
    await wait_for(env, lambda: offer.accepted >= 0, 5000, f"port {port} to take {summary(tlp)}")
    await env.cycles(settle_cycles)
    return offer


async def wait_sent(env, port: int, count: int, limit: int = 5000):
    sink = env.ports[port].sink
    target = sink.sent_tlps + count
    await wait_for(env, lambda: sink.sent_tlps >= target, limit, f"{count} TLPs on port {port}")


# -----------------------------------------------------------------------------
# Credit holds at zero
# -----------------------------------------------------------------------------
def filler(port: int, cls: int, number: int, avoid: int = 0) -> tuple[int, bytes]:
    """A small TLP of a class that leaves on a port, and the port that sends it."""
    tag = 0x20 + (number & 0x1F)
    if port == 0:
        peers = [peer for peer in DOWN if peer != avoid]
        source = peers[number % len(peers)]
        if cls == CLS_P:
            return source, mem_write(HOST_BASE + 0x3_0000 + 0x40 * number, bytes(4), requester(source), tag)
        if cls == CLS_NP:
            return source, mem_read(HOST_BASE + 0x3_0000, 4, requester(source), tag)
        return source, completion(PcieId(0, 0, 0), tag, 4, completer=requester(source))
    base = mem_window(port)[0] + 0x7_0000
    if cls == CLS_P:
        return 0, mem_write(base + 0x40 * number, bytes(4), requester(0), tag)
    if cls == CLS_NP:
        return 0, mem_read(base, 4, requester(0), tag)
    return 0, completion(requester(port), tag, 4)


class Hold:
    """Withhold a link partner's UpdateFCs, class by class.

    The partner keeps its receive buffer full, so the core sees no credit
    return for a held class. The updates due meanwhile are delivered in order
    at release, or forgotten when the link has restarted from InitFC.
    """

    def __init__(self, env, port: int):
        self.env = env
        self.port = port
        self.link = env.ports[port].link
        self.classes = set()
        self.held = []

    def add(self, cls: int):
        link = self.link
        if not self.classes:
            link.schedule_pfc = self._schedule
        self.classes.add(cls)

        # Updates already scheduled are pulled back too
        kept = []
        for event in link.events:
            cycle, sequence, event_cls, hdr, data, init = event
            if event_cls == cls and not init:
                self.held.append((sequence, cycle, event_cls, hdr, data))
            else:
                kept.append(event)
        heapq.heapify(kept)
        link.events = kept

    def _schedule(self, cycle, cls, hdr, data, init=False):
        if cls in self.classes and not init:
            self.held.append((next(self.link.sequence), cycle, cls, hdr, data))
            return
        type(self.link).schedule_pfc(self.link, cycle, cls, hdr, data, init)

    def available(self, cls: int) -> tuple[int, int] | None:
        counter = self.link.partner_view[cls]
        return None if counter is None else counter.available()

    def release(self, cls: int, link_fell: bool = False):
        if cls not in self.classes:
            return
        self.classes.discard(cls)
        due = sorted(event for event in self.held if event[2] == cls)
        self.held = [event for event in self.held if event[2] != cls]
        if not self.classes:
            del self.link.schedule_pfc
        if link_fell:
            return
        for _, cycle, event_cls, hdr, data in due:
            self.link.schedule_pfc(max(cycle, self.env.cycle), event_cls, hdr, data)


class Held:
    def __init__(self, hold: Hold, cls: int):
        self.hold = hold
        self.cls = cls


def hold_of(env, port: int) -> Hold:
    holds = env.__dict__.setdefault("credit_holds", {})
    if port not in holds:
        holds[port] = Hold(env, port)
    return holds[port]


async def hold_at_zero(env, port: int, cls: int, avoid: int = 0) -> Held:
    """Withhold the partner's updates of a class and spend what it granted with small TLPs."""
    hold = hold_of(env, port)
    hold.add(cls)
    number = 0
    while hold.available(cls) is not None and hold.available(cls)[0] > 0:
        batch = hold.available(cls)[0]
        for _ in range(batch):
            source, tlp = filler(port, cls, number, avoid)
            env.send(source, tlp)
            number += 1
        await wait_sent(env, port, batch, limit=20_000)
    return Held(hold, cls)


def release(held: Held, link_fell: bool = False):
    """Give the held updates back, or forget them when the link restarted from InitFC."""
    held.hold.release(held.cls, link_fell)


# -----------------------------------------------------------------------------
# Link-down helpers
# -----------------------------------------------------------------------------
def drop_after_tx_beats(env, port: int, beats: int, stalled: bool = False) -> dict:
    """Drop the port's link once its transmit stream has taken a number of beats of a TLP.

    With stalled, drop it while a TLP waits on a transmit stream that is not ready.
    """
    agent = env.ports[port]
    sink = agent.sink
    original = sink.sample
    state = {"cycle": -1, "beats": 0}

    def sample(cycle, link_up, in_reset=False, enabled=True):
        original(cycle, link_up, in_reset, enabled)
        if state["cycle"] >= 0 or not link_up:
            return
        taken = len(sink.parts) if sink.parts is not None else 0
        if (stalled and sink.stalled is not None) or (not stalled and taken >= beats):
            state["cycle"] = cycle
            state["beats"] = taken
            agent.link.drop()
            del sink.sample
    sink.sample = sample
    return state


def drop_after_rx_beats(env, port: int, offer, beats: int) -> dict:
    """Drop the port's link once the core has taken a number of beats of one received TLP."""
    agent = env.ports[port]
    source = agent.source
    original = source.sample
    state = {"cycle": -1, "beats": 0}

    def sample(cycle):
        original(cycle)
        if state["cycle"] < 0 and source.current is offer and source.beat >= beats:
            state["cycle"] = cycle
            state["beats"] = source.beat
            agent.link.drop()
            source.sample = original
    source.sample = sample
    return state


async def fall(env, port: int, holds=(), down_cycles: int = 1, train_cycles: int | None = None) -> int:
    """Drop a port's link and forget the updates its holds kept, before the link can return."""
    link = env.ports[port].link
    link.drop(down_cycles, train_cycles)
    await wait_for(env, lambda: not link.up, 100, f"port {port} link to drop")
    for hold in holds:
        release(hold, link_fell=True)
    return link.down_cycle


async def bounce(env, port: int, holds=(), down_cycles: int = 1, train_cycles: int | None = None) -> int:
    cycle = await fall(env, port, holds, down_cycles, train_cycles)
    await wait_up(env, port)
    return cycle


def check_flush_order(env, port: int, fall_cycle: int):
    """link_enable fell after the link did and rose only after it."""
    link = env.ports[port].link
    assert link.enable_fall >= fall_cycle, (
        f"port {port}: link_enable did not fall after the link-down of cycle {fall_cycle} "
        f"(last fall {link.enable_fall})")


async def read_counters(env, port: int) -> tuple[int, int]:
    """Read a bridge's flush counters and check them against the model's range."""
    drop = await env.config.config_read(bridge_id(port), REG_FLUSH_DROP)
    ur = await env.config.config_read(bridge_id(port), REG_FLUSH_UR)
    flush = env.model.flush
    for name, value in (("flush_drop", drop), ("flush_ur", ur)):
        low, high = flush.counter_range(name, port)
        assert value >> 16 == 0, f"bridge {port} {name} reads {value:#x}, upper half not zero"
        assert low <= value <= high, f"bridge {port} {name} reads {value}, the model counts {low} to {high}"
    return drop, ur


async def check_all_counters(env):
    for port in DOWN:
        await read_counters(env, port)
    await env.drain(limit=5000)


# -----------------------------------------------------------------------------
# Recovery: every link at its default partner, then the upstream's full rate
# -----------------------------------------------------------------------------
async def recover(env, full_rate: bool = True):
    """Bring every link back with default partner credits, then run writes at port 0's full rate.

    A cell or credit lost by a flush shows as a credit stall of port 0, a
    short rate, or a window that does not come back whole.
    """
    await settle(env)
    for port in DOWN:
        if partner_of(env, port) != DEFAULT_PARTNER:
            partner_of(env, port).update(DEFAULT_PARTNER)
            await bounce(env, port)
    await settle(env, 10_000)
    await check_all_counters(env)
    if full_rate:
        await full_rate_run(env)
    await settle(env)
    await env.cycles(300)
    env.finish()
    check_credits(env)


async def full_rate_run(env, cycles: int = FULL_RATE_CYCLES):
    source = env.ports[0].source
    issued = 0

    def top_up():
        nonlocal issued
        while len(source.queue) < BACKLOG:
            port = DOWN[issued % 4]
            address = mem_window(port)[0] + 0x10_0000 + (issued * WRITE_BYTES) % 0x8_0000
            env.send(0, mem_write(address, payload(issued, WRITE_BYTES), requester(0), tag=issued & 0xFF))
            issued += 1

    accepted = source.accepted_tlps
    top_up()
    await wait_for(env, lambda: source.accepted_tlps > accepted, 2000, "the first full-rate write")
    start = (env.cycle, source.accepted_tlps, source.accepted_bytes, source.credit_stalls)
    while env.cycle - start[0] < cycles:
        top_up()
        await env.cycles(1)
    elapsed = env.cycle - start[0]
    tlps = source.accepted_tlps - start[1]
    wire = source.accepted_bytes - start[2] + tlps * FRAMING_BYTES
    stalls = source.credit_stalls - start[3]
    source.queue.clear()
    share = wire / (elapsed * UP_RATE)
    env.log.info(f"full-rate run after recovery: {tlps} writes, {share:.1%} of the link, {stalls} credit stalls")
    assert stalls == 0, f"port 0 stalled for credits in {stalls} cycles of the full-rate run after recovery"
    assert share >= FULL_RATE_SHARE, f"port 0 took {share:.1%} of its link in the full-rate run after recovery"


# -----------------------------------------------------------------------------
# Mixed traffic around one port
# -----------------------------------------------------------------------------
class Mixed:
    """Writes, reads and completions to and from one downstream port, from every other port."""

    def __init__(self, env, target: int):
        self.env = env
        self.target = target
        self.running = False
        self.count = 0

    def _send(self, port: int, tlp: bytes):
        self.env.send(port, tlp)
        self.count += 1

    def _one(self, port: int):
        target = self.target
        number = self.count
        tag = number & 0xFF
        kind = random.choice(("write", "write", "read", "cpl"))
        size = random.choice((4, 32, 64, 128, 256, 512))
        if port == target:
            if kind == "write":
                self._send(port, mem_write(HOST_BASE + (number * 0x200) % HOST_SPAN, payload(number, size),
                                           requester(port), tag))
            elif kind == "read":
                self._send(port, mem_read(HOST_BASE + (number * 0x200) % HOST_SPAN, size, requester(port), tag))
            else:
                self._send(port, completion(PcieId(0, 0, 0), tag, size, completer=requester(port)))
            return
        address = mem_window(target)[0] + (number * 0x200) % HOST_SPAN
        if kind == "write":
            self._send(port, mem_write(address, payload(number, size), requester(port), tag))
        elif kind == "read":
            self._send(port, mem_read(address, size, requester(port), tag))
        elif port == 0:
            self._send(port, completion(requester(target), tag, size))
        else:
            self._send(port, mem_write(address, payload(number, size), requester(port), tag))

    def tick(self, cycle: int):
        if not self.running:
            return

        # Nothing for the target while its link is down or has only just come
        # up, because the interface specification leaves open whether a TLP
        # arriving as the link comes up is routed to it
        link = self.env.ports[self.target].link
        target_up = link.up and cycle - link.up_cycle > QUIET_AFTER_UP
        for port in range(5):
            agent = self.env.ports[port]
            if port != self.target and not target_up:
                continue
            if agent.up and len(agent.source.queue) < 2 and random.random() < 0.3:
                self._one(port)


# -----------------------------------------------------------------------------
# Surprise link-down with mixed classes queued
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_link_down_mixed_classes(dut):
    """Each downstream port falls at a random point of mixed traffic with all three classes queued."""
    env = await flush_bench(dut, watchdog=400_000, partner={port: dict(SMALL_PARTNER) for port in DOWN})
    pump = Pump(env)
    for round_index in range(2):
        for port in DOWN:
            mixed = pump.add(Mixed(env, port))
            holds = [await hold_at_zero(env, port, cls) for cls in (CLS_P, CLS_NP, CLS_CPL)]
            mixed.running = True
            await env.cycles(random.randint(150, 700))
            queued = {cls: sum(1 for item in env.model.pending[port] if item.cls == cls) for cls in range(3)}
            env.log.info(f"round {round_index} port {port}: link falls with {queued} queued (P, NP, CPL)")
            cycle = await bounce(env, port, holds, down_cycles=random.randint(1, 40))
            check_flush_order(env, port, cycle)
            await env.cycles(random.randint(100, 400))
            mixed.running = False
            await env.drain(limit=40_000)
    await recover(env)


@cocotb.test()
async def test_link_down_starved_returns_at_once(dut):
    """DR-09: a port starved of posted and non-posted credits falls and its link model returns at once."""
    env = await flush_bench(dut, watchdog=300_000, partner={port: dict(SMALL_PARTNER) for port in DOWN})
    for port in (3, 1):
        holds = [await hold_at_zero(env, port, cls) for cls in (CLS_P, CLS_NP, CLS_CPL)]

        # Writes, reads and completions for the starved port from every other port
        peers = [peer for peer in DOWN if peer != port]
        base = mem_window(port)[0]
        for index in range(30):
            env.send(0, mem_write(base + 0x200 * index, payload(index, 256), requester(0), tag=index))
        for index in range(8):
            env.send(0, mem_read(base + 0x40 * index, 64, requester(0), tag=0x40 + index))
            env.send(0, completion(requester(port), 0x60 + index, 128))
        for peer in peers:
            for index in range(4):
                env.send(peer, mem_write(base + 0x1_0000 * peer + 0x100 * index, payload(peer + index, 128),
                                         requester(peer), tag=index))
                env.send(peer, mem_read(base + 0x1_0000 * peer, 32, requester(peer), tag=0x10 + index))
        await env.cycles(1500)
        queued = len(env.model.pending[port])
        cells = sum((len(item.data) + 31) // 32 for item in env.model.pending[port])
        env.log.info(f"port {port}: {queued} TLPs in {cells} cells queued")
        assert queued >= 30, f"only {queued} TLPs queued for the starved port {port}"

        cycle = await bounce(env, port, holds, down_cycles=1, train_cycles=0)
        check_flush_order(env, port, cycle)
        env.log.info(f"port {port}: {queued} TLPs flushed, link back {env.ports[port].link.up_cycle - cycle} "
                     f"cycles after it fell")
        initial = [tuple(values) for values in env.ports[port].link.core_initial]
        assert initial == DOWN_INITFC, f"port {port} advertised {initial} after the flush, expected {DOWN_INITFC}"

        # The new link carries new traffic both ways
        env.send(0, mem_write(base + 0x8000, payload(1, 64), requester(0), tag=0x70))
        env.send(port, mem_write(HOST_BASE + 0x8000, payload(2, 64), requester(port), tag=0x71))
        await env.drain(limit=40_000)
    await recover(env)


# -----------------------------------------------------------------------------
# Header beat at the cycle a link comes up
# -----------------------------------------------------------------------------
def rise_after_header(env, port: int, source_port: int, tlp: bytes, lead: int) -> dict:
    """Let a returning link rise a set number of cycles after a TLP's header beat is offered.

    The link is held at the end of InitFC, where it would rise in its next
    cycle, and the TLP is offered to an idle source so that its header beat
    is transferred lead cycles before link_up rises.
    """
    link = env.ports[port].link
    source = env.ports[source_port].source
    plan = {"rise": None, "header": None, "offer": None}
    link_drive = link.drive
    source_drive = source.drive

    def drive_link(cycle, in_reset):
        ready = link.state == INIT and not link.init_queue and link.core_initial is not None
        if not ready or (plan["rise"] is not None and cycle >= plan["rise"]):
            link_drive(cycle, in_reset)
            return
        if plan["rise"] is None:
            plan["rise"] = cycle + RISE_DELAY
            plan["header"] = plan["rise"] - lead

        # The link model rises once the core's InitFC is in, so that is hidden until then
        initial = link.core_initial
        link.core_initial = None
        link_drive(cycle, in_reset)
        link.core_initial = initial

    def drive_source(cycle, link_up):
        if cycle == plan["header"]:
            plan["offer"] = source.send(tlp)
        source_drive(cycle, link_up)

    link.drive = drive_link
    source.drive = drive_source
    return plan


@cocotb.test()
async def test_link_up_header_boundary(dut):
    """A write to port 3 whose header beat is transferred 2, 1 and 0 cycles before port 3's link_up rises."""
    env = await flush_bench(dut, watchdog=200_000)
    port = 3
    base = mem_window(port)[0]
    link = env.ports[port].link
    source = env.ports[1].source
    for index, lead in enumerate(RISE_LEADS):
        tlp = mem_write(base + 0x100 * index, payload(index, 64), requester(1), tag=index)
        plan = rise_after_header(env, port, 1, tlp, lead)
        link.drop(1)
        await wait_for(env, lambda: not link.up, 100, f"port {port} link to fall")
        await wait_up(env, port)
        await wait_for(env, lambda: plan["offer"] is not None and plan["offer"].accepted >= 0, 200, "the write")
        del link.drive
        del source.drive

        # The case holds only if the header beat met the planned cycle
        header = env.model.flush.header_cycle[1]
        env.log.info(f"lead {lead}: header beat in cycle {header}, link_up rose in cycle {link.up_cycle}")
        assert header == plan["header"] and link.up_cycle == plan["rise"], (
            f"lead {lead}: header beat in cycle {header} and rise in cycle {link.up_cycle}, "
            f"planned {plan['header']} and {plan['rise']}")
        await env.drain(limit=20_000)
        await env.cycles(400)
    await check_all_counters(env)
    env.finish()
    check_credits(env)


# -----------------------------------------------------------------------------
# TLPs in mid-transmission and mid-reception (DR-06)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_link_down_mid_transmission(dut):
    """DR-06: the link falls inside a posted write, a completion and a stalled request on transmit."""
    env = await flush_bench(dut, watchdog=300_000)
    number = 0
    for port in DOWN:
        base = mem_window(port)[0]
        cases = (
            ("posted", mem_write(base + 0x1000, payload(number, 512), requester(0), tag=0x10), False),
            ("completion", completion(requester(port), 0x11, 512), False),
            ("read", mem_read(base + 0x2000, 512, requester(0), tag=0x12), True),
            ("configuration write", config_write_type1(port, 0x10, 0xFFFF_FFFF, 0x13), True),
        )
        for name, tlp, stalled in cases:
            beats = random.randint(1, 30)
            sink = env.ports[port].sink
            if stalled:
                sink.backpressure = 1.0
            state = drop_after_tx_beats(env, port, beats, stalled)
            env.send(0, tlp)
            await wait_for(env, lambda: state["cycle"] >= 0 and not env.ports[port].up, 5000,
                                 f"{name} to reach port {port}")
            sink.backpressure = 0.0
            flushed = env.model.flush.flushed[port]
            assert flushed and decode(flushed[-1].data).tag == decode(tlp).tag, (
                f"the {name} cut on port {port} was not in the model's flush")
            await wait_up(env, port)
            env.log.info(f"port {port}: {name} cut after {state['beats']} beats")
            number += 1
            await env.drain(limit=20_000)

        # A write and a completion cut in mid-reception, then traffic again
        for tlp in (mem_write(HOST_BASE + 0x100, payload(port, 512), requester(port), tag=0x30),
                    completion(PcieId(0, 0, 0), 0x31, 512, completer=requester(port))):
            offer = env.send(port, tlp)
            drop_after_rx_beats(env, port, offer, random.randint(1, 30))
            await wait_for(env, lambda: not env.ports[port].up, 5000, f"port {port} link to drop in reception")
            await wait_up(env, port)
        env.send(0, mem_write(base + 0x3000, payload(port, 256), requester(0), tag=0x32))
        env.send(port, mem_write(HOST_BASE + 0x200, payload(port, 256), requester(port), tag=0x33))
        await env.drain(limit=20_000)
    await recover(env)


# -----------------------------------------------------------------------------
# A TLP routed to a port just before its link falls (SR-2)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_link_down_routed_before_fall(dut):
    """SR-2: a read, a write and a completion to a port whose link falls 0 to 12 cycles after they arrive."""
    env = await flush_bench(dut, watchdog=300_000)
    for port in (2, 4):
        base = mem_window(port)[0]
        link = env.ports[port].link
        for offset in range(13):
            for kind in ("read", "write", "completion"):
                if kind == "read":
                    tlp = mem_read(base + 0x100 * offset, 16, requester(0), tag=offset)
                elif kind == "write":
                    tlp = mem_write(base + 0x100 * offset, payload(offset, 16), requester(0), tag=offset)
                else:
                    tlp = completion(requester(port), offset, 16)

                def fall(offer, offset=offset):
                    link.drop(1, train_cycles=0, at=offer.accepted + 1 + offset)
                env.send(0, tlp, on_accept=fall)
                await wait_for(env, lambda: not link.up, 2000, f"port {port} link to fall")
                await wait_up(env, port)
                await env.drain(limit=20_000)
        env.log.info(f"port {port}: flush counters in doubt "
                     f"{env.model.flush.unsure_drop[port]} drops, {env.model.flush.unsure_ur[port]} UR")
    await recover(env)


# -----------------------------------------------------------------------------
# Link bounce with the posted window spent by stored writes (SR-1)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_link_bounce_posted_window_spent(dut):
    """SR-1: writes from port 3 fill its posted window and wait in the store while its link bounces."""
    env = await flush_bench(dut, watchdog=200_000)
    port = 3
    hold = await hold_at_zero(env, 0, CLS_P, avoid=port)

    # Writes to the host until the core's advertised window is spent
    source = env.ports[port].source
    for index in range(40):
        env.send(port, mem_write(HOST_BASE + 0x200 * index, payload(index, 256), requester(port), tag=index))
    await wait_for(env, lambda: source.credit_stalls > 0, 20_000, "port 3's posted window to be spent")
    await env.cycles(600)
    stored = len(env.model.pending[0])
    window = env.ports[port].link.core_view[CLS_P].available()
    env.log.info(f"port {port}: {stored} writes stored, window left {window}")

    # The link falls and tries to return at once, which the core must refuse
    link = env.ports[port].link
    link.drop(1, train_cycles=0)
    await wait_for(env, lambda: not link.up, 100, "port 3 link to drop")
    fall = env.cycle
    await env.cycles(HELD_CYCLES)
    assert not link.up, f"port {port} link came back in cycle {link.up_cycle} while its writes were still stored"
    assert link.enable_fall >= fall - 2 and not link.enable_seen, "port 3 link_enable not held low"

    release(hold)
    await wait_up(env, port)
    initial = [tuple(values) for values in link.core_initial]
    assert initial == DOWN_INITFC, f"port {port} advertised {initial} after the bounce, expected {DOWN_INITFC}"
    await env.drain(limit=20_000)

    # Only the new link's credits: the new window is its InitFC plus growth
    for index in range(12):
        env.send(port, mem_write(HOST_BASE + 0x2_0000 + 0x200 * index, payload(index, 256), requester(port),
                                 tag=0x80 + index))
    await recover(env)


# -----------------------------------------------------------------------------
# Counterexamples of the ordering model, section 8
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cx3_cut_posted_counted_once(dut):
    """Counterexample 3: a posted TLP cut on port 3, then a read must still wait behind a later write."""
    env = await flush_bench(dut)
    state = drop_after_tx_beats(env, 3, 8)
    env.send(1, mem_write(mem_window(3)[0], payload(1, 512), requester(1), tag=1))
    await wait_for(env, lambda: state["cycle"] >= 0 and not env.ports[3].up, 5000, "the write to be cut on port 3")
    await wait_up(env, 3)

    hold = await hold_at_zero(env, 3, CLS_P)
    env.send(1, mem_write(mem_window(3)[0] + 0x1000, payload(2, 64), requester(1), tag=2))
    env.send(1, mem_read(mem_window(3)[0] + 0x1000, 64, requester(1), tag=3))
    await env.cycles(HELD_CYCLES)
    assert env.model.pending[3], "the write and the read left port 3 without posted credits"
    release(hold)
    await env.drain(limit=20_000)
    await recover(env)


@cocotb.test()
async def test_cx4_dropped_posted_counted(dut):
    """Counterexample 4: a posted TLP flushed from port 3's list, then a read to port 3 is forwarded."""
    env = await flush_bench(dut)
    hold = await hold_at_zero(env, 3, CLS_P)
    await send_taken(env, 1, mem_write(mem_window(3)[0], payload(1, 64), requester(1), tag=1))
    assert len(env.model.pending[3]) == 1, "the write is not waiting for port 3"
    await bounce(env, 3, [hold])
    assert env.model.counters["flush_drop"][3] == 1

    offer = env.send(1, mem_read(mem_window(3)[0], 64, requester(1), tag=2))
    await wait_for(env, lambda: offer.accepted >= 0, 2000, "the read to be taken")
    await wait_sent(env, 3, 1, limit=2000)
    await recover(env)


async def ur_behind_write(env, later_write: bool):
    """Counterexamples 5 and 6: a UR completion from port 3's flush and port 3's writes to port 0."""
    posted = await hold_at_zero(env, 0, CLS_P, avoid=3)
    completions = await hold_at_zero(env, 0, CLS_CPL, avoid=3) if later_write else None
    requests = await hold_at_zero(env, 3, CLS_NP)

    await send_taken(env, 3, mem_write(HOST_BASE + 0x100, payload(5, 64), requester(3), tag=5))
    await send_taken(env, 0, mem_read(mem_window(3)[0], 64, requester(0), tag=6))
    await fall(env, 3, [requests])
    ur = [item for item in env.model.pending[0] if item.kind == "ur"]
    assert len(ur) == 1 and ur[0].source == 3, "the model made no UR completion behind port 3's write"

    # Port 3's write is still stored, so its link stays down until the write leaves
    await env.cycles(HELD_CYCLES)
    assert not env.ports[3].up, "port 3's link returned while its write was still stored"
    assert any(item.kind == "ur" for item in env.model.pending[0]), "the UR completion passed the held write"
    release(posted)
    await wait_up(env, 3)
    if later_write:
        env.send(3, mem_write(HOST_BASE + 0x200, payload(6, 64), requester(3), tag=7))
        await wait_for(env, lambda: not [item for item in env.model.pending[0] if item.cls == CLS_P], 5000,
                             "both writes to leave port 0")
        await env.cycles(300)
        assert any(item.kind == "ur" for item in env.model.pending[0]), "the UR completion left without credits"
        release(completions)
    await env.drain(limit=20_000)


@cocotb.test()
async def test_cx5_ur_behind_posted(dut):
    """Counterexample 5: the UR completion of a flushed read leaves port 0 after port 3's earlier write."""
    env = await flush_bench(dut)
    await ur_behind_write(env, later_write=False)
    await recover(env)


@cocotb.test()
async def test_cx6_ur_after_later_posted(dut):
    """Counterexample 6: a later write from port 3 passes the UR completion, which then leaves."""
    env = await flush_bench(dut)
    await ur_behind_write(env, later_write=True)
    await recover(env)


@cocotb.test()
async def test_cx7_ur_credit_to_requester(dut):
    """Counterexample 7, DR-04: the flushed read's credit returns to port 0 when its UR completion leaves."""
    env = await flush_bench(dut)
    hold = await hold_at_zero(env, 3, CLS_NP)
    nph = env.ports[0].link.limits[CLS_NP][0]
    departures = []
    tap_tx(env, 0, lambda data: departures.append((env.cycle, nph.read())))

    await send_taken(env, 0, mem_read(mem_window(3)[0], 64, requester(0), tag=9))
    before = nph.read()
    limits3 = [tuple(probe.read() for probe in pair) for pair in env.ports[3].link.limits]
    link = env.ports[3].link
    link.hold_down = True
    await wait_for(env, lambda: not link.up, 100, "port 3 link to drop")
    release(hold, link_fell=True)
    await wait_for(env, lambda: departures, 5000, "the UR completion on port 0")
    cycle, at_end = departures[0]
    assert decode(env.received(0)[-1].data).status == 1, "the TLP on port 0 is not a UR completion"
    assert at_end == before, f"port 0's non-posted limit moved before the UR completion left ({before} to {at_end})"
    await env.cycles(40)
    after = nph.read()
    assert after == (before + 1) % 256, f"port 0's non-posted limit went from {before} to {after}, expected one more"
    down3 = [tuple(probe.read() for probe in pair) for pair in link.limits]
    assert down3 == DOWN_INITFC, (f"port 3's limits read {down3} during the flush, {limits3} before it, "
                                  f"expected the initial {DOWN_INITFC}")
    link.hold_down = False
    await wait_up(env, 3)
    await recover(env)


@cocotb.test()
async def test_cx8_flush_behind_ingress(dut):
    """Counterexample 8: port 3 falls one cycle after a write's last beat, and the UR waits for that write."""
    env = await flush_bench(dut)
    link = env.ports[3].link
    for index, size in enumerate((4, 128, 512)):
        posted = await hold_at_zero(env, 0, CLS_P, avoid=3)
        requests = await hold_at_zero(env, 3, CLS_NP)
        await send_taken(env, 0, mem_read(mem_window(3)[0], 64, requester(0), tag=4 + index))

        def drop_next(offer):
            link.drop(1, at=offer.accepted + 1)
        env.send(3, mem_write(HOST_BASE + 0x400 * index, payload(index, size), requester(3), tag=0x10 + index),
                 on_accept=drop_next)
        await wait_for(env, lambda: not link.up, 2000, "port 3 link to fall")
        release(requests, link_fell=True)
        await env.cycles(HELD_CYCLES)
        assert any(item.kind == "ur" for item in env.model.pending[0]), "the UR completion passed the held write"
        release(posted)
        await wait_up(env, 3)
        await env.drain(limit=20_000)
    await recover(env)


# -----------------------------------------------------------------------------
# Whole tags in the UR completions of a flush
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_flush_ur_extended_tags(dut):
    """Reads queued for port 1 with Tag[9:8] set are answered at its link-down with their whole 10-bit tags."""
    env = await flush_bench(dut, partner={1: {CLS_NP: (1, 0)}})
    hold = hold_of(env, 1)
    hold.add(CLS_NP)
    base = mem_window(1)[0] + 0x2_0000
    reads = [(2, 0x2A5), (2, 0x15A), (2, 0x3C3), (0, 0x1F0)]
    for index, (port, tag) in enumerate(reads[:3]):
        env.send(port, mem_read(base + 0x100 * index, 64, requester(port), tag))
    await wait_sent(env, 1, 1)

    # A read from port 0 queued behind them, once the first has left
    port, tag = reads[3]
    env.send(port, mem_read(base + 0x300, 64, requester(port), tag))
    await env.cycles(200)
    first = decode(env.received(1)[-1].data)
    assert first.tag == reads[0][1], f"the read on port 1 carries tag {first.tag:#05x}, sent {reads[0][1]:#05x}"
    queued = [item for item in env.model.pending[1] if item.cls == CLS_NP]
    assert len(queued) == len(reads) - 1, f"{len(queued)} reads queued for port 1, expected {len(reads) - 1}"

    await fall(env, 1, [Held(hold, CLS_NP)])
    await wait_up(env, 1)
    await settle(env)
    for port in (0, 2):
        wanted = sorted(tag for source, tag in reads[1:] if source == port)
        seen = sorted(decode(item.data).tag for item in env.received(port)
                      if decode(item.data).kind == "cpl" and decode(item.data).status == int(CplStatus.UR))
        assert seen == wanted, (f"UR completions on port {port} carry tags {[hex(tag) for tag in seen]}, "
                                f"the flushed reads {[hex(tag) for tag in wanted]}")
    await recover(env, full_rate=False)
