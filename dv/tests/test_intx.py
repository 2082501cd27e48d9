# =============================================================================
# test_intx.py : INTx virtual wires, swizzle and bridge interrupts
# =============================================================================

import random

import cocotb

from model import bridge_regs as regs
from model import tlp_build as build
from model.harness import bring_up, check_credits, expect_outcome, inject, read_register
from model.hotplug import CTL_ABP_EN, CTL_DLLSC_EN, CTL_HPIE, CTL_RESET, ST_DLLSC, upstream_wire
from tb.slots import (
    DOWN_PORTS, assert_code, bounce, check_outputs, clear_slot_status, code_name, deassert_code, expect_intx, interrupt_status,
    intx, intx_sent, quiet, read_slot, send_intx, services, set_interrupt_disable, slot_control,
)

HOST = 0x1000_0000


async def finish(env):
    await quiet(env)
    check_credits(env)
    env.finish()


def host_write(port, index, size=64):
    return build.mem_write(HOST + 0x1000 * port + 0x40 * (index % 64), bytes([index & 0xFF]) * size,
                           requester=build.endpoint_id(port), tag=index & 0x7F)


async def unsupported_count(env, port):
    return await read_register(env, port, regs.REG_CNT_UNSUPPORTED)


# -----------------------------------------------------------------------------
# Wires and swizzle
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_intx_each_wire(dut):
    """Assert and Deassert of every wire on every port, each sent upstream on its swizzled wire."""
    env = await bring_up(dut)
    for port in DOWN_PORTS:
        for wire in range(4):
            start = len(env.received(0))
            await send_intx(env, port, wire, 1)
            await quiet(env)
            await send_intx(env, port, wire, 0)
            await quiet(env)
            expect_intx(env, start, [assert_code(port, wire), deassert_code(port, wire)],
                        f"port {port} INT{'ABCD'[wire]}")

        # Discarded without an error in every build
        assert await unsupported_count(env, port) == 0, f"port {port}: INTx counted as unsupported"
    env.log.info("swizzle: %s", ", ".join(f"port {port} INT{'ABCD'[wire]} -> INT{'ABCD'[upstream_wire(port, wire)]}"
                                         for port in DOWN_PORTS for wire in range(4)))
    await finish(env)


@cocotb.test()
async def test_intx_shared_wire(dut):
    """Four ports on one upstream wire: one Assert, repeats ignored, one Deassert after the last port."""
    env = await bring_up(dut)
    for target in range(4):
        start = len(env.received(0))
        wires = {port: (target - port + 1) % 4 for port in DOWN_PORTS}
        for port in DOWN_PORTS:
            await send_intx(env, port, wires[port], 1)
            await send_intx(env, port, wires[port], 1)
        await quiet(env)
        expect_intx(env, start, [0x20 + target], f"INT{'ABCD'[target]} asserted by four ports")
        for port in DOWN_PORTS:
            await send_intx(env, port, wires[port], 0)
            await send_intx(env, port, wires[port], 0)
            await quiet(env)
        expect_intx(env, start, [0x20 + target, 0x24 + target], f"INT{'ABCD'[target]} released by four ports")

    # A Deassert of a wire never asserted sends nothing
    start = len(env.received(0))
    await send_intx(env, 3, 2, 0)
    await quiet(env)
    expect_intx(env, start, [], "Deassert of a clear wire")
    await finish(env)


@cocotb.test()
async def test_intx_random_walk(dut):
    """Random Assert and Deassert from every port at once, checked as a walk of the sent state."""
    env = await bring_up(dut)
    rng = random.Random(7)
    env.set_backpressure(0.5, ports=[0])
    for _ in range(200):
        port = rng.choice(DOWN_PORTS)
        env.send(port, intx(port, rng.randrange(4), rng.random() < 0.5))
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(40))
    await quiet(env, limit=60_000)
    env.set_backpressure(0.0, ports=[0])
    for port in DOWN_PORTS:
        for wire in range(4):
            env.send(port, intx(port, wire, 0))
    await quiet(env)
    assert not services(env).intx or services(env).sent == 0, "wires left asserted"
    env.log.info("INTx messages sent: %d", len(intx_sent(env)))
    await finish(env)


# -----------------------------------------------------------------------------
# Ordering behind posted writes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_intx_behind_posted_writes(dut):
    """DMA writes then an interrupt from every port, port 0 backpressured: every write leaves first."""
    env = await bring_up(dut)
    rng = random.Random(3)
    env.set_backpressure(0.6, ports=[0])
    for round_ in range(6):
        for port in DOWN_PORTS:
            for index in range(rng.randrange(1, 5)):
                env.send(port, host_write(port, 16 * round_ + index, size=rng.choice((4, 64, 256))))
            env.send(port, intx(port, round_ % 4, round_ % 2 == 0))
        await env.cycles(rng.randrange(200))
    await quiet(env, limit=80_000)
    env.set_backpressure(0.0, ports=[0])
    for port in DOWN_PORTS:
        for wire in range(4):
            await send_intx(env, port, wire, 0)
    await quiet(env)

    # The assert of port k leaves after the writes that port k sent before it
    for port in DOWN_PORTS:
        start = len(env.received(0))
        for index in range(8):
            env.send(port, host_write(port, 200 + index, size=128))
        offer = env.send(port, intx(port, 3, 1))
        await env.wait_until(lambda: offer.accepted >= 0, 10_000, f"port {port} Assert_INTD")
        await quiet(env)
        order = [item.data for item in env.received(0)[start:]]
        if services(env).intx:
            position = next(index for index, data in enumerate(order) if data[7] in (0x20, 0x21, 0x22, 0x23)
                            and (data[0] & 0x1F) == 0x14)
            writes = [index for index, data in enumerate(order) if (data[0] & 0x5F) == 0x40]
            assert writes and max(writes) < position, f"port {port}: Assert_INTx passed a write"
        env.send(port, intx(port, 3, 0))
        await quiet(env)
    await finish(env)


# -----------------------------------------------------------------------------
# Bridge interrupts with endpoint wires
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_intx_with_hotplug(dut):
    """A bridge's own INTA with endpoint INTx on the same and other ports, Interrupt Disable toggled."""
    env = await bring_up(dut)
    rng = random.Random(11)
    for port in DOWN_PORTS:
        await slot_control(env, port, CTL_RESET | CTL_ABP_EN | CTL_HPIE)
        await clear_slot_status(env, port)
    await quiet(env)

    for step in range(40):
        choice = rng.randrange(5)
        port = rng.choice(DOWN_PORTS)
        if choice == 0:
            env.set_slot(port, "attn_button", 1)
            await env.slot_settle()
            env.set_slot(port, "attn_button", 0)
        elif choice == 1:
            await clear_slot_status(env, port)
        elif choice == 2:
            await set_interrupt_disable(env, port, rng.random() < 0.5)
        else:
            await send_intx(env, port, rng.choice((0, 0, 1, 2, 3)), rng.random() < 0.6)
        if step % 8 == 7:
            await quiet(env)
            for index in DOWN_PORTS:
                await interrupt_status(env, index)

    for port in DOWN_PORTS:
        await set_interrupt_disable(env, port, False)
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
        for wire in range(4):
            await send_intx(env, port, wire, 0)
    await quiet(env)
    assert not services(env).intx or services(env).sent == 0, "wires left asserted"
    await finish(env)


# -----------------------------------------------------------------------------
# Link-down
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_intx_link_down(dut):
    """Wires asserted, then link-down: they clear, Deassert is sent, DLLSC raises the bridge's interrupt."""
    env = await bring_up(dut)
    for port in DOWN_PORTS:
        own = env.model.bridges[port].own_interrupt
        await slot_control(env, port, CTL_RESET | CTL_DLLSC_EN | CTL_HPIE)
        await clear_slot_status(env, port)
        await quiet(env)
        start = len(env.received(0))
        await send_intx(env, port, 1, 1)
        await send_intx(env, port, 2, 1)
        await quiet(env)

        link = env.ports[port].link
        link.hold_down = True
        await env.wait_until(lambda: not link.up, 100, f"port {port} link to drop")
        await quiet(env)
        wanted = [assert_code(port, 1), assert_code(port, 2)]
        tail = {deassert_code(port, 1), deassert_code(port, 2)}
        if own:
            tail.add(assert_code(port, 0))
        seen = intx_sent(env, start)
        if services(env).intx:
            assert seen[:2] == wanted and set(seen[2:]) == tail and len(seen) == 5 - (not own), \
                f"port {port}: INTx after link-down {[code_name(code) for code in seen]}"
        else:
            assert not seen
        value = await read_slot(env, port)
        assert not services(env).hotplug or value & ST_DLLSC, f"port {port}: DLLSC not set"
        assert await interrupt_status(env, port) == int(own), f"port {port}: Interrupt Status after link-down"

        link.hold_down = False
        await env.wait_until(lambda: link.up, 3000, f"port {port} link to return")
        await quiet(env)
        await clear_slot_status(env, port)
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
        await quiet(env)
    await finish(env)


@cocotb.test()
async def test_intx_link_bounce_traffic(dut):
    """Writes and INTx on every port while port 2 bounces in mid-traffic."""
    env = await bring_up(dut)
    rng = random.Random(5)
    await slot_control(env, 2, CTL_RESET | CTL_DLLSC_EN | CTL_HPIE)
    await clear_slot_status(env, 2)
    await quiet(env)
    env.set_backpressure(0.3)
    for step in range(120):
        port = rng.choice(DOWN_PORTS)
        kind = rng.randrange(4)
        if kind == 0:
            env.send(port, intx(port, rng.randrange(4), rng.random() < 0.5))
        elif kind == 1:
            target = rng.choice([other for other in DOWN_PORTS if other != port])
            env.send(0, build.mem_write(build.DOWNSTREAM[target]["mem"][0] + 0x80 * step, bytes(64), tag=step % 64))
        else:
            env.send(port, host_write(port, step))
        if step == 60:
            env.ports[2].link.drop(20)
        await env.cycles(rng.randrange(30))
    await env.wait_until(lambda: env.ports[2].link.up, 5000, "port 2 link to return")
    await quiet(env, limit=80_000)
    env.set_backpressure(0.0)
    await clear_slot_status(env, 2)
    await slot_control(env, 2, CTL_RESET)
    await clear_slot_status(env, 2)
    for port in DOWN_PORTS:
        for wire in range(4):
            env.send(port, intx(port, wire, 0))
    await quiet(env)
    await finish(env)


@cocotb.test()
async def test_intx_upstream_link_down(dut):
    """The upstream link-down reset clears wires, sent state and slot registers without a Deassert."""
    env = await bring_up(dut)
    for port in DOWN_PORTS:
        await slot_control(env, port, CTL_RESET | CTL_ABP_EN | CTL_HPIE | (0b01 << 6))
        await send_intx(env, port, 3, 1)
    env.set_slot(1, "attn_button", 1)
    await env.slot_settle()
    env.set_slot(1, "attn_button", 0)
    await quiet(env)
    start = len(env.received(0))

    link = env.ports[0].link
    link.hold_down = True
    await env.wait_until(lambda: not link.up, 100, "upstream link down")
    await env.cycles(40)
    link.hold_down = False
    await env.wait_link_up(limit=5000)
    await env.cycles(4)
    check_outputs(env)
    for write in build.setup_writes():
        env.send(0, write)
    await quiet(env)
    expect_intx(env, start, [], "after the upstream link-down reset")

    # The wires start again from clear
    start = len(env.received(0))
    await send_intx(env, 2, 0, 1)
    await quiet(env)
    await send_intx(env, 2, 0, 0)
    await quiet(env)
    expect_intx(env, start, [assert_code(2, 0), deassert_code(2, 0)], "wire after the core reset")
    for port in DOWN_PORTS:
        assert await interrupt_status(env, port) == 0, f"port {port}: Interrupt Status after the core reset"
        await read_slot(env, port)
    await finish(env)
