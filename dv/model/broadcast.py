# =============================================================================
# broadcast.py : broadcast copies and power management messages
# =============================================================================

import itertools
import struct

from .bridge_regs import REG_DEV_CAP
from .tlp_fields import (
    CLS_P, MSG_RT_RC, MSG_RT_BCAST, MSG_RT_LOCAL, MSG_RT_GATH,
    MSG_PM_PME, MSG_VENDOR_TYPE1,
)

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
NUM_PORTS          = 5
UPSTREAM           = 0
DOWNSTREAM         = range(1, NUM_PORTS)

MSG_ASSERT_INTA    = 0x20
MSG_DEASSERT_INTD  = 0x27
MSG_PM_ASPM_NAK    = 0x14
MSG_PME_TURN_OFF   = 0x19
MSG_PME_TO_ACK     = 0x1B
MSG_SET_SLOT_PWR   = 0x50

# Captured Slot Power Limit in 54h of the upstream bridge
CAPTURED_VALUE_LSB = 18
CAPTURED_SCALE_LSB = 26
CAPTURED_MASK      = 0x3FF << CAPTURED_VALUE_LSB

# A message of the switch itself returns no credit to any port
NO_CREDIT          = (UPSTREAM, CLS_P, 0, 0)

# PME_TO_Ack is checked in Fmt, Type, Length, Requester ID and code, which the
# interface specification gives, and in TC and attributes, which power
# management messages keep at 0. Its Tag and bytes 8 to 15 are not given, so
# they are not checked.
ACK_CARE           = b"\xff" * 6 + b"\x00" + b"\xff" + b"\x00" * 8


def pme_to_ack(requester):
    """PME_TO_Ack as the switch sends it: 4-dword Msg, routing 101b, no data."""
    dw0 = (0b001 << 29) | ((0b10000 | MSG_RT_GATH) << 24)
    dw1 = (int(requester) << 16) | MSG_PME_TO_ACK
    return struct.pack(">LLQ", dw0, dw1, 0)


def is_intx(code):
    return MSG_ASSERT_INTA <= code <= MSG_DEASSERT_INTD


# -----------------------------------------------------------------------------
# Port services part of the switch model
# -----------------------------------------------------------------------------
class BroadcastModel:
    """Broadcast from the root complex, PME_TO_Ack gathering and captured slot power.

    SwitchModel hands over every message that its own rules do not serve, and
    one that this part does not serve either comes back as None and is
    unsupported. A broadcast becomes one expected copy per downstream port
    whose link is up in its routing snapshot, taken with the header beat. The
    model takes the link states when the last beat is taken, which differs
    only for a multi-beat broadcast, so tests change no link while a
    broadcast is on its way. Every copy is a posted TLP of port 0
    with the broadcast's sequence number, so the scoreboard orders each one as
    a forwarded write, and only the first carries port 0's credits.
    """

    def __init__(self, model):
        self.model = model
        self.awaited = set()
        self.acks = itertools.count(1)
        self.acks_expected = 0
        self.turn_off = None
        self.broadcasts = 0
        self.copies = [0] * NUM_PORTS
        self.stray_acks = 0

    # -------------------------------------------------------------------------
    # Routing
    # -------------------------------------------------------------------------
    def route_message(self, port, hdr, tlp, seq, credit):
        """Outcome of a message served by the port services, or None."""
        model = self.model
        code = hdr.msg_code
        route = hdr.msg_route

        if route == MSG_RT_BCAST:
            if port == UPSTREAM:
                return self._broadcast(port, hdr, tlp, seq, credit)
            if code == MSG_VENDOR_TYPE1:
                return model._drop(port, credit, "vendor_local", "vendor-defined Type 1 broadcast from below")
            return model._drop(port, credit, "ur_posted", f"broadcast code {code:#04x} on a downstream port")

        # The hot-plug model takes INTx messages from ports 1 to 4 first
        # when its build has the virtual wires
        if route == MSG_RT_LOCAL and is_intx(code):
            if port == UPSTREAM:
                return model._drop(port, credit, "ur_posted", f"INTx message {code:#04x} on port 0")
            return self._discard(credit, f"INTx message {code:#04x} with no virtual wire")

        if route == MSG_RT_LOCAL and code == MSG_PM_ASPM_NAK:
            if port == UPSTREAM:
                return self._discard(credit, "PM_Active_State_Nak")
            return model._drop(port, credit, "ur_posted", "PM_Active_State_Nak on a downstream port")

        if route == MSG_RT_RC and code == MSG_PM_PME:
            if port == UPSTREAM:
                return model._drop(port, credit, "ur_posted", "PM_PME on port 0")
            return model._forward(port, hdr, tlp, seq, credit, UPSTREAM)

        if route == MSG_RT_GATH and code == MSG_PME_TO_ACK:
            if port == UPSTREAM:
                return model._drop(port, credit, "ur_posted", "PME_TO_Ack on port 0")
            return self._gather(port, credit)

        if route == MSG_RT_LOCAL and code == MSG_SET_SLOT_PWR:
            if port != UPSTREAM:
                return model._drop(port, credit, "ur_posted", "Set_Slot_Power_Limit on a downstream port")
            return self._capture_power(hdr, credit)
        return None

    def _discard(self, credit, why):
        self.model._release(credit)
        return self._outcome("drop", reason=f"pm_discard: {why}")

    @staticmethod
    def _outcome(action, **fields):
        from .switch_model import Outcome
        return Outcome(action, **fields)

    # -------------------------------------------------------------------------
    # Broadcast
    # -------------------------------------------------------------------------
    def _broadcast(self, port, hdr, tlp, seq, credit):
        model = self.model
        ports = [k for k in DOWNSTREAM if model.bridges[k].link_up]
        self.broadcasts += 1
        self.turn_off = ports if hdr.msg_code == MSG_PME_TURN_OFF else None
        if not ports:
            model._release(credit)
            outcome = self._outcome("drop", reason="broadcast_none: no downstream link up")
            outcome.copies = []
            return outcome

        copies = []
        for egress in ports:
            share = credit if not copies else NO_CREDIT
            copies.append(model._add(egress, port, seq, CLS_P, False, tlp, None, "broadcast", share, tlp))
            self.copies[egress] += 1
        outcome = self._outcome("forward", egress=ports[0], reason=f"broadcast to ports {ports}", expect=copies[0])
        outcome.copies = copies
        return outcome

    def routed(self, port, outcome, real, unsure):
        """After the decision: date the copies for the flush model, and start the gathering.

        A mark is set only on a port whose link is up.
        """
        copies = getattr(outcome, "copies", None)
        if copies is None:
            return
        flush = self.model.flush
        for expect in copies[1:]:
            expect.header = flush.header_cycle[port] if flush.clock is not None else None

        if self.turn_off is not None:
            self.awaited |= {k for k in self.turn_off if real[k]}
            self.turn_off = None
            if not self.awaited:
                self._send_ack("PME_Turn_Off reached no downstream port")

    # -------------------------------------------------------------------------
    # PME_TO_Ack gathering
    # -------------------------------------------------------------------------
    def _gather(self, port, credit):
        self.model._release(credit)
        if port not in self.awaited:
            self.stray_acks += 1
            return self._outcome("drop", reason=f"pm_discard: PME_TO_Ack on port {port}, not awaited")
        self.awaited.discard(port)
        if not self.awaited:
            self._send_ack(f"last PME_TO_Ack came from port {port}")
        return self._outcome("drop", reason=f"pm_gathered: PME_TO_Ack from port {port}")

    def _send_ack(self, why):
        model = self.model
        data = pme_to_ack(model._completer(UPSTREAM))
        model._add(UPSTREAM, f"svc{next(self.acks)}", 0, CLS_P, False, data, ACK_CARE, "pme_ack", NO_CREDIT, data)
        self.acks_expected += 1
        model._info(f"model: PME_TO_Ack expected on port 0 ({why})")

    def link_down(self, port):
        if port == UPSTREAM:
            self.core_reset()
            return
        if port in self.awaited:
            self.awaited.discard(port)
            if not self.awaited:
                self._send_ack(f"link of port {port} fell")

    def core_reset(self):
        """Any gathering ends without a PME_TO_Ack."""
        self.awaited = set()
        self.turn_off = None

    # -------------------------------------------------------------------------
    # Set_Slot_Power_Limit
    # -------------------------------------------------------------------------
    def _capture_power(self, hdr, credit):
        self.model._release(credit)
        if not hdr.has_data or hdr.length != 1:
            return self._outcome("drop", reason="pm_discard: Set_Slot_Power_Limit without one data dword")
        value = hdr.payload[0]
        scale = hdr.payload[1] & 0x3
        up = self.model.bridges[UPSTREAM]
        captured = (value << CAPTURED_VALUE_LSB) | (scale << CAPTURED_SCALE_LSB)
        up.regs[REG_DEV_CAP] = (up.regs.get(REG_DEV_CAP, 0) & ~CAPTURED_MASK) | captured
        return self._outcome("drop", reason=f"pm_discard: slot power {value:#04x} scale {scale} captured")

    def captured_power(self):
        """(value, scale) as 54h of the upstream bridge should read."""
        dev_cap = self.model.bridges[UPSTREAM].regs.get(REG_DEV_CAP, 0)
        return (dev_cap >> CAPTURED_VALUE_LSB) & 0xFF, (dev_cap >> CAPTURED_SCALE_LSB) & 0x3
