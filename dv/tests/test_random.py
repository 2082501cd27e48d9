# =============================================================================
# test_random.py : constrained-random traffic on every port
# =============================================================================

import heapq
import random
from collections import deque

import cocotb
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import tlp_build as build
from model.broadcast import MSG_ASSERT_INTA, MSG_PM_ASPM_NAK, MSG_PME_TO_ACK, MSG_PME_TURN_OFF, MSG_SET_SLOT_PWR
from model.errors import (
    BC_SERR, CMD_SERR, DEV_COR, DEV_FATAL, DEV_NONFATAL, DEV_UR, ERR_CODES, REG_BRIDGE_CTL, REG_CMD_STATUS,
    REG_CNT_FDROP, REG_CNT_FUR, REG_CNT_MALFORM, REG_CNT_UNSUPP, REG_DEV_CTL, REG_IO_SECSTATUS, ErrorScoreboard,
)
from model.harness import check_credits, read_register, write_register
from model.hotplug import MSG_DEASSERT_INTA
from model.tlp_fields import (
    CLS_CPL, CLS_NAMES, CLS_NP, CLS_P, HDR_MOD, DATA_MOD, MSG_PM_PME, MSG_RT_BCAST, MSG_RT_GATH, MSG_RT_ID,
    MSG_RT_LOCAL, MSG_RT_RC, MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1, decode, summary,
)
from tb.env import Env
from tb.pcie import RawConfig
from tb.starve import Completer, CreditHold, Pump, TrafficCount, tap_rx, tap_tx
from tb.stream import tlp_class

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DOWN            = (1, 2, 3, 4)
HOST_MEM32      = (0x1000_0000, 0x1FFF_FFFF)
HOST_MEM64      = (0x5_0000_0000, 0x5_0FFF_FFFF)
HOST_IO         = (0x0002_0000, 0x0002_FFFF)
UNCLAIMED_MEM   = (0x8700_0000, 0x87FF_FFFF)     # inside the upstream bridge's window only
UNCLAIMED_IO    = (0x6000, 0x6FFF)
READ_TAGS       = 0x80                           # tags below are tracked reads
QUIET_AFTER_UP  = 8
REWRITE_GUARD   = 200
MIX_CYCLES      = 10_000
HOLD_QUARTER    = 2_000
QUARTERS        = 4
EXHAUST_LIMIT   = 12_000
DRAIN_LIMIT     = 80_000
STARVED_QUEUE   = 6
SPENT_QUIET     = 600
BACKLOG_LIMIT   = 8
REG_FLUSH_DROP  = 0x110
REG_FLUSH_UR    = 0x114
REG_CAPTURED    = 0x15                           # 54h, Device Capabilities of the upstream bridge
STREAMS         = 2                              # streams per case, a block reset between them
CASE_WATCHDOG   = 600_000                        # cycles per stream
MESSAGE_SHARE   = 0.08
DIGEST_SHARE    = 0.05
REG_LINK_CTL2   = 0x20                           # 80h, Target Link Speed and the other sticky fields
ACK_DELAY       = (1, 400)

# Largest window the core may advertise per port and class, (header, data)
MAX_WINDOW = {
    0: {CLS_P: (29, 464), CLS_NP: (4, 2), CLS_CPL: (17, 544)},
    **{port: {CLS_P: (9, 288), CLS_NP: (4, 2), CLS_CPL: (9, 288)} for port in (1, 2, 3, 4)},
}
POOL_STEPS      = 12                             # design specification, section 5 (store budget)

# Classes that must keep leaving a starved port, by the ordering table
PASSES = {CLS_P: (), CLS_NP: (CLS_P, CLS_CPL), CLS_CPL: (CLS_P,)}


def port_of_bus(bus: int) -> int:
    for port, bridge in build.DOWNSTREAM.items():
        if bridge["sec"] <= bus <= bridge["sub"]:
            return port
    return 0


def payload(rng, size: int) -> bytes:
    return bytes(rng.getrandbits(8) for _ in range(size))


def turn_off() -> bytes:
    return build.message(MSG_RT_BCAST, MSG_PME_TURN_OFF, build.RC_ID)


# -----------------------------------------------------------------------------
# Partner side of a port: one queue per class, each TLP with its egress
# -----------------------------------------------------------------------------
class Sender:
    """Transaction layer of a link partner that passes a class without credits.

    Each queued TLP carries the port it is meant to leave on, so a TLP for a
    port that is coming up, or whose windows are being rewritten, waits.
    """

    def __init__(self, env, port: int, quiet):
        self.env = env
        self.port = port
        self.quiet = quiet
        self.source = env.ports[port].source
        self.link = env.ports[port].link
        self.queues = [deque(), deque(), deque()]
        self.turn = 0

    def send(self, data: bytes, egress: int | None = None):
        cls = tlp_class(data[0])
        if egress is None:
            egress = port_of_bus(decode(data).bus) if cls == CLS_CPL else 0
        self.queues[CLS_P if cls is None else cls].append((bytes(data), egress))

    def queued(self, cls: int) -> int:
        return len(self.queues[cls])

    def pending(self) -> int:
        return sum(len(queue) for queue in self.queues)

    def clear(self):
        for queue in self.queues:
            queue.clear()

    def tick(self, cycle: int):
        if self.source.queue or not self.link.up:
            return
        for step in range(3):
            cls = (self.turn + step) % 3
            queue = self.queues[cls]
            if not queue:
                continue
            data, egress = queue[0]
            counter = self.link.core_view[cls]
            need = (((data[2] & 3) << 8 | data[3]) + 3) // 4 if data[0] & 0x40 else 0
            if counter is None or not counter.covers(need) or self.quiet(self.port, egress):
                continue
            queue.popleft()
            self.env.send(self.port, data)
            self.turn = (cls + 1) % 3
            return


# -----------------------------------------------------------------------------
# Read tags and split completions
# -----------------------------------------------------------------------------
class Tags:
    """Tags of memory reads in flight, freed by the last completion.

    A read whose completer lost its link keeps its tag for a while, because a
    completion of it may still be queued in the switch.
    """

    def __init__(self, env):
        self.env = env
        self.busy = {}
        self.next = {}
        self.quarantine = {}
        self.split_reads = 0
        self.interleaved = 0
        self.last_key = [None] * 5
        self.open_keys = [set() for _ in range(5)]
        for port in range(5):
            tap_tx(env, port, lambda data, port=port: self._seen(port, data))

    def take(self, requester: int, target: int) -> int | None:
        now = self.env.cycle
        start = self.next.get(requester, 0)
        for step in range(READ_TAGS):
            tag = (start + step) % READ_TAGS
            key = (requester, tag)
            if key in self.busy or self.quarantine.get(key, -1) > now:
                continue
            self.busy[key] = target
            self.next[requester] = tag + 1
            return tag
        return None

    def outstanding(self, requester: int) -> int:
        return sum(1 for key in self.busy if key[0] == requester)

    def abandon(self, port: int, hold: int = 8000):
        """Reads served behind a port whose link fell, or issued from it."""
        until = self.env.cycle + hold
        for key, target in list(self.busy.items()):
            if target == port or port_of_bus(key[0] >> 8) == port:
                del self.busy[key]
                self.quarantine[key] = until
                for keys in self.open_keys:
                    keys.discard(key)

    def _seen(self, port: int, data: bytes):
        if tlp_class(data[0]) != CLS_CPL:
            return
        cpl = Tlp.unpack(data)
        key = (int(cpl.requester_id), cpl.tag)
        if cpl.tag >= READ_TAGS or key not in self.busy:
            return
        if cpl.fmt_type != TlpType.CPL_DATA:
            self.busy.pop(key, None)
            return
        useful = cpl.length * 4 - (cpl.lower_address & 3)
        if self.last_key[port] not in (None, key) and self.last_key[port] in self.open_keys[port]:
            self.interleaved += 1
        self.last_key[port] = key
        if cpl.byte_count > useful:
            if key not in self.open_keys[port]:
                self.split_reads += 1
            self.open_keys[port].add(key)
        else:
            self.open_keys[port].discard(key)
            self.busy.pop(key, None)


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
class Traffic:
    """Random requests from every port across every window, answered by raw completers."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.pump = Pump(env)
        self.senders = [self.pump.add(Sender(env, port, self.quiet)) for port in range(5)]
        self.tags = Tags(env)
        self.count = TrafficCount(env)
        self.completers = {}
        for port in range(5):
            completer_id = build.RC_ID if port == 0 else build.endpoint_id(port)
            chunk = rng.choice((64, 128, 256, 512))
            latency = (rng.randint(8, 60), rng.randint(80, 400))
            sender = self.senders[port]
            self.completers[port] = self.pump.add(
                Completer(env, port, completer_id, chunk, latency, send=sender.send))
        self.function = [0] * 5
        self.rate = [rng.uniform(0.05, 0.4) for _ in range(5)]
        self.running = False
        self.malformed = 0.0
        self.issued = [0] * 5
        self.kinds = {}

        # Episode controls
        self.rewriting = False
        self.starved = None
        self.focus = None
        self.no_requests_to = None
        self.moved = {}

        # Messages and the endpoints' PME_TO_Ack
        self.messages = False
        self.acks_due = []
        self.ack_order = 0
        self.turn_off_waiting = False
        self.turn_offs = 0
        for port in DOWN:
            tap_tx(env, port, lambda data, port=port: self._copy_seen(port, data))
        tap_rx(env, 0, self._taken_on_port0)
        self.pump.add(self)

    # -------------------------------------------------------------------------
    # Egress gates
    # -------------------------------------------------------------------------
    def quiet(self, ingress: int, egress: int) -> bool:
        """No TLP reaches a port that is coming up, where its route is open by the specification."""
        if ingress != 0 and egress != 0 and self.rewriting:
            return True
        if egress == 0:
            return False
        link = self.env.ports[egress].link
        if link.up:
            return self.env.cycle - link.up_cycle <= QUIET_AFTER_UP
        return bool(link.enable_seen)

    def starved_full(self, egress: int, cls: int) -> bool:
        if self.starved is None or self.starved != (egress, cls):
            return False
        queued = sum(1 for expect in self.env.model.pending[egress] if expect.cls == cls)
        waiting = sum(1 for sender in self.senders for data, target in sender.queues[cls] if target == egress)
        return queued + waiting >= STARVED_QUEUE

    def backlog(self, port: int) -> int:
        """Completions a completer still has to send.

        A downstream port takes one completion per credit loop until its window
        grows, so reads to it are held back rather than queued for thousands
        of cycles.
        """
        return len(self.senders[port].queues[CLS_CPL]) + len(self.completers[port].due)

    def link_fell(self, port: int):
        """The device behind a port that lost its link forgets its work."""
        self.senders[port].clear()
        self.completers[port].due.clear()
        self.tags.abandon(port)
        self.function[port] = (self.function[port] + 1) % 8

    def requester(self, port: int):
        return build.RC_ID if port == 0 else build.endpoint_id(port, self.function[port])

    def forget(self):
        """A reset discards every TLP in the switch, so the partners forget their work too."""
        self.running = False
        for sender in self.senders:
            sender.clear()
        for completer in self.completers.values():
            completer.due.clear()
            completer.waiting = None
        self.tags.busy.clear()
        self.tags.quarantine.clear()
        self.tags.last_key = [None] * 5
        for keys in self.tags.open_keys:
            keys.clear()
        self.acks_due.clear()
        self.turn_off_waiting = False

    # -------------------------------------------------------------------------
    # Addresses
    # -------------------------------------------------------------------------
    def _within(self, low: int, high: int, length: int) -> int:
        """An address in [low, high] whose range fits and crosses no 4 KB boundary."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.1:
            address = low
        elif pick < 0.2:
            address = max(low, high + 1 - length)
        else:
            address = rng.randint(low, max(low, high + 1 - length))
        if (address & 0xFFF) + length > 0x1000:
            address = (address & ~0xFFF) + 0x1000 - length
            if address < low:
                address = low
        if (address & 3) + length > 512:
            address &= ~3
        return address

    def memory_address(self, egress: int, length: int) -> int:
        rng = self.rng
        if egress == 0:
            return self._within(*rng.choice((HOST_MEM32, HOST_MEM64)), length)
        ranges = [build.DOWNSTREAM[egress]["mem"], build.DOWNSTREAM[egress]["pref"]]
        ranges += self.moved.get(egress, {}).get("mem", [])
        return self._within(*rng.choice(ranges), length)

    def io_address(self, egress: int) -> int:
        if egress == 0:
            return self._within(*HOST_IO, 4) & ~3
        ranges = [build.DOWNSTREAM[egress]["io"]] + self.moved.get(egress, {}).get("io", [])
        return self._within(*self.rng.choice(ranges), 4) & ~3

    # -------------------------------------------------------------------------
    # One request
    # -------------------------------------------------------------------------
    def _egress(self, port: int) -> int:
        rng = self.rng
        if port != 0 and (self.rewriting or self.starved == (port, CLS_CPL)):
            return 0
        if self.focus is not None and self.focus != port and rng.random() < 0.6:
            return self.focus
        if port == 0:
            return rng.choice(DOWN)
        if rng.random() < 0.5:
            return 0
        return rng.choice([peer for peer in DOWN if peer != port])

    def _length(self) -> int:
        rng = self.rng
        pick = rng.random()
        if pick < 0.3:
            return rng.randint(1, 16)
        if pick < 0.6:
            return rng.randint(17, 128)
        if pick < 0.85:
            return rng.choice((256, 512, rng.randint(129, 512)))
        return 512

    def _digest(self, tlp: bytes) -> bytes:
        if self.rng.random() < DIGEST_SHARE:
            self._note("digest")
            return build.set_digest(tlp, self.rng.getrandbits(32))
        return tlp

    def _note(self, kind: str):
        self.kinds[kind] = self.kinds.get(kind, 0) + 1

    def one(self, port: int):
        rng = self.rng
        sender = self.senders[port]
        egress = self._egress(port)
        requester = self.requester(port)
        pick = rng.random()
        attr = 0b010 if rng.random() < 0.15 else 0
        tc = rng.randrange(8) if rng.random() < 0.1 else 0

        # Port 0 keeps its four non-posted credits away from a port whose posted credits are held
        if port == 0 and egress == self.no_requests_to:
            pick = 0.3
        if rng.random() < self.malformed:
            self._malformed(port, egress, requester)
            return
        if self.messages and rng.random() < MESSAGE_SHARE:
            self._message(port, requester)
            return
        if pick < 0.05 and port == 0:
            self._config(egress)
            return
        if pick < 0.09:
            self._unclaimed(port, requester)
            return
        if pick < 0.14:
            tag = 0x80 | rng.randrange(0x80)
            address = self.io_address(egress)
            if egress != 0 and rng.random() < 0.5:
                if self.starved_full(egress, CLS_NP):
                    return
                sender.send(build.io_write(address, rng.getrandbits(32), requester, tag), egress)
                self._note("io write")
            elif not self.starved_full(egress, CLS_NP):
                sender.send(build.io_read(address, requester, tag), egress)
                self._note("io read")
            return
        if pick < 0.55:
            if self.starved_full(egress, CLS_P) or sender.queued(CLS_P) >= 2:
                return
            length = self._length()
            address = self.memory_address(egress, length)
            poisoned = rng.random() < 0.03
            write = build.mem_write(address, payload(rng, length), requester, tag=rng.randrange(256),
                                    attr=attr, tc=tc, ep=poisoned)
            sender.send(self._digest(write), egress)
            self._note("poisoned write" if poisoned else "write")
            return
        if self.starved_full(egress, CLS_NP) or sender.queued(CLS_NP) >= 2:
            return
        if self.starved == (port, CLS_CPL) and self.tags.outstanding(int(requester)) >= 3:
            return
        if egress != 0 and self.backlog(egress) > BACKLOG_LIMIT:
            return
        tag = self.tags.take(int(requester), egress)
        if tag is None:
            return
        length = self._length()
        address = self.memory_address(egress, length)
        sender.send(self._digest(build.mem_read(address, length, requester, tag=tag, attr=attr, tc=tc)), egress)
        self._note("read")

    def _message(self, port: int, requester):
        rng = self.rng
        sender = self.senders[port]
        if sender.queued(CLS_P) >= 2:
            return
        pick = rng.random()
        vendor = (0x1AB4 << 32) | rng.getrandbits(32)
        if port == 0:
            if pick < 0.3:
                code = rng.choice((MSG_VENDOR_TYPE0, MSG_VENDOR_TYPE1))
                data = payload(rng, rng.choice((0, 4, 16, 64, 256, 512)))
                sender.send(build.message(MSG_RT_BCAST, code, requester, vendor, data), 0)
                self._note("broadcast")
            elif pick < 0.45:
                if self.gathering_idle():
                    self.turn_off_waiting = True
                    self.turn_offs += 1
                    sender.send(turn_off(), 0)
                    self._note("PME_Turn_Off")
            elif pick < 0.6:
                sender.send(build.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, requester, data=payload(rng, 4)), 0)
                self._note("Set_Slot_Power_Limit")
            elif pick < 0.7:
                sender.send(build.message(MSG_RT_LOCAL, MSG_PM_ASPM_NAK, requester), 0)
                self._note("PM_Active_State_Nak")
            else:
                egress = rng.choice(DOWN)
                bridge = build.DOWNSTREAM[egress]
                target = (rng.randint(bridge["sec"], bridge["sub"]) << 56) | (vendor & 0xFFFF_FFFF_FFFF)
                data = payload(rng, rng.choice((0, 4, 64)))
                sender.send(build.message(MSG_RT_ID, MSG_VENDOR_TYPE0, requester, target, data), egress)
                self._note("message by ID")
            return

        if pick < 0.3:
            base = MSG_ASSERT_INTA if rng.random() < 0.5 else MSG_DEASSERT_INTA
            sender.send(build.message(MSG_RT_LOCAL, base + rng.randrange(4), requester), 0)
            self._note("INTx")
        elif pick < 0.5:
            sender.send(build.message(MSG_RT_RC, rng.choice(ERR_CODES), requester), 0)
            self._note("ERR_ from below")
        elif pick < 0.65:
            sender.send(build.message(MSG_RT_RC, MSG_PM_PME, requester), 0)
            self._note("PM_PME")
        elif pick < 0.8:
            data = payload(rng, rng.choice((0, 4, 128)))
            sender.send(build.message(MSG_RT_RC, MSG_VENDOR_TYPE0, requester, vendor, data), 0)
            self._note("message to the root complex")
        else:
            egress = rng.choice([0] + [peer for peer in DOWN if peer != port])
            bus = 0 if egress == 0 else rng.randint(build.DOWNSTREAM[egress]["sec"], build.DOWNSTREAM[egress]["sub"])
            target = (bus << 56) | (vendor & 0xFFFF_FFFF_FFFF)
            data = payload(rng, rng.choice((0, 4, 64)))
            sender.send(build.message(MSG_RT_ID, MSG_VENDOR_TYPE0, requester, target, data), egress)
            self._note("message by ID")

    def gathering_idle(self) -> bool:
        model = self.env.model
        return (not self.turn_off_waiting and not self.acks_due and not model.broadcast.awaited
                and not any(expect.kind == "pme_ack" for expect in model.pending[0]))

    def _copy_seen(self, port: int, data: bytes):
        """Each endpoint answers a PME_Turn_Off copy after a random delay."""
        if bytes(data) == turn_off():
            self.ack_order += 1
            heapq.heappush(self.acks_due, (self.env.cycle + self.rng.randint(*ACK_DELAY), self.ack_order, port))

    def _taken_on_port0(self, data: bytes):
        if bytes(data) == turn_off():
            self.turn_off_waiting = False

    def _config(self, egress: int):
        rng = self.rng
        tag = 0x80 | rng.randrange(0x80)
        sender = self.senders[0]
        pick = rng.random()
        if pick < 0.4:
            register = rng.choice((0x00, 0x02, 0x06, 0x07, 0x08, 0x09))
            if rng.random() < 0.3:
                sender.send(build.cfg_read(build.UP_BUS, 0, 0, register, type1=False, tag=tag), 0)
            else:
                sender.send(build.cfg_read(build.INTERNAL_BUS, egress - 1, 0, register, tag=tag), 0)
            self._note("bridge read")
        elif pick < 0.8:
            if self.starved_full(egress, CLS_NP):
                return
            bridge = build.DOWNSTREAM[egress]
            bus = rng.choice((bridge["sec"], bridge["sub"]))
            sender.send(build.cfg_read(bus, 0, 0, rng.randrange(64), tag=tag), egress)
            self._note("type 1 forwarded")
        else:
            bus = rng.choice((build.SUB_BUS + 1, build.SUB_BUS + rng.randint(2, 200), 0))
            sender.send(build.cfg_read(bus, 0, 0, 0, tag=tag), 0)
            self._note("type 1 unsupported")

    def _malformed(self, port: int, egress: int, requester):
        """A write over Max_Payload_Size by a misaligned start, or one crossing 4 KB.

        Only port 0 sends the long ones, because 129 dwords are more than the
        posted data window of ports 1 to 4.
        """
        rng = self.rng
        if port == 0 and rng.random() < 0.5:
            length = rng.randint(510, 512)
            address = self.memory_address(egress, length) | rng.randint(1, 3)
            if (address & 0xFFF) + length > 0x1000:
                address -= 0x400
            self._note("write over 512 bytes")
        else:
            length = rng.randint(8, 256)
            address = (self.memory_address(egress, length) | 0xFFF) - rng.randint(0, length - 2)
            self._note("write across 4 KB")
        self.senders[port].send(build.mem_write(address, payload(rng, length), requester,
                                                tag=rng.randrange(256)), egress)

    def _unclaimed(self, port: int, requester):
        rng = self.rng
        sender = self.senders[port]
        tag = 0x80 | rng.randrange(0x80)
        if port != 0 and rng.random() < 0.5:
            bridge = build.DOWNSTREAM[port]
            address = self._within(*bridge["mem"], 4)
        else:
            address = self._within(*UNCLAIMED_MEM, 4)
        pick = rng.random()
        if pick < 0.4:
            sender.send(build.mem_read(address, 4, requester, tag=tag), port)
        elif pick < 0.8:
            sender.send(build.mem_write(address, payload(rng, 4), requester, tag=tag), port)
        else:
            sender.send(build.io_read(self._within(*UNCLAIMED_IO, 4) & ~3, requester, tag), port)
        self._note("unclaimed")

    def tick(self, cycle: int):
        while self.acks_due and self.acks_due[0][0] <= cycle:
            _, _, port = heapq.heappop(self.acks_due)
            self.senders[port].send(build.message(MSG_RT_GATH, MSG_PME_TO_ACK, self.requester(port)), 0)
        if not self.running:
            return
        for port in range(5):
            agent = self.env.ports[port]
            sender = self.senders[port]
            requests = sender.queued(CLS_P) + sender.queued(CLS_NP)
            if agent.up and requests < 4 and self.rng.random() < self.rate[port]:
                self.one(port)
                self.issued[port] += 1

    # -------------------------------------------------------------------------
    # Shaping
    # -------------------------------------------------------------------------
    def shake(self):
        """New backpressure, receive pauses and request rates."""
        rng = self.rng
        for port in range(5):
            self.env.ports[port].sink.backpressure = rng.choice((0.0, 0.0, 0.1, 0.3, 0.6))
            self.env.ports[port].source.pause_chance = rng.choice((0.0, 0.05, 0.2))
            self.rate[port] = rng.choice((0.02, 0.1, 0.3, 0.6))

    def report(self) -> str:
        lines = []
        for port, sender in enumerate(self.senders):
            link = self.env.ports[port].link
            heads = []
            for cls, queue in enumerate(sender.queues):
                if queue:
                    data, egress = queue[0]
                    heads.append(f"{CLS_NAMES[cls]} x{len(queue)} to port {egress} "
                                 f"(quiet {self.quiet(port, egress)}): {summary(data)}")
            core = [None if view is None else view.available() for view in link.core_view]
            partner = [None if view is None else view.available() for view in link.partner_view]
            queued = {}
            for expect in self.env.model.pending[port]:
                key = f"{CLS_NAMES[expect.cls]} from {expect.source}"
                queued[key] = queued.get(key, 0) + 1
            lines.append(f"port {port}: link {link.state}, core credits left {core}, partner credits left "
                         f"{partner}, queued for it {queued}, "
                         f"{len(self.completers[port].due)} completions due, "
                         f"{len(self.env.ports[port].source.queue)} on the stream; " + "; ".join(heads))
        busy = ", ".join(f"{requester:#06x}/{tag:#x} to port {target}"
                         for (requester, tag), target in sorted(self.tags.busy.items()))
        lines.append(f"reads in flight: {busy or 'none'}")
        return "\n  ".join(lines)

    async def wait_quiet(self, limit: int = DRAIN_LIMIT):
        start = self.env.cycle
        while not self.quiet_now():
            if self.env.cycle - start > limit:
                self.env.error(f"senders not idle after {limit} cycles:\n  {self.report()}")
            await self.env.cycles(1)

    def quiet_now(self) -> bool:
        return (all(sender.pending() == 0 for sender in self.senders)
                and all(not completer.due for completer in self.completers.values())
                and not self.acks_due and not self.turn_off_waiting)

    def summary(self) -> str:
        kinds = ", ".join(f"{kind} {count}" for kind, count in sorted(self.kinds.items()))
        return (f"issued per port {self.issued}; {kinds}; split reads {self.tags.split_reads}, "
                f"interleaved completions {self.tags.interleaved}")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
def setup_writes(rng) -> list[bytes]:
    """The test topology, then error reporting and SERR# enables drawn for the stream."""
    writes = build.setup_writes()
    for index in range(5):
        bus, device, type1 = (build.UP_BUS, 0, False) if index == 0 else (build.INTERNAL_BUS, index - 1, True)
        enables = rng.choice((0, DEV_COR | DEV_UR, DEV_NONFATAL | DEV_FATAL, DEV_COR | DEV_NONFATAL | DEV_FATAL | DEV_UR))
        command = build.CMD_ALL | (CMD_SERR if rng.random() < 0.6 else 0)
        control = (BC_SERR << 16) if rng.random() < 0.7 else 0
        writes += [
            build.cfg_write(bus, device, 0, REG_LINK_CTL2, rng.randrange(0x40), type1=type1, first_be=0x1),
            build.cfg_write(bus, device, 0, REG_DEV_CTL, (build.DEV_CONTROL_512 & 0xF0) | enables, type1=type1,
                            first_be=0x1),
            build.cfg_write(bus, device, 0, REG_CMD_STATUS, command, type1=type1, first_be=0x3),
            build.cfg_write(bus, device, 0, REG_BRIDGE_CTL, control, type1=type1, first_be=0x4),
        ]
    return [build.retag(write, 0x40 + index) for index, write in enumerate(writes)]


def watch_windows(env):
    """Check every limit the core advertises against the largest window it may grant.

    The window is taken against the credits the partner has spent so far,
    which include TLPs the core has not yet received, so it is never above
    the true one.
    """
    acked = {}

    def window(port: int, cls: int, hdr: int, data: int):
        counter = env.ports[port].link.core_view[cls]
        if counter is None:
            return None
        return (hdr - counter.hdr_used) % HDR_MOD, (data - counter.data_used) % DATA_MOD

    for agent in env.ports:
        earlier = agent.link.on_core_limit

        def check(port, cls, hdr, data, earlier=earlier):
            earlier(port, cls, hdr, data)
            acked[(port, cls)] = (hdr, data)
            seen = window(port, cls, hdr, data)
            most = MAX_WINDOW[port][cls]
            if seen is not None and (seen[0] > most[0] or seen[1] > most[1]):
                env.error(f"port {port} {CLS_NAMES[cls]}: the core advertises a window of {seen} credits in "
                          f"cycle {env.cycle}, above the {most} it may grant")
            grown = {}
            for (other, other_cls), limits in acked.items():
                if other and other_cls != CLS_NP:
                    seen = window(other, other_cls, *limits)
                    if seen is not None and seen[0] > 1:
                        grown[f"{CLS_NAMES[other_cls]} {other}"] = seen
            steps = sum(headers - 1 for headers, _ in grown.values())
            if steps > POOL_STEPS:
                env.error(f"the core advertises {steps} grown header steps on ports 1 to 4 in cycle {env.cycle}, "
                          f"above the pool of {POOL_STEPS}: windows {grown}")
        agent.link.on_core_limit = check


async def streams(dut, name: str, body, random_partners: bool = True):
    """Run a case on several random streams, with a block reset between them.

    The starvation checks need partners that return credits at the link rate,
    so that a queue which may move does so within a quarter of the hold.
    """
    env = Env(dut, watchdog=CASE_WATCHDOG * STREAMS)
    board = ErrorScoreboard(env.model, log=env.log)
    board.seen = env.scoreboard.seen
    env.scoreboard = board
    watch_windows(env)
    env.config = RawConfig(env)
    traffic = None
    for stream in range(STREAMS):
        rng = random.Random(f"{name}:{cocotb.RANDOM_SEED}:{stream}")
        for agent in env.ports if random_partners else ():
            agent.link.partner_init = {
                CLS_P: (rng.choice((4, 8, 32)), rng.choice((0, 64, 128, 512))),
                CLS_NP: (rng.choice((2, 4, 16)), rng.choice((0, 8, 64))),
                CLS_CPL: (rng.choice((4, 8, 32)), rng.choice((0, 64, 128, 512))),
            }
        if traffic is None:
            await env.start()
        else:
            traffic.pump.task.cancel()
            traffic.forget()
            await env.block_reset()
        await env.wait_link_up(limit=20_000)
        env.setup = setup_writes(rng)
        for write in env.setup:
            env.send(0, write)
        await env.drain(limit=40_000)
        traffic = Traffic(env, rng)
        env.log.info(f"{name} stream {stream}: partner credits " +
                     "; ".join(f"port {agent.port} {agent.link.partner_init}" for agent in env.ports))
        await body(env, traffic)


async def run_for(env, traffic, cycles: int, shake_every: int = 2_000):
    traffic.running = True
    end = env.cycle + cycles
    while env.cycle < end:
        traffic.shake()
        await env.cycles(min(shake_every, end - env.cycle))


async def check_registers(env):
    """Status, error controls and every counter of the five bridges, each read checked against the model."""
    for index in range(5):
        for register in (REG_CMD_STATUS, REG_IO_SECSTATUS, REG_BRIDGE_CTL, REG_DEV_CTL, REG_LINK_CTL2,
                         REG_CNT_FDROP, REG_CNT_FUR):
            await read_register(env, index, register)

        # A count just before an upstream link-down may be discarded with its TLP
        for register, name in ((REG_CNT_MALFORM, "malformed"), (REG_CNT_UNSUPP, "unsupported")):
            value = await read_register(env, index, register) & 0xFFFF
            low, high = env.model.errors.counter_range(index, name)
            assert low <= value <= high, f"bridge {index} {name} counter reads {value}, the model counts {low} to {high}"
    await read_register(env, 0, REG_CAPTURED)


async def finish(env, traffic, name: str, start_cycle: int):
    """Stop the traffic, drain every expected TLP and check windows, registers and answers."""
    traffic.running = False
    await traffic.wait_quiet()
    env.set_backpressure(0.0)
    env.set_pauses(0.0)
    await env.drain(limit=DRAIN_LIMIT)
    await check_registers(env)
    await env.drain(limit=DRAIN_LIMIT)
    await env.cycles(300)
    env.finish()
    check_credits(env)
    left = ", ".join(f"{requester:#06x}/{tag:#x} to port {target}"
                     for (requester, tag), target in sorted(traffic.tags.busy.items()))
    assert not left, f"{name}: reads never completed: {left}"
    overflows = env.model.counters["overflow"]
    assert not any(overflows), f"{name}: receiver overflows {overflows} from partners that kept to the credits"
    scoreboard = env.scoreboard
    passes = ", ".join(f"{CLS_NAMES[later]} past {CLS_NAMES[earlier]} {count}"
                       for (earlier, later), count in sorted(scoreboard.pass_counts().items()))
    env.log.info(f"{name}: {env.cycle - start_cycle} cycles, {traffic.summary()}")
    env.log.info(f"{name}: scoreboard {scoreboard.report()}; passes seen: {passes or 'none'}; "
                 f"errors {env.model.errors.describe()}")


# -----------------------------------------------------------------------------
# Traffic mix
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_mix(dut):
    """Every port, class and window at random sizes, with messages, backpressure, pauses and split completions."""
    async def body(env, traffic):
        traffic.messages = True
        start = env.cycle
        await run_for(env, traffic, MIX_CYCLES)
        await finish(env, traffic, "mix", start)
    await streams(dut, "test_random_mix", body)


@cocotb.test()
async def test_random_mix_malformed(dut):
    """The traffic mix with one TLP in fifty malformed, over Max_Payload_Size or across 4 KB."""
    async def body(env, traffic):
        traffic.malformed = 0.02
        traffic.messages = True
        start = env.cycle
        await run_for(env, traffic, MIX_CYCLES)
        await finish(env, traffic, "mix with malformed TLPs", start)
    await streams(dut, "test_random_mix_malformed", body)


# -----------------------------------------------------------------------------
# Starvation episodes
# -----------------------------------------------------------------------------
async def spend(env, traffic, hold, port: int, cls: int, what: str):
    """Wait until the held partner can take no queued TLP of the class.

    That is when its headers are gone, or when its data credits are too few
    for the TLPs queued, which shows as no launch for two credit loops.
    """
    start = env.cycle
    launched = hold.launched()
    quiet_since = env.cycle
    while True:
        left = hold.available()
        queued = any(expect.cls == cls for expect in env.model.pending[port])
        if hold.launched() != launched or not queued:
            launched = hold.launched()
            quiet_since = env.cycle
        if left is not None and (left[0] == 0 or env.cycle - quiet_since > SPENT_QUIET):
            return left
        if env.cycle - start > EXHAUST_LIMIT:
            env.error(f"timeout after {EXHAUST_LIMIT} cycles waiting for {what} to be spent, {left} left, "
                      f"reads in flight {len(traffic.tags.busy)}:\n  {traffic.report()}")
        await env.cycles(1)


def required_flows(port: int, cls: int):
    flows = [(egress, other) for egress in range(5) for other in range(3) if egress != port]
    return flows + [(port, other) for other in PASSES[cls]]


async def starve(env, traffic, port: int, cls: int):
    """Hold one class of one port past its partner's last header and check that the rest moves."""
    name = f"{CLS_NAMES[cls]} of port {port}"
    hold = CreditHold(env, port, cls)
    traffic.starved = (port, cls)
    traffic.focus = port
    if cls == CLS_CPL:
        traffic.rate[port] = 0.6
    hold.start()
    paused = traffic.completers[port] if cls == CLS_NP else None
    if paused is not None:
        paused.pause()
    left = await spend(env, traffic, hold, port, cls, f"the partner credits of {name}")
    launched = hold.launched()
    traffic.focus = None

    # Each queued flow that may pass the held class must move in every quarter
    problems = []
    model = env.model
    for quarter in range(QUARTERS):
        waiting = {flow for flow in required_flows(port, cls)
                   if any(expect.cls == flow[1] for expect in model.pending[flow[0]])}
        before = [list(row) for row in traffic.count.tx]
        traffic.shake()
        if cls == CLS_CPL:
            traffic.rate[port] = 0.6
        await env.cycles(HOLD_QUARTER)
        stuck = [flow for flow in waiting if traffic.count.tx[flow[0]][flow[1]] == before[flow[0]][flow[1]]]
        if stuck:
            problems.append(f"quarter {quarter}: " + ", ".join(
                f"{CLS_NAMES[flow[1]]} to port {flow[0]}" for flow in sorted(stuck)))
    sent = (hold.launched() - launched) % 256
    if sent and left[0] == 0:
        problems.append(f"{sent} TLPs of the held class sent")
    queued = sum(1 for expect in model.pending[port] if expect.cls == cls)
    env.log.info(f"starved {name} for {env.cycle - hold.start_cycle} cycles with {queued} queued")

    hold.release()
    if paused is not None:
        paused.resume()
    traffic.starved = None
    assert not problems, f"starving {name}, queued flows stopped: " + "; ".join(problems)


@cocotb.test()
async def test_random_starvation(dut):
    """One episode per stream, holding one class of one port while random traffic goes on."""
    async def body(env, traffic):
        rng = traffic.rng
        start = env.cycle
        cases = [(port, cls) for port in range(5) for cls in range(3)]
        rng.shuffle(cases)
        await run_for(env, traffic, 2_000)
        for port, cls in cases[:1]:
            await starve(env, traffic, port, cls)
            await run_for(env, traffic, 2_000)
        await finish(env, traffic, "starvation", start)
    await streams(dut, "test_random_starvation", body, random_partners=False)


# -----------------------------------------------------------------------------
# Link-down
# -----------------------------------------------------------------------------
class Hold:
    """A partner whose receive buffers of some classes stay full.

    Its UpdateFCs for those classes are kept and sent in order at release, or
    forgotten when the link falls, because the new link starts from InitFC.
    """

    def __init__(self, env, port: int, classes):
        self.env = env
        self.link = env.ports[port].link
        self.classes = set(classes)
        self.kept = []
        kept = []
        for event in self.link.events:
            if event[2] in self.classes and not event[5]:
                self.kept.append(event[:5])
            else:
                kept.append(event)
        heapq.heapify(kept)
        self.link.events = kept
        self.link.schedule_pfc = self._schedule

    def _schedule(self, cycle, cls, hdr, data, init=False):
        if cls in self.classes and not init:
            self.kept.append((cycle, next(self.link.sequence), cls, hdr, data))
            return
        type(self.link).schedule_pfc(self.link, cycle, cls, hdr, data, init)

    def available(self, cls: int):
        counter = self.link.partner_view[cls]
        return None if counter is None else counter.available()

    def release(self):
        del self.link.schedule_pfc
        for cycle, _, cls, hdr, data in sorted(self.kept):
            self.link.schedule_pfc(max(cycle, self.env.cycle), cls, hdr, data)
        self.kept = []

    def forget(self):
        del self.link.schedule_pfc
        self.kept = []


async def read_flush_counters(env, port: int):
    bridge_id = PcieId(build.INTERNAL_BUS, port - 1, 0)
    flush = env.model.flush
    for name, register in (("flush_drop", REG_FLUSH_DROP), ("flush_ur", REG_FLUSH_UR)):
        value = await env.config.config_read(bridge_id, register)
        low, high = flush.counter_range(name, port)
        assert low <= (value & 0xFFFF) <= high, \
            f"bridge {port} {name} reads {value & 0xFFFF}, the model counts {low} to {high}"


@cocotb.test()
async def test_random_link_down(dut):
    """Downstream links fall under random traffic with mixed classes queued, then return."""
    async def body(env, traffic):
        rng = traffic.rng
        start = env.cycle
        for agent in env.ports:
            earlier = agent.link.on_link_down

            def fallen(port, earlier=earlier):
                earlier(port)
                if port:
                    traffic.link_fell(port)
            agent.link.on_link_down = fallen

        await run_for(env, traffic, 1_500)
        for port in rng.sample(DOWN, 2):
            link = env.ports[port].link
            classes = [cls for cls in range(3) if rng.random() < 0.7] or [CLS_P]
            hold = Hold(env, port, classes)
            traffic.focus = port
            await run_for(env, traffic, rng.randint(300, 1_500), shake_every=500)
            traffic.focus = None
            queued = [sum(1 for expect in env.model.pending[port] if expect.cls == cls) for cls in range(3)]
            env.log.info(f"port {port} falls with {queued} queued (P, NP, CPL), updates of "
                         f"{[CLS_NAMES[cls] for cls in classes]} held")
            link.drop(rng.randint(1, 60))
            await env.wait_until(lambda: not link.up, 100, f"port {port} link to fall")
            hold.forget()
            await env.wait_until(lambda: link.up, 20_000, f"port {port} link to return")
            await run_for(env, traffic, rng.randint(1_000, 3_000))
        traffic.running = False
        await traffic.wait_quiet()
        await env.drain(limit=DRAIN_LIMIT)
        for port in DOWN:
            await read_flush_counters(env, port)
        await finish(env, traffic, "link-down", start)

        # The next stream's reset must not reach this one
        for agent in env.ports:
            agent.link.on_link_down = env.ports[agent.port]._link_down
    await streams(dut, "test_random_link_down", body)


# -----------------------------------------------------------------------------
# Window rewrite with TLPs queued
# -----------------------------------------------------------------------------
def window_steps(port: int):
    """One-register rewrites of a downstream bridge's windows, with the ranges they open.

    Moved windows stay inside the upstream bridge's windows, and the upper
    32 bits of the prefetchable window are left as they are.
    """
    bridge = build.DOWNSTREAM[port]
    registers = build.window_registers(bridge)
    mem_base = bridge["mem"][0]
    pref_base = bridge["pref"][0]
    upper = pref_base & ~0xFFFF_FFFF
    moved_mem = (0x8400_0000 + (port - 1) * 0x0040_0000, 0x8400_0000 + port * 0x0040_0000 - 1)
    low = 0x3000_0000 if upper else 0xE000_0000
    moved_pref = (upper | (low + (port - 1) * 0x0100_0000), upper | (low + port * 0x0100_0000 - 1))
    moved_io = (0x5000, 0x5FFF)

    def mem(base, limit):
        return (((limit >> 16) & 0xFFF0) << 16) | ((base >> 16) & 0xFFF0)

    def pref(base, limit):
        return (((limit >> 16) & 0xFFF0) << 16) | ((base >> 16) & 0xFFF0) | 0x0001_0001

    def io(base, limit):
        return (((limit >> 8) & 0xF0) << 8) | ((base >> 8) & 0xF0) | 0x0101

    return [
        ("memory limit shrunk", 0x08, mem(mem_base, mem_base + 0xF_FFFF), {}),
        ("memory window moved", 0x08, mem(*moved_mem), {"mem": [moved_mem]}),
        ("memory window closed", 0x08, mem(0xFFF0_0000, 0), {}),
        ("prefetchable window moved", 0x09, pref(*moved_pref), {"mem": [moved_pref]}),
        ("prefetchable limit rewritten", 0x09, pref(pref_base, pref_base + 0xF_FFFF), {}),
        ("I/O window moved", 0x07, io(*moved_io), {"io": [moved_io]}),
    ], registers


async def rewrite(env, traffic, port: int, register: int, value: int):
    """Write one register of a downstream bridge, ports 1 to 4 keeping to the upstream meanwhile.

    TLPs from ports 1 to 4 are not ordered against a configuration write on
    port 0, so none goes to a downstream port from a TLP time before the write
    until its completion has left.
    """
    traffic.rewriting = True
    await env.cycles(REWRITE_GUARD)
    await write_register(env, port, register, value)
    await env.cycles(QUIET_AFTER_UP)
    traffic.rewriting = False


@cocotb.test()
async def test_random_window_rewrite(dut):
    """Windows of downstream bridges rewritten while random writes for them wait on held posted credits."""
    async def body(env, traffic):
        rng = traffic.rng
        start = env.cycle
        await run_for(env, traffic, 1_000)
        steps = []
        for port in DOWN:
            changes, registers = window_steps(port)
            steps += [(port, change, registers) for change in changes]
        rng.shuffle(steps)
        for port, (what, register, value, opened), registers in steps[:2]:
            traffic.no_requests_to = port
            await env.wait_until(lambda: not any(expect.source == 0 and expect.cls == CLS_NP
                                                 for expect in env.model.pending[port]),
                                 DRAIN_LIMIT, f"port 0's requests to port {port} to leave")
            hold = CreditHold(env, port, CLS_P)
            hold.start()
            traffic.starved = (port, CLS_P)
            traffic.focus = port
            traffic.running = True
            await spend(env, traffic, hold, port, CLS_P, f"the posted credits of port {port}'s partner")
            await run_for(env, traffic, rng.randint(200, 800), shake_every=400)
            queued = [sum(1 for expect in env.model.pending[port] if expect.cls == cls) for cls in range(3)]
            env.log.info(f"bridge {port}: {what} with {queued} queued (P, NP, CPL)")
            traffic.moved[port] = opened
            await rewrite(env, traffic, port, register, value)
            await run_for(env, traffic, rng.randint(400, 1_200), shake_every=400)
            hold.release()
            traffic.starved = None
            traffic.focus = None
            traffic.no_requests_to = None
            await run_for(env, traffic, rng.randint(400, 1_000))
            await rewrite(env, traffic, port, register, registers[register])
            traffic.moved.pop(port, None)
            await run_for(env, traffic, 500)
        await finish(env, traffic, "window rewrite", start)
    await streams(dut, "test_random_window_rewrite", body, random_partners=False)


# -----------------------------------------------------------------------------
# Block reset and upstream link-down under traffic
# -----------------------------------------------------------------------------
def first_access(env) -> dict:
    """The first setup write on port 0 and an upstream write on ports 1 to 4, waiting for link-up.

    The downstream writes are unsupported, because Bus Master Enable is back
    at 0, but each must be taken in its port's first link_up cycle.
    """
    offers = {0: env.send(0, env.setup[0])}
    for port in DOWN:
        write = build.mem_write(HOST_MEM32[0] + 0x40 * port, bytes(4), build.endpoint_id(port), tag=0xE0 + port)
        offers[port] = env.send(port, write)
    return offers


async def recover(env, traffic, what: str, sticky: bool = False):
    """Links down, the first access in each first link_up cycle, then the topology again.

    After the upstream link-down the Link Control 2 writes are left out, so
    the read-back at the end of the stream shows what the reset kept.
    """
    await env.wait_until(lambda: not any(agent.up for agent in env.ports), 200, f"every link to fall after {what}")
    traffic.forget()
    offers = first_access(env)
    await env.wait_link_up(limit=20_000)
    await env.cycles(2)
    for port, offer in offers.items():
        up_cycle = env.ports[port].link.up_cycle
        assert offer.accepted == up_cycle, (
            f"after {what}, port {port} took its first TLP in cycle {offer.accepted}, link_up rose in {up_cycle}")
    for write in env.setup[1:]:
        if not (sticky and decode(write).register == REG_LINK_CTL2):
            env.send(0, write)
    await env.drain(limit=40_000)


@cocotb.test()
async def test_random_resets(dut):
    """A block reset and an upstream link-down, each in mid-traffic and followed by checked traffic."""
    async def body(env, traffic):
        rng = traffic.rng
        traffic.messages = True
        start = env.cycle
        await run_for(env, traffic, rng.randint(1_500, 4_000), shake_every=500)
        queued = env.model.pending_count()
        traffic.forget()
        await env.block_reset()
        env.log.info(f"block reset with {queued} TLPs queued")
        await recover(env, traffic, "the block reset")

        await run_for(env, traffic, rng.randint(1_500, 4_000), shake_every=500)
        queued = env.model.pending_count()
        traffic.forget()
        upstream = env.ports[0].link
        upstream.drop(rng.randint(1, 40))
        env.log.info(f"upstream link-down with {queued} TLPs queued")
        await recover(env, traffic, "the upstream link-down", sticky=True)

        await run_for(env, traffic, rng.randint(3_000, 6_000))
        await finish(env, traffic, "resets", start)
    await streams(dut, "test_random_resets", body)
