# =============================================================================
# test_dma_writes.py : endpoint DMA writes upstream at link rate
# =============================================================================

import cocotb

from model.harness import check_credits, read_limits
from tb.bench import HOST_BASE, raw_bench, requester
from tb.env import DN_RATE, UP_RATE
from tb.pcie import mem_write
from tb.stream import CLS_P, FRAMING_BYTES

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
WRITE_BYTES    = 512
WARMUP_CYCLES  = 3_000                           # a dozen credit loops
WINDOW_CYCLES  = 20_000
BACKLOG        = 4
HOST_SPAN      = 0x10_0000
CLOCK_HZ       = 600e6
LINK_SHARE     = 0.95
FAIR_SHARE     = 0.80
DOWN           = (1, 2, 3, 4)
PATTERN        = bytes(range(256)) * 3


def gbps(byte_count: int, cycles: int) -> float:
    return byte_count * 8 * CLOCK_HZ / cycles / 1e9


# -----------------------------------------------------------------------------
# Writer and meter
# -----------------------------------------------------------------------------
class DmaWriter:
    """512-byte writes to host memory, queued as fast as the link takes them.

    The link model's credit gate holds each write until the core has
    advertised room for it, so the stream runs at the link's byte rate
    whenever the posted window allows.
    """

    def __init__(self, env, port: int):
        self.env = env
        self.port = port
        self.source = env.ports[port].source
        self.requester_id = requester(port)
        self.count = 0
        self.running = True

    def top_up(self):
        while self.running and len(self.source.queue) < BACKLOG:
            index = self.count
            address = HOST_BASE + (self.port - 1) * HOST_SPAN + (index * WRITE_BYTES) % HOST_SPAN
            offset = (index * 7 + self.port * 61) & 0xFF
            payload = PATTERN[offset:offset + WRITE_BYTES]
            self.env.send(self.port, mem_write(address, payload, self.requester_id, tag=index & 0xFF))
            self.count += 1

    def stop(self):
        self.running = False
        self.source.queue.clear()


def snapshot(env) -> dict:
    ports = {}
    for port in DOWN:
        source = env.ports[port].source
        ports[port] = (source.accepted_tlps, source.accepted_bytes, source.credit_stalls, source.ready_stalls)
    sink = env.ports[0].sink
    return dict(cycle=env.cycle, ports=ports, up=(sink.sent_tlps, sink.sent_bytes))


def posted_window(env, port: int) -> tuple[int, int]:
    """Posted credits granted to the partner, read once nothing is stored.

    A window never shrinks, so this is the largest it grew to under the load.
    """
    limit_hdr, limit_data = read_limits(env, port)[CLS_P]
    used_hdr, used_data = env.model.consumed[port][CLS_P]
    return (limit_hdr - used_hdr) % 256, (limit_data - used_data) % 4096


async def run_writers(env, ports) -> tuple[dict, dict]:
    """Warm up, measure over the window, then stop the writers."""
    writers = [DmaWriter(env, port) for port in ports]
    start = env.cycle
    before = None
    while env.cycle - start < WARMUP_CYCLES + WINDOW_CYCLES:
        if before is None and env.cycle - start >= WARMUP_CYCLES:
            before = snapshot(env)
        for writer in writers:
            writer.top_up()
        await env.cycles(1)
    after = snapshot(env)
    for writer in writers:
        writer.stop()
    return before, after


async def drain_and_check(dut, env, ports) -> dict:
    """Every write delivered with its content and order, every posted window whole."""
    await env.drain(limit=30_000)
    windows = {port: posted_window(env, port) for port in ports}
    dut._log.info("posted windows after the load: " + ", ".join(
        f"port {port} {hdr}/{data}" for port, (hdr, data) in windows.items()))
    env.finish()
    check_credits(env)
    return windows


def port_figures(before: dict, after: dict, port: int) -> dict:
    cycles = after["cycle"] - before["cycle"]
    tlps, tlp_bytes, stalls, ready = (b - a for a, b in zip(before["ports"][port], after["ports"][port]))
    wire = tlp_bytes + tlps * FRAMING_BYTES
    return dict(cycles=cycles, tlps=tlps, bytes=tlp_bytes, wire=wire, stalls=stalls, ready=ready,
                gbps=gbps(tlp_bytes, cycles), share=wire / (cycles * DN_RATE))


# -----------------------------------------------------------------------------
# One endpoint
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dma_write_one_port(dut):
    """The endpoint behind port 1 writes 512-byte blocks upstream as fast as its link allows."""
    env = await raw_bench(dut, watchdog=WARMUP_CYCLES + WINDOW_CYCLES + 60_000)
    port = 1
    before, after = await run_writers(env, [port])
    figures = port_figures(before, after, port)

    passed = figures["share"] >= LINK_SHARE
    verdict = "PASS" if passed else "FAIL"
    dut._log.info(f"TARGET dma_write_one_port share={figures['share']:.4f} limit={LINK_SHARE} {verdict} "
                  f"gbps={figures['gbps']:.1f} link_gbps={DN_RATE * 8 * CLOCK_HZ / 1e9:.1f} "
                  f"tlps={figures['tlps']} cycles={figures['cycles']} "
                  f"credit_stall_cycles={figures['stalls']} rx_ready_low_cycles={figures['ready']}")
    windows = await drain_and_check(dut, env, [port])
    assert passed, (f"port {port} wrote {figures['share']:.1%} of its link rate ({figures['gbps']:.1f} Gb/s of TLP "
                    f"bytes), limit {LINK_SHARE:.0%}; the partner lacked posted credits in {figures['stalls']} "
                    f"of {figures['cycles']} cycles with a posted window of {windows[port][0]} headers and "
                    f"{windows[port][1]} data credits")


# -----------------------------------------------------------------------------
# Four endpoints sharing the upstream link
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dma_write_four_ports(dut):
    """All four endpoints write 512-byte blocks upstream at once; the upstream link must fill fairly."""
    env = await raw_bench(dut, watchdog=WARMUP_CYCLES + WINDOW_CYCLES + 60_000)
    before, after = await run_writers(env, DOWN)

    cycles = after["cycle"] - before["cycle"]
    up_tlps = after["up"][0] - before["up"][0]
    up_bytes = after["up"][1] - before["up"][1]
    up_share = (up_bytes + up_tlps * FRAMING_BYTES) / (cycles * UP_RATE)
    figures = {port: port_figures(before, after, port) for port in DOWN}
    equal = sum(figures[port]["wire"] for port in DOWN) / len(DOWN)
    fairness = {port: figures[port]["wire"] / equal if equal else 0.0 for port in DOWN}

    total_ok = up_share >= LINK_SHARE
    dut._log.info(f"TARGET dma_write_four_ports_total share={up_share:.4f} limit={LINK_SHARE} "
                  f"{'PASS' if total_ok else 'FAIL'} gbps={gbps(up_bytes, cycles):.1f} "
                  f"link_gbps={UP_RATE * 8 * CLOCK_HZ / 1e9:.1f} tlps={up_tlps} cycles={cycles}")
    for port in DOWN:
        item = figures[port]
        dut._log.info(f"TARGET dma_write_four_ports_port{port} equal_share={fairness[port]:.3f} "
                      f"limit={FAIR_SHARE} {'PASS' if fairness[port] >= FAIR_SHARE else 'FAIL'} "
                      f"gbps={item['gbps']:.1f} link_share={item['share']:.4f} tlps={item['tlps']} "
                      f"credit_stall_cycles={item['stalls']} rx_ready_low_cycles={item['ready']}")

    windows = await drain_and_check(dut, env, DOWN)
    problems = []
    if not total_ok:
        problems.append(f"the upstream link carried {up_share:.1%} of its rate ({gbps(up_bytes, cycles):.1f} Gb/s "
                        f"of TLP bytes), limit {LINK_SHARE:.0%}")
    for port in DOWN:
        if fairness[port] < FAIR_SHARE:
            problems.append(f"port {port} got {fairness[port]:.2f} of an equal share, limit {FAIR_SHARE}, "
                            f"with a posted window of {windows[port][0]} headers against "
                            f"{max(hdr for hdr, _ in windows.values())} on another port")
    assert not problems, "; ".join(problems)
