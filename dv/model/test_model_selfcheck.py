# =============================================================================
# test_model_selfcheck.py : unit tests of the switch model
# =============================================================================

import struct

import pytest
from cocotbext.pcie.core.tlp import Tlp, CplStatus
from cocotbext.pcie.core.utils import PcieId

from model.hotplug import PortServices, slot_power_message
from model.switch_model import SwitchModel, INIT_CREDITS
from model.scoreboard import Scoreboard, ScoreboardError
from model.tlp_fields import CLS_P, CLS_NP, CLS_CPL, decode
from model import tlp_build as tb
from model.conftest import drain


# -----------------------------------------------------------------------------
# Fixtures
# -----------------------------------------------------------------------------
@pytest.fixture
def bare():
    model = SwitchModel()
    return model, Scoreboard(model)


def routed(model, port, tlp):
    outcome = model.rx(port, tlp)
    return outcome.action, outcome.egress


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
def test_setup_programs_bridges(switch):
    model, _ = switch
    up = model.bridges[0]
    assert (up.pri_bus, up.sec_bus, up.sub_bus) == (tb.UP_BUS, tb.INTERNAL_BUS, tb.SUB_BUS)
    assert model.captured_bus == tb.UP_BUS
    for port, bridge in tb.DOWNSTREAM.items():
        regs = model.bridges[port]
        assert (regs.sec_bus, regs.sub_bus) == (bridge["sec"], bridge["sub"])
        assert regs.mem_window == bridge["mem"]
        assert regs.pref_window == bridge["pref"]
        assert regs.io_window == bridge["io"]
        assert regs.mem_en and regs.bus_master and regs.io_en


def test_config_read_data_and_completer(switch):
    model, board = switch
    request = tb.cfg_read(tb.INTERNAL_BUS, 1, 0, 0x06, tag=7)
    outcome = model.rx(0, request)
    assert outcome.action == "local"
    cpl = Tlp.unpack(outcome.expect.data)
    assert cpl.status == CplStatus.SC and cpl.byte_count == 4 and cpl.lower_address == 0
    assert cpl.completer_id == PcieId(tb.INTERNAL_BUS, 1, 0)
    assert cpl.tag == 7
    value = struct.unpack("<L", cpl.data)[0]
    assert value == (6 << 16) | (5 << 8) | tb.INTERNAL_BUS

    # Unpredicted bits are masked, so any vendor ID passes
    read_id = model.rx(0, tb.cfg_read(tb.UP_BUS, 0, 0, 0x00, type1=False, tag=8)).expect
    board.tx(0, outcome.expect.data)
    answer = bytearray(read_id.data)
    answer[12:16] = b"\x34\x12\x78\x56"
    board.tx(0, bytes(answer))
    board.check_done()


def test_config_bus_zero_unnumbered(bare):
    model, _ = bare
    model.rx(0, tb.cfg_write(tb.UP_BUS, 0, 0, 0x06, 0x0006_0001, type1=False))
    for write in (False, True):
        request = tb.cfg_write(0, 0, 0, 0x06, 0x0005_0302, tag=3) if write else tb.cfg_read(0, 0, 0, 0x00, tag=4)
        outcome = model.rx(0, request)
        assert outcome.action == "ur" and outcome.egress == 0, outcome
        cpl = Tlp.unpack(outcome.expect.data)
        assert cpl.status == CplStatus.UR and cpl.completer_id == PcieId(tb.UP_BUS, 0, 0)
    assert model.bridges[1].sec_bus == 0
    assert model.rx(0, tb.cfg_read(3, 0, 0, 0x00, tag=5)).action == "ur"


def test_config_write_byte_enables(switch):
    model, board = switch
    model.rx(0, tb.cfg_write(tb.INTERNAL_BUS, 2, 0, 0x06, 0x00FF_FFFF, first_be=0b0100))
    drain(model, board)
    bridge = model.bridges[3]
    assert (bridge.pri_bus, bridge.sec_bus, bridge.sub_bus) == (tb.INTERNAL_BUS, 7, 0xFF)


def test_reset_values(bare):
    model, _ = bare
    value, mask = model.bridges[0].read(0x09)
    assert value & mask == 0x0001_0001
    value, mask = model.bridges[0].read(0x07)
    assert value & 0xFFFF == 0x0101
    value, mask = model.bridges[2].read(0x02)
    assert value >> 8 == 0x060400


def test_type0_capture_bus(bare):
    model, _ = bare
    outcome = model.rx(0, tb.cfg_write(0x33, 0, 0, 0x0F, 0, type1=False))
    assert Tlp.unpack(outcome.expect.data).completer_id == PcieId(0x33, 0, 0)
    outcome = model.rx(0, tb.cfg_read(0x44, 0, 0, 0x00, type1=False))
    assert Tlp.unpack(outcome.expect.data).completer_id == PcieId(0x33, 0, 0)


# -----------------------------------------------------------------------------
# Memory and I/O routing
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("port", [1, 2, 3, 4])
def test_memory_window_edges(switch, port):
    model, _ = switch
    base, limit = tb.DOWNSTREAM[port]["mem"]
    assert routed(model, 0, tb.mem_write(base, b"\0" * 4)) == ("forward", port)
    assert routed(model, 0, tb.mem_write(limit - 3, b"\0" * 4)) == ("forward", port)
    below = routed(model, 0, tb.mem_write(base - 4, b"\0" * 4))
    assert below[1] != port
    above = routed(model, 0, tb.mem_write(limit + 1, b"\0" * 4))
    assert above[1] != port


def test_prefetchable_crossing_4gb(switch):
    model, _ = switch
    for address in (0xF000_0000, 0xFFFF_FFFC, 0x1_0000_0000, 0x1_0FFF_FFFC):
        assert routed(model, 0, tb.mem_write(address, b"\0" * 4)) == ("forward", 2), hex(address)
    assert routed(model, 0, tb.mem_read(0x1_1000_0000, 4))[0] == "ur"
    assert routed(model, 0, tb.mem_write(0x4_0FFF_FFFC, b"\0" * 4)) == ("forward", 1)
    assert routed(model, 0, tb.mem_write(0x4_1000_0000, b"\0" * 4)) == ("forward", 3)


def test_unclaimed_from_upstream(switch):
    model, _ = switch
    assert routed(model, 0, tb.mem_read(0x9000_0000, 64)) == ("ur", 0)
    assert routed(model, 0, tb.mem_write(0x9000_0000, b"\0" * 8)) == ("drop", None)
    assert model.counters["ur_np"][0] == 1
    assert model.counters["ur_posted"][0] == 1


def test_upstream_inverse_decode(switch):
    model, _ = switch
    requester = tb.endpoint_id(1)
    assert routed(model, 1, tb.mem_write(0x1000_0000, b"\0" * 16, requester)) == ("forward", 0)
    assert routed(model, 1, tb.mem_read(0x8500_0000, 4, requester)) == ("ur", 1)
    assert routed(model, 1, tb.mem_read(0x8000_0100, 4, requester)) == ("ur", 1)
    assert routed(model, 1, tb.mem_write(0x8100_0000, b"\0" * 4, requester)) == ("forward", 2)
    assert routed(model, 3, tb.mem_write(0x1_0000_0000, b"\0" * 4, tb.endpoint_id(3))) == ("forward", 2)


def test_io_windows(switch):
    model, _ = switch
    assert routed(model, 0, tb.io_read(0x2FFC)) == ("forward", 2)
    assert routed(model, 0, tb.io_write(0x4000, 5)) == ("forward", 4)
    assert routed(model, 0, tb.io_read(0x5000)) == ("ur", 0)
    assert routed(model, 3, tb.io_read(0x9000, tb.endpoint_id(3))) == ("forward", 0)
    assert routed(model, 3, tb.io_read(0x6000, tb.endpoint_id(3))) == ("ur", 3)


def test_enables(switch):
    model, _ = switch
    model.rx(0, tb.cfg_write(tb.INTERNAL_BUS, 1, 0, 0x01, 0x0004))
    assert routed(model, 0, tb.mem_read(0x8100_0000, 4)) == ("ur", 0)
    assert routed(model, 2, tb.mem_read(0x1000, 4, tb.endpoint_id(2))) == ("forward", 0)
    model.rx(0, tb.cfg_write(tb.INTERNAL_BUS, 1, 0, 0x01, 0x0002))
    assert routed(model, 2, tb.mem_read(0x1000, 4, tb.endpoint_id(2))) == ("ur", 2)
    model.rx(0, tb.cfg_write(tb.UP_BUS, 0, 0, 0x01, 0x0002, type1=False))
    assert routed(model, 1, tb.mem_read(0x1000, 4, tb.endpoint_id(1))) == ("ur", 1)
    model.rx(0, tb.cfg_write(tb.UP_BUS, 0, 0, 0x01, 0x0004, type1=False))
    assert routed(model, 0, tb.mem_read(0x8000_0000, 4)) == ("ur", 0)


def test_link_down_target(switch):
    model, _ = switch
    model.link_down(3)
    assert routed(model, 0, tb.mem_read(0x8200_0000, 4)) == ("ur", 0)
    cpl = tb.completion(tb.endpoint_id(3), tb.RC_ID, 1)
    assert routed(model, 0, cpl) == ("drop", None)
    model.link_up(3)
    assert routed(model, 0, tb.mem_read(0x8200_0000, 4)) == ("forward", 3)


def test_window_rewrite_barrier(switch):
    model, _ = switch
    model.rx(0, tb.cfg_write(tb.INTERNAL_BUS, 0, 0, 0x08, 0x8800_8800))
    assert routed(model, 0, tb.mem_write(0x8800_0000, b"\0" * 4)) == ("forward", 1)
    assert routed(model, 0, tb.mem_write(0x8000_0000, b"\0" * 4))[0] == "drop"


# -----------------------------------------------------------------------------
# Configuration and ID routing
# -----------------------------------------------------------------------------
def test_type1_bus_ranges(switch):
    model, _ = switch
    outcome = model.rx(0, tb.cfg_read(5, 0, 0, 0x00, tag=3))
    assert (outcome.action, outcome.egress) == ("forward", 2)
    assert decode(outcome.expect.data).kind == "cfg0"
    assert outcome.expect.data[1:] == tb.cfg_read(5, 0, 0, 0x00, tag=3)[1:]
    assert routed(model, 0, tb.cfg_read(6, 3, 0, 0x00)) == ("forward", 2)
    assert decode(model.pending[2][-1].data).kind == "cfg1"
    assert routed(model, 0, tb.cfg_read(5, 1, 0, 0x00)) == ("ur", 0)
    assert routed(model, 0, tb.cfg_read(11, 0, 0, 0x00)) == ("ur", 0)
    assert routed(model, 0, tb.cfg_read(0, 0, 0, 0x00)) == ("ur", 0)
    assert routed(model, 0, tb.cfg_read(tb.INTERNAL_BUS, 4, 0, 0x00)) == ("ur", 0)
    assert routed(model, 0, tb.cfg_read(tb.INTERNAL_BUS, 0, 1, 0x00)) == ("ur", 0)
    assert routed(model, 0, tb.cfg_read(tb.UP_BUS, 0, 2, 0x00, type1=False)) == ("ur", 0)


def test_type1_conversion_keeps_digest(switch):
    model, _ = switch
    request = tb.set_digest(tb.cfg_write(3, 0, 0, 0x04, 0xCAFE))
    outcome = model.rx(0, request)
    assert outcome.action == "forward" and outcome.egress == 1
    assert outcome.expect.data == bytes([0x44]) + request[1:]


def test_config_on_downstream_port(switch):
    model, _ = switch
    outcome = model.rx(2, tb.cfg_read(tb.INTERNAL_BUS, 0, 0, 0, requester=tb.endpoint_id(2), tag=9))
    assert outcome.action == "ur" and outcome.egress == 2
    cpl = Tlp.unpack(outcome.expect.data)
    assert cpl.completer_id == PcieId(tb.INTERNAL_BUS, 1, 0)


def test_completion_routing(switch):
    model, _ = switch
    assert routed(model, 0, tb.completion(PcieId(4, 0, 0), tb.RC_ID, 2, b"\0" * 4)) == ("forward", 1)
    assert routed(model, 2, tb.completion(tb.RC_ID, tb.endpoint_id(2), 2, b"\0" * 4)) == ("forward", 0)
    assert routed(model, 2, tb.completion(PcieId(9, 0, 0), tb.endpoint_id(2), 2)) == ("forward", 4)
    assert routed(model, 2, tb.completion(PcieId(5, 0, 0), tb.endpoint_id(2), 2)) == ("drop", None)
    assert routed(model, 2, tb.completion(PcieId(tb.INTERNAL_BUS, 0, 0), tb.endpoint_id(2), 2)) == ("drop", None)
    assert model.counters["cpl_dropped"][2] == 2


def test_messages(switch):
    model, _ = switch
    requester = tb.endpoint_id(1)
    assert routed(model, 1, tb.message(0b000, 0x30, requester)) == ("drop", None)
    assert routed(model, 1, tb.message(0b000, 0x7E, requester)) == ("forward", 0)
    assert routed(model, 1, tb.message(0b000, 0x18, requester)) == ("forward", 0)
    assert routed(model, 1, tb.message(0b100, 0x20, requester)) == ("drop", None)
    assert routed(model, 1, tb.message(0b100, 0x7F, requester)) == ("drop", None)
    assert routed(model, 0, tb.message(0b011, 0x19, tb.RC_ID)) == ("forward", 1)
    assert routed(model, 0, tb.message(0b010, 0x7F, tb.RC_ID, 7 << 56, b"\1" * 8)) == ("forward", 3)
    assert routed(model, 0, tb.message(0b001, 0x7E, tb.RC_ID, 0x8300_0000)) == ("forward", 4)
    assert model.counters["vendor_local"][1] == 1
    assert model.counters["ur_posted"][1] == 0
    assert model.history[-5][1].reason.startswith("intx:")


# -----------------------------------------------------------------------------
# Unsupported request completion
# -----------------------------------------------------------------------------
def test_ur_completion_fields(switch):
    model, _ = switch
    requester = PcieId(0, 3, 1)
    request = tb.mem_read(0x9000_0040, 64, requester=requester, tag=0x2A5, attr=0b110, tc=3)
    outcome = model.rx(0, request)
    cpl = Tlp.unpack(outcome.expect.data)
    assert outcome.action == "ur"
    assert cpl.fmt_type.name == "CPL" and cpl.status == CplStatus.UR
    assert cpl.requester_id == requester and cpl.tag == 0x2A5 and cpl.tc == 3 and cpl.attr == 0b110
    assert cpl.completer_id == PcieId(tb.UP_BUS, 0, 0)
    assert cpl.lower_address == 0 and outcome.expect.data[6] & 0x0F == 0 and outcome.expect.data[7] == 0
    assert outcome.expect.data == tb.ur_completion(request, PcieId(tb.UP_BUS, 0, 0))

    request = tb.mem_read(0x8000_0000, 4, requester=tb.endpoint_id(1), tag=5)
    cpl = Tlp.unpack(model.rx(1, request).expect.data)
    assert cpl.completer_id == PcieId(tb.INTERNAL_BUS, 0, 0)


# -----------------------------------------------------------------------------
# Malformed rules
# -----------------------------------------------------------------------------
GOOD_WRITE = tb.mem_write(0x8000_0100, bytes(range(16)))

MALFORMED = {
    "length short":      tb.set_length(GOOD_WRITE, 3),
    "length long":       tb.set_length(GOOD_WRITE, 5),
    "payload missing":   GOOD_WRITE[:-4],
    "digest missing":    tb.set_digest(GOOD_WRITE)[:-4],
    "oversize":          tb.mem_write(0x8000_0000, bytes(516)),
    "4 KB crossing":     tb.mem_write(0x8000_0FF8, bytes(16)),
    "read 4 KB":         tb.set_length(tb.mem_read(0x8000_0F00, 256), 65),
    "reserved type":     tb.set_fmt_type(GOOD_WRITE, 0b010, 0b00011),
    "reserved fmt":      tb.set_fmt_type(GOOD_WRITE, 0b101, 0b00000),
    "4dw config":        tb.set_fmt_type(tb.cfg_read(3, 0, 0, 0) + b"\0" * 4, 0b001, 0b00101),
    "prefix":            tb.with_prefix(GOOD_WRITE),
    "config length":     tb.set_length(tb.cfg_read(3, 0, 0, 0), 2),
    "config last be":    tb.set_byte_enables(tb.cfg_read(3, 0, 0, 0), 0xF, 0x1),
    "config tc":         tb.set_tc(tb.cfg_read(3, 0, 0, 0), 1),
    "io length":         tb.set_length(tb.io_read(0x1000), 0),
    "io tc":             tb.set_tc(tb.io_read(0x1000), 2),
    "mem1 last be":      tb.set_byte_enables(tb.mem_read(0x8000_0000, 4), 0xF, 0xF),
    "mem first be zero": tb.set_byte_enables(tb.mem_read(0x8000_0000, 8), 0x0, 0xF),
    "mem last be zero":  tb.set_byte_enables(tb.mem_write(0x8000_0000, bytes(8)), 0xF, 0x0),
}


@pytest.mark.parametrize("name", list(MALFORMED))
@pytest.mark.parametrize("port", [0, 2])
def test_malformed(switch, name, port):
    model, _ = switch
    outcome = model.rx(port, MALFORMED[name])
    assert outcome.action == "drop" and outcome.reason.startswith("malformed"), (name, outcome)
    assert model.counters["malformed"][port] == 1


@pytest.mark.parametrize("count", [1, 2, 4, 5])
def test_prefix_credits(switch, count):
    """A prefixed TLP takes the credits of the header behind its prefixes and returns them when dropped."""
    model, _ = switch
    cases = [(CLS_P, 1, tb.mem_write(0x8000_0100, bytes(4))), (CLS_NP, 0, tb.mem_read(0x8000_0100, 4)),
             (CLS_CPL, 1, tb.completion(tb.endpoint_id(1), tb.RC_ID, 5, bytes(4))),
             (CLS_P, 2, tb.mem_write(0x4_0000_0100, bytes(32)))]
    for cls, credits, tlp in cases:
        for _ in range(count):
            tlp = tb.with_prefix(tlp, 0x9100_0000 | count)
        hdr = decode(tlp)
        assert (hdr.kind, hdr.cls, hdr.data_credits, hdr.prefix_dw) == ("prefix", cls, credits, count)
        before = list(model.consumed[2][cls])
        outcome = model.rx(2, tlp)
        assert outcome.action == "drop" and outcome.reason.startswith("malformed"), outcome
        assert model.consumed[2][cls] == [before[0] + 1, before[1] + credits]
        assert model.outstanding[2][cls] == [0, 0]
    assert decode(tb.with_prefix(b"")).cls is None


def test_legal_edge_cases(switch):
    model, _ = switch
    assert routed(model, 0, tb.mem_write(0x8000_0FFC, bytes(4)))[0] == "forward"
    assert routed(model, 0, tb.mem_write(0x8000_0000, bytes(512)))[0] == "forward"
    assert routed(model, 0, tb.set_byte_enables(tb.mem_read(0x8000_0000, 4), 0x0, 0x0))[0] == "forward"
    assert routed(model, 0, tb.set_digest(tb.mem_write(0x8000_0000, bytes(8))))[0] == "forward"
    assert routed(model, 0, tb.mem_read(0x8000_0000, 4096))[0] == "forward"


# -----------------------------------------------------------------------------
# Ordering checker
# -----------------------------------------------------------------------------
def test_posted_fifo_violation(switch):
    model, board = switch
    first = tb.mem_write(0x8000_0000, b"\1" * 4)
    second = tb.mem_write(0x8000_0004, b"\2" * 4)
    model.rx(0, first)
    model.rx(0, second)
    with pytest.raises(ScoreboardError, match="ordering"):
        board.tx(1, second)


def test_read_may_not_pass_write(switch):
    model, board = switch
    model.rx(0, tb.mem_write(0x8000_0000, b"\1" * 4))
    read = tb.mem_read(0x8000_0000, 4, tag=1)
    model.rx(0, read)
    with pytest.raises(ScoreboardError, match="ordering"):
        board.tx(1, read)


def test_completion_relaxed_ordering(switch):
    model, board = switch
    requester = tb.endpoint_id(1)
    model.rx(1, tb.mem_write(0x1000_0000, b"\1" * 4, requester))
    relaxed = tb.completion(tb.RC_ID, requester, 3, b"\5" * 4, attr=0b010)
    strict = tb.completion(tb.RC_ID, requester, 4, b"\6" * 4)
    model.rx(1, relaxed)
    model.rx(1, strict)
    board.tx(0, relaxed)
    with pytest.raises(ScoreboardError, match="ordering"):
        board.tx(0, strict)


def test_allowed_passing(switch):
    model, board = switch
    read = tb.mem_read(0x8000_0000, 4, tag=1)
    write = tb.mem_write(0x8000_0000, b"\1" * 4)
    model.rx(0, read)
    model.rx(0, write)
    other = tb.mem_write(0x8000_0010, b"\2" * 4, requester=tb.endpoint_id(2))
    model.rx(2, other)
    board.tx(1, other)
    board.tx(1, write)
    board.tx(1, read)
    board.check_done()


def test_switch_completion_order(switch):
    """Completions made by the switch for different requests leave in either order."""
    model, board = switch
    config = model.rx(0, tb.cfg_read(tb.INTERNAL_BUS, 0, 0, 0x06, tag=1)).expect
    ur = model.rx(0, tb.mem_read(0x9000_0000, 4, tag=2)).expect
    board.tx(0, ur.data)
    board.tx(0, config.data)
    board.check_done()


def test_unexpected_duplicate_and_lost(switch):
    model, board = switch
    write = tb.mem_write(0x8000_0000, b"\1" * 4)
    with pytest.raises(ScoreboardError, match="unexpected"):
        board.tx(1, write)
    model.rx(0, write)
    board.tx(1, write)
    with pytest.raises(ScoreboardError, match="duplicate"):
        board.tx(1, write)
    model.rx(0, tb.mem_read(0x8000_0000, 4))
    with pytest.raises(ScoreboardError, match="never transmitted"):
        board.check_done()


def test_wrong_port(switch):
    model, board = switch
    write = tb.mem_write(0x8100_0000, b"\1" * 4)
    model.rx(0, write)
    with pytest.raises(ScoreboardError, match="unexpected"):
        board.tx(1, write)


# -----------------------------------------------------------------------------
# Credits
# -----------------------------------------------------------------------------
def limits_after(model, port, growth=(0, 0)):
    result = {}
    for cls in range(3):
        hdr, data = INIT_CREDITS[port][cls]
        used = model.consumed[port][cls]
        steps = growth[0] if cls == CLS_P else growth[1] if cls == CLS_CPL else 0
        result[cls] = ((hdr + steps + used[0]) % 256, (data + 32 * steps + used[1]) % 4096)
    return result


def test_credit_balance(switch):
    model, board = switch
    model.rx(0, tb.mem_write(0x8000_0000, bytes(256)))
    model.rx(0, tb.mem_read(0x9000_0000, 4))
    model.rx(0, tb.set_length(GOOD_WRITE, 3))
    model.rx(0, tb.with_prefix(GOOD_WRITE))
    assert model.check_credits(0, limits_after(model, 0))
    drain(model, board)
    board.check_done()
    for port in range(1, 5):
        assert model.check_credits(port, limits_after(model, port, (2, 1))) == [], port

    assert model.check_credits(0, limits_after(model, 0)) == []

    # A core that keeps the posted credits of the prefixed write is caught
    limits = limits_after(model, 0)
    limits[CLS_P] = (limits[CLS_P][0] - 1, limits[CLS_P][1] - 1)
    assert model.check_credits(0, limits)

    limits = limits_after(model, 0)
    limits[CLS_CPL] = (limits[CLS_CPL][0] - 1, limits[CLS_CPL][1])
    assert model.check_credits(0, limits)


def test_overflow_prediction(switch):
    model, _ = switch
    used = list(model.consumed[1][CLS_P])
    model.set_credit_limit(1, CLS_P, used[0] + 1, used[1] + 32)
    requester = tb.endpoint_id(1)
    assert routed(model, 1, tb.mem_write(0x1000_0000, bytes(512), requester))[0] == "forward"
    outcome = model.rx(1, tb.mem_write(0x1000_0000, bytes(4), requester))
    assert outcome.reason == "overflow"
    assert model.counters["overflow"][1] == 1
    assert model.consumed[1][CLS_NP] == [0, 0]
    assert model.consumed[1][CLS_P] == [used[0] + 1, used[1] + 32]


# -----------------------------------------------------------------------------
# Slot power messages
# -----------------------------------------------------------------------------
@pytest.fixture
def slots():
    """The switch fixture with hot-plug services, whatever the build."""
    model = SwitchModel()
    model.services = PortServices(model, hotplug=True)
    model.services.reset()
    board = Scoreboard(model)
    for write in tb.setup_writes():
        model.rx(0, write)
    drain(model, board)
    return model, board


def bounce(model, port):
    model.link_down(port)
    model.link_up(port)
    return model.pending[port][-1]


def test_slot_power_during_bus_write(slots):
    model, board = slots
    old = slot_power_message(PcieId(tb.INTERNAL_BUS, 1, 0))
    new = slot_power_message(PcieId(0x20, 1, 0))
    assert bounce(model, 2).data == old
    board.tx(2, old)

    # Until the write's completion leaves port 0 either ID is allowed
    model.rx(0, tb.cfg_write(tb.UP_BUS, 0, 0, 0x06, (0x2F << 16) | (0x20 << 8) | tb.UP_BUS, type1=False))
    made = bounce(model, 2)
    assert made.matches(old) and made.matches(new)
    assert not made.matches(slot_power_message(PcieId(0x21, 1, 0)))
    board.tx(2, old)
    assert bounce(model, 2).matches(new)
    board.tx(2, new)

    # After it only the new one
    board.tx(0, model.pending[0][0].data)
    made = bounce(model, 2)
    assert made.matches(new) and not made.matches(old)
    with pytest.raises(ScoreboardError):
        board.tx(2, old)


def test_slot_power_after_other_write(slots):
    model, board = slots
    model.rx(0, tb.cfg_write(tb.UP_BUS, 0, 0, 0x01, 0x0007, type1=False))
    made = bounce(model, 2)
    assert made.others == ()
    assert made.matches(slot_power_message(PcieId(tb.INTERNAL_BUS, 1, 0)))
