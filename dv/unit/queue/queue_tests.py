# =============================================================================
# queue_tests.py : csw_queue unit tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from queue_model import (CLS_CPL, CLS_NP, CLS_P, DESC, DESC_BITS, NUM_CLS, SRC_LOCAL,
                         CheckError, QueueModel, pack, unpack)

# -----------------------------------------------------------------------------
# Limits
# -----------------------------------------------------------------------------
HEAD_GAP_QUIET = 3          # cycles a model head may be missing, no other read or enqueue
HEAD_GAP_READS = 4          # the same under random traffic, per list of the build, plus 4
ELIG_LAG       = 1          # cycles eligibility may trail the model
ENQ_WAIT_LIMIT = 1000       # cycles an enqueuer may wait for ready, a hang
CYCLE_LIMIT    = 200_000    # watchdog for every test


def value(signal):
    return int(signal.value)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Source:
    def __init__(self, index):
        self.index = index
        self.req   = None            # (port, cls, desc) held until accepted
        self.wait  = 0
        self.script = []             # directed requests: (start cycle, port, cls, fields)


class QueueEnv:
    def __init__(self, dut):
        self.dut      = dut
        self.ports    = int(dut.PORTS.value)
        self.cells    = int(dut.CELLS.value)
        self.banks    = int(dut.BANKS.value)
        self.ne       = self.ports + 1
        self.lists    = self.ports * NUM_CLS
        self.rng      = random.Random(cocotb.RANDOM_SEED)
        self.model    = QueueModel(self.ports)
        self.sources  = [Source(i) for i in range(self.ne)]
        self.cycle    = 0
        self.free     = list(range(self.cells))
        self.release  = []           # (cycle, cell)
        self.gap      = [0] * self.lists
        self.lag      = [0] * self.lists
        self.gap_limit = HEAD_GAP_QUIET
        self.busy_gap = HEAD_GAP_READS * self.lists + 4
        self.max_gap  = 0
        self.max_wait = 0
        self.accepts  = []
        self.deqs     = []
        self.head_v   = 0
        self.head_e   = 0
        self.heads    = [None] * self.lists
        self.last_valid = 0
        self.last_deq = 0
        self.empty_seen = [0] * self.ports
        self.busy_seen  = [0] * self.ports
        # Random traffic knobs
        self.enq_rate    = 0.0
        self.deq_rate    = 0.0
        self.port_weight = None
        self.cls_weight  = [1, 1, 1]
        self.ro_rate     = 0.2
        self.borrow_rate = 0.0       # completions stamped against another port
        self.bank_only   = None      # draw cells of one bank only
        self.free_delay  = 8
        self.reuse_first = False     # take the cell freed last, at once
        self.deq_mask    = None      # function (port, cls) -> allowed
        self.deq_script  = {}        # cycle -> list of (port, cls) that must dequeue
        self.random_deq  = True
        self.active      = None      # sources allowed to raise random requests

    # -------------------------------------------------------------------------
    # Clock, reset, drive
    # -------------------------------------------------------------------------
    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 1666, "ps").start())
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_enq_valid.value = 0
        dut.i_enq_port.value = 0
        dut.i_enq_cls.value = 0
        dut.i_enq_desc.value = 0
        dut.i_deq.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        self.model   = QueueModel(self.ports)
        for src in self.sources:
            src.req = None
            src.wait = 0
        self.free = list(range(self.cells))
        self.release = []
        self.gap = [0] * self.lists
        self.lag = [0] * self.lists
        self.accepts = []
        self.deqs = []
        dut.i_rst_n.value = 1

    def list_index(self, port, cls):
        return port * NUM_CLS + cls

    def take_cell(self):
        pool = self.free
        if self.bank_only is not None:
            pool = [c for c in self.free if c % self.banks == self.bank_only]
        if not pool:
            return None
        cell = pool[-1] if self.reuse_first else self.rng.choice(pool)
        self.free.remove(cell)
        return cell

    def make_desc(self, src, cls, fields=None):
        cell = self.take_cell()
        if cell is None:
            return None
        rng = self.rng
        stamp_src = SRC_LOCAL if src == self.ne - 1 else src
        if cls == CLS_CPL and rng.random() < self.borrow_rate:
            stamp_src = rng.randrange(self.ports)
        desc = {
            "cell0": cell, "cell1": rng.getrandbits(10), "dwords": rng.randint(3, 133),
            "tx_data": rng.randint(0, 32), "ro": int(cls == CLS_CPL and rng.random() < self.ro_rate),
            "stamp_src": stamp_src, "stamp": rng.getrandbits(11), "ret_src": rng.randrange(6),
            "ret_cls": rng.randrange(3), "ret_data": rng.randint(0, 32),
        }
        if fields:
            desc.update(fields)
        return desc

    def new_requests(self):
        rng = self.rng
        for src in self.sources:
            if src.req is not None:
                continue
            if src.script:
                start, port, cls, fields = src.script[0]
                if start <= self.cycle:
                    desc = self.make_desc(src.index, cls, fields)
                    if desc is not None:
                        src.script.pop(0)
                        src.req = (port, cls, desc)
                continue
            if self.active is not None and src.index not in self.active:
                continue
            if rng.random() >= self.enq_rate:
                continue
            weights = self.port_weight or [1] * self.ports
            port = rng.choices(range(self.ports), weights)[0]
            cls = rng.choices(range(NUM_CLS), self.cls_weight)[0]
            if cls == CLS_P and port == src.index:
                # No TLP goes back out of its ingress port
                others = [p for p in range(self.ports) if p != port and weights[p]]
                if not others:
                    continue
                port = rng.choice(others)
            desc = self.make_desc(src.index, cls)
            if desc is not None:
                src.req = (port, cls, desc)

    def drive_requests(self):
        valid = 0
        ports = 0
        classes = 0
        descs = 0
        for src in self.sources:
            if src.req is None:
                descs |= self.rng.getrandbits(DESC_BITS) << (DESC_BITS * src.index)
                continue
            port, cls, desc = src.req
            valid |= 1 << src.index
            ports |= port << (3 * src.index)
            classes |= cls << (2 * src.index)
            descs |= pack(DESC, desc) << (DESC_BITS * src.index)
        self.dut.i_enq_valid.value = valid
        self.dut.i_enq_port.value = ports
        self.dut.i_enq_cls.value = classes
        self.dut.i_enq_desc.value = descs

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, edge=True):
        dut = self.dut

        # Edge: transfers of the cycle that ended
        if edge:
            await RisingEdge(dut.i_clk)
        self.apply()
        self.cycle += 1
        if self.cycle > CYCLE_LIMIT:
            raise CheckError("cycle watchdog")
        self.release_cells()
        self.new_requests()
        self.drive_requests()

        # Mid-cycle: heads checked, dequeues chosen
        await FallingEdge(dut.i_clk)
        self.check_heads()
        deq = self.choose_deqs()
        dut.i_deq.value = deq
        self.last_valid = self.head_v
        self.last_deq = deq

        # Settled: enqueue handshakes of this cycle
        await ReadOnly()
        ready = value(dut.o_enq_ready)
        valid = value(dut.i_enq_valid)
        self.accepts = []
        seen = set()
        for src in self.sources:
            bit = 1 << src.index
            if not valid & bit:
                if ready & bit:
                    pass
                continue
            if ready & bit:
                port, cls, desc = src.req
                key = (port, cls)
                if key in seen:
                    raise CheckError(f"two enqueues to list {key} in cycle {self.cycle}")
                seen.add(key)
                self.accepts.append((port, cls, desc))
                src.req = None
                self.max_wait = max(self.max_wait, src.wait)
                src.wait = 0
            else:
                src.wait += 1
                if src.wait > ENQ_WAIT_LIMIT:
                    raise CheckError(f"enqueuer {src.index} waited {src.wait} cycles")
        self.deqs = [(l // NUM_CLS, l % NUM_CLS) for l in range(self.lists) if (deq >> l) & 1]

    def apply(self):
        taken = self.model.cycle(self.accepts, self.deqs)
        for port, cls, desc in taken:
            self.release.append((self.cycle + self.rng.randint(0, self.free_delay), desc["cell0"]))
        self.accepts = []
        self.deqs = []

    def release_cells(self):
        keep = []
        for when, cell in self.release:
            if when <= self.cycle:
                self.free.append(cell)
            else:
                keep.append((when, cell))
        self.release = keep

    def check_ports(self):
        """A port is empty exactly when the model lists nothing for it."""
        empty = value(self.dut.o_port_empty)
        for port in range(self.ports):
            expect = all(self.model.depth(port, cls) == 0 for cls in range(NUM_CLS))
            got = (empty >> port) & 1
            if got != int(expect):
                raise CheckError(f"cycle {self.cycle}: port {port} empty {got}, model lists "
                                 f"{[self.model.depth(port, c) for c in range(NUM_CLS)]}")
            if got:
                self.empty_seen[port] += 1
            else:
                self.busy_seen[port] += 1

    def check_heads(self):
        dut = self.dut
        self.check_ports()
        self.head_v = value(dut.o_head_valid)
        self.head_e = value(dut.o_head_eligible)
        descs = value(dut.o_head_desc)
        for l in range(self.lists):
            port, cls = divmod(l, NUM_CLS)
            expect = self.model.head(port, cls)
            valid = (self.head_v >> l) & 1
            if valid:
                got = unpack(DESC, (descs >> (DESC_BITS * l)) & ((1 << DESC_BITS) - 1))
                self.heads[l] = got
                if expect is None:
                    raise CheckError(f"cycle {self.cycle}: list {port}/{cls} head valid but empty")
                # A head loaded by an enqueue gets its stamp in its second cycle
                fresh = not (self.last_valid >> l) & 1 or (self.last_deq >> l) & 1
                if fresh:
                    got = dict(got, stamp=expect["stamp"]) if expect is not None else got
                if got != expect:
                    raise CheckError(f"cycle {self.cycle}: list {port}/{cls} head {got} "
                                     f"expected {expect}")
                self.gap[l] = 0
                eligible = (self.head_e >> l) & 1
                model_ok = self.model.eligible(port, cls)
                if eligible and not model_ok:
                    raise CheckError(f"cycle {self.cycle}: list {port}/{cls} eligible early, "
                                     f"stamp {got['stamp']} src {got['stamp_src']}")
                if model_ok and not eligible:
                    self.lag[l] += 1
                    if self.lag[l] > ELIG_LAG:
                        raise CheckError(f"cycle {self.cycle}: list {port}/{cls} not eligible "
                                         f"for {self.lag[l]} cycles")
                else:
                    self.lag[l] = 0
            else:
                self.lag[l] = 0
                if expect is not None:
                    self.gap[l] += 1
                    self.max_gap = max(self.max_gap, self.gap[l])
                    if self.gap[l] > self.gap_limit:
                        raise CheckError(f"cycle {self.cycle}: list {port}/{cls} head missing "
                                         f"for {self.gap[l]} cycles")

    def choose_deqs(self):
        deq = 0
        forced = self.deq_script.pop(self.cycle, [])
        for port, cls in forced:
            l = self.list_index(port, cls)
            if not (self.head_v >> l) & 1 or not (self.head_e >> l) & 1:
                raise CheckError(f"cycle {self.cycle}: scripted dequeue of {port}/{cls} "
                                 f"finds no eligible head")
            deq |= 1 << l
        if not self.random_deq:
            return deq
        for port in range(self.ports):
            if any(p == port for p, _ in forced):
                continue
            if self.rng.random() >= self.deq_rate:
                continue
            ready = []
            for cls in range(NUM_CLS):
                l = self.list_index(port, cls)
                allowed = self.deq_mask is None or self.deq_mask(port, cls)
                if (self.head_v >> l) & 1 and (self.head_e >> l) & 1 and allowed:
                    ready.append(l)
            if ready:
                deq |= 1 << self.rng.choice(ready)
        return deq

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000):
        self.enq_rate = 0.0
        self.deq_rate = 1.0
        self.deq_mask = None
        self.random_deq = True
        for _ in range(limit):
            await self.step()
            busy = any(src.req or src.script for src in self.sources)
            queued = sum(self.model.depth(p, c) for p in range(self.ports) for c in range(NUM_CLS))
            if not busy and queued == 0:
                break
        await self.step()
        queued = sum(self.model.depth(p, c) for p in range(self.ports) for c in range(NUM_CLS))
        if queued or self.head_v:
            raise CheckError(f"drain left {queued} queued, heads {self.head_v:#x}")


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_mix(dut):
    """Every source to every list, dequeues by eligibility"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.enq_rate = 0.5
    env.deq_rate = 0.6
    env.borrow_rate = 0.1
    await env.run(6000)
    await env.drain()
    dut._log.info("enqueued %d, max head gap %d, max enqueue wait %d",
                  env.model.enqueued, env.max_gap, env.max_wait)
    assert env.model.enqueued > 1000


@cocotb.test()
async def posted_starved(dut):
    """Posted lists held back so requests and completions wait on stamps"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.enq_rate = 0.4
    env.deq_rate = 0.8
    env.cls_weight = [3, 1, 1]
    for phase in range(6):
        held = phase % 2 == 0
        env.deq_mask = (lambda p, c: c != CLS_P) if held else None
        await env.run(600)
    await env.drain()
    dut._log.info("enqueued %d, max head gap %d, max enqueue wait %d",
                  env.model.enqueued, env.max_gap, env.max_wait)


@cocotb.test()
async def bank_contention(dut):
    """Every descriptor in one bank, all sources and egress ports busy"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.bank_only = 0
    env.enq_rate = 0.9
    env.deq_rate = 0.9
    env.free_delay = 2
    await env.run(4000)
    await env.drain()
    dut._log.info("enqueued %d, max head gap %d, max enqueue wait %d",
                  env.model.enqueued, env.max_gap, env.max_wait)


@cocotb.test()
async def stamp_wrap(dut):
    """Posted counts wrap the stamp width while requests follow them"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.enq_rate = 0.9
    env.deq_rate = 1.0
    env.port_weight = [1] + [0] * (env.ports - 1)
    env.cls_weight = [12, 1, 1]
    env.active = {1}
    env.free_delay = 1
    while env.model.p_deq_total[0][1] < 2048 + 300 and env.cycle < 60000:
        await env.step()
    wrapped = env.model.p_deq_total[0][1]
    await env.drain()
    dut._log.info("%d posted TLPs from source 1 left port 0 in %d cycles", wrapped, env.cycle)
    assert env.cycle < 60000, "stamp wrap not reached"


# -----------------------------------------------------------------------------
# Enqueue next to a dequeue on one list
# -----------------------------------------------------------------------------
async def settle(env, port, cls, depth):
    """Wait until a list holds depth entries with an eligible head"""
    l = env.list_index(port, cls)
    for _ in range(200):
        await env.step()
        busy = any(src.req or src.script for src in env.sources)
        if not busy and env.model.depth(port, cls) == depth \
                and (env.head_v >> l) & 1 and (env.head_e >> l) & 1:
            return
    raise CheckError(f"list {port}/{cls} did not settle at depth {depth}")


async def spacing_case(env, port, cls, depth, spacing):
    """Head of a list of depth entries dequeued in cycle t, next enqueue raised in t+spacing"""
    src = env.sources[0]
    for _ in range(depth):
        src.script.append((0, port, cls, None))
    await settle(env, port, cls, depth)
    t = env.cycle + 4
    env.deq_script[t] = [(port, cls)]
    src.script.append((t + spacing, port, cls, None))
    while env.cycle < t + max(spacing, 0) + 8:
        await env.step()
    if env.model.depth(port, cls) != depth:
        raise CheckError(f"list {port}/{cls} depth {env.model.depth(port, cls)} "
                         f"after spacing {spacing}, expected {depth}")
    await env.drain()


@cocotb.test()
async def enqueue_dequeue_spacing(dut):
    """Counterexample 1: enqueue from 2 cycles before to 3 cycles after a dequeue"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = HEAD_GAP_QUIET
    env.free_delay = 0
    env.reuse_first = True
    for port, cls in ((0, CLS_NP), (env.ports - 1, CLS_P), (0, CLS_CPL)):
        for depth in (1, 2, 3):
            for spacing in range(-2, 4):
                env.random_deq = False
                await spacing_case(env, port, cls, depth, spacing)
    dut._log.info("max head gap %d", env.max_gap)


@cocotb.test()
async def stamp_after_credit_wait(dut):
    """Counterexample 2: a request held for credits, a later posted TLP leaves first"""
    env = QueueEnv(dut)
    await env.start()
    env.random_deq = False
    src = env.sources[1]
    src.script.append((0, 0, CLS_NP, None))
    src.script.append((0, 0, CLS_NP, None))
    await settle(env, 0, CLS_NP, 2)
    src.script.append((0, 0, CLS_P, None))
    await settle(env, 0, CLS_P, 1)
    t = env.cycle + 2
    env.deq_script[t] = [(0, CLS_P)]
    env.deq_script[t + 2] = [(0, CLS_NP)]
    while env.cycle < t + 7:
        await env.step()

    # The second request became head after the posted TLP left, and eligible
    # one cycle after it was loaded
    l = env.list_index(0, CLS_NP)
    if not (env.head_v >> l) & 1 or not (env.head_e >> l) & 1:
        raise CheckError("request not eligible after the later posted TLP left")
    await env.drain()


@cocotb.test()
async def borrowed_stamp(dut):
    """Counterexamples 5 and 6: a completion stamped against another source's posted TLPs"""
    env = QueueEnv(dut)
    await env.start()
    env.random_deq = False
    local = env.sources[env.ne - 1]
    ingress = env.sources[1]

    # A posted TLP from port 1 is held, then a completion stamped against port 1
    ingress.script.append((0, 0, CLS_P, None))
    await settle(env, 0, CLS_P, 1)
    local.script.append((0, 0, CLS_CPL, {"stamp_src": 1, "ro": 0}))
    for _ in range(20):
        await env.step()
    l = env.list_index(0, CLS_CPL)
    if not (env.head_v >> l) & 1 or (env.head_e >> l) & 1:
        raise CheckError("completion eligible ahead of an earlier posted TLP")

    # The posted TLP leaves, then a later one passes the waiting completion
    env.deq_script[env.cycle + 2] = [(0, CLS_P)]
    for _ in range(6):
        await env.step()
    ingress.script.append((0, 0, CLS_P, None))
    await settle(env, 0, CLS_P, 1)
    env.deq_script[env.cycle + 2] = [(0, CLS_P)]
    for _ in range(6):
        await env.step()
    if not (env.head_e >> l) & 1:
        raise CheckError("completion not eligible after every earlier posted TLP left")
    await env.drain()


@cocotb.test()
async def back_to_back_one_list(dut):
    """Four sources feed one list while it is dequeued every time it is valid"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = HEAD_GAP_QUIET + 2
    env.enq_rate = 1.0
    env.deq_rate = 1.0
    env.port_weight = [0] * (env.ports - 1) + [1]
    env.cls_weight = [0, 1, 0]
    await env.run(1500)

    # A request head launches every fifth cycle, so the list drains slower
    # than it was filled
    await env.drain(limit=6000)
    dut._log.info("enqueued %d, max head gap %d, max enqueue wait %d",
                  env.model.enqueued, env.max_gap, env.max_wait)


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with lists full, then an enqueue in the first cycle after reset"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.enq_rate = 0.7
    env.deq_rate = 0.3
    await env.run(500)
    await FallingEdge(dut.i_clk)
    await env.reset()
    env.enq_rate = 0.0
    env.sources[1].script.append((0, 0, CLS_NP, None))
    env.sources[2].script.append((0, 0, CLS_P, None))
    await env.step(edge=False)
    if (value(dut.o_enq_ready) & 0b110) not in (0b010, 0b100):
        raise CheckError("no enqueue taken in the first cycle after reset")
    env.enq_rate = 0.5
    env.deq_rate = 0.6
    await env.run(500)
    await env.drain()


# -----------------------------------------------------------------------------
# Enqueue arbitration
# -----------------------------------------------------------------------------
@cocotb.test()
async def enqueue_fairness(dut):
    """Enqueuer 1 and the local writer share a list while enqueuer 0 feeds another list"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.random_deq = True
    env.deq_rate = 1.0
    env.free_delay = 0
    shared = (0, CLS_P)
    other = (env.ports - 1, CLS_P)
    contenders = (1, env.ne - 1)
    third = 0
    rounds = 300
    for index in contenders:
        env.sources[index].script = [(0, *shared, None)] * rounds
    env.sources[third].script = [(0, *other, None)] * rounds

    # Each contender is taken before any other enqueuer is taken twice
    served = {index: 0 for index in (*contenders, third)}
    others_since = {index: 0 for index in (*contenders, third)}
    cycles = 0
    while min(served.values()) < 100:
        await env.step()
        cycles += 1
        if cycles > 3000:
            raise CheckError(f"served {served} in {cycles} cycles")
        valid = value(dut.i_enq_valid)
        taken = value(dut.o_enq_ready) & valid
        if bin(taken).count("1") > 1:
            raise CheckError(f"cycle {env.cycle}: {taken:#x} taken in one cycle")
        for index in served:
            if (taken >> index) & 1:
                served[index] += 1
                others_since[index] = 0
            elif taken and (valid >> index) & 1:
                others_since[index] += 1
                if others_since[index] >= env.ne:
                    raise CheckError(f"cycle {env.cycle}: enqueuer {index} waited through "
                                     f"{others_since[index]} grants to others")
    dut._log.info("served %s in %d cycles", served, cycles)

    for src in env.sources:
        src.script = []
    await env.drain()


@cocotb.test()
async def enqueue_rate(dut):
    """One enqueue taken in every cycle while every list stays short"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = HEAD_GAP_QUIET
    env.deq_rate = 1.0
    env.free_delay = 0
    rounds = 200
    targets = []
    for index in range(env.ne):
        target = ((index + 1) % env.ports, CLS_P) if index < env.ports else (0, CLS_NP)
        targets.append(target)
        env.sources[index].script = [(0, *target, None)] * rounds

    # After the first request every cycle takes one enqueue, because a list
    # emptied by its dequeue is loaded through the bypass and no read waits
    idle = 0
    taken_total = 0
    for _ in range(400):
        await env.step()
        valid = value(dut.i_enq_valid)
        taken = value(dut.o_enq_ready) & valid
        taken_total += bin(taken).count("1")
        if env.cycle > 4 and valid and not taken:
            idle += 1
    dut._log.info("taken %d in 400 cycles, %d cycles with requests and none taken",
                  taken_total, idle)
    if idle:
        raise CheckError(f"{idle} cycles with requests and no enqueue taken")
    for src in env.sources:
        src.script = []
    await env.drain()


@cocotb.test()
async def reads_and_enqueues_share(dut):
    """Deep lists dequeued on every port while every enqueuer keeps writing"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.enq_rate = 1.0
    env.deq_rate = 0.0
    await env.run(300)
    env.deq_rate = 1.0
    waits = 0
    for _ in range(3000):
        await env.step()
        waits = max(waits, max(src.wait for src in env.sources))
    await env.drain()
    dut._log.info("enqueued %d, longest enqueue wait %d, max head gap %d",
                  env.model.enqueued, env.max_wait, env.max_gap)
    # The stage waits only for the reads pending when it was loaded, which
    # are favored every second read, so each enqueuer is served within two
    # of the waits a list head may see
    if env.max_wait > 2 * env.busy_gap:
        raise CheckError(f"an enqueuer waited {env.max_wait} cycles behind reads")


# -----------------------------------------------------------------------------
# A list starved past one store recycle
# -----------------------------------------------------------------------------
@cocotb.test()
async def starved_list_recycle(dut):
    """One posted list held while the other lists recycle every cell twice"""
    env = QueueEnv(dut)
    await env.start()
    env.gap_limit = env.busy_gap
    env.free_delay = 0
    env.reuse_first = True
    held = (2 % env.ports, CLS_P)
    depth = 3 if env.cells >= 64 else 2
    for _ in range(depth):
        env.sources[1].script.append((0, *held, None))
    await settle(env, *held, depth)

    # Every other list turns its cells over while the held list keeps its own
    env.deq_mask = lambda p, c: (p, c) != held
    env.enq_rate = 0.6
    env.deq_rate = 1.0
    env.port_weight = [0 if p == held[0] else 1 for p in range(env.ports)]
    start = env.model.enqueued
    while env.model.enqueued - start < 2 * env.cells + 50:
        await env.step()
    env.port_weight = None
    if env.model.depth(*held) != depth:
        raise CheckError("the held list lost entries while starved")

    # Released, the held list leaves with its own descriptors
    await env.drain()
    dut._log.info("%d enqueues while the list was held", env.model.enqueued - start)


# -----------------------------------------------------------------------------
# Port occupancy for the link-down flush
# -----------------------------------------------------------------------------
@cocotb.test()
async def port_empty(dut):
    """o_port_empty against the model: single enqueues dequeued at once, bursts, and drains"""
    env = QueueEnv(dut)
    await env.start()
    env.random_deq = False
    env.free_delay = 0

    # One TLP of each class alone on each port, dequeued in the first cycle
    # it may leave, so the port is empty again as soon as possible
    for port in range(env.ports):
        for cls in (CLS_P, CLS_NP, CLS_CPL):
            env.sources[env.ne - 1].script.append((0, port, cls, {"ro": 0}))
            for _ in range(40):
                await env.step()
                l = env.list_index(port, cls)
                if (env.head_v >> l) & 1 and (env.head_e >> l) & 1:
                    env.deq_script[env.cycle + 1] = [(port, cls)]
                    await env.step()
                    break
            else:
                raise CheckError(f"list {port}/{cls} head never eligible")
            for _ in range(4):
                await env.step()
            if not (value(dut.o_port_empty) >> port) & 1:
                raise CheckError(f"port {port} not empty after its only TLP left")

    # Random bursts with heads dequeued at once, every port emptied and refilled
    env.random_deq = True
    env.gap_limit = env.busy_gap
    for _ in range(8):
        env.enq_rate = env.rng.choice([0.1, 0.3, 0.8])
        env.deq_rate = 1.0
        await env.run(env.rng.randint(50, 300))
        env.enq_rate = 0.0
        await env.run(120)
    await env.drain()
    for port in range(env.ports):
        if not env.empty_seen[port] or not env.busy_seen[port]:
            raise CheckError(f"port {port} empty in {env.empty_seen[port]} cycles, "
                             f"busy in {env.busy_seen[port]}")
    dut._log.info("empty %s, busy %s", env.empty_seen, env.busy_seen)
