# =============================================================================
# test_restructure.py : store, queue and return cases of the restructure
# =============================================================================

import random

import cocotb

from model import tlp_build as build
from model.harness import check_credits, expect_outcome, inject, read_limits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_read, mem_window, mem_write
from tb.starve import Completer, CreditHold, Feeder, Pump, Requester, WriteStream, tap_rx
from tb.env import DN_RATE
from tb.stream import CLS_NP, CLS_P, FRAMING_BYTES

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
STORE_CELLS      = 1024
CELL_BYTES       = 32
DN_BEAT_BYTES    = 16
DOWN             = (1, 2, 3, 4)
HOST_SPAN        = 0x4_0000
LATENCY_LIMIT    = 10

# AR-01
HELD_PORT        = 2
PARTNER_HEADERS  = 32                            # posted InitFC of the link model
HOLD_MIN         = 3_000
HOLD_MAX         = 20_000
RECYCLE_CELLS    = 3 * STORE_CELLS // 2

# AR-03
PAIR_WINDOW      = 30_000
PAIR_DROP_EVERY  = 16
PAIR_BYTES       = 256
PAIR_BACKLOG     = 8
POSTED_HEADERS   = 29                            # port 0 posted window
POSTED_DATA      = 464

# Paired ports at a share of their link rate
PAIR_OFFER_SHARE = 0.95
PAIR_RATE_SHARE  = 0.95                          # delivered over offered
PAIR_WARMUP      = 3_000                         # a dozen credit loops
CLOCK_HZ         = 600e6

# AR-04
CUT_ROUNDS_MAX   = 60
CUT_BEATS        = (4, 5, 6, 7, 8)               # 2 to 4 cells of a 17-cell write
SHORT_PAYLOADS   = (40, 64, 100, 176, 232)       # bytes sent under a Length of 128 dwords
QUIET_LIMIT      = 20_000
DOWN_INITFC      = [(1, 32), (4, 2), (1, 32)]    # InitFC of ports 1 to 4


def cells(data: bytes) -> int:
    return (len(data) + CELL_BYTES - 1) // CELL_BYTES


def window_of(port: int) -> int:
    return mem_window(port)[0] + 0x1_0000


def host_of(port: int) -> int:
    return HOST_BASE + port * 0x10_0000


def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(size))


class CellCount:
    """Cells taken by every TLP the core accepts, the store's turnover."""

    def __init__(self, env):
        self.total = 0
        for port in range(5):
            tap_rx(env, port, self._accepted)

    def _accepted(self, data: bytes):
        self.total += cells(data)


# -----------------------------------------------------------------------------
# AR-01: a list starved for longer than the store takes to recycle
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ar01_starved_list_past_recycle(dut):
    """Port 2's posted credits held while more than the whole store passes, then released."""
    env = await raw_bench(dut, watchdog=HOLD_MAX + 120_000)
    pump = Pump(env)
    feeders = [pump.add(Feeder(env, port)) for port in range(5)]
    turnover = CellCount(env)

    # Root complex answers endpoint reads, endpoint 2 answers root reads
    pump.add(Completer(env, 0, requester(0), chunk=128, latency=80, send=feeders[0].send))
    pump.add(Completer(env, 2, requester(2), chunk=64, latency=40, send=feeders[2].send))

    # Writes from port 0 to ports 1, 3 and 4, and their endpoints reading host
    background = WriteStream(feeders[0].send, requester(0), [window_of(port) for port in (1, 3, 4)], size=256)
    background.backlog = lambda: len(feeders[0].queues[CLS_P]) < 3
    pump.add(background)
    readers = []
    for port in (1, 3, 4):
        reader = Requester(env, port, requester(port), send=feeders[port].send, tags=8)
        addresses = (host_of(port) + (index * 256) % HOST_SPAN for index in range(10**9))
        reader.stream(addresses, 256, backlog=lambda feeder=feeders[port]: len(feeder.queues[CLS_NP]) < 2)
        readers.append(pump.add(reader))
    await env.cycles(1000)

    # Spend the partner's posted headers with its returns held
    hold = CreditHold(env, HELD_PORT, CLS_P)
    hold.start()
    for index in range(PARTNER_HEADERS):
        feeders[0].send(mem_write(window_of(HELD_PORT) + 0x40 * index, payload(index, 64), requester(0), tag=index))
    await env.wait_until(lambda: hold.available() is not None and hold.available()[0] == 0, 10_000,
                         f"port {HELD_PORT} posted partner headers to run out")
    launched = hold.launched()

    # Writes of every size from four sources queue behind the held class
    stuck = [(0, 512), (0, 256), (0, 4), (1, 256), (0, 128), (3, 508), (0, 508), (4, 64), (0, 64), (0, 260)]
    for index, (port, size) in enumerate(stuck):
        address = window_of(HELD_PORT) + 0x2000 + index * 0x200
        feeders[port].send(mem_write(address, payload(0x40 + index, size), requester(port), tag=0x80 + index))

    # A root read and completions for endpoint 2 stamped behind them
    root_reader = Requester(env, 0, requester(0), send=feeders[0].send, tags=4)
    root_reader.stream([(window_of(HELD_PORT) + 0x8000 + 0x100 * index, 64) for index in range(4)])
    pump.add(root_reader)
    held_reader = Requester(env, HELD_PORT, requester(HELD_PORT), send=feeders[HELD_PORT].send, tags=4)
    held_reader.stream([(host_of(HELD_PORT) + 0x200 * index, 128) for index in range(6)])
    pump.add(held_reader)

    def queued_posted() -> int:
        return sum(1 for expect in env.model.pending[HELD_PORT] if expect.cls == CLS_P)

    await env.wait_until(lambda: queued_posted() >= len(stuck), 10_000, f"the writes to queue for port {HELD_PORT}")

    # Hold until more than the whole store has been recycled around the waiting heads
    start_cycle = env.cycle
    start_cells = turnover.total
    while env.cycle - start_cycle < HOLD_MIN or turnover.total - start_cells < RECYCLE_CELLS:
        if env.cycle - start_cycle > HOLD_MAX:
            break
        await env.cycles(100)
    recycled = turnover.total - start_cells
    held_cycles = env.cycle - start_cycle
    waiting = queued_posted()
    overrun = (hold.launched() - launched) % 256
    dut._log.info(f"ar01: held port {HELD_PORT} posted for {held_cycles} cycles while {recycled} cells passed, "
                  f"{waiting} posted TLPs waiting, {overrun} sent without a partner header")

    # Release and deliver everything
    hold.release()
    background.running = False
    for reader in readers:
        reader.stop()

    def quiet() -> bool:
        return (all(feeder.pending() == 0 for feeder in feeders)
                and all(reader.idle() for reader in readers + [root_reader, held_reader])
                and root_reader.plan is None and held_reader.plan is None)

    await env.wait_until(quiet, 60_000, "the feeders and requesters to finish")
    await env.drain(limit=60_000)
    await env.cycles(300)
    env.finish()
    check_credits(env)
    assert recycled > STORE_CELLS, f"only {recycled} cells passed while port {HELD_PORT} was held"
    assert waiting >= len(stuck), f"only {waiting} posted TLPs were waiting for port {HELD_PORT}"
    assert overrun == 0, f"{overrun} posted TLPs sent on port {HELD_PORT} without partner credits"
    assert root_reader.completed == 4 and held_reader.completed == 6, "reads behind the held writes not completed"


# -----------------------------------------------------------------------------
# AR-03 and paired ports: posted returns to port 0 and downstream link rates
# -----------------------------------------------------------------------------
async def paired_returns(dut, env, name: str, cycles: int, drop_every: int = 0, ports=(1, 2),
                         share: float | None = None, rate_target: bool = False) -> dict:
    """Equal writes from port 0 to two downstream ports, optionally with unroutable ones mixed in.

    Without a share the writes are offered at the upstream rate. With a share,
    each port is offered that share of its link's byte rate, one write to each
    port per period, and each port's delivered rate is measured after a
    warm-up. The figures are returned, and the return checks are asserted.
    """
    source = env.ports[0].source
    ends = {port: [] for port in ports}
    firsts = {port: [] for port in ports}
    accepts = {port: [] for port in ports}
    for port in ports:
        sink = env.ports[port].sink
        earlier = sink.on_tlp

        def chained(tlp, port=port, earlier=earlier):
            earlier(tlp)
            ends[port].append(tlp.last_beat)
            firsts[port].append((tlp.first_valid, tlp.first_beat))
        sink.on_tlp = chained

    # Cycles inside a TLP in which the link was ready and the core had no beat
    bubbles = {port: 0 for port in ports}
    for port in ports:
        sink = env.ports[port].sink
        original = sink.sample

        def sample(cycle, link_up, in_reset=False, enabled=True, sink=sink, port=port, original=original):
            if sink.parts is not None and sink.ready_now and not sink.valid.read():
                bubbles[port] += 1
            original(cycle, link_up, in_reset, enabled)
        sink.sample = sample

    # Posted credits returned to port 0, as the model releases them and as the core's limit shows them
    expected_returns = []
    expected_data = 0
    seen_returns = []
    seen_data = 0
    model = env.model
    release = model._release

    def counted_release(credit):
        nonlocal expected_data
        release(credit)
        if credit[0] == 0 and credit[1] == CLS_P:
            expected_returns.extend([env.cycle] * credit[2])
            expected_data += credit[3]
    model._release = counted_release
    limit_probe, data_probe = env.ports[0].link.limits[CLS_P]
    last_limit = limit_probe.read()
    last_data = data_probe.read()
    partner_view = env.ports[0].link.core_view[CLS_P]
    last_view = partner_view.hdr_limit
    heard = []
    starts = []

    # Returns in the core's limit, and in the limit the partner has heard of by UpdateFC
    class LimitWatch:
        def tick(self, cycle: int):
            nonlocal last_limit, last_data, last_view, seen_data
            limit = limit_probe.read()
            seen_returns.extend([cycle] * ((limit - last_limit) % 256))
            last_limit = limit
            data = data_probe.read()
            seen_data += (data - last_data) % 4096
            last_data = data
            heard.extend([cycle] * ((partner_view.hdr_limit - last_view) % 256))
            last_view = partner_view.hdr_limit
    Pump(env).add(LimitWatch())

    # Each pair goes to both ports in a random order, so the two egress phases wander. Paced runs draw
    # from their own generator so that their stimulus does not depend on the tests run before them.
    draw = random.Random(f"{cocotb.RANDOM_SEED}:{name}:{ports}") if share else random
    order = []
    issued = 0

    def send_one():
        nonlocal issued
        data = payload(issued, PAIR_BYTES)
        tag = issued & 0xFF
        if drop_every and issued % drop_every == drop_every - 1:
            env.send(0, mem_write(HOST_BASE + (issued * PAIR_BYTES) % HOST_SPAN, data, requester(0), tag=tag),
                     on_accept=lambda offer: starts.append(offer.start))
            issued += 1
            return
        if not order:
            order.extend(draw.choice((tuple(ports), tuple(reversed(ports)))))
        port = order.pop(0)
        address = mem_window(port)[0] + (issued * PAIR_BYTES) % 0x8_0000
        env.send(0, mem_write(address, data, requester(0), tag=tag),
                 on_accept=lambda offer, port=port: (accepts[port].append(offer.accepted),
                                                     starts.append(offer.start)))
        issued += 1

    # Paced offer: one write to each port per period, queued at once
    wire_bytes = len(mem_write(mem_window(ports[0])[0], payload(0, PAIR_BYTES))) + FRAMING_BYTES
    period = wire_bytes / (share * DN_RATE) if share else 0.0
    offer_due = float(env.cycle)

    def top_up():
        nonlocal offer_due
        if not share:
            while len(source.queue) < PAIR_BACKLOG:
                send_one()
            return
        while env.cycle >= offer_due:
            for _ in ports:
                send_one()
            offer_due += period

    top_up()
    start_cycle = env.cycle
    start_stalls = source.credit_stalls
    start_ready = source.ready_stalls
    start_tlps = source.accepted_tlps
    stall_cycles = []
    deepest = 0
    delivered = {}
    while env.cycle - start_cycle < cycles:
        if share and not delivered and env.cycle - start_cycle >= PAIR_WARMUP:
            delivered = {port: (env.cycle, env.ports[port].sink.sent_tlps, env.ports[port].sink.sent_bytes)
                         for port in ports}
        top_up()
        stalled = source.credit_stalls
        await env.cycles(1)
        if source.credit_stalls != stalled:
            stall_cycles.append(env.cycle)
        deepest = max(deepest, sum(len(env.model.pending[port]) for port in ports))
    stalls = source.credit_stalls - start_stalls
    ready_low = source.ready_stalls - start_ready
    tlps = source.accepted_tlps - start_tlps
    backlog = len(source.queue)
    source.queue.clear()
    together = len(set(ends[ports[0]]) & set(ends[ports[1]]))
    adjacent = sum(1 for cycle in set(ends[ports[0]]) if cycle + 1 in ends[ports[1]] or cycle - 1 in ends[ports[1]])
    dropped = env.model.counters["ur_posted"][0]

    # Delivered wire bytes of each port over the window, against what was offered
    rates = {}
    for port, (cycle, sent_tlps, sent_bytes) in delivered.items():
        sink = env.ports[port].sink
        window_cycles = env.cycle - cycle
        wire = sink.sent_bytes - sent_bytes + (sink.sent_tlps - sent_tlps) * FRAMING_BYTES
        rates[port] = dict(cycles=window_cycles, tlps=sink.sent_tlps - sent_tlps,
                           delivered=wire / (window_cycles * share * DN_RATE),
                           link_share=wire / (window_cycles * DN_RATE),
                           gbps=wire * 8 * CLOCK_HZ / window_cycles / 1e9)
        verdict = "PASS" if rates[port]["delivered"] >= PAIR_RATE_SHARE else "FAIL"
        label = "TARGET " if rate_target else "rate "
        dut._log.info(f"{label}{name}_port{port} share={rates[port]['delivered']:.4f} limit={PAIR_RATE_SHARE} "
                      f"{verdict} offered={share:.2f} link_share={rates[port]['link_share']:.4f} "
                      f"gbps={rates[port]['gbps']:.1f} tlps={rates[port]['tlps']} cycles={window_cycles}")
    verdict = "PASS" if stalls == 0 else "FAIL"
    pair_name = "".join(str(port) for port in ports)
    stall_name = name if not share else f"{name}_ports{pair_name}_posted_stall"
    dut._log.info(f"TARGET {stall_name} cycles={stalls} limit=0 {verdict} tlps={tlps} dropped={dropped} "
                  f"same_cycle_ends={together} adjacent_ends={adjacent} rx_ready_low_cycles={ready_low} "
                  f"unsent_at_end={backlog}")

    await env.drain(limit=30_000)
    await env.cycles(300)
    del model._release

    # Return lag: the k-th header back in the core's limit against the k-th released by the model
    lags = [seen - due for due, seen in zip(expected_returns, seen_returns)]
    waits = [late - seen - env.ports[0].link.update_delay for seen, late in zip(seen_returns, heard)]
    loops = [late - start for start, late in zip(starts, heard)]
    limit_hdr, limit_data = read_limits(env, 0)[CLS_P]
    used_hdr, used_data = env.model.consumed[0][CLS_P]
    window = ((limit_hdr - used_hdr) % 256, (limit_data - used_data) % 4096)
    transit = [end - accept for port in ports for accept, end in zip(accepts[port], ends[port])]

    # Egress timing: beats of one TLP, and idle cycles before the next one when it was already stored
    timing = []
    for port in ports:
        spans = [end - first[1] + 1 for first, end in zip(firsts[port], ends[port])]
        gaps = [firsts[port][index + 1][0] - ends[port][index] - 1 for index in range(len(ends[port]) - 1)
                if index + 1 < len(accepts[port]) and accepts[port][index + 1] < ends[port][index]]
        timing.append(f"port {port} {bubbles[port]} cycles without a beat inside a TLP while the link was "
                      f"ready ({bubbles[port] / max(1, len(spans)):.2f} per TLP), first to last beat mean "
                      f"{sum(spans) / max(1, len(spans)):.1f} max {max(spans, default=0)} cycles, "
                      f"idle before a stored next TLP mean "
                      f"{sum(gaps) / max(1, len(gaps)):.1f} max {max(gaps, default=0)} cycles over {len(gaps)}")
    dut._log.info(f"{name}: " + "; ".join(timing))
    dut._log.info(f"{name}: stall cycles after the start {[cycle - start_cycle for cycle in stall_cycles]}, "
                  f"at most {deepest} writes queued for ports {ports[0]} and {ports[1]}, last ingress beat to "
                  f"last egress beat mean {sum(transit) / max(1, len(transit)):.1f} max {max(transit, default=0)} "
                  f"cycles, port 0 posted window {window[0]}/{window[1]} after the drain, posted header returns "
                  f"{len(seen_returns)} seen of {len(expected_returns)} released by the model, data credits "
                  f"{seen_data} seen of {expected_data}, lag mean "
                  f"{sum(lags) / max(1, len(lags)):.1f} max {max(lags, default=0)} cycles, UpdateFC wait mean "
                  f"{sum(waits) / max(1, len(waits)):.1f} max {max(waits, default=0)} cycles, partner's loop from "
                  f"a write's first beat to its header heard back mean {sum(loops) / max(1, len(loops)):.1f} "
                  f"max {max(loops, default=0)} cycles")

    env.finish()
    check_credits(env)
    growth = window[0] - POSTED_HEADERS
    assert len(seen_returns) == len(expected_returns) + growth, (
        f"port 0's posted limit rose by {len(seen_returns)} headers for {len(expected_returns)} returned "
        f"and {growth} grown")
    assert seen_data == expected_data + (window[1] - POSTED_DATA) % 4096, (
        f"port 0's posted data limit rose by {seen_data} credits for {expected_data} returned and a window "
        f"of {window[1]} against {POSTED_DATA} at link-up")
    return dict(stalls=stalls, tlps=tlps, together=together, adjacent=adjacent, rates=rates, window=window,
                stall_cycles=stall_cycles, deepest=deepest)


def check_paired(figures: dict, ports, together_min: int | None = POSTED_HEADERS, rates: bool = False):
    problems = []
    if together_min is not None and figures["together"] <= together_min:
        problems.append(f"ports {ports[0]} and {ports[1]} ended a write in the same cycle only "
                        f"{figures['together']} times, not more than the {together_min} posted headers of port 0")
    for port, rate in figures["rates"].items():
        if rates and rate["delivered"] < PAIR_RATE_SHARE:
            problems.append(f"port {port} delivered {rate['delivered']:.1%} of its offered rate "
                            f"({rate['gbps']:.1f} Gb/s, {rate['link_share']:.1%} of its link), limit "
                            f"{PAIR_RATE_SHARE:.0%}")
    if figures["stalls"]:
        first = figures["stall_cycles"][0] if figures["stall_cycles"] else -1
        problems.append(f"port 0 partner lacked posted credits in {figures['stalls']} cycles (first in cycle "
                        f"{first}), with at most {figures['deepest']} writes queued for ports "
                        f"{ports[0]} and {ports[1]}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_ar03_paired_returns(dut):
    """Equal writes from port 0 to ports 1 and 2 at the upstream rate, ending together often."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "ar03_posted_stall", PAIR_WINDOW)
    check_paired(figures, (1, 2))


@cocotb.test()
async def test_ar03_paired_returns_with_drops(dut):
    """As above with every sixteenth write unroutable, so the ingress returns credits to port 0 as well."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "ar03_posted_stall_with_drops", PAIR_WINDOW,
                                   drop_every=PAIR_DROP_EVERY)
    check_paired(figures, (1, 2))


@cocotb.test()
async def test_ar03_returns_across_pairs(dut):
    """Equal writes from port 0 to ports 1 and 3 at 95% of each link, which end in the same cycle."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "ar03_across_pairs", PAIR_WINDOW, ports=(1, 3),
                                   share=PAIR_OFFER_SHARE)
    check_paired(figures, (1, 3))


@cocotb.test()
async def test_pair_link_rate(dut):
    """Writes from port 0 to ports 1 and 2 at 95% of each link, which one bank slot pair must carry."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "pair_link_rate", PAIR_WINDOW, ports=(1, 2), share=PAIR_OFFER_SHARE,
                                   rate_target=True)
    check_paired(figures, (1, 2), together_min=None, rates=True)


@cocotb.test()
async def test_pair_link_rate_ports34(dut):
    """As above for the pair of ports 3 and 4."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "pair_link_rate", PAIR_WINDOW, ports=(3, 4), share=PAIR_OFFER_SHARE,
                                   rate_target=True)
    check_paired(figures, (3, 4), together_min=None, rates=True)


# -----------------------------------------------------------------------------
# AR-04: TLPs cut by link-down and payloads shorter than Length
# -----------------------------------------------------------------------------
class Background:
    """Writes from port 0 to the other downstream ports and from them upstream."""

    def __init__(self, env):
        self.env = env
        self.excluded = None
        self.running = True
        self.count = 0
        self.due = [0] * 5

    def _send(self, port: int, address: int, size: int, cycle: int, period: int):
        self.env.send(port, mem_write(address, payload(self.count, size), requester(port), tag=self.count & 0xFF))
        self.count += 1
        self.due[port] = cycle + period

    def tick(self, cycle: int):
        if not self.running:
            return
        active = [port for port in DOWN if port != self.excluded and self.env.ports[port].up]
        if not active:
            return
        if cycle >= self.due[0] and len(self.env.ports[0].source.queue) < 2:
            target = active[self.count % len(active)]
            address = mem_window(target)[0] + (self.count * 256) % HOST_SPAN
            self._send(0, address, 256, cycle, 16)
        for port in active:
            if cycle >= self.due[port] and len(self.env.ports[port].source.queue) < 2:
                address = host_of(port) + (self.count * 128) % HOST_SPAN
                self._send(port, address, 128, cycle, 32)


def port_quiet(env, port: int) -> bool:
    """Nothing to or from the port is in the switch or on its streams."""
    agent = env.ports[port]
    return (not env.model.pending[port]
            and all(held == [0, 0] for held in env.model.outstanding[port])
            and agent.source.idle() and agent.sink.parts is None)


def cut_after(env, port: int, offer, beats: int) -> dict:
    """Drop the port's link once the core has taken a number of beats of one TLP."""
    agent = env.ports[port]
    source = agent.source
    original = source.sample
    state = {"cycle": -1, "beats": 0}

    def sample(cycle: int):
        original(cycle)
        if state["cycle"] < 0 and source.current is offer and source.beat >= beats:
            state["cycle"] = cycle
            state["beats"] = source.beat
            agent.link.hold_down = True
            del source.sample
    source.sample = sample
    return state


@cocotb.test()
async def test_ar04_cut_and_short_tlps(dut):
    """Writes cut by link-down after 2 to 4 cells on every downstream port, and short payloads."""
    env = await raw_bench(dut, watchdog=400_000)
    pump = Pump(env)
    background = pump.add(Background(env))
    turnover = CellCount(env)
    cut_cells = 0
    partial_cells = 0
    cuts = 0
    beats_seen = {}

    # Until the cut and short TLPs alone have taken more cells than the store holds
    for round_index in range(CUT_ROUNDS_MAX):
        if cut_cells > STORE_CELLS:
            break
        for port in DOWN:
            background.excluded = port
            await env.wait_until(lambda: port_quiet(env, port), QUIET_LIMIT, f"port {port} to go quiet")
            await env.cycles(40)

            # A 17-cell write cut after a few cells
            beats = CUT_BEATS[(round_index * len(DOWN) + port) % len(CUT_BEATS)]
            address = host_of(port) + 0x3_0000 + cuts * 0x200
            victim = mem_write(address, payload(0xC0 + cuts, 512), requester(port), tag=(0xC0 + cuts) & 0xFF)
            offer = env.send(port, victim)
            state = cut_after(env, port, offer, beats)
            await env.wait_until(lambda: not env.ports[port].up, 2000, f"port {port} link to drop")
            partial = (state["beats"] * DN_BEAT_BYTES + CELL_BYTES - 1) // CELL_BYTES
            partial_cells += partial
            cut_cells += partial
            beats_seen[state["beats"]] = beats_seen.get(state["beats"], 0) + 1
            cuts += 1
            await env.cycles(random.randint(20, 80))
            env.ports[port].link.hold_down = False
            await env.wait_link_up([port])
            initial = [tuple(values) for values in env.ports[port].link.core_initial]
            assert initial == DOWN_INITFC, (f"port {port} advertised {initial} in InitFC after link-down "
                                            f"in cycle {state['cycle']}, expected {DOWN_INITFC}")

            # A write whose payload stops short of its Length
            size = SHORT_PAYLOADS[(round_index + port) % len(SHORT_PAYLOADS)]
            short = build.set_length(mem_write(host_of(port) + 0x3_8000, payload(size, size), requester(port),
                                               tag=(0xE0 + cuts) & 0xFF), 128)
            outcome = await inject(env, port, short)
            expect_outcome(outcome, "drop", "malformed", what=f"short payload on port {port}")
            cut_cells += cells(short)
            short = build.set_length(mem_write(mem_window(port)[0] + 0x6_0000, payload(size, size + 64),
                                               requester(0), tag=0xF0 + (cuts & 0xF)), 128)
            outcome = await inject(env, 0, short)
            expect_outcome(outcome, "drop", "malformed", what="short payload on port 0")
            cut_cells += cells(short)

            # The port carries traffic both ways again
            peer = DOWN[port % len(DOWN)]
            env.send(port, mem_write(address, payload(cuts, 512), requester(port), tag=(0xA0 + cuts) & 0xFF))
            env.send(port, mem_write(mem_window(peer)[0] + 0x4_0000 + cuts * 0x100, payload(cuts, 200),
                                     requester(port), tag=(0xB0 + cuts) & 0xFF))
            for index in range(2):
                env.send(0, mem_write(mem_window(port)[0] + 0x5_0000 + ((cuts * 2 + index) * 0x200) % HOST_SPAN,
                                      payload(cuts + index, 508), requester(0), tag=0x90 + index))
            await env.wait_until(lambda: port_quiet(env, port), QUIET_LIMIT, f"port {port} traffic to leave")

    background.running = False
    await env.drain(limit=40_000)
    await env.cycles(300)
    env.finish()
    check_credits(env)
    total = turnover.total + partial_cells
    dut._log.info(f"ar04: {cuts} writes cut by link-down (cuts by beats taken {dict(sorted(beats_seen.items()))}), "
                  f"{2 * cuts} short payloads, {cut_cells} cells in cut and short TLPs, "
                  f"{total} cells through the store")
    malformed = sum(env.model.counters["malformed"])
    assert malformed == 2 * cuts, f"the model counted {malformed} malformed TLPs for {2 * cuts} short payloads"
    assert cut_cells > STORE_CELLS, f"only {cut_cells} cells in cut and short TLPs"


# -----------------------------------------------------------------------------
# Idle latency on the paths test_targets leaves out
# -----------------------------------------------------------------------------
async def one_latency(env, port_in: int, port_out: int, tlp: bytes) -> int:
    sink = env.ports[port_out].sink
    before = len(sink.received)
    offer = env.send(port_in, tlp)
    await env.wait_until(lambda: len(sink.received) > before, 2000, f"the TLP from port {port_in} to leave")
    await env.drain(limit=2000)
    return sink.received[before].first_valid - offer.accepted


@cocotb.test()
async def test_idle_latency_more_paths(dut):
    """Peer writes of many beats, reads both ways and completions of one and many beats."""
    env = await raw_bench(dut)
    cases = (
        ("latency_peer_multibeat", 2, 3,
         lambda tag: mem_write(mem_window(3)[0] + 0x100, payload(tag, 256), requester(2), tag)),
        ("latency_peer_pair_multibeat", 1, 2,
         lambda tag: mem_write(mem_window(2)[0] + 0x100, payload(tag, 256), requester(1), tag)),
        ("latency_peer_pair_1beat", 4, 3,
         lambda tag: mem_write(mem_window(3)[0] + 0x200, payload(tag, 4), requester(4), tag)),
        ("latency_read_down_1beat", 0, 1,
         lambda tag: mem_read(mem_window(1)[0] + 0x100, 64, requester(0), tag)),
        ("latency_read_up_1beat", 3, 0,
         lambda tag: mem_read(HOST_BASE + 0x100, 64, requester(3), tag)),
        ("latency_cpl_down_1beat", 0, 2,
         lambda tag: build.completion(requester(2), requester(0), tag, payload(tag, 4))),
        ("latency_cpl_down_multibeat", 0, 4,
         lambda tag: build.completion(requester(4), requester(0), tag, payload(tag, 256))),
        ("latency_cpl_up_multibeat", 1, 0,
         lambda tag: build.completion(requester(0), requester(1), tag, payload(tag, 256))),
    )
    failures = []
    for name, port_in, port_out, make in cases:
        worst = 0
        for tag in range(4):
            worst = max(worst, await one_latency(env, port_in, port_out, make(tag)))
            await env.cycles(30)
        verdict = "PASS" if worst <= LATENCY_LIMIT else "FAIL"
        dut._log.info(f"TARGET {name} cycles={worst} limit={LATENCY_LIMIT} {verdict}")
        if worst > LATENCY_LIMIT:
            failures.append(f"{name} {worst} cycles")
    env.finish()
    assert not failures, "idle latency above the limit: " + ", ".join(failures)
