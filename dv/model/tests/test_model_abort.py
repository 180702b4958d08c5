# ============================================================================
# test_model_abort.py : abort, timeout and quarantine rules of the model
# ============================================================================
import pytest

from model import defs as D
from model.refmodel import (
    OKAY,
    SLVERR,
    AbortModel,
    Burst,
    Outcome,
    QuarantineModel,
    abort_completion_bound,
    piece_statuses_to_outcome,
    quarantine_window,
    timeout_window,
)

BOUND = 1000


def sent_tags(model, keys):
    for key in keys:
        model.issue(key)
        model.sent(key)


def test_loss_gives_one_deadline():
    model = AbortModel(BOUND)
    sent_tags(model, ["r0", "r1"])
    model.issue("queued")
    dropped, deadline = model.loss(100)
    assert dropped == ["queued"]
    assert deadline == 1100
    assert model.status("queued") == SLVERR
    assert model.status("r0") is None


def test_response_before_and_at_deadline_commits():
    model = AbortModel(BOUND)
    sent_tags(model, ["early", "edge", "late"])
    model.loss(100)
    assert model.commit("early", 600, OKAY)
    assert model.commit("edge", 1100, OKAY)
    assert not model.commit("late", 1101, OKAY)
    assert model.status("early") == OKAY
    assert model.status("edge") == OKAY
    assert model.status("late") == SLVERR
    assert model.tags["late"].end == "aborted"


def test_second_loss_does_not_extend():
    model = AbortModel(BOUND)
    sent_tags(model, ["first"])
    model.loss(100)
    sent_tags(model, ["second"])
    _, deadline = model.loss(500)
    assert deadline == 1500
    assert model.tags["first"].deadline == 1100
    model.advance(1101)
    assert model.status("first") == SLVERR
    assert model.status("second") is None
    model.advance(1501)
    assert model.status("second") == SLVERR


def test_third_loss_joins_later_epoch():
    model = AbortModel(BOUND)
    sent_tags(model, ["e1"])
    model.loss(100)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(600)
    assert deadline == 1300
    assert model.tags["e3"].deadline == 1300


def test_epoch_is_free_after_its_deadline():
    model = AbortModel(BOUND)
    sent_tags(model, ["e1"])
    model.loss(100)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(1200)
    assert deadline == 2200
    assert model.status("e1") == SLVERR


def test_loss_with_nothing_outstanding_starts_no_epoch():
    model = AbortModel(BOUND)
    assert model.loss(10) == ([], None)
    assert model.epochs == [None, None]


def test_commit_window():
    model = AbortModel(BOUND)
    sent_tags(model, ["t"])
    assert model.commit_window("t", 50, 90) == "commit"
    model.loss(100)
    assert model.commit_window("t", 900, 1100) == "commit"
    assert model.commit_window("t", 1090, 1120) == "either"
    assert model.commit_window("t", 1101, 1120) == "stale"
    assert model.commit_window("unknown", 0, 1) == "stale"


def test_issue_twice_is_an_error():
    model = AbortModel(BOUND)
    model.issue("t")
    with pytest.raises(ValueError):
        model.issue("t")


def test_windows_and_bound():
    assert timeout_window(1000, 100) == (1202, 1556)
    assert timeout_window(1000, 100, higher=7) == (1202, 1563)
    assert quarantine_window(500, 4096) == (4596, 8708)
    assert abort_completion_bound(200, 65536, 12) == 200 + 65536 + 16 + 12


def test_piece_statuses_read_and_write():
    read = Burst(False, 3, 0x10000080, len=3, size=7)
    okay = Outcome(False, 3, rresp=[OKAY] * 4, rdata=[{0: 1}, {0: 2}, {0: 3}, {0: 4}], has_r=True)
    out = piece_statuses_to_outcome(read, okay, [OKAY, SLVERR, OKAY])
    assert out.rresp == [OKAY, SLVERR, SLVERR, OKAY]
    assert out.rdata == [{0: 1}, {}, {}, {0: 4}]
    write = Burst(True, 2, 0x10000000, len=3, size=7)
    out = piece_statuses_to_outcome(write, Outcome(True, 2), [OKAY, SLVERR])
    assert out.bresp == SLVERR
    with pytest.raises(ValueError):
        piece_statuses_to_outcome(write, Outcome(True, 2), [OKAY])


def test_quarantine_reuse():
    model = QuarantineModel(4096)
    assert model.use("R", 5, 0, 100) == []
    model.completed_by_timer("R", 5, 400)
    assert model.use("R", 5, 1, 4495)
    model.completed_by_timer("R", 5, 400)
    assert model.use("R", 5, 2, 4496) == []
    problems = model.use("R", 5, 2, 9000)
    assert problems and "gen 2 after gen 2" in problems[0]
    assert model.use("R", 5, 4, 9100, strict_gen=False) == []
    assert model.use("W", 5, 0, 1) == []


def test_generation_wraps():
    model = QuarantineModel(16)
    for k in range(2 * (1 << D.GEN_W) + 1):
        assert model.use("W", 9, k % (1 << D.GEN_W), 10 * k) == []
