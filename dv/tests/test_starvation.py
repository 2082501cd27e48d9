# =============================================================================
# test_starvation.py : one class starved on one port while the rest flows
# =============================================================================

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model.harness import check_credits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_window
from tb.starve import (
    CLASS_NAMES, CompletionMonitor, Completer, CreditHold, Feeder, Pump, Requester,
    TrafficCount, WriteStream, flow_name, flow_rates,
)
from tb.stream import CLS_CPL, CLS_NP, CLS_P

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
WINDOW_CYCLES  = 20_000
EXHAUST_LIMIT  = 10_000                          # cycles for the partner's headers to run out
WRITE_PERIOD   = 24                              # cycles between writes of one stream
QUARTERS       = 4
DRAIN_CYCLES   = 60_000
HOST_SPAN      = 0x4_0000
DOWN           = (1, 2, 3, 4)


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
class Scenario:
    """Feeders on every port, completers and requesters built on demand."""

    def __init__(self, env):
        self.env = env
        self.pump = Pump(env)
        self.feeders = [self.pump.add(Feeder(env, port)) for port in range(5)]
        self.traffic = TrafficCount(env)
        self.monitor = CompletionMonitor(env)
        self.completers = {}
        self.readers = []
        self.writers = []

    def completer(self, port: int, chunk: int, latency):
        if port not in self.completers:
            self.completers[port] = self.pump.add(
                Completer(self.env, port, requester(port), chunk, latency, send=self.feeders[port].send))
        return self.completers[port]

    def reader(self, port: int, target_base: int, length: int, tags: int, count: int | None = None,
               span: int = HOST_SPAN):
        feeder = self.feeders[port]
        reader = Requester(self.env, port, requester(port), send=feeder.send, tags=tags)
        total = 10**9 if count is None else count
        addresses = (target_base + (index * length) % span for index in range(total))
        reader.stream(addresses, length, backlog=lambda: len(feeder.queues[CLS_NP]) < 2)
        self.readers.append(self.pump.add(reader))
        return reader

    def writer(self, port: int, bases, size: int = 128, count: int | None = None, period: int = WRITE_PERIOD):
        feeder = self.feeders[port]
        stream = WriteStream(feeder.send, requester(port), bases, size, period=period)
        limit = count

        def backlog():
            if limit is not None and stream.count >= limit:
                return False
            return len(feeder.queues[CLS_P]) < 2
        stream.backlog = backlog
        self.writers.append(self.pump.add(stream))
        return stream

    def stop(self):
        for reader in self.readers:
            reader.stop()
        for stream in self.writers:
            stream.running = False

    def quiet(self) -> bool:
        return (all(reader.idle() for reader in self.readers)
                and all(feeder.pending() == 0 for feeder in self.feeders)
                and all(not completer.due for completer in self.completers.values()))


def window_of(port: int) -> int:
    return mem_window(port)[0] + 0x1_0000


def host_of(port: int) -> int:
    return HOST_BASE + port * 0x10_0000


def state_report(env) -> str:
    """TLPs queued per egress and class, and the credits each partner may still spend."""
    queued = []
    for egress, pending in enumerate(env.model.pending):
        counts = [sum(1 for expect in pending if expect.cls == cls) for cls in range(3)]
        queued.append(f"{egress}:" + "/".join(str(count) for count in counts))
    credit = []
    for port, agent in enumerate(env.ports):
        views = [agent.link.core_view[cls] for cls in range(3)]
        credit.append(f"{port}:" + "/".join("-" if view is None else "%d.%d" % view.available() for view in views))
    return f"queued P/NP/CPL {' '.join(queued)}; ingress credits left P/NP/CPL {' '.join(credit)}"


# -----------------------------------------------------------------------------
# Hold, measure, release, drain
# -----------------------------------------------------------------------------
async def starve(dut, env, scenario, name: str, port: int, cls: int, must_flow):
    hold = CreditHold(env, port, cls)
    hold.start()

    # The partner also leaves its buffered TLPs of that class unprocessed
    paused = []
    if cls == CLS_CPL:
        paused = [reader for reader in scenario.readers if reader.port == port]
    elif cls == CLS_NP and port in scenario.completers:
        paused = [scenario.completers[port]]
    for agent in paused:
        agent.pause()

    # Window opens once the partner has no header left
    await env.wait_until(lambda: hold.available() is not None and hold.available()[0] == 0,
                         EXHAUST_LIMIT, f"port {port} {CLASS_NAMES[cls]} partner headers to run out")
    left = hold.available()
    exhausted_after = env.cycle - hold.start_cycle

    # Every required flow must move in every quarter of the window
    launched_before = hold.launched()
    snapshots = [scenario.traffic.snapshot()]
    for _ in range(QUARTERS):
        await env.cycles(WINDOW_CYCLES // QUARTERS)
        snapshots.append(scenario.traffic.snapshot())
        dut._log.info(f"cycle {env.cycle}: {state_report(env)}")
    starved_count = (hold.launched() - launched_before) % 256
    held_for = env.cycle - hold.start_cycle

    rates = flow_rates(snapshots[0], snapshots[-1])
    problems = []
    if starved_count:
        problems.append(f"{starved_count} {CLASS_NAMES[cls]} TLPs sent on port {port} "
                        f"with its credit returns held and no partner header left")
    for key in must_flow:
        quiet = [index for index in range(QUARTERS)
                 if flow_rates(snapshots[index], snapshots[index + 1])[key][0] == 0]
        if quiet:
            problems.append(f"{flow_name(*key)} stopped in window quarters {quiet}")

    # Release and drain everything
    hold.release()
    for agent in paused:
        agent.resume()
    scenario.stop()
    await env.wait_until(scenario.quiet, DRAIN_CYCLES, "the requesters and feeders to finish")
    await env.drain(limit=DRAIN_CYCLES)
    await env.cycles(300)
    env.finish()
    check_credits(env)

    figures = " ".join(f"{flow_name(*key)}={rates[key][1]:.2f}" for key in must_flow)
    verdict = "FAIL" if problems else "PASS"
    dut._log.info(f"TARGET starvation_{name} held={CLASS_NAMES[cls]}@port{port} hold_cycles={held_for} "
                  f"exhausted_after={exhausted_after} partner_left={left[0]}/{left[1]} "
                  f"window={WINDOW_CYCLES} starved_tx={starved_count} per_kcycle: {figures} {verdict}")
    dut._log.info(f"interleaved completions per egress: {scenario.monitor.interleaved}, "
                  f"feeder blocked cycles per port: {[feeder.blocked for feeder in scenario.feeders]}")
    assert not problems, f"starvation {name}: " + "; ".join(problems)


async def bench(dut):
    env = await raw_bench(dut, watchdog=EXHAUST_LIMIT + WINDOW_CYCLES + 2 * DRAIN_CYCLES + 40_000)
    return env, Scenario(env)


# -----------------------------------------------------------------------------
# Posted starved downstream while completions flow
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_starve_posted_downstream(dut):
    """Port 1 gets no posted credit back; its reads, its completions upstream and other writes go on."""
    env, scenario = await bench(dut)

    # Completers: root complex and endpoint 1
    scenario.completer(0, chunk=128, latency=100)
    scenario.completer(1, chunk=64, latency=40)

    # Port 1 reads host, the root complex reads port 1
    scenario.reader(1, host_of(1), 256, tags=16)
    scenario.reader(0, window_of(1), 128, tags=8)

    # Peer writes to port 1 outrun its posted credits
    scenario.writer(2, [window_of(1)], size=128, count=48, period=1)

    # Posted traffic elsewhere
    scenario.writer(0, [window_of(port) for port in (2, 3, 4)], size=128)
    scenario.writer(3, [host_of(3)], size=64)
    scenario.writer(4, [host_of(4)], size=256)

    must_flow = [
        ("rx", 1, CLS_NP), ("tx", 0, CLS_NP), ("tx", 1, CLS_CPL),
        ("tx", 1, CLS_NP), ("rx", 1, CLS_CPL), ("tx", 0, CLS_CPL),
        ("tx", 2, CLS_P), ("tx", 3, CLS_P), ("tx", 4, CLS_P), ("tx", 0, CLS_P),
    ]
    await starve(dut, env, scenario, "posted_down", 1, CLS_P, must_flow)


# -----------------------------------------------------------------------------
# Non-posted starved downstream
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_starve_nonposted_downstream(dut):
    """Port 2 gets no non-posted credit back; writes pass the blocked reads and completions flow."""
    env, scenario = await bench(dut)
    scenario.completer(0, chunk=64, latency=100)
    scenario.completer(2, chunk=64, latency=40)

    # Root complex reads of port 2 outrun its non-posted credits
    scenario.reader(0, window_of(2), 64, tags=24, count=24)

    # Posted writes to port 2 from the same ingress must pass the blocked reads
    scenario.writer(0, [window_of(port) for port in (2, 3)], size=128)

    # Endpoint reads of host, port 2 included
    for port in (2, 3, 4):
        scenario.reader(port, host_of(port), 128, tags=12)
    scenario.writer(1, [host_of(1)], size=128)

    must_flow = [
        ("tx", 2, CLS_P), ("tx", 3, CLS_P), ("tx", 2, CLS_CPL), ("rx", 2, CLS_NP),
        ("tx", 3, CLS_CPL), ("tx", 4, CLS_CPL), ("tx", 0, CLS_NP), ("tx", 0, CLS_P),
    ]
    await starve(dut, env, scenario, "nonposted_down", 2, CLS_NP, must_flow)


# -----------------------------------------------------------------------------
# Completions starved downstream
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_starve_completion_downstream(dut):
    """Port 3 gets no completion credit back; writes to it and other completions go on."""
    env, scenario = await bench(dut)
    scenario.completer(0, chunk=64, latency=100)
    scenario.completer(4, chunk=128, latency=40)

    # Port 3 reads more than its completion credits hold
    scenario.reader(3, host_of(3), 64, tags=40)

    # Posted writes to port 3 pass its blocked completions
    scenario.writer(0, [window_of(3), window_of(4)], size=128)

    # Completions upstream and to the other endpoints
    scenario.reader(0, window_of(4), 256, tags=8)
    for port in (1, 2, 4):
        scenario.reader(port, host_of(port), 256, tags=8)
    scenario.writer(2, [host_of(2)], size=64)

    # Non-posted requests may or may not pass completions, so none is sent to port 3
    must_flow = [
        ("tx", 3, CLS_P), ("rx", 4, CLS_CPL), ("tx", 0, CLS_CPL), ("tx", 1, CLS_CPL),
        ("tx", 2, CLS_CPL), ("tx", 4, CLS_CPL), ("tx", 0, CLS_P), ("tx", 0, CLS_NP),
    ]
    await starve(dut, env, scenario, "completion_down", 3, CLS_CPL, must_flow)


# -----------------------------------------------------------------------------
# Completions starved upstream
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_starve_completion_upstream(dut):
    """The root complex returns no completion credit; endpoint reads of host and writes go on."""
    env, scenario = await bench(dut)
    scenario.completer(0, chunk=128, latency=100)
    scenario.completer(1, chunk=64, latency=40)

    # Root complex reads of port 1 outrun its completion credits
    scenario.reader(0, window_of(1), 64, tags=40)

    # Endpoints read host and write to each other
    for port in DOWN:
        scenario.reader(port, host_of(port), 256, tags=8)
    scenario.writer(0, [window_of(port) for port in DOWN], size=128)
    scenario.writer(4, [window_of(2)], size=64)

    must_flow = [
        ("tx", 1, CLS_CPL), ("tx", 2, CLS_CPL), ("tx", 3, CLS_CPL), ("tx", 4, CLS_CPL),
        ("tx", 0, CLS_NP), ("tx", 2, CLS_P), ("tx", 1, CLS_P),
    ]
    await starve(dut, env, scenario, "completion_up", 0, CLS_CPL, must_flow)


# -----------------------------------------------------------------------------
# Every class of every port starved in turn
# -----------------------------------------------------------------------------
EACH_WINDOW = 3_000


def load_toward(scenario, port: int, cls: int, index: int):
    """Traffic of one class toward one egress port, from another port."""
    other = 1 if port == 0 else 0
    toward = host_of(other) if port == 0 else window_of(port)
    if cls == CLS_P:
        scenario.writer(other, [toward], size=128, period=4)
        return
    if cls == CLS_NP:
        scenario.completer(port, chunk=64, latency=40)
        reader_port, target = other, toward
    else:
        scenario.completer(other, chunk=32, latency=40)
        reader_port, target = port, window_of(other) if port == 0 else host_of(port)

    # A requester ID of its own per hold, so earlier readers ignore these completions
    feeder = scenario.feeders[reader_port]
    reader = Requester(scenario.env, reader_port, PcieId(requester(reader_port).bus, index, 0),
                       send=feeder.send, tags=64)
    addresses = (target + (count * 64) % HOST_SPAN for count in range(10**9))
    reader.stream(addresses, 64, backlog=lambda: len(feeder.queues[CLS_NP]) < 2)
    scenario.readers.append(scenario.pump.add(reader))


@cocotb.test()
async def test_starve_each_class(dut):
    """Each class of each port held for 3,000 cycles in turn while a peer write stream keeps moving."""
    env = await raw_bench(dut, watchdog=15 * (EXHAUST_LIMIT + EACH_WINDOW + DRAIN_CYCLES))
    scenario = Scenario(env)
    problems = []
    index = 0
    for port in range(5):
        for cls in (CLS_P, CLS_NP, CLS_CPL):
            index += 1
            name = f"{CLASS_NAMES[cls]} of port {port}"
            load_toward(scenario, port, cls, index)
            source, target = [candidate for candidate in (3, 4, 2) if candidate != port][:2]
            scenario.writer(source, [window_of(target)], size=64)

            hold = CreditHold(env, port, cls)
            hold.start()
            paused = []
            if cls == CLS_CPL:
                paused = [reader for reader in scenario.readers if reader.port == port]
            elif cls == CLS_NP:
                paused = [scenario.completers[port]]
            for agent in paused:
                agent.pause()

            await env.wait_until(lambda: hold.available() is not None and hold.available()[0] == 0,
                                 EXHAUST_LIMIT, f"{name}: partner headers to run out")
            launched = hold.launched()
            before = scenario.traffic.snapshot()
            await env.cycles(EACH_WINDOW)
            moved = flow_rates(before, scenario.traffic.snapshot())[("tx", target, CLS_P)][0]
            sent = (hold.launched() - launched) % 256
            if sent:
                problems.append(f"{name}: {sent} TLPs sent with no partner header left")
            if not moved:
                problems.append(f"{name}: writes from port {source} to port {target} stopped")

            hold.release()
            for agent in paused:
                agent.resume()
            scenario.stop()
            await env.wait_until(scenario.quiet, DRAIN_CYCLES, f"{name}: requesters and feeders to finish")
            dut._log.info(f"{name} held {EACH_WINDOW} cycles: {sent} sent, peer writes {moved}")

    await env.drain(limit=DRAIN_CYCLES)
    await env.cycles(300)
    env.finish()
    check_credits(env)
    assert not problems, "; ".join(problems)
