# =============================================================================
# conftest.py : shared fixtures of the model self-checks
# =============================================================================

import pytest

from model.scoreboard import Scoreboard
from model.switch_model import SwitchModel
from model import tlp_build as tb


def drain(model, board):
    """Transmit every pending TLP in model order, as an ideal switch would."""
    for port in range(5):
        while model.pending[port]:
            board.tx(port, model.pending[port][0].data)


@pytest.fixture
def switch():
    """Model and scoreboard with the test topology programmed and drained."""
    model = SwitchModel()
    board = Scoreboard(model)
    for write in tb.setup_writes():
        outcome = model.rx(0, write)
        assert outcome.action == "local", outcome
    drain(model, board)
    return model, board
