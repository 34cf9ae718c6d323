"""Clock waits for the benches."""

from cocotb.triggers import ClockCycles as EdgeCycles
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

# Clock periods already measured, in simulator steps, by signal path
PERIODS = {}

# Shorter waits await every edge
SHORTEST = 4


class ClockCycles(EdgeCycles):
    """cocotb's ClockCycles that sleeps through the middle cycles of a long wait.

    cocotb awaits every edge of the wait, one task resume a cycle. This one
    awaits the first edge, a timer to the middle of the cycle before the last
    edge, and the last edge, so it ends on the same edge. The clock must keep
    its period while the wait runs, and a wait that ends anywhere else fails.
    """

    async def _wait(self):
        if self.edge_type is not RisingEdge or self.num_cycles < SHORTEST:
            return await super()._wait()
        edge = RisingEdge(self.signal)
        await edge
        start = get_sim_time("step")
        remaining = self.num_cycles - 1

        # Measure the period on the first long wait of each clock
        period = PERIODS.get(self.signal._path)
        if period is None:
            await edge
            period = get_sim_time("step") - start
            PERIODS[self.signal._path] = period
            start += period
            remaining -= 1

        await Timer(remaining * period - period // 2, "step")
        await edge
        end = get_sim_time("step")
        if end != start + remaining * period:
            raise RuntimeError(f"{self.signal._path} changed its period during a wait: edge at step {end}, expected {start + remaining * period}")
        return self


async def sample_edges(clock, period, sample, wake):
    """Call sample() in the read-only phase of every rising edge of `clock`.

    While sample() returns False, it records nothing and would record nothing
    at the following edges until one of the triggers in `wake` fires (a valid
    rising, say), so those edges are skipped. `period` is the clock period in
    picoseconds and tells the rising edges from other time steps.
    """
    edge = RisingEdge(clock)
    await edge
    first = get_sim_time("ps")
    while True:
        await ReadOnly()
        if sample():
            await edge
            continue

        # Sleep, then sample at this time step if it is a rising edge or else at the next one
        await First(*wake)
        if (get_sim_time("ps") - first) % period:
            await edge
