# =============================================================================
# bench.py : common bring-up of the switch for tests
# =============================================================================

from cocotbext.pcie.core.utils import PcieId

from .env import Env
from .pcie import Platform, RawConfig, configure_switch, secondary_bus

HOST_BASE = 0x1000_0000


def requester(port: int, function: int = 0) -> PcieId:
    """Requester ID of the device behind a downstream port, or of the root complex."""
    if port == 0:
        return PcieId(0, 0, 0)
    return PcieId(secondary_bus(port), 0, function)


async def raw_bench(dut, watchdog: int = 200_000, configure: bool = True, partner_init=None,
                    port_init=None) -> Env:
    """Every port raw: TLPs injected and collected by the test, configuration by raw TLPs.

    partner_init sets InitFC classes of every partner, and port_init maps a
    port to the classes of its own partner.
    """
    env = Env(dut, watchdog=watchdog)
    for agent in env.ports:
        agent.link.partner_init.update(partner_init or {})
        agent.link.partner_init.update((port_init or {}).get(agent.port, {}))
    await env.start()
    await env.wait_link_up()
    env.config = RawConfig(env)
    if configure:
        await configure_switch(env.config)
        await env.drain(limit=5000)
    return env


async def pcie_bench(dut, watchdog: int = 300_000, endpoints=(1, 2, 3, 4)):
    """Root complex on port 0 and memory endpoints behind the downstream ports."""
    env = Env(dut, watchdog=watchdog)
    platform = Platform(env, endpoints)
    await env.start()
    await env.wait_link_up()
    env.config = platform
    await configure_switch(platform, endpoints=endpoints)
    for endpoint in platform.endpoints.values():
        endpoint.pcie_cap.max_payload_size = 2
        endpoint.pcie_cap.max_read_request_size = 2
    await env.drain(limit=5000)
    return env, platform
