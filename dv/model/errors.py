# =============================================================================
# errors.py : error status, ERR_ messages and counters of the bridges
# =============================================================================

import struct

from cocotbext.pcie.core.utils import PcieId

from .scoreboard import Scoreboard
from .tlp_fields import CLS_P, CLS_CPL, MSG_RT_RC, decode, summary

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
NUM_PORTS    = 5
UPSTREAM     = 0

ERR_COR      = 0x30
ERR_NONFATAL = 0x31
ERR_FATAL    = 0x33
ERR_CODES    = (ERR_COR, ERR_NONFATAL, ERR_FATAL)
ERR_NAMES    = {ERR_COR: "ERR_COR", ERR_NONFATAL: "ERR_NONFATAL", ERR_FATAL: "ERR_FATAL"}

# Dword indices
REG_CMD_STATUS   = 0x01
REG_IO_SECSTATUS = 0x07
REG_BRIDGE_CTL   = 0x0F
REG_DEV_CTL      = 0x16                          # 0x58, Device Control and Status
REG_CNT_MALFORM  = 0x42                          # 0x108
REG_CNT_UNSUPP   = 0x43                          # 0x10C
REG_CNT_FDROP    = 0x44                          # 0x110
REG_CNT_FUR      = 0x45                          # 0x114

# Command and Bridge Control
CMD_PARITY       = 1 << 6
CMD_SERR         = 1 << 8
BC_PARITY        = 1 << 0
BC_SERR          = 1 << 1

# Status and Secondary Status, bits 31:16 of their dwords
ST_MASTER_PARITY = 1 << 8
ST_SIG_TARGET    = 1 << 11
ST_RCV_TARGET    = 1 << 12
ST_RCV_MASTER    = 1 << 13
ST_SYSTEM        = 1 << 14                       # Signaled (Status) or Received (Secondary) System Error
ST_DET_PARITY    = 1 << 15
ST_ERROR_BITS    = ST_MASTER_PARITY | ST_SIG_TARGET | ST_RCV_TARGET | ST_RCV_MASTER | ST_SYSTEM | ST_DET_PARITY

# Device Control enables and Device Status bits share positions
DEV_COR          = 1 << 0
DEV_NONFATAL     = 1 << 1
DEV_FATAL        = 1 << 2
DEV_UR           = 1 << 3
DEV_ENABLES      = DEV_COR | DEV_NONFATAL | DEV_FATAL | DEV_UR

CNT_MAX          = 0xFFFF

# The core counts an error when it decides the TLP, a few cycles after the
# last beat, and the core reset of an upstream link-down discards a TLP not
# yet decided without a count. A count this close before the fall, or of a
# request whose UR completion was still queued, may therefore be missing.
COUNT_SLACK      = 64                            # cycles

# A message of the local writer returns no credit to any port
NO_CREDIT        = (UPSTREAM, CLS_P, 0, 0)

# Events of the error table, named as in ing_evt_t
EVENTS = ("malformed", "overflow", "ur_np", "ur_posted", "cpl_drop", "poisoned", "poisoned_cpl")


def bytes_mask(first_be):
    mask = 0
    for lane in range(4):
        if first_be & (1 << lane):
            mask |= 0xFF << (8 * lane)
    return mask


def err_message(code, requester):
    """ERR_ message as the switch writes it: 4-dword Msg to the root complex, no data."""
    dw0 = (0b001 << 29) | ((0b10000 | MSG_RT_RC) << 24)
    dw1 = (int(requester) << 16) | code
    return struct.pack(">LLQ", dw0, dw1, 0)


# -----------------------------------------------------------------------------
# Error state of one bridge
# -----------------------------------------------------------------------------
class BridgeErrors:
    def __init__(self):
        self.counters = {"malformed": 0, "unsupported": 0}
        self.unsure = {"malformed": 0, "unsupported": 0}
        self.reset()

    def reset(self):
        """Core reset: everything but the sticky counters."""
        self.dev_ctl = 0
        self.bridge_ctl = 0
        self.dev_status = 0
        self.status = 0
        self.sec_status = 0
        self.unknown_status = 0                    # bits whose value the specification leaves open
        self.unknown_sec_status = 0
        self.unknown_dev_status = 0

    def count(self, name):
        self.counters[name] = min(self.counters[name] + 1, CNT_MAX)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class ErrorModel:
    """Error side of the switch model, fed by SwitchModel for every decision.

    Expected ERR_ messages are put on port 0's expected list. Repeated errors
    while a message is pending make one message, and whether an error meets a
    pending flag depends on internal timing, so an error that finds an
    expected message of its bridge and severity still untransmitted is a
    spare: it may or may not make a message of its own. ErrorScoreboard takes
    a spare's message, and the tests compare the counts.
    """

    # Whether a forwarded ERR_NONFATAL or ERR_FATAL sets Signaled System Error
    # of the forwarding bridges; None leaves those bits unpredicted.
    FORWARD_SIGNALS = None

    def __init__(self, switch):
        self.switch = switch
        self.bridges = [BridgeErrors() for _ in range(NUM_PORTS)]
        self.outstanding = {}
        self.events = {}
        self.spares = {}
        self.extras = {}
        self.forwarded = []
        self.local_seq = 0
        self.requesters = {}
        self.keys = {}
        self.recent = []

    def core_reset(self):
        now = self._now()
        pending = self.switch.pending
        for cycle, port, name, expect in self.recent:
            waiting = expect is not None and any(expect is other for other in pending[expect.egress])
            if waiting or (now is not None and now - cycle <= COUNT_SLACK):
                self.bridges[port].unsure[name] += 1
        self.recent = []
        for bridge in self.bridges:
            bridge.reset()
        self.outstanding = {}
        self.spares = {}

    def _now(self):
        flush = self.switch.flush
        return flush._now() if flush is not None else None

    def _counted(self, port, name, outcome):
        """Keep each count with its cycle and UR completion until it can no longer be undone."""
        now = self._now()
        expect = outcome.expect if outcome is not None and outcome.action == "ur" else None
        self.recent = [entry for entry in self.recent
                       if now is None or now - entry[0] <= COUNT_SLACK
                       or (entry[3] is not None and any(entry[3] is other for other in
                                                        self.switch.pending[entry[3].egress]))]
        self.recent.append((now, port, name, expect))

    def _ingress_doubt(self, port, name):
        """Unsupported counts of the ingress that a TLP routed by a doubtful snapshot may add."""
        flush = self.switch.flush
        return flush.unsure_ingress[port] if name == "unsupported" and flush is not None else 0

    def counter_range(self, port, name):
        """Lowest and highest count the core may show for a bridge."""
        bridge = self.bridges[port]
        count = bridge.counters[name]
        return max(count - bridge.unsure[name], 0), min(count + self._ingress_doubt(port, name), CNT_MAX)

    def maybe(self, port, event):
        """An error the core may or may not see, for a TLP whose routing snapshot is in doubt.

        Its message becomes a spare and its status bits are left open.
        """
        bridge = self.bridges[port]
        serr = bool(self.switch.bridges[port].command & CMD_SERR)
        enables = bridge.dev_ctl
        if event == "cpl_drop":
            bits, code, send = DEV_COR, ERR_COR, enables & DEV_COR
        elif event == "ur_np":
            bits, code, send = DEV_UR | DEV_COR, ERR_COR, enables & DEV_UR and enables & DEV_COR
        else:
            bits, code, send = DEV_UR | DEV_NONFATAL, ERR_NONFATAL, enables & DEV_UR and (enables & DEV_NONFATAL or serr)
        bridge.unknown_dev_status |= bits & ~bridge.dev_status
        if not send:
            return
        key = (port, code)
        self.spares[key] = self.spares.get(key, 0) + 1
        if code != ERR_COR and serr:
            bridge.unknown_status |= ST_SYSTEM & ~bridge.status

    # -------------------------------------------------------------------------
    # Decisions of the switch model
    # -------------------------------------------------------------------------
    def observe(self, port, tlp, outcome):
        """One received TLP and the switch model's decision on it."""
        hdr = decode(tlp)
        reason = outcome.reason.split(":", 1)[0]
        if outcome.action == "drop":
            event = {"malformed": "malformed", "overflow": "overflow", "ur_posted": "ur_posted",
                     "cpl_dropped": "cpl_drop"}.get(reason)
            if event is not None:
                self.event(port, event)
                self._counted(port, "malformed" if event in ("malformed", "overflow") else "unsupported", outcome)
        elif outcome.action == "ur":
            self.event(port, "ur_np")
            self._counted(port, "unsupported", outcome)
        elif outcome.action == "forward" and hdr.ep:
            self.event(port, "poisoned_cpl" if hdr.cls == CLS_CPL else "poisoned")
        elif outcome.action == "local" and hdr.kind in ("cfg0", "cfg1") and outcome.expect is not None:
            self.config_access(hdr, outcome.expect)

    def event(self, port, event):
        bridge = self.bridges[port]
        command = self.switch.bridges[port].command
        serr = bool(command & CMD_SERR)
        enables = bridge.dev_ctl

        if event in ("malformed", "overflow"):
            bridge.count("malformed")
            bridge.dev_status |= DEV_FATAL
            if enables & DEV_FATAL or serr:
                self._send(port, ERR_FATAL, serr)
        elif event == "ur_posted":
            bridge.count("unsupported")
            bridge.dev_status |= DEV_UR | DEV_NONFATAL
            if enables & DEV_UR and (enables & DEV_NONFATAL or serr):
                self._send(port, ERR_NONFATAL, serr)
        elif event == "ur_np":
            bridge.count("unsupported")
            bridge.dev_status |= DEV_UR | DEV_COR
            if enables & DEV_UR and enables & DEV_COR:
                self._send(port, ERR_COR, serr)
        elif event == "cpl_drop":
            bridge.count("unsupported")
            bridge.dev_status |= DEV_COR
            if enables & DEV_COR:
                self._send(port, ERR_COR, serr)
        elif event in ("poisoned", "poisoned_cpl"):
            if port == UPSTREAM:
                respond = bool(command & CMD_PARITY)
                bits = ST_DET_PARITY | (ST_MASTER_PARITY if event == "poisoned_cpl" and respond else 0)
                bridge.status |= bits
            else:
                respond = bool(bridge.bridge_ctl & BC_PARITY)
                bits = ST_DET_PARITY | (ST_MASTER_PARITY if event == "poisoned_cpl" and respond else 0)
                bridge.sec_status |= bits
        else:
            raise ValueError(f"unknown error event {event}")

    def requester(self, port):
        if port == UPSTREAM:
            return PcieId(self.switch.captured_bus, 0, 0)
        return PcieId(self.switch.bridges[UPSTREAM].sec_bus, port - 1, 0)

    def _send(self, port, code, serr):
        key = (port, code)
        self.events[key] = self.events.get(key, 0) + 1
        if code != ERR_COR and serr:
            self.bridges[port].status |= ST_SYSTEM

        expect = self.outstanding.get(key)
        if expect is not None and any(other is expect for other in self.switch.pending[UPSTREAM]):
            self.spares[key] = self.spares.get(key, 0) + 1
            return
        requester = self.requester(port)
        self.requesters[int(requester)] = port
        data = err_message(code, requester)
        self.local_seq += 1
        expect = self.switch._add(UPSTREAM, f"local{self.local_seq}", 0, CLS_P, False, data, None, "errmsg",
                                  NO_CREDIT, data)
        self.outstanding[key] = expect
        self.keys[expect.number] = key

    # -------------------------------------------------------------------------
    # ERR_ messages received on ports 1 to 4
    # -------------------------------------------------------------------------
    def received(self, port, code):
        """Received System Error, and whether the message is forwarded upstream."""
        own = self.bridges[port]
        up = self.bridges[UPSTREAM]
        own_cmd = self.switch.bridges[port].command
        up_cmd = self.switch.bridges[UPSTREAM].command
        if code != ERR_COR:
            own.sec_status |= ST_SYSTEM

        if not self.switch.link[UPSTREAM]:
            return False, "link of port 0 down"
        if not (own.bridge_ctl & BC_SERR and up.bridge_ctl & BC_SERR):
            return False, "Bridge Control SERR# Enable off"
        if code != ERR_COR and not (own_cmd & CMD_SERR and up_cmd & CMD_SERR):
            return False, "Command SERR# Enable off"
        if code != ERR_COR:
            for bridge in (own, up):
                if self.FORWARD_SIGNALS is None:
                    bridge.unknown_status |= ST_SYSTEM
                elif self.FORWARD_SIGNALS:
                    bridge.status |= ST_SYSTEM
        self.forwarded.append((port, code))
        return True, ""

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def config_access(self, hdr, expect):
        """A configuration request served by a bridge: apply a write, or add the error bits to a read."""
        index = 0 if hdr.kind == "cfg0" else hdr.device + 1
        if hdr.has_data:
            self.write(index, hdr.register, int.from_bytes(hdr.payload[:4], "little"), hdr.first_be)
            return
        value = int.from_bytes(expect.data[12:16], "little")
        mask = int.from_bytes(expect.care[12:16], "little")
        value, mask = self.read(index, hdr.register, value, mask)
        expect.data = expect.data[:12] + struct.pack("<L", value)
        expect.care = expect.care[:12] + struct.pack("<L", mask)

    def write(self, index, register, value, first_be):
        bridge = self.bridges[index]
        lanes = bytes_mask(first_be)
        value &= lanes
        upper = value >> 16
        if register == REG_CMD_STATUS:
            bridge.status &= ~upper
            bridge.unknown_status &= ~upper
        elif register == REG_IO_SECSTATUS:
            bridge.sec_status &= ~upper
            bridge.unknown_sec_status &= ~upper
        elif register == REG_BRIDGE_CTL:
            writable = (BC_PARITY | BC_SERR) << 16 & lanes
            bridge.bridge_ctl = ((bridge.bridge_ctl << 16 & ~writable) | (value & writable)) >> 16
        elif register == REG_DEV_CTL:
            writable = DEV_ENABLES & lanes
            bridge.dev_ctl = (bridge.dev_ctl & ~writable) | (value & writable)
            bridge.dev_status &= ~upper
            bridge.unknown_dev_status &= ~upper

    def read(self, index, register, value, mask):
        """Add the error bits to a predicted read value and mask."""
        bridge = self.bridges[index]
        if register == REG_CMD_STATUS:
            known = (ST_ERROR_BITS & ~bridge.unknown_status) << 16
            return (value & ~known) | (bridge.status << 16 & known), mask | known
        if register == REG_IO_SECSTATUS:
            known = (ST_ERROR_BITS & ~bridge.unknown_sec_status) << 16
            return (value & ~known) | (bridge.sec_status << 16 & known), mask | known
        if register == REG_BRIDGE_CTL:
            known = (BC_PARITY | BC_SERR) << 16
            return (value & ~known) | (bridge.bridge_ctl << 16), mask | known
        if register == REG_DEV_CTL:
            known = (0xFFFF_0000 & ~(bridge.unknown_dev_status << 16)) | DEV_ENABLES
            return (value & ~known) | (bridge.dev_status << 16 & known) | bridge.dev_ctl, mask | known
        if register in (REG_CNT_MALFORM, REG_CNT_UNSUPP):
            name = "malformed" if register == REG_CNT_MALFORM else "unsupported"
            doubt = bridge.unsure[name] or self._ingress_doubt(index, name)
            return bridge.counters[name], 0xFFFF_0000 if doubt else 0xFFFF_FFFF
        return value, mask

    # -------------------------------------------------------------------------
    # Messages seen
    # -------------------------------------------------------------------------
    def message_key(self, tlp):
        """(bridge, code) of a switch ERR_ message, or None."""
        hdr = decode(tlp)
        if hdr.kind != "msg" or hdr.msg_route != MSG_RT_RC or hdr.msg_code not in ERR_CODES:
            return None
        port = self.requesters.get(hdr.requester_id)
        if port is None or err_message(hdr.msg_code, hdr.requester_id) != bytes(tlp):
            return None
        return port, hdr.msg_code

    def take_spare(self, tlp):
        key = self.message_key(tlp)
        if key is None or self.spares.get(key, 0) == 0:
            return False
        self.spares[key] -= 1
        self.extras[key] = self.extras.get(key, 0) + 1
        return True

    def sent(self, port, code):
        """Messages of one bridge and severity transmitted so far."""
        key = (port, code)
        departed = [expect for expect in self.switch.departed[UPSTREAM]
                    if expect.kind == "errmsg" and self.keys.get(expect.number) == key]
        return len(departed) + self.extras.get(key, 0)

    def raised(self, port, code):
        """Errors of one bridge and severity that asked for a message."""
        return self.events.get((port, code), 0)

    def describe(self):
        parts = []
        for (port, code), count in sorted(self.events.items()):
            parts.append(f"bridge {port} {ERR_NAMES[code]}: {count} raised, {self.sent(port, code)} sent")
        return "; ".join(parts) or "no ERR_ message raised"


# -----------------------------------------------------------------------------
# Scoreboard that takes the message of a spare error
# -----------------------------------------------------------------------------
class ErrorScoreboard(Scoreboard):
    def tx(self, port, tlp):
        tlp = bytes(tlp)
        if port == UPSTREAM and not any(expect.matches(tlp) for expect in self.model.pending[port]):
            if self.model.errors.take_spare(tlp):
                self.seen[port] += 1
                if self.log is not None:
                    self.log.debug(f"scoreboard port {port}: spare error message {summary(tlp)}")
                return None
        return super().tx(port, tlp)
