# =============================================================================
# store_model.py : reference model and traffic agents for csw_store
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
PREALLOC   = 3
PREALLOC_UP = 9                            # lookahead of writer 0
CELL_W     = 10
CELL_BITS  = 256
CNT_W      = 5
LINK_BITS  = 25
RD_LAT     = 1
MAX_CELLS  = 17
OP_W       = 2

# Reader operations
RD_READ      = 0
RD_READ_FREE = 1
RD_FREE      = 2


def pack_link(next0, next1, last, dw_count):
    return (next0 << 15) | (next1 << 5) | (int(last) << 4) | dw_count


def unpack_link(value):
    return ((value >> 15) & 0x3FF, (value >> 5) & 0x3FF, (value >> 4) & 1, value & 0xF)


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (i * width)) & mask for i in range(count)]


class CheckError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Store model
# -----------------------------------------------------------------------------
class StoreModel:
    """Cell contents and ownership as seen from the store's ports."""

    def __init__(self, cells, writers):
        self.cells       = cells
        self.writers     = writers
        self.mem         = {}
        self.owned       = set()
        self.written     = set()
        self.discarding  = set()
        self.errors      = []

    def fail(self, text):
        self.errors.append(text)
        if len(self.errors) < 20:
            raise CheckError(text)

    def write(self, cell, data, link, pop):
        if pop:
            if cell in self.owned:
                self.fail(f"cell {cell} popped while owned")
            self.owned.add(cell)
        elif cell not in self.owned:
            self.fail(f"rewrite of cell {cell} not owned")
        self.mem[cell] = (data, link)
        self.written.add(cell)

    def read(self, cell):
        if cell not in self.written:
            self.fail(f"read of cell {cell} before its write")
        return self.mem.get(cell)

    def free(self, cell):
        if cell not in self.owned:
            self.fail(f"free of cell {cell} not owned")
        self.owned.discard(cell)
        self.written.discard(cell)

    def discard(self, cells):
        for cell in cells:
            self.owned.discard(cell)
            self.written.discard(cell)
            self.discarding.add(cell)

    def check_prealloc(self, pre_valid, pre_cells):
        seen = {}
        for w in range(self.writers):
            if not pre_valid[w]:
                continue
            for cell in pre_cells[w]:
                if cell >= self.cells:
                    self.fail(f"writer {w} holds cell {cell} out of range")
                if cell in self.owned:
                    self.fail(f"writer {w} holds cell {cell} owned by a chain")
                if cell in seen:
                    self.fail(f"cell {cell} held by writers {seen[cell]} and {w}")
                seen[cell] = w
                # A discarded cell handed out again has been freed by the engine
                self.discarding.discard(cell)

    def check_free_count(self, count):
        high = self.cells - len(self.owned)
        low  = high - len(self.discarding)
        if not low <= count <= high:
            self.fail(f"free count {count} outside {low}..{high}")


# -----------------------------------------------------------------------------
# Chains
# -----------------------------------------------------------------------------
@dataclass
class Chain:
    n:        int
    cells:    list = field(default_factory=list)
    written:  int = 0
    rewrite:  bool = False
    head_link: int = 0
    cut:      bool = False                         # ends without a last flag


def wait_bound(index, ports):
    """Worst-case grant wait in cycles: three other slots, each followed by a cycle of
    the other class, and for a pair member the partner's whole wait ahead of it."""
    single = 7
    if 0 < index < ports:
        partner = index + 1 if index % 2 else index - 1
        if 0 < partner < ports:
            return 2 * single + 1
    return single


def head_free_bound(ports):
    """Worst-case wait of a head free: the discard engine and every other port's
    head free granted ahead of it on the last slot, each after its own worst wait."""
    single = 7
    return ports * (single + 1) + single


# -----------------------------------------------------------------------------
# Writer agent
# -----------------------------------------------------------------------------
class Writer:
    def __init__(self, env, index):
        self.env       = env
        self.index     = index
        self.chains    = 0
        self.chain     = None
        self.request   = None
        self.idle_rate = 0.0
        self.min_cells = 1
        self.max_cells = MAX_CELLS
        self.pops      = 0
        self.grant_cycles = []
        self.req_cycle = 0
        self.waits     = []

    def start_chain(self):
        env = self.env
        if self.chains == 0 or env.rng.random() < self.idle_rate:
            return
        n = env.rng.randint(self.min_cells, self.max_cells)
        if not env.budget_ok(n):
            return
        env.reserved += n
        self.chains -= 1
        cut = env.rng.random() < env.cut_rate
        self.chain = Chain(n=n, rewrite=not cut and env.rng.random() < env.rewrite_rate, cut=cut)

    def drive(self, pre_valid, pre_cells):
        if self.request is not None:
            return self.request
        if self.chain is None:
            self.start_chain()
        chain = self.chain
        if chain is None or self.env.rng.random() < self.idle_rate:
            return None
        rng = self.env.rng
        data = rng.getrandbits(CELL_BITS)
        if chain.written < chain.n:
            if not pre_valid:
                return None
            # A cut chain's last cell names two held cells and has no last flag
            last = chain.written == chain.n - 1 and not chain.cut
            link = pack_link(pre_cells[1], pre_cells[2], last, rng.randint(1, 8))
            self.request = (pre_cells[0], data, link, True)
        elif chain.rewrite:
            self.request = (chain.cells[0], data, chain.head_link, False)
        if self.request is not None:
            self.req_cycle = self.env.cycle
        return self.request

    def granted(self, cycle):
        self.grant_cycles.append(cycle)
        self.waits.append(cycle - self.req_cycle)
        cell, data, link, pop = self.request
        self.request = None
        self.env.model.write(cell, data, link, pop)
        chain = self.chain
        if pop:
            self.pops += 1
            self.env.reserved -= 1
            if chain.written == 0:
                chain.head_link = link
            chain.cells.append(cell)
            chain.written += 1
            if chain.written < chain.n or chain.rewrite:
                return
        else:
            chain.rewrite = False
        self.chain = None
        self.env.hand_off(self.index, chain)


# -----------------------------------------------------------------------------
# Reader agent, reads a chain one cell per cycle through its links
# -----------------------------------------------------------------------------
class Reader:
    """Egress-like reader: RD_READ for the head, RD_READ_FREE for the rest, and
    a head free on the head-free port once every cell of the chain has come back."""

    def __init__(self, env, index):
        self.env        = env
        self.index      = index
        self.queue      = deque()
        self.chain      = None
        self.known      = {}
        self.next_index = 0
        self.inflight   = deque()
        self.returned   = {}
        self.frees      = deque()
        self.stall_rate = 0.0
        self.reads      = 0
        self.head_frees = 0
        self.request    = None
        self.grant_cycles  = []
        self.return_cycles = []
        self.free_cycles   = []
        self.req_cycle     = None
        self.last_request  = None
        self.waits         = []
        self.free_request  = None
        self.free_since    = None
        self.free_waits    = []

    def busy(self):
        return self.chain is not None or self.queue or self.inflight or self.frees \
            or self.returned

    def drive(self):
        if self.chain is None and self.queue:
            self.chain = self.queue.popleft()
            self.known = {0: self.chain.cells[0]}
            if self.chain.n > 1:
                self.known[1] = self.chain.cells[1]
            self.next_index = 0
            self.returned[id(self.chain)] = [self.chain, 0]
        self.request = None
        if self.env.rng.random() < self.stall_rate:
            self.req_cycle = None
            return None
        if self.chain is not None and self.next_index in self.known:
            op = RD_READ if self.next_index == 0 else RD_READ_FREE
            self.request = (self.known[self.next_index], op)
        # The wait of each request is counted from its own start.
        if self.request is None:
            self.req_cycle = None
        elif self.req_cycle is None or self.request != self.last_request:
            self.req_cycle = self.env.cycle
        self.last_request = self.request
        return self.request

    def drive_free(self):
        """Head cell to free, held until granted."""
        self.free_request = self.frees[0] if self.frees else None
        if self.free_request is None:
            self.free_since = None
        elif self.free_since is None:
            self.free_since = self.env.cycle
        return self.free_request

    def granted_free(self, cycle):
        cell = self.frees.popleft()
        self.free_waits.append(cycle - self.free_since)
        self.free_since = None
        self.free_request = None
        self.free_cycles.append(cycle)
        self.head_frees += 1
        self.env.model.free(cell)

    def granted(self, cycle):
        cell, op = self.request
        self.request = None
        self.waits.append(cycle - self.req_cycle)
        self.req_cycle = None
        model = self.env.model
        chain = self.chain
        expect = model.read(cell)
        if op == RD_READ_FREE:
            model.free(cell)
        self.inflight.append((cycle + RD_LAT, chain, self.next_index, cell, expect))
        self.reads += 1
        self.grant_cycles.append(cycle)
        self.next_index += 1
        if self.next_index == chain.n:
            self.chain = None

    def returned_data(self, cycle, valid, data, link):
        model = self.env.model
        if self.inflight and self.inflight[0][0] < cycle:
            model.fail(f"reader {self.index} missed a return due in cycle {self.inflight[0][0]}")
        due = self.inflight and self.inflight[0][0] == cycle
        if valid and not due:
            model.fail(f"reader {self.index} data in cycle {cycle} with no read due")
            return
        if not due:
            return
        if not valid:
            model.fail(f"reader {self.index} no data in cycle {cycle}")
        _, chain, index, cell, expect = self.inflight.popleft()
        self.return_cycles.append(cycle)
        if expect is not None and valid:
            if data != expect[0]:
                model.fail(f"reader {self.index} cell {cell} data mismatch")
            if link != expect[1]:
                model.fail(f"reader {self.index} cell {cell} link {link:#x} expected {expect[1]:#x}")
        next0, next1, _, _ = unpack_link(link)
        for ahead, cell_ahead in ((1, next0), (2, next1)):
            if index + ahead < chain.n and chain.cells[index + ahead] != cell_ahead:
                model.fail(f"reader {self.index} link of cell {cell} names {cell_ahead}")
        if chain is self.chain:
            self.known.setdefault(index + 1, next0)
            self.known.setdefault(index + 2, next1)
        entry = self.returned[id(chain)]
        entry[1] += 1
        if entry[1] == chain.n:
            self.frees.append(chain.cells[0])
            del self.returned[id(chain)]
            self.env.chains_read += 1


# -----------------------------------------------------------------------------
# Discard agent, one per source
# -----------------------------------------------------------------------------
class Discarder:
    def __init__(self, env, index):
        self.env     = env
        self.index   = index
        self.queue   = deque()
        self.current = None

    def drive(self):
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
        return self.current

    def accepted(self):
        self.env.model.discard(self.current.cells)
        self.env.chains_discarded += 1
        self.current = None
