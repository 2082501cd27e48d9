# =============================================================================
# env.py : csw_top testbench environment
# =============================================================================

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from .link import LinkModel
from .stream import Probe, StreamSink, StreamSource

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
NUM_PORTS     = 5
CLOCK_PS      = 1666                             # 600 MHz
UP_DWORDS     = 8
DN_DWORDS     = 4
UP_RATE       = 126e9 / 8 / 600e6                # bytes per cycle, 26.25
DN_RATE       = 63e9 / 8 / 600e6                 # bytes per cycle, 13.125
RESET_CYCLES  = 8
CORE_RESET    = 8                                # cycles of core reset after port 0's link falls
WATCHDOG      = 200_000
SLOT_SYNC     = 4                                # two-flop synchronizer and register, with a margin


class TestbenchError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Port agent
# -----------------------------------------------------------------------------
class PortAgent:
    def __init__(self, dut, port: int, env):
        dwords = UP_DWORDS if port == 0 else DN_DWORDS
        rate = UP_RATE if port == 0 else DN_RATE
        self.port = port
        self.env = env
        self.rx_ready = Probe(getattr(dut, f"o_p{port}_rx_ready"))
        self.source = StreamSource(dut, port, dwords, rate)
        self.sink = StreamSink(dut, port, dwords, rate)
        self.link = LinkModel(dut, port)

        self.source.gate = self.link.gate
        self.source.on_tlp = self._rx_tlp
        self.sink.on_start = self.link.tx_start
        self.sink.on_tlp = self._tx_tlp
        self.sink.on_error = env.error
        self.link.on_error = env.error
        self.link.on_link_up = env.link_went_up
        self.link.on_link_down = self._link_down
        self.link.on_close = self._link_closed
        self.link.on_core_limit = env.core_limit
        self.updfc_req = Probe(getattr(dut, f"o_p{port}_updfc_req"))
        self.closed = False
        self.was_in_reset = False
        self.closed_offers = 0

    @property
    def up(self) -> bool:
        return self.link.up

    def _rx_tlp(self, offer):
        self.env.rx_tlp(self.port, offer)

    def _tx_tlp(self, tlp):
        self.link.tx_done(self.env.cycle, tlp.data)
        self.env.tx_tlp(self.port, tlp)

    def _link_closed(self, port: int):
        # The link is unusable from the fall of link_enable, so the model hears of it now
        self.closed = True
        self.env.link_went_down(port)

    def _link_down(self, port: int):
        self.source.flush()
        self.sink.abandon()
        if self.link.partner is not None:
            self.link.partner.link_down()
        if self.closed:
            self.closed = False
        else:
            self.env.link_went_down(port)

    def drive(self, cycle: int, in_reset: bool):
        self.link.drive(cycle, in_reset)
        self.link.advance_partner(cycle)
        self.source.drive(cycle, self.link.up)
        self.sink.drive(cycle, self.link.up)

    def sample(self, cycle: int, in_reset: bool):
        ready = self.rx_ready.read()
        if ready and (in_reset or not self.link.up):
            why = "in reset" if in_reset else "with link_up low"
            self.env.error(f"port {self.port}: rx_ready high {why} in cycle {cycle}")
        resetting = in_reset or self.env.core_resetting(cycle)
        if self.env.strict:
            self._check_closed(cycle, in_reset, resetting)
        self.was_in_reset = in_reset
        self.source.sample(cycle)
        self.sink.sample(cycle, self.link.up, in_reset, enabled=bool(self.link.link_enable.read()))
        self.link.sample(cycle, resetting)

    def _check_closed(self, cycle: int, in_reset: bool, resetting: bool):
        """Nothing crosses the port in a reset, with link_enable low, or on a link_up left from before a reset.

        The registered outputs follow i_rst_n from the first edge that samples
        it low, so tx_valid and updfc_req are free in the first reset cycle.
        """
        link = self.link
        if in_reset:
            why = "in reset"
        elif resetting:
            why = "in the core reset"
        elif not link.up:
            return
        elif link.closing:
            kind = " in a reset" if link.after_reset else ""
            why = f"while link_up stays high after link_enable fell{kind} (cycle {link.enable_fall})"
        elif not link.link_enable.read():
            why = "with link_enable low"
        else:
            return
        if not resetting and self.source.offering:
            self.closed_offers += 1

        first = in_reset and not self.was_in_reset
        stale = link.closing and link.after_reset and not resetting
        if self.rx_ready.read():
            self.env.error(f"port {self.port}: rx_ready high {why} in cycle {cycle}")
        if not first and self.sink.valid.read():
            self.env.error(f"port {self.port}: tx_valid high {why} in cycle {cycle}")
        request = self.updfc_req.read()
        if request and ((in_reset and not first) or stale):
            self.env.error(f"port {self.port}: updfc_req {request:#05b} {why} in cycle {cycle}")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, checkers: bool = True, watchdog: int = WATCHDOG):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.cycle = 0
        self.watchdog = watchdog
        self.in_reset = True
        self.strict = False
        self.core_reset_cycles = range(0)
        self.errors = []
        self.rst_n = dut.i_rst_n
        self.ports = [PortAgent(dut, port, self) for port in range(NUM_PORTS)]

        # Slot inputs: an adapter present with its latch closed
        for port in range(1, NUM_PORTS):
            getattr(dut, f"i_p{port}_attn_button").value = 0
            getattr(dut, f"i_p{port}_presence").value = 1
            getattr(dut, f"i_p{port}_mrl_open").value = 0
            getattr(dut, f"i_p{port}_power_fault").value = 0

        self.model = None
        self.scoreboard = None
        if checkers:
            from model.scoreboard import Scoreboard
            from model.switch_model import SwitchModel
            self.model = SwitchModel(log=self.log)
            self.model.flush.attach(self)
            self.model.services.attach(self)
            self.scoreboard = Scoreboard(self.model, log=self.log)

        self.rx_log = []
        self.tx_log = []
        self._loop = None

    # -------------------------------------------------------------------------
    # Start, reset and the cycle loop
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles: int = RESET_CYCLES):
        # i_rst_n is low before the first clock edge, so no assertion samples
        # the random initial state with the reset released
        self.rst_n.value = 0
        await Timer(1, unit="ps")
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_PS, unit="ps").start())
        self.in_reset = True
        self._loop = cocotb.start_soon(self._run())
        await self.cycles(reset_cycles)
        self.rst_n.value = 1
        self.in_reset = False

    async def _run(self):
        clock = self.dut.i_clk
        while True:
            await RisingEdge(clock)
            self.cycle += 1
            if self.cycle > self.watchdog:
                self.error(f"watchdog: test still running after {self.watchdog} cycles")
            for agent in self.ports:
                agent.drive(self.cycle, self.in_reset)
            await ReadOnly()
            for agent in self.ports:
                agent.sample(self.cycle, self.in_reset)

    async def cycles(self, count: int):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, predicate, limit: int, what: str):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                self.error(f"timeout after {limit} cycles waiting for {what}")
            await RisingEdge(self.dut.i_clk)

    async def wait_link_up(self, ports=range(NUM_PORTS), limit: int = 2000):
        await self.wait_until(lambda: all(self.ports[port].up for port in ports), limit, "link_up")

    async def block_reset(self, cycles: int = RESET_CYCLES):
        """Assert i_rst_n low for a number of cycles and reset the model with it."""
        await RisingEdge(self.dut.i_clk)
        self.rst_n.value = 0
        self.in_reset = True

        # A TLP can still complete in the first reset cycle, so the model is reset after it
        await self.cycles(1)
        if self.model is not None:
            self.model.reset()
        await self.cycles(cycles - 1)
        self.rst_n.value = 1
        self.in_reset = False

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def send(self, port: int, data: bytes, gate: bool = True, on_accept=None):
        return self.ports[port].source.send(data, gate, on_accept)

    def idle(self) -> bool:
        for agent in self.ports:
            if not agent.source.idle() or agent.sink.parts is not None:
                return False
        if self.model is not None and not self.model.quiescent():
            return False
        return True

    async def drain(self, limit: int = 50_000, settle: int = 20, quiet: int = 64):
        """Wait until the switch and the models have been idle for a while.

        A posted write of cocotbext-pcie returns before its TLP reaches the
        link, so one idle cycle does not prove that nothing is on its way.
        """
        start = self.cycle
        idle_since = None
        while idle_since is None or self.cycle - idle_since < quiet:
            if self.idle():
                idle_since = self.cycle if idle_since is None else idle_since
            else:
                idle_since = None
            if self.cycle - start > limit:
                if self.scoreboard is not None:
                    self.scoreboard.check_done()
                self.error(f"timeout after {limit} cycles waiting for queued TLPs to leave the switch")
            await RisingEdge(self.dut.i_clk)
        await self.cycles(settle)

    def received(self, port: int) -> list:
        return self.ports[port].sink.received

    def set_backpressure(self, chance: float, ports=range(NUM_PORTS)):
        for port in ports:
            self.ports[port].sink.backpressure = chance

    def set_pauses(self, chance: float, ports=range(NUM_PORTS)):
        for port in ports:
            self.ports[port].source.pause_chance = chance

    # -------------------------------------------------------------------------
    # Slot signals
    # -------------------------------------------------------------------------
    def set_slot(self, port: int, name: str, value: int):
        """Drive one slot input of a downstream port (attn_button, presence, mrl_open, power_fault)."""
        getattr(self.dut, f"i_p{port}_{name}").value = value
        if self.model is not None:
            self.model.services.slot_input(port, name, value)

    async def slot_settle(self, extra: int = 0):
        await self.cycles(SLOT_SYNC + extra)

    def slot_outputs(self, port: int) -> tuple:
        """power_on, attn_ind and power_ind of a downstream port as driven now."""
        dut = self.dut
        return tuple(int(getattr(dut, f"o_p{port}_{name}").value)
                     for name in ("power_on", "attn_ind", "power_ind"))

    # -------------------------------------------------------------------------
    # Hooks from the agents
    # -------------------------------------------------------------------------
    def error(self, text: str):
        self.errors.append(text)
        self.log.error(text)
        raise TestbenchError(text)

    def rx_tlp(self, port: int, offer):
        self.rx_log.append((self.cycle, port, offer.data))
        self.log.debug("rx port %d cycle %d: %s", port, self.cycle, offer.data[:16].hex())
        if self.model is not None:
            self.model.rx(port, offer.data)

    def tx_tlp(self, port: int, tlp):
        self.tx_log.append((self.cycle, port, tlp.data))
        self.log.debug("tx port %d cycle %d: %s", port, self.cycle, tlp.data[:16].hex())
        if self.scoreboard is not None:
            self.scoreboard.tx(port, tlp.data)

    def core_limit(self, port: int, cls: int, hdr: int, data: int):
        if self.model is not None:
            self.model.set_credit_limit(port, cls, hdr, data)

    def link_went_up(self, port: int):
        self.log.debug("port %d link up in cycle %d", port, self.cycle)
        if self.model is not None:
            self.model.link_up(port)

    def core_resetting(self, cycle: int) -> bool:
        return cycle in self.core_reset_cycles

    def link_went_down(self, port: int):
        self.log.debug("port %d link down in cycle %d", port, self.cycle)
        # A link that falls in training was never up, so it starts no core reset
        if port == 0 and not self.in_reset and self.ports[0].link.down_cycle == self.cycle:
            self.core_reset_cycles = range(self.cycle + 1, self.cycle + 1 + CORE_RESET)
        if self.model is not None:
            self.model.link_down(port)

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def finish(self):
        if self.errors:
            raise TestbenchError(self.errors[0])
        if self.scoreboard is not None:
            self.scoreboard.check_done()
        self.log.info("scoreboard: %s", self.scoreboard.report() if self.scoreboard else "off")
