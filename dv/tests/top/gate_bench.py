"""Receive data held for its operand, with another schedule queued behind it."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from errors_bench import outcome, xport_idle
from mdo_defs import D, error_name
from mdo_env import top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import abort, run
from rate_bench import MessageTimes
from recv_data_bench import (
    OPERAND,
    PEERS,
    PLAIN,
    REMOTE,
    RESULT,
    check_reduction,
    guard_pattern,
    operands,
    post_raw,
    post_send,
    reduce_vertex,
    settle,
    setup,
    transport_state,
    wait_cookie,
)

PIECE = D.PIECE_BYTES
HELD_LENGTH = PIECE
OTHER_LENGTH = 2 * PIECE
HELD_TAG = 300
OTHER_TAG = 301
FORMAT = D.FMT_FP32


class BeatLog:
    """Every cycle in which s_axis_rxd is valid: (cycle, tag, taken)."""

    def __init__(self, env):
        self.env = env
        self.offers = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axis_rxd_tvalid.value):
                self.offers.append((self.env.cycle, int(dut.s_axis_rxd_tuser.value), int(dut.s_axis_rxd_tready.value)))

    def first_offer(self, tag, since=0):
        return next((cycle for cycle, seen, _ in self.offers if seen == tag and cycle >= since), None)

    def taken(self, tag, since=0):
        return [cycle for cycle, seen, ready in self.offers if seen == tag and ready and cycle >= since]


async def wait_for(env, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await ClockCycles(env.dut.clk, 1)
    return condition()


def reads_of(times, peer, since):
    return [(cycle, wr) for cycle, wr in times.reads if wr.peer == peer and cycle >= since]


async def held_response(dut, cause):
    """A reduce response waits for its operand while a plain response of another schedule queues behind it.

    The operand read of the held response then fails (read), its RDMA read
    times out (timeout) or its schedule is aborted by the host (abort).
    """
    slow = {"read": 2500, "timeout": 6000, "abort": 3000}[cause]
    expected_error = {"read": D.ERR_AXI_READ, "timeout": D.ERR_WR_TIMEOUT, "abort": D.ERR_HOST_ABORT}[cause]
    wr_timeout = 1500 if cause == "timeout" else 0
    env, transport, (held_peer, other_peer) = await setup(dut, ranks=2, transport_latency=(16, 32))
    transport.set_busy(0)
    times = MessageTimes(env)
    transport.watch(times)
    beats = BeatLog(env)
    rng = np.random.default_rng({"read": 61, "timeout": 62, "abort": 63}[cause])
    await env.write_reg(D.REG_WR_TIMEOUT, wr_timeout)

    # Load the held schedule, one piece of FP32 SUM from rank 1
    operand, received = operands(rng, FORMAT, HELD_LENGTH)
    env.write_host(OPERAND, operand)
    image = ScheduleImage(buffers=[Buffer(OPERAND, HELD_LENGTH), Buffer(RESULT, HELD_LENGTH)], root=[0])
    image.add(reduce_vertex(FORMAT, 1, HELD_TAG, HELD_LENGTH))
    held = await env.load(image)

    # Load the other schedule, a plain receive of two pieces from rank 2
    image = ScheduleImage(buffers=[Buffer(PLAIN, OTHER_LENGTH)], root=[0])
    image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, off_b=0, length=OTHER_LENGTH, comm=0, rank=2, tag=OTHER_TAG))
    other = await env.load(image)
    aborts_before = await env.read_counter(D.CNT_ABORTS)
    timeouts_before = await env.read_counter(D.CNT_WR_TIMEOUTS)

    # Make the operand slow, and failing for the read case
    env.mem.set_read_latency(OPERAND, OPERAND + HELD_LENGTH, slow)
    if cause == "read":
        env.inject_read_error(OPERAND + D.BEAT_BYTES, OPERAND + 2 * D.BEAT_BYTES)

    # Run the held schedule and wait until its response is offered and held
    stash = {}
    start = env.cycle
    post_send(held_peer, HELD_TAG, received, REMOTE)
    held_cookie = env.next_cookie()
    await post_raw(env, run(held, held_cookie))
    await wait_for(env, lambda: reads_of(times, PEERS[0], start), 3000)
    held_reads = reads_of(times, PEERS[0], start)
    env.soft(len(held_reads) == 1, f"{len(held_reads)} RDMA reads for the held receive, expected 1")
    if not held_reads:
        env.log.error("state: %s", transport_state(env, transport))
        env.finish(transport_idle=False)
        return
    held_read_cycle, held_wr = held_reads[0]
    await wait_for(env, lambda: beats.first_offer(held_wr.tag, held_read_cycle) is not None, 200)
    offered = beats.first_offer(held_wr.tag, held_read_cycle)
    env.soft(offered is not None, "the held response was never offered on s_axis_rxd")

    # Start the other schedule well after the held read, so that its own read cannot time out first
    await ClockCycles(dut.clk, 800 if cause == "timeout" else 200)
    other_start = env.cycle
    other_data = rng.integers(0, 256, OTHER_LENGTH, dtype=np.uint8).tobytes()
    env.write_host(PLAIN, guard_pattern(OTHER_LENGTH))
    post_send(other_peer, OTHER_TAG, other_data, REMOTE + 0x10_0000)
    other_cookie = env.next_cookie()
    await post_raw(env, run(other, other_cookie))
    await wait_for(env, lambda: len(reads_of(times, PEERS[1], other_start)) >= OTHER_LENGTH // PIECE, 2000)
    other_reads = reads_of(times, PEERS[1], other_start)
    env.soft(len(other_reads) == 2, f"{len(other_reads)} RDMA reads for the other receive, expected 2")

    # Check that the held response still waits when the other one is due behind it
    await ClockCycles(dut.clk, 40)
    waiting = len(beats.taken(held_wr.tag, held_read_cycle))
    env.soft(
        waiting < HELD_LENGTH // D.BEAT_BYTES and not beats.taken(other_reads[0][1].tag if other_reads else -1, other_start),
        f"the case was not built: {waiting} beats of the held response taken and the other response not queued behind it",
    )
    dut._log.info(
        "held response offered %s cycles after its RDMA read, %d of %d beats taken when the other response was due",
        None if offered is None else offered - held_read_cycle,
        waiting,
        HELD_LENGTH // D.BEAT_BYTES,
    )

    # Abort the held schedule from the host in the abort case
    fault_cycle = held_read_cycle
    if cause == "abort":
        abort_cookie = env.next_cookie()
        fault_cycle = env.cycle
        await post_raw(env, abort(held, abort_cookie))

    # Wait for both runs
    other_cqe = await wait_cookie(env, other_cookie, stash, slow + 8000)
    held_cqe = await wait_cookie(env, held_cookie, stash, slow + 8000)
    if other_cqe is None or held_cqe is None:
        env.log.error("state: %s", transport_state(env, transport))
    env.soft(
        held_cqe is not None and (held_cqe.status, held_cqe.error) == (D.ST_ABORTED, expected_error),
        f"held schedule RUN {outcome(held_cqe)}, expected ABORTED {error_name(expected_error)}",
    )
    env.soft(other_cqe is not None and other_cqe.status == D.ST_OK, f"other schedule RUN {outcome(other_cqe)}, expected OK")
    if cause == "abort":
        taken = await wait_cookie(env, abort_cookie, stash, 2000)
        env.soft(taken is not None and taken.status == D.ST_OK, f"ABORT {outcome(taken)}, expected OK")
    seen = env.mem.read(PLAIN, OTHER_LENGTH)
    env.soft(seen == other_data, "the other schedule's data differs")
    other_beats = beats.taken(other_reads[0][1].tag, other_start) if other_reads else []
    held_beats = beats.taken(held_wr.tag, held_read_cycle)
    dut._log.info(
        "held response's last beat taken %s cycles after %s",
        held_beats[-1] - fault_cycle if held_beats else None,
        "the ABORT was posted" if cause == "abort" else "its RDMA read",
    )
    dut._log.info(
        "held %s, other %s; other response's first beat taken %s cycles after the held one was offered",
        outcome(held_cqe),
        outcome(other_cqe),
        other_beats[0] - offered if other_beats and offered is not None else None,
    )

    # Check the counters
    await settle(env, transport)
    aborts = await env.read_counter(D.CNT_ABORTS)
    env.soft(aborts == aborts_before + 1, f"abort counter moved from {aborts_before} to {aborts}, expected 1 more")
    timeouts = await env.read_counter(D.CNT_WR_TIMEOUTS)
    want_timeouts = timeouts_before + (1 if cause == "timeout" else 0)
    env.soft(timeouts == want_timeouts, f"WR_TIMEOUTS moved from {timeouts_before} to {timeouts}, expected {want_timeouts}")
    env.soft(await xport_idle(env), "STATUS.XPORT_IDLE is clear after the held schedule aborted")

    # Run both schedules again without the fault
    env.clear_errors()
    env.mem.slow_reads.clear()
    await env.write_reg(D.REG_WR_TIMEOUT, 0)
    operand, received = operands(rng, FORMAT, HELD_LENGTH)
    env.write_host(OPERAND, operand)
    other_data = rng.integers(0, 256, OTHER_LENGTH, dtype=np.uint8).tobytes()
    post_send(held_peer, HELD_TAG, received, REMOTE + 0x20_0000)
    post_send(other_peer, OTHER_TAG, other_data, REMOTE + 0x30_0000)
    cookies = [env.next_cookie(), env.next_cookie()]
    await post_raw(env, run(held, cookies[0]))
    await post_raw(env, run(other, cookies[1]))
    for name, cookie in zip(("held", "other"), cookies):
        cqe = await wait_cookie(env, cookie, stash, 20_000)
        env.soft(cqe is not None and cqe.status == D.ST_OK, f"normal run of the {name} schedule: {outcome(cqe)}")
    await settle(env, transport)
    check_reduction(env, FORMAT, operand, received, RESULT, "held schedule's normal run")
    env.soft(env.mem.read(PLAIN, OTHER_LENGTH) == other_data, "the other schedule's data differs in the normal run")
    env.finish(transport_idle=False)


@top_test(cycles=120_000)
async def held_operand_slverr(dut):
    await held_response(dut, "read")


@top_test(cycles=120_000)
async def held_wr_timeout(dut):
    await held_response(dut, "timeout")


@top_test(cycles=120_000)
async def held_host_abort(dut):
    await held_response(dut, "abort")
