# =============================================================================
# test_store_recycle.py : one list starved while the whole store recycles
# =============================================================================

import cocotb

from model.harness import check_credits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.pcie import mem_window, mem_write
from tb.starve import CellCount, Completer, CreditHold, Feeder, Pump, Requester, WriteStream
from tb.stream import CLS_NP, CLS_P

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
STORE_CELLS      = 1024
HOST_SPAN        = 0x4_0000
HELD_PORT        = 2
PARTNER_HEADERS  = 32                            # posted InitFC of the link model
HOLD_MIN         = 3_000
HOLD_MAX         = 20_000
RECYCLE_CELLS    = 3 * STORE_CELLS // 2


def window_of(port: int) -> int:
    return mem_window(port)[0] + 0x1_0000


def host_of(port: int) -> int:
    return HOST_BASE + port * 0x10_0000


def payload(seed: int, size: int) -> bytes:
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(size))


# -----------------------------------------------------------------------------
# Posted list of port 2 held past a store recycle
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_starved_list_past_recycle(dut):
    """Port 2's posted credits held while more than the whole store passes, then released."""
    env = await raw_bench(dut, watchdog=HOLD_MAX + 120_000)
    pump = Pump(env)
    feeders = [pump.add(Feeder(env, port)) for port in range(5)]
    turnover = CellCount(env)

    # Root complex answers endpoint reads, endpoint 2 answers root reads
    pump.add(Completer(env, 0, requester(0), chunk=128, latency=80, send=feeders[0].send))
    pump.add(Completer(env, 2, requester(2), chunk=64, latency=40, send=feeders[2].send))

    # Writes from port 0 to ports 1, 3 and 4, and their endpoints reading host
    background = WriteStream(feeders[0].send, requester(0), [window_of(port) for port in (1, 3, 4)], size=256)
    background.backlog = lambda: len(feeders[0].queues[CLS_P]) < 3
    pump.add(background)
    readers = []
    for port in (1, 3, 4):
        reader = Requester(env, port, requester(port), send=feeders[port].send, tags=8)
        addresses = (host_of(port) + (index * 256) % HOST_SPAN for index in range(10**9))
        reader.stream(addresses, 256, backlog=lambda feeder=feeders[port]: len(feeder.queues[CLS_NP]) < 2)
        readers.append(pump.add(reader))
    await env.cycles(1000)

    # Spend the partner's posted headers with its returns held
    hold = CreditHold(env, HELD_PORT, CLS_P)
    hold.start()
    for index in range(PARTNER_HEADERS):
        feeders[0].send(mem_write(window_of(HELD_PORT) + 0x40 * index, payload(index, 64), requester(0), tag=index))
    await env.wait_until(lambda: hold.available() is not None and hold.available()[0] == 0, 10_000,
                         f"port {HELD_PORT} posted partner headers to run out")
    launched = hold.launched()

    # Writes of every size from four sources queue behind the held class
    stuck = [(0, 512), (0, 256), (0, 4), (1, 256), (0, 128), (3, 508), (0, 508), (4, 64), (0, 64), (0, 260)]
    for index, (port, size) in enumerate(stuck):
        address = window_of(HELD_PORT) + 0x2000 + index * 0x200
        feeders[port].send(mem_write(address, payload(0x40 + index, size), requester(port), tag=0x80 + index))

    # A root read and completions for endpoint 2 stamped behind them
    root_reader = Requester(env, 0, requester(0), send=feeders[0].send, tags=4)
    root_reader.stream([(window_of(HELD_PORT) + 0x8000 + 0x100 * index, 64) for index in range(4)])
    pump.add(root_reader)
    held_reader = Requester(env, HELD_PORT, requester(HELD_PORT), send=feeders[HELD_PORT].send, tags=4)
    held_reader.stream([(host_of(HELD_PORT) + 0x200 * index, 128) for index in range(6)])
    pump.add(held_reader)

    def queued_posted() -> int:
        return sum(1 for expect in env.model.pending[HELD_PORT] if expect.cls == CLS_P)

    await env.wait_until(lambda: queued_posted() >= len(stuck), 10_000, f"the writes to queue for port {HELD_PORT}")

    # Hold until more than the whole store has been recycled around the waiting heads
    start_cycle = env.cycle
    start_cells = turnover.total
    while env.cycle - start_cycle < HOLD_MIN or turnover.total - start_cells < RECYCLE_CELLS:
        if env.cycle - start_cycle > HOLD_MAX:
            break
        await env.cycles(100)
    recycled = turnover.total - start_cells
    held_cycles = env.cycle - start_cycle
    waiting = queued_posted()
    overrun = (hold.launched() - launched) % 256
    dut._log.info(f"starved_list: held port {HELD_PORT} posted for {held_cycles} cycles while {recycled} cells passed, "
                  f"{waiting} posted TLPs waiting, {overrun} sent without a partner header")

    # Release and deliver everything
    hold.release()
    background.running = False
    for reader in readers:
        reader.stop()

    def quiet() -> bool:
        return (all(feeder.pending() == 0 for feeder in feeders)
                and all(reader.idle() for reader in readers + [root_reader, held_reader])
                and root_reader.plan is None and held_reader.plan is None)

    await env.wait_until(quiet, 60_000, "the feeders and requesters to finish")
    await env.drain(limit=60_000)
    await env.cycles(300)
    env.finish()
    check_credits(env)
    assert recycled > STORE_CELLS, f"only {recycled} cells passed while port {HELD_PORT} was held"
    assert waiting >= len(stuck), f"only {waiting} posted TLPs were waiting for port {HELD_PORT}"
    assert overrun == 0, f"{overrun} posted TLPs sent on port {HELD_PORT} without partner credits"
    assert root_reader.completed == 4 and held_reader.completed == 6, "reads behind the held writes not completed"

