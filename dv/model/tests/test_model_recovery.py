# ============================================================================
# test_model_recovery.py : tags after reset, retrain bound, notifications
# ============================================================================
from model import defs as D
from model import flit as F
from model.refmodel import (
    NTF_UNIT,
    NotificationModel,
    ResponseMatcher,
    first_tag_after_reset,
    retrain_loss_window,
)


# ----------------------------------------------------------------------------
# Tags after reset
# ----------------------------------------------------------------------------
def test_first_tag_after_reset_value():
    assert D.RST_QUARANTINE == 4096
    assert first_tag_after_reset(100) == 100 + 4096


def test_first_tag_follows_the_live_register():
    assert first_tag_after_reset(100, [(101, 6000)]) == 6100
    # Shortened below the cycles already passed: free at once
    assert first_tag_after_reset(100, [(3000, 1000)]) == 3001
    assert first_tag_after_reset(100, [(50, 0)]) == 100
    # A write after the tags are free changes nothing
    assert first_tag_after_reset(100, [(5000, 9000)]) == 4196


def request(tag, gen, dst, opcode=D.OPC_RD):
    return F.Request(opcode, dst, 0x11, tag, gen, 0x4000_0000 + 0x100 * tag, 8, size=3,
                     data=b"" if opcode == D.OPC_RD else bytes(8))


def response(tag, gen, src, opcode=D.OPC_RD_RSP):
    return F.Response(opcode, 0x11, src, tag, gen)


def test_matcher_old_responses_stale_after_reset():
    matcher = ResponseMatcher()
    for tag in range(4):
        assert matcher.request(request(tag, 0, 0x3A0)) == []
    matcher.reset()
    assert not any(matcher.response(response(tag, 0, 0x3A0)) for tag in range(4))
    assert len(matcher.stale) == 4
    # The same indexes and generation once handed out again
    for tag in range(4):
        matcher.request(request(tag, 0, 0x3A0))
    assert matcher.response(response(2, 0, 0x3A0))
    assert not matcher.response(response(2, 0, 0x3A0))
    assert not matcher.response(response(1, 1, 0x3A0))
    assert not matcher.response(response(1, 0, 0x155))
    assert not matcher.response(response(1, 0, 0x3A0, D.OPC_WR_RSP))
    assert matcher.response(response(1, 0, 0x3A0))


def test_matcher_reports_a_tag_sent_twice():
    matcher = ResponseMatcher()
    matcher.request(request(5, 0, 0x3A0))
    assert matcher.request(request(5, 1, 0x3A0))


# ----------------------------------------------------------------------------
# Retrain bound
# ----------------------------------------------------------------------------
def test_retrain_loss_window():
    first, last = retrain_loss_window(1000, 3000)
    assert first <= 4000 <= last
    assert last - 4000 <= 16 and 4000 - first <= 2


# ----------------------------------------------------------------------------
# Notifications
# ----------------------------------------------------------------------------
def flap_model(write_at=None, new_manager=0x102):
    model = NotificationModel(attach_count=1, detach_count=0)
    model.policy(0x101, None)
    model.policy(0x102, 1)
    model.write_manager(100, 0, 0x101)
    model.write_timing(110, 0, 1, 20)
    model.detach(1000)
    model.attach(1500)
    if write_at is not None:
        model.write_manager(write_at, 0, new_manager)
    model.detach(9000)
    model.attach(9600)
    return model.run(20000)


def test_notifications_resent_until_the_round_ends():
    notices = flap_model()
    first = [n for n in notices if n.attach_cycle == 1500]
    assert [(n.kind, n.manager) for n in first] == [("detach", 0x101), ("attach", 0x101)]
    assert first[0].value == 1 << 8 | 1 and first[1].value == 1 << 16 | 1 << 8 | 2
    # Exams at 1500 + 1 + 1024u lie before the detach at 9000 for u = 1..7
    assert all(n.units == list(range(8)) and n.end == "round" for n in first)
    second = [n for n in notices if n.attach_cycle == 9600]
    assert [(n.kind, n.manager) for n in second] == [("detach", 0x101), ("attach", 0x101)]
    assert second[0].value == 2 << 8 | 2 and second[1].value == 1 << 16 | 2 << 8 | 3


def test_changed_entry_drops_pending_notifications():
    write_at = 1500 + 1 + 2 * NTF_UNIT + 500
    notices = flap_model(write_at)
    first = [n for n in notices if n.attach_cycle == 1500]
    assert all(n.manager == 0x101 and n.units == [0, 1, 2] and n.end == "dropped" for n in first)
    second = [n for n in notices if n.attach_cycle == 9600]
    assert [(n.kind, n.manager) for n in second] == [("detach", 0x102), ("attach", 0x102)]
    assert all(n.units == [0, 1] and n.end == "acked" for n in second)
    assert second[0].copy_cycle(1) == 9600 + 1 + NTF_UNIT + 2


def test_entry_released_stops_and_timeout():
    model = NotificationModel()
    model.policy(0x101, None)
    model.write_manager(10, 2, 0x101)
    model.write_timing(20, 2, 2, 5)
    model.attach(100)
    notices = model.run(20000)
    assert [n.units for n in notices] == [[0, 2, 4]]
    assert notices[0].end == "timeout" and model.timeouts == [(2, 100)]
    model = NotificationModel()
    model.policy(0x101, None)
    model.write_manager(10, 0, 0x101)
    model.write_timing(20, 0, 1, 9)
    model.attach(100)
    model.write_manager(100 + 3 * NTF_UNIT + 400, 0, 0)
    notices = model.run(20000)
    assert notices[0].units == [0, 1, 2, 3] and notices[0].end == "stopped"
