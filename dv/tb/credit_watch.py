# =============================================================================
# credit_watch.py : advertised limits and UpdateFC checked every cycle
# =============================================================================

from model.switch_model import CAP_CELLS, GROWTH_STEP, INIT_CREDITS, reserved_cells

from .link import CLASS_NAMES, HDR_MOD, DATA_MOD, UP
from .stream import CLS_CPL, CLS_P

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
GROWABLE     = (CLS_P, CLS_CPL)
POOL_STEPS   = 12
SPACING      = 16                                # cycles after an acknowledge
SPACING_P0   = 4                                 # posted class of port 0


def cap_window(port: int, cls: int) -> tuple[int, int]:
    """Largest window of a growable class within its cap of cells."""
    hdr, data = INIT_CREDITS[port][cls]
    while reserved_cells(hdr + 1, data + GROWTH_STEP[1]) <= CAP_CELLS[port]:
        hdr += GROWTH_STEP[0]
        data += GROWTH_STEP[1]
    return hdr, data


class CreditWatch:
    """Checks each port's limits and UpdateFC requests in the sample phase of every cycle.

    From the rise of link_enable to the first link_up cycle the limits must be
    the initial advertisement. While the link is up, the window of each
    growable class of ports 1 to 4 (limit less received plus still stored)
    never exceeds its cap, the steps of all those classes never exceed the
    pool, and a limit that differs from the one last acknowledged raises
    updfc_req by the cycle the interface specification gives. updfc_req stays
    high until acknowledged, and is low while the link is down.
    """

    def __init__(self, env, ports=range(5)):
        self.env = env
        self.ports = list(ports)
        self.errors = []
        self.max_window = {(port, cls): (0, 0) for port in self.ports for cls in GROWABLE}
        self.max_steps = 0
        self.changes = {port: [] for port in self.ports}
        self.fresh = {port: False for port in self.ports}
        self.was_up = {port: False for port in self.ports}
        self.last_limits = {port: None for port in self.ports}
        self.reference = {port: [None, None, None] for port in self.ports}
        self.ack_cycle = {port: [None, None, None] for port in self.ports}
        self.differs = {port: [None, None, None] for port in self.ports}
        self.last_request = {port: 0 for port in self.ports}
        self.last_ack = {port: 0 for port in self.ports}
        self.enabled = {port: 0 for port in self.ports}
        self.port_steps = {port: 0 for port in self.ports if port}
        for port in self.ports:
            self._start(port)
            self._hook(port)

    def _start(self, port: int):
        """Take the state of a link that is already running when the watch begins."""
        link = self.env.ports[port].link
        self.enabled[port] = link.enable_seen
        if link.state != UP:
            return
        self.was_up[port] = True
        for cls in range(3):
            acked = [entry for entry in link.ack_log if entry[1] == cls and entry[0] >= link.up_cycle]
            if acked:
                self.ack_cycle[port][cls] = acked[-1][0]
                self.reference[port][cls] = tuple(acked[-1][2:])
            else:
                self.reference[port][cls] = tuple(link.core_initial[cls])

    def _hook(self, port: int):
        link = self.env.ports[port].link
        original = link.sample

        def sample(cycle, resetting=False):
            original(cycle, resetting)
            if not self.env.in_reset and not resetting:
                self._check(port, cycle)
        link.sample = sample

    def _fail(self, text: str):
        self.errors.append(text)
        self.env.error(text)

    # -------------------------------------------------------------------------
    # Per cycle
    # -------------------------------------------------------------------------
    def _check(self, port: int, cycle: int):
        link = self.env.ports[port].link
        limits = [tuple(link._read_limit(cls)) for cls in range(3)]
        request = link.updfc_req.read()
        enable = link.enable_seen
        up = link.state == UP and not link.closing

        # Limit changes, for the tests' timing
        if limits != self.last_limits[port]:
            self.changes[port].append((cycle, limits))
            self.last_limits[port] = limits

        # Initial advertisement from the rise of link_enable to the first link_up cycle
        if enable and not self.enabled[port]:
            self.fresh[port] = True
        if not enable:
            self.fresh[port] = False
        self.enabled[port] = enable
        if self.fresh[port]:
            initial = [tuple(INIT_CREDITS[port][cls]) for cls in range(3)]
            if limits != initial:
                self._fail(f"port {port}: limits {limits} in cycle {cycle} after link_enable rose "
                           f"(cycle {link.enable_rise}), expected the initial {initial}")
            if up:
                self.fresh[port] = False
                self.reference[port] = list(initial)
                self.ack_cycle[port] = [None, None, None]
                self.differs[port] = [None, None, None]

        # No UpdateFC request while the link is down
        if not up:
            settled = not self.was_up[port] and 0 <= link.down_cycle < cycle - 1
            if request and not link.closing and settled:
                self._fail(f"port {port}: updfc_req {request:#05b} in cycle {cycle} while the link is down "
                           f"(fell in cycle {link.down_cycle})")
            self.was_up[port] = False
            self.last_request[port] = 0
            if port:
                self.port_steps[port] = 0
            return
        self.was_up[port] = True

        self._check_updates(port, cycle, link, limits, request)
        if port:
            self._check_windows(port, cycle, limits)

    def _check_updates(self, port: int, cycle: int, link, limits, request: int):
        ack = link.ack_now
        for cls in range(3):
            bit = 1 << cls
            spacing = SPACING_P0 if port == 0 and cls == CLS_P else SPACING
            name = f"port {port} {CLASS_NAMES[cls]}"

            # A request stays high until the link layer acknowledges it
            if (self.last_request[port] & bit) and not (self.last_ack[port] & bit) and not (request & bit):
                self._fail(f"{name}: updfc_req fell in cycle {cycle} without an acknowledge")

            if ack & bit:
                self.reference[port][cls] = limits[cls]
                self.ack_cycle[port][cls] = cycle
                self.differs[port][cls] = None
                continue
            if limits[cls] == self.reference[port][cls]:
                continue
            if self.differs[port][cls] is None:
                self.differs[port][cls] = cycle
            acked = self.ack_cycle[port][cls]
            latest = self.differs[port][cls] if acked is None else max(self.differs[port][cls], acked + spacing)
            if cycle >= latest + 1 and not (request & bit):
                self._fail(f"{name}: limit {limits[cls]} differs from the acknowledged "
                           f"{self.reference[port][cls]} since cycle {self.differs[port][cls]} (last acknowledge "
                           f"in cycle {acked}), but updfc_req is low in cycle {cycle}")
        self.last_request[port] = request
        self.last_ack[port] = ack

    def _check_windows(self, port: int, cycle: int, limits):
        model = self.env.model
        steps = 0
        for cls in GROWABLE:
            used_hdr, used_data = model.consumed[port][cls]
            held_hdr, held_data = model.outstanding[port][cls]
            hdr = (limits[cls][0] - used_hdr) % HDR_MOD + held_hdr
            data = (limits[cls][1] - used_data) % DATA_MOD + held_data
            cap = cap_window(port, cls)
            best = self.max_window[(port, cls)]
            self.max_window[(port, cls)] = (max(best[0], hdr), max(best[1], data))
            if hdr > cap[0] or data > cap[1]:
                self._fail(f"port {port} {CLASS_NAMES[cls]}: window {hdr}/{data} in cycle {cycle} "
                           f"(limit {limits[cls]}) beyond the cap {cap[0]}/{cap[1]}")
            steps += max(0, hdr - INIT_CREDITS[port][cls][0])
        self.port_steps[port] = steps
        total = sum(self.port_steps.values())
        self.max_steps = max(self.max_steps, total)
        if total > POOL_STEPS:
            self._fail(f"windows of ports 1 to 4 hold {total} growth steps in cycle {cycle}, "
                       f"beyond the pool of {POOL_STEPS}")

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def window(self, port: int, cls: int) -> tuple[int, int]:
        """Window of a class now: limit less received plus still stored."""
        link = self.env.ports[port].link
        hdr_limit, data_limit = link._read_limit(cls)
        used_hdr, used_data = self.env.model.consumed[port][cls]
        held_hdr, held_data = self.env.model.outstanding[port][cls]
        return (hdr_limit - used_hdr) % HDR_MOD + held_hdr, (data_limit - used_data) % DATA_MOD + held_data

    def first_change(self, port: int, cls: int, after: int) -> int | None:
        """First cycle from after on in which the header limit of a class changed."""
        entries = self.changes[port]
        previous = None
        for cycle, limits in entries:
            if cycle >= after and previous is not None and limits[cls][0] != previous[cls][0]:
                return cycle
            previous = limits
        return None
