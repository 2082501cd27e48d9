# =============================================================================
# test_flush_selfcheck.py : unit tests of the model's flush
# =============================================================================

import pytest

from model.scoreboard import ScoreboardError
from model.tlp_fields import CLS_P, CLS_NP, decode
from model import tlp_build as tb

PORT3_MEM = tb.DOWNSTREAM[3]["mem"][0]
HOST      = 0x1000_0000


def test_mixed_classes_flushed(switch):
    model, board = switch
    model.rx(0, tb.mem_write(PORT3_MEM, bytes(64), tag=1))
    read = tb.mem_read(PORT3_MEM + 0x100, 16, tag=2)
    model.rx(0, read)
    model.rx(0, tb.completion(tb.endpoint_id(3), tb.RC_ID, 3, data=bytes(8)))
    model.rx(1, tb.mem_write(PORT3_MEM + 0x200, bytes(32), requester=tb.endpoint_id(1), tag=4))
    model.link_down(3)

    assert not model.pending[3]
    assert model.counters["flush_drop"][3] == 3
    assert model.counters["flush_ur"][3] == 1
    ur = model.pending[0][-1]
    header = decode(ur.data)
    assert header.kind == "cpl" and header.status == 1 and header.tag == 2
    assert header.completer_id == (tb.INTERNAL_BUS << 8) | (2 << 3)
    assert ur.source == 3 and ur.credit == (0, CLS_NP, 1, 0)

    # Credits of the dropped TLPs are back, the read's come back with its UR
    assert model.outstanding[0][CLS_P] == [0, 0]
    assert model.outstanding[0][CLS_NP] == [1, 0]
    board.tx(0, ur.data)
    assert model.outstanding[0][CLS_NP] == [0, 0]
    board.check_done()


def test_ur_behind_earlier_posted(switch):
    model, board = switch
    write = tb.mem_write(HOST, bytes(16), requester=tb.endpoint_id(3), tag=9)
    model.rx(3, write)
    model.rx(0, tb.mem_read(PORT3_MEM, 4, tag=5))
    model.link_down(3)
    ur = model.pending[0][-1]
    with pytest.raises(ScoreboardError, match="ordering violated"):
        board.tx(0, ur.data)


def test_late_route_flushed(switch):
    model, _ = switch
    model.link_down(3)
    model.link[3] = True
    model.flush.view = lambda port: ([True] * 5, set())
    model.link[3] = False
    outcome = model.rx(0, tb.mem_read(PORT3_MEM, 4, tag=6))
    assert outcome.action == "forward" and outcome.egress == 3
    assert not model.pending[3]
    assert model.counters["flush_ur"][3] == 1


def test_ur_to_a_flushed_port_dropped(switch):
    model, board = switch
    model.rx(1, tb.mem_read(PORT3_MEM, 4, requester=tb.endpoint_id(1), tag=7))
    model.link_down(1)
    model.link_down(3)
    assert model.counters["flush_ur"][3] == 1
    assert model.counters["flush_drop"][1] == 1
    assert all(held == [0, 0] for held in model.outstanding[1])
    board.check_done()


def test_old_credits_block_link_up(switch):
    model, _ = switch
    model.rx(2, tb.mem_write(HOST, bytes(16), requester=tb.endpoint_id(2)))
    model.link_down(2)
    with pytest.raises(AssertionError, match="old link"):
        model.link_up(2)


def test_upstream_reset_keeps_counters(switch):
    model, board = switch
    model.rx(0, tb.mem_write(PORT3_MEM, bytes(4)))
    model.link_down(3)
    model.rx(0, tb.mem_write(tb.DOWNSTREAM[2]["mem"][0], bytes(4)))
    model.link_down(0)
    assert model.counters["flush_drop"][3] == 1
    assert model.bridges[0].sec_bus == 0
    assert model.rx(1, tb.mem_write(HOST, bytes(4))).reason == "core reset"
    for port in (1, 2, 4):
        model.link_down(port)
    assert model.quiescent()
    board.check_done()
    assert model.flush.register(3, 0x110 >> 2) == (1, 0xFFFF_FFFF)
    model.reset()
    assert model.counters["flush_drop"][3] == 0


def test_snapshot_in_doubt(switch):
    model, board = switch
    cycle = [100]
    model.flush.clock = lambda: cycle[0]
    model.flush.header_cycle[0] = 99
    model.rx(0, tb.mem_read(PORT3_MEM, 4, tag=8))
    model.link_down(3)
    answers = [item for item in model.pending[0] if item.kind == "ur"]
    assert len(answers) == 2
    completers = {decode(item.data).completer_id for item in answers}
    assert completers == {(tb.INTERNAL_BUS << 8) | (2 << 3), tb.UP_BUS << 8}
    ingress = next(item for item in answers if decode(item.data).completer_id == tb.UP_BUS << 8)
    board.tx(0, ingress.data)
    assert not model.pending[0]
    board.check_done()
    assert model.flush.counter_range("flush_ur", 3) == (0, 1)
