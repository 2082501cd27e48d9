# =============================================================================
# test_hotplug.py : slot registers, slot events and slot power messages
# =============================================================================

import cocotb

from model import bridge_regs as regs
from model import tlp_build as build
from model.harness import bring_up, check_credits, expect_outcome, inject, read_register, write_register
from model.hotplug import (
    CTL_ABP_EN, CTL_ASPLD, CTL_CC_EN, CTL_DLLSC_EN, CTL_HPIE, CTL_MRL_EN, CTL_PDC_EN, CTL_PFD_EN, CTL_POWER_OFF,
    CTL_RESET, ST_ABP, ST_CC, ST_DLLSC, ST_MRLSC, ST_PD_STATE, ST_PDC, ST_PFD,
)
from tb.slots import (
    DOWN_PORTS, assert_code, bounce, check_outputs, clear_slot_status, deassert_code, expect_intx, interrupt_status,
    quiet, read_slot, services, set_interrupt_disable, slot_control, slot_power_sent,
)

HOST = 0x1000_0000

# Slot input, its value that raises the event, the status bit and its enable
EVENTS = (
    ("attn_button", 1, ST_ABP, CTL_ABP_EN),
    ("power_fault", 1, ST_PFD, CTL_PFD_EN),
    ("mrl_open", 1, ST_MRLSC, CTL_MRL_EN),
    ("presence", 0, ST_PDC, CTL_PDC_EN),
)
REST = {"attn_button": 0, "power_fault": 0, "mrl_open": 0, "presence": 1}


async def finish(env):
    await quiet(env)
    check_credits(env)
    env.finish()


async def prepared(dut):
    """Test topology with the link-up status of every slot cleared."""
    env = await bring_up(dut)
    for port in DOWN_PORTS:
        await clear_slot_status(env, port)
    await quiet(env)
    return env


# -----------------------------------------------------------------------------
# Registers and outputs after reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hp_registers_at_reset(dut):
    """64h, 68h, 50h, 04h and 3Ch of every bridge, the outputs, and one slot power message per link-up."""
    env = await bring_up(dut)
    hotplug = services(env).hotplug
    for port in DOWN_PORTS:
        assert slot_power_sent(env, port) == (1 if hotplug else 0), \
            f"port {port}: {slot_power_sent(env, port)} Set_Slot_Power_Limit messages after link-up"
    check_outputs(env)
    if hotplug:
        assert all(env.slot_outputs(port) == (1, 0b11, 0b01) for port in DOWN_PORTS), "outputs at reset"

    for index in range(5):
        for register in (regs.REG_CMD_STATUS, regs.REG_INT_BRCTL, regs.REG_EXP_HEADER, regs.REG_SLOT_CAP):
            value = await read_register(env, index, register)
            if register == regs.REG_SLOT_CAP and index:
                assert value == (regs.slot_capabilities(index) if hotplug else 0), \
                    f"bridge {index} 64h read {value:#010x}"

    # Interrupt Line keeps a value only where Interrupt Pin is 01h
    for index in range(5):
        await write_register(env, index, regs.REG_INT_BRCTL, 0x5A, first_be=0x1)
        await read_register(env, index, regs.REG_INT_BRCTL)

    # Only the link-up is a slot event after reset
    for index in range(5):
        value = await read_register(env, index, regs.REG_SLOT_CTL)
        wanted = (CTL_RESET | ST_DLLSC | ST_PD_STATE) if hotplug and index else 0
        assert value == wanted, f"bridge {index} 68h read {value:#010x}, expected {wanted:#010x}"
    await finish(env)


# -----------------------------------------------------------------------------
# Slot events
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hp_slot_events(dut):
    """Every slot event on every port without its enable, with it, and with Hot-Plug Interrupt Enable."""
    env = await prepared(dut)
    for port in DOWN_PORTS:
        for name, active, status, enable in EVENTS:
            start = len(env.received(0))

            # No enable: the status bit is set and nothing else happens
            env.set_slot(port, name, active)
            await env.slot_settle()
            value = await read_slot(env, port)
            if services(env).hotplug:
                assert value & status, f"port {port} {name}: status bit {status:#x} not set"
            assert await interrupt_status(env, port) == 0, f"port {port} {name}: interrupt without enables"
            env.set_slot(port, name, REST[name])
            await env.slot_settle()
            await read_slot(env, port)
            await clear_slot_status(env, port)
            await read_slot(env, port)

            # Enable without Hot-Plug Interrupt Enable: still no interrupt
            await slot_control(env, port, CTL_RESET | enable)
            await clear_slot_status(env, port)
            env.set_slot(port, name, active)
            await env.slot_settle()
            await read_slot(env, port)
            assert await interrupt_status(env, port) == 0, f"port {port} {name}: interrupt without HPIE"
            env.set_slot(port, name, REST[name])
            await env.slot_settle()
            await clear_slot_status(env, port)

            # Enable with Hot-Plug Interrupt Enable: pending until the bit is cleared
            await slot_control(env, port, CTL_RESET | enable | CTL_HPIE)
            await clear_slot_status(env, port)
            env.set_slot(port, name, active)
            await env.slot_settle()
            await read_slot(env, port)
            own = env.model.bridges[port].own_interrupt
            assert await interrupt_status(env, port) == int(own), f"port {port} {name}: Interrupt Status"
            await quiet(env)
            env.set_slot(port, name, REST[name])
            await env.slot_settle()
            await clear_slot_status(env, port)
            assert await interrupt_status(env, port) == 0, f"port {port} {name}: Interrupt Status after clear"
            await slot_control(env, port, CTL_RESET)
            await clear_slot_status(env, port)
            await quiet(env)
            wanted = [assert_code(port, 0), deassert_code(port, 0)] if own else []
            expect_intx(env, start, wanted, f"port {port} {name}")
    check_outputs(env)
    await finish(env)


@cocotb.test()
async def test_hp_command_completed(dut):
    """Slot Control commands by byte lane, Command Completed, its interrupt and the slot outputs."""
    env = await prepared(dut)
    hotplug = services(env).hotplug
    for port in DOWN_PORTS:
        # Byte 0 alone is a command
        await write_register(env, port, regs.REG_SLOT_CTL, 0b01 << 6, first_be=0x1)
        value = await read_slot(env, port)
        assert not hotplug or value & ST_CC, f"port {port}: Command Completed not set by a byte 0 write"
        check_outputs(env, [port])

        # Byte 1 alone is a command: power off, power indicator blinking
        await clear_slot_status(env, port, ST_CC)
        await write_register(env, port, regs.REG_SLOT_CTL, CTL_POWER_OFF | (0b10 << 8), first_be=0x2)
        value = await read_slot(env, port)
        assert not hotplug or value & ST_CC, f"port {port}: Command Completed not set by a byte 1 write"
        check_outputs(env, [port])
        if hotplug:
            assert env.slot_outputs(port) == (0, 0b01, 0b10), f"port {port}: outputs {env.slot_outputs(port)}"

        # Bytes 2 and 3 clear status and are not a command
        await clear_slot_status(env, port)
        await write_register(env, port, regs.REG_SLOT_CTL, 0xFFFF_0000 | CTL_PDC_EN, first_be=0xC)
        value = await read_slot(env, port)
        assert not value & ST_CC, f"port {port}: a status write set Command Completed"

        # A command that also writes one to Command Completed leaves it set
        await write_register(env, port, regs.REG_SLOT_CTL, ST_CC | CTL_RESET, first_be=0xF)
        value = await read_slot(env, port)
        assert not hotplug or value & ST_CC, f"port {port}: Command Completed cleared by its own command"
        check_outputs(env, [port])

        # Command Completed interrupt
        start = len(env.received(0))
        await clear_slot_status(env, port)
        await slot_control(env, port, CTL_RESET | CTL_CC_EN | CTL_HPIE)
        await quiet(env)
        await read_slot(env, port)
        await clear_slot_status(env, port, ST_CC)
        await quiet(env)
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
        await quiet(env)
        own = env.model.bridges[port].own_interrupt
        expect_intx(env, start, [assert_code(port, 0), deassert_code(port, 0)] if own else [],
                    f"port {port} Command Completed interrupt")
    await finish(env)


@cocotb.test()
async def test_hp_interrupt_disable(dut):
    """A pending hot-plug interrupt follows Interrupt Disable, and Interrupt Status ignores it."""
    env = await prepared(dut)
    for port in DOWN_PORTS:
        own = env.model.bridges[port].own_interrupt
        start = len(env.received(0))
        await slot_control(env, port, CTL_RESET | CTL_ABP_EN | CTL_HPIE)
        await clear_slot_status(env, port)
        await set_interrupt_disable(env, port, True)
        env.set_slot(port, "attn_button", 1)
        await env.slot_settle()
        env.set_slot(port, "attn_button", 0)
        await quiet(env)
        assert await interrupt_status(env, port) == int(own), f"port {port}: Interrupt Status while disabled"
        expect_intx(env, start, [], f"port {port} disabled")
        await set_interrupt_disable(env, port, False)
        await quiet(env)
        await set_interrupt_disable(env, port, True)
        await quiet(env)
        await set_interrupt_disable(env, port, False)
        await quiet(env)
        await clear_slot_status(env, port)
        await quiet(env)
        wanted = [assert_code(port, 0), deassert_code(port, 0)] * 2 if own else []
        expect_intx(env, start, wanted, f"port {port} Interrupt Disable toggled")
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
    await finish(env)


# -----------------------------------------------------------------------------
# Link events
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hp_link_bounce_dllsc(dut):
    """A link bounce sets Data Link Layer State Changed, which interrupts when enabled."""
    env = await prepared(dut)
    for port in DOWN_PORTS:
        own = env.model.bridges[port].own_interrupt
        start = len(env.received(0))
        await bounce(env, port)
        await quiet(env)
        value = await read_slot(env, port)
        assert not services(env).hotplug or value & ST_DLLSC, f"port {port}: DLLSC not set by a bounce"
        await clear_slot_status(env, port)

        await slot_control(env, port, CTL_RESET | CTL_DLLSC_EN | CTL_HPIE)
        await clear_slot_status(env, port)
        await quiet(env)
        await bounce(env, port, down_cycles=50)
        await quiet(env)
        assert await interrupt_status(env, port) == int(own), f"port {port}: no interrupt from DLLSC"
        await clear_slot_status(env, port)
        await quiet(env)
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
        await quiet(env)
        expect_intx(env, start, [assert_code(port, 0), deassert_code(port, 0)] if own else [],
                    f"port {port} DLLSC interrupt")
    await finish(env)


@cocotb.test()
async def test_hp_slot_power_limit(dut):
    """Set_Slot_Power_Limit on link-up unless Auto Slot Power Limit Disable is set, and on every 64h write."""
    env = await prepared(dut)
    hotplug = services(env).hotplug
    for port in DOWN_PORTS:
        start = len(env.received(port))
        await bounce(env, port)
        await quiet(env)
        assert slot_power_sent(env, port, start) == int(hotplug), f"port {port}: message count after link-up"

        await slot_control(env, port, CTL_RESET | CTL_ASPLD)
        start = len(env.received(port))
        await bounce(env, port)
        await quiet(env)
        assert slot_power_sent(env, port, start) == 0, f"port {port}: message with Auto Slot Power Limit Disable"

        # Writes to Slot Capabilities send it whatever the disable and the byte enables
        for first_be in (0xF, 0x1, 0x0):
            await write_register(env, port, regs.REG_SLOT_CAP, 0xFFFF_FFFF, first_be=first_be)
        await quiet(env)
        assert slot_power_sent(env, port, start) == 3 * int(hotplug), f"port {port}: messages after 64h writes"
        await read_register(env, port, regs.REG_SLOT_CAP)

        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
    await finish(env)


@cocotb.test()
async def test_hp_events_during_flush(dut):
    """Slot events while the port is flushed after a link-down with posted writes queued for it."""
    env = await prepared(dut)
    for port in DOWN_PORTS:
        await slot_control(env, port, CTL_RESET | CTL_PDC_EN | CTL_MRL_EN | CTL_DLLSC_EN | CTL_HPIE)
        await clear_slot_status(env, port)
        await quiet(env)

        # Writes queued for the port, its egress held
        env.set_backpressure(1.0, ports=[port])
        base = build.DOWNSTREAM[port]["mem"][0]
        for index in range(6):
            await inject(env, 0, build.mem_write(base + 0x100 * index, bytes(range(64)), tag=index))
        await env.cycles(50)

        # Surprise removal: the latch opens, the link falls, the adapter goes
        link = env.ports[port].link
        link.hold_down = True
        env.set_slot(port, "mrl_open", 1)
        await env.wait_until(lambda: not link.up, 100, f"port {port} link to drop")
        env.set_slot(port, "presence", 0)
        await env.cycles(20)
        env.set_backpressure(0.0, ports=[port])
        await env.cycles(200)
        check_outputs(env, [port])
        value = await read_slot(env, port)
        if services(env).hotplug:
            assert value & (ST_MRLSC | ST_PDC | ST_DLLSC) == ST_MRLSC | ST_PDC | ST_DLLSC, \
                f"port {port}: 68h {value:#010x} after a surprise removal"

        # Insertion
        env.set_slot(port, "presence", 1)
        env.set_slot(port, "mrl_open", 0)
        link.hold_down = False
        await env.wait_until(lambda: link.up, 3000, f"port {port} link to return")
        await quiet(env)
        await read_slot(env, port)
        await slot_control(env, port, CTL_RESET)
        await clear_slot_status(env, port)
        await quiet(env)

        # The port forwards again
        outcome = await inject(env, 0, build.mem_write(base, bytes(32), tag=0x3C))
        expect_outcome(outcome, "forward", egress=port, what=f"write to port {port} after insertion")
    await finish(env)


@cocotb.test()
async def test_hp_block_reset(dut):
    """A block reset returns the slot registers and outputs to reset values, with the inputs held changed."""
    env = await prepared(dut)
    for port in DOWN_PORTS:
        await slot_control(env, port, CTL_POWER_OFF | (0b01 << 6) | CTL_HPIE | CTL_ABP_EN)
    env.set_slot(2, "mrl_open", 1)
    env.set_slot(3, "attn_button", 1)
    await env.slot_settle()
    await quiet(env)
    await env.block_reset()
    await env.wait_link_up()
    await env.cycles(4)
    check_outputs(env)

    # The inputs held through the reset are states, not events
    for write in build.setup_writes():
        env.send(0, write)
    await quiet(env)
    for port in DOWN_PORTS:
        await read_slot(env, port)
        assert await interrupt_status(env, port) == 0, f"port {port}: Interrupt Status after a block reset"
    env.set_slot(2, "mrl_open", 0)
    env.set_slot(3, "attn_button", 0)
    await env.slot_settle()
    await finish(env)
