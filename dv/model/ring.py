"""Completion ring progress after failures."""

from mdo_defs import D


class CompletionRing:
    """CQ_TAIL, counter 1 and FATAL_CAUSE as completion write responses and fatal errors arrive.

    Responses are given in the order their entries were written. CQ_TAIL
    and counter 1 advance on an OKAY response only. An error response is the
    fatal error of cause 2, and every response after the first fatal error,
    OKAY or not, is dropped and changes nothing.
    """

    def __init__(self, size_log2, tail=0, completions=0):
        self.size = 1 << size_log2
        self.tail = tail % self.size
        self.completions = completions
        self.fatal_cause = 0
        self.dropped = 0

    def fatal(self, cause):
        if not self.fatal_cause:
            self.fatal_cause = cause

    def response(self, okay):
        """Take one completion write response; return whether CQ_TAIL advanced over its entry."""
        if self.fatal_cause:
            self.dropped += 1
            return False
        if not okay:
            self.fatal(D.FATAL_CQ_WRITE)
            return False
        self.tail = (self.tail + 1) % self.size
        self.completions += 1
        return True

    def replay(self, events):
        """Apply (cycle, kind, value) events in cycle order, kind "response" (OKAY flag) or "fatal" (cause).

        A fatal error of another cause in the same cycle as a response goes
        first, so the response is dropped.
        """
        order = {"fatal": 0, "response": 1}
        for _, kind, value in sorted(events, key=lambda event: (event[0], order[event[1]])):
            if kind == "fatal":
                self.fatal(value)
            else:
                self.response(value)
        return self
