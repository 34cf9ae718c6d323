"""Interrupt coalescing of the reference model and the check of message cycles against it."""

from model import InterruptCoalescing
from model.interrupts import match_timeline

LATENCY = 64

# Completion responses of a count of 3 with a timer of 300, where a response
# follows a count due point 3 cycles later while the message before is in flight
RESPONSES = [7285, 7288, 7291, 7368, 7913, 7964, 7967, 7970, 7973, 8272, 8275, 8278, 8281, 9029, 9032, 9035, 9038]
DUE = (7291, 7668, 7967, 8270, 8278, 8581, 9035, 9338)


def test_count_and_timer_due_points():
    assert InterruptCoalescing(3, 300).timelines(RESPONSES, until=10_000) == [DUE]


def test_writes_after_their_due_points_follow():
    seen = [cycle + 6 for cycle in DUE]
    answered = [cycle + 14 for cycle in seen]
    assert match_timeline([DUE], seen, LATENCY, until=10_000, answered=answered) == DUE


def test_response_taken_into_a_message_already_due_fails():
    # The response at 8281 went into the message due at 8278, and its own timer never ran out
    seen = [7297, 7674, 7973, 8278, 8293, 9041, 9344]
    answered = [cycle + 10 for cycle in seen]
    assert match_timeline([DUE], seen, LATENCY, until=10_000, answered=answered) is None


def test_two_due_points_merged_into_one_message_fails():
    due = InterruptCoalescing(255, 300).timelines([0, 350], until=2000)
    assert due == [(300, 650)]
    assert match_timeline(due, [656], LATENCY, until=2000, answered=[666]) is None


def test_message_held_for_the_answer_of_the_one_before():
    due = [(100, 110)]
    assert match_timeline(due, [106, 1_110], LATENCY, until=3000, answered=[1_106, 2_110]) == (100, 110)
    assert match_timeline(due, [106, 1_200], LATENCY, until=3000, answered=[1_106, 2_200]) is None


def test_message_later_than_the_bound_fails():
    due = [(300,)]
    assert match_timeline(due, [300 + LATENCY], LATENCY, until=1000) == (300,)
    assert match_timeline(due, [301 + LATENCY], LATENCY, until=1000) is None


def test_message_before_its_due_point_fails():
    due = [(300,)]
    assert match_timeline(due, [299], LATENCY, until=1000) == (300,)
    assert match_timeline(due, [298], LATENCY, until=1000) is None


def test_unwritten_message_only_within_its_bound():
    due = [(300,)]
    assert match_timeline(due, [], LATENCY, until=300 + LATENCY - 1) == (300,)
    assert match_timeline(due, [], LATENCY, until=300 + LATENCY) is None
    # The next message may wait as long as the one before is unanswered
    assert match_timeline([(100, 110)], [106], LATENCY, until=2000, answered=[]) == (100, 110)
    assert match_timeline([(100, 110)], [106], LATENCY, until=2000, answered=[1_106]) is None


def test_response_next_to_the_expiry_falls_either_side():
    # A second response one cycle after the expiry may start a new window or join the first
    timelines = InterruptCoalescing(255, 300).timelines([0, 301], until=2000)
    assert timelines == [(300,), (300, 601)]
    # Two cycles after, it starts a new window
    assert InterruptCoalescing(255, 300).timelines([0, 302], until=2000) == [(300, 602)]
