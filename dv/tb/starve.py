# =============================================================================
# starve.py : credit holds, raw requesters and completers, traffic counters
# =============================================================================

import heapq
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from .pcie import mem_read, mem_write
from .stream import CLS_CPL, CLS_NP, CLS_P, credit_need, tlp_class

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
CLASS_NAMES = ("P", "NP", "CPL")
READ_TYPES  = (TlpType.MEM_READ, TlpType.MEM_READ_64)
MAX_TAGS    = 256
CELL_BYTES  = 32


def pattern(address: int, length: int) -> bytes:
    """Memory contents of every raw completer, a function of the byte address."""
    start = address & ~3
    end = (address + length + 3) & ~3
    words = b"".join(((((word >> 2) * 0x9E37_79B1) ^ (word >> 12)) & 0xFFFF_FFFF).to_bytes(4, "little")
                     for word in range(start, end, 4))
    return words[address - start:address - start + length]


# -----------------------------------------------------------------------------
# Taps on the agents' TLP hooks
# -----------------------------------------------------------------------------
def tap_tx(env, port: int, listener):
    """Call listener(data) for every TLP the core transmits on a port."""
    sink = env.ports[port].sink
    earlier = sink.on_tlp

    def chained(tlp):
        earlier(tlp)
        listener(tlp.data)
    sink.on_tlp = chained


def tap_rx(env, port: int, listener):
    """Call listener(data) for every TLP the core accepts on a port."""
    source = env.ports[port].source
    earlier = source.on_tlp

    def chained(offer):
        earlier(offer)
        listener(offer.data)
    source.on_tlp = chained


# -----------------------------------------------------------------------------
# Per-cycle pump for the traffic agents
# -----------------------------------------------------------------------------
class Pump:
    def __init__(self, env):
        self.env = env
        self.agents = []
        self.task = None

    def add(self, agent):
        self.agents.append(agent)
        if self.task is None:
            self.task = cocotb.start_soon(self._run())
        return agent

    async def _run(self):
        clock = self.env.dut.i_clk
        while True:
            await RisingEdge(clock)
            for agent in self.agents:
                agent.tick(self.env.cycle)


# -----------------------------------------------------------------------------
# Credit hold
# -----------------------------------------------------------------------------
class CreditHold:
    """Withhold a partner's UpdateFCs of one class on one port.

    The partner keeps its receive buffer full, so the core sees no credit
    return for that class. Updates due while held are kept and delivered in
    their order at release, as a partner draining its buffer would send them.
    """

    def __init__(self, env, port: int, cls: int):
        self.env = env
        self.port = port
        self.cls = cls
        self.link = env.ports[port].link
        self.held = []
        self.active = False
        self.start_cycle = -1
        self.release_cycle = -1

    def start(self):
        link = self.link
        self.active = True
        self.start_cycle = self.env.cycle

        # Updates already scheduled are pulled back too
        kept = []
        for event in link.events:
            if event[2] == self.cls and not event[5]:
                self.held.append(event)
            else:
                kept.append(event)
        heapq.heapify(kept)
        link.events = kept
        self.held.sort(key=lambda event: event[1])
        self.held = [(cycle, cls, hdr, data) for cycle, _, cls, hdr, data, _ in self.held]

        original = link.schedule_pfc

        def schedule(cycle, cls, hdr, data, init=False):
            if self.active and cls == self.cls and not init:
                self.held.append((cycle, cls, hdr, data))
                return
            original(cycle, cls, hdr, data, init)
        link.schedule_pfc = schedule

    def release(self):
        self.active = False
        self.release_cycle = self.env.cycle
        link = self.link
        del link.schedule_pfc
        for cycle, cls, hdr, data in self.held:
            link.schedule_pfc(max(cycle, self.env.cycle), cls, hdr, data)
        self.held = []

    def launched(self) -> int:
        """Headers the core has spent in the held class, modulo the field width."""
        counter = self.link.partner_view[self.cls]
        return 0 if counter is None else counter.hdr_used

    def available(self) -> tuple[int, int] | None:
        counter = self.link.partner_view[self.cls]
        return None if counter is None else counter.available()


# -----------------------------------------------------------------------------
# Class-aware sender
# -----------------------------------------------------------------------------
class Feeder:
    """Transaction layer of a partner: one queue per class, a blocked class is passed.

    A TLP goes to the stream only once the core's advertised credits cover it,
    so a class without credits never holds up the others on the same link.
    """

    def __init__(self, env, port: int):
        self.env = env
        self.port = port
        self.source = env.ports[port].source
        self.link = env.ports[port].link
        self.queues = [deque(), deque(), deque()]
        self.turn = 0
        self.blocked = [0, 0, 0]

    def send(self, data: bytes):
        cls = tlp_class(data[0])
        self.queues[CLS_P if cls is None else cls].append(bytes(data))

    def pending(self) -> int:
        return sum(len(queue) for queue in self.queues)

    def tick(self, cycle: int):
        if self.source.queue:
            return
        for step in range(3):
            cls = (self.turn + step) % 3
            queue = self.queues[cls]
            if not queue:
                continue
            counter = self.link.core_view[cls]
            _, data = credit_need(queue[0])
            if counter is None or not counter.covers(data):
                self.blocked[cls] += 1
                continue
            self.env.send(self.port, queue.popleft())
            self.turn = (cls + 1) % 3
            return


# -----------------------------------------------------------------------------
# Raw completer
# -----------------------------------------------------------------------------
class Completer:
    """Answers memory reads transmitted on a port with split completions.

    Completions carry at most chunk bytes and end on chunk-aligned addresses,
    the way a completer with that completion boundary splits a read.
    """

    def __init__(self, env, port: int, completer_id: PcieId, chunk: int = 512, latency=64, send=None):
        self.env = env
        self.port = port
        self.completer_id = completer_id
        self.chunk = chunk
        self.latency = latency
        self.send = send or (lambda data: env.send(port, data))
        self.due = []
        self.reads = 0
        self.completions = 0
        self.waiting = None
        tap_tx(env, port, self._seen)

    def pause(self):
        """Leave received reads unserved, as a partner whose request buffer is not drained."""
        self.waiting = []

    def resume(self):
        waiting, self.waiting = self.waiting or [], None
        for request in waiting:
            self._schedule(request)

    def _delay(self) -> int:
        if isinstance(self.latency, tuple):
            return random.randint(*self.latency)
        return self.latency

    def _seen(self, data: bytes):
        if tlp_class(data[0]) != CLS_NP:
            return
        request = Tlp.unpack(data)
        if request.fmt_type not in READ_TYPES:
            return
        self.reads += 1
        if self.waiting is not None:
            self.waiting.append(request)
            return
        self._schedule(request)

    def _schedule(self, request: Tlp):
        ready = self.env.cycle + self._delay()
        if self.due:
            ready = max(ready, self.due[-1][0])
        for completion in self.split(request):
            self.due.append((ready, completion))

    def split(self, request: Tlp) -> list[bytes]:
        content = pattern(request.address, request.length * 4)
        address = request.address + request.get_first_be_offset()
        remaining = request.get_be_byte_count()
        total_dwords = request.length
        done = 0
        completions = []
        while done < total_dwords:
            base = request.address + done * 4
            dwords = min(total_dwords - done, (self.chunk - base % self.chunk) // 4)
            completion = Tlp.create_completion_data_for_tlp(request, self.completer_id)
            completion.byte_count = remaining
            completion.lower_address = address & 0x7F
            completion.set_data(content[done * 4:(done + dwords) * 4])
            completions.append(bytes(completion.pack()))
            used = dwords * 4 - (address & 3)
            remaining -= used
            address += used
            done += dwords
        return completions

    def tick(self, cycle: int):
        while self.due and self.due[0][0] <= cycle:
            _, completion = self.due.pop(0)
            self.send(completion)
            self.completions += 1


# -----------------------------------------------------------------------------
# Raw requester
# -----------------------------------------------------------------------------
class Requester:
    """Memory reads from one port, with every completion checked in place.

    Each completion must continue its request exactly: the expected Lower
    Address, the remaining Byte Count and the pattern data. A request retires
    when its last byte arrives, so a lost, repeated or reordered completion
    fails at once.
    """

    def __init__(self, env, port: int, requester_id: PcieId, send=None, tags: int = 32):
        self.env = env
        self.port = port
        self.requester_id = requester_id
        self.rid = int(requester_id)
        self.send = send or (lambda data: env.send(port, data))
        self.free = deque(range(min(tags, MAX_TAGS)))
        self.open = {}
        self.issued = 0
        self.completed = 0
        self.completions = 0
        self.data_bytes = 0
        self.plan = None
        self.backlog = None
        self.waiting = None
        tap_tx(env, port, self._seen)

    def pause(self):
        """Keep received completions unprocessed, so their tags stay busy."""
        self.waiting = []

    def resume(self):
        waiting, self.waiting = self.waiting or [], None
        for completion in waiting:
            self._complete(completion)

    def read(self, address: int, length: int) -> bool:
        if not self.free:
            return False
        tag = self.free.popleft()
        self.open[tag] = [address, length, self.env.cycle, address, length]
        self.send(mem_read(address, length, self.requester_id, tag))
        self.issued += 1
        return True

    def stream(self, addresses, length: int = 0, backlog=None):
        """Keep reads going while tags are free, from addresses or (address, length) pairs."""
        self.plan = (iter(addresses), length)
        self.backlog = backlog

    def stop(self):
        self.plan = None

    def tick(self, cycle: int):
        if self.plan is None:
            return
        addresses, length = self.plan
        while self.free and (self.backlog is None or self.backlog()):
            item = next(addresses, None)
            if item is None:
                self.plan = None
                return
            if isinstance(item, tuple):
                self.read(*item)
            else:
                self.read(item, length)

    def idle(self) -> bool:
        return not self.open

    def _fail(self, text: str):
        self.env.error(f"port {self.port} requester: {text}")

    def _seen(self, data: bytes):
        if tlp_class(data[0]) != CLS_CPL:
            return
        completion = Tlp.unpack(data)
        if int(completion.requester_id) != self.rid:
            return
        if self.waiting is not None:
            self.waiting.append(completion)
            return
        self._complete(completion)

    def _complete(self, completion: Tlp):
        entry = self.open.get(completion.tag)
        if entry is None:
            self._fail(f"completion for tag {completion.tag:#x}, which has no open read")
        address, length, issued, next_address, remaining = entry
        where = f"read of {length} bytes at {address:#x} tag {completion.tag:#x}"
        if completion.status != CplStatus.SC:
            self._fail(f"{where}: completion status {completion.status}")
        if completion.lower_address != next_address & 0x7F:
            self._fail(f"{where}: Lower Address {completion.lower_address:#x}, "
                       f"expected {next_address & 0x7F:#x}, completions out of order")
        if completion.byte_count != remaining:
            self._fail(f"{where}: Byte Count {completion.byte_count}, expected {remaining}")

        payload = bytes(completion.get_data())[next_address & 3:]
        useful = min(len(payload), remaining)
        expected = pattern(next_address, useful)
        if payload[:useful] != expected:
            self._fail(f"{where}: data at {next_address:#x} is {payload[:useful].hex()}, expected {expected.hex()}")

        self.completions += 1
        self.data_bytes += useful
        entry[3] = next_address + useful
        entry[4] = remaining - useful
        if entry[4] == 0:
            del self.open[completion.tag]
            self.free.append(completion.tag)
            self.completed += 1


# -----------------------------------------------------------------------------
# Completion order and interleaving on every egress
# -----------------------------------------------------------------------------
class CompletionMonitor:
    """Checks that the completions of one request leave each port in address order.

    It also counts interleavings: a completion of one request sent while
    another request on the same port still has completions to come.
    """

    def __init__(self, env, ports=range(5)):
        self.env = env
        self.open = [dict() for _ in range(5)]
        self.interleaved = [0] * 5
        self.split_reads = [0] * 5
        self.completions = [0] * 5
        for port in ports:
            tap_tx(env, port, lambda data, port=port: self._seen(port, data))

    def _seen(self, port: int, data: bytes):
        if tlp_class(data[0]) != CLS_CPL:
            return
        completion = Tlp.unpack(data)
        if completion.fmt_type != TlpType.CPL_DATA:
            return
        self.completions[port] += 1
        key = (int(completion.requester_id), completion.tag)
        useful = completion.length * 4 - (completion.lower_address & 3)
        open_requests = self.open[port]
        if key in open_requests:
            remaining, next_low = open_requests[key]
            if completion.byte_count != remaining or completion.lower_address != next_low:
                self.env.error(f"port {port}: completion for requester {key[0]:#06x} tag {key[1]:#x} "
                               f"with Byte Count {completion.byte_count} and Lower Address "
                               f"{completion.lower_address:#x} does not continue its request "
                               f"(expected {remaining} and {next_low:#x})")
        if any(other != key for other in open_requests):
            self.interleaved[port] += 1
        if completion.byte_count > useful:
            if key not in open_requests:
                self.split_reads[port] += 1
            next_low = (completion.lower_address + useful) & 0x7F
            open_requests[key] = (completion.byte_count - useful, next_low)
        else:
            open_requests.pop(key, None)


# -----------------------------------------------------------------------------
# Traffic counters per port, direction and class
# -----------------------------------------------------------------------------
class TrafficCount:
    def __init__(self, env):
        self.env = env
        self.tx = [[0, 0, 0] for _ in range(5)]
        self.rx = [[0, 0, 0] for _ in range(5)]
        for port in range(5):
            tap_tx(env, port, lambda data, port=port: self._count(self.tx, port, data))
            tap_rx(env, port, lambda data, port=port: self._count(self.rx, port, data))

    @staticmethod
    def _count(table, port: int, data: bytes):
        cls = tlp_class(data[0])
        if cls is not None:
            table[port][cls] += 1

    def snapshot(self):
        return self.env.cycle, [list(row) for row in self.tx], [list(row) for row in self.rx]


def cells(data: bytes) -> int:
    """Store cells that one TLP's bytes take."""
    return (len(data) + CELL_BYTES - 1) // CELL_BYTES


class CellCount:
    """Cells taken by every TLP the core accepts, the store's turnover."""

    def __init__(self, env):
        self.total = 0
        for port in range(5):
            tap_rx(env, port, self._accepted)

    def _accepted(self, data: bytes):
        self.total += cells(data)


def flow_rates(before, after):
    """TLPs per 1000 cycles between two snapshots, keyed by (direction, port, class)."""
    cycles = max(1, after[0] - before[0])
    rates = {}
    for index, direction in ((1, "tx"), (2, "rx")):
        for port in range(5):
            for cls in range(3):
                count = after[index][port][cls] - before[index][port][cls]
                rates[(direction, port, cls)] = (count, 1000.0 * count / cycles)
    return rates


def flow_name(direction: str, port: int, cls: int) -> str:
    return f"{direction}{port}_{CLASS_NAMES[cls]}"


# -----------------------------------------------------------------------------
# Posted streams for background traffic
# -----------------------------------------------------------------------------
class WriteStream:
    """Posted writes of a fixed size from one port to a rotating set of addresses."""

    def __init__(self, send, requester_id: PcieId, bases, size: int = 128, span: int = 0x4_0000, period: int = 1):
        self.send = send
        self.period = period
        self.next_cycle = 0
        self.requester_id = requester_id
        self.bases = list(bases)
        self.size = size
        self.span = span
        self.count = 0
        self.running = True
        self.backlog = lambda: True

    def tick(self, cycle: int):
        if not self.running or cycle < self.next_cycle or not self.backlog():
            return
        self.next_cycle = cycle + self.period
        base = self.bases[self.count % len(self.bases)]
        address = base + (self.count * self.size) % self.span
        payload = bytes([(self.count + index) & 0xFF for index in range(self.size)])
        self.send(mem_write(address, payload, self.requester_id, tag=self.count & 0xFF))
        self.count += 1
