# =============================================================================
# svc_cases.py : csw_svc against its cycle model
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from svc_model import (
    ABP, ABP_EN, ASPL_DIS, ASSERT, CC, CC_EN, CODE_ASSERT, CODE_DEASSERT, CODE_PME_ACK, CODE_SSPL,
    DEASSERT, DLLSC, DLLSC_EN, DOWN, EVT_BITS, HPI_EN, MRLS, MRLSC, MSG_GEN, NONE, PCC, PDC, PDC_EN, PDS,
    PFD, PME_ACK, PORTS, RT_GATHER, RT_LOCAL, SLOT_INPUTS, SLOT_POWER, SLOT_WR, SSPL_DATA, SVC_EVT,
    TURN_OFF, SvcModel, bridge_id, upstream_wire,
)
from unit_run import pack, unpack

HOTPLUG = bool(int(os.environ.get("SVC_HOTPLUG_EN", "1")))
INTX    = bool(int(os.environ.get("SVC_INTX_EN", "1")))
UP_BUS       = 0x21
INTERNAL_BUS = 0x22
PIN_NAMES    = {"attn": "i_attn_button", "fault": "i_power_fault", "mrl": "i_mrl_open",
                "present": "i_presence"}


def no_event() -> dict:
    return dict(kind=NONE, intx=0, power=0, copies=0)


def no_write() -> dict:
    return dict(ctl_wr=0, cap_wr=0, be=0, data=0)


class SvcEnv:
    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * (cocotb.RANDOM_SEED - 1))
        self.model = SvcModel(HOTPLUG, INTX)
        self.link_up = [1] * PORTS
        self.slot_in = {name: {k: 0 for k in DOWN} for name in SLOT_INPUTS}
        self.int_disable = {k: 0 for k in DOWN}
        self.bridge_ids = [bridge_id(b, UP_BUS, INTERNAL_BUS) for b in range(PORTS)]
        self.ready = 1
        self.local_ret = {}
        self.returns = []               # (cycle, port) of slot power messages leaving
        self.return_delay = (3, 12)     # cycles from the writer's take to the return
        self.errors = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.drive([no_event()] * PORTS, no_write())
        cocotb.start_soon(Clock(dut.i_clk, 1666, unit="ps").start())
        await FallingEdge(dut.i_clk)
        await self.reset(4)
        await self.drain()

    async def reset(self, cycles: int):
        """Core reset with the inputs as they stand; returns at a falling edge."""
        dut = self.dut
        dut.i_rst_n.value = 0
        self.drive([no_event()] * PORTS, no_write())
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model.reset()

    def drive(self, events: list[dict], write: dict):
        dut = self.dut
        word = 0
        for b, event in enumerate(events):
            word |= pack(SVC_EVT, event) << (b * EVT_BITS)
        dut.i_svc_evt.value = word
        dut.i_link_up.value = sum(bit << b for b, bit in enumerate(self.link_up))
        for name, pin in PIN_NAMES.items():
            getattr(dut, pin).value = sum(self.slot_in[name][k] << (k - 1) for k in DOWN)
        dut.i_slot_wr.value = pack(SLOT_WR, write)
        dut.i_int_disable.value = sum(self.int_disable[k] << (k - 1) for k in DOWN)
        dut.i_bridge_id.value = sum(value << (16 * b) for b, value in enumerate(self.bridge_ids))
        dut.i_msg_ready.value = self.ready
        dut.i_local_ret.value = sum(self.local_ret.get(k, 0) << (k - 1) for k in DOWN)

    # -------------------------------------------------------------------------
    # One cycle, checked against the model; starts and ends at a falling edge
    # -------------------------------------------------------------------------
    async def step(self, events: dict | None = None, write: dict | None = None, ready: int | None = None):
        full = [no_event() for _ in range(PORTS)]
        for port, event in (events or {}).items():
            full[port].update(event)
        write = dict(no_write(), **(write or {}))
        if ready is not None:
            self.ready = ready

        # A slot power message taken by the writer leaves its port a few
        # cycles later, which the egress reports as a local return
        self.local_ret = {port: 1 for when, port in self.returns if when == self.cycle}
        self.returns = [(when, port) for when, port in self.returns if when > self.cycle]
        self.drive(full, write)
        await ReadOnly()
        self.compare()
        taken = self.model.msg if (self.model.msg is not None and self.ready) else None
        if taken is not None and taken[0] == "sspl":
            self.returns.append((self.cycle + self.rng.randint(*self.return_delay), taken[1]))
        self.model.clock(full, list(self.link_up), {n: dict(v) for n, v in self.slot_in.items()}, write,
                         dict(self.int_disable), list(self.bridge_ids), self.ready, dict(self.local_ret))
        self.cycle += 1
        await FallingEdge(self.dut.i_clk)

    async def idle(self, cycles: int, ready: int | None = None):
        for _ in range(cycles):
            await self.step(ready=ready)

    def compare(self):
        dut = self.dut
        model = self.model
        slot_ctl = int(dut.o_slot_ctl.value)
        pending = int(dut.o_int_pending.value)
        power_on = int(dut.o_power_on.value)
        attn_ind = int(dut.o_attn_ind.value)
        power_ind = int(dut.o_power_ind.value)
        for k in DOWN:
            seen = (slot_ctl >> (32 * (k - 1))) & 0xFFFFFFFF
            if seen != model.slot_ctl(k):
                self.fail(f"port {k}: 68h {seen:08x}, expected {model.slot_ctl(k):08x}")
            if (pending >> (k - 1)) & 1 != model.pending(k):
                self.fail(f"port {k}: interrupt pending {(pending >> (k - 1)) & 1}")
            if (power_on >> (k - 1)) & 1 != model.power_on(k):
                self.fail(f"port {k}: power_on {(power_on >> (k - 1)) & 1}")
            if (attn_ind >> (2 * (k - 1))) & 3 != model.attn_ind(k):
                self.fail(f"port {k}: attn_ind {(attn_ind >> (2 * (k - 1))) & 3}")
            if (power_ind >> (2 * (k - 1))) & 3 != model.power_ind(k):
                self.fail(f"port {k}: power_ind {(power_ind >> (2 * (k - 1))) & 3}")
        if int(dut.o_captured_power.value) != model.captured:
            self.fail(f"captured power {int(dut.o_captured_power.value):03x}, expected {model.captured:03x}")
        valid, wanted = model.msg_out()
        seen_valid = int(dut.o_msg_valid.value)
        if seen_valid != valid:
            self.fail(f"message valid {seen_valid}, expected {valid} ({wanted})")
        elif valid:
            seen = unpack(MSG_GEN, int(dut.o_msg.value))
            if seen != wanted:
                self.fail(f"message {seen}, expected {wanted}")

    def fail(self, text: str):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])

    def sent(self, start: int = 0) -> list[tuple]:
        return [(m["port"], m["routing"], m["code"], m["req_id"], m["with_data"], m["data"])
                for m in self.model.messages[start:]]

    async def drain(self, limit: int = 200):
        for _ in range(limit):
            await self.step(ready=1)
            if self.model.msg is None:
                await self.step(ready=1)
                if self.model.msg is None:
                    break
        await self.idle(2)

    async def set_pins(self, name: str, port: int, value: int, settle: int = 4):
        self.slot_in[name][port] = value
        await self.idle(settle)

    async def slot_write(self, port: int, data: int, be: int = 0b1111):
        await self.step(write=dict(ctl_wr=1 << (port - 1), be=be, data=data))

    def slot_value(self, port: int) -> int:
        return (int(self.dut.o_slot_ctl.value) >> (32 * (port - 1))) & 0xFFFFFFFF


def intx_msg(code: int) -> tuple:
    return (0, RT_LOCAL, code, bridge_id(0, UP_BUS, INTERNAL_BUS), 0, 0)


PME_ACK_MSG = (0, RT_GATHER, CODE_PME_ACK, bridge_id(0, UP_BUS, INTERNAL_BUS), 0, 0)


def sspl_msg(port: int) -> tuple:
    return (port, RT_LOCAL, CODE_SSPL, bridge_id(port, UP_BUS, INTERNAL_BUS), 1, SSPL_DATA)


# -----------------------------------------------------------------------------
# Hot-plug slots
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_slot_events(dut):
    """Each slot event sets its status bit, and RW1C clears it unless an event wins."""
    env = SvcEnv(dut, 1)
    env.link_up = [1, 0, 0, 0, 0]
    await env.start()
    await env.idle(4)
    for k in DOWN:
        for name, status in (("attn", ABP), ("fault", PFD), ("mrl", MRLSC), ("present", PDC)):
            await env.set_pins(name, k, 1)
            if HOTPLUG:
                assert env.slot_value(k) >> status & 1, (k, name)
            await env.slot_write(k, 1 << status, be=0b0100)
            await env.set_pins(name, k, 0)
            if HOTPLUG:
                expected = name in ("mrl", "present")
                assert (env.slot_value(k) >> status & 1) == expected, (k, name)
            await env.slot_write(k, 1 << status, be=0b0100)
        # Link edges set Data Link Layer State Changed
        env.link_up[k] = 1
        await env.idle(2)
        if HOTPLUG:
            assert env.slot_value(k) >> DLLSC & 1
        await env.slot_write(k, 1 << DLLSC, be=0b1000)
        env.link_up[k] = 0
        await env.idle(2)
        if HOTPLUG:
            assert env.slot_value(k) >> DLLSC & 1
        await env.slot_write(k, 1 << DLLSC, be=0b0100)   # wrong byte, stays set
        if HOTPLUG:
            assert env.slot_value(k) >> DLLSC & 1

    # Event and clearing write in one cycle: the event wins
    for k in DOWN:
        env.slot_in["present"][k] = 1
        await env.idle(2)
        await env.step(write=dict(ctl_wr=1 << (k - 1), be=0b0100, data=1 << PDC))
        await env.idle(1)
        if HOTPLUG:
            assert env.slot_value(k) >> PDC & 1, "clear won over the event"
            assert env.slot_value(k) >> PDS & 1
    env.check()


@cocotb.test()
async def test_slot_control(dut):
    """Slot Control writes, Command Completed, and the indicator and power outputs."""
    env = SvcEnv(dut, 2)
    await env.start()
    await env.idle(3)
    if HOTPLUG:
        for k in DOWN:
            assert env.slot_value(k) & 0xFFFF == 0x01C0
            assert int(dut.o_power_on.value) >> (k - 1) & 1
    for _ in range(300):
        k = env.rng.choice(list(DOWN))
        be = env.rng.randrange(16)
        data = env.rng.getrandbits(32)
        await env.slot_write(k, data, be)
        if HOTPLUG and be & 0b11:
            assert env.slot_value(k) >> CC & 1, "Command Completed not set after a command"
        await env.idle(env.rng.randrange(3))
    # Stage 2 and 3 only, not a command
    for k in DOWN:
        await env.slot_write(k, 0xFFFF_0000, 0b1100)
        await env.slot_write(k, 0x0000_0000, 0b1100)
        if HOTPLUG:
            assert env.slot_value(k) >> CC & 1 == 0
        await env.slot_write(k, (1 << PCC) | (0b10 << 6) | (0b01 << 8), 0b0011)
        if HOTPLUG:
            assert int(dut.o_power_on.value) >> (k - 1) & 1 == 0
            assert int(dut.o_attn_ind.value) >> (2 * (k - 1)) & 3 == 0b10
            assert int(dut.o_power_ind.value) >> (2 * (k - 1)) & 3 == 0b01
    if not HOTPLUG:
        # Without hot-plug the outputs hold Slot Control's reset values
        assert int(dut.o_slot_ctl.value) == 0
        assert int(dut.o_power_on.value) == 0b1111
        assert int(dut.o_attn_ind.value) == 0xFF and int(dut.o_power_ind.value) == 0x55
    env.check()


# -----------------------------------------------------------------------------
# INTx
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_intx_swizzle(dut):
    """Assert_INTx and Deassert_INTx from several ports, swizzled and ORed."""
    env = SvcEnv(dut, 3)
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    # INTA of port 2 is upstream INTB, INTD of port 3 is upstream INTB too
    await env.step({2: dict(kind=ASSERT, intx=0)})
    await env.drain()
    await env.step({3: dict(kind=ASSERT, intx=3)})
    await env.drain()
    await env.step({2: dict(kind=DEASSERT, intx=0)})
    await env.drain()
    await env.step({3: dict(kind=DEASSERT, intx=3)})
    await env.drain()
    # A repeated assert has no effect
    await env.step({4: dict(kind=ASSERT, intx=1)})
    await env.step({4: dict(kind=ASSERT, intx=1)})
    await env.drain()
    await env.step({4: dict(kind=DEASSERT, intx=1)})
    await env.drain()
    env.check()
    if INTX:
        wire = upstream_wire(4, 1)
        assert env.sent(start) == [intx_msg(CODE_ASSERT + 1), intx_msg(CODE_DEASSERT + 1),
                                   intx_msg(CODE_ASSERT + wire), intx_msg(CODE_DEASSERT + wire)], env.sent(start)
    else:
        assert env.sent(start) == []


@cocotb.test()
async def test_intx_link_down_while_waiting(dut):
    """A waiting Assert goes out stale after a link-down, and a Deassert corrects it."""
    env = SvcEnv(dut, 4)
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    await env.step({1: dict(kind=ASSERT, intx=2)}, ready=0)
    await env.idle(3, ready=0)
    env.link_up[1] = 0
    await env.idle(5, ready=0)
    if INTX:
        assert int(dut.o_msg_valid.value) == 1
    await env.drain()
    env.link_up[1] = 1
    await env.drain()
    env.check()
    # With hot-plug, the Set_Slot_Power_Limit of the link-up comes last
    wanted = [intx_msg(CODE_ASSERT + 2), intx_msg(CODE_DEASSERT + 2)] if INTX else []
    if HOTPLUG:
        wanted.append(sspl_msg(1))
    assert env.sent(start) == wanted, env.sent(start)


@cocotb.test()
async def test_own_interrupt(dut):
    """A slot event raises the bridge's own INTA unless Interrupt Disable is set."""
    env = SvcEnv(dut, 5)
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    port = 3
    await env.slot_write(port, (1 << HPI_EN) | (1 << PDC_EN) | 0x01C0, 0b0011)
    await env.drain()
    env.int_disable[port] = 1
    await env.set_pins("present", port, 1)
    if HOTPLUG and INTX:
        assert int(dut.o_int_pending.value) >> (port - 1) & 1
    await env.drain()
    assert env.sent(start) == []
    env.int_disable[port] = 0
    await env.drain()
    await env.slot_write(port, 1 << PDC, 0b0100)
    await env.drain()
    if HOTPLUG and INTX:
        assert int(dut.o_int_pending.value) == 0
    env.check()
    wire = upstream_wire(port, 0)
    wanted = [intx_msg(CODE_ASSERT + wire), intx_msg(CODE_DEASSERT + wire)] if HOTPLUG and INTX else []
    assert env.sent(start) == wanted, env.sent(start)


# -----------------------------------------------------------------------------
# Power management
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pme_gathering(dut):
    """PME_TO_Ack gathering with acks, link-down, an empty mask and an overlapping Turn_Off."""
    env = SvcEnv(dut, 6)
    await env.start()
    await env.idle(4)
    await env.drain()
    start = len(env.model.messages)

    # Empty mask: answered at once
    await env.step({0: dict(kind=TURN_OFF, copies=0)})
    await env.drain()
    assert env.sent(start) == [PME_ACK_MSG], env.sent(start)

    # Ports 1, 2, 4 awaited; a stray ack from 3 changes nothing
    start = len(env.model.messages)
    await env.step({0: dict(kind=TURN_OFF, copies=0b1011)})
    await env.step({3: dict(kind=PME_ACK)})
    await env.step({1: dict(kind=PME_ACK)})
    await env.idle(10)
    await env.step({4: dict(kind=PME_ACK)})
    await env.idle(10)
    assert env.sent(start) == []
    env.link_up[2] = 0
    await env.drain()
    env.link_up[2] = 1
    await env.drain()
    wanted = [PME_ACK_MSG] + ([sspl_msg(2)] if HOTPLUG else [])
    assert env.sent(start) == wanted, env.sent(start)

    # A second Turn_Off while ports wait; one ack answers both
    start = len(env.model.messages)
    await env.step({0: dict(kind=TURN_OFF, copies=0b0011)})
    await env.step({1: dict(kind=PME_ACK)})
    await env.step({0: dict(kind=TURN_OFF, copies=0b1100)})
    await env.step({2: dict(kind=PME_ACK), 3: dict(kind=PME_ACK)})
    await env.idle(5)
    assert env.sent(start) == []
    await env.step({4: dict(kind=PME_ACK)})
    await env.drain()
    assert env.sent(start) == [PME_ACK_MSG], env.sent(start)

    # An ack and a new Turn_Off for the same port in one cycle keep it awaited
    start = len(env.model.messages)
    await env.step({0: dict(kind=TURN_OFF, copies=0b0001)})
    await env.step({0: dict(kind=TURN_OFF, copies=0b0001), 1: dict(kind=PME_ACK)})
    await env.idle(8)
    assert env.sent(start) == []
    await env.step({1: dict(kind=PME_ACK)})
    await env.drain()
    assert env.sent(start) == [PME_ACK_MSG], env.sent(start)

    # Captured slot power
    await env.step({0: dict(kind=SLOT_POWER, power=0x2A5)})
    await env.idle(1)
    assert int(dut.o_captured_power.value) == 0x2A5
    env.check()


@cocotb.test()
async def test_slot_power_limit(dut):
    """Set_Slot_Power_Limit on link-up and on a Slot Capabilities write, not with Auto disable."""
    env = SvcEnv(dut, 7)
    env.link_up = [1, 0, 0, 0, 0]
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    env.link_up[1] = 1
    env.link_up[3] = 1
    await env.drain()
    await env.slot_write(2, 1 << ASPL_DIS, 0b0010)
    env.link_up[2] = 1
    await env.drain()
    await env.step(write=dict(cap_wr=0b0010, be=0b1111, data=0))
    await env.drain()
    # Link-down while owed drops the message
    await env.step(write=dict(cap_wr=0b1000, be=0b0001, data=0), ready=0)
    await env.idle(2, ready=0)
    env.link_up[4] = 0
    await env.step({1: dict(kind=ASSERT, intx=0)}, ready=0)
    await env.idle(4, ready=0)
    await env.drain()
    env.check()
    if HOTPLUG:
        assert sspl_msg(1) in env.sent(start) and sspl_msg(3) in env.sent(start)
        assert env.sent(start).count(sspl_msg(2)) == 1, env.sent(start)
        assert sspl_msg(4) not in env.sent(start), env.sent(start)
    else:
        assert all(m[2] != CODE_SSPL for m in env.sent(start))


@cocotb.test()
async def test_slot_power_merge_while_offered(dut):
    """A Slot Capabilities write while the port's Set_Slot_Power_Limit is still
    offered to the local writer merges with it, so one message leaves."""
    env = SvcEnv(dut, 9)
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    await env.step(write=dict(cap_wr=0b0001, be=0b1111, data=0), ready=0)
    await env.idle(3, ready=0)
    if HOTPLUG:
        assert env.model.msg is not None and env.model.msg[0] == "sspl", env.model.msg
    await env.step(write=dict(cap_wr=0b0001, be=0b1111, data=0), ready=0)
    await env.idle(3, ready=0)
    await env.drain()
    await env.idle(20)
    env.check()
    if HOTPLUG:
        assert env.sent(start) == [sspl_msg(1)], env.sent(start)
    else:
        assert not env.sent(start), env.sent(start)


@cocotb.test()
async def test_slot_power_merge_while_queued(dut):
    """A Slot Capabilities write while the port's Set_Slot_Power_Limit waits in
    the store, taken by the writer but not yet sent, merges with it."""
    env = SvcEnv(dut, 11)
    env.return_delay = (40, 40)
    await env.start()
    await env.idle(4)
    start = len(env.model.messages)
    await env.step(write=dict(cap_wr=0b0001, be=0b1111, data=0))
    await env.idle(10)
    for _ in range(2):
        await env.step(write=dict(cap_wr=0b0001, be=0b1111, data=0))
        await env.idle(4)
    await env.idle(50)
    await env.drain()
    env.check()
    if HOTPLUG:
        assert env.sent(start) == [sspl_msg(1)], env.sent(start)
    else:
        assert not env.sent(start), env.sent(start)


# -----------------------------------------------------------------------------
# Random mix and reset
# -----------------------------------------------------------------------------
def random_events(env: SvcEnv, rate: float) -> dict:
    events = {}
    rng = env.rng
    if rng.random() < rate:
        events[0] = rng.choice([dict(kind=TURN_OFF, copies=rng.randrange(16)),
                                dict(kind=SLOT_POWER, power=rng.randrange(1024))])
    for k in DOWN:
        if rng.random() < rate:
            events[k] = dict(kind=rng.choice([ASSERT, DEASSERT, ASSERT, DEASSERT, PME_ACK]),
                             intx=rng.randrange(4))
    return events


def random_write(env: SvcEnv) -> dict:
    rng = env.rng
    data = rng.getrandbits(32) | (1 << HPI_EN) if rng.random() < 0.7 else rng.getrandbits(32)
    if rng.random() < 0.3:
        return dict(cap_wr=1 << rng.randrange(4), be=rng.randrange(16), data=data)
    return dict(ctl_wr=1 << rng.randrange(4), be=rng.randrange(16), data=data)


@cocotb.test()
async def test_random_mix(dut):
    """Random events, pins, links, writes and back-pressure against the model."""
    env = SvcEnv(dut, 8)
    await env.start()
    for cycle in range(6000):
        rng = env.rng
        rate = 0.3 if (cycle // 500) % 2 else 0.05
        if rng.random() < 0.01:
            k = rng.choice(list(DOWN))
            env.link_up[k] ^= 1
        if rng.random() < 0.02:
            name = rng.choice(SLOT_INPUTS)
            k = rng.choice(list(DOWN))
            env.slot_in[name][k] ^= 1
        if rng.random() < 0.01:
            env.int_disable[rng.choice(list(DOWN))] ^= 1
        if rng.random() < 0.002:
            env.bridge_ids = [bridge_id(b, rng.randrange(256), rng.randrange(256)) for b in range(PORTS)]
        write = random_write(env) if rng.random() < 0.03 else None
        ready = int(rng.random() < (0.2 if (cycle // 300) % 2 else 0.9))
        await env.step(random_events(env, rate), write, ready)
    await env.drain()
    env.check()
    kinds = {m["code"] for m in env.model.messages}
    assert CODE_PME_ACK in kinds
    if INTX:
        assert len([c for c in kinds if CODE_ASSERT <= c < CODE_DEASSERT + 4]) >= 6, kinds
    if HOTPLUG:
        assert CODE_SSPL in kinds


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """The core reset clears every register, wire and gathering, and an event right after it counts."""
    env = SvcEnv(dut, 9)
    await env.start()
    for k in DOWN:
        await env.slot_write(k, 0x3FFF, 0b0011)
        env.slot_in["present"][k] = 1
    for cycle in range(300):
        await env.step(random_events(env, 0.3), None, ready=0)
    await env.step({0: dict(kind=TURN_OFF, copies=0b1111)}, ready=0)
    env.check()
    await env.reset(8)
    await env.step(ready=0)
    assert int(dut.o_msg_valid.value) == 0
    assert int(dut.o_captured_power.value) == 0
    if HOTPLUG:
        assert env.slot_value(1) & 0xFFFF == 0x01C0
    # An event in the first cycle after the reset
    start = len(env.model.messages)
    await env.step({0: dict(kind=TURN_OFF, copies=0)}, ready=1)
    await env.drain()
    env.check()
    assert PME_ACK_MSG in env.sent(start), env.sent(start)
    # No ack is owed from before the reset
    assert env.sent(start).count(PME_ACK_MSG) == 1
    # A pin high through the reset is a state, not an event
    if HOTPLUG:
        for k in DOWN:
            assert env.slot_value(k) >> PDS & 1 and not env.slot_value(k) >> PDC & 1, hex(env.slot_value(k))
