# =============================================================================
# hotplug.py : slot registers, INTx wires and slot power messages
# =============================================================================

import struct

from cocotbext.pcie.core.utils import PcieId

from .bridge_regs import HOTPLUG_EN, INTX_EN, REG_CMD_STATUS, REG_SLOT_CAP, REG_SLOT_CTL, CMD_INT_DIS, STATUS_INT
from .tlp_fields import CLS_P, MSG_RT_LOCAL, decode, summary

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
NUM_PORTS        = 5
UPSTREAM         = 0
DOWN_PORTS       = (1, 2, 3, 4)
WIRES            = 4

MSG_ASSERT_INTA   = 0x20
MSG_DEASSERT_INTA = 0x24
MSG_SET_SLOT_PWR  = 0x50
SLOT_POWER_VALUE  = 0x19                         # 25 W
SLOT_POWER_SCALE  = 0b00

# Slot Control fields
CTL_ABP_EN       = 1 << 0
CTL_PFD_EN       = 1 << 1
CTL_MRL_EN       = 1 << 2
CTL_PDC_EN       = 1 << 3
CTL_CC_EN        = 1 << 4
CTL_HPIE         = 1 << 5
CTL_ATTN_IND     = 0x3 << 6
CTL_POWER_IND    = 0x3 << 8
CTL_POWER_OFF    = 1 << 10
CTL_DLLSC_EN     = 1 << 12
CTL_ASPLD        = 1 << 13
CTL_WRITABLE     = 0x3FF | CTL_POWER_OFF | CTL_DLLSC_EN | CTL_ASPLD
CTL_RESET        = (0b11 << 6) | (0b01 << 8)     # attention off, power indicator on

# Slot Status fields, in register bit positions
ST_ABP           = 1 << 16
ST_PFD           = 1 << 17
ST_MRLSC         = 1 << 18
ST_PDC           = 1 << 19
ST_CC            = 1 << 20
ST_MRL_STATE     = 1 << 21
ST_PD_STATE      = 1 << 22
ST_DLLSC         = 1 << 24
ST_RW1C          = ST_ABP | ST_PFD | ST_MRLSC | ST_PDC | ST_CC | ST_DLLSC

ENABLE_OF = {
    ST_ABP:   CTL_ABP_EN,
    ST_PFD:   CTL_PFD_EN,
    ST_MRLSC: CTL_MRL_EN,
    ST_PDC:   CTL_PDC_EN,
    ST_CC:    CTL_CC_EN,
    ST_DLLSC: CTL_DLLSC_EN,
}

SLOT_INPUTS = ("attn_button", "presence", "mrl_open", "power_fault")
INPUT_RESET = {"attn_button": 0, "presence": 1, "mrl_open": 0, "power_fault": 0}

# Hardware decisions trail the model by a few cycles, so an aggregate is
# accepted as the reason of a message this long before the previous flip
DECISION_SLACK = 24

# A message of the switch returns no credit to any port
NO_CREDIT = (UPSTREAM, CLS_P, 0, 0)


def intx_message(code, requester):
    """Assert_INTx or Deassert_INTx as the switch sends it on port 0."""
    dw0 = (0b001 << 29) | ((0b10000 | MSG_RT_LOCAL) << 24)
    dw1 = (int(requester) << 16) | code
    return struct.pack(">LLQ", dw0, dw1, 0)


def slot_power_message(requester):
    """Set_Slot_Power_Limit as a downstream port sends it: MsgD, local, one dword."""
    dw0 = (0b011 << 29) | ((0b10000 | MSG_RT_LOCAL) << 24) | 1
    dw1 = (int(requester) << 16) | MSG_SET_SLOT_PWR
    data = bytes([SLOT_POWER_VALUE, SLOT_POWER_SCALE, 0, 0])
    return struct.pack(">LLQ", dw0, dw1, 0) + data


def upstream_wire(port, wire):
    """Swizzle by the device number of bridge port (port - 1)."""
    return (wire + port - 1) % WIRES


def is_intx(hdr):
    return hdr.kind == "msg" and hdr.msg_route == MSG_RT_LOCAL and MSG_ASSERT_INTA <= hdr.msg_code <= 0x27


class ServicesError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Slot registers of one downstream bridge
# -----------------------------------------------------------------------------
class Slot:
    def __init__(self, services, index):
        self.services = services
        self.index = index
        self.bridge = None
        self.reset()

    def reset(self):
        self.ctl = CTL_RESET
        self.status = 0

    @property
    def inputs(self):
        return self.services.inputs[self.index]

    @property
    def pending(self):
        """Hot-plug interrupt pending (section 11.3)."""
        if not self.ctl & CTL_HPIE:
            return False
        return any(self.status & status and self.ctl & enable for status, enable in ENABLE_OF.items())

    @property
    def asserted(self):
        """The bridge drives INTA of its own port."""
        bridge = self.bridge
        return bridge.own_interrupt and self.pending and not bridge.command & CMD_INT_DIS

    def value(self):
        states = (ST_MRL_STATE if self.inputs["mrl_open"] else 0) | (ST_PD_STATE if self.inputs["presence"] else 0)
        return self.ctl | self.status | states

    def dynamic(self, register):
        if register == REG_SLOT_CTL:
            return self.value(), 0xFFFF_FFFF
        pending = self.bridge.own_interrupt and self.pending
        return STATUS_INT if pending else 0, STATUS_INT

    def written(self, register, value, first_be):
        lanes = 0
        for lane in range(4):
            if first_be & (1 << lane):
                lanes |= 0xFF << (8 * lane)
        if register == REG_SLOT_CTL:
            command = bool(first_be & 0x3)
            if command:
                self.ctl = (self.ctl & ~(CTL_WRITABLE & lanes)) | (value & CTL_WRITABLE & lanes)
            self.status &= ~(value & ST_RW1C & lanes)

            # Command Completed is set in the cycle after the write, so the write never clears it
            if command:
                self.status |= ST_CC
            self.services.changed()
        elif register == REG_SLOT_CAP:
            self.services.slot_power(self.index)
        elif register == REG_CMD_STATUS:
            self.services.changed()

    def event(self, bits):
        self.status |= bits
        self.services.changed()

    def outputs(self):
        """Expected power_on, attn_ind and power_ind."""
        return (int(not self.ctl & CTL_POWER_OFF), (self.ctl >> 6) & 0x3, (self.ctl >> 8) & 0x3)


# -----------------------------------------------------------------------------
# Port services of the switch
# -----------------------------------------------------------------------------
class PortServices:
    """Slot registers, INTx wires and Set_Slot_Power_Limit generation.

    Messages that the switch sends on port 0 for INTx are not put on the
    expected list, because a request can go out stale and be corrected later.
    Each one is checked when it leaves as a step of a valid walk: it must flip
    the sent state of its wire to a value that the aggregate held after the
    previous flip of that wire was decided, and when that value came from an
    INTx message received on port k, every posted TLP that port k received
    before that message must have left port 0 first. At quiescence the sent
    state equals the aggregate.
    """

    def __init__(self, switch, hotplug=HOTPLUG_EN, intx=INTX_EN):
        self.switch = switch
        self.hotplug = hotplug
        self.intx = intx
        self.clock = None
        self.inputs = {port: dict(INPUT_RESET) for port in DOWN_PORTS}
        self.slots = {port: Slot(self, port) for port in DOWN_PORTS} if hotplug else {}
        self.numbers = 0
        self.sent_log = []
        self.reset()

    def attach(self, env):
        self.clock = lambda: env.cycle

    def now(self):
        return self.clock() if self.clock is not None else 0

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def reset(self):
        """Block reset or core reset: registers, wires and sent state return to reset values."""
        for port, slot in self.slots.items():
            slot.bridge = self.switch.bridges[port]
            slot.bridge.slot = slot
            slot.reset()
        self.wires = {port: 0 for port in DOWN_PORTS}
        self.sent = 0
        now = self.now()
        self.history = [(now, 0, None)]
        self.window = [now] * WIRES
        self.power_expects = []
        self.bus_writes = []

    # -------------------------------------------------------------------------
    # Aggregate
    # -------------------------------------------------------------------------
    def port_wires(self, port):
        wires = self.wires[port] if self.intx else 0
        slot = self.slots.get(port)
        if slot is not None and slot.asserted:
            wires |= 1
        return wires

    def aggregate(self):
        value = 0
        for port in DOWN_PORTS:
            wires = self.port_wires(port)
            for wire in range(WIRES):
                if wires & (1 << wire):
                    value |= 1 << upstream_wire(port, wire)
        return value

    def changed(self, cause=None):
        value = self.aggregate()
        if value != self.history[-1][1] or cause is not None:
            self.history.append((self.now(), value, cause))

    def quiescent(self):
        return self.sent == self.aggregate()

    # -------------------------------------------------------------------------
    # Link and slot inputs
    # -------------------------------------------------------------------------
    def link_up(self, port):
        if port == UPSTREAM:
            return
        slot = self.slots.get(port)
        if slot is None:
            return
        slot.event(ST_DLLSC)
        if not slot.ctl & CTL_ASPLD:
            self.slot_power(port)

    def link_down(self, port):
        if port == UPSTREAM:
            return
        self.wires[port] = 0
        slot = self.slots.get(port)
        if slot is not None:
            slot.event(ST_DLLSC)
        self.changed()

    def slot_input(self, port, name, value):
        """A slot input of port changed (the model takes it at once, the core 2 to 3 cycles later)."""
        old = self.inputs[port][name]
        self.inputs[port][name] = value
        slot = self.slots.get(port)
        if slot is None or old == value:
            return
        if name == "attn_button" and value:
            slot.event(ST_ABP)
        elif name == "power_fault" and value:
            slot.event(ST_PFD)
        elif name == "mrl_open":
            slot.event(ST_MRLSC)
        elif name == "presence":
            slot.event(ST_PDC)

    def outputs(self, port):
        slot = self.slots.get(port)
        # Without hot-plug the outputs hold Slot Control's reset values
        return slot.outputs() if slot is not None else (1, 0b11, 0b01)

    # -------------------------------------------------------------------------
    # Set_Slot_Power_Limit
    # -------------------------------------------------------------------------
    def bridge_id(self, port):
        return PcieId(self.switch.bridges[UPSTREAM].sec_bus, port - 1, 0)

    def slot_power(self, port):
        requester = self.bridge_id(port)
        data = slot_power_message(requester)
        self.numbers += 1
        expect = self.switch._add(port, f"svc{self.numbers}", 0, CLS_P, False, data, None, "slotpwr", NO_CREDIT, data)
        expect.bus = requester.bus
        expect.others = tuple(slot_power_message(PcieId(bus, port - 1, 0)) for bus in self._old_buses(requester.bus))
        self.power_expects.append(expect)

    def bus_written(self, old, completion):
        """The upstream bridge's secondary bus changed from old, answered by completion."""
        self.bus_writes.append((old, completion))

    def _old_buses(self, bus):
        """Bus numbers a message made now may still carry.

        The model applies a bus number write when it is received, the core
        some cycles later but before the completion leaves port 0. A message
        made between the two can carry either ID.
        """
        pending = self.switch.pending[UPSTREAM]
        self.bus_writes = [(old, cpl) for old, cpl in self.bus_writes if any(cpl is other for other in pending)]
        return sorted({old for old, _ in self.bus_writes} - {bus})

    def _relax_requester(self):
        """A bus number written while a message waits: the message may carry either ID."""
        bus = self.switch.bridges[UPSTREAM].sec_bus
        for expect in self.power_expects:
            if expect.bus != bus and any(expect is other for other in self.switch.pending[expect.egress]):
                care = bytearray(b"\xff" * len(expect.data))
                care[4] = 0
                expect.care = bytes(care)

    # -------------------------------------------------------------------------
    # Received TLPs
    # -------------------------------------------------------------------------
    def route(self, port, hdr):
        """Reason of the discard of an INTx message received on ports 1 to 4, or None for other TLPs."""
        if port == UPSTREAM or not is_intx(hdr):
            return None
        if not self.intx:
            return "intx: INTx message discarded without INTX_EN"
        wire = hdr.msg_code & 0x3
        if hdr.msg_code < MSG_DEASSERT_INTA:
            self.wires[port] |= 1 << wire
        else:
            self.wires[port] &= ~(1 << wire)
        earlier = [expect for expect in self.switch.pending[UPSTREAM] if expect.source == port and expect.cls == CLS_P]
        self.changed(cause=(port, earlier))
        return f"intx: wire {wire} of port {port} {'set' if hdr.msg_code < MSG_DEASSERT_INTA else 'cleared'}"

    def observe(self, port, tlp, outcome):
        hdr = decode(tlp)
        if outcome.action == "local" and hdr.has_data and hdr.kind == "cfg0":
            self._relax_requester()

    # -------------------------------------------------------------------------
    # INTx messages sent on port 0
    # -------------------------------------------------------------------------
    def claim(self, port, tlp):
        """Check an INTx message leaving port 0 as a step of the walk; False for other TLPs."""
        hdr = decode(tlp)
        if port != UPSTREAM or not is_intx(hdr):
            return False
        if not self.intx:
            raise ServicesError(f"port 0: INTx message {summary(tlp)} sent in a build without INTX_EN")
        requester = PcieId(self.switch.captured_bus, 0, 0)
        expected = intx_message(hdr.msg_code, requester)
        if bytes(tlp) != expected:
            raise ServicesError(f"port 0: INTx message {bytes(tlp).hex()} differs from {expected.hex()}")

        wire = hdr.msg_code & 0x3
        level = int(hdr.msg_code < MSG_DEASSERT_INTA)
        name = f"{'Assert' if level else 'Deassert'}_INT{'ABCD'[wire]}"
        if (self.sent >> wire) & 1 == level:
            raise ServicesError(f"port 0: {name} repeats the state already sent")

        start = self.window[wire]
        window = [entry for entry in self.history if entry[0] >= start]
        before = [entry for entry in self.history if entry[0] < start]
        if before:
            window.insert(0, (start,) + before[-1][1:])
        reasons = [entry for entry in window if (entry[1] >> wire) & 1 == level]
        if not reasons:
            raise ServicesError(f"port 0: {name} in cycle {self.now()}, but the aggregate never had that "
                                f"value since cycle {start} ({self.describe_history(start)})")
        ordered = [entry for entry in reasons if entry[2] is None or self._departed(entry[2][1])]
        if not ordered:
            source, earlier = reasons[0][2]
            waiting = [expect.describe() for expect in earlier if not self._departed([expect])]
            raise ServicesError(f"port 0: {name} passed posted TLPs received on port {source} before the "
                                f"INTx message:\n  " + "\n  ".join(waiting[:4]))
        self.sent ^= 1 << wire
        self.window[wire] = reasons[0][0] - DECISION_SLACK
        self.sent_log.append((self.now(), name))
        return True

    def _departed(self, expects):
        pending = self.switch.pending[UPSTREAM]
        return all(not any(expect is other for other in pending) for expect in expects)

    def describe_history(self, start):
        return ", ".join(f"{cycle}:{value:04b}" for cycle, value, _ in self.history if cycle >= start - 200)

    def check_quiescent(self):
        if not self.quiescent():
            raise ServicesError(f"INTx sent state {self.sent:04b} differs from the aggregate {self.aggregate():04b}")
