# =============================================================================
# test_posted_returns.py : posted credit returns to port 0 from two egress ports
# =============================================================================

import random

import cocotb

from model.harness import check_credits, read_limits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import DN_RATE
from tb.pcie import mem_window, mem_write
from tb.starve import Pump
from tb.stream import CLS_P, FRAMING_BYTES

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
HOST_SPAN        = 0x4_0000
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


def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(size))


# -----------------------------------------------------------------------------
# Writes from port 0 to two downstream ports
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
async def test_returns_within_pair(dut):
    """Equal writes from port 0 to ports 1 and 2 at the upstream rate, ending together often."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "returns_within_pair_posted_stall", PAIR_WINDOW)
    check_paired(figures, (1, 2))


@cocotb.test()
async def test_returns_within_pair_with_drops(dut):
    """As above with every sixteenth write unroutable, so the ingress returns credits to port 0 as well."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "returns_within_pair_with_drops_posted_stall", PAIR_WINDOW,
                                   drop_every=PAIR_DROP_EVERY)
    check_paired(figures, (1, 2))


@cocotb.test()
async def test_returns_across_pairs(dut):
    """Equal writes from port 0 to ports 1 and 3 at 95% of each link, which end in the same cycle."""
    env = await raw_bench(dut, watchdog=PAIR_WINDOW + 60_000)
    figures = await paired_returns(dut, env, "returns_across_pairs", PAIR_WINDOW, ports=(1, 3),
                                   share=PAIR_OFFER_SHARE)
    check_paired(figures, (1, 3))
