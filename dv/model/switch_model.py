# =============================================================================
# switch_model.py : transaction-level model of the switch
# =============================================================================

import itertools
import struct
from dataclasses import dataclass

from cocotbext.pcie.core.tlp import Tlp, TlpType, CplStatus
from cocotbext.pcie.core.utils import PcieId

from .bridge_regs import BridgeRegs
from .broadcast import BroadcastModel
from .flush import FlushModel
from .tlp_fields import (
    CLS_P, CLS_NP, CLS_CPL, CLS_NAMES, HDR_MOD, DATA_MOD,
    MSG_RT_RC, MSG_RT_ADDR, MSG_RT_ID, MSG_RT_LOCAL,
    MSG_PM_PME, MSG_VENDOR_TYPE1,
    decode, summary,
)
from .errors import ERR_CODES, ErrorModel
from .hotplug import PortServices


# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
NUM_PORTS   = 5
UPSTREAM    = 0
MPS_BYTES   = 512

# Initial advertisement per port and class, (header, data)
INIT_CREDITS = {
    0: {CLS_P: (29, 464), CLS_NP: (4, 2), CLS_CPL: (17, 544)},
    **{port: {CLS_P: (1, 32), CLS_NP: (4, 2), CLS_CPL: (1, 32)} for port in range(1, NUM_PORTS)},
}
GROWTH_STEP = (1, 32)
CAP_CELLS   = {0: 300, 1: 160, 2: 160, 3: 160, 4: 160}

COUNTER_REASONS = (
    "malformed", "overflow", "ur_np", "ur_posted", "cpl_dropped", "vendor_local", "poisoned",
)


def reserved_cells(hdr, data):
    return hdr + (data + min(hdr, data)) // 2


# -----------------------------------------------------------------------------
# Expected TLP and decision
# -----------------------------------------------------------------------------
@dataclass
class Expect:
    number:  int
    egress:  int
    source:  int
    seq:     int
    cls:     int
    ro:      bool
    data:    bytes
    care:    bytes
    kind:    str
    credit:  tuple
    request: str = ""
    others:  tuple = ()

    def matches(self, tlp):
        return any(self._matches(tlp, data) for data in (self.data,) + self.others)

    def _matches(self, tlp, data):
        if len(tlp) != len(data):
            return False
        if self.care is None or tlp == data:
            return tlp == data
        return all((a ^ b) & m == 0 for a, b, m in zip(tlp, data, self.care))

    def describe(self):
        return (f"#{self.number} {self.kind} {CLS_NAMES[self.cls]} from port {self.source} "
                f"(seq {self.seq}) to port {self.egress}: {summary(self.data)}")


@dataclass
class Outcome:
    action: str
    egress: int = None
    reason: str = ""
    expect: Expect = None


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class SwitchModel:
    # Peer-to-peer forwarding also needs the target bridge's Memory or I/O
    # Space Enable, as a PCI-to-PCI bridge would; set False to drop that term.
    PEER_NEEDS_SPACE_EN = True

    def __init__(self, log=None):
        self.log = log
        self.counters = {}
        self.flush = None
        self.services = None
        self.reset()

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------
    def reset(self):
        self.bridges = [BridgeRegs(port) for port in range(NUM_PORTS)]
        self.captured_bus = 0
        self.link = [True] * NUM_PORTS
        self.pending = [[] for _ in range(NUM_PORTS)]
        self.departed = [[] for _ in range(NUM_PORTS)]
        self.rx_seq = [0] * NUM_PORTS
        self.numbers = itertools.count()
        self.consumed = [[[0, 0] for _ in range(3)] for _ in range(NUM_PORTS)]
        self.outstanding = [[[0, 0] for _ in range(3)] for _ in range(NUM_PORTS)]
        self.unclassified = [[] for _ in range(NUM_PORTS)]
        self.limits = [[None] * 3 for _ in range(NUM_PORTS)]
        self.nonposted = {}
        self.errors = ErrorModel(self)
        self.broadcast = BroadcastModel(self)
        self.history = []
        self.counters = {reason: [0] * NUM_PORTS for reason in COUNTER_REASONS}
        if self.flush is None:
            self.flush = FlushModel(self)
        self.flush.reset()
        if self.services is None:
            self.services = PortServices(self)
        self.services.reset()

    def link_down(self, port):
        self.link[port] = False
        self.bridges[port].link_up = False
        self.consumed[port] = [[0, 0] for _ in range(3)]
        self.unclassified[port] = []
        self.limits[port] = [None] * 3
        self.broadcast.link_down(port)
        self.flush.link_down(port)
        self.services.link_down(port)

    def link_up(self, port):
        self.bridges[port].link_up = True
        self.link[port] = True
        self.flush.link_up(port)
        self.services.link_up(port)

    def set_credit_limit(self, port, cls, hdr, data):
        """Advertised limit of a class, used to predict receiver overflow."""
        self.limits[port][cls] = (hdr % HDR_MOD, data % DATA_MOD)

    def bridges_core_reset(self):
        """Configuration state after the upstream link-down reset: sticky fields stay."""
        for bridge in self.bridges:
            bridge.core_reset()
        self.captured_bus = 0
        self.services.reset()

    def _info(self, text):
        if self.log is not None:
            self.log.debug(text)

    # -------------------------------------------------------------------------
    # Receive
    # -------------------------------------------------------------------------
    def rx(self, port, tlp):
        """Predict the outcome of one TLP received whole on a port."""
        tlp = bytes(tlp)
        assert len(tlp) % 4 == 0, f"port {port}: TLP of {len(tlp)} bytes is not whole dwords"
        if self.flush.discarding(port):
            return self._log(port, tlp, Outcome("drop", reason="core reset"))
        hdr = decode(tlp)
        seq = self.rx_seq[port]
        self.rx_seq[port] += 1

        # Credit check against the advertisement
        need = (1, hdr.data_credits)
        if hdr.cls is not None and self._overflows(port, hdr.cls, need):
            self.counters["overflow"][port] += 1
            return self._log(port, tlp, Outcome("drop", reason="overflow"))
        if hdr.cls is None:
            self.unclassified[port].append(hdr.data_credits)
        else:
            self._consume(port, hdr.cls, need)

        # Malformed
        fault = self._malformed(hdr, tlp, self.bridges[port].mps_bytes)
        if fault:
            self.counters["malformed"][port] += 1
            if hdr.cls is not None:
                self._release((port, hdr.cls) + need)
            return self._log(port, tlp, Outcome("drop", reason="malformed: " + fault))

        credit = (port, hdr.cls) + need
        if hdr.ep:
            self.counters["poisoned"][port] += 1
        outcome = self._route_snapshot(port, hdr, tlp, seq, credit)
        return self._log(port, tlp, outcome)

    def _route_snapshot(self, port, hdr, tlp, seq, credit):
        """Route with the link states of the TLP's snapshot, then flush it if its port fell since."""
        real = self.link
        self.link, unsure = self.flush.view(port)
        try:
            outcome = self._route(port, hdr, tlp, seq, credit)
        finally:
            self.link = real
        outcome = self.flush.routed(port, outcome, real, unsure)
        self.broadcast.routed(port, outcome, real, unsure)
        return outcome

    def _log(self, port, tlp, outcome):
        self.history.append((port, outcome))
        self._error_events(port, tlp, outcome)
        text = f"model rx port {port}: {summary(tlp)} -> {outcome.action}"
        if outcome.egress is not None:
            text += f" port {outcome.egress}"
        if outcome.reason:
            text += f" ({outcome.reason})"
        self._info(text)
        return outcome

    # -------------------------------------------------------------------------
    # Credits
    # -------------------------------------------------------------------------
    def _overflows(self, port, cls, need):
        limit = self.limits[port][cls]
        if limit is None:
            return False
        used = self.consumed[port][cls]
        avail_hdr = (limit[0] - used[0]) % HDR_MOD
        avail_data = (limit[1] - used[1]) % DATA_MOD
        return avail_hdr < need[0] or avail_data < need[1]

    def _consume(self, port, cls, need):
        used = self.consumed[port][cls]
        used[0] = (used[0] + need[0]) % HDR_MOD
        used[1] = (used[1] + need[1]) % DATA_MOD
        held = self.outstanding[port][cls]
        held[0] += need[0]
        held[1] += need[1]

    def _release(self, credit):
        port, cls, hdr, data = credit
        held = self.outstanding[port][cls]
        held[0] -= hdr
        held[1] -= data
        assert held[0] >= 0 and held[1] >= 0, f"port {port} {CLS_NAMES[cls]}: credits released twice"

        # Returned credits raise the advertised limit at once
        limit = self.limits[port][cls]
        if limit is not None:
            self.limits[port][cls] = ((limit[0] + hdr) % HDR_MOD, (limit[1] + data) % DATA_MOD)

    def depart(self, expect):
        """An expected TLP has left the switch, its credits go home."""
        self.pending[expect.egress].remove(expect)
        self.departed[expect.egress].append(expect)
        self._release(expect.credit)
        self.nonposted.pop(expect.number, None)
        self.flush.departed(expect)

    def check_credits(self, port, limits):
        """Compare quiescent advertised limits with the initial windows plus growth.

        limits maps each class to the (header, data) limits presented by the
        core. Returns a list of problems, empty when every credit came home.
        """
        problems = []
        for cls in range(3):
            held = self.outstanding[port][cls]
            if held != [0, 0]:
                problems.append(f"port {port} {CLS_NAMES[cls]}: {held} credits still held by queued TLPs")
        if problems:
            return problems

        residual = {}
        for cls in range(3):
            limit_hdr, limit_data = limits[cls]
            used = self.consumed[port][cls]
            residual[cls] = ((limit_hdr - used[0]) % HDR_MOD, (limit_data - used[1]) % DATA_MOD)

        # A TLP of a reserved encoding has no class, so the core may charge it
        # to any class or to none, and every assignment is tried.
        # Past a handful of them only the header count is checked.
        extras = self.unclassified[port]
        if len(extras) <= 6:
            choices = [[None] + [(cls, data) for cls in range(3) for data in (0, credits)] for credits in extras]
            trials = []
            for assignment in itertools.product(*choices):
                trial = dict(residual)
                for cls, data in filter(None, assignment):
                    trial[cls] = ((trial[cls][0] - 1) % HDR_MOD, (trial[cls][1] - data) % DATA_MOD)
                trials.append(trial)
        else:
            trials = []
            for to_p in range(len(extras) + 1):
                for to_np in range(len(extras) + 1 - to_p):
                    for to_cpl in range(len(extras) + 1 - to_p - to_np):
                        counts = (to_p, to_np, to_cpl)
                        trials.append({cls: ((residual[cls][0] - counts[cls]) % HDR_MOD, None) for cls in range(3)})
        for trial in trials:
            if not [p for cls in range(3) for p in self._window_problems(port, cls, trial[cls])]:
                return []
        for cls in range(3):
            problems += self._window_problems(port, cls, residual[cls])
        if extras and not problems:
            problems.append(f"port {port}: reserved-encoding TLPs left an inconsistent balance")
        return problems

    def _window_problems(self, port, cls, window):
        init_hdr, init_data = INIT_CREDITS[port][cls]
        hdr, data = window
        name = f"port {port} {CLS_NAMES[cls]}"
        if data is None:
            data = init_data + GROWTH_STEP[1] * max(hdr - init_hdr, 0)
            window = (hdr, data)
        if cls == CLS_NP:
            if window != (init_hdr, init_data):
                return [f"{name}: window {window}, expected the initial {(init_hdr, init_data)}"]
            return []
        steps = hdr - init_hdr
        if steps < 0:
            return [f"{name}: window {window} below the initial {(init_hdr, init_data)} (credit leak)"]
        if (init_data + GROWTH_STEP[1] * steps) % DATA_MOD != data:
            return [f"{name}: window {window} is not the initial {(init_hdr, init_data)} plus {steps} growth steps"]
        if steps and reserved_cells(hdr, init_data + GROWTH_STEP[1] * steps) > CAP_CELLS[port]:
            return [f"{name}: window {window} beyond the cap of {CAP_CELLS[port]} cells"]
        return []

    # -------------------------------------------------------------------------
    # Malformed rules
    # -------------------------------------------------------------------------
    def _malformed(self, hdr, tlp, mps=MPS_BYTES):
        if hdr.kind == "prefix":
            return "TLP prefix"
        if hdr.kind == "reserved":
            return f"reserved Fmt/Type {hdr.fmt:03b}/{hdr.type:05b}"
        received = len(tlp) // 4
        if received != hdr.expected_dw:
            return f"{received} dwords received, header implies {hdr.expected_dw}"
        if hdr.has_data and hdr.length * 4 > mps:
            return f"payload of {hdr.length * 4} bytes above Max_Payload_Size of {mps}"
        if hdr.kind in ("mem", "memlk", "atomic") and (hdr.address & 0xFFF) + hdr.length * 4 > 0x1000:
            return "crosses a 4 KB boundary"
        if hdr.kind in ("cfg0", "cfg1", "io"):
            if hdr.length_field != 1:
                return "configuration or I/O Length other than 1"
            if hdr.last_be != 0:
                return "configuration or I/O Last DW BE not zero"
            if hdr.tc != 0:
                return "configuration or I/O TC not zero"
        if hdr.kind in ("mem", "memlk"):
            if hdr.length == 1 and hdr.last_be != 0:
                return "Length 1 with a Last DW BE"
            if hdr.length > 1 and (hdr.first_be == 0 or hdr.last_be == 0):
                return "Length above 1 with a zero byte enable"
        return ""

    # -------------------------------------------------------------------------
    # Routing
    # -------------------------------------------------------------------------
    def _route(self, port, hdr, tlp, seq, credit):
        if hdr.kind in ("mem", "memlk", "atomic"):
            egress, why = self._route_address(port, hdr.address, io=False)
            return self._request(port, hdr, tlp, seq, credit, egress, why)
        if hdr.kind == "io":
            egress, why = self._route_address(port, hdr.address & 0xFFFFFFFF, io=True)
            return self._request(port, hdr, tlp, seq, credit, egress, why)
        if hdr.kind in ("cfg0", "cfg1"):
            return self._route_config(port, hdr, tlp, seq, credit)
        if hdr.kind == "cpl":
            egress, why = self._route_id(port, hdr.bus)
            if egress is None:
                return self._drop(port, credit, "cpl_dropped", why)
            if not self.link[egress]:
                return self._drop(port, credit, "cpl_dropped", f"link of port {egress} down")
            return self._forward(port, hdr, tlp, seq, credit, egress)
        return self._route_message(port, hdr, tlp, seq, credit)

    def _claims(self, bridge, address, io):
        return bridge.in_io_window(address) if io else bridge.in_memory_windows(address)

    def _space_en(self, bridge, io):
        return bridge.io_en if io else bridge.mem_en

    def _route_address(self, port, address, io, enables=True):
        """Egress port of an address-routed TLP, or (None, reason)."""
        up = self.bridges[UPSTREAM]
        hits = [k for k in range(1, NUM_PORTS) if self._claims(self.bridges[k], address, io)]
        space = "I/O" if io else "memory"

        if port == UPSTREAM:
            if not hits:
                return None, f"{space} address {address:#x} in no downstream window"
            target = hits[0]
            if enables and not self._space_en(up, io):
                return None, f"upstream bridge {space} Space Enable off"
            if enables and not self._space_en(self.bridges[target], io):
                return None, f"bridge {target} {space} Space Enable off"
            return self._power_check(port, *self._link_check(target))

        if enables and not self.bridges[port].bus_master:
            return None, f"bridge {port} Bus Master Enable off"
        # The ingress bridge's own window is not compared; it lies inside the
        # upstream bridge's windows whenever software programs it sensibly
        hits = [k for k in hits if k != port]
        if hits:
            target = hits[0]
            if enables and self.PEER_NEEDS_SPACE_EN and not self._space_en(self.bridges[target], io):
                return None, f"bridge {target} {space} Space Enable off"
            return self._power_check(port, *self._link_check(target))
        if self._claims(up, address, io):
            return None, f"{space} address {address:#x} in the upstream bridge's window only"
        if enables and not up.bus_master:
            return None, "upstream bridge Bus Master Enable off"
        return self._power_check(port, UPSTREAM, "")

    def _link_check(self, egress):
        if not self.link[egress]:
            return None, f"link of port {egress} down"
        return egress, ""

    def _power_check(self, port, egress, why):
        """Address routes through a bridge in D3hot are unsupported."""
        if egress is None:
            return egress, why
        passed = {port, egress}
        if UPSTREAM in passed:
            passed.add(UPSTREAM)
        for index in sorted(passed):
            if self.bridges[index].d3hot:
                return None, f"bridge {index} in D3hot"
        return egress, why

    def _route_id(self, port, bus):
        up = self.bridges[UPSTREAM]
        egress = None
        for k in range(1, NUM_PORTS):
            if self.bridges[k].in_bus_range(bus):
                egress = k
                break
        if egress is None and not up.in_bus_range(bus):
            egress = UPSTREAM
        if egress is None:
            return None, f"bus {bus:#x} inside the switch but below no downstream bridge"
        if egress == port:
            return None, f"bus {bus:#x} routes back to the ingress port"
        return egress, ""

    def _route_config(self, port, hdr, tlp, seq, credit):
        if port != UPSTREAM:
            return self._unsupported(port, hdr, tlp, seq, credit, "configuration request on a downstream port")
        up = self.bridges[UPSTREAM]

        if hdr.kind == "cfg0":
            if hdr.function != 0:
                return self._unsupported(port, hdr, tlp, seq, credit, f"Type 0 to function {hdr.function}")
            return self._local_config(port, hdr, tlp, seq, credit, 0)

        # A bridge whose Secondary Bus Number is 0 claims no bus
        if up.sec_bus and hdr.bus == up.sec_bus:
            if hdr.device <= 3 and hdr.function == 0:
                return self._local_config(port, hdr, tlp, seq, credit, hdr.device + 1)
            return self._unsupported(port, hdr, tlp, seq, credit,
                                     f"internal bus device {hdr.device} function {hdr.function}")
        for k in range(1, NUM_PORTS):
            if self.bridges[k].sec_bus and hdr.bus == self.bridges[k].sec_bus:
                if hdr.device != 0:
                    return self._unsupported(port, hdr, tlp, seq, credit,
                                             f"device {hdr.device} on the secondary bus of bridge {k}")
                if not self.link[k]:
                    return self._unsupported(port, hdr, tlp, seq, credit, f"link of port {k} down")
                if self.bridges[k].d3hot:
                    return self._unsupported(port, hdr, tlp, seq, credit, f"bridge {k} in D3hot")
                converted = bytes([(tlp[0] & 0xE0) | 0x04]) + tlp[1:]
                return self._forward(port, hdr, converted, seq, credit, k, kind="type0")
        for k in range(1, NUM_PORTS):
            bridge = self.bridges[k]
            if bridge.sec_bus and bridge.sec_bus < hdr.bus <= bridge.sub_bus:
                if not self.link[k]:
                    return self._unsupported(port, hdr, tlp, seq, credit, f"link of port {k} down")
                if self.bridges[k].d3hot:
                    return self._unsupported(port, hdr, tlp, seq, credit, f"bridge {k} in D3hot")
                return self._forward(port, hdr, tlp, seq, credit, k)
        return self._unsupported(port, hdr, tlp, seq, credit, f"Type 1 to bus {hdr.bus:#x} below no bridge")

    def _route_message(self, port, hdr, tlp, seq, credit):
        route = hdr.msg_route
        intx = self.services.route(port, hdr)
        if intx is not None:
            self._release(credit)
            return Outcome("drop", reason=intx)
        if route == MSG_RT_RC and port != UPSTREAM and hdr.msg_code in ERR_CODES and not hdr.has_data:
            return self._error_message(port, hdr, tlp, seq, credit)
        if route == MSG_RT_RC and port != UPSTREAM and hdr.msg_code != MSG_PM_PME:
            return self._forward(port, hdr, tlp, seq, credit, UPSTREAM)
        if route == MSG_RT_ADDR:
            egress, why = self._route_address(port, hdr.address, io=False, enables=False)
            if egress is not None:
                return self._forward(port, hdr, tlp, seq, credit, egress)
            return self._drop(port, credit, "ur_posted", why)
        if route == MSG_RT_ID:
            egress, why = self._route_id(port, hdr.bus)
            if egress is not None and not self.link[egress]:
                egress, why = None, f"link of port {egress} down"
            if egress is not None:
                return self._forward(port, hdr, tlp, seq, credit, egress)
            return self._drop(port, credit, "ur_posted", why)
        if route == MSG_RT_LOCAL and hdr.msg_code == MSG_VENDOR_TYPE1:
            return self._drop(port, credit, "vendor_local", "vendor-defined Type 1 terminated")
        served = self.broadcast.route_message(port, hdr, tlp, seq, credit)
        if served is not None:
            return served
        return self._drop(port, credit, "ur_posted", f"message route {route:03b} code {hdr.msg_code:#x} not served")

    # -------------------------------------------------------------------------
    # Outcomes
    # -------------------------------------------------------------------------
    def _add(self, egress, source, seq, cls, ro, data, care, kind, credit, request):
        expect = Expect(next(self.numbers), egress, source, seq, cls, ro, bytes(data),
                        bytes(care) if care is not None else None, kind, credit, summary(request))
        self.pending[egress].append(expect)
        if cls == CLS_NP or kind in ("ur", "config"):
            self.nonposted[expect.number] = expect
        return expect

    def _forward(self, port, hdr, tlp, seq, credit, egress, kind="forward"):
        expect = self._add(egress, port, seq, hdr.cls, hdr.cls == CLS_CPL and hdr.ro,
                           tlp, None, kind, credit, tlp)
        return Outcome("forward", egress, "Type 1 converted to Type 0" if kind == "type0" else "", expect)

    def _request(self, port, hdr, tlp, seq, credit, egress, why):
        if egress is None:
            return self._unsupported(port, hdr, tlp, seq, credit, why)
        return self._forward(port, hdr, tlp, seq, credit, egress)

    def _drop(self, port, credit, counter, why):
        self.counters[counter][port] += 1
        self._release(credit)
        return Outcome("drop", reason=f"{counter}: {why}")

    def _unsupported(self, port, hdr, tlp, seq, credit, why):
        if hdr.cls != CLS_NP:
            return self._drop(port, credit, "ur_posted", why)
        self.counters["ur_np"][port] += 1
        cpl = self._completion(hdr, self._completer(port), CplStatus.UR)
        data = bytes(cpl.pack())
        expect = self._add(port, port, seq, CLS_CPL, hdr.ro, data, None, "ur", credit, tlp)
        return Outcome("ur", port, why, expect)

    def _completer(self, port):
        if port == UPSTREAM:
            return PcieId(self.captured_bus, 0, 0)
        return PcieId(self.bridges[UPSTREAM].sec_bus, port - 1, 0)

    @staticmethod
    def _completion(hdr, completer, status, data=None):
        cpl = Tlp()
        cpl.fmt_type = TlpType.CPL if data is None else TlpType.CPL_DATA
        cpl.requester_id = PcieId.from_int(hdr.requester_id)
        cpl.completer_id = completer
        cpl.status = status
        cpl.attr = hdr.attr
        cpl.tag = hdr.tag
        cpl.tc = hdr.tc
        if data is not None:
            cpl.set_data(data)
            cpl.byte_count = 4
        return cpl

    def _local_config(self, port, hdr, tlp, seq, credit, index):
        bridge = self.bridges[index]
        if index == 0 and hdr.has_data:
            self.captured_bus = hdr.bus
        completer = self._completer(UPSTREAM) if index == 0 else \
            PcieId(self.bridges[UPSTREAM].sec_bus, index - 1, 0)

        bus = self.bridges[UPSTREAM].sec_bus
        if hdr.has_data:
            bridge.write(hdr.register, int.from_bytes(hdr.payload[:4], "little"), hdr.first_be)
            cpl = self._completion(hdr, completer, CplStatus.SC)
            care = None
        else:
            value, mask = self.flush.register(index, hdr.register) or bridge.read(hdr.register)
            cpl = self._completion(hdr, completer, CplStatus.SC, struct.pack("<L", value))
            care = b"\xff" * 12 + struct.pack("<L", mask)
        expect = self._add(port, port, seq, CLS_CPL, hdr.ro, bytes(cpl.pack()), care, "config", credit, tlp)
        if bus != self.bridges[UPSTREAM].sec_bus:
            self.services.bus_written(bus, expect)
        return Outcome("local", port, f"bridge {index} register {hdr.register:#x}", expect)

    # -------------------------------------------------------------------------
    # Error reporting
    # -------------------------------------------------------------------------
    def _error_events(self, port, tlp, outcome):
        self.errors.observe(port, tlp, outcome)
        self.services.observe(port, tlp, outcome)

    def _error_message(self, port, hdr, tlp, seq, credit):
        """ERR_ message from a downstream port, forwarded under the SERR# enables."""
        forward, why = self.errors.received(port, hdr.msg_code)
        if forward:
            return self._forward(port, hdr, tlp, seq, credit, UPSTREAM)
        self._release(credit)
        return Outcome("drop", reason=f"err_discarded: {why}")

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def pending_count(self):
        return sum(len(queue) for queue in self.pending)

    def quiescent(self):
        return self.pending_count() == 0 and self.services.quiescent()
