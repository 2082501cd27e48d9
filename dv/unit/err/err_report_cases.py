# =============================================================================
# err_report_cases.py : csw_err_report against its cycle model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from err_report_model import (
    CNT_MAX, ERR_CFG, ERR_CNT, ERR_SET, EVENTS, EVT, MSG_GEN, PORTS, ReportModel, bridge_id, status_set,
)
from unit_run import pack, unpack

UP_BUS       = 0x21
INTERNAL_BUS = 0x22
ENABLES      = ["serr_en", "parity_resp", "bc_serr_en", "bc_parity_resp", "cor_rep_en", "nonfatal_rep_en",
                "fatal_rep_en", "ur_rep_en"]
EVT_BITS     = sum(width for _, width in EVT)
CFG_BITS     = sum(width for _, width in ERR_CFG)
SET_BITS     = sum(width for _, width in ERR_SET)
CNT_BITS     = sum(width for _, width in ERR_CNT)


def lane(word: int, index: int, width: int) -> int:
    return (word >> (index * width)) & ((1 << width) - 1)


class ReportEnv:
    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * (cocotb.RANDOM_SEED - 1))
        self.model = ReportModel()
        self.cfgs = [dict(bdf=bridge_id(b, UP_BUS, INTERNAL_BUS)) for b in range(PORTS)]
        for cfg in self.cfgs:
            cfg.update({name: 0 for name in ENABLES}, link_disable=0)
        self.ready = 1
        self.errors = []
        self.cycle = 0
        self.previous_msg = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 1666, unit="ps").start())
        dut.i_rst_n.value = 0
        dut.i_sticky_rst_n.value = 0
        self.drive_idle()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_sticky_rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.i_ing_evt.value = 0
        dut.i_drop_valid.value = 0
        dut.i_drop_cls.value = 0
        dut.i_flush_ur.value = 0
        dut.i_msg_ready.value = self.ready
        self.drive_cfg()

    def drive_cfg(self):
        word = 0
        for b in range(PORTS):
            word |= pack(ERR_CFG, self.cfgs[b]) << (b * CFG_BITS)
        self.dut.i_err_cfg.value = word

    def set_bus(self, up_bus: int, internal_bus: int):
        for b in range(PORTS):
            self.cfgs[b]["bdf"] = bridge_id(b, up_bus, internal_bus)

    # -------------------------------------------------------------------------
    # One cycle, checked against the model
    # -------------------------------------------------------------------------
    async def step(self, events=None, drops=None, flush_urs=None, ready=None):
        dut = self.dut
        events = events or [None] * PORTS
        drops = drops or [0] * PORTS
        flush_urs = flush_urs or [0] * PORTS
        if ready is not None:
            self.ready = ready
        await FallingEdge(dut.i_clk)
        word = 0
        for b, event in enumerate(events):
            if event is not None:
                word |= pack(EVT, {event: 1}) << (b * EVT_BITS)
        dut.i_ing_evt.value = word
        dut.i_drop_valid.value = sum(bit << b for b, bit in enumerate(drops))
        dut.i_drop_cls.value = self.rng.randrange(1 << (2 * PORTS))
        dut.i_flush_ur.value = sum(bit << b for b, bit in enumerate(flush_urs))
        dut.i_msg_ready.value = self.ready
        self.drive_cfg()
        await ReadOnly()
        self.compare(events)
        self.model.clock(events, drops, flush_urs, self.cfgs, bool(self.ready))
        self.cycle += 1

    def compare(self, events):
        dut = self.dut
        sets = int(dut.o_err_set.value)
        counts = int(dut.o_err_cnt.value)
        for b in range(PORTS):
            seen = unpack(ERR_SET, lane(sets, b, SET_BITS))
            wanted = status_set(b, events[b], self.cfgs[b])
            if seen != wanted:
                self.fail(f"bridge {b} event {events[b]}: set {seen}, expected {wanted}")
            seen = unpack(ERR_CNT, lane(counts, b, CNT_BITS))
            if seen != self.model.counts[b]:
                self.fail(f"bridge {b}: counters {seen}, expected {self.model.counts[b]}")
        valid, wanted = self.model.msg_out()
        seen_valid = int(dut.o_msg_valid.value)
        if seen_valid != valid:
            self.fail(f"message valid {seen_valid}, expected {valid} ({wanted})")
        elif valid:
            seen = unpack(MSG_GEN, int(dut.o_msg.value))
            if seen != wanted:
                self.fail(f"message {seen}, expected {wanted}")

    def fail(self, text: str):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def drain(self, limit: int = 100):
        for _ in range(limit):
            await self.step(ready=1)
            if self.model.offer is None and not any(any(p) for p in self.model.pending):
                break
        await self.step()
        await self.step()

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])

    def random_enables(self, bridge: int):
        for name in ENABLES:
            self.cfgs[bridge][name] = self.rng.randrange(2)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_table_rows(dut):
    """Every event on every bridge under every enable combination that matters."""
    env = ReportEnv(dut, 1)
    await env.start()
    for b in range(PORTS):
        for event in EVENTS:
            for combo in range(1 << len(ENABLES)):
                if env.rng.random() > 0.15 and combo not in (0, (1 << len(ENABLES)) - 1):
                    continue
                for index, name in enumerate(ENABLES):
                    env.cfgs[b][name] = combo >> index & 1
                events = [None] * PORTS
                if event != "sys_err_rx" or b != 0:
                    events[b] = event
                await env.step(events)
                await env.drain()
    env.check()
    sent = {(bridge, severity) for bridge, severity, _ in env.model.messages}
    assert len(sent) == 3 * PORTS, f"only {len(sent)} bridge and severity pairs sent"


@cocotb.test()
async def test_enables_off(dut):
    """With every enable off, events set status bits and counts but send nothing."""
    env = ReportEnv(dut, 2)
    await env.start()
    for _ in range(400):
        events = [env.rng.choice(EVENTS[:7] + [None]) for _ in range(PORTS)]
        events[1:] = [env.rng.choice(EVENTS + [None]) for _ in range(PORTS - 1)]
        await env.step(events, drops=[0] + [env.rng.randrange(2) for _ in range(4)],
                       flush_urs=[0] + [env.rng.randrange(2) for _ in range(4)])
    await env.drain()
    env.check()
    assert not env.model.messages and int(dut.o_msg_valid.value) == 0


@cocotb.test()
async def test_random_traffic(dut):
    """Random events, enables, bus numbers and message back-pressure."""
    env = ReportEnv(dut, 3)
    await env.start()
    for bridge in range(PORTS):
        env.random_enables(bridge)
    for cycle in range(4000):
        if cycle % 250 == 0:
            env.random_enables(env.rng.randrange(PORTS))
        if cycle % 700 == 0:
            env.set_bus(env.rng.randrange(256), env.rng.randrange(256))
        rate = 0.05 if (cycle // 500) % 2 else 0.4
        events = [env.rng.choice(EVENTS) if env.rng.random() < rate else None for _ in range(PORTS)]
        if events[0] == "sys_err_rx":
            events[0] = None
        await env.step(events, drops=[0] + [int(env.rng.random() < rate) for _ in range(4)],
                       flush_urs=[0] + [int(env.rng.random() < rate) for _ in range(4)],
                       ready=int(env.rng.random() < (0.2 if (cycle // 300) % 2 else 0.9)))
    await env.drain()
    env.check()
    assert len(env.model.messages) > 50, len(env.model.messages)


@cocotb.test()
async def test_backpressure_and_coalescing(dut):
    """Repeated errors while messages wait make one message each; the offer holds still."""
    env = ReportEnv(dut, 4)
    await env.start()
    for bridge in range(PORTS):
        env.cfgs[bridge].update({name: 1 for name in ENABLES})
    await env.step(ready=0)
    for _ in range(60):
        events = [env.rng.choice(["malformed", "ur_posted", "ur_np", "cpl_drop", None]) for _ in range(PORTS)]
        await env.step(events, ready=0)
    # The bus moves while a message waits, and the offer keeps its ID
    env.set_bus(0x44, 0x45)
    held = int(dut.o_msg.value)
    for _ in range(20):
        await env.step(ready=0)
        assert int(dut.o_msg_valid.value) == 1 and int(dut.o_msg.value) == held
    await env.drain()
    env.check()
    sent = env.model.messages
    assert len(sent) == len(set((b, s) for b, s, _ in sent)) == 3 * PORTS, sent
    # The first message was offered before the bus moved
    first = sent[0]
    assert first[2] == bridge_id(first[0], UP_BUS, INTERNAL_BUS)
    # Round robin: bridges take turns, the most severe message of each first
    order = [b for b, _, _ in sent]
    assert order[:PORTS] == [1, 2, 3, 4, 0], order
    assert [s for b, s, _ in sent if b == 2] == [2, 1, 0], sent

    # A message taken and an error of its kind in the same cycle make a new one
    await env.step(["malformed"] + [None] * 4, ready=0)
    for _ in range(3):
        await env.step(ready=0)
    await env.step(["malformed"] + [None] * 4, ready=1)
    await env.drain()
    env.check()
    assert env.model.messages[-2:] == [(0, 2, bridge_id(0, 0x44, 0x45))] * 2, env.model.messages[-2:]


@cocotb.test()
async def test_saturation(dut):
    """Each counter stops at FFFFh."""
    env = ReportEnv(dut, 5)
    await env.start()
    dut = env.dut

    async def hold(word_evt: int, drops: int, flush_urs: int, cycles: int):
        await FallingEdge(dut.i_clk)
        dut.i_ing_evt.value = word_evt
        dut.i_drop_valid.value = drops
        dut.i_flush_ur.value = flush_urs
        await ClockCycles(dut.i_clk, cycles)
        await FallingEdge(dut.i_clk)
        dut.i_ing_evt.value = 0
        dut.i_drop_valid.value = 0
        dut.i_flush_ur.value = 0

    def counts():
        word = int(dut.o_err_cnt.value)
        return [unpack(ERR_CNT, lane(word, b, CNT_BITS)) for b in range(PORTS)]

    def every(event: str) -> int:
        return sum(pack(EVT, {event: 1}) << (b * EVT_BITS) for b in range(PORTS))

    for event, name in (("overflow", "malformed"), ("cpl_drop", "unsupported")):
        await hold(every(event), 0b11110, 0b11110, CNT_MAX - 1)
        await ReadOnly()
        for b, seen in enumerate(counts()):
            assert seen[name] == CNT_MAX - 1, (b, seen)
        await hold(every(event), 0b11110, 0b11110, 1)
        await ReadOnly()
        for b, seen in enumerate(counts()):
            assert seen[name] == CNT_MAX, (b, seen)
        await hold(every(event), 0b11110, 0b11110, 7)
        await ReadOnly()
        for b, seen in enumerate(counts()):
            assert seen[name] == CNT_MAX, (b, seen)
            flush = 0 if b == 0 else CNT_MAX
            assert seen["flush_drop"] == seen["flush_ur"] == flush, (b, seen)


@cocotb.test()
async def test_sticky_over_core_reset(dut):
    """Counters keep their values over the core reset and clear only on the sticky reset."""
    env = ReportEnv(dut, 6)
    await env.start()
    for bridge in range(PORTS):
        env.cfgs[bridge].update({name: 1 for name in ENABLES})
    for _ in range(50):
        events = [env.rng.choice(EVENTS[:5]) for _ in range(PORTS)]
        await env.step(events, drops=[0, 1, 1, 0, 1], flush_urs=[0, 0, 1, 1, 1], ready=0)
    env.check()
    kept = [dict(c) for c in env.model.counts]
    assert int(dut.o_msg_valid.value) == 1

    # Core reset alone, 8 cycles as the upstream link-down makes it
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    env.drive_idle()
    for _ in range(8):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env.model.core_reset()
    await ReadOnly()
    assert int(dut.o_msg_valid.value) == 0, "message offered after the core reset"
    env.compare([None] * PORTS)
    env.check()
    assert env.model.counts == kept

    # An error in the first cycle after the reset counts and reports
    await env.step(["malformed"] + [None] * 4, ready=1)
    await env.drain()
    env.check()
    assert env.model.messages[-1][:2] == (0, 2), env.model.messages[-1]

    # Sticky reset clears them
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    dut.i_sticky_rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_sticky_rst_n.value = 1
    env.model.core_reset()
    env.model.sticky_reset()
    await env.step([None] * PORTS)
    env.check()
    assert all(value == 0 for counts in env.model.counts for value in counts.values())
