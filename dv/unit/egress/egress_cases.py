# =============================================================================
# egress_cases.py : csw_egress smoke tests against a store model
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from unit_run import DESC, pack, unpack

# -----------------------------------------------------------------------------
# Figures from the specification
# -----------------------------------------------------------------------------
CELL_DW      = 8
CELLS        = 1024
NUM_CLS      = 3
RD_LAT       = 1
MAX_CELLS    = 17
MAX_DWORDS   = 133
HEAD_LATENCY = 3
WEIGHTS      = {0: 2, 1: 1, 2: 2}     # launches per turn: posted, non-posted, completion
TLP_SLOTS    = {8: 4, 4: 3}           # TLPs launched and not yet freed, by beat width

CLS_P, CLS_NP, CLS_CPL = 0, 1, 2
RD_READ, RD_READ_FREE, RD_FREE = 0, 1, 2
OP_NAMES = {RD_READ: "RD_READ", RD_READ_FREE: "RD_READ_FREE", RD_FREE: "RD_FREE"}


def value(signal) -> int:
    return int(signal.value)


UR_REQ = [("head_cell", 10), ("ret_src", 3), ("ret_cls", 2), ("ret_data", 6),
          ("req_id", 16), ("tag", 10), ("tc", 3), ("attr", 3)]


def link_word(next0: int, next1: int, last: bool, dw_count: int) -> int:
    return (next0 << 15) | (next1 << 5) | (int(last) << 4) | dw_count


def header_dwords(req_id: int, tag: int, tc: int, attr: int, fmt_type: int = 0x00) -> list:
    """First two header dwords of a request as they sit in a cell (wire byte order)."""
    byte1 = ((tag >> 9) << 7) | (tc << 4) | (((tag >> 8) & 1) << 3) | (((attr >> 2) & 1) << 2)
    byte2 = (attr & 3) << 4
    dw0 = fmt_type | (byte1 << 8) | (byte2 << 16) | (1 << 24)
    dw1 = (req_id >> 8) | ((req_id & 0xFF) << 8) | ((tag & 0xFF) << 16) | (0x0F << 24)
    return [dw0, dw1]


def header_fields(data: list) -> dict:
    """Requester ID, tag (T9, T8 and byte 6), TC and attributes {IDO, RO, NS}
    from stored header dwords."""
    byte = [(data[k // 4] >> (8 * (k % 4))) & 0xFF for k in range(8)]
    tag = (((byte[1] >> 7) & 1) << 9) | (((byte[1] >> 3) & 1) << 8) | byte[6]
    return dict(req_id=(byte[4] << 8) | byte[5], tag=tag, tc=(byte[1] >> 4) & 7,
                attr=(((byte[1] >> 2) & 1) << 2) | ((byte[2] >> 4) & 3))


class CheckError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# TLPs and the store model
# -----------------------------------------------------------------------------
class Tlp:
    def __init__(self, number: int, cls: int, dwords: int, cells: list, rng: random.Random):
        self.number   = number
        self.cls      = cls
        self.dwords   = dwords
        self.cells    = cells
        self.data     = [rng.getrandbits(32) for _ in range(dwords)]
        self.tx_data  = rng.randrange(33)
        self.ret      = dict(ret_src=rng.randrange(6), ret_cls=cls, ret_data=rng.randrange(64))
        self.eop_cycle  = None
        self.free_cycle = None
        self.dropped    = False

    def desc(self) -> int:
        cell1 = self.cells[1] if len(self.cells) > 1 else 0
        return pack(DESC, dict(cell0=self.cells[0], cell1=cell1, dwords=self.dwords,
                               tx_data=self.tx_data, **self.ret))

    def cell_dwords(self, index: int) -> int:
        return min(CELL_DW, self.dwords - index * CELL_DW)

    def beats(self, beat_dw: int) -> list:
        """Expected (dwords, sop, eop) per beat."""
        out = []
        for index in range(len(self.cells)):
            words = self.data[index * CELL_DW:(index + 1) * CELL_DW]
            for start in range(0, len(words), beat_dw):
                out.append(words[start:start + beat_dw])
        return [(words, k == 0, k == len(out) - 1) for k, words in enumerate(out)]


class StoreModel:
    """Cells with their data and links, ownership, and the reader port."""

    def __init__(self, rng: random.Random):
        self.rng      = rng
        self.free     = list(range(CELLS))
        self.rng.shuffle(self.free)
        self.mem      = {}
        self.owner    = {}
        self.errors   = []
        self.returns  = deque()

    def fail(self, text: str):
        self.errors.append(text)
        raise CheckError(text)

    def store(self, tlp: Tlp):
        for index, cell in enumerate(tlp.cells):
            words = tlp.data[index * CELL_DW:(index + 1) * CELL_DW]
            data = 0
            for d in range(CELL_DW):
                word = words[d] if d < len(words) else self.rng.getrandbits(32)
                data |= word << (32 * d)
            next0 = tlp.cells[index + 1] if index + 1 < len(tlp.cells) else 0
            next1 = tlp.cells[index + 2] if index + 2 < len(tlp.cells) else 0
            last = index == len(tlp.cells) - 1
            self.mem[cell] = (data, link_word(next0, next1, last, tlp.cell_dwords(index)))
            self.owner[cell] = (tlp, index)

    def take(self, count: int) -> list:
        cells = self.free[:count]
        del self.free[:count]
        return cells

    def granted(self, cycle: int, cell: int, op: int):
        if cell not in self.owner:
            self.fail(f"{OP_NAMES[op]} of cell {cell} not owned, cycle {cycle}")
        if op != RD_FREE:
            self.returns.append((cycle + RD_LAT, cell, self.mem[cell]))
        if op != RD_READ:
            del self.owner[cell]
            del self.mem[cell]
            self.free.append(cell)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class EgressEnv:
    def __init__(self, dut, seed: int):
        self.dut        = dut
        self.beat_dw    = int(dut.BEAT_DW.value)
        self.rng        = random.Random(seed)
        self.store      = StoreModel(self.rng)
        self.lists      = [deque() for _ in range(NUM_CLS)]
        self.launched   = deque()
        self.sending    = deque()
        self.beat_index = 0
        self.freeing    = deque()
        self.returning  = deque()
        self.cycle      = 0
        self.number     = 0
        self.gnt_rate   = 1.0
        self.free_rate  = None
        self.ready_rate = 1.0
        self.ret_rate   = 1.0
        self.paired     = False
        self.gnt_hold   = 0
        self.link_down  = set()
        self.link_prev  = 1
        self.dropped    = 0
        self.max_open   = 0
        self.gaps       = 0
        self.last_beat  = None
        self.done       = 0
        self.first_valid = None
        self.ops        = {RD_READ: 0, RD_READ_FREE: 0, RD_FREE: 0}
        self.max_freeing = 0
        self.read_log   = {}
        self.to_add     = 0
        self.add_cells  = None
        self.credits    = None
        self.flushing   = False        # the flush input, driven every cycle
        self.flush_cycles = set()
        self.flush_ok   = self.beat_dw != 8
        self.ur_rate    = 1.0
        self.eligible   = (1 << NUM_CLS) - 1
        self.urs        = 0
        self.drops      = {CLS_P: 0, CLS_CPL: 0}
        self.drop_due   = deque()
        self.ur_waiting = False
        self.live_prev  = 1
        self.idle_seen  = 0
        self.idle_checks = 0
        self.held_first = 0            # cycles a request's first beat waited for a handover
        self.ready_low  = set()        # cycles with TX ready forced low
        self.launches   = []           # cycle of every launch

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        self.drive_idle()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.i_head_valid.value    = 0
        dut.i_head_eligible.value = 0
        dut.i_head_desc.value     = 0
        dut.i_tx_hdr_inf.value    = (1 << NUM_CLS) - 1
        dut.i_tx_data_inf.value   = (1 << NUM_CLS) - 1
        dut.i_tx_hdr_avail.value  = 0
        dut.i_tx_data_avail.value = 0
        dut.i_rd_gnt.value        = 0
        dut.i_head_gnt.value      = 0
        dut.i_rd_valid.value      = 0
        dut.i_rd_data.value       = 0
        dut.i_rd_link.value       = 0
        dut.i_link_up.value       = 1
        dut.i_tx_ready.value      = 0
        dut.i_ret_ready.value     = 1
        dut.i_flush.value         = 0
        dut.i_ur_ready.value      = 1

    def add_tlp(self, cls=None, cells=None, header=None):
        cls = self.rng.randrange(NUM_CLS) if cls is None else cls
        if cells is None:
            dwords = self.rng.randint(3, MAX_DWORDS)
        else:
            dwords = self.rng.randint((cells - 1) * CELL_DW + 1, min(cells * CELL_DW, MAX_DWORDS))
            dwords = max(dwords, 3)
        count = (dwords + CELL_DW - 1) // CELL_DW
        tlp = Tlp(self.number, cls, dwords, self.store.take(count), self.rng)
        if header is not None:
            tlp.data[:2] = header_dwords(**header)
        self.number += 1
        self.store.store(tlp)
        self.lists[cls].append(tlp)
        return tlp

    def busy(self) -> bool:
        return self.to_add or any(self.lists) or self.launched or self.sending or self.freeing \
            or self.returning or self.store.returns or self.drop_due

    def ur_model(self) -> bool:
        """Dropped requests are handed over with their head cell on ports 1 to 4."""
        return self.beat_dw != 8

    def handed_over(self, tlp) -> bool:
        return self.ur_model() and tlp.dropped and tlp.cls == CLS_NP

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self):
        dut   = self.dut
        store = self.store
        await FallingEdge(dut.i_clk)
        self.cycle += 1

        # Idle from registered state: nothing launched, freed, returned or handed over
        expect_idle = not (self.launched or self.freeing or self.returning)
        idle = value(dut.o_idle)
        self.idle_checks += 1
        self.idle_seen += idle
        if idle != int(expect_idle):
            store.fail(f"o_idle {idle} in cycle {self.cycle}, expected {int(expect_idle)}")

        # Flush, tied low on port 0
        flush = int(self.flushing or self.cycle in self.flush_cycles)
        if flush and not self.flush_ok:
            flush = 0
        dut.i_flush.value = flush

        # Partner credits, when a test drives them, change with the other inputs
        if self.credits is not None:
            hdr_inf, data_inf, hdr_avail, data_avail = self.credits
            dut.i_tx_hdr_inf.value    = hdr_inf
            dut.i_tx_data_inf.value   = data_inf
            dut.i_tx_hdr_avail.value  = hdr_avail
            dut.i_tx_data_avail.value = data_avail

        # New TLPs while the store has room for the largest
        if self.to_add and len(store.free) >= MAX_CELLS:
            cells = self.add_cells() if self.add_cells else None
            self.add_tlp(cells=cells)
            self.to_add -= 1

        # List heads
        valid = 0
        descs = []
        for c in range(NUM_CLS):
            if self.lists[c]:
                valid |= 1 << c
                descs.append(self.lists[c][0].desc())
            else:
                descs.append(self.rng.getrandbits(sum(w for _, w in DESC)))
        dut.i_head_valid.value    = valid
        dut.i_head_eligible.value = self.eligible
        dut.i_head_desc.value     = pack_descs(descs)

        # Read return, junk when idle
        if store.returns and store.returns[0][0] == self.cycle:
            _, cell, (data, link) = store.returns.popleft()
            dut.i_rd_valid.value = 1
            dut.i_rd_data.value  = data
            dut.i_rd_link.value  = link
        else:
            dut.i_rd_valid.value = 0
            dut.i_rd_data.value  = self.rng.getrandbits(256)
            dut.i_rd_link.value  = self.rng.getrandbits(25)
        ready = int(self.rng.random() < self.ready_rate and self.cycle not in self.ready_low)
        dut.i_tx_ready.value = ready
        ret_ready = int(self.rng.random() < self.ret_rate)
        dut.i_ret_ready.value = ret_ready
        ur_ready = int(self.rng.random() < self.ur_rate)
        dut.i_ur_ready.value = ur_ready
        link_up = int(self.cycle not in self.link_down)
        dut.i_link_up.value = link_up
        await Timer(1, unit="ps")

        # A link seen down, or a flush, drops every TLP launched so far, the
        # one in mid-transmission included
        live = link_up and not flush
        if not live:
            self.drop_sending()

        # Reader port, granted at random to model bank contention. A paired
        # slot serves this port on every other cycle at best, with the bank
        # now and then held for several cycles by writers.
        paired_slot = True
        if self.paired:
            if self.gnt_hold:
                self.gnt_hold -= 1
                paired_slot = False
            elif self.rng.random() < 0.05:
                self.gnt_hold = self.rng.randint(2, 8)
                paired_slot = False
            else:
                paired_slot = self.cycle % 2 == 0
        if value(dut.o_rd_req):
            grant = paired_slot and self.rng.random() < self.gnt_rate
            dut.i_rd_gnt.value = int(grant)
            if grant:
                self.on_grant(value(dut.o_rd_cell), value(dut.o_rd_op))
        else:
            dut.i_rd_gnt.value = 0

        # Head frees, on a slot of their own shared with the discard engine
        if value(dut.o_head_free):
            rate = self.gnt_rate if self.free_rate is None else self.free_rate
            grant = self.rng.random() < rate
            dut.i_head_gnt.value = int(grant)
            if grant:
                self.on_grant(value(dut.o_head_cell), RD_FREE)
        else:
            dut.i_head_gnt.value = 0

        # Launches
        deq = value(dut.o_deq)
        if deq:
            cls = deq.bit_length() - 1
            if deq != 1 << cls or not self.lists[cls]:
                store.fail(f"dequeue {deq:#x} with heads {valid:#x}")
            if not self.live_prev and not flush:
                store.fail(f"dequeue in cycle {self.cycle}, the cycle after link-up fell")
            if not (self.eligible >> cls) & 1:
                store.fail(f"dequeue of class {cls} with its head not eligible")
            tlp = self.lists[cls].popleft()
            self.launches.append(self.cycle)
            if not live:
                if value(dut.o_tx_cons_valid):
                    store.fail(f"credits consumed for TLP {tlp.number} while the link is down "
                               f"or flushed")
            elif not value(dut.o_tx_cons_valid) or value(dut.o_tx_cons_cls) != cls \
                    or value(dut.o_tx_cons_data) != tlp.tx_data:
                store.fail(f"credit consumption wrong for TLP {tlp.number}")
            self.launched.append(tlp)
            self.sending.append(tlp)
            if not live:
                self.drop_sending()
        elif value(dut.o_tx_cons_valid):
            store.fail("credits consumed without a launch")
        self.link_prev = link_up
        self.live_prev = live
        self.max_open = max(self.max_open, len(self.launched) + len(self.freeing))

        # TX stream, counting idle cycles inside a run of beats
        if value(dut.o_tx_valid):
            if not live:
                store.fail(f"tx_valid in cycle {self.cycle} with the link down or flushed")
            if self.first_valid is None:
                self.first_valid = self.cycle
            if self.last_beat is not None and self.sending:
                self.gaps += self.cycle - self.last_beat - 1
            if ready:
                self.last_beat = self.cycle
                self.on_beat(value(dut.o_tx_data), value(dut.o_tx_dwen),
                             value(dut.o_tx_sop), value(dut.o_tx_eop))

        # Credit return, after the head free, once each and in order, held
        # until taken
        if value(dut.o_ret_valid):
            if not self.returning or self.returning[0].free_cycle >= self.cycle:
                store.fail(f"credit return in cycle {self.cycle} with no head freed")
            tlp = self.returning[0]
            got = dict(ret_src=value(dut.o_ret_src), ret_cls=value(dut.o_ret_cls),
                       ret_data=value(dut.o_ret_data))
            if got != tlp.ret:
                store.fail(f"TLP {tlp.number} returned {got}, expected {tlp.ret}")
            if ret_ready:
                self.returning.popleft()
                self.done += 1
        if self.returning and self.returning[0].free_cycle + 1 < self.cycle \
                and self.ret_rate == 1.0:
            store.fail(f"TLP {self.returning[0].number} credits not returned")

        # Drop pulses, one per dropped posted or completion TLP, with its return
        if value(dut.o_drop_valid):
            cls = value(dut.o_drop_cls)
            if not self.drop_due or self.drop_due[0] != (self.cycle, cls):
                store.fail(f"drop pulse class {cls} in cycle {self.cycle}, expected "
                           f"{list(self.drop_due)[:1]}")
            self.drop_due.popleft()
            self.drops[cls] += 1
        if self.drop_due and self.drop_due[0][0] <= self.cycle:
            store.fail(f"drop pulse missing, expected {self.drop_due[0]}")

        # Handover of a dropped request, held until taken
        if self.ur_model() and value(dut.out_block):
            self.held_first += 1
        if value(dut.o_ur_valid):
            self.on_ur(unpack(UR_REQ, value(dut.o_ur)), ur_ready)
        elif self.ur_waiting:
            store.fail(f"o_ur_valid withdrawn in cycle {self.cycle} before it was taken")

    def drop_sending(self):
        while self.sending:
            tlp = self.sending.popleft()
            self.launched.popleft()
            tlp.eop_cycle = self.cycle
            tlp.dropped = True
            self.freeing.append(tlp)
            self.dropped += 1
        self.beat_index = 0
        self.last_beat = None

    def on_ur(self, got: dict, ready: int):
        store = self.store
        if not self.freeing or not self.handed_over(self.freeing[0]):
            store.fail(f"o_ur_valid in cycle {self.cycle} with no dropped request at the head")
        tlp = self.freeing[0]
        if tlp.eop_cycle >= self.cycle:
            store.fail(f"TLP {tlp.number} handed over before its last beat was dropped")
        expect = dict(head_cell=tlp.cells[0], **tlp.ret, **header_fields(tlp.data))
        if got != expect:
            store.fail(f"TLP {tlp.number} handed over as {got}, expected {expect}")
        for index in range(1, len(tlp.cells)):
            if store.owner.get(tlp.cells[index], (None,))[0] is tlp:
                store.fail(f"TLP {tlp.number} handed over before cell {index} was freed")
        if store.owner.get(tlp.cells[0], (None,))[0] is not tlp:
            store.fail(f"head cell of TLP {tlp.number} freed before its handover")
        self.ur_waiting = not ready
        if ready:
            # The containment unit now owns the head cell, so the model lets it go
            self.freeing.popleft()
            cell = tlp.cells[0]
            del store.owner[cell]
            del store.mem[cell]
            store.free.append(cell)
            self.urs += 1

    def on_grant(self, cell: int, op: int):
        store = self.store
        if op not in OP_NAMES:
            store.fail(f"unknown read operation {op}")
        self.ops[op] += 1
        if cell not in store.owner:
            store.fail(f"{OP_NAMES[op]} of cell {cell} not owned, cycle {self.cycle}")
        tlp, index = store.owner[cell]
        if op == RD_FREE:
            if index != 0:
                store.fail(f"RD_FREE of cell {index} of TLP {tlp.number}")
            if tlp.eop_cycle is None or tlp.eop_cycle >= self.cycle:
                store.fail(f"head of TLP {tlp.number} freed before its last beat")
            if not self.freeing or self.freeing[0] is not tlp:
                store.fail(f"head of TLP {tlp.number} freed out of order")
            if self.handed_over(tlp):
                store.fail(f"head of dropped request TLP {tlp.number} freed")
            self.freeing.popleft()
            tlp.free_cycle = self.cycle
            self.returning.append(tlp)
            if self.ur_model() and tlp.dropped:
                self.drop_due.append((self.cycle + 1, tlp.cls))
        else:
            expect = RD_READ if index == 0 else RD_READ_FREE
            if op != expect:
                store.fail(f"cell {index} of TLP {tlp.number} read with {OP_NAMES[op]}")
            key = (tlp.number, index)
            if key in self.read_log:
                store.fail(f"cell {index} of TLP {tlp.number} read twice")
            self.read_log[key] = self.cycle
        store.granted(self.cycle, cell, op)

    def on_beat(self, data: int, dwen: int, sop: int, eop: int):
        store = self.store
        if not self.sending:
            store.fail("beat with no TLP launched")
        tlp = self.sending[0]
        beats = tlp.beats(self.beat_dw)
        words, exp_sop, exp_eop = beats[self.beat_index]
        exp_dwen = (1 << len(words)) - 1
        if (sop, eop, dwen) != (int(exp_sop), int(exp_eop), exp_dwen):
            store.fail(f"TLP {tlp.number} beat {self.beat_index}: sop {sop} eop {eop} "
                       f"dwen {dwen:#x}, expected {int(exp_sop)} {int(exp_eop)} {exp_dwen:#x}")
        for d, word in enumerate(words):
            if (data >> (32 * d)) & 0xFFFFFFFF != word:
                store.fail(f"TLP {tlp.number} beat {self.beat_index} dword {d} mismatch")
        self.beat_index += 1
        if exp_eop:
            for index in range(len(tlp.cells)):
                if (tlp.number, index) not in self.read_log:
                    store.fail(f"TLP {tlp.number} sent before cell {index} was read")
            tlp.eop_cycle = self.cycle
            self.sending.popleft()
            self.launched.popleft()
            self.freeing.append(tlp)
            self.max_freeing = max(self.max_freeing, len(self.freeing))
            self.beat_index = 0
            if not self.sending:
                self.last_beat = None

    async def run(self, limit: int):
        start = self.cycle
        while self.busy():
            await self.step()
            if self.cycle - start > limit:
                raise CheckError(f"watchdog: traffic not drained in {limit} cycles")

    def check_end(self):
        assert not self.store.errors, self.store.errors[:5]
        assert len(self.store.free) == CELLS, \
            f"{CELLS - len(self.store.free)} cells still owned at the end"
        assert not self.store.owner
        assert not self.drop_due and not self.ur_waiting
        if not self.ur_model():
            assert self.urs == 0 and not any(self.drops.values())


def pack_descs(descs: list) -> int:
    width = sum(w for _, w in DESC)
    word = 0
    for c, desc in enumerate(descs):
        word |= desc << (c * width)
    return word


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_idle_latency(dut):
    """One TLP per size on an idle port: first beat by cycle h+3, head freed after eop."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED)
    await env.reset()
    for cells in range(1, MAX_CELLS + 1):
        for _ in range(3):
            await env.step()
        env.first_valid = None
        env.add_tlp(cells=cells)
        head_cycle = env.cycle + 1
        await env.run(200)
        latency = env.first_valid - head_cycle
        assert latency <= HEAD_LATENCY, f"{cells}-cell TLP: first beat after {latency} cycles"
    env.check_end()
    assert env.done == MAX_CELLS


@cocotb.test()
async def test_back_to_back(dut):
    """TLPs of every class back to back with no contention or backpressure."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 1)
    await env.reset()
    for _ in range(60):
        env.add_tlp()
    await env.run(20000)
    env.check_end()
    assert env.done == 60
    dut._log.info("cycles %d, operations %s", env.cycle, env.ops)


@cocotb.test()
async def test_contention_backpressure(dut):
    """Random TLPs of 1 to 17 cells, read grants and TX ready withheld at random."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 2)
    await env.reset()
    env.gnt_rate   = 0.5
    env.ready_rate = 0.6
    env.to_add     = 150
    await env.run(40000)
    env.check_end()
    assert env.done == 150
    dut._log.info("cycles %d, operations %s", env.cycle, env.ops)


@cocotb.test()
async def test_head_free_starved(dut):
    """Short TLPs with head-free grants rare: the TLP slots fill and launches stop."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 3)
    await env.reset()
    env.gnt_rate  = 0.9
    env.free_rate = 0.1
    env.to_add    = 80
    env.add_cells = lambda: env.rng.randint(1, 2)
    await env.run(40000)
    env.check_end()
    assert env.done == 80
    slots = TLP_SLOTS[env.beat_dw]
    assert env.max_freeing >= 2, "ended TLPs never waited for their head free"
    assert env.max_open == slots, f"{env.max_open} TLPs open at most, {slots} slots"
    dut._log.info("cycles %d, ended TLPs waiting at most %d", env.cycle, env.max_freeing)


@cocotb.test()
async def test_return_backpressure(dut):
    """The credit return is taken one cycle in three: returns stay in order, once each."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 5)
    await env.reset()
    env.gnt_rate   = 0.8
    env.ready_rate = 0.8
    env.ret_rate   = 0.3
    env.to_add     = 120
    env.add_cells  = lambda: env.rng.choice([1, 1, 2, 3, env.rng.randint(1, MAX_CELLS)])
    await env.run(40000)
    env.check_end()
    assert env.done == 120
    assert env.max_open == TLP_SLOTS[env.beat_dw], "waiting returns never held launches back"
    dut._log.info("cycles %d, operations %s", env.cycle, env.ops)


@cocotb.test()
async def test_paired_grants(dut):
    """Read grants on every other cycle at best, withheld for up to 8 cycles now and then."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 6)
    await env.reset()
    env.paired     = True
    env.ready_rate = 0.9
    env.ret_rate   = 0.7
    env.to_add     = 150
    await env.run(60000)
    env.check_end()
    assert env.done == 150
    dut._log.info("cycles %d, operations %s", env.cycle, env.ops)


@cocotb.test()
async def test_full_rate(dut):
    """Grants and TX ready always there: beats leave back to back, one idle cycle per head free at most."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 7)
    await env.reset()
    count = 40
    for _ in range(count):
        env.add_tlp(cls=0, cells=env.rng.randint(2, MAX_CELLS))
    await env.run(20000)
    env.check_end()
    assert env.done == count
    assert env.gaps <= count, f"{env.gaps} idle cycles inside a run of {count} TLPs"
    dut._log.info("cycles %d, idle cycles between beats %d", env.cycle, env.gaps)


@cocotb.test()
async def test_ready_drop_refill(dut):
    """TX ready dropped in every cycle of a refill, one to three cycles long, with grants at once.

    Reads are granted in consecutive cycles, so the cells in flight meet a
    stalled output register in every phase of the refill. Contents are checked
    beat by beat, and the skid cells are checked never to be full when a cell
    returns.
    """
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 9)
    await env.reset()
    rounds = 0
    for offset in range(1, 13):
        for length in (1, 2, 3):
            for cells in (1, 2, 3, 5):
                before = len(env.launches)
                env.add_tlp(cls=0, cells=cells)
                env.add_tlp(cls=0, cells=env.rng.randint(2, 4))
                while len(env.launches) == before:
                    await env.step()
                start = env.launches[before]
                env.ready_low = set(range(start + offset, start + offset + length))
                await env.run(2000)
                rounds += 1
    env.check_end()
    assert env.done == 2 * rounds
    dut._log.info("cycles %d, rounds %d, operations %s", env.cycle, rounds, env.ops)


@cocotb.test()
async def test_link_down_mid_tlp(dut):
    """Link-up falls in mid-TLP: TLPs launched so far are dropped whole, freed and returned."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 8)
    await env.reset()
    env.gnt_rate   = 0.8
    env.ready_rate = 0.8
    env.ret_rate   = 0.7
    env.to_add     = 120
    for _ in range(12):
        start = env.cycle + env.rng.randint(20, 120)
        env.link_down.update(range(start, start + env.rng.choice([1, 1, 2, 5, 30])))
        while env.cycle < start + 2:
            await env.step()
        # A link-down of one cycle while a TLP is being sent
        while not (env.sending and env.beat_index > 0) and env.cycle < start + 200:
            await env.step()
        start = env.cycle
        env.link_down.add(start + 1)
        await env.step()
        await env.step()
    env.link_down = {c for c in env.link_down if c <= env.cycle}
    await env.run(40000)
    env.check_end()
    assert env.done + env.urs == 120
    assert env.dropped > 0, "no TLP was cut by link-down"
    dut._log.info("cycles %d, TLPs dropped %d", env.cycle, env.dropped)


@cocotb.test()
async def test_class_weights(dut):
    """Every class ready all the time: posted 2, non-posted 1, completion 2 launches a turn."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 4)
    await env.reset()
    per_class = 30
    for _ in range(per_class):
        for cls in range(NUM_CLS):
            env.add_tlp(cls=cls, cells=env.rng.randint(1, 3))

    # Launch classes while all three heads stay valid
    order = []
    while len(order) < 40:
        await env.step()
        if env.cycle > 4000:
            raise CheckError(f"only {len(order)} launches in {env.cycle} cycles")
        if not all(env.lists):
            raise CheckError("a list ran empty before the check ended")
        deq = value(dut.o_deq)
        if deq:
            order.append(deq.bit_length() - 1)

    # Split into turns, the first may be cut short
    turns = []
    for cls in order:
        if turns and turns[-1][0] == cls:
            turns[-1][1] += 1
        else:
            turns.append([cls, 1])
    for k, (cls, count) in enumerate(turns[:-1]):
        if count > WEIGHTS[cls] or (k > 0 and count != WEIGHTS[cls]):
            raise CheckError(f"turn {k} gave class {cls} {count} launches, weight "
                             f"{WEIGHTS[cls]}, order {order}")
        if turns[k + 1][0] != (cls + 1) % NUM_CLS:
            raise CheckError(f"turn passed from class {cls} to {turns[k + 1][0]}, order {order}")
    if turns[-1][1] > WEIGHTS[turns[-1][0]]:
        raise CheckError(f"last turn over its weight, order {order}")

    await env.run(20000)
    env.check_end()
    assert env.done == per_class * NUM_CLS


@cocotb.test()
async def test_exact_credits(dut):
    """A head waits with one data credit too few and launches with exactly enough."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 9)
    await env.reset()
    one_header = sum(1 << (8 * c) for c in range(NUM_CLS))
    for need in (1, 2, 16, 31, 32):
        cls = need % NUM_CLS
        tlp = env.add_tlp(cls=cls, cells=1)
        tlp.tx_data = need
        for avail, launch in ((need - 1, False), (need, True)):
            env.credits = (0, 0, one_header, avail << (12 * cls))
            for _ in range(30):
                await env.step()
                if tlp not in env.lists[cls]:
                    break
            launched = tlp not in env.lists[cls]
            if launched != launch:
                raise CheckError(f"TLP needing {need} data credits with {avail} available: "
                                 f"{'launched' if launched else 'held'}")
        env.credits = ((1 << NUM_CLS) - 1, (1 << NUM_CLS) - 1, 0, 0)
        await env.run(2000)
    env.check_end()
    assert env.done == 5


# -----------------------------------------------------------------------------
# Link-down flush
# -----------------------------------------------------------------------------
def flush_port(env) -> bool:
    """Ports 1 to 4 only, port 0 ties the flush input low."""
    if env.flush_ok:
        return True
    env.dut._log.info("port 0 is never flushed, case skipped")
    return False


async def settle_idle(env, limit: int):
    await env.run(limit)
    for _ in range(3):
        await env.step()
    if not value(env.dut.o_idle):
        raise CheckError(f"o_idle low in cycle {env.cycle} with nothing left")


@cocotb.test()
async def test_flush_mixed_zero_credits(dut):
    """Flush with every partner credit at zero: every class launched and dropped, none sent."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 10)
    await env.reset()
    if not flush_port(env):
        return
    env.gnt_rate = 0.7
    env.ret_rate = 0.6
    env.credits  = (0, 0, 0, 0)
    counts = {CLS_P: 0, CLS_NP: 0, CLS_CPL: 0}
    for _ in range(45):
        tlp = env.add_tlp(cells=env.rng.choice([1, 1, 2, 3, env.rng.randint(1, MAX_CELLS)]))
        counts[tlp.cls] += 1

    # Nothing leaves without credits while the link is up
    for _ in range(40):
        await env.step()
    if sum(len(q) for q in env.lists) != 45:
        raise CheckError("a TLP launched with no partner credits")

    # The link falls, the flush follows, and the request list is held back by
    # ordering for a while
    env.link_down.update(range(env.cycle + 1, env.cycle + 100000))
    for _ in range(3):
        await env.step()
    env.flushing = True
    env.eligible = (1 << NUM_CLS) - 1 - (1 << CLS_NP)
    for _ in range(300):
        await env.step()
    if len(env.lists[CLS_NP]) != counts[CLS_NP]:
        raise CheckError("a request launched while its head was not eligible")
    env.eligible = (1 << NUM_CLS) - 1
    await settle_idle(env, 20000)
    env.check_end()
    assert env.drops == {CLS_P: counts[CLS_P], CLS_CPL: counts[CLS_CPL]}, env.drops
    assert env.urs == counts[CLS_NP] and env.done == counts[CLS_P] + counts[CLS_CPL]
    dut._log.info("flushed %s in %d cycles", counts, env.cycle)


@cocotb.test()
async def test_flush_request_handover(dut):
    """A dropped request keeps its head cell, frees the rest and carries its header fields."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 11)
    await env.reset()
    if not flush_port(env):
        return
    env.link_down.update(range(2, 100000))
    headers = [dict(req_id=0xA5C3, tag=0x5A, tc=5, attr=0b101),
               dict(req_id=0x0100, tag=0xFF, tc=7, attr=0b011),
               dict(req_id=0xFFFF, tag=0x00, tc=0, attr=0b110)]
    for cells, header in zip((1, 3, 17), headers):
        env.add_tlp(cls=CLS_NP, cells=cells, header=header)
    for _ in range(4):
        await env.step()
    env.flushing = True
    env.ur_rate = 0.0

    # The first request waits at the head with its body freed and its head kept
    for _ in range(200):
        await env.step()
    tlp = env.freeing[0] if env.freeing else None
    if tlp is None or tlp.number != 0 or not value(dut.o_ur_valid):
        raise CheckError("the first dropped request is not presented")
    got = unpack(UR_REQ, value(dut.o_ur))
    expect = dict(head_cell=tlp.cells[0], **tlp.ret, **headers[0])
    if got != expect:
        raise CheckError(f"handover {got}, expected {expect}")
    env.ur_rate = 1.0
    await settle_idle(env, 2000)
    env.check_end()
    assert env.urs == 3 and env.done == 0


@cocotb.test()
async def test_flush_extended_tags(dut):
    """Dropped requests with Tag[9:8] = 01b, 10b and 11b are handed over with
    the whole tag, taken from T9 and T8 of header byte 1 and from byte 6."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 16)
    await env.reset()
    if not flush_port(env):
        return
    env.link_down.update(range(2, 100000))
    headers = [dict(req_id=0x0208, tag=0x15A, tc=0, attr=0b000),
               dict(req_id=0x0210, tag=0x2A5, tc=7, attr=0b111),
               dict(req_id=0x0218, tag=0x3C3, tc=2, attr=0b010)]
    for header in headers:
        env.add_tlp(cls=CLS_NP, cells=1, header=header)
    for _ in range(4):
        await env.step()
    env.flushing = True
    env.ur_rate = 0.0

    # Each request is checked while it waits at the head, then let go
    for index, header in enumerate(headers):
        for _ in range(200):
            await env.step()
            if value(dut.o_ur_valid):
                break
        tlp = env.freeing[0] if env.freeing else None
        if tlp is None or tlp.number != index or not value(dut.o_ur_valid):
            raise CheckError(f"dropped request {index} is not presented")
        got = unpack(UR_REQ, value(dut.o_ur))
        if got["tag"] != header["tag"]:
            raise CheckError(f"request {index} handed over with tag {got['tag']:#05x}, "
                             f"expected {header['tag']:#05x}")
        expect = dict(head_cell=tlp.cells[0], **tlp.ret, **header)
        if got != expect:
            raise CheckError(f"handover {got}, expected {expect}")
        env.ur_rate = 1.0
        await env.step()
        env.ur_rate = 0.0
    await settle_idle(env, 2000)
    env.check_end()
    assert env.urs == 3 and env.done == 0


@cocotb.test()
async def test_link_down_each_class(dut):
    """Link-up falls in mid-transmission of a posted, a non-posted and a completion TLP."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 12)
    await env.reset()
    env.ready_rate = 0.7
    for cls in (CLS_P, CLS_NP, CLS_CPL):
        tlp = env.add_tlp(cls=cls, cells=env.rng.randint(3, 8))
        env.add_tlp(cls=env.rng.randrange(NUM_CLS), cells=2)
        for _ in range(400):
            await env.step()
            if env.sending and env.sending[0] is tlp and env.beat_index > 1:
                break
        else:
            raise CheckError(f"TLP {tlp.number} never started")

        # The flush starts a few cycles after the link falls, as it does at the top
        fall = env.cycle + 1
        env.link_down.update(range(fall, fall + 60))
        env.flush_cycles.update(range(fall + 3, fall + 55))
        while env.cycle < fall + 60:
            await env.step()
        if not tlp.dropped:
            raise CheckError(f"TLP {tlp.number} of class {cls} not dropped")
        await settle_idle(env, 4000)
    env.check_end()
    if env.ur_model():
        assert env.urs >= 1 and env.drops[CLS_P] >= 1 and env.drops[CLS_CPL] >= 1, \
            (env.urs, env.drops)
    dut._log.info("dropped %d, handed over %d, drop pulses %s", env.dropped, env.urs, env.drops)


@cocotb.test()
async def test_idle_output(dut):
    """o_idle follows the model in every cycle through traffic, link-down and flush."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 13)
    await env.reset()
    env.gnt_rate   = 0.8
    env.ready_rate = 0.8
    env.ret_rate   = 0.5
    env.ur_rate    = 0.5
    for round_index in range(6):
        for _ in range(15):
            env.add_tlp(cells=env.rng.choice([1, 2, env.rng.randint(1, MAX_CELLS)]))
        for _ in range(env.rng.randint(10, 80)):
            await env.step()
        fall = env.cycle + 1
        env.link_down.update(range(fall, fall + 300))
        env.flush_cycles.update(range(fall + 2, fall + 290))
        while env.cycle < fall + 300:
            await env.step()
        await settle_idle(env, 20000)
    env.check_end()
    assert env.idle_seen and env.idle_seen < env.idle_checks
    dut._log.info("idle in %d of %d cycles", env.idle_seen, env.idle_checks)


@cocotb.test()
async def test_handover_backpressure(dut):
    """Handovers taken one cycle in five: held stable, in order, with drops between them."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 14)
    await env.reset()
    if not flush_port(env):
        return
    env.gnt_rate = 0.8
    env.ret_rate = 0.5
    env.ur_rate  = 0.2
    counts = {CLS_P: 0, CLS_NP: 0, CLS_CPL: 0}
    for _ in range(60):
        cls = env.rng.choice([CLS_NP, CLS_NP, CLS_P, CLS_CPL])
        env.add_tlp(cls=cls, cells=env.rng.choice([1, 1, 2, 4]))
        counts[cls] += 1
    env.link_down.update(range(1, 100000))
    env.flushing = True
    await settle_idle(env, 40000)
    env.check_end()
    assert env.urs == counts[CLS_NP]
    assert env.drops == {CLS_P: counts[CLS_P], CLS_CPL: counts[CLS_CPL]}, env.drops
    assert env.held_first, "no request waited behind a handover"
    dut._log.info("handed over %d requests in %d cycles, first beats held %d cycles",
                  env.urs, env.cycle, env.held_first)


@cocotb.test()
async def test_flush_link_still_up(dut):
    """Link Disable: the flush starts with the link up, cuts the TLP being sent and sends nothing more."""
    env = EgressEnv(dut, cocotb.RANDOM_SEED + 15)
    await env.reset()
    if not flush_port(env):
        return
    env.ready_rate = 0.8
    env.ur_rate    = 0.5
    for round_index in range(4):
        first = env.add_tlp(cls=round_index % NUM_CLS, cells=env.rng.randint(3, 10))
        for _ in range(10):
            env.add_tlp(cells=env.rng.choice([1, 2, 5]))
        for _ in range(400):
            await env.step()
            if env.sending and env.beat_index > 1:
                break
        else:
            raise CheckError(f"TLP {first.number} round never started sending")

        # Flush with the link up for a while, then the link falls as it will
        start = env.cycle + 1
        env.flush_cycles.update(range(start, start + 400))
        env.link_down.update(range(start + 30, start + 420))
        while env.cycle < start + 420:
            await env.step()
        if any(env.lists):
            raise CheckError("the flush left TLPs listed")
        await settle_idle(env, 4000)
    env.check_end()
    dut._log.info("dropped %d, handed over %d, drop pulses %s", env.dropped, env.urs, env.drops)
