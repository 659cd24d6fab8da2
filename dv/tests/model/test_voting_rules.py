# Voting-mode timing rules against the specification's tables

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from pmltb.modes import CHANNELS, DEFAULT, Mode, after_fence, every_mode, mode_of, sampled  # noqa: E402
from pmltb.voting import Timeline, odd_role, verdict  # noqa: E402

N = 8


def stalls(timeline, channel, first, last):
    return [cycle for cycle in range(first, last + 1) if timeline.stalled(channel, cycle)]


def test_roles_table():
    assert (Mode(CHANNELS, "pri").mid, Mode(CHANNELS, "pri").check) == ("chk", "third")
    assert (Mode(CHANNELS, "chk").mid, Mode(CHANNELS, "chk").check) == ("third", "pri")
    assert (Mode(CHANNELS, "third").mid, Mode(CHANNELS, "third").check) == ("pri", "chk")
    assert Mode(("chk", "third"), "third").check == "chk"
    assert Mode(("third",), "third").check is None
    assert len(every_mode("large")) == 12
    assert len(every_mode("small")) == 4


def test_sampled_values():
    assert sampled(0, 0, "large") == DEFAULT
    assert sampled(0b111, 3, "large") == DEFAULT
    assert sampled(0b011, 2, "large") == DEFAULT
    assert sampled(0b100, 2, "small") == DEFAULT
    assert sampled(0b110, 1, "small") == mode_of("checker")
    assert sampled(0b100, 2, "large") == mode_of("third")
    assert sampled(0b111, 1, "large") == Mode(CHANNELS, "chk")


def test_status_of_the_default():
    # Lockstep of the primary and the checker, the third channel fenced in the Large build only
    assert DEFAULT.status("large") == (0b011 << 11) | (1 << 14) | (2 << 18) | (0b100 << 20)
    assert DEFAULT.status("small") == (0b011 << 11) | (1 << 14) | (2 << 18)


def test_rollback_in_voting_mode():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    assert [timeline.own_distance(c, 14, 4) for c in CHANNELS] == [4, 3, 2]
    assert stalls(timeline, "pri", 15, 20) == []
    assert stalls(timeline, "chk", 15, 20) == [15]
    assert stalls(timeline, "third", 15, 20) == [15, 16]
    assert timeline.own_distance("third", 14, 1) is None
    assert timeline.own_distance("chk", 14, 1) == 0


def test_start_of_each_channel():
    timeline = Timeline(Mode(CHANNELS, "chk"), N)
    assert stalls(timeline, "chk", 0, 3) == []
    assert stalls(timeline, "third", 0, 3) == [0]
    assert stalls(timeline, "pri", 0, 3) == [0, 1]


def test_lead_fence():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    after = timeline.fence(14, "pri")
    assert (after.lead, after.check, after.voting) == ("chk", "third", False)
    assert 15 in timeline.voids
    assert stalls(timeline, "chk", 15, 20) == [15]
    assert stalls(timeline, "third", 15, 20) == [15, 16, 17]
    assert timeline.skew("chk", 14) == 1 and timeline.skew("chk", 15) == 0
    assert timeline.discarded(15, 15)


def test_check_fence():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    timeline.fence(14, "third")
    assert stalls(timeline, "pri", 15, 20) == []
    assert stalls(timeline, "chk", 15, 20) == [15, 16]


def test_check_fence_with_a_lead_restrobe():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    timeline.fence(14, "third")
    timeline.restrobe(15)
    assert stalls(timeline, "pri", 15, 20) == [15]
    assert stalls(timeline, "chk", 15, 20) == [15, 16, 17]


def test_mid_fence():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    after = timeline.fence(14, "chk")
    assert (after.lead, after.check) == ("pri", "third")
    assert stalls(timeline, "third", 15, 20) == [15, 16]


def test_report_older_than_a_lead_fence():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(100, 4)
    timeline.fence(100, "pri")
    timeline.broadcast(102, 7)
    assert timeline.own_distance("chk", 102, 7) == 6
    assert timeline.own_distance("third", 102, 7) == 5
    assert 101 in timeline.voids
    assert stalls(timeline, "chk", 103, 106) == []
    assert stalls(timeline, "third", 103, 106) == [103, 104]


def test_broadcast_after_a_lead_fence_replaces_the_void():
    timeline = Timeline(Mode(CHANNELS, "pri"), N)
    timeline.broadcast(14, 4)
    timeline.fence(14, "pri")
    timeline.broadcast(15, 5)
    assert 15 not in timeline.voids
    assert timeline.own_distance("chk", 15, 5) == 4


def test_lead_restrobe_in_lockstep():
    timeline = Timeline(DEFAULT, N)
    timeline.broadcast(20, 3)
    timeline.restrobe(21)
    assert stalls(timeline, "chk", 21, 26) == [21, 22, 23]
    assert stalls(timeline, "pri", 21, 26) == [21]


@pytest.mark.parametrize("results, expected", [
    ((True, True, False), ("lead", False)),
    ((True, False, True), ("mid", False)),
    ((False, True, True), ("check", False)),
    ((True, True, True), (None, False)),
    ((True, False, False), (None, True)),
    ((False, True, False), (None, True)),
    ((False, False, True), (None, True)),
    ((False, False, False), (None, False)),
    ((True, None, True), (None, False)),
])
def test_odd_channel_table(results, expected):
    assert odd_role(*results) == expected


def test_verdict():
    assert verdict({"pri": "pri", "comparator": "pri", "tcm": None}) == "pri"
    assert verdict({"comparator": "chk"}) == "chk"
    assert verdict({"comparator": None}) is None
    assert verdict({"pri": "pri", "comparator": "chk"}) is None
    assert verdict({"third": "third", "parity": "parity"}) is None
    assert verdict({}) is None


def test_after_fence():
    voting = Mode(CHANNELS, "chk")
    assert after_fence(voting, "chk").lead == "third"
    assert after_fence(voting, "pri").check == "third"
    assert after_fence(voting, "third").check == "pri"
