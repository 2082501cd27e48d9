# =============================================================================
# test_fc_edges.py : growth at link-down and returns, store under full load
# =============================================================================

import cocotb
from cocotbext.pcie.core.utils import PcieId

from model.harness import check_credits, read_limits
from model.switch_model import INIT_CREDITS
from model.tlp_build import cfg_read
from tb.bench import HOST_BASE, raw_bench, requester
from tb.credit_watch import CreditWatch, cap_window
from tb.pcie import INTERNAL_BUS, UP_BUS, mem_window, mem_write
from tb.starve import CLASS_NAMES, Completer, Feeder, Pump, Requester, TrafficCount, tap_tx
from tb.stream import CLS_CPL, CLS_NP, CLS_P, FRAMING_BYTES, Offer, tlp_class
from test_fc_growth import GrowthWatch, wait_growth
from test_link_down import completion, payload, port_report, wait_for, wait_up

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
WATCHDOG         = 150_000
FLUSH_HELD       = 300                           # cycles the stored TLP keeps the flush open
DOWN_CYCLES      = 4
SWEEP_SPAN       = 4                             # cycles either side of the growth seen at the ports
GROWTH_LIMIT     = 1_500                         # cycles from a spent window to a larger UpdateFC
GROWTH_ORDER     = (2, 4, 8, 9)                  # header windows of one stalled class, doubling to the cap
SETTLE_QUIET     = 300                           # past the 288-cycle deadline of the snapshot
SETTLE_LIMIT     = 5_000
RACE_BEFORE      = 6                             # header beat offsets around the first return
RACE_AFTER       = 4
LOAD_CYCLES      = 12_000
LOAD_WINDOW      = 2_000
LOAD_PAYLOAD     = 500                           # sixteen cells behind a 3-dword header, four in each bank
CONFIG_EVERY     = 200                           # cycles between configuration reads from port 0
STALL_LIMIT      = 96 + 1                        # cell write stall of ports 1 to 4, plus the pair decoder cycle
READER_ID        = PcieId(0, 1, 0)


def one_beat(port: int, cls: int, number: int) -> bytes:
    """A one-dword write or completion from a downstream port to port 0, one beat long."""
    tag = number & 0xFF
    if cls == CLS_P:
        return mem_write(HOST_BASE + 0x40 * (number % 0x4000), payload(number, 4), requester(port), tag)
    return completion(PcieId(0, 0, 0), tag, 4, completer=requester(port))


def hold_upstream(env, held: bool):
    """Port 0's link layer stops taking beats, so TLPs to port 0 stay in the store."""
    env.ports[0].sink.backpressure = 1.0 if held else 0.0


def initial(port: int, cls: int) -> tuple[int, int]:
    return INIT_CREDITS[port][cls]


class Schedule:
    """Actions run at the start of a given cycle, before any port drives its inputs."""

    def __init__(self, env):
        self.env = env
        self.actions = {}
        agent = env.ports[0]
        original = agent.drive

        def drive(cycle, in_reset):
            for action in self.actions.pop(cycle, ()):
                action()
            original(cycle, in_reset)
        agent.drive = drive

    def at(self, cycle: int, action):
        assert cycle > self.env.cycle, f"cycle {cycle} already begun"
        self.actions.setdefault(cycle, []).append(action)


async def settle_port(env, port: int, cls: int, quiet: int):
    """Nothing of the class stored, its limit acknowledged and heard by the partner, for quiet cycles."""
    link = env.ports[port].link
    start = env.cycle
    since = env.cycle
    while True:
        limit = link._read_limit(cls)
        view = link.core_view[cls]
        acked = [entry[2:] for entry in link.ack_log if entry[1] == cls and entry[0] >= link.up_cycle]
        sent = acked[-1] if acked else (tuple(link.core_initial[cls]) if link.core_initial else None)
        quiet_now = (link.up and env.model.outstanding[port][cls] == [0, 0] and view is not None
                     and (view.hdr_limit, view.data_limit) == limit and sent == limit
                     and not any(update[1] == cls for update in link.updates)
                     and not link.updfc_req.read())
        if not quiet_now:
            since = env.cycle
        elif env.cycle - since >= quiet:
            return limit
        if env.cycle - start > SETTLE_LIMIT + quiet:
            env.error(f"port {port} {CLASS_NAMES[cls]} did not settle in {SETTLE_LIMIT + quiet} cycles")
        await env.cycles(1)


async def bounce(env, port: int):
    """Link-down with nothing stored, so the port restarts from its initial limits."""
    link = env.ports[port].link
    link.drop(DOWN_CYCLES)
    await wait_for(env, lambda: not link.up, 100, f"port {port} link to fall")
    await wait_up(env, port)


# -----------------------------------------------------------------------------
# Link-down around a growth judgement
# -----------------------------------------------------------------------------
async def growth_at_link_down(dut, port: int, cls: int):
    name = f"port {port} {CLASS_NAMES[cls]}"
    env = await raw_bench(dut, watchdog=WATCHDOG)
    watch = CreditWatch(env)
    link = env.ports[port].link
    number = 0

    # Calibration: the window spent with nothing returned, growth seen at the ports
    assert read_limits(env, port)[cls] == initial(port, cls), f"{name}: limits moved before the case"
    hold_upstream(env, True)
    offer = env.send(port, one_beat(port, cls, number))
    number += 1
    await wait_for(env, lambda: offer.accepted >= 0, 2000, f"{name} to take the calibration TLP")
    await env.cycles(200)
    grown = watch.first_change(port, cls, offer.accepted)
    assert grown is not None, f"{name}: a spent window of one header did not grow within 200 cycles"
    growth = grown - offer.accepted
    dut._log.info(f"{name}: window spent in cycle {offer.accepted}, grown limit presented {growth} cycles later")
    hold_upstream(env, False)
    await env.drain(limit=10_000)
    await bounce(env, port)

    # Sweep the fall over the cycles around that growth
    offsets = range(max(1, growth - SWEEP_SPAN), growth + SWEEP_SPAN + 1)
    outcomes = []
    restarts = []
    for offset in offsets:
        await env.drain(limit=10_000)
        assert read_limits(env, port)[cls] == initial(port, cls), (
            f"{name}: limits {read_limits(env, port)[cls]} before the fall {offset} cycles after the spend, "
            f"expected the initial {initial(port, cls)}")
        hold_upstream(env, True)

        def fall(offer, offset=offset):
            link.drop(DOWN_CYCLES, at=offer.accepted + offset)
        offer = env.send(port, one_beat(port, cls, number), on_accept=fall)
        number += 1
        await wait_for(env, lambda: offer.accepted >= 0 and not link.up, 2000, f"{name} link to fall")
        await env.cycles(2)
        fell = link.down_cycle

        # The stored TLP keeps the flush open
        for _ in range(FLUSH_HELD):
            assert not link.enable_seen and not link.up, (
                f"{name}, fall {offset} cycles after the spend: link_enable rose in cycle {link.enable_rise} "
                f"while a TLP received from the port was still stored")
            await env.cycles(1)
        step = watch.first_change(port, cls, offer.accepted)
        outcomes.append(f"{offset}:{'none' if step is None else 'before' if step < fell else 'flush'}")
        hold_upstream(env, False)
        released = env.cycle
        await wait_up(env, port)
        restarts.append(link.enable_rise - released)
        assert link.core_initial == [initial(port, every) for every in range(3)], (
            f"{name}, fall {offset} cycles after the spend: InitFC {link.core_initial}")
        await env.drain(limit=10_000)
        window = watch.window(port, cls)
        assert window == initial(port, cls), (
            f"{name}, fall {offset} cycles after the spend: window {window} on the new link, "
            f"expected the initial {initial(port, cls)}")
    dut._log.info(f"{name}: fall after the spend in cycles, and growth before the fall, in the flush or none: "
                  f"{' '.join(outcomes)}; link_enable rose {min(restarts)} to {max(restarts)} cycles after "
                  f"port 0 took beats again")

    # Growth to the cap on the last link, so no step was lost to the flushes
    await grow_to_cap(dut, env, watch, port, cls, number)
    hold_upstream(env, False)
    await env.drain(limit=20_000)
    env.finish()
    check_credits(env)


async def grow_to_cap(dut, env, watch, port: int, cls: int, number: int):
    """Spend every window while nothing returns, until the cap. Each step must come within the limit."""
    name = f"port {port} {CLASS_NAMES[cls]}"
    growth = GrowthWatch(env, port, cls)
    link = env.ports[port].link
    hold_upstream(env, True)
    windows = []
    cycles = []
    cap = cap_window(port, cls)
    while not windows or windows[-1] < cap[0]:
        before = len(growth.spends)
        available = link.core_view[cls].available()[0]
        for _ in range(available):
            env.send(port, one_beat(port, cls, number))
            number += 1
        await wait_for(env, lambda: len(growth.spends) > before, 5000, f"{name} window to be spent")
        spend = growth.spends[before]
        measured = await wait_growth(env, growth, spend)
        assert measured is not None and measured <= GROWTH_LIMIT, (
            f"{name}: no larger UpdateFC within {GROWTH_LIMIT} cycles ({measured}); {growth.describe(spend)}")
        await wait_for(env, lambda: link.core_view[cls].available()[0] > 0, 2000, f"{name} partner to hear")
        windows.append(watch.window(port, cls)[0])
        cycles.append(measured)
    dut._log.info(f"TARGET fc_edges_regrowth port={port} class={CLASS_NAMES[cls]} windows={windows} "
                  f"cycles={cycles} limit={GROWTH_LIMIT}")
    assert tuple(windows) == GROWTH_ORDER, f"{name}: windows grew {windows}, expected {list(GROWTH_ORDER)}"
    assert watch.window(port, cls) == cap, f"{name}: window {watch.window(port, cls)} at the cap {cap}"


@cocotb.test()
async def test_growth_at_link_down_posted(dut):
    """Port 1 spends its posted window and its link falls in the cycles around the growth."""
    await growth_at_link_down(dut, 1, CLS_P)


@cocotb.test()
async def test_growth_at_link_down_completion(dut):
    """Port 2 spends its completion window and its link falls in the cycles around the growth."""
    await growth_at_link_down(dut, 2, CLS_CPL)


# -----------------------------------------------------------------------------
# Last credit received as a return and a growth step reach the limit
# -----------------------------------------------------------------------------
async def growth_racing_return(dut, port: int, cls: int):
    name = f"port {port} {CLASS_NAMES[cls]}"
    env = await raw_bench(dut, watchdog=WATCHDOG)
    watch = CreditWatch(env)
    schedule = Schedule(env)
    link = env.ports[port].link
    source = env.ports[port].source
    upstream = env.ports[0].sink
    number = 0

    async def spend_window_of_one():
        nonlocal number
        offer = env.send(port, one_beat(port, cls, number))
        number += 1
        await wait_for(env, lambda: offer.accepted >= 0, 2000, f"{name} to take a TLP")

    async def stored_at_upstream(count: int):
        """Send count TLPs that wait on port 0's stream, the first on its transmit beat."""
        nonlocal number
        offers = []
        for _ in range(count):
            offers.append(env.send(port, one_beat(port, cls, number)))
            number += 1
        await wait_for(env, lambda: all(offer.accepted >= 0 for offer in offers) and upstream.stalled is not None,
                       2000, f"{name} TLPs to wait at port 0")

    # Calibration: cycles from a transmit beat on port 0 to the raised limit
    await spend_window_of_one()
    await settle_port(env, port, cls, 0)
    hold_upstream(env, True)
    await stored_at_upstream(1)
    release = env.cycle + 4
    schedule.at(release, lambda: hold_upstream(env, False))
    await env.cycles(100)
    raised = watch.first_change(port, cls, release)
    assert raised is not None, f"{name}: no return within 100 cycles of the transmit beat"
    latency = raised - release
    dut._log.info(f"{name}: return presented {latency} cycles after the transmit beat on port 0")

    # Header beat of the last credit from RACE_BEFORE cycles before the first return to RACE_AFTER after
    results = []
    for mode in ("settled", "prompt"):
        for offset in range(-RACE_BEFORE, RACE_AFTER + 1):
            quiet = SETTLE_QUIET if mode == "settled" else 0
            await settle_port(env, port, cls, quiet)
            window = watch.window(port, cls)[0]
            if window >= cap_window(port, cls)[0]:
                await bounce(env, port)
                await settle_port(env, port, cls, quiet)
                window = watch.window(port, cls)[0]
            if window == 1:
                await spend_window_of_one()
                await settle_port(env, port, cls, quiet)
                window = watch.window(port, cls)[0]
            available = link.core_view[cls].available()[0]
            assert available == window, f"{name}: partner holds {available} of a window of {window}"

            hold_upstream(env, True)
            await stored_at_upstream(window - 1)
            release = env.cycle + 2 + RACE_BEFORE
            last = Offer(one_beat(port, cls, number))
            number += 1
            schedule.at(release, lambda: hold_upstream(env, False))
            schedule.at(release + latency + offset, lambda offer=last: source.queue.append(offer))
            await wait_for(env, lambda: last.accepted >= 0, 2000, f"{name} to take the last credit's TLP")
            await settle_port(env, port, cls, 0)
            grown = watch.window(port, cls)[0]
            results.append((mode, last.accepted - release - latency, window, grown))
    await env.drain(limit=20_000)

    windows = [window for _, _, window, _ in results] + [grown for _, _, _, grown in results]
    achieved = sorted({value for _, value, _, _ in results})
    dut._log.info(f"{name}: mode, header beat less first return, window before and after: "
                  + " ".join(f"{mode}:{value}:{window}>{grown}" for mode, value, window, grown in results))
    dut._log.info(f"TARGET fc_edges_return_race port={port} class={CLASS_NAMES[cls]} cases={len(results)} "
                  f"offsets={achieved} windows={sorted(set(windows))} max_window={watch.max_window[(port, cls)]} "
                  f"max_steps={watch.max_steps}")
    assert -2 in achieved and 0 in achieved and 2 in achieved, (
        f"{name}: header beats landed at {achieved} cycles from the first return, not around it")
    assert set(windows) <= set(GROWTH_ORDER), f"{name}: windows {sorted(set(windows))} off the doubling order"
    assert all(grown >= window for _, _, window, grown in results), f"{name}: a window shrank"
    env.finish()
    check_credits(env)


@cocotb.test()
async def test_growth_racing_return_posted(dut):
    """Port 1's last posted credit is taken in the cycles around a return and a growth step."""
    await growth_racing_return(dut, 1, CLS_P)


@cocotb.test()
async def test_growth_racing_return_completion(dut):
    """Port 2's last completion credit is taken in the cycles around a return and a growth step."""
    await growth_racing_return(dut, 2, CLS_CPL)


# -----------------------------------------------------------------------------
# Store under full load on one pair slot
# -----------------------------------------------------------------------------
class StallWatch:
    """Longest run of cycles in which a port offers a beat and rx_ready is low."""

    def __init__(self, env, ports):
        self.longest = {port: 0 for port in ports}
        self.run = {port: 0 for port in ports}
        for port in ports:
            source = env.ports[port].source
            original = source.sample

            def sample(cycle, port=port, source=source, original=original):
                if source.offering and not source.ready.read():
                    self.run[port] += 1
                    self.longest[port] = max(self.longest[port], self.run[port])
                else:
                    self.run[port] = 0
                original(cycle)
            source.sample = sample


class Backlog:
    """Keeps one class queue of a partner topped up from a TLP maker."""

    def __init__(self, feeder, make, depth: int = 2):
        self.feeder = feeder
        self.make = make
        self.depth = depth
        self.count = 0
        self.running = True

    def tick(self, cycle: int):
        while self.running and len(self.feeder.queues[CLS_P]) < self.depth:
            self.feeder.send(self.make(self.count))
            self.count += 1


@cocotb.test()
async def test_store_pair_full_load(dut):
    """Ports 1 and 2 receive and send at their link rates while port 0 and the local writer use the store too."""
    env = await raw_bench(dut, watchdog=WATCHDOG)
    watch = CreditWatch(env)
    stalls = StallWatch(env, (0, 1, 2))
    traffic = TrafficCount(env)
    pump = Pump(env)
    pair = (1, 2)
    feeders = {port: pump.add(Feeder(env, port)) for port in (0,) + pair}

    def block(number: int) -> bytes:
        return bytes((number * 13 + index * 7) & 0xFF for index in range(LOAD_PAYLOAD))

    # Port 0: writes to both pair ports, reads of sixteen cells from each
    reader = Requester(env, 0, READER_ID, send=feeders[0].send, tags=8)
    for port in pair:
        pump.add(Completer(env, port, requester(port), chunk=512, latency=16, send=feeders[port].send))

    def from_upstream(count: int) -> bytes:
        port = pair[count % 2]
        address = mem_window(port)[0] + 0x2_0000 + (count * 512) % 0x1_0000
        return mem_write(address, block(count), requester(0), count & 0xFF)

    # Ports 1 and 2: writes to the host and now and then to each other
    def from_pair(port: int):
        other = pair[1] if port == pair[0] else pair[0]

        def make(count: int) -> bytes:
            if count % 4 == 3:
                address = mem_window(other)[0] + 0x4_0000 + (count * 512) % 0x1_0000
            else:
                address = HOST_BASE + port * 0x10_0000 + (count * 512) % 0x8_0000
            return mem_write(address, block(count + port), requester(port), count & 0xFF)
        return make

    backlogs = [pump.add(Backlog(feeders[0], from_upstream))]
    backlogs += [pump.add(Backlog(feeders[port], from_pair(port))) for port in pair]
    reads = 0

    def next_read():
        nonlocal reads
        port = pair[reads % 2]
        reads += 1
        return mem_window(port)[0] + 0x6_0000 + (reads * 512) % 0x1_0000, LOAD_PAYLOAD

    def requests_waiting() -> bool:
        return len(feeders[0].queues[CLS_NP]) < 2

    reader.stream(iter(next_read, None), backlog=requests_waiting)
    pump.add(reader)

    # Configuration reads, answered by the local writer
    configs = 0
    local = [0]

    def local_completion(data: bytes):
        if tlp_class(data[0]) == CLS_CPL and data[8:10] == b"\x00\x00":
            local[0] += 1
    tap_tx(env, 0, local_completion)

    class ConfigReads:
        def tick(self, cycle: int):
            nonlocal configs
            if cycle % CONFIG_EVERY or not backlogs[0].running or len(feeders[0].queues[CLS_NP]) > 2:
                return
            bridge = configs % 5
            tag = 0x80 | (configs & 0x7F)
            if bridge == 0:
                tlp = cfg_read(UP_BUS, 0, 0, configs % 16, type1=False, tag=tag)
            else:
                tlp = cfg_read(INTERNAL_BUS, bridge - 1, 0, configs % 16, tag=tag)
            feeders[0].send(tlp)
            configs += 1
    pump.add(ConfigReads())

    # Measured in windows, after a warm-up window
    await env.cycles(LOAD_WINDOW)
    snapshots = [traffic.snapshot()]
    local_counts = [local[0]]
    bytes_start = [(env.ports[port].source.accepted_bytes, env.ports[port].source.accepted_tlps,
                    env.ports[port].sink.sent_bytes, env.ports[port].sink.sent_tlps) for port in range(3)]
    while env.cycle - snapshots[0][0] < LOAD_CYCLES:
        await env.cycles(LOAD_WINDOW)
        snapshots.append(traffic.snapshot())
        local_counts.append(local[0])
    bytes_end = [(env.ports[port].source.accepted_bytes, env.ports[port].source.accepted_tlps,
                  env.ports[port].sink.sent_bytes, env.ports[port].sink.sent_tlps) for port in range(3)]
    for backlog in backlogs:
        backlog.running = False
    reader.stop()
    dut._log.info(f"state at the end of the load:\n  {port_report(env)}")

    # Every flow moves in every window
    flows = [("rx", 0, CLS_P), ("rx", 1, CLS_P), ("rx", 2, CLS_P), ("tx", 1, CLS_P), ("tx", 2, CLS_P),
             ("tx", 0, CLS_P), ("tx", 0, CLS_CPL), ("rx", 1, CLS_CPL), ("rx", 2, CLS_CPL)]
    stuck = []
    for before, after in zip(snapshots, snapshots[1:]):
        for direction, port, cls in flows:
            table = 1 if direction == "tx" else 2
            if after[table][port][cls] == before[table][port][cls]:
                stuck.append(f"{direction}{port}_{CLASS_NAMES[cls]} in cycles {before[0]} to {after[0]}")
    for index, (before, after) in enumerate(zip(local_counts, local_counts[1:])):
        if after == before:
            stuck.append(f"configuration completions in window {index + 1}")

    # Rates over the measured cycles, on the wire
    cycles = snapshots[-1][0] - snapshots[0][0]
    rates = []
    for port in range(3):
        rate = 126.0 if port == 0 else 63.0
        moved = [end - start for start, end in zip(bytes_start[port], bytes_end[port])]
        rx_gbps = (moved[0] + FRAMING_BYTES * moved[1]) * 8 * 0.6 / cycles
        tx_gbps = (moved[2] + FRAMING_BYTES * moved[3]) * 8 * 0.6 / cycles
        rates.append(f"port{port}_rx={rx_gbps:.1f}Gb/s({rx_gbps / rate:.0%}) "
                     f"port{port}_tx={tx_gbps:.1f}Gb/s({tx_gbps / rate:.0%})")
    dut._log.info(f"TARGET fc_edges_pair_load cycles={cycles} {' '.join(rates)} reads={reader.completed} "
                  f"config_reads={configs} local_completions={local[0]} longest_rx_stall={stalls.longest} "
                  f"limit={STALL_LIMIT} max_steps={watch.max_steps}")

    await wait_for(env, reader.idle, 20_000, "the reads to complete")
    await env.drain(limit=40_000)
    env.finish()
    check_credits(env)
    assert not stuck, "flows without progress: " + "; ".join(stuck[:8])
    for port in pair:
        assert stalls.longest[port] <= STALL_LIMIT, (
            f"port {port}: rx_ready low for {stalls.longest[port]} cycles under an offered beat, "
            f"beyond the {STALL_LIMIT} cycles of a cell write stall")
