# =============================================================================
# link.py : data link layer model of one port
# =============================================================================

import heapq
import itertools
import random

from .stream import Pin, Probe, credit_need

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
HDR_MOD      = 1 << 8
DATA_MOD     = 1 << 12
CREDIT_LOOP  = 240                               # cycles, release to reuse
TRAIN_CYCLES = 16
FC_PERIOD    = 18_000                            # cycles, 30 us UpdateFC timer
CLASSES      = (0, 1, 2)
CLASS_NAMES  = ("P", "NP", "CPL")
LIMIT_NAMES  = (("ph", "pd"), ("nph", "npd"), ("cplh", "cpld"))

DOWN, TRAIN, INIT, UP = "down", "train", "init", "up"


class CreditCounter:
    """One class of credits seen from the transmitter: limit and consumed."""

    def __init__(self, hdr: int = 0, data: int = 0):
        self.hdr_infinite = hdr == 0
        self.data_infinite = data == 0
        self.hdr_limit = hdr % HDR_MOD
        self.data_limit = data % DATA_MOD
        self.hdr_used = 0
        self.data_used = 0

    def update(self, hdr: int, data: int):
        if not self.hdr_infinite:
            self.hdr_limit = hdr % HDR_MOD
        if not self.data_infinite:
            self.data_limit = data % DATA_MOD

    def covers(self, data: int) -> bool:
        hdr_ok = self.hdr_infinite or (self.hdr_limit - self.hdr_used) % HDR_MOD >= 1
        data_ok = self.data_infinite or (self.data_limit - self.data_used) % DATA_MOD >= data
        return hdr_ok and data_ok

    def consume(self, data: int):
        self.hdr_used = (self.hdr_used + 1) % HDR_MOD
        self.data_used = (self.data_used + data) % DATA_MOD

    def available(self) -> tuple[int, int]:
        return ((self.hdr_limit - self.hdr_used) % HDR_MOD, (self.data_limit - self.data_used) % DATA_MOD)


# -----------------------------------------------------------------------------
# Link model
# -----------------------------------------------------------------------------
class LinkModel:
    def __init__(self, dut, port: int):
        self.port = port
        prefix = f"p{port}_"
        self.link_up_pin = Pin(getattr(dut, f"i_{prefix}link_up"))
        self.link_enable = Probe(getattr(dut, f"o_{prefix}link_enable"))
        self.hot_reset = Probe(getattr(dut, f"o_{prefix}hot_reset")) if port else None
        self.limits = [(Probe(getattr(dut, f"o_{prefix}cl_{hdr}")), Probe(getattr(dut, f"o_{prefix}cl_{data}")))
                       for hdr, data in LIMIT_NAMES]
        self.updfc_req = Probe(getattr(dut, f"o_{prefix}updfc_req"))
        self.updfc_ack = Pin(getattr(dut, f"i_{prefix}updfc_ack"))
        self.pfc_valid = Pin(getattr(dut, f"i_{prefix}pfc_valid"))
        self.pfc_init = Pin(getattr(dut, f"i_{prefix}pfc_init"))
        self.pfc_cls = Pin(getattr(dut, f"i_{prefix}pfc_cls"))
        self.pfc_hdr = Pin(getattr(dut, f"i_{prefix}pfc_hdr"))
        self.pfc_data = Pin(getattr(dut, f"i_{prefix}pfc_data"))

        # Settings
        self.train_cycles = TRAIN_CYCLES
        self.loop = CREDIT_LOOP
        self.update_delay = CREDIT_LOOP
        self.partner_init = {0: (32, 512), 1: (16, 64), 2: (32, 512)}
        self.ack_delay = (0, 2)
        self.hold_down = False
        self.drop_cycles = 0
        self.drop_at = None
        self.partner = None
        self.late_drop = None                    # (fewest, most) cycles link_up outlives link_enable
        self.check_growth = False

        # Hooks
        self.on_error = None
        self.on_link_up = None
        self.on_link_down = None
        self.on_close = None
        self.on_core_limit = None

        self.sequence = itertools.count()
        self._clear()
        self.up_cycle = -1
        self.up_count = 0
        self.down_cycle = -1
        self.down_count = 0
        self.enable_seen = 0
        self.enable_rise = -1
        self.enable_fall = -1
        self.hot_reset_seen = 0
        self.hot_reset_cycles = 0
        self.ack_log = []
        self.closings = []

    def _clear(self):
        self.state = DOWN
        self.timer = 0
        self.events = []
        self.init_queue = []
        self.req_seen = 0
        self.ack_now = 0
        self.ack_wait = {}
        self.delivered = []
        self.core_view = [None, None, None]
        self.partner_view = [None, None, None]
        self.partner_alloc = [[0, 0] for _ in CLASSES]
        self.last_sent = {}
        self.core_initial = None
        self.updates = []
        self.next_periodic = 0
        self.closing = False
        self.after_reset = False
        self.drop_due = None
        self.heard = [None, None, None]

    # -------------------------------------------------------------------------
    # Credit views
    # -------------------------------------------------------------------------
    @property
    def up(self) -> bool:
        return self.state == UP

    def drop(self, cycles: int = 1, train_cycles: int | None = None, at: int | None = None):
        """Surprise link-down in the next cycle, or in cycle at, for at least a number of cycles.

        The link then returns as soon as link_enable allows, after
        train_cycles of training (the default when None).
        """
        self.drop_at = (at, max(cycles, 1))
        if train_cycles is not None:
            self.train_cycles = train_cycles

    def gate(self, tlp: bytes) -> bool:
        """Partner side: a TLP may go to the core only within the core's credits."""
        cls, data = credit_need(tlp)
        if cls is None:
            return True
        counter = self.core_view[cls]
        if counter is None or not counter.covers(data):
            return False
        counter.consume(data)
        return True

    def tx_start(self, cycle: int, first_beat: bytes):
        """Core side: a TLP may start only within the partner's credits."""
        cls, data = credit_need(first_beat)
        if cls is None:
            self.on_error(f"port {self.port} tx: reserved Fmt/Type {first_beat[0]:#04x} in cycle {cycle}")
            return
        counter = self.partner_view[cls]
        if counter is None:
            self.on_error(f"port {self.port} tx: TLP in cycle {cycle} before InitFC of class {CLASS_NAMES[cls]}")
            return
        if not counter.covers(data):
            hdr_avail, data_avail = counter.available()
            self.on_error(f"port {self.port} tx: {CLASS_NAMES[cls]} credit overdrawn in cycle {cycle}: "
                          f"needs 1/{data}, partner limit leaves {hdr_avail}/{data_avail}")
        counter.consume(data)

    def tx_done(self, cycle: int, tlp: bytes):
        """Partner received a TLP; it frees the buffer one credit loop later."""
        cls, data = credit_need(tlp)
        if cls is None:
            return
        if self.partner is not None:
            self.partner.tx_tlp(tlp)
            return
        alloc = self.partner_alloc[cls]
        hdr_init, data_init = self.partner_init[cls]
        alloc[0] += 1
        alloc[1] += data

        # Infinite counters carry zero in every UpdateFC
        if hdr_init or data_init:
            self.schedule_pfc(cycle + self.loop, cls, alloc[0] if hdr_init else 0, alloc[1] if data_init else 0)

    def schedule_pfc(self, cycle: int, cls: int, hdr: int | None, data: int | None, init: bool = False):
        """Queue an InitFC or UpdateFC; an UpdateFC without values repeats the last one sent."""
        if hdr is not None:
            hdr, data = hdr % HDR_MOD, data % DATA_MOD
        heapq.heappush(self.events, (cycle, next(self.sequence), cls, hdr, data, init))

    # -------------------------------------------------------------------------
    # Per-cycle
    # -------------------------------------------------------------------------
    def drive(self, cycle: int, in_reset: bool):
        if self.drop_at is not None and (self.drop_at[0] is None or cycle >= self.drop_at[0]):
            self.drop_cycles = self.drop_at[1]
            self.drop_at = None
        surprise = self.hold_down or bool(self.drop_cycles)
        enabled = self.enable_seen and not surprise
        if self.drop_cycles:
            self.drop_cycles -= 1

        # A closing link keeps link_up until its own time, also when link_enable returns first
        holding = self.closing and cycle < self.drop_due and not surprise
        if self.state != DOWN and (not enabled or self.closing) and not holding:
            was_up = self.state == UP
            self._clear()
            self.link_up_pin.set(0)
            if was_up:
                self.down_cycle = cycle
                self.down_count += 1
            if self.on_link_down is not None:
                self.on_link_down(self.port)
        elif self.state == DOWN and enabled:
            self.state = TRAIN
            self.timer = self.train_cycles
        elif self.state == TRAIN:
            self.timer -= 1
            partner_ready = self.partner is None or self.partner.init_values() is not None
            if self.timer <= 0 and partner_ready:
                self.state = INIT
                values = self.partner_init if self.partner is None else self.partner.init_values()
                for cls in CLASSES:
                    hdr, data = values[cls]
                    self.init_queue.append((cls, hdr, data))
                    self.partner_alloc[cls] = [hdr, data]
        elif self.state == INIT and not self.init_queue and self.core_initial is not None:
            self.state = UP
            self.link_up_pin.set(1)
            self.up_cycle = cycle
            self.next_periodic = cycle + FC_PERIOD
            self.up_count += 1
            if self.on_link_up is not None:
                self.on_link_up(self.port)

        # Every finite class is updated at least once per timer period, also when idle
        if self.state == UP and self.partner is None and cycle >= self.next_periodic:
            self.next_periodic = cycle + FC_PERIOD
            for cls in CLASSES:
                hdr_init, data_init = self.partner_init[cls]
                if hdr_init or data_init:
                    # Repeat the last value sent, taken when the refresh is
                    # sent: the allocation already counts buffers whose update
                    # is still on its way round the loop, and an update due in
                    # this cycle goes out first, so a value taken now would
                    # follow it and take the limit backwards.
                    self.schedule_pfc(cycle, cls, None, None)

        self.link_up_pin.set(int(self.state == UP))
        self._drive_pfc(cycle)
        self._drive_ack(cycle)

    def _drive_pfc(self, cycle: int):
        if self.init_queue:
            cls, hdr, data = self.init_queue.pop(0)
            self._pulse(cls, hdr, data, True)
            return
        if self.state == UP and self.events and self.events[0][0] <= cycle:
            _, _, cls, hdr, data, init = heapq.heappop(self.events)
            if hdr is None:
                hdr, data = self.last_sent.get(cls, self.partner_init[cls])
            self._pulse(cls, hdr, data, init)
            return
        self.pfc_valid.set(0)

    def _pulse(self, cls: int, hdr: int, data: int, init: bool):
        self.pfc_valid.set(1)
        self.pfc_init.set(int(init))
        self.pfc_cls.set(cls)
        self.pfc_hdr.set(hdr % HDR_MOD)
        self.pfc_data.set(data % DATA_MOD)
        self.last_sent[cls] = (hdr, data)
        self.delivered.append((cls, hdr, data, init))

    def _drive_ack(self, cycle: int):
        ack = 0
        if self.state == UP:
            for cls in CLASSES:
                if not (self.req_seen >> cls) & 1:
                    self.ack_wait.pop(cls, None)
                    continue
                due = self.ack_wait.setdefault(cls, cycle + random.randint(*self.ack_delay))
                if cycle >= due:
                    ack |= 1 << cls
                    del self.ack_wait[cls]
        self.ack_now = ack
        self.updfc_ack.set(ack)

    def sample(self, cycle: int, resetting: bool = False):
        # Hot reset holds the link in reset, so it acts as link_enable low
        enable = self.link_enable.read()
        self.hot_reset_seen = self.hot_reset.read() if self.hot_reset is not None else 0
        if self.hot_reset_seen:
            self.hot_reset_cycles += 1
            enable = 0
        if enable and not self.enable_seen:
            self.enable_rise = cycle
        elif self.enable_seen and not enable:
            self.enable_fall = cycle
            if self.state == UP and self.late_drop is not None and not self.closing:
                self._close(cycle, resetting)
        self.enable_seen = enable

        # Partner credits now visible to the core
        for cls, hdr, data, init in self.delivered:
            if init:
                self.partner_view[cls] = CreditCounter(hdr, data)
            elif self.partner_view[cls] is not None:
                self.partner_view[cls].update(hdr, data)
        self.delivered = []

        # Initial advertisement, presented while link_up is low
        if self.state == INIT and self.core_initial is None:
            self.core_initial = [self._read_limit(cls) for cls in CLASSES]
            self.heard = list(self.core_initial)
            for cls, (hdr, data) in enumerate(self.core_initial):
                self.core_view[cls] = CreditCounter(hdr, data)
                if self.on_core_limit is not None:
                    self.on_core_limit(self.port, cls, hdr, data)
            if self.partner is not None:
                self.partner.core_init(self.core_initial)

        # UpdateFC sent with the limits of the acknowledge cycle. An acknowledge
        # can meet a request that a reset has just withdrawn, and the core
        # ignores it, so its limits are not held to growth.
        request = self.updfc_req.read()
        if self.ack_now:
            for cls in CLASSES:
                if (self.ack_now >> cls) & 1:
                    hdr, data = self._read_limit(cls)
                    if (request >> cls) & 1:
                        self._check_growth(cycle, cls, hdr, data)
                    if self.on_core_limit is not None:
                        self.on_core_limit(self.port, cls, hdr, data)
                    self.ack_log.append((cycle, cls, hdr, data))
                    self._core_update(cycle, cls, hdr, data)
        # An acknowledged request falls next cycle, so it is not acknowledged twice
        self.req_seen = request & ~self.ack_now if self.state == UP else 0

    def _close(self, cycle: int, resetting: bool):
        """link_enable fell with link_up high: the link layer notices it only some cycles later.

        Until then link_up stays high, the partner goes on offering what it
        was sending within the old credits, and its UpdateFCs still arrive.
        """
        self.closing = True
        self.after_reset = resetting
        self.drop_due = cycle + random.randint(*self.late_drop)
        self.closings.append((cycle, self.drop_due))
        if self.on_close is not None:
            self.on_close(self.port)

    def _check_growth(self, cycle: int, cls: int, hdr: int, data: int):
        """An UpdateFC never takes the partner's limit below one it has already heard."""
        heard = self.heard[cls]
        self.heard[cls] = (hdr, data)
        if not self.check_growth or heard is None:
            return
        if (hdr - heard[0]) % HDR_MOD > HDR_MOD // 2 or (data - heard[1]) % DATA_MOD > DATA_MOD // 2:
            self.on_error(f"port {self.port}: {CLASS_NAMES[cls]} limit {hdr}/{data} sent in an UpdateFC in cycle "
                          f"{cycle}, after {heard[0]}/{heard[1]} on the same link")

    def _read_limit(self, cls: int) -> tuple[int, int]:
        hdr, data = self.limits[cls]
        return hdr.read(), data.read()

    def _core_update(self, cycle: int, cls: int, hdr: int, data: int):
        self.updates.append((cycle + self.update_delay, cls, hdr, data))

    def advance_partner(self, cycle: int):
        """Apply core UpdateFCs that have reached the partner."""
        while self.updates and self.updates[0][0] <= cycle:
            _, cls, hdr, data = self.updates.pop(0)
            if self.core_view[cls] is not None:
                self.core_view[cls].update(hdr, data)
            if self.partner is not None:
                self.partner.core_update(cls, hdr, data)
