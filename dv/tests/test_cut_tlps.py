# =============================================================================
# test_cut_tlps.py : TLPs cut by link-down and payloads short of Length
# =============================================================================

import random

import cocotb

from model import tlp_build as build
from model.harness import check_credits, expect_outcome, inject
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_window, mem_write
from tb.starve import CELL_BYTES, CellCount, Pump, cells

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
STORE_CELLS      = 1024
DN_BEAT_BYTES    = 16
DOWN             = (1, 2, 3, 4)
HOST_SPAN        = 0x4_0000
CUT_ROUNDS_MAX   = 60
CUT_BEATS        = (4, 5, 6, 7, 8)               # 2 to 4 cells of a 17-cell write
SHORT_PAYLOADS   = (40, 64, 100, 176, 232)       # bytes sent under a Length of 128 dwords
QUIET_LIMIT      = 20_000
DOWN_INITFC      = [(1, 32), (4, 2), (1, 32)]    # InitFC of ports 1 to 4


def host_of(port: int) -> int:
    return HOST_BASE + port * 0x10_0000


def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(size))


# -----------------------------------------------------------------------------
# Traffic around the cut port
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
async def test_cut_and_short_tlps(dut):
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
    dut._log.info(f"cut_tlps: {cuts} writes cut by link-down (cuts by beats taken {dict(sorted(beats_seen.items()))}), "
                  f"{2 * cuts} short payloads, {cut_cells} cells in cut and short TLPs, "
                  f"{total} cells through the store")
    malformed = sum(env.model.counters["malformed"])
    assert malformed == 2 * cuts, f"the model counted {malformed} malformed TLPs for {2 * cuts} short payloads"
    assert cut_cells > STORE_CELLS, f"only {cut_cells} cells in cut and short TLPs"

