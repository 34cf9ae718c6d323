"""Receive errors and aborts at the top level."""

import heapq
import random

import cocotb
import numpy as np
from cocotbext.axi import AxiResp

from host_bench import PortLog
from mdo_clock import ClockCycles
from mdo_compile import copy_chain
from mdo_defs import D, error_name, status_name
from mdo_env import CQ_BASE, DATA_BASE, start, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import CQE_BYTES, Completion, abort, load, run
from mdo_transport import pauses
from model.protocol import FIN, FIN_ACK
from protocol_bench import BACKGROUND, RECV_BASE, ProtocolBench
from recv_data_bench import (
    OPERAND,
    PEERS,
    PLAIN,
    REMOTE,
    RESULT,
    check_reduction,
    check_unchanged,
    guard_pattern,
    operands,
    piece_of,
    post_raw,
    post_send,
    reduce_vertex,
    settle,
    setup,
    transport_state,
    wait_cookie,
)

PIECE = D.PIECE_BYTES
ERROR_CODE = {"read": D.ERR_AXI_READ, "write": D.ERR_AXI_WRITE, "transport": D.ERR_TRANSPORT}
BAD_PIECE = 11

# Peer sends of one run sit in their own megabyte of the peer's memory
RUN_STRIDE = 0x10_0000

# Host memory answered slowly for the copy chains
SLOW_AREA = DATA_BASE + 0x0800_0000


class WorkLog:
    """RDMA reads that the engine issues, their completions and the most outstanding at once."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.ends = []
        self.failed = []
        self.open = set()
        self.peak = 0

    def inbound(self, src, message):
        pass

    def outbound(self, peer, message, wr=None):
        pass

    def read_request(self, wr):
        self.reads.append((self.env.cycle, wr))
        self.open.add(wr.tag)
        self.peak = max(self.peak, len(self.open))

    def read_completed(self, tag, status):
        self.open.discard(tag)
        self.ends.append((self.env.cycle, tag))
        if status:
            self.failed.append((self.env.cycle, tag, status))


async def xport_idle(env, limit=4000):
    """Wait for STATUS.XPORT_IDLE; return whether it was seen."""
    for _ in range(limit // 100):
        if (await env.read_reg(D.REG_STATUS)) >> D.STATUS_XPORT_IDLE_BIT & 1:
            return True
        await ClockCycles(env.dut.clk, 100)
    return False


async def run_and_wait(env, handle, stash, limit):
    cookie = env.next_cookie()
    await post_raw(env, run(handle, cookie))
    return await wait_cookie(env, cookie, stash, limit)


def outcome(cqe):
    return "no completion" if cqe is None else f"{status_name(cqe.status)} {error_name(cqe.error)}"


async def wait_sends(env, peer, count, limit=20_000):
    """Wait until the peer has completed `count` sends; return the number completed."""
    for _ in range(limit // 100):
        done = len(peer.rank.completed())
        if done >= count:
            return done
        await ClockCycles(env.dut.clk, 100)
    return len(peer.rank.completed())


def region_reads(log, low, high, since):
    """Bytes read from [low, high) in bursts accepted at or after cycle `since`, and the first such cycle."""
    bursts = [(cycle, addr, beats) for cycle, _, addr, beats in log.reads if cycle >= since and low <= addr < high]
    return sum(beats for _, _, beats in bursts) * D.BEAT_BYTES, (bursts[0][0] if bursts else None)


def completed(log, cookie):
    """Whether the completion entry of `cookie` has been written and acknowledged."""
    return any(entry.cookie == cookie for _, entry, _ in log.cq_written)


def region_acked(log, low, high, since):
    """Cycle of the last OKAY write response to [low, high) at or after `since`."""
    cycles = [cycle for cycle, addr, resp in log.responses if cycle >= since and addr is not None and low <= addr < high and resp == 0]
    return cycles[-1] if cycles else None


# DR-08: operand error while later pieces wait for bulk credit


@top_test(cycles=1_500_000)
async def dr08_operand_error_waiting_pieces(dut):
    """Repeated SLVERR on an operand read with later pieces waiting for bulk credit, then normal runs."""
    fmt = D.FMT_FP32
    length = 64 * 1024
    bulk = 2
    env, transport, (peer, other_peer) = await setup(dut, ranks=2, bulk_credits=bulk, transport_latency=(150, 250))
    work = WorkLog(env)
    transport.watch(work)
    log = PortLog(env)
    rng = np.random.default_rng(808)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 80, length))
    handle = await env.load(image)
    aborts_before = await env.read_counter(D.CNT_ABORTS)
    finished_before = await env.read_counter(D.CNT_RUNS_FINISHED)
    stash = {}

    # Abort runs until more than the whole buffer's worth of pieces held chunks without an RDMA read
    error_pieces = (0, 1, 0, 2, 5)
    stranded_total = 0
    runs = 0
    while stranded_total <= D.CHUNK_COUNT and runs < 40:
        bad_piece = error_pieces[runs % len(error_pieces)]
        bad = OPERAND + bad_piece * PIECE + 2 * D.BEAT_BYTES
        env.clear_errors()
        env.mem.slow_reads.clear()
        env.inject_read_error(bad, bad + D.BEAT_BYTES)

        # Answer the failing read late, so the receive has started and later pieces queue for credit
        env.mem.set_read_latency(OPERAND + bad_piece * PIECE, OPERAND + (bad_piece + 1) * PIECE, 900)
        remote = REMOTE + runs * RUN_STRIDE
        post_send(peer, 80, received, remote)
        reads_before = len(env.mem.read_log)
        requests_before = len(work.reads)
        start_cycle = env.cycle
        cqe = await run_and_wait(env, handle, stash, 60_000)
        runs += 1
        env.soft(
            cqe is not None and (cqe.status, cqe.error) == (D.ST_ABORTED, D.ERR_AXI_READ),
            f"run {runs} with SLVERR on the operand of piece {bad_piece}: {outcome(cqe)}, expected ABORTED AXI_READ",
        )
        if cqe is None:
            env.log.error("state: %s", transport_state(env, transport))
            break

        # Count pieces whose operand was read but whose RDMA read never went out
        operand_pieces = {(addr - OPERAND) // PIECE for _, _, addr, _ in env.mem.read_log[reads_before:] if OPERAND <= addr < OPERAND + length}
        read_pieces = {(wr.remote_addr - remote) // PIECE for _, wr in work.reads[requests_before:] if wr.peer == PEERS[0]}
        stranded = operand_pieces - read_pieces
        stranded_total += len(stranded)
        dut._log.info(
            "run %d: ABORTED after %d cycles, %d operand reads, %d RDMA reads, %d pieces held a chunk without an RDMA read (%d in all)",
            runs,
            env.cycle - start_cycle,
            len(operand_pieces),
            len(read_pieces),
            len(stranded),
            stranded_total,
        )
        env.soft(read_pieces, f"run {runs}: no RDMA read was issued, so the receive never started")

        # Check that every read of the run had ended before the ABORTED completion was written
        written = (await log.cq_response_of(cqe.cookie))[0]
        open_requests = [
            wr.tag
            for cycle, wr in work.reads[requests_before:]
            if not any(cycle < end < written and tag == wr.tag for end, tag in work.ends)
        ]
        env.soft(not open_requests, f"run {runs}: ABORTED was written with RDMA reads of tags {open_requests} outstanding")
        open_reads = [
            addr
            for cycle, _, addr, _ in log.reads
            if cycle >= start_cycle and OPERAND <= addr < OPERAND + length and not any(cycle < end < written for end, done in log.read_ends if done == addr)
        ]
        env.soft(not open_reads, f"run {runs}: ABORTED was written with {len(open_reads)} operand reads outstanding")

        # Check that the aborted receive still finished its send with FIN
        done = await wait_sends(env, peer, runs)
        env.soft(done == runs, f"run {runs}: {done} peer sends completed, expected {runs}")
    env.soft(stranded_total > D.CHUNK_COUNT, f"only {stranded_total} pieces held a chunk without an RDMA read in {runs} runs, so the case was not built")

    # Check that no work request is left and the abort counter moved once per run
    await settle(env, transport)
    env.soft(await xport_idle(env), "STATUS.XPORT_IDLE is clear after the aborted runs")
    env.soft(transport.ledger.idle(), f"work requests still outstanding at the transport: {sorted(transport.ledger.outstanding)}")
    aborts = await env.read_counter(D.CNT_ABORTS)
    env.soft(aborts == aborts_before + runs, f"abort counter moved from {aborts_before} to {aborts} over {runs} aborted runs")

    # Rerun the same schedule without errors, with both bulk credits in use
    env.clear_errors()
    env.mem.slow_reads.clear()
    post_send(peer, 80, received, REMOTE + runs * RUN_STRIDE)
    work.peak = len(work.open)
    cqe = await run_and_wait(env, handle, stash, 100_000)
    env.soft(cqe is not None and cqe.status == D.ST_OK, f"normal run of the same schedule: {outcome(cqe)}")
    check_reduction(env, fmt, operand, received, RESULT, "same schedule after the aborts")
    env.soft(work.peak == bulk, f"at most {work.peak} RDMA reads were outstanding in the normal run, with {bulk} bulk credits loaded")
    dut._log.info("normal run of the same schedule: %s, %d RDMA reads outstanding at most", outcome(cqe), work.peak)

    # Reload the full bulk credit while nothing is outstanding
    await settle(env, transport)
    env.soft(await xport_idle(env), "STATUS.XPORT_IDLE is clear after the normal run")
    await env.write_reg(D.REG_BULK_CREDITS, 192)
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
    env.soft(transport.load_credits(64, 192), "the transport model had work requests outstanding at CREDIT_LOAD")

    # Run another schedule that needs every chunk
    await every_chunk_free(env, transport, log, other_peer, 2, 81, rng, stash, "after the aborts")
    finished = await env.read_counter(D.CNT_RUNS_FINISHED)
    env.soft(finished == finished_before + 2, f"runs-finished counter moved from {finished_before} to {finished}, expected 2 more")
    await settle(env, transport)
    env.finish(transport_idle=False)


async def every_chunk_free(env, transport, log, peer, rank, tag, rng, stash, what):
    """Run a 256 KiB BF16 reduce with slow operand reads; check 64 reads outstanding and the result."""
    fmt = D.FMT_BF16
    length = 256 * 1024
    base = 0x40_0000
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND + base, operand)
    env.mem.set_read_latency(OPERAND + base, OPERAND + base + length, 1500)
    transport.read_latency = (16, 32)
    post_send(peer, tag, received, REMOTE + 0x80_0000)
    image = ScheduleImage(buffers=[Buffer(OPERAND + base, length), Buffer(RESULT + base, length)], root=[0])
    image.add(reduce_vertex(fmt, rank, tag, length))
    addr, image_bytes = env.place_image(image)
    cookie = env.next_cookie()
    await post_raw(env, load(addr, image_bytes, cookie))
    loaded = await wait_cookie(env, cookie, stash, 20_000)
    env.soft(loaded is not None and loaded.status == D.ST_OK, f"LOAD of the schedule {what}: {loaded}")
    if loaded is None or loaded.status != D.ST_OK:
        return
    log.peak_reads = len(log.open_reads)
    cqe = await run_and_wait(env, loaded.handle, stash, 200_000)
    env.soft(cqe is not None and cqe.status == D.ST_OK, f"run of the schedule {what}: {outcome(cqe)}")
    check_reduction(env, fmt, operand, received, RESULT + base, f"schedule {what}")
    env.soft(log.peak_reads == D.CHUNK_COUNT, f"at most {log.peak_reads} reads were outstanding on m_axi {what}, not {D.CHUNK_COUNT}, so chunks leaked")
    env.log.info("schedule %s: %s, %d reads outstanding at most", what, outcome(cqe), log.peak_reads)


@top_test(cycles=600_000)
async def abort_posted_prefetch_repeated(dut):
    """Repeated ABORT of a posted reduce receive that never matches, with its operands prefetched, then a full-window run."""
    fmt = D.FMT_FP32
    length = 32 * 1024
    env, transport, (peer, other_peer) = await setup(dut, ranks=2)
    log = PortLog(env)
    rng = np.random.default_rng(505)
    operand, _ = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 85, length))
    handle = await env.load(image)
    aborts_before = await env.read_counter(D.CNT_ABORTS)
    stash = {}

    # Abort the unmatched receive until more than the whole buffer's worth of operands was prefetched
    env.mem.set_read_latency(OPERAND, OPERAND + length, 400)
    prefetched_total = 0
    runs = 0
    while prefetched_total <= D.CHUNK_COUNT and runs < 40:
        reads_before = len(env.mem.read_log)
        run_start = env.cycle
        run_cookie = env.next_cookie()
        await post_raw(env, run(handle, run_cookie))
        for _ in range(4000):
            if env.mem.reads_in(OPERAND, OPERAND + length, reads_before):
                break
            await ClockCycles(dut.clk, 1)
        await ClockCycles(dut.clk, 32)
        abort_cookie = env.next_cookie()
        await post_raw(env, abort(handle, abort_cookie))
        aborted = await wait_cookie(env, run_cookie, stash, 20_000)
        taken = await wait_cookie(env, abort_cookie, stash, 10_000)
        runs += 1
        env.soft(taken is not None and taken.status == D.ST_OK, f"ABORT {runs}: {outcome(taken)}")
        env.soft(
            aborted is not None and (aborted.status, aborted.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT),
            f"RUN {runs} of the unmatched receive: {outcome(aborted)}, expected ABORTED HOST_ABORT",
        )
        if aborted is None:
            env.log.error("state: %s", transport_state(env, transport))
            break
        prefetched = {(addr - OPERAND) // PIECE for _, _, addr, _ in env.mem.read_log[reads_before:] if OPERAND <= addr < OPERAND + length}
        prefetched_total += len(prefetched)

        # Check that every operand read had returned before the ABORTED completion was written
        written = (await log.cq_response_of(run_cookie))[0]
        issued = [(cycle, addr) for cycle, _, addr, _ in log.reads if cycle >= run_start and OPERAND <= addr < OPERAND + length]
        late = [addr for cycle, addr in issued if not any(cycle < end < written for end, done in log.read_ends if done == addr)]
        env.soft(not late, f"run {runs}: the ABORTED completion was written with {len(late)} operand reads outstanding")
        dut._log.info("run %d: %d operand pieces read before the abort completed (%d in all)", runs, len(prefetched), prefetched_total)
    env.soft(prefetched_total > D.CHUNK_COUNT, f"only {prefetched_total} operand pieces were read in {runs} runs, so the case was not built")
    aborts = await env.read_counter(D.CNT_ABORTS)
    env.soft(aborts == aborts_before + runs, f"abort counter moved from {aborts_before} to {aborts} over {runs} aborted runs")

    # Check that the engine still fills the whole read window
    env.mem.slow_reads.clear()
    await every_chunk_free(env, transport, log, other_peer, 2, 86, rng, stash, "after the aborts")
    await settle(env, transport)
    env.finish(transport_idle=False)


# Errors on R and B of receives, with another schedule running


def victim_vertex(kind, length):
    if kind == "reduce":
        return reduce_vertex(D.FMT_FP32, 1, 90, length)
    return Vertex(opcode=D.OPC_RECV, buf_b=1, off_b=0, length=length, comm=0, rank=1, tag=90)


def error_rounds(side):
    """(name, argument) of each round: the AXI response, or whether a failed RDMA read delivers its data."""
    if side == "transport":
        return [("error completion after the data", True), ("error completion without data", False)]
    return [(f"{resp.name} on {'R' if side == 'read' else 'B'}", resp) for resp in (AxiResp.SLVERR, AxiResp.DECERR)]


async def receive_errors(dut, kind, side):
    """An error on one piece of a receive aborts its schedule only; the other runs on and the victim reruns."""
    fmt = D.FMT_FP32
    victim_length = 32 * 1024
    other_length = 64 * 1024
    plain_length = 32 * 1024
    env, transport, (victim_peer, other_peer) = await setup(dut, ranks=2, read_latency=100, write_latency=60, busy=0.2)
    env.mem.write_if.w_channel.set_pause_generator(pauses(random.Random(kind + side), 0.3))
    work = WorkLog(env)
    transport.watch(work)
    log = PortLog(env)
    rng = np.random.default_rng({"plain": 1, "reduce": 2}[kind] * 10 + {"read": 1, "write": 2, "transport": 3}[side])

    # Load the victim, one receive from rank 1. Its payload never changes, so a send left over from an abort cannot change a result.
    victim_operand, victim_data = operands(rng, fmt, victim_length)
    victim_source, victim_dest, victim_copy = OPERAND, RESULT, RESULT + 0x10_0000
    env.write_host(victim_source, victim_operand)
    image = ScheduleImage(
        buffers=[Buffer(victim_source, victim_length), Buffer(victim_dest, victim_length), Buffer(victim_copy, victim_length)],
        root=[0],
    )
    image.add(victim_vertex(kind, victim_length))

    # Copy the received data onwards, so a successor released after the abort would show
    image.add(Vertex(opcode=D.OPC_COPY, buf_a=1, buf_b=2, length=victim_length))
    image.vertices[0].succ = [1]
    victim = await env.load(image)

    # Load the other schedule, a reduce receive and then a plain receive from rank 2
    other_source, other_dest, other_plain = OPERAND + 0x20_0000, RESULT + 0x20_0000, PLAIN
    image = ScheduleImage(
        buffers=[Buffer(other_source, other_length), Buffer(other_dest, other_length), Buffer(other_plain, plain_length)],
        root=[0],
    )
    image.add(reduce_vertex(fmt, 2, 91, other_length))
    image.add(Vertex(opcode=D.OPC_RECV, buf_b=2, off_b=0, length=plain_length, comm=0, rank=2, tag=92))
    image.vertices[0].succ = [1]
    other = await env.load(image)
    aborts_before = await env.read_counter(D.CNT_ABORTS)
    stash = {}
    sends = 0
    remote_run = 0

    for name, argument in error_rounds(side):
        what = f"{kind} receive, {name}"
        env.clear_errors()
        bad = (victim_source if side == "read" else victim_dest) + BAD_PIECE * PIECE + 2 * D.BEAT_BYTES
        if side == "read":
            env.inject_read_error(bad, bad + D.BEAT_BYTES, argument)
        elif side == "write":
            env.inject_write_error(bad, bad + D.BEAT_BYTES, argument)
        else:
            victim_remote = REMOTE + remote_run * RUN_STRIDE
            transport.faults.add_completion(
                "fail",
                lambda wr, remote=victim_remote: wr.opcode == D.WR_RDMA_READ and wr.remote_addr == remote + BAD_PIECE * PIECE,
                status=1,
                data=argument,
            )

        # Post every peer send and fresh data for the other schedule
        other_operand, other_data = operands(rng, fmt, other_length)
        plain_data = rng.integers(0, 256, plain_length, dtype=np.uint8).tobytes()
        env.write_host(other_source, other_operand)
        env.write_host(other_plain, guard_pattern(plain_length))
        post_send(victim_peer, 90, victim_data, REMOTE + remote_run * RUN_STRIDE)
        post_send(other_peer, 91, other_data, REMOTE + remote_run * RUN_STRIDE + 0x4_0000)
        plain_remote = REMOTE + remote_run * RUN_STRIDE + 0x8_0000
        remote_run += 1
        sends += 1

        # Run both schedules at once
        env.write_host(victim_copy, guard_pattern(victim_length))
        run_start = env.cycle
        errors_before = len(log.read_errors)
        responses_before = len(log.responses)
        failed_before = len(work.failed)

        def error_cycles():
            if side == "read":
                return [cycle for cycle, _ in log.read_errors[errors_before:]]
            if side == "transport":
                return [cycle for cycle, _, _ in work.failed[failed_before:]]
            return [cycle for cycle, addr, code in log.responses[responses_before:] if code and addr is not None and addr <= bad < addr + PIECE]

        # Post the other schedule's plain send once the error is in. Its
        # reads then show that schedule still running after the victim's
        # error, whatever order the dispatcher served the two in.
        async def post_plain_after_error():
            while not error_cycles():
                await ClockCycles(dut.clk, 1)
            post_send(other_peer, 92, plain_data, plain_remote)

        plain_task = cocotb.start_soon(post_plain_after_error())
        victim_cookie = env.next_cookie()
        other_cookie = env.next_cookie()
        await post_raw(env, run(victim, victim_cookie))
        await post_raw(env, run(other, other_cookie))
        first = await wait_cookie(env, victim_cookie, stash, 80_000)
        second = await wait_cookie(env, other_cookie, stash, 80_000)
        env.soft(
            first is not None and (first.status, first.error) == (D.ST_ABORTED, ERROR_CODE[side]),
            f"{what}: victim RUN {outcome(first)}, expected ABORTED {error_name(ERROR_CODE[side])}",
        )
        env.soft(second is not None and second.status == D.ST_OK, f"{what}: other RUN {outcome(second)}, expected OK")
        if not plain_task.done():
            plain_task.cancel()
        if first is None or second is None:
            env.log.error("state: %s", transport_state(env, transport))
            break
        dut._log.info("%s: victim %s, other %s", what, outcome(first), outcome(second))

        # Check that the error came while the other schedule was still moving data
        hits = error_cycles()
        env.soft(bool(hits), f"{what}: the error was never delivered to the engine")
        later = [cycle for cycle, wr in work.reads if wr.peer == PEERS[1] and hits and cycle > hits[0]]
        env.soft(bool(later), f"{what}: the other schedule issued no RDMA read after the error, so it was not running alongside")
        dut._log.info("%s: error delivered at cycle %s, %d RDMA reads of the other schedule after it", what, hits[:1], len(later))

        # Check that the victim's successor never ran
        copied, _ = region_reads(log, victim_dest, victim_dest + victim_length, run_start)
        env.soft(copied == 0, f"{what}: the successor of the aborted receive read {copied} bytes")
        check_unchanged(env, victim_copy, guard_pattern(victim_length), f"{what}: destination of the aborted run's successor")

        # Check the other schedule's data
        await settle(env, transport)
        check_reduction(env, fmt, other_operand, other_data, other_dest, f"{what}: other schedule reduction")
        seen = env.mem.read(other_plain, plain_length)
        env.soft(seen == plain_data, f"{what}: other schedule plain receive differs")
        dut._log.info("%s: other schedule plain receive %s", what, "correct" if seen == plain_data else "wrong")

        # Rerun the victim without the error
        env.clear_errors()
        post_send(victim_peer, 90, victim_data, REMOTE + remote_run * RUN_STRIDE)
        remote_run += 1
        sends += 1
        rerun = await run_and_wait(env, victim, stash, 80_000)
        env.soft(rerun is not None and rerun.status == D.ST_OK, f"{what}: victim rerun {outcome(rerun)}, expected OK")
        await settle(env, transport)
        if kind == "reduce":
            want = check_reduction(env, fmt, victim_operand, victim_data, victim_dest, f"{what}: victim rerun")
        else:
            want = victim_data
            seen = env.mem.read(victim_dest, victim_length)
            env.soft(seen == victim_data, f"{what}: victim rerun data differs")
            dut._log.info("%s: victim rerun data %s", what, "correct" if seen == victim_data else "wrong")
        env.soft(env.mem.read(victim_copy, victim_length) == want, f"{what}: the successor copy of the rerun differs")
        dut._log.info("%s: victim rerun %s", what, outcome(rerun))

    # Check the counters and that nothing is left at the transport
    aborts = await env.read_counter(D.CNT_ABORTS)
    env.soft(aborts == aborts_before + 2, f"abort counter moved from {aborts_before} to {aborts}, expected 2 more")
    done = await wait_sends(env, victim_peer, sends)
    dut._log.info("%d of %d victim peer sends completed", done, sends)
    env.soft(await xport_idle(env), "STATUS.XPORT_IDLE is clear at the end")
    env.finish(transport_idle=False)


@top_test(cycles=400_000)
async def plain_write_errors(dut):
    """SLVERR and DECERR on B of a plain receive: AXI_WRITE for its schedule only."""
    await receive_errors(dut, "plain", "write")


@top_test(cycles=400_000)
async def reduce_read_errors(dut):
    """SLVERR and DECERR on R of a reduce receive's operand: AXI_READ for its schedule only."""
    await receive_errors(dut, "reduce", "read")


@top_test(cycles=400_000)
async def reduce_write_errors(dut):
    """SLVERR and DECERR on B of a reduce receive's result: AXI_WRITE for its schedule only."""
    await receive_errors(dut, "reduce", "write")


@top_test(cycles=400_000)
async def reduce_transport_errors(dut):
    """An RDMA read of a reduce receive that completes with an error status, with and without its data: TRANSPORT."""
    await receive_errors(dut, "reduce", "transport")


@top_test(cycles=400_000)
async def plain_transport_errors(dut):
    """An RDMA read of a plain receive that completes with an error status, with and without its data: TRANSPORT."""
    await receive_errors(dut, "plain", "transport")


# First error of a run against a run timeout during the drain


@top_test(cycles=300_000)
async def first_error_kept_past_run_timeout(dut):
    """A TRANSPORT or AXI_READ abort whose drain outlasts RUN_TIMEOUT completes with the first error."""
    fmt = D.FMT_FP32
    length = 16 * 1024
    run_timeout = 3000
    env, transport, (peer,) = await setup(dut)
    await env.write_reg(D.REG_RUN_TIMEOUT, run_timeout)
    rng = np.random.default_rng(707)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 75, length))
    handle = await env.load(image)
    stash = {}

    for index, first in enumerate(("transport", "read")):
        remote = REMOTE + index * RUN_STRIDE
        env.clear_errors()
        env.mem.slow_reads.clear()
        if first == "transport":
            transport.faults.add_completion("fail", lambda wr, remote=remote: wr.remote_addr == remote, status=1, data=True)
        else:
            bad = OPERAND + 5 * PIECE + D.BEAT_BYTES
            env.inject_read_error(bad, bad + D.BEAT_BYTES)
            env.mem.set_read_latency(OPERAND + 5 * PIECE, OPERAND + 6 * PIECE, 600)

        # Hold another piece's response well past the run timeout, so the drain outlasts it
        transport.faults.add_completion("delay", lambda wr, remote=remote: wr.remote_addr == remote + 3 * PIECE, cycles=2 * run_timeout)
        post_send(peer, 75, received, remote)
        start_cycle = env.cycle
        cqe = await run_and_wait(env, handle, stash, 40_000)
        elapsed = env.cycle - start_cycle
        env.soft(
            cqe is not None and (cqe.status, cqe.error) == (D.ST_ABORTED, ERROR_CODE[first]),
            f"{first} error first, drain past RUN_TIMEOUT: RUN {outcome(cqe)}, expected ABORTED {error_name(ERROR_CODE[first])}",
        )
        env.soft(elapsed > run_timeout + 256, f"the aborted run ended {elapsed} cycles after it started, before its run timeout could fire")
        dut._log.info("%s error first: RUN %s after %d cycles, RUN_TIMEOUT %d", first, outcome(cqe), elapsed, run_timeout)
        done = await wait_sends(env, peer, index + 1)
        env.soft(done == index + 1, f"{done} of {index + 1} peer sends completed")

    # Rerun without faults inside the run timeout
    env.clear_errors()
    env.mem.slow_reads.clear()
    post_send(peer, 75, received, REMOTE + 2 * RUN_STRIDE)
    cqe = await run_and_wait(env, handle, stash, 40_000)
    env.soft(cqe is not None and cqe.status == D.ST_OK, f"rerun without faults: {outcome(cqe)}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, "rerun after the aborts")
    env.finish(transport_idle=False)


@top_test(cycles=300_000)
async def transport_error_last_piece(dut):
    """The last or only RDMA read of a receive completes with an error status: TRANSPORT."""
    env, transport, (peer,) = await setup(dut)
    await env.write_reg(D.REG_RUN_TIMEOUT, 6000)
    rng = np.random.default_rng(909)
    stash = {}
    remote_run = 0
    shapes = [(kind, length, with_data) for kind in ("reduce", "plain") for length in (1024, 5 * 1024) for with_data in (True, False)]
    for index, (kind, length, with_data) in enumerate(shapes):
        what = f"{kind} receive of {length} bytes, last read failing {'after' if with_data else 'without'} its data"
        operand, received = operands(rng, D.FMT_FP32, length)
        source, dest = OPERAND + index * RUN_STRIDE, RESULT + index * RUN_STRIDE
        env.write_host(source, operand)
        image = ScheduleImage(buffers=[Buffer(source, length), Buffer(dest, length)], root=[0])
        image.add(reduce_vertex(D.FMT_FP32, 1, 200 + index, length) if kind == "reduce" else Vertex(opcode=D.OPC_RECV, buf_b=1, length=length, comm=0, rank=1, tag=200 + index))
        handle = await env.load(image)

        # Fail the read of the last piece, then rerun the same handle without the fault
        remote = REMOTE + remote_run * RUN_STRIDE
        last = (length - 1) // PIECE * PIECE
        transport.faults.add_completion("fail", lambda wr, remote=remote, last=last: wr.remote_addr == remote + last, status=1, data=with_data)
        post_send(peer, 200 + index, received, remote)
        remote_run += 1
        cqe = await run_and_wait(env, handle, stash, 40_000)
        env.soft(
            cqe is not None and (cqe.status, cqe.error) == (D.ST_ABORTED, D.ERR_TRANSPORT),
            f"{what}: RUN {outcome(cqe)}, expected ABORTED TRANSPORT",
        )
        dut._log.info("%s: RUN %s", what, outcome(cqe))
        post_send(peer, 200 + index, received, REMOTE + remote_run * RUN_STRIDE)
        remote_run += 1
        cqe = await run_and_wait(env, handle, stash, 40_000)
        env.soft(cqe is not None and cqe.status == D.ST_OK, f"{what}: rerun {outcome(cqe)}")
        await settle(env, transport)
        if kind == "reduce":
            check_reduction(env, D.FMT_FP32, operand, received, dest, f"{what}: rerun")
        else:
            seen = env.mem.read(dest, length)
            env.soft(seen == received, f"{what}: rerun data differs")
            dut._log.info("%s: rerun data %s", what, "correct" if seen == received else "wrong")
    env.finish(transport_idle=False)


# Abort with responses in reverse piece order, then an immediate rerun


@top_test(cycles=300_000)
async def abort_reverse_pieces_rerun(dut):
    """ABORT of a reduce receive whose responses arrive in reverse piece order, then an immediate rerun."""
    fmt = D.FMT_FP32
    length = 64 * 1024
    pieces = length // PIECE
    beats = length // D.BEAT_BYTES
    env, transport, (peer,) = await setup(dut, busy=0.3, hold=pieces, order=lambda wr: (-piece_of(wr), wr.peer))
    log = PortLog(env)
    rng = np.random.default_rng(33)
    operand, received = operands(rng, fmt, length)
    env.write_host(OPERAND, operand)
    post_send(peer, 70, received, REMOTE)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 70, length))
    handle = await env.load(image)
    stash = {}

    # Start the run and abort it once the last pieces have begun to arrive
    run_cookie = env.next_cookie()
    await post_raw(env, run(handle, run_cookie))
    for _ in range(20_000):
        if len(log.handshakes["s_axis_rxd"]) >= 3 * D.CHUNK_BEATS:
            break
        await ClockCycles(dut.clk, 1)
    at_abort = len(log.handshakes["s_axis_rxd"])
    env.soft(at_abort >= 3 * D.CHUNK_BEATS, f"only {at_abort} receive beats arrived, so the abort could not meet the response stream")
    dut._log.info("ABORT of handle %d after %d of %d receive beats, answered batches %s", handle, at_abort, beats, [[piece_of(wr) for wr in batch] for batch in transport.batches])
    abort_cookie = env.next_cookie()
    await post_raw(env, abort(handle, abort_cookie))
    taken = await wait_cookie(env, abort_cookie, stash, 10_000)
    at_taken = len(log.handshakes["s_axis_rxd"])
    aborted = await wait_cookie(env, run_cookie, stash, 60_000)
    at_end = len(log.handshakes["s_axis_rxd"])
    env.soft(taken is not None and taken.status == D.ST_OK, f"ABORT: {outcome(taken)}")
    env.soft(at_taken < beats, f"the ABORT completed after all {beats} receive beats, so it did not meet the response stream")
    dut._log.info("ABORT completed with %d of %d receive beats accepted", at_taken, beats)
    env.soft(
        aborted is not None and (aborted.status, aborted.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT),
        f"RUN after the ABORT: {outcome(aborted)}, expected ABORTED HOST_ABORT",
    )
    order = [piece_of(wr) for batch in transport.batches for wr in batch]
    env.soft(any(first > second for first, second in zip(order, order[1:])), f"the responses were not reversed: {order[:8]}")
    dut._log.info("RUN %s with %d receive beats accepted by then", outcome(aborted), at_end)

    # Rerun at once with a new operand and new received data
    operand2, received2 = operands(rng, fmt, length)
    env.write_host(OPERAND, operand2)
    post_send(peer, 70, received2, REMOTE + RUN_STRIDE)
    batches_before = len(transport.batches)
    rerun = await run_and_wait(env, handle, stash, 100_000)
    env.soft(rerun is not None and rerun.status == D.ST_OK, f"immediate rerun: {outcome(rerun)}")
    await settle(env, transport)
    check_reduction(env, fmt, operand2, received2, RESULT, "immediate rerun after the abort")
    check_unchanged(env, OPERAND, operand2, "operand")
    rerun_order = [piece_of(wr) for batch in transport.batches[batches_before:] for wr in batch]
    reversed_pairs = sum(1 for first, second in zip(rerun_order, rerun_order[1:]) if first > second)
    env.soft(reversed_pairs > 0, f"the rerun's responses were not reversed: {rerun_order[:8]}")
    done = await wait_sends(env, peer, 2)
    env.soft(done == 2, f"{done} of 2 peer sends completed")
    env.finish(transport_idle=False)


# DR-06: abort and immediate rerun while another schedule walks a long successor span


@top_test(cycles=600_000)
async def dr06_abort_rerun_during_long_walk(dut):
    """ABORT of a copy chain whose completion waits behind another schedule's 4,096-successor walk, then a rerun."""
    fan = 4096
    step = 1024
    env = await start(dut, read_latency=64, write_latency=32)
    log = PortLog(env)
    rng = np.random.default_rng(606)

    # Load the walker, two root NOPs that share 4,096 NOP successors
    walker = ScheduleImage(vertices=[Vertex() for _ in range(fan + 2)], root=[0, 1])
    walker.vertices[0].succ = list(range(2, fan + 2))
    walker.vertices[1].succ = list(range(2, fan + 2))
    walker_handle = await env.load(walker, limit=200_000)

    # Load the victim, four chained copies through slow memory
    areas = [Buffer(SLOW_AREA + index * 0x1_0000, step) for index in range(5)]
    victim = copy_chain([(areas[index], 0, areas[index + 1], 0, step) for index in range(4)])
    victim_handle = await env.load(victim)
    env.mem.set_read_latency(SLOW_AREA, SLOW_AREA + 0x10_0000, 600)
    first = rng.integers(0, 256, step, dtype=np.uint8).tobytes()
    env.write_host(areas[0].addr, first)
    for area in areas[1:]:
        env.write_host(area.addr, bytes(step))
    aborts_before = await env.read_counter(D.CNT_ABORTS)
    finished_before = await env.read_counter(D.CNT_RUNS_FINISHED)
    stash = {}

    # Start the victim, then the walker once the first copy has read its source
    victim_cookie = env.next_cookie()
    await post_raw(env, run(victim_handle, victim_cookie))
    for _ in range(5000):
        if region_reads(log, areas[0].addr, areas[0].addr + step, 0)[1] is not None:
            break
        await ClockCycles(dut.clk, 1)
    walker_cookie = env.next_cookie()
    walker_start = env.cycle
    await post_raw(env, run(walker_handle, walker_cookie))

    # Abort the victim once the first copy's write has its response
    acked = None
    for _ in range(5000):
        acked = region_acked(log, areas[1].addr, areas[1].addr + step, 0)
        if acked is not None:
            break
        await ClockCycles(dut.clk, 1)
    await ClockCycles(dut.clk, 16)
    second_started = region_reads(log, areas[1].addr, areas[1].addr + step, 0)[1]
    walker_done = completed(log, walker_cookie)
    env.soft(acked is not None, "the first copy's write never got its response")
    env.soft(
        second_started is None and not walker_done,
        f"at the ABORT the second copy had started at cycle {second_started} or the walker had ended ({walker_done}), "
        "so the first copy's completion was not waiting behind the walk",
    )
    dut._log.info("ABORT of handle %d at cycle %d, first copy acknowledged at cycle %s, walker started at cycle %d", victim_handle, env.cycle, acked, walker_start)
    abort_cookie = env.next_cookie()
    await post_raw(env, abort(victim_handle, abort_cookie))
    taken = await wait_cookie(env, abort_cookie, stash, 20_000)
    aborted = await wait_cookie(env, victim_cookie, stash, 60_000)
    env.soft(taken is not None and taken.status == D.ST_OK, f"ABORT: {outcome(taken)}")
    env.soft(
        aborted is not None and (aborted.status, aborted.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT),
        f"victim RUN after the ABORT: {outcome(aborted)}, expected ABORTED HOST_ABORT",
    )

    # Rerun at once with a new source
    second = rng.integers(0, 256, step, dtype=np.uint8).tobytes()
    env.write_host(areas[0].addr, second)
    rerun_start = env.cycle
    walker_running = not completed(log, walker_cookie)
    rerun_cookie = env.next_cookie()
    await post_raw(env, run(victim_handle, rerun_cookie))
    dut._log.info("victim RUN %s at cycle %d, rerun posted with the walker %s", outcome(aborted), rerun_start, "still running" if walker_running else "done")
    env.soft(walker_running, "the walker had finished before the rerun, so the rerun did not meet the walk")
    rerun = await wait_cookie(env, rerun_cookie, stash, 200_000)
    walked = await wait_cookie(env, walker_cookie, stash, 200_000)
    env.soft(rerun is not None and rerun.status == D.ST_OK, f"victim rerun: {outcome(rerun)}")
    env.soft(walked is not None and walked.status == D.ST_OK, f"walker RUN: {outcome(walked)}")

    # Check every copy of the rerun ran once, after the write before it was acknowledged
    for index, area in enumerate(areas[1:], start=1):
        seen = env.mem.read(area.addr, step)
        env.soft(seen == second, f"area {index} after the rerun does not hold the new source")
    for index in range(4):
        source = areas[index]
        read_bytes, read_start = region_reads(log, source.addr, source.addr + step, rerun_start)
        env.soft(read_bytes == step, f"copy {index} of the rerun read {read_bytes} bytes of its source, expected {step}")
        if index:
            before = region_acked(log, source.addr, source.addr + step, rerun_start)
            env.soft(
                before is not None and read_start is not None and before < read_start,
                f"copy {index} of the rerun read at cycle {read_start}, before copy {index - 1} was acknowledged at cycle {before}",
            )
    aborts = await env.read_counter(D.CNT_ABORTS)
    finished = await env.read_counter(D.CNT_RUNS_FINISHED)
    env.soft(aborts == aborts_before + 1, f"abort counter moved from {aborts_before} to {aborts}, expected 1 more")
    env.soft(finished == finished_before + 2, f"runs-finished counter moved from {finished_before} to {finished}, expected 2 more")
    dut._log.info("rerun %s, walker %s", outcome(rerun), outcome(walked))
    env.finish()


# Errors charged to a schedule after its run has ended

# Long enough that a held completion is never due until it is released
HELD = 10_000_000
LATE_STATUS = 1


class LateControlErrors:
    """Completion faults: the chosen control messages go out, their completions wait, then fail.

    It watches the transport to learn which message each SEND_INLINE work
    request carried, and passes every other completion to the fault plan.
    """

    def __init__(self, transport, kinds, tags):
        self.transport = transport
        self.plan = transport.faults
        self.kinds = kinds
        self.tags = tags
        self.armed = False
        self.held = {}
        self.message = None
        transport.watch(self)
        transport.faults = self

    def inbound(self, src, message):
        pass

    def outbound(self, peer, message, wr=None):
        self.message = message

    def read_request(self, wr):
        pass

    def read_completed(self, tag, status):
        pass

    def completion(self, wr):
        message = self.message
        if self.armed and wr.opcode == D.WR_SEND_INLINE and message is not None and message.kind in self.kinds and message.tag in self.tags:
            self.held[wr.tag] = (self.transport.cycle, message)
            return HELD, LATE_STATUS, True
        return self.plan.completion(wr)

    def outstanding(self):
        return [tag for tag in self.held if tag in self.transport.ledger.outstanding]

    def release(self):
        """Make every held completion due now."""
        queue = self.transport.completions
        for index, (due, sequence, cpl) in enumerate(queue):
            if cpl.tag in self.held and due >= HELD:
                queue[index] = (self.transport.cycle, sequence, cpl)
        heapq.heapify(queue)


def stray_completion(env):
    """The entry waiting at the CQ head, or None."""
    slot = env.cq_head
    cqe = Completion.decode(env.mem.read(CQ_BASE + slot * CQE_BYTES, CQE_BYTES), slot)
    return cqe if cqe.phase == env.cq_phase else None


def exchange(bench, label, send_tag, recv_tag, engine_offset, peer_offset, send_data):
    """Post the peer side of one SEND and one RECV of the engine, and expect their data."""
    bench.peer_recv(f"{label}-R", send_tag, 4096, offset=peer_offset)
    bench.expect_peer_recv(peer_offset, 4096, send_data)
    bench.env.write_host(RECV_BASE + engine_offset, bytes([BACKGROUND]) * (4096 + 256))
    _, data = bench.peer_send(f"{label}-S", recv_tag, 3500, data_seed=label, offset=peer_offset)
    bench.expect_engine_recv(engine_offset, 4096, data)


@top_test(cycles=200_000)
async def late_errors_after_run_end(dut):
    """Failing completions of a finished run's FIN and FIN_ACK are dropped, once before and once after WR_TIMEOUT.

    A SEND completes when its FIN arrives and a RECV when its FIN_ACK arrives,
    so the run ends while the completions of the engine's own FIN_ACK and FIN
    work requests are still held by the transport. They are then returned
    with a transport error while another schedule runs. An error charged to
    a schedule that is not running is dropped, so neither schedule aborts,
    and the next run of the first one completes with correct data.
    """
    bench = ProtocolBench(dut, "late_errors_after_run_end")
    await bench.start()
    env = bench.env
    late = LateControlErrors(bench.transport, (FIN, FIN_ACK), (1, 2))

    # Load two schedules, each one SEND and one RECV
    send_a, op_a, data_a = bench.engine_send(tag=1, length=3000, offset=0x100, data_seed="late-a")
    send_b, op_b, data_b = bench.engine_send(tag=3, length=2000, offset=0x2000, data_seed="late-b")
    handle_a = await bench.load([send_a, bench.engine_recv(tag=2, length=4096, offset=0)], [op_a])
    handle_b = await bench.load([send_b, bench.engine_recv(tag=4, length=4096, offset=0x4000)], [op_b])
    peer_offset = 0

    for timeout in (0, 4000):
        await env.write_reg(D.REG_WR_TIMEOUT, timeout)
        what = f"WR_TIMEOUT {timeout}"

        # Run A with the completions of its FIN_ACK and FIN held
        late.held.clear()
        late.armed = True
        exchange(bench, f"A{timeout}", 1, 2, 0, peer_offset, data_a)
        await bench.run_ok(handle_a)
        late.armed = False
        env.soft(
            len(late.held) == 2 and len(late.outstanding()) == 2,
            f"{what}: {len(late.held)} FIN or FIN_ACK completions held and {len(late.outstanding())} outstanding at the end of run A, expected 2 of each",
        )
        dut._log.info("%s: run A ended at cycle %d with completions of tags %s held", what, env.cycle, sorted(late.held))

        # Let the work request timeout pass while no run of A is going
        if timeout and late.held:
            last = max(cycle for cycle, _ in late.held.values())
            await ClockCycles(dut.clk, max(1, last + timeout + 512 + 100 - bench.transport.cycle))
            timeouts = await bench.counter(D.CNT_WR_TIMEOUTS)
            env.soft(timeouts == 2, f"{what}: counter 6 is {timeouts}, so the held work requests did not both time out")
            dut._log.info("%s: %d cycles after the last held request, counter 6 is %d", what, bench.transport.cycle - last, timeouts)

        # Return the held completions as transport errors while B runs
        peer_offset += 0x2000
        exchange(bench, f"B{timeout}", 3, 4, 0x4000, peer_offset, data_b)
        cookie_b = await bench.start_run(handle_b)
        late.release()
        await bench.wait_runs({cookie_b: (D.ST_OK, 0)})
        await bench.settle()
        env.soft(not late.outstanding(), f"{what}: tags {late.outstanding()} still outstanding after their completions")
        stray = stray_completion(env)
        env.soft(stray is None, f"{what}: completion entry {stray} written for a late error")
        bench.check_data()
        peer_offset += 0x2000

    # Rerun A without faults
    exchange(bench, "A-rerun", 1, 2, 0, peer_offset, data_a)
    await bench.run_ok(handle_a)
    await bench.settle()
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 0, f"abort counter is {aborts} after late errors only, expected 0")
    stray = stray_completion(env)
    env.soft(stray is None, f"completion entry {stray} written for a late error")
    dut._log.info("late errors dropped: abort counter %d, rerun of A correct", aborts)
    await bench.finish()
