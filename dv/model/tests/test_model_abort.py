# ============================================================================
# test_model_abort.py : abort, timeout and quarantine rules of the model
# ============================================================================
import pytest

from model import defs as D
from model.refmodel import (
    ABORT_SWEEP_MARGIN,
    OKAY,
    PLAIN_READ_TAGS,
    SLVERR,
    AbortModel,
    Burst,
    Outcome,
    QuarantineModel,
    abort_completion_bound,
    abort_deadline,
    abort_sweep_end,
    piece_statuses_to_outcome,
    quarantine_window,
    timeout_window,
)

BOUND = 1000
OFFSET = BOUND - ABORT_SWEEP_MARGIN  # 474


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
    assert deadline == 100 + OFFSET
    assert model.status("queued") == SLVERR
    assert model.status("r0") is None
    assert model.tags["r0"].deadline == model.tags["r1"].deadline == 574


def test_response_before_and_at_deadline_commits():
    model = AbortModel(BOUND)
    sent_tags(model, ["early", "edge", "late"])
    model.loss(100)
    assert model.commit("early", 300, OKAY)
    assert model.commit("edge", 574, OKAY)
    assert not model.commit("late", 575, OKAY)
    assert model.status("early") == OKAY
    assert model.status("edge") == OKAY
    assert model.status("late") == SLVERR
    assert model.tags["late"].end == "aborted"
    assert model.tags["late"].cycle == 574


def test_response_before_the_sweep_commits():
    model = AbortModel(BOUND, sweep="last")
    sent_tags(model, ["swept late", "after the bound"])
    model.loss(100)
    assert model.commit("swept late", 1100, OKAY)
    assert not model.commit("after the bound", 1102, OKAY)
    assert model.status("swept late") == OKAY
    assert model.tags["after the bound"].cycle == 1101


def test_sweep_end_moves_with_higher_completions():
    model = AbortModel(BOUND, sweep="last")
    sent_tags(model, ["held", "answered", "before deadline"])
    model.loss(100)
    assert model.commit("before deadline", 500, OKAY)
    assert model.commit("answered", 600, OKAY)
    assert model.abort_span(model.tags["held"]) == (574, 1101)
    assert model.commit_window("held", 1095, 1101) == "either"
    assert model.commit_window("held", 1102, 1110) == "stale"
    model.advance(1102)
    assert model.tags["held"].cycle == 1101


def test_second_loss_does_not_extend():
    model = AbortModel(BOUND)
    sent_tags(model, ["first"])
    model.loss(100)
    sent_tags(model, ["second"])
    _, deadline = model.loss(500)
    assert deadline == 500 + OFFSET
    assert model.tags["first"].deadline == 574
    model.advance(575)
    assert model.status("first") == SLVERR
    assert model.status("second") is None
    model.advance(975)
    assert model.status("second") == SLVERR


def test_third_loss_joins_epoch_started_last():
    model = AbortModel(BOUND)
    sent_tags(model, ["e1"])
    model.loss(100)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(450)
    assert deadline == 300 + OFFSET
    assert model.tags["e3"].deadline == 774
    assert model.tags["e3"].epoch.loss == 300


def test_join_after_the_deadline():
    # e1 may still be outstanding at 800, so e3 joins the second epoch,
    # whose deadline has passed
    model = AbortModel(BOUND, sweep="last")
    sent_tags(model, ["e1"])
    model.loss(100)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(800)
    assert deadline == 774
    assert model.abort_span(model.tags["e3"]) == (800, 1300)
    first = AbortModel(BOUND, sweep="first")
    sent_tags(first, ["e1"])
    first.loss(100)
    sent_tags(first, ["e2"])
    first.loss(300)
    sent_tags(first, ["e3"])
    assert first.loss(800)[1] == 800 + OFFSET


def test_epoch_idle_once_its_tags_complete():
    model = AbortModel(BOUND)
    sent_tags(model, ["e1"])
    model.loss(100)
    assert model.commit("e1", 200, OKAY)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(400)
    assert deadline == 400 + OFFSET
    assert model.tags["e2"].epoch is not model.tags["e3"].epoch


def test_epoch_busy_until_the_sweep_ends():
    model = AbortModel(BOUND, sweep="last")
    sent_tags(model, ["e1"])
    model.loss(100)
    sent_tags(model, ["e2"])
    model.loss(300)
    sent_tags(model, ["e3"])
    _, deadline = model.loss(1200)
    assert deadline == 1200 + OFFSET
    assert model.status("e1") == SLVERR
    assert model.status("e2") is None


def test_small_bound_keeps_a_minimum():
    model = AbortModel(100, sweep="last")
    sent_tags(model, ["t"])
    _, deadline = model.loss(50)
    assert deadline == 52
    assert model.abort_span(model.tags["t"]) == (52, 578)


def test_loss_with_nothing_outstanding_starts_no_epoch():
    model = AbortModel(BOUND)
    assert model.loss(10) == ([], None)
    assert model.epochs == [None, None]


def test_commit_window():
    model = AbortModel(BOUND)
    sent_tags(model, ["t"])
    assert model.commit_window("t", 50, 90) == "commit"
    model.loss(100)
    assert model.commit_window("t", 400, 574) == "commit"
    assert model.commit_window("t", 570, 600) == "either"
    assert model.commit_window("t", 1000, 1100) == "either"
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
    assert quarantine_window(500, 4096, accepted=900) == (4596, 9108)
    assert quarantine_window(500, 4096, accepted=400) == (4596, 8708)
    assert abort_deadline(200, 65536) == 200 + 65010
    assert [abort_deadline(0, b) for b in (0, 527, 528, 529)] == [2, 2, 2, 3]
    assert abort_sweep_end(200, 100) == 728
    assert abort_completion_bound(200, 65536, "R", 12) == 200 + 65536 + 16 + 24
    assert abort_completion_bound(200, 65536, "B", 12) == 200 + 65536 + 16 + 12
    assert abort_completion_bound(200, 100, "B", 12, higher=3) == 200 + 528 + 16 + 3 + 12
    with pytest.raises(ValueError):
        abort_completion_bound(200, 65536, "W", 0)
    assert PLAIN_READ_TAGS == 252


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
