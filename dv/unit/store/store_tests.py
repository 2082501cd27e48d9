# =============================================================================
# store_tests.py : csw_store unit tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.types import Logic

from store_model import (CELL_BITS, CELL_W, CNT_W, LINK_BITS, OP_W, PREALLOC, PREALLOC_UP,
                         RD_LAT, CheckError, Discarder, Reader, StoreModel, Writer, pack, unpack,
                         head_free_bound, wait_bound)


def value(signal):
    raw = signal.value
    return int(raw) if isinstance(raw, Logic) else raw.to_unsigned()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class StoreEnv:
    def __init__(self, dut):
        self.dut          = dut
        self.ports        = int(dut.PORTS.value)
        self.cells        = int(dut.CELLS.value)
        self.banks        = int(dut.BANKS.value)
        self.nw           = self.ports + 1
        # Writer 0 holds a deeper lookahead for broadcast copies where the
        # store is large enough
        self.lookahead    = self.cells >= 4 * (self.ports * PREALLOC + PREALLOC_UP)
        self.held         = self.nw * PREALLOC + (PREALLOC_UP - PREALLOC if self.lookahead else 0)
        self.up_prev      = None
        self.up_popped    = False
        self.up_valid_cycles = 0
        self.rng          = random.Random(cocotb.RANDOM_SEED)
        self.model        = StoreModel(self.cells, self.nw)
        self.writers      = [Writer(self, w) for w in range(self.nw)]
        self.readers      = [Reader(self, r) for r in range(self.ports)]
        self.discarders   = [Discarder(self, s) for s in range(self.nw)]
        self.cycle        = 0
        self.reserved     = 0
        self.free_count   = self.cells
        self.disc_rate    = 0.0
        self.rewrite_rate = 0.0
        self.cut_rate     = 0.0
        self.chains_cut   = 0
        self.sink         = False
        self.reader_of    = None
        self.chains_read  = 0
        self.chains_discarded = 0
        self.disc_busy_cycles = 0
        self.first_rule   = False
        self.first_checks = 0
        self.lost_banks   = set()

    # Cells a new chain may take: every writer's preallocation stays backed
    def budget_ok(self, n):
        if self.cells >= 2 * self.held:
            return self.free_count - self.held - self.reserved >= n
        # Small stores fill one writer at a time, which then owns one cell
        return len(self.model.owned) + self.reserved + n <= 1

    def hand_off(self, writer, chain):
        if chain.cut:
            self.chains_cut += 1
            self.discarders[writer].queue.append(chain)
        elif self.sink:
            self.readers[0].frees.extend(chain.cells)
        elif self.rng.random() < self.disc_rate:
            self.discarders[writer].queue.append(chain)
        else:
            if self.reader_of is not None:
                reader = self.reader_of(writer)
            else:
                reader = self.rng.randrange(self.ports)
            self.readers[reader].queue.append(chain)

    def idle(self):
        return all(w.chains == 0 and w.chain is None and w.request is None for w in self.writers) \
            and not any(r.busy() for r in self.readers) \
            and not any(d.current or d.queue for d in self.discarders)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ("i_wr_req", "i_wr_cell", "i_wr_data", "i_wr_link", "i_wr_pop",
                     "i_rd_req", "i_rd_op", "i_rd_cell", "i_head_free", "i_head_cell",
                     "i_disc_valid", "i_disc_cell0", "i_disc_cell1", "i_disc_cells"):
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        # Released just after an edge, so the next step is the first cycle
        dut.i_rst_n.value = 1

    # -------------------------------------------------------------------------
    # One cycle: observe registered outputs, drive, sample same-cycle grants
    # -------------------------------------------------------------------------
    async def step(self):
        dut   = self.dut
        model = self.model
        await FallingEdge(dut.i_clk)
        self.cycle += 1

        # Observe
        pre_valid = value(dut.o_pre_valid)
        pre_cells = unpack(value(dut.o_pre_cell), CELL_W, self.nw * PREALLOC)
        pre_cells = [pre_cells[w * PREALLOC:(w + 1) * PREALLOC] for w in range(self.nw)]
        pre_valid = [(pre_valid >> w) & 1 for w in range(self.nw)]
        self.pre_valid = pre_valid
        self.pre_cells = pre_cells
        self.free_count = value(dut.o_free_count)
        model.check_prealloc(pre_valid, pre_cells)
        model.check_free_count(self.free_count)
        self.check_lookahead(pre_valid[0], pre_cells[0])

        rd_valid = value(dut.o_rd_valid)
        rd_data  = unpack(value(dut.o_rd_data), CELL_BITS, self.ports)
        rd_link  = unpack(value(dut.o_rd_link), LINK_BITS, self.ports)
        for r, reader in enumerate(self.readers):
            reader.returned_data(self.cycle, (rd_valid >> r) & 1, rd_data[r], rd_link[r])

        # Drive writers
        wr = [w.drive(pre_valid[i], pre_cells[i]) for i, w in enumerate(self.writers)]
        dut.i_wr_req.value  = pack([int(x is not None) for x in wr], 1)
        dut.i_wr_cell.value = pack([x[0] if x else 0 for x in wr], CELL_W)
        dut.i_wr_data.value = pack([x[1] if x else 0 for x in wr], CELL_BITS)
        dut.i_wr_link.value = pack([x[2] if x else 0 for x in wr], LINK_BITS)
        dut.i_wr_pop.value  = pack([int(bool(x and x[3])) for x in wr], 1)

        # Drive readers, an idle reader shows a random operation
        rd = [r.drive() for r in self.readers]
        dut.i_rd_req.value  = pack([int(x is not None) for x in rd], 1)
        dut.i_rd_cell.value = pack([x[0] if x else self.rng.randrange(self.cells) for x in rd],
                                   CELL_W)
        dut.i_rd_op.value   = pack([x[1] if x else self.rng.randrange(3) for x in rd], OP_W)
        frees = [r.drive_free() for r in self.readers]
        dut.i_head_free.value = pack([int(x is not None) for x in frees], 1)
        dut.i_head_cell.value = pack([x if x is not None else self.rng.randrange(self.cells)
                                      for x in frees], CELL_W)

        # Drive discard sources
        disc = [d.drive() for d in self.discarders]
        dut.i_disc_valid.value = pack([int(c is not None) for c in disc], 1)
        dut.i_disc_cell0.value = pack([c.cells[0] if c else 0 for c in disc], CELL_W)
        dut.i_disc_cell1.value = pack([c.cells[1] if c and c.n > 1 else 0 for c in disc], CELL_W)
        dut.i_disc_cells.value = pack([c.n if c else 0 for c in disc], CNT_W)

        # Grants of this cycle
        await ReadOnly()
        wr_gnt   = value(dut.o_wr_gnt)
        rd_gnt   = value(dut.o_rd_gnt)
        head_gnt = value(dut.o_head_gnt)
        ready    = value(dut.o_disc_ready)
        self.up_popped = bool((wr_gnt & 1) and wr[0] is not None and wr[0][3])
        for i, writer in enumerate(self.writers):
            if (wr_gnt >> i) & 1:
                if wr[i] is None:
                    model.fail(f"writer {i} granted without a request")
                else:
                    writer.granted(self.cycle)
        for r, reader in enumerate(self.readers):
            if (rd_gnt >> r) & 1:
                if rd[r] is None:
                    model.fail(f"reader {r} granted without a request")
                else:
                    reader.granted(self.cycle)
            if (head_gnt >> r) & 1:
                if frees[r] is None:
                    model.fail(f"reader {r} head free granted without a request")
                else:
                    reader.granted_free(self.cycle)
        for s, source in enumerate(self.discarders):
            if (ready >> s) & 1 and disc[s] is not None:
                source.accepted()
        if self.first_rule:
            self.check_first(wr, rd, frees, wr_gnt, rd_gnt, head_gnt)

    # Reader 0 goes ahead of the pair writers on a bank that owes neither
    # group. A bank owes a group only after one of its requests there was
    # refused, so the rule is checked where nothing was refused last cycle
    # and no other reader competes. Discards must be off, because the
    # discard engine's reads are not seen here.
    def check_first(self, wr, rd, frees, wr_gnt, rd_gnt, head_gnt):
        def bank(cell):
            return cell % self.banks

        wanted = [(bank(x[0]), (wr_gnt >> i) & 1) for i, x in enumerate(wr) if x is not None]
        wanted += [(bank(x[0]), (rd_gnt >> r) & 1) for r, x in enumerate(rd) if x is not None]
        wanted += [(bank(x), (head_gnt >> r) & 1) for r, x in enumerate(frees) if x is not None]
        lost = {b for b, granted in wanted if not granted}

        if rd[0] is not None:
            target = bank(rd[0][0])
            pair = [i for i in range(1, self.ports) if wr[i] is not None and bank(wr[i][0]) == target]
            single = [i for i in (0, self.nw - 1) if wr[i] is not None and bank(wr[i][0]) == target]
            readers = [r for r in range(1, self.ports) if rd[r] is not None and bank(rd[r][0]) == target]
            readers += [r for r, x in enumerate(frees) if x is not None and bank(x) == target]
            if pair and not single and not readers and target not in self.lost_banks:
                self.first_checks += 1
                if not rd_gnt & 1:
                    self.model.fail(f"reader 0 lost bank {target} to pair writers {pair} "
                                    f"in cycle {self.cycle}")
        self.lost_banks = lost

    # Writer 0's lookahead: entries 0 to 2 are its preallocated cells, and the
    # entries move down by one on each pop, so entry k is popped k pops later
    def check_lookahead(self, pre_valid, pre_cells):
        dut = self.dut
        valid = value(dut.o_pre_up_valid)
        up = unpack(value(dut.o_pre_up_cell), CELL_W, PREALLOC_UP)
        if not self.lookahead:
            if valid:
                self.model.fail("lookahead valid in a store without one")
            return
        if valid:
            self.up_valid_cycles += 1
            if not pre_valid or up[:PREALLOC] != pre_cells:
                self.model.fail(f"lookahead {up} does not start with the preallocated {pre_cells}")
            if len(set(up)) != PREALLOC_UP:
                self.model.fail(f"lookahead {up} names a cell twice")
            if self.up_prev is not None:
                kept = self.up_prev[1:] if self.up_popped else self.up_prev
                if up[:len(kept)] != kept:
                    self.model.fail(f"lookahead {self.up_prev} became {up}")
        self.up_prev = up if valid else None

    async def run(self, limit):
        start = self.cycle
        while not self.idle():
            await self.step()
            if self.cycle - start > limit:
                raise CheckError(f"watchdog: traffic not drained in {limit} cycles")

    async def drain(self, cycles=64):
        for _ in range(cycles):
            await self.step()

    def check_end(self):
        model = self.model
        assert not model.errors, model.errors[:5]
        assert self.free_count == self.cells, \
            f"free count {self.free_count} at the end, expected {self.cells}"
        if self.cells >= 2 * self.held:
            assert all(self.pre_valid), "a writer is short of cells at the end"
        model.discarding.clear()
        self.check_waits()

    # Every grant within the worst case of its slot
    def check_waits(self):
        for kind, agents in (("writer", self.writers), ("reader", self.readers)):
            for agent in agents:
                bound = wait_bound(agent.index, self.ports)
                worst = max(agent.waits, default=0)
                assert worst <= bound, f"{kind} {agent.index} waited {worst} cycles, bound {bound}"
        bound = head_free_bound(self.ports)
        for agent in self.readers:
            worst = max(agent.free_waits, default=0)
            assert worst <= bound, f"head free of reader {agent.index} waited {worst} cycles, bound {bound}"

    def wait_summary(self):
        text = []
        for kind, agents in (("writer", self.writers), ("reader", self.readers)):
            for agent in agents:
                if agent.waits:
                    mean = sum(agent.waits) / len(agent.waits)
                    text.append(f"{kind} {agent.index}: {len(agent.waits)} grants, "
                                f"mean wait {mean:.2f}, worst {max(agent.waits)}")
        for agent in self.readers:
            if agent.free_waits:
                text.append(f"head free {agent.index}: worst wait {max(agent.free_waits)}")
        return "; ".join(text)


def configure(env, chains, idle, stall, disc, rewrite, min_cells=1, max_cells=17, cut=0.0):
    for writer in env.writers:
        writer.chains    = chains
        writer.idle_rate = idle
        writer.min_cells = min_cells
        writer.max_cells = max_cells
    for reader in env.readers:
        reader.stall_rate = stall
    env.disc_rate    = disc
    env.rewrite_rate = rewrite
    env.cut_rate     = cut


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_first_cycle_and_chain_rate(dut):
    """Write in the first cycle after reset, then a chain back to back both ways."""
    env = StoreEnv(dut)
    await env.reset()
    writer = env.writers[0]
    writer.chains    = 1
    writer.min_cells = 17
    writer.max_cells = 17
    env.reader_of = lambda w: 0

    # Writer pops every cycle on an idle store
    await env.step()
    assert env.pre_valid[0], "no preallocated cells in the first cycle after reset"
    assert writer.grant_cycles == [env.cycle], "write in the first cycle after reset not granted"
    reader = env.readers[0]
    while reader.chain is None and not reader.queue:
        await env.step()
    cycles = writer.grant_cycles
    assert cycles == list(range(cycles[0], cycles[0] + 17)), f"write grants {cycles}"

    # Reader follows the links at one cell per cycle
    await env.run(200)
    cycles = reader.grant_cycles
    assert cycles == list(range(cycles[0], cycles[0] + 17)), f"read grants {cycles}"
    returns = reader.return_cycles
    assert returns == [c + RD_LAT for c in cycles], f"returns {returns}"
    await env.drain()
    env.check_end()


@cocotb.test()
async def test_writer_full_rate(dut):
    """One writer pops a cell every cycle for a long run and is never starved."""
    env = StoreEnv(dut)
    await env.reset()
    env.sink = True
    writer = env.writers[0]
    writer.chains    = 40
    writer.min_cells = 17
    writer.max_cells = 17
    await env.run(2000)
    cycles = writer.grant_cycles
    assert len(cycles) == 680
    gaps = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    assert not gaps, f"writer stalled {len(gaps)} times"
    if env.lookahead:
        assert env.up_valid_cycles > 0, "the lookahead of writer 0 was never valid"
    await env.drain()
    env.check_end()


@cocotb.test()
async def test_random_traffic(dut):
    """Random chains, reads, rewrites and discards with stalls."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=100, idle=0.3, stall=0.2, disc=0.2, rewrite=0.3)
    await env.run(20000)
    await env.drain()
    env.check_end()
    dut._log.info("cycles %d, chains read %d, discarded %d",
                  env.cycle, env.chains_read, env.chains_discarded)
    assert env.chains_read > 0 and env.chains_discarded > 0


@cocotb.test()
async def test_bank_contention(dut):
    """Every writer and reader at full rate, so banks are contended."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=80, idle=0.0, stall=0.0, disc=0.15, rewrite=0.2, min_cells=5)
    await env.run(20000)
    await env.drain()
    env.check_end()
    total = sum(r.reads for r in env.readers) + sum(w.pops for w in env.writers)
    dut._log.info("cycles %d, accesses %d, %.2f per cycle",
                  env.cycle, total, total / env.cycle)
    dut._log.info("%s", env.wait_summary())


@cocotb.test()
async def test_long_discards(dut):
    """Only discards, long and short chains from every source."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=40, idle=0.1, stall=0.0, disc=1.0, rewrite=0.0)
    await env.run(20000)
    await env.drain()
    env.check_end()
    assert env.chains_discarded == 40 * env.nw


@cocotb.test()
async def test_small_store(dut):
    """Store too small to back every writer: one-cell chains from writer 0."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=0, idle=0.2, stall=0.2, disc=0.3, rewrite=0.3, max_cells=1)
    env.writers[0].chains = 60
    await env.run(20000)
    await env.drain()
    env.check_end()
    dut._log.info("cycles %d, chains read %d, discarded %d",
                  env.cycle, env.chains_read, env.chains_discarded)
    assert env.chains_read > 0 and env.chains_discarded > 0


@cocotb.test()
async def test_pair_chain_rate(dut):
    """A pair member alone writes and reads a chain at one cell per cycle."""
    env = StoreEnv(dut)
    await env.reset()
    member = min(3, env.ports - 1)
    writer = env.writers[member]
    writer.chains    = 1
    writer.min_cells = 17
    writer.max_cells = 17
    env.reader_of = lambda w: member
    reader = env.readers[member]
    while reader.chain is None and not reader.queue:
        await env.step()
    cycles = writer.grant_cycles
    assert cycles == list(range(cycles[0], cycles[0] + 17)), f"write grants {cycles}"
    await env.run(200)
    cycles = reader.grant_cycles
    assert cycles == list(range(cycles[0], cycles[0] + 17)), f"read grants {cycles}"
    assert reader.return_cycles == [c + RD_LAT for c in cycles], f"returns {reader.return_cycles}"
    await env.drain()
    env.check_end()


@cocotb.test()
async def test_pair_contention(dut):
    """Both members of every pair write and read at full rate: grant waits stay
    within their slot's worst case and the members share the slot."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=60, idle=0.0, stall=0.0, disc=0.1, rewrite=0.1, min_cells=3)
    start = {}
    done = {}
    while not env.idle():
        await env.step()
        for w in env.writers:
            if w.pops and w.index not in start:
                start[w.index] = env.cycle
            if w.chains == 0 and w.chain is None and w.index not in done:
                done[w.index] = env.cycle
        assert env.cycle < 40000, "traffic not drained"
    await env.drain()
    env.check_end()
    dut._log.info("cycles %d; %s", env.cycle, env.wait_summary())

    # Members of one pair finish their equal work at about the same time
    for first in range(1, env.ports - 1, 2):
        second = first + 1
        span = [done[i] - start[i] for i in (first, second)]
        assert min(span) >= 0.8 * max(span), f"pair {first}-{second} spans {span}"


@cocotb.test()
async def test_egress0_ahead_of_pairs(dut):
    """Every pair member writes chains that reader 0 alone reads, as endpoints
    writing upstream do, and reader 0 goes ahead of the pair writers."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=60, idle=0.0, stall=0.0, disc=0.0, rewrite=0.0, min_cells=5)
    env.writers[0].chains = 0
    env.writers[-1].chains = 0
    env.reader_of = lambda w: 0
    env.first_rule = True
    await env.run(40000)
    await env.drain()
    env.check_end()
    dut._log.info("cycles %d, rule checked in %d cycles; %s",
                  env.cycle, env.first_checks, env.wait_summary())
    assert env.first_checks > 0, "reader 0 never met a pair writer on its bank"


@cocotb.test()
async def test_cut_chains(dut):
    """Chains cut short (no last flag, last link naming held cells) are discarded
    by count among normal traffic."""
    env = StoreEnv(dut)
    await env.reset()
    configure(env, chains=60, idle=0.2, stall=0.1, disc=0.2, rewrite=0.2, cut=0.3)
    await env.run(30000)
    await env.drain()
    env.check_end()
    dut._log.info("cycles %d, chains read %d, discarded %d, cut %d",
                  env.cycle, env.chains_read, env.chains_discarded, env.chains_cut)
    assert env.chains_cut > 0 and env.chains_read > 0


@cocotb.test()
async def test_cut_chain_reuse(dut):
    """A cut chain of n cells is discarded while its writer still holds the two
    cells its last link names, and those cells start the writer's next chain."""
    env = StoreEnv(dut)
    await env.reset()
    writer = env.writers[0]
    env.reader_of = lambda w: 0
    for n in range(1, 8):
        writer.chains    = 1
        writer.min_cells = n
        writer.max_cells = n
        env.cut_rate     = 1.0
        while writer.chains or writer.chain is not None:
            await env.step()
        cut_chain = env.discarders[0].queue[-1]
        link = env.model.mem[cut_chain.cells[-1]][1]
        named = [(link >> 15) & 0x3FF, (link >> 5) & 0x3FF]

        # The next chain starts while the discard may still be walking
        writer.chains = 1
        writer.min_cells = 3
        writer.max_cells = 3
        env.cut_rate = 0.0
        await env.step()
        assert env.pre_cells[0][:2] == named, f"held {env.pre_cells[0]}, named {named}"
        await env.run(500)
        reused = env.readers[0].grant_cycles
        assert reused, "next chain not read"
    await env.drain()
    env.check_end()
    assert env.chains_cut == 7 and env.chains_read == 7 and env.chains_discarded == 7
