# =============================================================================
# test_pair_rate.py : one-beat requests on both ports of a downstream pair
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model.harness import check_credits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_window, mem_write
from tb.starve import Completer, Pump, Requester
from tb.stream import CLS_NP, CLS_P, Probe

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
PAIR_RATE      = 0.9                             # TLPs per cycle accepted by the two ports together
WARMUP_CYCLES  = 2_000                           # growth of the posted and completion windows
WINDOW_CYCLES  = 5_000
BACKLOG        = 4
READ_TAGS      = 64
READ_BYTES     = 4
COMPLETER_WAIT = 16
BURST_LIMIT    = 2_000
DRAIN_LIMIT    = 60_000
SPAN           = 0x1_0000
PAIRS          = {(1, 2): (3, 4), (3, 4): (1, 2)}


def targets(port: int, others) -> list[int]:
    """Base addresses the port's requests rotate over: host memory, then each port of the other pair."""
    return [HOST_BASE + port * 0x10_0000] + [mem_window(other)[0] + port * SPAN for other in others]


def one_dword_write(bases, port: int, index: int) -> bytes:
    address = bases[index % 3] + (index // 3 * 4) % SPAN
    data = ((index * 0x0101_0101 + port) & 0xFFFF_FFFF).to_bytes(4, "little")
    return mem_write(address, data, requester(port), tag=index & 0xFF)


# -----------------------------------------------------------------------------
# Receive meter of one pair
# -----------------------------------------------------------------------------
class PairMeter:
    """Per-cycle view of both receive streams of a pair, read from the pins.

    Counts the TLPs taken on each port, the cycles in which at least one and
    both ports offered a beat, and the TLPs taken in those cycles.
    """

    def __init__(self, env, ports):
        self.env = env
        self.ports = ports
        self.pins = [(Probe(getattr(env.dut, f"i_p{port}_rx_valid")),
                      Probe(getattr(env.dut, f"o_p{port}_rx_ready")),
                      Probe(getattr(env.dut, f"i_p{port}_rx_eop"))) for port in ports]
        self.taken = [0, 0]
        self.offered_any = 0
        self.offered_both = 0
        self.taken_both = 0
        cocotb.start_soon(self._run())

    def snapshot(self) -> tuple:
        return (self.env.cycle, tuple(self.taken), self.offered_any, self.offered_both, self.taken_both)

    async def _run(self):
        clock = self.env.dut.i_clk
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            valid = [pins[0].read() for pins in self.pins]
            taken = [valid[index] and pins[1].read() and pins[2].read() for index, pins in enumerate(self.pins)]
            for index, done in enumerate(taken):
                self.taken[index] += int(bool(done))
            if any(valid):
                self.offered_any += 1
            if all(valid):
                self.offered_both += 1
                self.taken_both += sum(int(bool(done)) for done in taken)


def pair_figures(before: tuple, after: tuple) -> dict:
    cycles = after[0] - before[0]
    taken = [after[1][index] - before[1][index] for index in range(2)]
    offered_any = after[2] - before[2]
    offered_both = after[3] - before[3]
    taken_both = after[4] - before[4]
    return dict(cycles=cycles, taken=taken, rate=[count / cycles for count in taken],
                pair_rate=sum(taken) / cycles, offered_any=offered_any, offered_both=offered_both,
                both_rate=taken_both / offered_both if offered_both else 0.0)


def source_counts(env, ports) -> dict:
    return {port: (env.ports[port].source.credit_stalls, env.ports[port].source.ready_stalls) for port in ports}


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
async def pair_rate(dut, pair, kind: str):
    """Both ports of a pair offer one-beat requests back to back; the pair's accepted rate is measured.

    The pair's receive streams run at the stream rate, one beat per cycle,
    instead of the link's byte rate, so the pair is offered two TLPs per cycle.
    Transmit streams keep the link rate, which does not limit the run: at one
    TLP per cycle for the pair, port 0 and each port of the other pair get a
    third, 8 bytes per cycle with framing against 26.25 and 13.125, and the
    completions of one port's reads take 12 bytes per cycle against 13.125.
    """
    others = PAIRS[pair]
    env = await raw_bench(dut, watchdog=WARMUP_CYCLES + WINDOW_CYCLES + DRAIN_LIMIT + 40_000)
    for port in pair:
        env.ports[port].source.rate_limit = False
    meter = PairMeter(env, pair)
    pump = Pump(env)
    bases = {port: targets(port, others) for port in pair}

    writers = {}
    readers = {}
    if kind == "writes":
        for port in pair:
            writers[port] = 0
    else:
        for port in (0,) + others:
            pump.add(Completer(env, port, requester(port), chunk=64, latency=COMPLETER_WAIT))
        for port in pair:
            reader = Requester(env, port, requester(port), tags=READ_TAGS)
            addresses = (bases[port][index % 3] + (index // 3 * READ_BYTES) % SPAN for index in range(10**9))
            reader.stream(addresses, READ_BYTES,
                          backlog=lambda port=port: len(env.ports[port].source.queue) < BACKLOG)
            readers[port] = pump.add(reader)

    def top_up():
        for port in writers:
            source = env.ports[port].source
            while len(source.queue) < BACKLOG:
                env.send(port, one_dword_write(bases[port], port, writers[port]))
                writers[port] += 1

    # Warm-up, then the measured window
    start = env.cycle
    before = None
    counts_before = None
    tx_before = None
    while env.cycle - start < WARMUP_CYCLES + WINDOW_CYCLES:
        if before is None and env.cycle - start >= WARMUP_CYCLES:
            before = meter.snapshot()
            counts_before = source_counts(env, pair)
            tx_before = env.ports[0].sink.sent_tlps
        top_up()
        await env.cycles(1)
    after = meter.snapshot()
    counts_after = source_counts(env, pair)
    tx_up = env.ports[0].sink.sent_tlps - tx_before
    queued_up = len(env.model.pending[0])

    # Stop offering and deliver everything
    writers.clear()
    for reader in readers.values():
        reader.stop()
    await env.wait_until(lambda: all(reader.idle() for reader in readers.values())
                         and all(env.ports[port].source.idle() for port in pair),
                         DRAIN_LIMIT, "the requests to finish")
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)

    figures = pair_figures(before, after)
    stalls = {port: (counts_after[port][0] - counts_before[port][0], counts_after[port][1] - counts_before[port][1])
              for port in pair}
    passed = figures["pair_rate"] >= PAIR_RATE
    name = f"pair_rate_{kind}_ports{pair[0]}{pair[1]}"
    for index, port in enumerate(pair):
        dut._log.info(f"TARGET {name}_port{port} tlps_per_cycle={figures['rate'][index]:.3f} "
                      f"tlps={figures['taken'][index]} credit_stall_cycles={stalls[port][0]} "
                      f"rx_ready_low_cycles={stalls[port][1]}")
    dut._log.info(f"TARGET {name} tlps_per_cycle={figures['pair_rate']:.3f} limit={PAIR_RATE} "
                  f"{'PASS' if passed else 'FAIL'} cycles={figures['cycles']} "
                  f"offered_cycles={figures['offered_any']} both_offered_cycles={figures['offered_both']} "
                  f"tlps_per_both_offered_cycle={figures['both_rate']:.3f} "
                  f"tx0_tlps_per_cycle={tx_up / figures['cycles']:.3f} queued_for_port0_at_end={queued_up}")
    assert passed, (f"ports {pair[0]} and {pair[1]} accepted {figures['pair_rate']:.3f} TLP per cycle together "
                    f"over {figures['cycles']} cycles, limit {PAIR_RATE}; the partners lacked credits in "
                    f"{stalls[pair[0]][0]} and {stalls[pair[1]][0]} cycles and rx_ready was low in "
                    f"{stalls[pair[0]][1]} and {stalls[pair[1]][1]} cycles of an offered beat")


@cocotb.test()
async def test_pair_rate_writes_ports12(dut):
    """One-dword writes back to back on ports 1 and 2 to port 0, 3 and 4."""
    await pair_rate(dut, (1, 2), "writes")


@cocotb.test()
async def test_pair_rate_writes_ports34(dut):
    """One-dword writes back to back on ports 3 and 4 to port 0, 1 and 2."""
    await pair_rate(dut, (3, 4), "writes")


@cocotb.test()
async def test_pair_rate_reads_ports12(dut):
    """One-beat reads back to back on ports 1 and 2 to port 0, 3 and 4, answered there."""
    await pair_rate(dut, (1, 2), "reads")


@cocotb.test()
async def test_pair_rate_reads_ports34(dut):
    """One-beat reads back to back on ports 3 and 4 to port 0, 1 and 2, answered there."""
    await pair_rate(dut, (3, 4), "reads")


# -----------------------------------------------------------------------------
# Burst within the partners' whole windows
# -----------------------------------------------------------------------------
def window_back(env, port: int, cls: int) -> bool:
    """Every credit of the class returned, acknowledged and heard by the partner."""
    link = env.ports[port].link
    view = link.core_view[cls]
    return (view is not None and (view.hdr_limit, view.data_limit) == link._read_limit(cls)
            and env.model.outstanding[port][cls] == [0, 0]
            and not any(update[1] == cls for update in link.updates)
            and not (link.updfc_req.read() >> cls) & 1)


async def pair_burst(dut, pair):
    """Both ports of a pair offer their whole posted and non-posted windows in the same cycle.

    The posted windows first grow under a warm-up of one-dword writes. Then
    every credit comes back, and each port is given one-dword writes and
    one-beat reads, alternating, for exactly the credits its partner holds,
    so neither stream waits for credits and the pair's rate is the ingress's
    own.
    """
    others = PAIRS[pair]
    env = await raw_bench(dut, watchdog=WARMUP_CYCLES + DRAIN_LIMIT + 40_000)
    for port in pair:
        env.ports[port].source.rate_limit = False
    pump = Pump(env)
    for port in (0,) + others:
        pump.add(Completer(env, port, requester(port), chunk=64, latency=COMPLETER_WAIT))
    readers = {port: pump.add(Requester(env, port, requester(port), tags=READ_TAGS)) for port in pair}
    bases = {port: targets(port, others) for port in pair}
    counts = {port: 0 for port in pair}
    meter = PairMeter(env, pair)

    # Posted windows grow while the writes wait for credits
    start = env.cycle
    while env.cycle - start < WARMUP_CYCLES:
        for port in pair:
            while len(env.ports[port].source.queue) < BACKLOG:
                env.send(port, one_dword_write(bases[port], port, counts[port]))
                counts[port] += 1
        await env.cycles(1)
    await env.drain(limit=DRAIN_LIMIT)
    await env.wait_until(lambda: all(window_back(env, port, cls) for port in pair for cls in (CLS_P, CLS_NP)),
                         DRAIN_LIMIT, "every window to come back")

    # Both ports start in the same cycle
    before = meter.snapshot()
    windows = {}
    for port in pair:
        link = env.ports[port].link
        posted = link.core_view[CLS_P].available()[0]
        reads = link.core_view[CLS_NP].available()[0]
        windows[port] = (posted, reads)
        for index in range(max(posted, reads)):
            if index < posted:
                env.send(port, one_dword_write(bases[port], port, counts[port]))
                counts[port] += 1
            if index < reads:
                address = bases[port][index % 3] + (index // 3 * READ_BYTES) % SPAN + 0x8000
                assert readers[port].read(address, READ_BYTES), "no free tag for a read"
    offers = [offer for port in pair for offer in env.ports[port].source.queue]
    total = len(offers)
    stalls_before = [env.ports[port].source.credit_stalls for port in pair]
    began = env.cycle
    while any(offer.accepted < 0 for offer in offers):
        if env.cycle - began > BURST_LIMIT:
            sources = [env.ports[port].source for port in pair]
            env.error(f"burst of {total} TLPs not taken in {BURST_LIMIT} cycles: "
                      f"{sum(offer.accepted >= 0 for offer in offers)} taken, "
                      f"queued {[len(source.queue) for source in sources]}, "
                      f"credit stalls {[source.credit_stalls for source in sources]}, "
                      f"rx_ready low {[source.ready_stalls for source in sources]}")
        await env.cycles(1)
    cycles = max(offer.accepted for offer in offers) - min(offer.start for offer in offers) + 1
    stalls = [env.ports[port].source.credit_stalls - stalls_before[index] for index, port in enumerate(pair)]
    burst = pair_figures(before, meter.snapshot())

    await env.wait_until(lambda: all(reader.idle() for reader in readers.values()), DRAIN_LIMIT,
                         "the reads to complete")
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)

    rate = total / cycles
    passed = rate >= PAIR_RATE
    dut._log.info(f"TARGET pair_burst_ports{pair[0]}{pair[1]} tlps_per_cycle={rate:.3f} limit={PAIR_RATE} "
                  f"{'PASS' if passed else 'FAIL'} tlps={total} cycles={cycles} "
                  f"both_offered_cycles={burst['offered_both']} "
                  f"tlps_per_both_offered_cycle={burst['both_rate']:.3f} credit_stall_cycles={stalls} "
                  + " ".join(f"port{port}_posted/reads={windows[port][0]}/{windows[port][1]}" for port in pair))
    assert passed, (f"ports {pair[0]} and {pair[1]} took a burst of {total} one-beat requests within credits "
                    f"in {cycles} cycles, {rate:.3f} TLP per cycle, limit {PAIR_RATE}")


@cocotb.test()
async def test_pair_burst_ports12(dut):
    """Ports 1 and 2 offer their whole posted and non-posted windows at once."""
    await pair_burst(dut, (1, 2))


@cocotb.test()
async def test_pair_burst_ports34(dut):
    """Ports 3 and 4 offer their whole posted and non-posted windows at once."""
    await pair_burst(dut, (3, 4))
