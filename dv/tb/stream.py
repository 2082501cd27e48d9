# =============================================================================
# stream.py : TLP stream driver and monitor
# =============================================================================

import random
from collections import deque
from dataclasses import dataclass

# -----------------------------------------------------------------------------
# TLP classification
# -----------------------------------------------------------------------------
CLS_P   = 0
CLS_NP  = 1
CLS_CPL = 2

FRAMING_BYTES = 8


def tlp_class(first_byte: int) -> int | None:
    fmt = first_byte >> 5
    kind = first_byte & 0x1F
    if fmt & 0b100:
        return None
    if kind in (0b00000, 0b00001):
        return CLS_P if (fmt & 0b010) and kind == 0 else CLS_NP
    if kind in (0b00010, 0b00100, 0b00101, 0b01100, 0b01101, 0b01110):
        return CLS_NP
    if kind in (0b01010, 0b01011):
        return CLS_CPL
    if kind >> 3 == 0b10:
        return CLS_P
    return None


def data_credits(tlp: bytes) -> int:
    if not tlp[0] & 0x40:
        return 0
    length = ((tlp[2] & 0x03) << 8) | tlp[3]
    return ((length or 1024) + 3) // 4


def credit_need(tlp: bytes) -> tuple[int | None, int]:
    return tlp_class(tlp[0]), data_credits(tlp)


# -----------------------------------------------------------------------------
# Pins
# -----------------------------------------------------------------------------
class Pin:
    """Input pin written only when its value changes."""

    def __init__(self, handle):
        self.handle = handle
        self.last = None

    def set(self, value: int):
        if value != self.last:
            self.handle.value = value
            self.last = value


class Probe:
    """Output read straight from the simulator object."""

    # The binary string is converted here because cocotb's Logic and LogicArray
    # construction costs several times more per read, at thirty reads a cycle.
    def __init__(self, handle):
        self.handle = handle
        self._read = handle._handle.get_signal_val_binstr

    def read(self) -> int:
        return int(self._read(), 2)


# -----------------------------------------------------------------------------
# Receive stream driver (link layer to core)
# -----------------------------------------------------------------------------
@dataclass
class Offer:
    data:      bytes
    gate:      bool = True
    on_accept: object = None
    start:     int = -1
    accepted:  int = -1


class StreamSource:
    def __init__(self, dut, port: int, dwords: int, rate: float):
        prefix = f"p{port}_rx"
        self.port = port
        self.dwords = dwords
        self.beat_bytes = dwords * 4
        self.rate = rate
        self.valid = Pin(getattr(dut, f"i_{prefix}_valid"))
        self.data = Pin(getattr(dut, f"i_{prefix}_data"))
        self.dwen = Pin(getattr(dut, f"i_{prefix}_dwen"))
        self.sop = Pin(getattr(dut, f"i_{prefix}_sop"))
        self.eop = Pin(getattr(dut, f"i_{prefix}_eop"))
        self.ready = Probe(getattr(dut, f"o_{prefix}_ready"))

        self.queue = deque()
        self.current = None
        self.beat = 0
        self.offering = False
        self.bucket = 0.0
        self.bucket_cap = self.beat_bytes + FRAMING_BYTES + rate

        self.pause_chance = 0.0
        self.rate_limit = True
        self.gate = None
        self.on_tlp = None

        self.accepted_tlps = 0
        self.accepted_bytes = 0
        self.credit_stalls = 0
        self.ready_stalls = 0
        self.last_accept_cycle = -1

    # Queue
    def send(self, data: bytes, gate: bool = True, on_accept=None) -> Offer:
        assert len(data) % 4 == 0 and data, f"port {self.port}: TLP must be whole dwords"
        offer = Offer(bytes(data), gate, on_accept)
        self.queue.append(offer)
        return offer

    def idle(self) -> bool:
        return not self.queue and self.current is None

    def flush(self):
        """Drop the queue and any partial TLP, as a link layer does on link-down."""
        self.queue.clear()
        self.current = None
        self.offering = False
        self.beat = 0

    # Per-cycle
    def _beats(self) -> int:
        return (len(self.current.data) + self.beat_bytes - 1) // self.beat_bytes

    def _present(self):
        offer = self.current
        chunk = offer.data[self.beat * self.beat_bytes:(self.beat + 1) * self.beat_bytes]
        words = len(chunk) // 4
        self.data.set(int.from_bytes(chunk, "little"))
        self.dwen.set((1 << words) - 1)
        self.sop.set(int(self.beat == 0))
        self.eop.set(int(self.beat == self._beats() - 1))
        self.valid.set(1)
        self.offering = True

    def _beat_cost(self) -> int:
        chunk = len(self.current.data) - self.beat * self.beat_bytes
        cost = min(chunk, self.beat_bytes)
        return cost + (FRAMING_BYTES if self.beat == 0 else 0)

    def drive(self, cycle: int, link_up: bool):
        if self.rate_limit:
            self.bucket = min(self.bucket + self.rate, self.bucket_cap)
        else:
            self.bucket = self.bucket_cap

        if not link_up:
            self.valid.set(0)
            self.offering = False
            return

        # Beat still waiting for ready
        if self.offering:
            return

        if self.current is None and self.queue:
            head = self.queue[0]
            if head.gate and self.gate is not None and not self.gate(head.data):
                self.credit_stalls += 1
            else:
                self.current = self.queue.popleft()
                self.current.start = cycle
                self.beat = 0

        if self.current is None:
            self.valid.set(0)
            return

        if self.beat > 0 and self.pause_chance and random.random() < self.pause_chance:
            self.valid.set(0)
            return
        if self.bucket < self._beat_cost():
            self.valid.set(0)
            return
        self._present()

    def sample(self, cycle: int):
        if not self.offering:
            return
        if not self.ready.read():
            self.ready_stalls += 1
            return

        self.bucket -= self._beat_cost()
        self.offering = False
        self.beat += 1
        if self.beat < self._beats():
            return

        offer = self.current
        self.current = None
        self.beat = 0
        offer.accepted = cycle
        self.last_accept_cycle = cycle
        self.accepted_tlps += 1
        self.accepted_bytes += len(offer.data)
        if self.on_tlp is not None:
            self.on_tlp(offer)
        if offer.on_accept is not None:
            offer.on_accept(offer)


# -----------------------------------------------------------------------------
# Transmit stream monitor (core to link layer)
# -----------------------------------------------------------------------------
@dataclass
class Received:
    data:        bytes
    first_valid: int
    first_beat:  int
    last_beat:   int


class StreamSink:
    def __init__(self, dut, port: int, dwords: int, rate: float):
        prefix = f"p{port}_tx"
        self.port = port
        self.dwords = dwords
        self.beat_bytes = dwords * 4
        self.rate = rate
        self.valid = Probe(getattr(dut, f"o_{prefix}_valid"))
        self.data = Probe(getattr(dut, f"o_{prefix}_data"))
        self.dwen = Probe(getattr(dut, f"o_{prefix}_dwen"))
        self.sop = Probe(getattr(dut, f"o_{prefix}_sop"))
        self.eop = Probe(getattr(dut, f"o_{prefix}_eop"))
        self.ready = Pin(getattr(dut, f"i_{prefix}_ready"))

        self.bucket = 0.0
        self.bucket_cap = self.beat_bytes + FRAMING_BYTES + rate
        self.backpressure = 0.0
        self.rate_limit = True
        self.ready_now = 0

        self.stalled = None
        self.parts = None
        self.first_valid = -1
        self.first_beat = -1
        self.received = []
        self.on_start = None
        self.on_tlp = None
        self.on_error = None

        self.sent_tlps = 0
        self.sent_bytes = 0
        self.first_valid_cycle = -1

    def abandon(self):
        self.parts = None
        self.stalled = None
        self.first_valid = -1

    def _error(self, text: str):
        self.on_error(f"port {self.port} tx: {text}")

    def drive(self, cycle: int, link_up: bool):
        if self.rate_limit:
            self.bucket = min(self.bucket + self.rate, self.bucket_cap)
        else:
            self.bucket = self.bucket_cap
        ready = self.bucket >= self.beat_bytes
        if ready and self.backpressure and random.random() < self.backpressure:
            ready = False
        self.ready_now = int(ready)
        self.ready.set(self.ready_now)

    def sample(self, cycle: int, link_up: bool, in_reset: bool = False, enabled: bool = True):
        # Reset, link-down and a low link_enable end a stalled beat legally,
        # because the link layer then discards its transmit state
        if in_reset or not link_up or not enabled:
            self.stalled = None
        if not self.valid.read():
            if self.stalled is not None:
                self._error(f"tx_valid withdrawn in cycle {cycle} while stalled")
            self.stalled = None
            return
        if not link_up:
            self._error(f"tx_valid high in cycle {cycle} while link_up is low")

        beat = (self.data.read(), self.dwen.read(), self.sop.read(), self.eop.read())
        if self.stalled is not None and beat != self.stalled:
            self._error(f"beat changed in cycle {cycle} while stalled")
        data, dwen, sop, eop = beat

        # First sight of a TLP
        if sop and self.parts is None and self.first_valid < 0:
            self.first_valid = cycle
            self.first_valid_cycle = cycle
            if self.on_start is not None:
                self.on_start(cycle, data.to_bytes(self.beat_bytes, "little"))

        if not self.ready_now:
            self.stalled = beat
            return
        self.stalled = None

        # Framing
        words = dwen.bit_length()
        if dwen == 0 or dwen != (1 << words) - 1:
            self._error(f"dword enables {dwen:#x} not contiguous from dword 0 in cycle {cycle}")
        if not eop and words != self.dwords:
            self._error(f"partial beat without eop in cycle {cycle}")
        if sop and self.parts is not None:
            self._error(f"sop inside a TLP in cycle {cycle}")
        if not sop and self.parts is None:
            self._error(f"beat without sop outside a TLP in cycle {cycle}")
            return

        if sop:
            self.parts = []
            self.first_beat = cycle
            if self.first_valid < 0:
                self.first_valid = cycle
        self.parts.append(data.to_bytes(self.beat_bytes, "little")[:words * 4])
        self.bucket -= words * 4 + (FRAMING_BYTES if sop else 0)

        if eop:
            tlp = Received(b"".join(self.parts), self.first_valid, self.first_beat, cycle)
            self.parts = None
            self.first_valid = -1
            self.sent_tlps += 1
            self.sent_bytes += len(tlp.data)
            self.received.append(tlp)
            if self.on_tlp is not None:
                self.on_tlp(tlp)
