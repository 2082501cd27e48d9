# =============================================================================
# test_posted.py : posted writes through every port
# =============================================================================

import random

import cocotb

from tb.bench import HOST_BASE, pcie_bench, raw_bench, requester
from tb.pcie import mem_window, mem_write, pref_window

# -----------------------------------------------------------------------------
# Sizes and alignments
# -----------------------------------------------------------------------------
SIZES   = (4, 8, 12, 16, 20, 28, 32, 36, 60, 64, 68, 124, 128, 132, 252, 256, 260, 384, 508, 512)
OFFSETS = (0, 1, 2, 3, 0x41, 0x7E, 0x1F3)
DOWN    = (1, 2, 3, 4)


def payload(size: int) -> bytes:
    return bytes(random.randrange(256) for _ in range(size))


def byte_cases():
    """(offset, length) pairs: 1 dword to 512 bytes of payload at every byte alignment."""
    cases = []
    for size in SIZES:
        for offset in OFFSETS:
            length = size - (offset & 3) if size > 4 else size
            cases.append((offset, max(length, 1)))
    cases += [(offset, length) for offset in range(4) for length in (1, 2, 3)]
    return cases


def target_address(port: int, offset: int, wide: bool) -> int:
    base = pref_window(port)[0] if wide else mem_window(port)[0]
    return base + offset


async def flood(env, jobs, limit: int = 100_000):
    for port, data in jobs:
        env.send(port, data)
    await env.drain(limit=limit)


# -----------------------------------------------------------------------------
# Root complex and endpoints
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_posted_rc_to_endpoints(dut):
    """Root complex writes every size and alignment to every endpoint, 32- and 64-bit."""
    env, platform = await pcie_bench(dut)
    rc = platform.rc
    expected = {port: {} for port in DOWN}

    for port in DOWN:
        for wide in (False, True):
            cursor = 0
            for offset, length in byte_cases():
                base = cursor + offset
                data = payload(length)
                address = target_address(port, base, wide)
                await rc.mem_write(address, data)
                expected[port][(wide, base)] = data
                cursor = (base + length + 0x200) & ~0x3F
    await env.drain(limit=200_000)

    for port in DOWN:
        endpoint = platform.endpoints[port]
        for (wide, base), data in expected[port].items():
            region = endpoint.regions[1 if wide else 0]
            seen = bytes(region[base:base + len(data)])
            assert seen == data, f"port {port} {'64' if wide else '32'}-bit write at {base:#x} landed as {seen.hex()}"
    env.finish()


@cocotb.test()
async def test_posted_endpoints_upstream(dut):
    """Every endpoint writes host memory through the upstream port."""
    env, platform = await pcie_bench(dut)
    rc = platform.rc
    host, memory = rc.alloc_region(0x10_0000)
    expected = []

    for port in DOWN:
        endpoint = platform.endpoints[port]
        cursor = (port - 1) * 0x4_0000
        for offset, length in byte_cases()[::3]:
            base = cursor + offset
            data = payload(length)
            await endpoint.mem_write(host + base, data)
            expected.append((port, base, data))
            cursor = (base + length + 0x100) & ~0x3F
    await env.drain(limit=200_000)

    for port, base, data in expected:
        seen = bytes(memory[base:base + len(data)])
        assert seen == data, f"write from port {port} at host offset {base:#x} landed as {seen.hex()}"
    env.finish()


@cocotb.test()
async def test_posted_peer_to_peer(dut):
    """Endpoints write each other's BARs; the switch turns them around on the internal bus."""
    env, platform = await pcie_bench(dut)
    expected = []

    for source in DOWN:
        for target in DOWN:
            if source == target:
                continue
            base = 0x8000 + source * 0x1000
            for offset, length in ((0, 4), (1, 3), (2, 64), (3, 253), (0, 512)):
                data = payload(length)
                await platform.endpoints[source].mem_write(mem_window(target)[0] + base + offset, data)
                expected.append((target, base + offset, data))
                base += 0x240
    await env.drain(limit=200_000)

    for target, base, data in expected:
        seen = bytes(platform.endpoints[target].regions[0][base:base + len(data)])
        assert seen == data, f"peer write to port {target} at {base:#x} landed as {seen.hex()}"
    env.finish()


@cocotb.test()
async def test_posted_read_back(dut):
    """Root complex writes then reads back each endpoint through the switch."""
    env, platform = await pcie_bench(dut)
    rc = platform.rc

    for port in DOWN:
        for wide in (False, True):
            for offset, length in ((0, 4), (3, 61), (0x40, 256), (0x101, 512)):
                address = target_address(port, 0x2000 + offset, wide)
                data = payload(length)
                await rc.mem_write(address, data)
                seen = await rc.mem_read(address, length, timeout=20, timeout_unit="us")
                assert bytes(seen) == data, f"read back of port {port} at {address:#x} gave {bytes(seen).hex()}"
    await env.drain(limit=50_000)
    env.finish()


# -----------------------------------------------------------------------------
# Raw streams
# -----------------------------------------------------------------------------
def raw_jobs(count: int, wide_share: float = 0.5):
    """Random posted writes: downstream, upstream and peer to peer."""
    jobs = []
    for _ in range(count):
        source = random.randrange(5)
        targets = [port for port in range(5) if port != source]
        target = random.choice(targets) if source else random.choice(DOWN)
        offset, length = random.choice(byte_cases())
        base = random.randrange(0, 0x8000, 0x1000) + offset
        if target == 0:
            address = HOST_BASE + base
            wide = False
        else:
            wide = random.random() < wide_share
            address = target_address(target, base, wide)
        jobs.append((source, mem_write(address, payload(length), requester(source), tag=random.randrange(256))))
    return jobs


@cocotb.test()
async def test_posted_raw_back_to_back(dut):
    """Writes back to back at one beat per cycle on every port at once."""
    env = await raw_bench(dut)
    for agent in env.ports:
        agent.source.rate_limit = False
        agent.sink.rate_limit = False
    await flood(env, raw_jobs(600))
    env.finish()


@cocotb.test()
async def test_posted_raw_link_rate(dut):
    """Writes at the links' byte rates, each class of port in every direction."""
    env = await raw_bench(dut)
    await flood(env, raw_jobs(600))
    env.finish()


@cocotb.test()
async def test_posted_raw_backpressure(dut):
    """Writes with random transmit backpressure and receive pauses."""
    env = await raw_bench(dut)
    env.set_backpressure(0.4)
    env.set_pauses(0.3)
    await flood(env, raw_jobs(500))
    env.finish()


@cocotb.test()
async def test_posted_raw_tight_credits(dut):
    """Writes against partners that advertise one largest TLP, so egress waits on UpdateFC."""
    env = await raw_bench(dut, partner_init={0: (2, 32), 2: (2, 32)})
    await flood(env, raw_jobs(300), limit=200_000)
    env.finish()
