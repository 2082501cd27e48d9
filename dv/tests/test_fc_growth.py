# =============================================================================
# test_fc_growth.py : growth of a spent downstream credit window
# =============================================================================

import cocotb

from model.harness import check_credits, read_limits
from model.switch_model import CAP_CELLS, GROWTH_STEP, INIT_CREDITS, reserved_cells
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_window, mem_write
from tb.starve import CLASS_NAMES, Completer, CreditHold, Pump, Requester
from tb.stream import CLS_CPL, CLS_P, tlp_class

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
GROWTH_LIMIT   = 1_500                           # cycles from the spent window to a larger UpdateFC
GROWTH_WAIT    = 19_000                          # past the 18,000-cycle UpdateFC, so a late growth is measured
HOST_WINDOW    = (4, 128)                        # port 0 partner's window of the held class
TLP_BYTES      = 512                             # one header and 32 data credits
QUIET_CYCLES   = 1_000                           # several growth judgements with credits to spare
LONG_HOLD      = 5_000
CAP_LIMIT      = 12_000                          # cycles for a long hold to reach the cap
SETTLE_LIMIT   = 10_000
DRAIN_LIMIT    = 40_000
HOST_SPAN      = 0x10_0000


def payload(seed: int) -> bytes:
    return bytes((seed * 29 + index * 3) & 0xFF for index in range(TLP_BYTES))


def cap_headers(port: int, cls: int) -> int:
    """Largest header window the model allows within the class's cap."""
    init_hdr, init_data = INIT_CREDITS[port][cls]
    headers = init_hdr
    while True:
        steps = headers + 1 - init_hdr
        if reserved_cells(headers + 1, init_data + GROWTH_STEP[1] * steps) > CAP_CELLS[port]:
            return headers
        headers += 1


# -----------------------------------------------------------------------------
# Spent windows and their growth
# -----------------------------------------------------------------------------
class GrowthWatch:
    """Every cycle in which a partner spends its whole window of a class, and the UpdateFCs that follow.

    A window is spent when the partner starts a TLP with the last header
    credit of the limit the core presents, so it has nothing left of any
    limit it can have heard of. The window is the credits granted in all,
    those of stored TLPs and of the one starting included.
    """

    def __init__(self, env, port: int, cls: int):
        self.env = env
        self.port = port
        self.cls = cls
        self.link = env.ports[port].link
        self.spends = []
        source = env.ports[port].source
        gate = source.gate

        def watched(tlp: bytes) -> bool:
            taken = gate(tlp)
            if taken and tlp_class(tlp[0]) == cls:
                self._started()
            return taken
        source.gate = watched

    def _started(self):
        view = self.link.core_view[self.cls]
        limit_hdr, _ = self.link._read_limit(self.cls)
        if view.available()[0] or view.hdr_limit != limit_hdr:
            return
        used_hdr = self.env.model.consumed[self.port][self.cls][0]
        held_hdr = self.env.model.outstanding[self.port][self.cls][0]
        acked = self.last_ack(self.env.cycle)
        self.spends.append(dict(cycle=self.env.cycle, limit=limit_hdr, window=(limit_hdr - used_hdr + held_hdr) % 256,
                                acked=None if acked is None else acked[2],
                                since_ack=None if acked is None else self.env.cycle - acked[0]))

    def last_ack(self, before: int):
        entries = [entry for entry in self.link.ack_log if entry[1] == self.cls and entry[0] <= before]
        return entries[-1] if entries else None

    def growth_after(self, spend: dict) -> int | None:
        """Cycle of the first acknowledged UpdateFC with a larger header limit."""
        for cycle, cls, hdr, _ in self.link.ack_log:
            if cls == self.cls and cycle >= spend["cycle"] and 0 < (hdr - spend["limit"]) % 256 < 128:
                return cycle
        return None

    def describe(self, spend: dict) -> str:
        return (f"window of {spend['window']} headers spent in cycle {spend['cycle']} at limit {spend['limit']}, "
                f"last acknowledged limit {spend['acked']} sent {spend['since_ack']} cycles before")


async def wait_growth(env, watch: GrowthWatch, spend: dict) -> int | None:
    """Cycles from the spend to the larger UpdateFC, or None when none came in the watch."""
    await env.wait_until(lambda: watch.growth_after(spend) is not None or env.cycle - spend["cycle"] > GROWTH_WAIT,
                         GROWTH_WAIT + 100, "the growth watch")
    grown = watch.growth_after(spend)
    return None if grown is None else grown - spend["cycle"]


async def settle_limit(env, port: int, cls: int, quiet: int) -> tuple[int, int]:
    """Wait until a limit has stood for quiet cycles, acknowledged and heard by the partner.

    Further UpdateFCs of the same limit may come meanwhile, as the specification allows.
    """
    link = env.ports[port].link
    start = env.cycle
    since = env.cycle
    last = None
    while True:
        now = link._read_limit(cls)
        view = link.core_view[cls]
        acked = [entry for entry in link.ack_log if entry[1] == cls]
        heard = (view is not None and (view.hdr_limit, view.data_limit) == now
                 and not any(update[1] == cls for update in link.updates))
        if now != last or not heard or not acked or acked[-1][2:] != now:
            since = env.cycle
            last = now
        elif env.cycle - since >= quiet:
            return now
        if env.cycle - start > SETTLE_LIMIT + quiet:
            env.error(f"port {port} {CLASS_NAMES[cls]} limit did not settle in {SETTLE_LIMIT + quiet} cycles")
        await env.cycles(1)


def report(dut, name: str, port: int, cls: int, spend: dict, measured: int | None):
    passed = measured is not None and measured <= GROWTH_LIMIT
    shown = measured if measured is not None else f">{GROWTH_WAIT}"
    dut._log.info(f"TARGET {name} cycles={shown} limit={GROWTH_LIMIT} {'PASS' if passed else 'FAIL'} "
                  f"port={port} class={CLASS_NAMES[cls]} window={spend['window']} spent_cycle={spend['cycle']} "
                  f"limit_at_spend={spend['limit']} acked_limit={spend['acked']} since_ack={spend['since_ack']}")
    return passed


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class HostWrites:
    """512-byte writes from an endpoint to host memory, queued on its stream."""

    def __init__(self, env, port: int):
        self.env = env
        self.port = port
        self.count = 0

    def send(self, number: int = 1):
        for _ in range(number):
            index = self.count
            address = HOST_BASE + self.port * HOST_SPAN + (index * TLP_BYTES) % HOST_SPAN
            self.env.send(self.port, mem_write(address, payload(index + self.port), requester(self.port),
                                               tag=index & 0xFF))
            self.count += 1

    def queued(self) -> int:
        return len(self.env.ports[self.port].source.queue)


async def starve_host(env, hold: CreditHold, send, what: str):
    """Spend port 0's partner window of the held class, so later TLPs stay stored.

    The hold also keeps back returns already on their way, so it starts only
    once the partner's whole window is back.
    """
    await env.wait_until(lambda: hold.available() == HOST_WINDOW, SETTLE_LIMIT,
                         f"port 0 partner {what} window to come back")
    hold.start()
    send(HOST_WINDOW[0])
    await env.wait_until(lambda: hold.available() is not None and hold.available()[0] == 0, SETTLE_LIMIT,
                         f"port 0 partner {what} headers to run out")


def spent_window(env, port: int, cls: int, limit: tuple[int, int]) -> int:
    used_hdr = env.model.consumed[port][cls][0]
    return (limit[0] - used_hdr) % 256


async def release_and_check(dut, env, hold: CreditHold, port: int, cls: int, done=None):
    hold.release()
    if done is not None:
        await env.wait_until(done, DRAIN_LIMIT, "the traffic to finish")
    await env.drain(limit=DRAIN_LIMIT)
    env.finish()
    check_credits(env)
    overflows = env.model.counters["overflow"][port]
    assert overflows == 0, f"port {port}: {overflows} TLPs beyond the advertised credits"
    dut._log.info(f"port {port} {CLASS_NAMES[cls]} limits after the release: {read_limits(env, port)[cls]}")


def check_precondition(spend: dict, settled: tuple[int, int]):
    """The case needs a limit that has not changed since its last acknowledged UpdateFC."""
    assert spend["acked"] == spend["limit"] == settled[0], f"stimulus did not reach the case: {spend}"


# -----------------------------------------------------------------------------
# Posted window of port 1
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fc_growth_posted(dut):
    """Port 1's posted window spent with an unchanged, acknowledged limit must grow within 1,500 cycles."""
    port = 1
    env = await raw_bench(dut, watchdog=120_000, port_init={0: {CLS_P: HOST_WINDOW}})
    watch = GrowthWatch(env, port, CLS_P)
    writes = HostWrites(env, port)
    hold = CreditHold(env, 0, CLS_P)

    # Destination starved, every return of port 1 in its limit
    await starve_host(env, hold, writes.send, "posted")
    limit = await settle_limit(env, port, CLS_P, QUIET_CYCLES)

    # The partner spends its whole window and has one more write waiting
    window = spent_window(env, port, CLS_P, limit)
    assert window > 0, f"port {port} posted window spent before the case began"
    before = len(watch.spends)
    writes.send(window + 1)
    await env.wait_until(lambda: len(watch.spends) > before, SETTLE_LIMIT, f"port {port} posted window to be spent")
    spend = watch.spends[before]
    dut._log.info(watch.describe(spend))
    check_precondition(spend, limit)

    measured = await wait_growth(env, watch, spend)
    passed = report(dut, "fc_growth_posted", port, CLS_P, spend, measured)
    await release_and_check(dut, env, hold, port, CLS_P)
    assert passed, (f"port {port} posted: no UpdateFC with a larger limit within {GROWTH_LIMIT} cycles "
                    f"({'none' if measured is None else measured} cycles); {watch.describe(spend)}")


# -----------------------------------------------------------------------------
# Completion window of port 2
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fc_growth_completion(dut):
    """Port 2's completion window spent with an unchanged, acknowledged limit must grow within 1,500 cycles."""
    port = 2
    env = await raw_bench(dut, watchdog=120_000, port_init={0: {CLS_CPL: HOST_WINDOW}})
    pump = Pump(env)
    reader = pump.add(Requester(env, 0, requester(0), tags=32))
    pump.add(Completer(env, port, requester(port), chunk=TLP_BYTES, latency=16))
    watch = GrowthWatch(env, port, CLS_CPL)
    hold = CreditHold(env, 0, CLS_CPL)

    # Reads of 512 aligned bytes, each answered by one completion of 32 data credits
    base = mem_window(port)[0] + 0x1_0000
    issued = 0

    def read(number: int = 1):
        nonlocal issued
        for _ in range(number):
            assert reader.read(base + issued * TLP_BYTES, TLP_BYTES), "no free tag for a read"
            issued += 1

    # Destination starved, every return of port 2 in its limit
    await starve_host(env, hold, read, "completion")
    limit = await settle_limit(env, port, CLS_CPL, QUIET_CYCLES)

    # The endpoint spends its whole window and has one more completion waiting
    window = spent_window(env, port, CLS_CPL, limit)
    assert window > 0, f"port {port} completion window spent before the case began"
    before = len(watch.spends)
    read(window + 1)
    await env.wait_until(lambda: len(watch.spends) > before, SETTLE_LIMIT,
                         f"port {port} completion window to be spent")
    spend = watch.spends[before]
    dut._log.info(watch.describe(spend))
    check_precondition(spend, limit)

    measured = await wait_growth(env, watch, spend)
    passed = report(dut, "fc_growth_completion", port, CLS_CPL, spend, measured)
    await release_and_check(dut, env, hold, port, CLS_CPL, done=reader.idle)
    assert reader.completed == issued, f"{reader.completed} of {issued} reads completed"
    assert passed, (f"port {port} completion: no UpdateFC with a larger limit within {GROWTH_LIMIT} cycles "
                    f"({'none' if measured is None else measured} cycles); {watch.describe(spend)}")


# -----------------------------------------------------------------------------
# Long hold of port 3's destination, growth to the cap
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fc_growth_long_hold(dut):
    """Port 3's posted window, idle through a long hold and then spent, grows to its cap within 1,500 cycles a step."""
    port = 3
    env = await raw_bench(dut, watchdog=150_000, port_init={0: {CLS_P: HOST_WINDOW}})
    watch = GrowthWatch(env, port, CLS_P)
    writes = HostWrites(env, port)
    hold = CreditHold(env, 0, CLS_P)
    cap = cap_headers(port, CLS_P)

    # Destination starved for thousands of cycles while the partner keeps its credits
    await starve_host(env, hold, writes.send, "posted")
    limit = await settle_limit(env, port, CLS_P, LONG_HOLD)

    # Writes kept queued, so every grown window is spent again
    start = env.cycle
    before = len(watch.spends)
    checked = 0
    results = []
    while True:
        while writes.queued() < 2:
            writes.send()
        spends = watch.spends[before:]
        while checked < len(spends):
            spend = spends[checked]
            checked += 1
            if spend["window"] >= cap:
                continue
            if checked == 1:
                dut._log.info(watch.describe(spend))
                check_precondition(spend, limit)
            measured = await wait_growth(env, watch, spend)
            results.append((spend, measured))
            if measured is None or measured > GROWTH_LIMIT:
                break
        if results and (results[-1][1] is None or results[-1][1] > GROWTH_LIMIT):
            break
        if spends and spends[-1]["window"] >= cap:
            break
        if env.cycle - start > CAP_LIMIT:
            break
        await env.cycles(1)
    reached = max((spend["window"] for spend in watch.spends[before:]), default=0)
    to_cap = env.cycle - start

    steps = " ".join(f"{spend['window']}:{measured}" for spend, measured in results)
    worst = max((measured for _, measured in results if measured is not None), default=None)
    late = [(spend, measured) for spend, measured in results if measured is None or measured > GROWTH_LIMIT]
    passed = not late and reached >= cap and bool(results)
    shown = worst if not late else (late[0][1] if late[0][1] is not None else f">{GROWTH_WAIT}")
    dut._log.info(f"TARGET fc_growth_long_hold cycles={shown} limit={GROWTH_LIMIT} {'PASS' if passed else 'FAIL'} "
                  f"port={port} held_before_spend={LONG_HOLD} window_reached={reached} cap={cap} "
                  f"cycles_to_cap={to_cap} steps(window:cycles)={steps}")
    await release_and_check(dut, env, hold, port, CLS_P)
    assert results, "no window below the cap was spent"
    assert not late, "; ".join(f"no larger UpdateFC within {GROWTH_LIMIT} cycles "
                               f"({'none' if measured is None else measured} cycles) after the {watch.describe(spend)}"
                               for spend, measured in late)
    assert reached >= cap, f"the window reached {reached} headers in {to_cap} cycles, cap {cap}"
