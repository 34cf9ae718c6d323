"""Receive data held for its operand, with another schedule queued behind it."""

import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from errors_bench import outcome, xport_idle
from mdo_clock import ClockCycles, sample_edges
from mdo_defs import D, error_name
from mdo_env import CLOCK_NS, DATA_BASE, SCRATCH_BASE, top_test, variant
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import abort, run
from model.protocol import BULK_TAGS, Completion
from rate_bench import MessageTimes
from recv_data_bench import (
    FORMAT_NAMES,
    GUARD,
    OPERAND,
    PEERS,
    PLAIN,
    REMOTE,
    RESULT,
    check_reduction,
    check_unchanged,
    expected_result,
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
        await sample_edges(dut.clk, CLOCK_NS * 1000, self._sample, [RisingEdge(dut.s_axis_rxd_tvalid)])

    def _sample(self):
        dut = self.env.dut
        if not int(dut.s_axis_rxd_tvalid.value):
            return False
        self.offers.append((self.env.cycle, int(dut.s_axis_rxd_tuser.value), int(dut.s_axis_rxd_tready.value)))
        return True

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


# T-06: a completion one cycle after the last beat, its tag reissued at once

PROMPT_RECEIVES = 4
PROMPT_TAG = 400
PROMPT_OPERAND_LATENCY = 1200
FILL_RECEIVES = 4
FILL_LENGTH = 56 * PIECE
FILL_TAG = 500
FILL_DELAY = 2000
REISSUE_WINDOW = 64


class TagLog:
    """RDMA reads issued and completions accepted, by cycle."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.ends = []

    def inbound(self, src, message):
        pass

    def outbound(self, peer, message, wr=None):
        pass

    def read_request(self, wr):
        self.reads.append((self.env.cycle, wr))

    def read_completed(self, tag, status):
        self.ends.append((self.env.cycle, tag))

    def reads_of(self, peer):
        return [(cycle, wr) for cycle, wr in self.reads if wr.peer == peer]


class ResponseLog:
    """Every cycle in which s_axis_rxd is valid, (cycle, tag, last, taken), and likewise s_axis_cpl, (cycle, tag, taken)."""

    def __init__(self, env):
        self.env = env
        self.offers = []
        self.completions = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        wake = [RisingEdge(dut.s_axis_rxd_tvalid), RisingEdge(dut.s_axis_cpl_tvalid)]
        await sample_edges(dut.clk, CLOCK_NS * 1000, self._sample, wake)

    def _sample(self):
        dut = self.env.dut
        beat = int(dut.s_axis_rxd_tvalid.value)
        completion = int(dut.s_axis_cpl_tvalid.value)
        if beat:
            self.offers.append(
                (self.env.cycle, int(dut.s_axis_rxd_tuser.value), int(dut.s_axis_rxd_tlast.value), int(dut.s_axis_rxd_tready.value))
            )
        if completion:
            tag = Completion.decode(int(dut.s_axis_cpl_tdata.value)).tag
            self.completions.append((self.env.cycle, tag, int(dut.s_axis_cpl_tready.value)))
        return bool(beat or completion)

    def completion(self, tag, since):
        """(first cycle offered, cycle taken) of the completion of `tag` after cycle `since`."""
        offers = [(cycle, ready) for cycle, seen, ready in self.completions if seen == tag and cycle > since]
        if not offers:
            return None, None
        return offers[0][0], next((cycle for cycle, ready in offers if ready), None)

    def taken(self):
        return [(cycle, tag, last) for cycle, tag, last, ready in self.offers if ready]

    def responses(self):
        """(tag, first offered, first taken, last taken, beats) of each response, in order."""
        found = []
        current = None
        for cycle, tag, last, ready in self.offers:
            if current is None:
                current = [tag, cycle, None, None, 0]
            if ready:
                if current[2] is None:
                    current[2] = cycle
                current[4] += 1
                if last:
                    current[3] = cycle
                    found.append(tuple(current))
                    current = None
        return found


class WriteCheck:
    """Every beat written into a destination must carry that destination's expected bytes."""

    def __init__(self, env):
        self.regions = []
        self.wrong = []
        self.beats = 0
        env.mem.watch(DATA_BASE, SCRATCH_BASE, self._written)

    def expect(self, base, data):
        self.regions.append((base, base + len(data), data))

    def _written(self, addr, data, strb):
        for low, high, want in self.regions:
            if low <= addr < high:
                self.beats += 1
                lanes = [lane for lane in range(D.BEAT_BYTES) if strb >> lane & 1 and addr + lane < high]
                if any(data[lane] != want[addr + lane - low] for lane in lanes):
                    self.wrong.append(addr)
                return


def stall_runs(rng, held, gate):
    """W pauses in runs of up to `held` cycles with up to 8 open cycles between, while gate[0] is set."""
    while True:
        if gate[0]:
            for _ in range(rng.randint(1, held)):
                yield True
            for _ in range(rng.randint(1, 8)):
                yield False
        else:
            yield rng.random() < 0.2


def prompt_format():
    return D.FMT_BF16 if variant() == D.VARIANT_A else D.FMT_FP64


async def prompt_completion(dut, beats):
    """Reduce responses of `beats` beats held for their operands while another schedule holds every other bulk tag.

    Each completion is offered in the cycle after the last beat of its
    response, and its tag is the only free bulk tag, so it goes straight to a
    read of the other schedule, whose response follows a few cycles later.
    """
    fmt = prompt_format()
    length = beats * D.BEAT_BYTES
    env, transport, (held_peer, fill_peer) = await setup(
        dut, ranks=2, transport_latency=(4, 8), completion_gap=(0, 0), prompt_completions=True
    )
    transport.set_busy(0)
    tags = TagLog(env)
    transport.watch(tags)
    responses = ResponseLog(env)
    rng = np.random.default_rng(70 + beats)
    fill_total = FILL_RECEIVES * FILL_LENGTH
    dut._log.info("%s responses of %d beats, completions one cycle after the last beat", FORMAT_NAMES[fmt], beats)

    # Load the held schedule, one-piece reduce receives from rank 1
    image = ScheduleImage(buffers=[Buffer(OPERAND, PROMPT_RECEIVES * PIECE), Buffer(RESULT, PROMPT_RECEIVES * PIECE)])
    held_data = []
    for index in range(PROMPT_RECEIVES):
        operand, received = operands(rng, fmt, length)
        env.write_host(OPERAND + index * PIECE, operand)
        env.write_host(RESULT + index * PIECE, guard_pattern(PIECE))
        image.add(reduce_vertex(fmt, 1, PROMPT_TAG + index, length, off_a=index * PIECE, off_b=index * PIECE))
        held_data.append((operand, received))
    image.root = list(range(PROMPT_RECEIVES))
    held = await env.load(image)

    # Load the fill schedule, plain receives from rank 2 with more pieces than bulk tags
    image = ScheduleImage(buffers=[Buffer(PLAIN, fill_total)])
    fill_data = []
    env.write_host(PLAIN, guard_pattern(fill_total + GUARD))
    for index in range(FILL_RECEIVES):
        payload = rng.integers(0, 256, FILL_LENGTH, dtype=np.uint8).tobytes()
        image.add(Vertex(opcode=D.OPC_RECV, buf_b=0, off_b=index * FILL_LENGTH, length=FILL_LENGTH, comm=0, rank=2, tag=FILL_TAG + index))
        fill_data.append(payload)
    image.root = list(range(FILL_RECEIVES))
    fill = await env.load(image)

    # Hold back the responses of the fill reads that take the pool, so that a reissued tag's response comes first
    pool_share = len(BULK_TAGS) - PROMPT_RECEIVES
    transport.faults.add_completion(
        "delay", match=lambda wr: wr.opcode == D.WR_RDMA_READ and wr.peer == fill_peer.rank.peer, count=pool_share, cycles=FILL_DELAY
    )
    env.mem.set_read_latency(OPERAND, OPERAND + PROMPT_RECEIVES * PIECE, PROMPT_OPERAND_LATENCY)
    writes = WriteCheck(env)
    for index, (operand, received) in enumerate(held_data):
        writes.expect(RESULT + index * PIECE, expected_result(fmt, operand, received))
    writes.expect(PLAIN, b"".join(fill_data))
    stalling = [True]
    env.mem.write_if.w_channel.set_pause_generator(stall_runs(random.Random(beats), 24, stalling))

    # Run the held schedule until its responses wait at the port
    stash = {}
    start = env.cycle
    for index, (_, received) in enumerate(held_data):
        post_send(held_peer, PROMPT_TAG + index, received, REMOTE + index * PIECE)
    held_cookie = env.next_cookie()
    await post_raw(env, run(held, held_cookie))
    await wait_for(env, lambda: len(tags.reads_of(held_peer.rank.peer)) >= PROMPT_RECEIVES and responses.offers, 3000)
    held_reads = tags.reads_of(held_peer.rank.peer)
    env.soft(len(held_reads) == PROMPT_RECEIVES, f"{len(held_reads)} RDMA reads of the held schedule, expected {PROMPT_RECEIVES}")
    held_tags = {wr.tag for _, wr in held_reads}

    # Run the fill schedule until it holds every other bulk tag
    for index, payload in enumerate(fill_data):
        post_send(fill_peer, FILL_TAG + index, payload, REMOTE + 0x10_0000 + index * FILL_LENGTH)
    fill_cookie = env.next_cookie()
    await post_raw(env, run(fill, fill_cookie))
    await wait_for(env, lambda: transport.ledger.in_use("bulk") >= len(BULK_TAGS) or tags.ends, 3000)
    full_at = env.cycle
    in_use = transport.ledger.in_use("bulk")
    first_end = tags.ends[0][0] if tags.ends else None
    env.soft(
        in_use == len(BULK_TAGS) and first_end is None,
        f"the case was not built: {in_use} bulk tags out when the first completion came ({first_end})",
    )
    taken_early = [entry for entry in responses.taken() if entry[1] in held_tags]
    dut._log.info(
        "every bulk tag out %d cycles after the held run started, %d beats of the held responses taken by then",
        full_at - start,
        len(taken_early),
    )

    # Let the held responses through, then drop the W stalls once their tags have been reissued
    await wait_for(env, lambda: len([1 for _, tag in tags.ends if tag in held_tags]) >= PROMPT_RECEIVES, PROMPT_OPERAND_LATENCY + 3000)
    await ClockCycles(dut.clk, 400)
    stalling[0] = False
    held_cqe = await wait_cookie(env, held_cookie, stash, 20_000)
    fill_cqe = await wait_cookie(env, fill_cookie, stash, FILL_DELAY + 40_000)
    if held_cqe is None or fill_cqe is None:
        env.log.error("state: %s", transport_state(env, transport))
    env.soft(held_cqe is not None and held_cqe.status == D.ST_OK, f"held schedule RUN {outcome(held_cqe)}, expected OK")
    env.soft(fill_cqe is not None and fill_cqe.status == D.ST_OK, f"fill schedule RUN {outcome(fill_cqe)}, expected OK")
    await settle(env, transport)

    # Check that no held beat was taken before any operand of the held schedule could have arrived
    operand_reads = [cycle for cycle, _, _, _ in env.mem.reads_in(OPERAND, OPERAND + PROMPT_RECEIVES * PIECE)]
    operand_in = min(operand_reads) + PROMPT_OPERAND_LATENCY if operand_reads else None
    env.soft(operand_in is not None, "the held schedule read no operand")
    early = [entry for entry in responses.taken() if entry[1] in held_tags and operand_in is not None and entry[0] < operand_in]
    env.soft(not early, f"{len(early)} beats of the held responses taken before their operands can have arrived, first {early[:2]}")

    # Check each held response: its hold, its completion and the reissue of its tag
    built = 0
    by_tag = {}
    for entry in responses.responses():
        by_tag.setdefault(entry[0], []).append(entry)
    for issue_cycle, wr in held_reads:
        response = next((entry for entry in by_tag.get(wr.tag, []) if entry[1] >= issue_cycle), None)
        if response is None:
            env.soft(False, f"the response of held tag {wr.tag} was never taken whole")
            continue
        _, offered, first, last, count = response
        end = next((cycle for cycle, tag in tags.ends if tag == wr.tag and cycle >= last), None)
        reissue = next(((cycle, other) for cycle, other in tags.reads if other.tag == wr.tag and cycle > issue_cycle), None)
        follower = next((entry for entry in by_tag.get(wr.tag, []) if reissue and entry[1] >= reissue[0]), None)
        completion_offered, completion_taken = responses.completion(wr.tag, last)
        env.soft(count == beats, f"held tag {wr.tag}: {count} beats taken, expected {beats}")
        env.soft(
            completion_offered is not None and completion_offered - last == 1,
            f"the case was not built: the completion of held tag {wr.tag} was offered {None if completion_offered is None else completion_offered - last} cycles after its last beat",
        )
        env.soft(
            completion_taken is not None and completion_taken == completion_offered,
            f"held tag {wr.tag}: completion offered at +{completion_offered} and taken at +{completion_taken}, expected in the same cycle",
        )
        if end is not None and reissue is not None and reissue[1].peer == fill_peer.rank.peer and reissue[0] - end <= REISSUE_WINDOW:
            built += 1
        dut._log.info(
            "held tag %d: offered at +%d, held %d cycles, last beat at +%d, completion taken +%s, reissued +%s later to peer %s, next response offered +%s",
            wr.tag,
            offered - start,
            first - offered,
            last - start,
            None if completion_taken is None else completion_taken - last,
            None if reissue is None or end is None else reissue[0] - end,
            None if reissue is None else reissue[1].peer,
            None if follower is None else follower[1] - last,
        )
    env.soft(built > 0, f"the case was not built: no held tag was reissued to the fill schedule within {REISSUE_WINDOW} cycles of its completion")

    # Check the data against the model and every write against the destinations
    for index, (operand, received) in enumerate(held_data):
        check_reduction(env, fmt, operand, received, RESULT + index * PIECE, f"held receive {index}")
        check_unchanged(env, RESULT + index * PIECE + length, guard_pattern(PIECE)[length:], f"bytes past held receive {index}")
    for index, payload in enumerate(fill_data):
        seen = env.mem.read(PLAIN + index * FILL_LENGTH, FILL_LENGTH)
        if seen != payload:
            first = next(i for i in range(FILL_LENGTH) if seen[i] != payload[i])
            env.soft(False, f"fill receive {index}: byte {first} of {FILL_LENGTH} differs")
    check_unchanged(env, PLAIN + fill_total, guard_pattern(fill_total + GUARD)[fill_total:], "bytes past the fill receives")
    destinations = [(RESULT + index * PIECE, RESULT + index * PIECE + length) for index in range(PROMPT_RECEIVES)]
    destinations.append((PLAIN, PLAIN + fill_total))
    stray = [
        (cycle, addr, count)
        for cycle, _, addr, count in env.mem.write_log
        if DATA_BASE <= addr < SCRATCH_BASE and not any(low <= addr and addr + count * D.BEAT_BYTES <= high for low, high in destinations)
    ]
    env.soft(not stray, f"{len(stray)} write bursts outside every destination, first {stray[:3]}")
    env.soft(not writes.wrong, f"{len(writes.wrong)} beats written with bytes that are not their destination's, first at {[hex(a) for a in writes.wrong[:3]]}")
    taken = len(responses.taken())
    want = PROMPT_RECEIVES * beats + fill_total // D.BEAT_BYTES
    env.soft(taken == want, f"{taken} beats taken on s_axis_rxd, expected {want}")
    dut._log.info(
        "%d of %d held tags reissued to the fill schedule within %d cycles, %d beats taken, %d beats written",
        built,
        PROMPT_RECEIVES,
        REISSUE_WINDOW,
        taken,
        writes.beats,
    )
    env.finish(transport_idle=False)


@top_test(cycles=80_000)
async def prompt_completion_one_beat(dut):
    await prompt_completion(dut, 1)


@top_test(cycles=80_000)
async def prompt_completion_two_beats(dut):
    await prompt_completion(dut, 2)
