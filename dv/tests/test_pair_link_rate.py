# =============================================================================
# test_pair_link_rate.py : both ports of one pair at 95% of their links
# =============================================================================

import cocotb

from tb.bench import raw_bench
from test_posted_returns import PAIR_OFFER_SHARE, check_paired, paired_returns

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
RATE_CYCLES      = 12_000                        # 3,000 of warm-up, then about 30 credit loops


@cocotb.test()
async def test_pair_link_rate_ports12(dut):
    """Writes from port 0 to ports 1 and 2 at 95% of each link, which one bank slot pair must carry."""
    env = await raw_bench(dut, watchdog=RATE_CYCLES + 60_000)
    figures = await paired_returns(dut, env, "pair_link_rate", RATE_CYCLES, ports=(1, 2), share=PAIR_OFFER_SHARE,
                                   rate_target=True)
    check_paired(figures, (1, 2), together_min=None, rates=True)


@cocotb.test()
async def test_pair_link_rate_ports34(dut):
    """As above for the pair of ports 3 and 4."""
    env = await raw_bench(dut, watchdog=RATE_CYCLES + 60_000)
    figures = await paired_returns(dut, env, "pair_link_rate", RATE_CYCLES, ports=(3, 4), share=PAIR_OFFER_SHARE,
                                   rate_target=True)
    check_paired(figures, (3, 4), together_min=None, rates=True)
