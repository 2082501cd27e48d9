# =============================================================================
# flush.py : link-down flush and core reset in the model
# =============================================================================

from cocotbext.pcie.core.tlp import CplStatus
from cocotbext.pcie.core.utils import PcieId

from .tlp_fields import CLS_NP, CLS_CPL, decode

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
NUM_PORTS      = 5
UPSTREAM       = 0
REG_FLUSH_DROP = 0x110 >> 2
REG_FLUSH_UR   = 0x114 >> 2
COUNTER_MAX    = 0xFFFF

# The interface specification places the routing snapshot at the header
# without naming its cycle, so a link that falls this close to a header may be
# seen either way. Such a TLP is accepted as flushed or as unsupported.
SNAPSHOT_BEFORE = 1                              # cycles before the header beat
SNAPSHOT_AFTER  = 4                              # cycles after it


class FlushModel:
    """Flush of a downstream port at link-down, and the core reset at upstream link-down.

    The model flushes a port the moment its link falls. Every TLP held for the
    port leaves no egress: posted TLPs and completions are dropped and counted,
    and each request is answered by one UR completion from the port's bridge,
    sent to the requester's port behind the posted TLPs received earlier from
    the flushed port.
    """

    def __init__(self, model):
        self.model = model
        self.clock = None
        self.header_cycle = [None] * NUM_PORTS
        self.reset()

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------
    def reset(self):
        """Block reset: every count, sticky ones included."""
        counters = self.model.counters
        counters["flush_drop"] = [0] * NUM_PORTS
        counters["flush_ur"] = [0] * NUM_PORTS
        self.unsure_drop = [0] * NUM_PORTS
        self.unsure_ur = [0] * NUM_PORTS
        self.unsure_ingress = [0] * NUM_PORTS
        self.transitions = [[] for _ in range(NUM_PORTS)]
        self.state = [True] * NUM_PORTS
        self.discard_rx = set()
        self.discard_queued = set()
        self.flushed = [[] for _ in range(NUM_PORTS)]
        self.alternatives = {}
        self.core_resets = 0

    def attach(self, env):
        """Take the cycle count and the header cycle of every received TLP from the testbench."""
        self.clock = lambda: env.cycle
        for agent in env.ports:
            self._watch_headers(agent.source)

    def _watch_headers(self, source):
        original = source.sample
        port = source.port

        def sample(cycle):
            if source.offering and source.beat == 0 and source.ready.read():
                self.header_cycle[port] = cycle
            original(cycle)
        source.sample = sample

    def _now(self):
        return self.clock() if self.clock is not None else None

    # -------------------------------------------------------------------------
    # Link events
    # -------------------------------------------------------------------------
    def _record(self, port, up):
        now = self._now()
        if now is not None and self.state[port] != up:
            self.transitions[port].append((now, up))
        self.state[port] = up
        return now

    def link_down(self, port):
        self._record(port, False)
        if port == UPSTREAM:
            self._core_reset()
            return
        if port in self.discard_queued:
            self.discard_queued.discard(port)
            self._discard(port)
            return
        now = self._now()
        for expect in list(self.model.pending[port]):
            if expect not in self.model.pending[port]:
                continue
            header = getattr(expect, "header", None)
            unsure = now is not None and header is not None and header >= now - SNAPSHOT_AFTER
            self._flush_one(port, expect, unsure=unsure)

    def link_up(self, port):
        now = self._record(port, True)
        self.discard_rx.discard(port)
        if port == UPSTREAM:
            return

        # The new link may only start once every credit of the old one is home
        held = [self.model.outstanding[port][cls] for cls in range(3)]
        if any(hdr or data for hdr, data in held):
            raise AssertionError(f"port {port}: link came up in cycle {now} while TLPs received on the old "
                                 f"link still hold credits {held} (P, NP, CPL)")

    def _core_reset(self):
        """Upstream link-down: queued TLPs are discarded and configuration returns to reset values."""
        model = self.model
        self.core_resets += 1
        for port in range(NUM_PORTS):
            if port == UPSTREAM or not model.link[port]:
                self._discard(port)
            else:
                # The core drops this link through link_enable within a few
                # cycles, and a TLP may still end on it before then
                self.discard_queued.add(port)
        self.discard_rx = set(range(NUM_PORTS))
        model.bridges_core_reset()
        model.errors.core_reset()

    def _discard(self, port):
        model = self.model
        for expect in list(model.pending[port]):
            if expect not in model.pending[port]:
                continue
            model.pending[port].remove(expect)
            model.nonposted.pop(expect.number, None)
            other = self._forget_alternative(expect)
            if other is not None and other in model.pending[other.egress]:
                model.pending[other.egress].remove(other)
            source, cls, hdr, data = expect.credit
            held = model.outstanding[source][cls]
            held[0] -= hdr
            held[1] -= data

    def discarding(self, port):
        """True while the logic behind a port's receive stream is in reset."""
        return port in self.discard_rx

    # -------------------------------------------------------------------------
    # Routing snapshot
    # -------------------------------------------------------------------------
    def view(self, port):
        """Link state of every port as the routing snapshot of a TLP from port saw it.

        Returns the list of link states and the ports whose link fell so close
        to the header that either outcome is right.
        """
        real = list(self.model.link)
        header = self.header_cycle[port]
        now = self._now()
        if header is None or now is None:
            return real, set()
        seen = []
        unsure = set()
        for egress in range(NUM_PORTS):
            state = real[egress]
            for cycle, up in reversed(self.transitions[egress]):
                if cycle <= header:
                    break
                state = not up
            for cycle, up in self.transitions[egress]:
                if not up and header - SNAPSHOT_BEFORE <= cycle <= header + SNAPSHOT_AFTER:
                    unsure.add(egress)
                    state = True
            seen.append(state)
        return seen, unsure

    def routed(self, port, outcome, real, unsure):
        """Flush a TLP routed to a port whose link has fallen since its snapshot."""
        egress = outcome.expect.egress if outcome.expect is not None else None
        if outcome.expect is not None:
            outcome.expect.header = self.header_cycle[port] if self.clock is not None else None
        if outcome.expect is None or egress is None or egress == port or real[egress]:
            return outcome
        self._flush_one(egress, outcome.expect, unsure=egress in unsure)
        return outcome

    # -------------------------------------------------------------------------
    # Flush of one TLP
    # -------------------------------------------------------------------------
    def _flush_one(self, port, expect, unsure=False):
        model = self.model
        model.pending[port].remove(expect)
        self.flushed[port].append(expect)
        other = self._forget_alternative(expect)
        if other is not None and other in model.pending[other.egress]:
            model.pending[other.egress].remove(other)
        is_request = expect.cls == CLS_NP and expect.kind not in ("ur", "config")
        if is_request:
            self._answer(port, expect, unsure)
            return

        # Posted and completions, including a switch completion to this port
        if unsure:
            self.unsure_drop[port] += 1
            self.unsure_ingress[expect.source] += 1
            if expect.kind == "forward":
                model.errors.maybe(expect.source, "cpl_drop" if expect.cls == CLS_CPL else "ur_posted")
        else:
            model.counters["flush_drop"][port] += 1
        model._release(expect.credit)
        model.nonposted.pop(expect.number, None)

    def _answer(self, port, expect, unsure):
        model = self.model
        request = decode(expect.data)
        data = self._ur(request, PcieId(model.bridges[UPSTREAM].sec_bus, port - 1, 0))
        requester_port = expect.source
        model.nonposted.pop(expect.number, None)
        if unsure:
            self.unsure_ur[port] += 1
            self.unsure_ingress[requester_port] += 1
            model.errors.maybe(requester_port, "ur_np")
        else:
            model.counters["flush_ur"][port] += 1

        # A UR completion for a port that is itself down is flushed there
        if requester_port != UPSTREAM and not model.link[requester_port]:
            model.counters["flush_drop"][requester_port] += 1
            model._release(expect.credit)
            return

        # Ordered behind every posted TLP received earlier on the flushed port
        flush_ur = model._add(requester_port, port, model.rx_seq[port] - 0.5, CLS_CPL, False, data, None, "ur",
                              expect.credit, expect.data)
        if not unsure:
            return

        # Or, when the snapshot is in doubt, the ingress bridge's UR completion,
        # which is ordered as any UR completion of the ingress
        ingress = self._ur(request, model._completer(requester_port))
        ingress_ur = model._add(requester_port, requester_port, expect.seq, CLS_CPL, False, ingress, None, "ur",
                                expect.credit, expect.data)
        self.alternatives[flush_ur.number] = ingress_ur
        self.alternatives[ingress_ur.number] = flush_ur

    def _ur(self, request, completer):
        return bytes(self.model._completion(request, completer, CplStatus.UR).pack())

    def _forget_alternative(self, expect):
        other = self.alternatives.pop(expect.number, None)
        if other is None:
            return None
        self.alternatives.pop(other.number, None)
        self.model.nonposted.pop(other.number, None)
        return other

    def departed(self, expect):
        """One of two alternative completions has left, so the other is no longer expected."""
        other = self._forget_alternative(expect)
        if other is not None and other in self.model.pending[other.egress]:
            self.model.pending[other.egress].remove(other)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def register(self, index, register):
        """Predicted flush counter read as (value, mask), or None for other registers."""
        if register not in (REG_FLUSH_DROP, REG_FLUSH_UR):
            return None
        if index == UPSTREAM:
            return 0, 0xFFFF_FFFF
        name, unsure = ("flush_drop", self.unsure_drop) if register == REG_FLUSH_DROP else ("flush_ur", self.unsure_ur)
        value = min(self.model.counters[name][index], COUNTER_MAX)
        mask = 0xFFFF_0000 if unsure[index] else 0xFFFF_FFFF
        return value, mask

    def counter_range(self, name, port):
        """Lowest and highest count the core may show, with the TLPs in doubt."""
        low = self.model.counters[name][port]
        extra = (self.unsure_drop if name == "flush_drop" else self.unsure_ur)[port]
        return min(low, COUNTER_MAX), min(low + extra, COUNTER_MAX)
