"""Interrupt coalescing."""

from mdo_defs import D


class InterruptCoalescing:
    """The interrupt messages that the coalescing rules allow.

    Each completion counts as unreported from the cycle of its write
    response. A message is due when the unreported count reaches the COUNT
    threshold or when the timer has run since the first of them, and the
    count and the timer restart at that point. A response that arrives after
    a due point therefore counts toward the next message, however long the
    message takes to leave, and no two due points share a message. A
    response within `slack` cycles of a timer expiry may fall on either side
    of it, so the model keeps every timeline that the rules allow.
    """

    def __init__(self, threshold, timer, slack=1, limit=4096):
        self.threshold = threshold or 1
        self.timer = timer
        self.slack = slack
        self.limit = limit

    @classmethod
    def from_registers(cls, irq_ctrl, irq_timer, **kwargs):
        threshold = irq_ctrl >> D.IRQ_CTRL_COUNT_LSB & ((1 << D.IRQ_COUNT_W) - 1)
        return cls(threshold, irq_timer & ((1 << D.IRQ_TIMER_W) - 1), **kwargs)

    def timelines(self, responses, until=None):
        """Every allowed list of message cycles for write responses at `responses`.

        Timer expiries after `until` are left out, since they lie past the
        end of observation.
        """
        states = {(0, None, ())}
        for cycle in sorted(responses):
            following = set()
            for count, first, due in states:
                following |= self._respond(count, first, due, cycle)
            states = following
            if len(states) > self.limit:
                raise ValueError("too many coalescing timelines")
        ends = set()
        for count, first, due in states:
            if count and self.timer and (until is None or first + self.timer <= until):
                due = due + (first + self.timer,)
            ends.add(due)
        return sorted(ends)

    def _respond(self, count, first, due, cycle):
        """States after one write response at `cycle`."""
        result = set()
        if count and self.timer:
            expiry = first + self.timer
            if expiry < cycle - self.slack:
                return self._add(0, None, due + (expiry,), cycle)
            if expiry <= cycle + self.slack:
                # Either side of the expiry
                result |= self._add(0, None, due + (expiry,), cycle)
                if count + 1 >= self.threshold:
                    result.add((0, None, due + (cycle,)))
                else:
                    result.add((0, None, due + (expiry,)))
                return result
        return self._add(count, first, due, cycle)

    def _add(self, count, first, due, cycle):
        count += 1
        first = cycle if first is None else first
        if count >= self.threshold:
            return {(0, None, due + (cycle,))}
        return {(count, first, due)}


def match_timeline(timelines, seen, latency, until=None, answered=()):
    """The timeline that the message cycles in `seen` follow, or None.

    Every due point owes its own message, and messages leave in the order
    they fall due. A message may leave one cycle before it is due, for the
    choice of sampling edge. It must leave within `latency` cycles of the
    later of its due point, the write of the message before it and that
    message's write response (`answered`, in write order), because the
    engine may hold one message until the one before it is answered. A
    message whose bound lies past `until` may still be unwritten there.
    """
    for due in timelines:
        if _follows(due, seen, latency, until, answered):
            return due
    return None


def _follows(due, seen, latency, until, answered):
    if len(seen) > len(due):
        return False
    previous = None
    for index, cycle in enumerate(due):
        start = cycle
        waiting = False
        if previous is not None:
            start = max(start, previous)
            if index - 1 < len(answered):
                start = max(start, answered[index - 1])
            else:
                waiting = True
        if index == len(seen):
            # Leave the rest unwritten only while the first of them is within its bound
            return until is not None and (waiting or until < start + latency)
        written = seen[index]
        if not cycle - 1 <= written <= start + latency:
            return False
        previous = written
    return True
