"""Completion ring progress of the reference model after failures."""

from mdo_defs import D
from model import CompletionRing


def test_okay_responses_advance_the_tail():
    ring = CompletionRing(2, tail=2, completions=10)
    for _ in range(3):
        assert ring.response(True)
    assert (ring.tail, ring.completions, ring.fatal_cause) == (1, 13, 0)


def test_failed_write_stops_the_tail_at_its_entry():
    ring = CompletionRing(6, tail=3).replay([(10, "response", True), (11, "response", False), (12, "response", True), (30, "response", False)])
    assert (ring.tail, ring.completions, ring.fatal_cause, ring.dropped) == (4, 1, D.FATAL_CQ_WRITE, 2)


def test_responses_after_another_fatal_error_are_dropped():
    ring = CompletionRing(6, tail=5).replay([(20, "fatal", D.FATAL_SQ_READ), (20, "response", True), (40, "response", False)])
    assert (ring.tail, ring.completions, ring.fatal_cause, ring.dropped) == (5, 0, D.FATAL_SQ_READ, 2)
