"""Reduce-on-receive rates at the top level."""

import numpy as np

from host_bench import PortLog
from mdo_clock import ClockCycles
from mdo_defs import D, error_name, status_name
from mdo_env import top_test, variant
from mdo_image import Buffer, ScheduleImage
from mdo_ring import run
from model.protocol import ACK, RCV_RDY, SND_RDY
from recv_data_bench import (
    FORMAT_NAMES,
    OPERAND,
    OPERATOR_NAMES,
    REMOTE,
    RESULT,
    PortMeter,
    check_reduction,
    operands,
    post_raw,
    post_send,
    reduce_vertex,
    settle,
    setup,
    transport_state,
    wait_cookie,
)

SEGMENT = 256 * 1024
MEMORY_LATENCY = 640
TARGET = 0.9
SHORT = (16, 32)
LONG = (640, 700)


class MessageTimes:
    """Cycles of the control messages and RDMA reads that pass the transport."""

    def __init__(self, env):
        self.env = env
        self.sent = []
        self.taken = []
        self.reads = []

    def inbound(self, src, message):
        self.taken.append((self.env.cycle, src, message.kind))

    def outbound(self, peer, message, wr=None):
        self.sent.append((self.env.cycle, peer, message.kind))

    def read_request(self, wr):
        self.reads.append((self.env.cycle, wr))

    def read_completed(self, tag, status):
        pass

    def first_sent(self, kind, since=0):
        return next((cycle for cycle, _, seen in self.sent if seen == kind and cycle >= since), None)

    def first_taken(self, kinds, since=0):
        return next((cycle for cycle, _, seen in self.taken if seen in kinds and cycle >= since), None)


def stream_report(dut, meter, length, what):
    """Rates of s_axis_rxd and m_axi W over the segment, and where the receive stream was held."""
    beats, cycles, idle, stalled = meter.window(meter.rxd)
    w_beats, w_cycles, w_idle, w_stalled = meter.window(meter.write, length // D.BEAT_BYTES)
    rate = beats / cycles if cycles else 0.0
    w_rate = w_beats / w_cycles if w_cycles else 0.0
    offered = next((index for index, state in enumerate(meter.rxd) if state), None)
    first = meter.rxd.index(2) if 2 in meter.rxd else None
    first_wait = first - offered if first is not None and offered is not None else None

    # Collect the runs of tready low after the first beat
    holds = []
    position = first if first is not None else len(meter.rxd)
    while position < len(meter.rxd):
        if meter.rxd[position] != 1:
            position += 1
            continue
        end = position
        while end < len(meter.rxd) and meter.rxd[end] == 1:
            end += 1
        holds.append((end - position, position - first))
        position = end
    holds.sort(reverse=True)

    dut._log.info("%s: longest tready-low runs after the first beat (cycles, at cycle): %s", what, holds[:6])
    dut._log.info(
        "%s: s_axis_rxd %d beats in %d cycles, %.3f beats per cycle (%d cycles with no beat offered, %d with tready low)",
        what,
        beats,
        cycles,
        rate,
        idle,
        stalled,
    )
    dut._log.info("%s: m_axi W %d beats in %d cycles, %.3f beats per cycle (%d idle, %d with wready low)", what, w_beats, w_cycles, w_rate, w_idle, w_stalled)
    print(f"RATE {what}: rxd {rate:.3f} W {w_rate:.3f} beats per cycle, first beat waited {first_wait} cycles", flush=True)
    return beats, rate, w_rate


# Receive posted ahead of its send


async def posted_ahead(dut, fmt, transport_latency, lead, seed):
    """256 KiB RECV_REDUCE whose send is posted `lead` cycles after the receive's RCV_RDY has left."""
    what = f"{FORMAT_NAMES[fmt]} SUM, transport latency {transport_latency}, send {lead} cycles after the receive"
    env, transport, (peer,) = await setup(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY, transport_latency=transport_latency)
    transport.set_busy(0)
    times = MessageTimes(env)
    transport.watch(times)
    rng = np.random.default_rng(seed)
    operand, received = operands(rng, fmt, SEGMENT)
    env.write_host(OPERAND, operand)
    image = ScheduleImage(buffers=[Buffer(OPERAND, SEGMENT), Buffer(RESULT, SEGMENT)], root=[0])
    image.add(reduce_vertex(fmt, 1, 50, SEGMENT))
    handle = await env.load(image)

    # Start the run and wait for the receive's RCV_RDY
    meter = PortMeter(dut)
    stash = {}
    cookie = env.next_cookie()
    run_cycle = env.cycle
    await post_raw(env, run(handle, cookie))
    for _ in range(4000):
        if times.first_sent(RCV_RDY, run_cycle) is not None:
            break
        await ClockCycles(dut.clk, 1)
    announced = times.first_sent(RCV_RDY, run_cycle)
    env.soft(announced is not None, "the receive sent no RCV_RDY within 4,000 cycles")

    # Post the send at the peer once the lead has passed
    if lead:
        await ClockCycles(dut.clk, lead)
    posted = env.cycle
    post_send(peer, 50, received, REMOTE)
    cqe = await wait_cookie(env, cookie, stash, 400_000)
    meter.running = False
    if cqe is None:
        env.log.error("state: %s", transport_state(env, transport))
    env.soft(cqe is not None and cqe.status == D.ST_OK, f"RUN completed {status_name(cqe.status) + ' ' + error_name(cqe.error) if cqe else 'never'}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, f"{what}: 256 KiB")

    # Report when the send met the receive
    started = times.first_taken((SND_RDY, ACK), posted)
    first_read = times.reads[0][0] if times.reads else None
    dut._log.info(
        "%s: RCV_RDY left %s cycles after RUN, send posted %s cycles after it, SND_RDY or ACK taken at +%s, first RDMA read at +%s",
        what,
        None if announced is None else announced - run_cycle,
        None if announced is None else posted - announced,
        None if started is None else started - posted,
        None if first_read is None else first_read - posted,
    )
    beats, rate, w_rate = stream_report(dut, meter, SEGMENT, what)
    env.soft(beats == SEGMENT // D.BEAT_BYTES, f"{beats} receive beats, expected {SEGMENT // D.BEAT_BYTES}")
    env.soft(rate >= TARGET, f"s_axis_rxd rate {rate:.3f} beats per cycle, target {TARGET}")
    env.soft(w_rate >= TARGET, f"m_axi W rate {w_rate:.3f} beats per cycle, target {TARGET}")
    env.finish(transport_idle=False)


def _rate_format():
    return D.FMT_BF16 if variant() == D.VARIANT_A else D.FMT_FP64


@top_test(cycles=500_000)
async def ahead_1000_short(dut):
    await posted_ahead(dut, _rate_format(), SHORT, 1000, seed=31)


@top_test(cycles=500_000)
async def ahead_1000_long(dut):
    await posted_ahead(dut, _rate_format(), LONG, 1000, seed=32)


@top_test(cycles=500_000)
async def ahead_0_short(dut):
    await posted_ahead(dut, _rate_format(), SHORT, 0, seed=33)


@top_test(cycles=500_000)
async def ahead_0_long(dut):
    await posted_ahead(dut, _rate_format(), LONG, 0, seed=34)


# Allreduce step: receives of two schedules share the reorder buffer


def step_receives():
    """(format, operator, in place) of each schedule's receives on this variant."""
    if variant() == D.VARIANT_A:
        return [(D.FMT_BF16, D.ROP_SUM, False), (D.FMT_FP32, D.ROP_MAX, True)]
    return [(D.FMT_FP64, D.ROP_SUM, False), (D.FMT_FP64, D.ROP_PROD, True)]


@top_test(cycles=600_000)
async def allreduce_step(dut):
    """Four 64 KiB RECV_REDUCEs in each of two schedules at once, from four peers, operands at 640 cycles."""
    length = 64 * 1024
    per_schedule = 4
    stride = 0x2_0000
    env, transport, peers = await setup(dut, ranks=4, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY, transport_latency=(200, 700))
    transport.set_busy(0)
    times = MessageTimes(env)
    transport.watch(times)
    rng = np.random.default_rng(41)

    # Build both schedules; schedule 0 takes ranks 1 and 2, schedule 1 ranks 3 and 4
    handles = []
    expected = []
    for schedule, (fmt, op, in_place) in enumerate(step_receives()):
        base = schedule * per_schedule * stride
        image = ScheduleImage(buffers=[Buffer(OPERAND + base, per_schedule * stride), Buffer(RESULT + base, per_schedule * stride)])
        for index in range(per_schedule):
            rank = 2 * schedule + 1 + index % 2
            tag = 200 + 10 * schedule + index
            operand, received = operands(rng, fmt, length)
            env.write_host(OPERAND + base + index * stride, operand)
            post_send(peers[rank - 1], tag, received, REMOTE + base + index * stride)
            result_buffer = 0 if in_place else 1
            image.add(reduce_vertex(fmt, rank, tag, length, off_a=index * stride, off_b=index * stride, buf_a=0, buf_b=result_buffer, op=op))
            result = (OPERAND if in_place else RESULT) + base + index * stride
            expected.append((fmt, op, operand, received, result, f"schedule {schedule} receive {index} {FORMAT_NAMES[fmt]} {OPERATOR_NAMES[op]}"))
        image.root = list(range(per_schedule))
        handles.append(await env.load(image))

    # Run both at once
    meter = PortMeter(dut)
    log = PortLog(env)
    stash = {}
    cookies = []
    for handle in handles:
        cookies.append(env.next_cookie())
        await post_raw(env, run(handle, cookies[-1]))
    for schedule, cookie in enumerate(cookies):
        cqe = await wait_cookie(env, cookie, stash, 400_000)
        if cqe is None:
            env.log.error("state: %s", transport_state(env, transport))
        env.soft(cqe is not None and cqe.status == D.ST_OK, f"RUN of schedule {schedule}: {status_name(cqe.status) + ' ' + error_name(cqe.error) if cqe else 'no completion'}")
    meter.running = False
    await settle(env, transport)

    # Check every result against the model
    for fmt, op, operand, received, result, what in expected:
        check_reduction(env, fmt, operand, received, result, what, op)
    total = per_schedule * len(handles) * length
    beats, rate, w_rate = stream_report(dut, meter, total, "allreduce step, 8 receives of 64 KiB in two schedules")
    env.soft(beats == total // D.BEAT_BYTES, f"{beats} receive beats, expected {total // D.BEAT_BYTES}")
    env.soft(len(times.reads) >= total // D.PIECE_BYTES, f"{len(times.reads)} RDMA reads, expected at least {total // D.PIECE_BYTES}")
    dut._log.info("allreduce step: %d RDMA reads, at most %d reads outstanding on m_axi", len(times.reads), log.peak_reads)
    completed = sum(len(peer.rank.completed()) for peer in peers)
    env.soft(completed == len(expected), f"{completed} of {len(expected)} peer sends completed")
    env.finish(transport_idle=False)
