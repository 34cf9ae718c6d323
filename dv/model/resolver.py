"""Dependency release for one run."""

from collections import deque

from .operations import OperationError


class RunResult:
    def __init__(self, finished, released, order, error=0):
        self.finished = finished
        self.released = released
        self.order = order
        self.error = error


def execute_run(schedule, handle, engines):
    """Release vertices from the root span until no counter reaches zero.

    Each vertex is released at most once per run. The run finishes when
    every vertex has completed; a graph with a cycle leaves vertices whose
    counters never reach zero, so its run never finishes on its own.
    """
    counters = list(schedule.indegree)
    released = [0] * schedule.vertex_count
    order = []
    ready = deque()

    # Startup step
    for successor in schedule.root():
        counters[successor] -= 1
        if counters[successor] == 0:
            ready.append(successor)

    # Resolve step
    while ready:
        vertex = ready.popleft()
        released[vertex] += 1
        order.append(vertex)
        try:
            done = engines.execute(handle, schedule.operations[vertex])
        except OperationError as failure:
            return RunResult(False, released, order, failure.code)
        if not done:
            continue
        for successor in schedule.successors(vertex):
            counters[successor] -= 1
            if counters[successor] == 0:
                ready.append(successor)
    finished = len(order) == schedule.vertex_count
    return RunResult(finished, released, order)
