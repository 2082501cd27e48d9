# =============================================================================
# test_reads.py : memory reads and split completions through every port
# =============================================================================

import random

import cocotb
from cocotb.triggers import Combine

from tb.bench import HOST_BASE, pcie_bench, raw_bench, requester
from tb.pcie import mem_window, pref_window
from tb.starve import CompletionMonitor, Completer, Feeder, Pump, Requester

# -----------------------------------------------------------------------------
# Sizes and addresses
# -----------------------------------------------------------------------------
DOWN        = (1, 2, 3, 4)
READ_CASES  = ((0, 4), (0, 1), (1, 2), (3, 1), (2, 7), (0, 64), (4, 60), (0x3C, 72), (1, 129),
               (0, 128), (0x40, 256), (0x7F, 300), (0, 508), (0, 512), (0x10, 496))
HOST_WIDE   = 0x2_0000_0000                      # 64-bit host memory, outside every switch window
RAW_READS   = 160
READ_TIMEOUT_US = 40


def payload(size: int) -> bytes:
    return bytes(random.randrange(256) for _ in range(size))


def placed(cases, page_base: int = 0):
    """(offset, length) cases one per 4 KB page, so no read crosses a page."""
    return [(page_base + index * 0x1000 + offset, length) for index, (offset, length) in enumerate(cases)]


def check_monitor(monitor, ports, what: str):
    for port in ports:
        assert monitor.split_reads[port] > 0, f"{what}: no read was split into several completions on port {port}"


# -----------------------------------------------------------------------------
# Root complex reads of the endpoints
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reads_rc_to_endpoints(dut):
    """Root complex reads every endpoint, 32- and 64-bit, while the endpoints split at 128 bytes."""
    env, platform = await pcie_bench(dut, watchdog=400_000)
    monitor = CompletionMonitor(env)
    rc = platform.rc
    for endpoint in platform.endpoints.values():
        endpoint.pcie_cap.max_payload_size = 0

    # Endpoint memory filled in place
    expected = []
    for port, endpoint in platform.endpoints.items():
        for wide in (False, True):
            region = endpoint.regions[1 if wide else 0]
            window = pref_window(port)[0] if wide else mem_window(port)[0]
            for offset, length in placed(READ_CASES, 0x1_0000):
                data = payload(length)
                region[offset:offset + length] = data
                expected.append((port, window + offset, data))

    # One reader per endpoint and width, all at once
    failures = []

    async def reader(jobs):
        for port, address, data in jobs:
            seen = bytes(await rc.mem_read(address, len(data), timeout=READ_TIMEOUT_US, timeout_unit="us"))
            if seen != data:
                failures.append(f"port {port} read of {len(data)} bytes at {address:#x} gave {seen[:16].hex()}..., "
                                f"expected {data[:16].hex()}...")

    groups = {}
    for job in expected:
        groups.setdefault((job[0], job[1] >> 40), []).append(job)
    await Combine(*[cocotb.start_soon(reader(jobs)) for jobs in groups.values()])
    await env.drain(limit=50_000)

    dut._log.info(f"completions on port 0: {monitor.completions[0]}, split reads {monitor.split_reads[0]}, "
                  f"interleaved {monitor.interleaved[0]}")
    env.finish()
    assert not failures, f"{len(failures)} reads wrong:\n  " + "\n  ".join(failures[:8])
    check_monitor(monitor, [0], "root complex reads")
    assert monitor.interleaved[0] > 0, "completions from different endpoints never interleaved on port 0"


# -----------------------------------------------------------------------------
# Endpoint reads of host memory
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reads_endpoints_to_host(dut):
    """Every endpoint reads host memory below and above 4 GB; the root complex splits on 64 bytes."""
    env, platform = await pcie_bench(dut, watchdog=400_000)
    monitor = CompletionMonitor(env)
    rc = platform.rc
    rc.split_on_all_rcb = True
    narrow_base, narrow = rc.alloc_region(0x40_0000)
    pool = rc.mem_address_space.create_pool(HOST_WIDE, 0x40_0000)
    wide_region = pool.alloc_region(0x40_0000)
    wide_base, wide = wide_region.get_absolute_address(0), wide_region.mem

    jobs = {port: [] for port in DOWN}
    for port in DOWN:
        for base, memory in ((narrow_base, narrow), (wide_base, wide)):
            for offset, length in placed(READ_CASES, (port - 1) * 0x10_0000):
                data = payload(length)
                memory[offset:offset + length] = data
                jobs[port].append((base + offset, data))

    failures = []

    async def reader(port, items):
        endpoint = platform.endpoints[port]
        for address, data in items:
            seen = bytes(await endpoint.mem_read(address, len(data), timeout=READ_TIMEOUT_US, timeout_unit="us"))
            if seen != data:
                failures.append(f"port {port} read of {len(data)} bytes at {address:#x} gave {seen[:16].hex()}...")

    # Two readers per endpoint so its requests overlap
    tasks = []
    for port, items in jobs.items():
        tasks.append(cocotb.start_soon(reader(port, items[0::2])))
        tasks.append(cocotb.start_soon(reader(port, items[1::2])))
    await Combine(*tasks)
    await env.drain(limit=50_000)

    dut._log.info(f"split reads per port: {monitor.split_reads}, interleaved: {monitor.interleaved}")
    env.finish()
    assert not failures, f"{len(failures)} reads wrong:\n  " + "\n  ".join(failures[:8])
    check_monitor(monitor, DOWN, "host reads")


# -----------------------------------------------------------------------------
# Peer-to-peer reads
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reads_peer_to_peer(dut):
    """Each endpoint reads the other three at once, so split completions from several ports meet."""
    env, platform = await pcie_bench(dut, watchdog=400_000)
    monitor = CompletionMonitor(env)
    for endpoint in platform.endpoints.values():
        endpoint.pcie_cap.max_payload_size = 0

    cases = READ_CASES[::2]
    failures = []
    tasks = []

    async def reader(source, target, items):
        endpoint = platform.endpoints[source]
        for address, data in items:
            seen = bytes(await endpoint.mem_read(address, len(data), timeout=READ_TIMEOUT_US, timeout_unit="us"))
            if seen != data:
                failures.append(f"port {source} read of port {target} at {address:#x} gave {seen[:16].hex()}...")

    for source in DOWN:
        for target in DOWN:
            if source == target:
                continue
            region = platform.endpoints[target].regions[0]
            items = []
            for offset, length in placed(cases, 0x2_0000 + source * 0x1_0000):
                data = payload(length)
                region[offset:offset + length] = data
                items.append((mem_window(target)[0] + offset, data))
            tasks.append(cocotb.start_soon(reader(source, target, items)))
    await Combine(*tasks)
    await env.drain(limit=50_000)

    dut._log.info(f"split reads per port: {monitor.split_reads}, interleaved: {monitor.interleaved}")
    env.finish()
    assert not failures, f"{len(failures)} reads wrong:\n  " + "\n  ".join(failures[:8])
    check_monitor(monitor, DOWN, "peer reads")
    assert any(monitor.interleaved[port] for port in DOWN), "peer completions never interleaved"


# -----------------------------------------------------------------------------
# Raw reads from every port at once
# -----------------------------------------------------------------------------
def raw_targets(port: int):
    """Read targets of one requester: endpoint windows from port 0, host and peers from the others."""
    if port == 0:
        return [mem_window(target)[0] for target in DOWN] + [pref_window(target)[0] for target in DOWN]
    peers = [mem_window(target)[0] for target in DOWN if target != port]
    peers += [pref_window(target)[0] for target in DOWN if target != port]
    return [HOST_BASE, HOST_WIDE] + peers


def raw_plan(port: int, count: int):
    targets = raw_targets(port)
    for index in range(count):
        base = random.choice(targets) + port * 0x10_0000 + index * 0x1000
        if random.random() < 0.6:
            offset, length = random.choice(((0, 512), (0x40, 448), (0x20, 256), (0, 384)))
        else:
            offset = random.randrange(0, 0x200)
            length = random.randint(1, 0x200)
        yield base + offset, length


async def raw_interleave(dut, backpressure: float = 0.0, pauses: float = 0.0):
    env = await raw_bench(dut, watchdog=400_000)
    env.set_backpressure(backpressure)
    env.set_pauses(pauses)
    pump = Pump(env)
    monitor = CompletionMonitor(env)
    feeders = [pump.add(Feeder(env, port)) for port in range(5)]

    # Completers split on 64 or 128 bytes with uneven latency
    for port in range(5):
        chunk = 64 if port % 2 == 0 else 128
        pump.add(Completer(env, port, requester(port), chunk=chunk, latency=(20, 240), send=feeders[port].send))

    readers = []
    for port in range(5):
        reader = Requester(env, port, requester(port), send=feeders[port].send, tags=24)
        reader.stream(raw_plan(port, RAW_READS), backlog=lambda feeder=feeders[port]: len(feeder.queues[1]) < 2)
        readers.append(pump.add(reader))

    await env.wait_until(lambda: all(reader.plan is None and reader.idle() for reader in readers),
                         300_000, "every raw read to complete")
    await env.drain(limit=50_000)

    dut._log.info(f"reads completed {[reader.completed for reader in readers]}, "
                  f"split reads per egress {monitor.split_reads}, interleaved per egress {monitor.interleaved}")
    env.finish()
    for reader in readers:
        assert reader.completed == RAW_READS, f"port {reader.port}: {reader.completed} of {RAW_READS} reads completed"
    check_monitor(monitor, range(5), "raw reads")
    quiet = [port for port in range(5) if not monitor.interleaved[port]]
    assert not quiet, f"completions of different reads never interleaved on ports {quiet}"


@cocotb.test()
async def test_reads_raw_interleave(dut):
    """Split reads from all five ports at once, completions interleaving on every egress."""
    await raw_interleave(dut)


@cocotb.test()
async def test_reads_raw_backpressure(dut):
    """The same reads with transmit backpressure and receive pauses on every port."""
    await raw_interleave(dut, backpressure=0.3, pauses=0.2)
