# =============================================================================
# test_broadcast_selfcheck.py : unit tests of the broadcast and PM model
# =============================================================================

import pytest

from model.broadcast import MSG_PME_TURN_OFF, MSG_PME_TO_ACK, MSG_SET_SLOT_PWR, pme_to_ack
from model.scoreboard import ScoreboardError
from model.tlp_fields import MSG_RT_BCAST, MSG_RT_GATH, MSG_RT_LOCAL, MSG_VENDOR_TYPE0
from model import tlp_build as tb


def turn_off():
    return tb.message(MSG_RT_BCAST, MSG_PME_TURN_OFF, tb.RC_ID)


def ack_from(port):
    return tb.message(MSG_RT_GATH, MSG_PME_TO_ACK, tb.endpoint_id(port))


def test_copies_per_link(switch):
    model, board = switch
    model.link_down(2)
    vendor = tb.message(MSG_RT_BCAST, MSG_VENDOR_TYPE0, tb.RC_ID, data=bytes(range(64)))
    outcome = model.rx(0, vendor)
    assert [copy.egress for copy in outcome.copies] == [1, 3, 4]
    assert all(copy.data == vendor and copy.source == 0 for copy in outcome.copies)
    assert [copy.credit[2:] for copy in outcome.copies] == [(1, 4), (0, 0), (0, 0)]


def test_copy_orders_later_read(switch):
    model, board = switch
    model.rx(0, tb.message(MSG_RT_BCAST, MSG_VENDOR_TYPE0, tb.RC_ID))
    read = tb.mem_read(tb.DOWNSTREAM[3]["mem"][0], 4)
    model.rx(0, read)
    with pytest.raises(ScoreboardError):
        board.tx(3, read)


def test_gathering(switch):
    model, board = switch
    model.rx(0, turn_off())
    assert model.broadcast.awaited == {1, 2, 3, 4}
    model.rx(3, ack_from(3))
    model.rx(3, ack_from(3))
    model.link_down(1)
    model.rx(2, ack_from(2))
    assert not model.pending[0]
    model.rx(4, ack_from(4))
    ack = model.pending[0][-1]
    assert ack.data == pme_to_ack(model._completer(0))
    assert model.broadcast.stray_acks == 1


def test_no_port_answers_at_once(switch):
    model, _ = switch
    for port in range(1, 5):
        model.link_down(port)
    outcome = model.rx(0, turn_off())
    assert outcome.action == "drop" and len(model.pending[0]) == 1


def test_slot_power_captured(switch):
    model, _ = switch
    model.rx(0, tb.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, tb.RC_ID, data=bytes([0xA5, 0x02, 0, 0])))
    assert model.broadcast.captured_power() == (0xA5, 2)
    value, _ = model.bridges[0].read(0x54 >> 2)
    assert value >> 18 == 0xA5 | (2 << 8)
    outcome = model.rx(1, tb.message(MSG_RT_LOCAL, MSG_SET_SLOT_PWR, tb.endpoint_id(1), data=bytes(4)))
    assert outcome.reason.startswith("ur_posted")
