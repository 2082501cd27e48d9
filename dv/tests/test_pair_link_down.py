# =============================================================================
# test_pair_link_down.py : link-down while a header waits for the pair decoder
# =============================================================================

import cocotb

from tb.bench import HOST_BASE, requester
from tb.pcie import mem_read, mem_window, mem_write
from tb.stream import CLS_NP, CLS_P
from test_link_down import (HELD_CYCLES, flush_bench, hold_at_zero, payload, recover, release, send_taken,
                            wait_for, wait_up)

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
PAIR             = (3, 4)
FALL_DELAYS      = (0, 1, 2, 3)                  # cycles after the write's beat is taken, less one


# -----------------------------------------------------------------------------
# Both members of a pair take a one-beat write in the same cycle
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pair_header_waiting_at_link_down(dut):
    """One header of a pair waits for the shared decoder while its link falls 1 to 4 cycles later.

    The falling port has a read from port 0 queued for it, so the flush answers
    that read with UR. The write was taken while the link was up, so it must be
    forwarded once, and the UR must wait behind it while port 0's partner
    holds its posted credits.
    """
    env = await flush_bench(dut)
    case = 0
    for falling in PAIR:
        other = PAIR[1] if falling == PAIR[0] else PAIR[0]
        link = env.ports[falling].link
        for delay in FALL_DELAYS:
            posted = await hold_at_zero(env, 0, CLS_P, avoid=falling)
            requests = await hold_at_zero(env, falling, CLS_NP)
            await send_taken(env, 0, mem_read(mem_window(falling)[0] + 0x40 * case, 64, requester(0),
                                              tag=0x40 + case))

            def drop_later(offer, delay=delay):
                link.drop(1, at=offer.accepted + 1 + delay)
            beside = env.send(other, mem_write(HOST_BASE + 0x1_0000 + 0x40 * case, payload(case, 4),
                                               requester(other), tag=0x60 + case))
            write = env.send(falling, mem_write(HOST_BASE + 0x40 * case, payload(case + 1, 4), requester(falling),
                                                tag=0x10 + case), on_accept=drop_later)
            await wait_for(env, lambda: not link.up, 2000, f"port {falling} link to fall")
            env.log.info(f"port {falling} write taken in cycle {write.accepted}, port {other} write in cycle "
                         f"{beside.accepted}, link down in cycle {link.down_cycle}")
            assert write.accepted == beside.accepted, "the two writes of the pair were not taken in the same cycle"
            release(requests, link_fell=True)
            await env.cycles(HELD_CYCLES)
            assert any(item.kind == "ur" for item in env.model.pending[0]), (
                f"port {falling}, fall {delay + 1} cycles after the write: the UR completion passed the held write")
            release(posted)
            await wait_up(env, falling)
            await env.drain(limit=20_000)
            case += 1
    await recover(env)
