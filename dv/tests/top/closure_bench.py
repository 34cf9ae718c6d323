"""Dispatcher, abort, wildcard, ordered store and transport error closure cases."""

import json
import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from host_bench import PortLog, expect_bytes, wait_cq_settled
from mdo_clock import ClockCycles, sample_edges
from mdo_defs import D, error_name, status_name
from mdo_env import CLOCK_NS, DATA_BASE, SQ_BASE, start, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import SQE_BYTES, abort, run
from model.index import (
    ENVELOPE_BITS,
    MATCHED_BITS,
    PEER_BITS,
    SBOX,
    SET_HASHES,
    STARTED_BITS,
    STASH,
    WAYS,
    HashIndex,
    envelope_key,
    matched_key,
    peer_key,
    set_numbers,
    started_key,
)
from mdo_transport import PeerEndpoint
from model.memory import SparseBytes
from model.protocol import (
    ACK,
    FIN,
    FIN_ACK,
    RCV_CANCEL,
    RCV_RDY,
    SND_RDY,
    UNMATCHED,
    Communicator,
    FaultPlan,
    Message,
    PeerRank,
    RecvOp,
    SendOp,
    WorkRequest,
)
from errors_bench import LateControlErrors, exchange, stray_completion
from protocol_bench import (
    AREA_BYTES,
    BACKGROUND,
    ENGINE,
    PEER_INCARNATION,
    PEER_RECV_BASE,
    PEER_SEND_BASE,
    RECV_BASE,
    SEND_BASE,
    ProtocolBench,
    pattern,
)


def _int(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def outcome(cqe):
    return "no completion" if cqe is None else f"{status_name(cqe.status)} {error_name(cqe.error)}"


async def post_commands(env, *commands):
    """Write submission entries outside the model and ring one doorbell; return the doorbell cycle."""
    for command in commands:
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
    await env.doorbell()
    return env.cycle


async def take(env, cookies, what, limit=60_000):
    """Completions of `cookies`, in any order, by cookie."""
    seen = {}
    while len(seen) < len(cookies):
        try:
            cqe = await env.next_completion(limit)
        except AssertionError:
            missing = [hex(cookie) for cookie in cookies if cookie not in seen]
            raise AssertionError(f"{what}: no completion for cookies {missing} within {limit} cycles") from None
        await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
        if cqe.cookie not in cookies or cqe.cookie in seen:
            raise AssertionError(f"{what}: unexpected completion {cqe}")
        seen[cqe.cookie] = cqe
        env.log.info("%s: %s", what, cqe)
    return seen


class StreamLog:
    """Work requests and control messages accepted from the engine, with their cycles."""

    def __init__(self, dut):
        self.dut = dut
        self.requests = []
        self.messages = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        wake = [RisingEdge(dut.m_axis_wr_tvalid), RisingEdge(dut.m_axis_ctl_tvalid)]
        await sample_edges(dut.clk, CLOCK_NS * 1000, self._sample, wake)

    def _sample(self):
        """Record this cycle's handshakes; True while a valid is high."""
        dut = self.dut
        request = _int(dut.m_axis_wr_tvalid)
        message = _int(dut.m_axis_ctl_tvalid)
        if _int(dut.rst_n):
            cycle = int(get_sim_time("ns")) // CLOCK_NS
            if request and _int(dut.m_axis_wr_tready):
                self.requests.append((cycle, WorkRequest.decode(_int(dut.m_axis_wr_tdata))))
            if message and _int(dut.m_axis_ctl_tready):
                self.messages.append((cycle, Message.decode(_int(dut.m_axis_ctl_tdata))))
        return request or message

    def requests_between(self, low, high):
        return [(cycle, wr) for cycle, wr in self.requests if low <= cycle < high]

    def messages_between(self, low, high):
        return [(cycle, message) for cycle, message in self.messages if low <= cycle < high]


# T-02: appends into a ready queue that is being popped

FAN = 64
COPY_BYTES = 256


def fan_image(source, middle, out):
    """Root NOPs that release NOPs and copies of the same class, joined by copies of in-degree 3.

    Vertex A(i) releases B(2i), B(2i + 1) and C(i). C(i) copies the source to
    the middle area, and D(i) copies the middle area onwards once C(i), B(2i)
    and B(2i + 1) have completed. A NOP dispatched twice releases its D early,
    so D reads the middle area before C has written it.
    """
    image = ScheduleImage(buffers=[source, middle, out])
    first_a = 0
    first_b = FAN
    first_c = 3 * FAN
    first_d = 4 * FAN
    for index in range(FAN):
        image.add(Vertex())
    for index in range(2 * FAN):
        image.add(Vertex())
    for index in range(FAN):
        image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=index * COPY_BYTES, buf_b=1, off_b=index * COPY_BYTES, length=COPY_BYTES))
    for index in range(FAN):
        image.add(Vertex(opcode=D.OPC_COPY, buf_a=1, off_a=index * COPY_BYTES, buf_b=2, off_b=index * COPY_BYTES, length=COPY_BYTES))
    for index in range(FAN):
        image.vertices[first_a + index].succ = [first_b + 2 * index, first_b + 2 * index + 1, first_c + index]
        image.vertices[first_c + index].succ = [first_d + index]
    for index in range(2 * FAN):
        image.vertices[first_b + index].succ = [first_d + index // 2]
    image.root = list(range(first_a, first_a + FAN))
    return image


def bytes_read(env, low, high, since):
    return sum(beats * D.BEAT_BYTES for _, _, addr, beats in env.mem.read_log[since:] if low <= addr < high)


def bytes_written(env, low, high, since):
    return sum(beats * D.BEAT_BYTES for _, _, addr, beats in env.mem.write_log[since:] if low <= addr < high)


def check_copies_once(env, areas, since, what):
    """Every copy of the fan image read its source and wrote its destination exactly once."""
    wrong = []
    for name, (source, dest) in areas.items():
        for index in range(FAN):
            low = source.addr + index * COPY_BYTES
            read = bytes_read(env, low, low + COPY_BYTES, since[0])
            low = dest.addr + index * COPY_BYTES
            written = bytes_written(env, low, low + COPY_BYTES, since[1])
            if (read, written) != (COPY_BYTES, COPY_BYTES):
                wrong.append(f"{name}{index} read {read} and wrote {written} bytes")
    env.soft(not wrong, f"{what}: copies not run exactly once: {wrong[:6]}")
    return not wrong


@top_test(cycles=200_000)
async def ready_queue_append_while_popped(dut):
    """Fan-out of NOPs and copies in one LOCAL queue: appends land while the queue is popped back to back."""
    env = await start(dut, read_latency=16, write_latency=8)
    rand = random.Random("ready_queue_append_while_popped")
    handles = []
    areas = []
    for index in range(2):
        base = DATA_BASE + index * 0x10_0000
        source = Buffer(base, FAN * COPY_BYTES)
        middle = Buffer(base + 0x4_0000, FAN * COPY_BYTES)
        out = Buffer(base + 0x8_0000, FAN * COPY_BYTES)
        env.write_host(middle.addr, bytes(middle.size))
        env.write_host(out.addr, bytes(out.size))
        handles.append(await env.load(fan_image(source, middle, out)))
        areas.append({"C": (source, middle), "D": (middle, out)})
    dut._log.info("loaded handles %s, %d vertices each", handles, 5 * FAN)

    # Run one schedule alone, twice with new data
    for attempt in range(2):
        source, middle = areas[0]["C"]
        _, out = areas[0]["D"]
        env.write_host(source.addr, bytes(rand.getrandbits(8) for _ in range(source.size)))
        since = (len(env.mem.read_log), len(env.mem.write_log))
        start_cycle = env.cycle
        cqe = await env.run(handles[0])
        env.soft(cqe.status == D.ST_OK, f"run {attempt}: {cqe}")
        dut._log.info("run %d of handle %d: %s after %d cycles", attempt, handles[0], outcome(cqe), env.cycle - start_cycle)
        await expect_bytes(env, middle.addr, middle.size, f"run {attempt} middle area")
        await expect_bytes(env, out.addr, out.size, f"run {attempt} output area")
        check_copies_once(env, areas[0], since, f"run {attempt}")

    # Run both schedules at once
    for area in areas:
        source, _ = area["C"]
        env.write_host(source.addr, bytes(rand.getrandbits(8) for _ in range(source.size)))
    since = (len(env.mem.read_log), len(env.mem.write_log))
    await env.submit(*[run(handle, env.next_cookie()) for handle in handles])
    seen = await env.collect(2)
    dut._log.info("two schedules at once: %s", [outcome(cqe) for cqe in seen])
    for index, area in enumerate(areas):
        source, middle = area["C"]
        _, out = area["D"]
        await expect_bytes(env, middle.addr, middle.size, f"schedule {index} middle area")
        await expect_bytes(env, out.addr, out.size, f"schedule {index} output area")
        check_copies_once(env, area, since, f"schedule {index} beside the other")

    # Check the run counters against the model
    await wait_cq_settled(env)
    for index in (D.CNT_COMMANDS, D.CNT_COMPLETIONS, D.CNT_RUNS_FINISHED, D.CNT_ABORTS):
        seen = await env.read_counter(index)
        env.soft(seen == env.model.counter(index), f"counter {index} is {seen}, model {env.model.counter(index)}")
    env.finish()


# T-05: ABORT around the pick of the last ready vertices, with a RUN right behind it

SWEEP_TAG = 40
SWEEP_PEER = 11
REMOTE_AREA = PEER_RECV_BASE + 0x40_0000
HEAD_SOURCE, PUT_SOURCE, SEND_SOURCE, TAIL_SOURCE = 0, 0x1000, 0x2000, 0x3000
HEAD_DEST, TAIL_DEST = 0, 0x1000
HEAD_BYTES, PUT_BYTES, SEND_BYTES, TAIL_BYTES = 256, 1024, 1024, 512


def last_pick_image():
    """A copy that releases a PUT, a SEND and a copy, one per class queue."""
    image = ScheduleImage(
        buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES), Buffer(REMOTE_AREA, 0x1_0000, remote=True)],
        root=[0],
    )
    image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=HEAD_SOURCE, buf_b=1, off_b=HEAD_DEST, length=HEAD_BYTES))
    image.add(Vertex(opcode=D.OPC_PUT, buf_a=0, off_a=PUT_SOURCE, buf_b=2, off_b=0, length=PUT_BYTES, comm=0, rank=1))
    image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=SEND_SOURCE, length=SEND_BYTES, comm=0, rank=1, tag=SWEEP_TAG))
    image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=TAIL_SOURCE, buf_b=1, off_b=TAIL_DEST, length=TAIL_BYTES))
    image.vertices[0].succ = [1, 2, 3]
    return image


class LastPick:
    """The sweep schedule on a protocol bench, with logs of everything it posts."""

    def __init__(self, dut):
        self.dut = dut
        self.bench = ProtocolBench(dut, "abort_sweep_last_pick", busy=0.0, peer_busy=0.0, aborts=True)
        self.received = 0

    async def start(self):
        bench = self.bench
        await bench.start()
        self.env = bench.env
        self.log = PortLog(self.env)
        self.streams = StreamLog(self.dut)
        self.handle = await self.env.load(last_pick_image())
        self.rand = random.Random("abort_sweep_last_pick")

    def own(self, addr):
        return SEND_BASE <= addr < SEND_BASE + AREA_BYTES or RECV_BASE <= addr < RECV_BASE + AREA_BYTES

    async def prepare(self):
        """Write new source data and keep receives posted at the peer for the SEND; return the data."""
        env, bench = self.env, self.bench
        data = {}
        for name, offset, length in (("head", HEAD_SOURCE, HEAD_BYTES), ("put", PUT_SOURCE, PUT_BYTES), ("send", SEND_SOURCE, SEND_BYTES), ("tail", TAIL_SOURCE, TAIL_BYTES)):
            data[name] = bytes(self.rand.getrandbits(8) for _ in range(length))
            env.write_host(SEND_BASE + offset, data[name])

        # Keep two receives posted at the peer, because the RUN and the RUN behind the ABORT can both send
        posted = [entry for entry in bench.rank.engine.recvs.values() if entry.state == "posted"]
        for _ in range(len(posted), 2):
            bench.peer_recv(f"R{self.received}", SWEEP_TAG, SEND_BYTES, offset=self.received * 0x800)
            self.received += 1
        if len(posted) < 2:
            await bench.wait_for(lambda: not any(key[2] == RCV_RDY for key in bench.rank.engine.owed), "RCV_RDY of the peer receives sent")
            await ClockCycles(self.dut.clk, 200)
        bench.board.expected_sends = [SendOp(0, 1, SWEEP_TAG, SEND_BYTES, SEND_BASE + SEND_SOURCE)] * 3
        return data

    def posts(self, low, high):
        """What the schedule put on the ports in [low, high): work requests, messages, m_axi reads and writes of its buffers."""
        found = [f"work request {wr.opcode} tag {wr.tag} at {cycle}" for cycle, wr in self.streams.requests_between(low, high)]
        found += [f"{message} at {cycle}" for cycle, message in self.streams.messages_between(low, high)]
        found += [f"m_axi write {addr:#x} at {cycle}" for cycle, _, addr, _ in self.log.writes if low <= cycle < high and self.own(addr)]
        found += [f"m_axi read {addr:#x} at {cycle}" for cycle, _, addr, _ in self.log.reads if low <= cycle < high and self.own(addr)]
        return found

    def head_read_after(self, cycle):
        reads = [start for start, _, addr, _ in self.log.reads if start >= cycle and addr == SEND_BASE + HEAD_SOURCE]
        return reads[0] if reads else None

    def run_posts(self, low, high):
        """Cycles of the posts of the released vertices in [low, high): PUT, SND_RDY and the tail copy's reads."""
        puts = [cycle for cycle, wr in self.streams.requests_between(low, high) if wr.opcode == D.WR_RDMA_WRITE]
        announces = [cycle for cycle, message in self.streams.messages_between(low, high) if message.kind == SND_RDY]
        tails = [cycle for cycle, _, addr, _ in self.log.reads if low <= cycle < high and addr == SEND_BASE + TAIL_SOURCE]
        return puts, announces, tails

    def head_acked(self, low, high):
        acked = [cycle for cycle, addr, resp in self.log.responses if low <= cycle < high and addr == RECV_BASE + HEAD_DEST and resp == 0]
        return acked[0] if acked else None

    def check_run(self, low, high, data, what):
        """A finished run posted each released vertex once, after the head copy, and moved the right data."""
        env = self.env
        puts, announces, tails = self.run_posts(low, high)
        acked = self.head_acked(low, high)
        env.soft(
            (len(puts), len(announces), len(tails)) == (1, 1, 1),
            f"{what}: {len(puts)} PUTs, {len(announces)} SND_RDYs and {len(tails)} tail copy reads, expected one each",
        )
        first = min(puts + announces + tails, default=None)
        env.soft(acked is not None and first is not None and acked < first, f"{what}: released vertices posted from cycle {first}, head copy acknowledged at {acked}")
        env.soft(env.mem.read(RECV_BASE + HEAD_DEST, HEAD_BYTES) == data["head"], f"{what}: head copy destination differs")
        env.soft(env.mem.read(RECV_BASE + TAIL_DEST, TAIL_BYTES) == data["tail"], f"{what}: tail copy destination differs")
        env.soft(self.bench.rank.memory.read(REMOTE_AREA, PUT_BYTES) == data["put"], f"{what}: PUT destination at the peer differs")

    async def calibrate(self):
        """Cycles from a RUN doorbell to the first and last post of the released vertices, and from an ABORT doorbell to its completion write."""
        env = self.env
        data = await self.prepare()
        cookie = env.next_cookie()
        rung = await post_commands(env, run(self.handle, cookie))
        cqe = (await take(env, {cookie}, "calibration run"))[cookie]
        env.soft(cqe.status == D.ST_OK, f"calibration run: {outcome(cqe)}")
        self.check_run(rung, env.cycle, data, "calibration run")
        puts, announces, tails = self.run_posts(rung, env.cycle)
        posts = [cycle - rung for cycle in puts + announces + tails]
        cookie = env.next_cookie()
        rung = await post_commands(env, abort(self.handle, cookie))
        cqe = (await take(env, {cookie}, "ABORT of the idle handle"))[cookie]
        env.soft(cqe.status == D.ST_OK, f"ABORT of the idle handle: {outcome(cqe)}")
        written = self.log.cq_writes(rung)
        abort_latency = written[0][0] - rung
        self.dut._log.info("posts of the released vertices %s cycles after the RUN doorbell, ABORT completion written %d cycles after its doorbell", posts, abort_latency)
        return min(posts), max(posts), abort_latency

    async def attempt(self, delay):
        """RUN, then ABORT and RUN in one doorbell `delay` cycles later; return the outcomes."""
        env, bench = self.env, self.bench
        data = await self.prepare()
        first, stop, second = env.next_cookie(), env.next_cookie(), env.next_cookie()
        rung = await post_commands(env, run(self.handle, first))
        await ClockCycles(self.dut.clk, delay)
        await post_commands(env, abort(self.handle, stop), run(self.handle, second))
        seen = await take(env, {first, stop, second}, f"delay {delay}")
        await ClockCycles(self.dut.clk, 300)
        what = f"delay {delay}"
        env.soft(seen[stop].status == D.ST_OK, f"{what}: ABORT {outcome(seen[stop])}")
        ran = seen[first]
        rerun = seen[second]
        env.soft(
            (ran.status, ran.error) in ((D.ST_OK, 0), (D.ST_ABORTED, D.ERR_HOST_ABORT)),
            f"{what}: RUN {outcome(ran)}, expected OK or ABORTED HOST_ABORT",
        )
        allowed = {(D.ST_OK, 0)} if ran.status == D.ST_OK else {(D.ST_OK, 0), (D.ST_BUSY, 0)}
        env.soft((rerun.status, rerun.error) in allowed, f"{what}: RUN behind the ABORT {outcome(rerun)} after a RUN {outcome(ran)}")

        # Run once more if the RUN behind the ABORT was refused
        follow = None
        if rerun.status == D.ST_BUSY:
            follow_data = await self.prepare()
            cookie = env.next_cookie()
            ring = await post_commands(env, run(self.handle, cookie))
            follow = (await take(env, {cookie}, f"{what}, further RUN"))[cookie]
            env.soft(follow.status == D.ST_OK, f"{what}: RUN after the refused one {outcome(follow)}")
            await ClockCycles(self.dut.clk, 300)
            self.check_run(ring, env.cycle, follow_data, f"{what}, further RUN")
        else:
            ring = None

        # Check that nothing of the aborted run was posted after its completion was written
        released = None
        if ran.status == D.ST_ABORTED:
            written = (await self.log.cq_response_of(first))[0]
            released = sum(len(cycles) for cycles in self.run_posts(rung, written))
            if rerun.status == D.ST_OK:
                quiet_end = self.head_read_after(written)
                env.soft(quiet_end is not None, f"{what}: the RUN behind the ABORT completed OK without reading its head copy's source")
                quiet_end = quiet_end or env.cycle
                self.check_run(quiet_end, ring or env.cycle, data, f"{what}, RUN behind the ABORT")
            else:
                quiet_end = ring
            late = self.posts(written, quiet_end)
            env.soft(not late, f"{what}: posted after the ABORTED completion was written at cycle {written}: {late[:4]}")
        else:
            heads = [start for start, _, addr, _ in self.log.reads if start >= rung and addr == SEND_BASE + HEAD_SOURCE]
            env.soft(len(heads) == 2, f"{what}: {len(heads)} reads of the head copy's source for two finished runs")
            if len(heads) == 2:
                self.check_run(rung, heads[1], data, f"{what}, RUN before the ABORT")
                self.check_run(heads[1], env.cycle, data, f"{what}, RUN behind the ABORT")
        follow_name = "" if follow is None else f", further RUN {outcome(follow)}"
        posted_name = "" if released is None else f", {released} of 3 released vertices posted before the abort"
        self.dut._log.info("%s: RUN %s, ABORT %s, RUN behind it %s%s%s", what, outcome(ran), outcome(seen[stop]), outcome(rerun), follow_name, posted_name)
        return status_name(ran.status), status_name(rerun.status), released


@top_test(cycles=400_000)
async def abort_sweep_last_pick(dut):
    """ABORT in each cycle around the pick of a schedule's last ready vertices, with a RUN of the handle in the same doorbell."""
    case = LastPick(dut)
    await case.start()
    env = case.env
    first, last, abort_latency = await case.calibrate()

    # Land the ABORT in every cycle around the picks
    low = max(1, first - abort_latency - 12)
    high = max(low + 1, last - abort_latency + 4)
    outcomes = {}
    for delay in range(low, high):
        outcomes[delay] = await case.attempt(delay)
    dut._log.info("ABORT delay and (RUN, RUN behind it, released vertices posted by the aborted run): %s", sorted(outcomes.items()))
    kinds = {ran for ran, _, _ in outcomes.values()}
    env.soft("ABORTED" in kinds, f"no ABORT in the window {low} to {high} won against the run: {sorted(kinds)}")
    posted = sorted({released for _, _, released in outcomes.values() if released is not None})
    env.soft(posted[:1] == [0] and posted[-1:] != [0], f"aborted runs posted {posted} of the released vertices, so the sweep did not cross their picks")

    # Check counters, protocol and peer
    await wait_cq_settled(env)
    aborts = await env.read_counter(D.CNT_ABORTS)
    aborted = sum(1 for ran, _, _ in outcomes.values() if ran == "ABORTED")
    env.soft(aborts == aborted, f"counter 3 is {aborts}, expected {aborted}")

    # Count announcements of finished runs only, because an aborted run's depend on where the ABORT landed
    case.bench.board.expected_sends = []
    await case.bench.finish(stale=None)


# Copies of an ANY_SOURCE receive waiting for control credit when the receive starts

WILD_TAG = 7


async def copies_queued_at_start(dut, name, starter_got_copy):
    """One control credit, held by the first copy; a SND_RDY then starts the receive while the other copies wait."""
    faults = FaultPlan().add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=2, cycles=2500)
    bench = ProtocolBench(dut, name, busy=0.0, peer_busy=0.0, ctl_credits=1, faults=faults, peers=3)
    await bench.start()
    env = bench.env
    handle = await bench.load([bench.engine_recv(tag=WILD_TAG, length=2048, offset=0, any_source=True)], [])
    cookie = await bench.start_run(handle)

    # Wait for the first copy, whose completion holds the only credit
    await bench.wait_for(lambda: bench.outbound(RCV_RDY), "first RCV_RDY copy")
    await ClockCycles(bench.clock, 200)
    copies = [(peer, message) for direction, peer, message in bench.board.log if direction == "out" and message.kind == RCV_RDY]
    env.soft(len(copies) == 1, f"{len(copies)} copies left on one control credit before the start, expected 1")
    first_peer = copies[0][0]
    others = [peer for peer in bench.members[1:] if peer != first_peer]
    starter = first_peer if starter_got_copy else others[0]
    starter_rank = bench.members.index(starter)
    dut._log.info("%s: first copy went to peer %d, the SND_RDY of peer %d starts the receive", name, first_peer, starter)

    # Start the receive from the starter's SND_RDY while the credit is still held
    if starter_got_copy:
        await bench.wait_for(lambda: bench.ranks[starter_rank].engine.counters[UNMATCHED] >= 1, "copy dropped at its peer")
    _, data = bench.peer_send("S", tag=WILD_TAG, length=1500, data_seed=name, rank=starter_rank)
    await bench.wait_for(lambda: bench.board.reads, "RDMA read of the receive")
    sent = [str(message) for direction, _, message in bench.board.log if direction == "out"]
    env.soft(len(sent) == 1, f"the receive started after the credit came back (engine sent {sent}), so the case was not built")

    # Check which copies and cancels left
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=60_000)
    await bench.settle(limit=60_000)
    out = [(peer, message) for direction, peer, message in bench.board.log if direction == "out"]
    ready_peers = sorted(peer for peer, message in out if message.kind == RCV_RDY)
    cancel_peers = sorted(peer for peer, message in out if message.kind == RCV_CANCEL)
    fin_peers = sorted(peer for peer, message in out if message.kind == FIN)
    want_cancels = [] if starter_got_copy else [first_peer]
    dut._log.info("%s: RCV_RDY to %s, RCV_CANCEL to %s, FIN to %s", name, ready_peers, cancel_peers, fin_peers)
    env.soft(ready_peers == [first_peer], f"RCV_RDY copies left for peers {ready_peers}, expected only the one that left before the start ({first_peer})")
    env.soft(cancel_peers == want_cancels, f"RCV_CANCEL sent to peers {cancel_peers}, expected {want_cancels}")
    env.soft(fin_peers == [starter], f"FIN sent to peers {fin_peers}, expected {[starter]}")
    bench.expect_engine_recv(0, 2048, data)
    await bench.finish()


@top_test(cycles=200_000)
async def wildcard_copies_queued_start_by_other(dut):
    """The receive is started by a rank whose copy had not left: no further copy, RCV_CANCEL to the rank that got one."""
    await copies_queued_at_start(dut, "wildcard_copies_queued_start_by_other", False)


@top_test(cycles=200_000)
async def wildcard_copies_queued_start_by_copy_rank(dut):
    """The receive is started by the rank that got the only copy: no further copy and no RCV_CANCEL."""
    await copies_queued_at_start(dut, "wildcard_copies_queued_start_by_copy_rank", True)


# DR-10: a receive handed back from a full ordered store while another schedule runs

STORE_ENTRIES = 512


@top_test(cycles=400_000)
async def store_full_hand_back(dut):
    """513 ANY_TAG receives on one communicator fill the store; another schedule's exact receive and send finish meanwhile."""
    bench = ProtocolBench(dut, "store_full_hand_back", busy=0.0, peer_busy=0.0, peers=2, aborts=True)
    await bench.start()
    env = bench.env
    count = STORE_ENTRIES + 1
    wild = await bench.load([bench.engine_recv(tag=0, length=128, offset=index * 0x100, rank=1, any_tag=True) for index in range(count)], [])

    # Load the other schedule, exact envelopes with rank 2
    send_data = pattern("store-send", 1000)
    env.write_host(SEND_BASE + 0x8_0000, send_data)
    other_send = Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x8_0000, length=1000, comm=0, rank=2, tag=5)
    other_recv = bench.engine_recv(tag=6, length=2048, offset=0x8_0000, rank=2)
    other = await bench.load([other_send, other_recv], [SendOp(0, 2, 5, 1000, SEND_BASE + 0x8_0000)])

    # Fill the store and check that the last receive is not posted
    wild_cookie = await bench.start_run(wild)
    await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) >= STORE_ENTRIES, f"{STORE_ENTRIES} RCV_RDY of the ANY_TAG receives", limit=60_000)
    await ClockCycles(bench.clock, 1000)
    posted = len(bench.outbound(RCV_RDY))
    env.soft(posted == STORE_ENTRIES, f"{posted} ANY_TAG receives were posted, expected {STORE_ENTRIES} with the store full")
    dut._log.info("store_full_hand_back: %d of %d ANY_TAG receives posted", posted, count)

    # Run the other schedule to completion beside the full store
    other_cookie = await bench.start_run(other)
    bench.peer_recv("R5", tag=5, length=1000, offset=0, rank=2)
    _, other_data = bench.peer_send("S6", tag=6, length=1800, data_seed="store-other", offset=0, rank=2)
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.expect_peer_recv(0, 1000, send_data, rank=2)
    bench.expect_engine_recv(0x8_0000, 2048, other_data)
    bench.check_data()
    posted = len(bench.outbound(RCV_RDY))
    env.soft(posted == STORE_ENTRIES + 1, f"{posted} RCV_RDY after the other schedule's run, expected {STORE_ENTRIES + 1} (its own and the store's)")

    # End one wildcard receive so the handed-back one is posted
    _, one = bench.peer_send("S77", tag=77, length=128, data_seed="store-one", offset=0x1000, rank=1)
    await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) >= STORE_ENTRIES + 2, "RCV_RDY of the handed-back receive", limit=20_000)
    dut._log.info("store_full_hand_back: handed-back receive posted at cycle %d", env.cycle)
    await bench.wait_for(lambda: "S77" in bench.peer_completed(1), "the send of rank 1 completed")
    received = [index for index in range(count) if bench.received(index * 0x100, 128, {"S77": one}) == "S77"]
    env.soft(len(received) == 1, f"receives at indices {received} hold the one send, expected exactly one")

    # Abort the store's schedule and rerun the other one
    stop = await bench.start_abort(wild)
    await bench.wait_runs({wild_cookie: (D.ST_ABORTED, D.ERR_HOST_ABORT), stop: (D.ST_OK, 0)}, aborts=(stop,), limit=100_000)
    other_cookie = await bench.start_run(other)
    bench.peer_recv("R5b", tag=5, length=1000, offset=0x2000, rank=2)
    _, other_data = bench.peer_send("S6b", tag=6, length=1700, data_seed="store-other-2", offset=0x1000, rank=2)
    env.write_host(RECV_BASE + 0x8_0000, bytes([BACKGROUND]) * (2048 + 256))
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.expect_peer_recv(0x2000, 1000, send_data, rank=2)
    bench.expect_engine_recv(0x8_0000, 2048, other_data)
    await bench.settle(limit=60_000)
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)


# TRANSPORT errors on SEND_INLINE and PUT, with another schedule running

REMOTE_BYTES = 0x1_0000
GUARD_OFFSET = 0xC_0000


class ControlFaults:
    """Fails the completion of the SEND_INLINE that carried a chosen control message.

    It watches the transport to learn which message each SEND_INLINE
    carried, and passes every other completion to the fault plan.
    """

    def __init__(self, transport):
        self.transport = transport
        self.plan = transport.faults
        self.match = None
        self.message = None
        self.failed = []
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
        if wr.opcode == D.WR_SEND_INLINE and self.match is not None and message is not None and self.match(message):
            self.match = None
            self.failed.append((self.transport.cycle, message))
            return 0, 1, True
        return self.plan.completion(wr)


async def load_with_successor(bench, vertex, sends=()):
    """A schedule of one vertex and a copy released by it, which writes the guard area."""
    image = ScheduleImage(
        buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES), Buffer(REMOTE_AREA, REMOTE_BYTES, remote=True)],
        root=[0],
    )
    image.add(vertex)
    image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=0x4_0000, buf_b=1, off_b=GUARD_OFFSET, length=1024))
    image.vertices[0].succ = [1]
    handle = await bench.env.load(image)
    bench.images[handle] = list(sends)
    return handle


class ReadWatch:
    """RDMA reads issued by the engine, with the transport cycle."""

    def __init__(self, transport):
        self.transport = transport
        self.reads = []
        transport.watch(self)

    def inbound(self, src, message):
        pass

    def outbound(self, peer, message, wr=None):
        pass

    def read_request(self, wr):
        self.reads.append((self.transport.cycle, wr))

    def read_completed(self, tag, status):
        pass


class OtherSchedule:
    """A SEND to rank 2 and a RECV from rank 2, whose peer side is posted only after the victim's error."""

    def __init__(self, bench):
        self.bench = bench
        self.runs = 0
        self.watch = ReadWatch(bench.transport)

    async def load(self):
        bench = self.bench
        self.data = pattern("other-send", 2000)
        bench.env.write_host(SEND_BASE + 0x8_0000, self.data)
        send = Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x8_0000, length=2000, comm=0, rank=2, tag=21)
        receive = bench.engine_recv(tag=22, length=4096, offset=0x8_0000, rank=2)
        self.handle = await bench.load([send, receive], [SendOp(0, 2, 21, 2000, SEND_BASE + 0x8_0000)])

    def post_peer(self):
        bench = self.bench
        offset = self.runs * 0x2000
        bench.env.write_host(RECV_BASE + 0x8_0000, bytes([BACKGROUND]) * (4096 + 256))
        bench.peer_recv(f"O-R{self.runs}", tag=21, length=2000, offset=offset, rank=2)
        _, data = bench.peer_send(f"O-S{self.runs}", tag=22, length=3000, data_seed=f"other-{self.runs}", offset=offset, rank=2)
        bench.expect_peer_recv(offset, 2000, self.data, rank=2)
        bench.expect_engine_recv(0x8_0000, 4096, data)
        self.runs += 1


async def victim_round(bench, other, victim, what, fault_seen, error=D.ERR_TRANSPORT):
    """Run the other schedule and the victim together; the victim aborts and the other finishes after the error."""
    env = bench.env
    guard = pattern(f"guard-{what}", 1024)
    env.write_host(RECV_BASE + GUARD_OFFSET, guard)
    other_cookie = await bench.start_run(other.handle)
    victim_cookie = await bench.start_run(victim)
    await bench.wait_for(fault_seen, f"{what}: the failing completion", limit=20_000)
    fault_cycle = bench.transport.cycle
    other.post_peer()
    seen = await bench.wait_runs({victim_cookie: (D.ST_ABORTED, error), other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.log.info("%s: victim %s, other %s", what, outcome(seen[victim_cookie]), outcome(seen[other_cookie]))
    reads = [cycle for cycle, wr in other.watch.reads if wr.peer == bench.members[2] and cycle > fault_cycle]
    env.soft(bool(reads), f"{what}: the other schedule moved no data after the error at cycle {fault_cycle}")
    env.soft(env.mem.read(RECV_BASE + GUARD_OFFSET, 1024) == guard, f"{what}: the victim's successor copy ran after the abort")
    bench.check_data()


@top_test(cycles=300_000)
async def send_inline_transport_errors(dut):
    """A SEND_INLINE completing with an error status, once for a SND_RDY and once for a RCV_RDY: TRANSPORT for its schedule only."""
    bench = ProtocolBench(dut, "send_inline_transport_errors", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    faults = ControlFaults(bench.transport)
    other = OtherSchedule(bench)
    await other.load()

    # Fail the SND_RDY of a SEND to rank 1
    send_data = pattern("victim-send", 1500)
    env.write_host(SEND_BASE + 0x1_0000, send_data)
    send = Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x1_0000, length=1500, comm=0, rank=1, tag=11)
    victim = await load_with_successor(bench, send, [SendOp(0, 1, 11, 1500, SEND_BASE + 0x1_0000)])
    faults.match = lambda message: message.kind == SND_RDY and message.tag == 11
    await victim_round(bench, other, victim, "SND_RDY error", lambda: faults.failed)
    bench.peer_recv("V-R", tag=11, length=1500, offset=0x8000)
    bench.expect_peer_recv(0x8000, 1500, send_data)
    await bench.run_ok(victim)

    # Fail the RCV_RDY of a RECV from rank 1
    receive = bench.engine_recv(tag=12, length=2048, offset=0x1_0000)
    victim = await load_with_successor(bench, receive)
    faults.match = lambda message: message.kind == RCV_RDY and message.tag == 12
    failed = len(faults.failed)
    await victim_round(bench, other, victim, "RCV_RDY error", lambda: len(faults.failed) > failed)
    _, data = bench.peer_send("V-S", tag=12, length=1900, data_seed="victim-recv", offset=0x8000)
    bench.expect_engine_recv(0x1_0000, 2048, data)
    await bench.run_ok(victim)

    await bench.settle(limit=60_000)
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 2, f"counter 3 is {aborts}, expected 2")
    await bench.finish(stale=None)


@top_test(cycles=300_000)
async def put_transport_error(dut):
    """A PUT whose RDMA write completes with an error status: TRANSPORT for its schedule only, then a correct rerun."""
    bench = ProtocolBench(dut, "put_transport_error", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    other = OtherSchedule(bench)
    await other.load()
    length = 8192
    put = Vertex(opcode=D.OPC_PUT, buf_a=0, off_a=0x1_0000, buf_b=2, off_b=0, length=length, comm=0, rank=1)
    victim = await load_with_successor(bench, put)
    background = bytes([BACKGROUND]) * length
    bench.rank.memory.write(REMOTE_AREA, background)
    failed = []

    def fail(wr):
        if wr.opcode == D.WR_RDMA_WRITE and wr.peer == bench.members[1] and not failed:
            failed.append(wr)
            return True
        return False

    bench.faults.add_completion("fail", fail, status=1)
    data = pattern("victim-put", length)
    env.write_host(SEND_BASE + 0x1_0000, data)
    await victim_round(bench, other, victim, "PUT error", lambda: failed)
    env.soft(bench.rank.memory.read(REMOTE_AREA, length) == background, "the failed PUT changed the peer's memory")

    # Rerun the PUT without the fault
    data = pattern("victim-put-2", length)
    env.write_host(SEND_BASE + 0x1_0000, data)
    await bench.run_ok(victim)
    await bench.settle(limit=60_000)
    env.soft(bench.rank.memory.read(REMOTE_AREA, length) == data, "the rerun PUT did not write the peer's memory")
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)


# Errors of an earlier run that come back while the next run of the schedule is going


async def modelled_run(bench, handle):
    """Post a RUN and its prediction in the engine model; return the cookie and the Expect."""
    cookie = await bench.start_run(handle)
    return cookie, bench.env.model.run_posted(handle, cookie)


async def finish_run(bench, cookie, expect, limit=100_000):
    await bench.wait_runs({cookie: (expect.status, expect.error)}, limit=limit)
    bench.env.model.retire(cookie)


@top_test(cycles=200_000)
async def earlier_run_errors_dropped(dut):
    """Failing completions and timeouts of run k's FIN and FIN_ACK arrive during run k + 1, which must finish.

    A SEND completes when its FIN arrives and a RECV when its FIN_ACK
    arrives, so run k ends while the transport still holds the completions
    of the engine's own FIN_ACK and FIN work requests. Run k + 1 starts at
    once and its peer side is posted only after those completions have come
    back with an error status, once before WR_TIMEOUT and once after it.
    """
    bench = ProtocolBench(dut, "earlier_run_errors_dropped", aborts=True)
    await bench.start()
    env = bench.env
    late = LateControlErrors(bench.transport, (FIN, FIN_ACK), (1, 2))
    send, op, data = bench.engine_send(tag=1, length=3000, offset=0x100, data_seed="earlier")
    handle = await bench.load([send, bench.engine_recv(tag=2, length=4096, offset=0)], [op])
    peer_offset = 0
    timeouts_expected = 0

    for timeout, when in ((20_000, "before"), (3000, "after")):
        await env.write_reg(D.REG_WR_TIMEOUT, timeout)
        what = f"errors {when} WR_TIMEOUT {timeout}"

        # Run k with the completions of its FIN_ACK and FIN held
        late.held.clear()
        late.armed = True
        exchange(bench, f"k-{when}", 1, 2, 0, peer_offset, data)
        cookie, expect = await modelled_run(bench, handle)
        earlier = env.model.run_number(handle)
        await finish_run(bench, cookie, expect)
        late.armed = False
        bench.check_data()
        await bench.wait_for(lambda: len(late.held) == 2, f"{what}: FIN and FIN_ACK of run k issued")
        env.soft(len(late.outstanding()) == 2, f"{what}: {len(late.outstanding())} held completions outstanding at the end of run k, expected 2")
        peer_offset += 0x2000

        # Start run k + 1 at once, with no peer side yet
        cookie, expect = await modelled_run(bench, handle)
        await ClockCycles(dut.clk, 100)
        if when == "after":
            last = max(cycle for cycle, _ in late.held.values())
            await ClockCycles(dut.clk, max(1, last + timeout + 512 + 100 - bench.transport.cycle))
            timeouts_expected += 2
            timeouts = await bench.counter(D.CNT_WR_TIMEOUTS)
            env.soft(timeouts == timeouts_expected, f"{what}: counter 6 is {timeouts}, expected {timeouts_expected}")
            for _ in late.held:
                env.model.charge_error(handle, D.ERR_WR_TIMEOUT, run=earlier)
        late.release()
        await bench.wait_for(lambda: not late.outstanding(), f"{what}: held completions returned")
        for _ in late.held:
            env.model.charge_error(handle, D.ERR_TRANSPORT, run=earlier)
        await ClockCycles(dut.clk, 200)
        stray = stray_completion(env)
        env.soft(stray is None, f"{what}: completion {stray} written while run k + 1 waits for its peer")
        if stray is not None:
            env.finish(transport_idle=False)
        dut._log.info("%s: errors of run k returned at cycle %d during run k + 1, which the model expects to end %s", what, env.cycle, outcome(expect))

        # Post the peer side of run k + 1
        exchange(bench, f"k1-{when}", 1, 2, 0, peer_offset, data)
        await finish_run(bench, cookie, expect)
        await bench.settle()
        bench.check_data()
        peer_offset += 0x2000

    aborts = await bench.counter(D.CNT_ABORTS)
    want = env.model.counter(D.CNT_ABORTS)
    env.soft(aborts == want, f"abort counter is {aborts}, model {want}")
    await bench.finish(stale=None)


# DR-09: INDEX_FULL from keys that share both set numbers

# Reference keys with their width, h0 and h1
SET_REFERENCES = (
    (envelope_key(5, 3, 0x1234), ENVELOPE_BITS, 677, 535),
    (peer_key(5, 2), PEER_BITS, 754, 753),
    (matched_key(2, 7), MATCHED_BITS, 522, 374),
    (started_key(2, 7, 0x101), STARTED_BITS, 607, 816),
)
INDEX_KEYS = Path(__file__).resolve().parents[1] / "cases" / "index_keys.json"


def predict(keys, width, held=()):
    """Whether the index model takes every key of `keys` after those of `held`; return the outcome of the RUN."""
    index = HashIndex(width)
    for key in held:
        index.insert(key)
    fits = [index.insert(key) for key in keys]
    return (D.ST_OK, 0) if all(fits) else (D.ST_ABORTED, D.ERR_INDEX_FULL)


def check_references():
    for key, bits, h0, h1 in SET_REFERENCES:
        seen = set_numbers(key, bits)
        assert seen == (h0, h1), f"set numbers of reference key {key:#x} are {seen}, the specification gives {(h0, h1)}"


def colliding(env, keys, width, avoid=()):
    """Check the hash against the reference values, and that `keys` share both sets and `avoid` touches neither; return the sets."""
    check_references()
    sets = {set_numbers(key, width) for key in keys}
    assert len(sets) == 1, f"the {len(keys)} keys of {INDEX_KEYS.name} fall into {len(sets)} set pairs"
    ((h0, h1),) = sets
    for key in avoid:
        other = set_numbers(key, width)
        env.soft(other[0] != h0 and other[1] != h1, f"key {key:#x} of the other schedule shares a set with the colliding keys ({other} against {(h0, h1)})")
    env.log.info("%d keys of %d bits share set %d of bank 0 and set %d of bank 1", len(keys), width, h0, h1)
    return h0, h1


def filling(env, keys, width, avoid=()):
    """Check that `keys` share one bank 0 set and take two bank 1 sets, which with the stash hold one key fewer, and that `avoid` touches none."""
    check_references()
    sets = {set_numbers(key, width) for key in keys}
    first = {h0 for h0, _ in sets}
    second = {h1 for _, h1 in sets}
    assert len(first) == 1 and len(second) == 2, f"the {len(keys)} keys of {INDEX_KEYS.name} fall into bank 0 sets {first} and bank 1 sets {second}"
    assert len(keys) == 3 * WAYS + STASH + 1, f"{len(keys)} keys for three sets and the stash"
    for key in avoid:
        other = set_numbers(key, width)
        env.soft(other[0] not in first and other[1] not in second, f"key {key:#x} of the other schedule shares a set with the filling keys ({other})")
    env.log.info("%d keys of %d bits lie in set %s of bank 0 and sets %s of bank 1", len(keys), width, first, sorted(second))
    return first, second


def set_pairs(keys, width):
    """Set numbers of a numpy array of keys, as h0 x 1,024 + h1."""
    import numpy as np

    m = -(-width // 4) * 4
    mask = np.uint64((1 << m) - 1)
    sbox = np.array(SBOX, dtype=np.uint64)

    def rotl(x, r, bits, bits_mask):
        return ((x << np.uint64(r)) | (x >> np.uint64(bits - r))) & bits_mask

    pair = np.zeros_like(keys)
    for a, c, s in SET_HASHES:
        x = keys
        for _ in range(2):
            y = np.zeros_like(x)
            for i in range(0, m, 4):
                y |= sbox[(x >> np.uint64(i)) & np.uint64(0xF)] << np.uint64(i)
            x = y ^ rotl(y, a % m, m, mask) ^ rotl(y, c % m, m, mask)
        h = np.zeros_like(x)
        for j, i in enumerate(range(0, m, 10)):
            h ^= rotl((x >> np.uint64(i)) & np.uint64(0x3FF), (j * s) % 10, 10, np.uint64(0x3FF))
        pair = pair * np.uint64(1024) + h
    return pair.astype(np.int64)


def search_colliding(base, count, width, chunk=1 << 20):
    """Keys base + i, i below `count`, that share the most common set pair, with numpy.

    INDEX_KEYS was written with 2^23 keys for the envelope and started
    indexes, and with 2^23 matched keys from peer 16 upwards.
    """
    import numpy as np

    pairs = np.empty(count, dtype=np.int64)
    for start in range(0, count, chunk):
        keys = np.uint64(base) + np.arange(start, min(count, start + chunk), dtype=np.uint64)
        pairs[start : start + len(keys)] = set_pairs(keys, width)
    best = int(np.argmax(np.bincount(pairs, minlength=1 << 20)))
    return [base + int(index) for index in np.nonzero(pairs == best)[0]]


def search_shared_set(count, low_comm=1, low_peer=16):
    """Send peer keys from the fewest communicators that lie in two set pairs with one bank 0 set.

    No 17 keys of the peer index share both sets, so the case fills three
    sets instead. Every key lies in bank 0 set A and in bank 1 set B or C.
    INDEX_KEYS holds the result for 21 keys.
    """
    from collections import Counter

    import numpy as np

    keys = np.arange(1 << PEER_BITS, dtype=np.uint64)
    usable = np.nonzero((keys >> np.uint64(16) >= low_comm) & (keys & np.uint64(0xFFFF) >= low_peer))[0]
    pairs = set_pairs(keys[usable], PEER_BITS)
    counts = np.bincount(pairs, minlength=1 << 20).reshape(1024, 1024)
    best = None
    for first in range(1024):
        others = [int(second) for second in np.argsort(counts[first], kind="stable")[::-1][:2]]
        if counts[first, others].sum() < count:
            continue
        chosen = usable[np.isin(pairs, [first * 1024 + second for second in others])]
        comms = Counter(int(key) >> 16 for key in chosen)
        chosen = sorted((int(key) for key in chosen), key=lambda key: (-comms[key >> 16], key))[:count]
        needed = len({key >> 16 for key in chosen})
        if best is None or needed < best[0]:
            best = (needed, first, others, chosen)
    _, first, others, chosen = best
    return first, others, [(key >> 16, key & 0xFFFF) for key in chosen]


class FinAckReplies:
    """Answers the engine's FINs to injected sends with FIN_ACK, while armed."""

    def __init__(self, bench, rank, slots):
        self.bench = bench
        self.rank = rank
        self.slots = set(slots)
        self.armed = False
        self.answered = 0
        bench.transport.watch(self)

    def inbound(self, src, message):
        pass

    def read_request(self, wr):
        pass

    def read_completed(self, tag, status):
        pass

    def outbound(self, peer, message, wr=None):
        if not self.armed or message.kind != FIN or peer != self.bench.members[self.rank] or (message.snd_slot, message.snd_gen) not in self.slots:
            return
        reply = Message(FIN_ACK, comm=message.comm, src_rank=message.src_rank, dst_rank=message.dst_rank, tag=message.tag)
        reply.snd_slot, reply.snd_gen = message.snd_slot, message.snd_gen
        reply.rcv_slot, reply.rcv_gen = message.rcv_slot, message.rcv_gen
        self.bench.inject(reply, self.rank)
        self.answered += 1


def announce(bench, tag, slot, gen, addr, length, rank=1):
    """Inject a SND_RDY of rank `rank` for data placed in its memory, with a chosen send slot and generation."""
    message = Message(SND_RDY, comm=0, src_rank=rank, dst_rank=0, tag=tag)
    message.snd_slot, message.snd_gen = slot, gen
    message.length, message.addr = length, addr
    bench.inject(message, rank)


async def victim_index_full(bench, victim, want, what):
    """Wait for the victim's RUN to complete as the index model predicts, ABORTED with INDEX_FULL."""
    bench.env.soft(want == (D.ST_ABORTED, D.ERR_INDEX_FULL), f"{what}: the index model predicts {status_name(want[0])} {error_name(want[1])}, so the case was not built")
    seen = await bench.wait_runs({victim: want}, limit=40_000)
    bench.log.info("%s: victim %s", what, outcome(seen[victim]))
    return seen[victim]


@top_test(cycles=200_000)
async def index_full_send(dut):
    """17 unmatched sends whose envelopes share both sets of the send index: INDEX_FULL for their schedule only, and 16 fit."""
    bench = ProtocolBench(dut, "index_full_send", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    tags = json.loads(INDEX_KEYS.read_text())["send_envelope"]["tags"][: 2 * WAYS + STASH + 1]
    keys = [envelope_key(0, 1, tag) for tag in tags]
    other_keys = [envelope_key(0, 2, 21)]
    colliding(env, keys, ENVELOPE_BITS, avoid=other_keys)
    other = OtherSchedule(bench)
    await other.load()
    length = 256
    data = pattern("index-send", length)
    env.write_host(SEND_BASE + 0x2_0000, data)

    def sends(count):
        vertices = [Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x2_0000, length=length, comm=0, rank=1, tag=tag) for tag in tags[:count]]
        return vertices, [SendOp(0, 1, tag, length, SEND_BASE + 0x2_0000) for tag in tags[:count]]

    # Post 17 sends to rank 1, which has no receive
    vertices, ops = sends(len(tags))
    victim = await bench.load(vertices, ops)
    other_cookie = await bench.start_run(other.handle)
    victim_cookie = await bench.start_run(victim)
    await victim_index_full(bench, victim_cookie, predict(keys, ENVELOPE_BITS, other_keys), "17 colliding sends")
    bench.board.expected_sends = [op for op in bench.board.expected_sends if op.rank != 1]
    other.post_peer()
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.check_data()

    # Hold 16 of them unmatched at once, then let them finish
    vertices, ops = sends(len(tags) - 1)
    fits = await bench.load(vertices, ops)
    announced = len(bench.outbound(SND_RDY))
    cookie = await bench.start_run(fits)
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) >= announced + len(ops), "SND_RDY of the 16 sends")
    await ClockCycles(dut.clk, 100)
    for index, tag in enumerate(tags[:-1]):
        bench.peer_recv(f"R{tag}", tag, length, offset=index * 0x400)
        bench.expect_peer_recv(index * 0x400, length, data)
    await bench.wait_runs({cookie: predict(keys[:-1], ENVELOPE_BITS, other_keys)}, limit=60_000)
    await bench.settle(limit=60_000)
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)


@top_test(cycles=200_000)
async def index_full_receive(dut):
    """17 receives started by sends whose peer, slot and generation share both sets of the started index: INDEX_FULL, and 16 fit."""
    bench = ProtocolBench(dut, "index_full_receive", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    peer = bench.members[1]
    slots = [tuple(pair) for pair in json.loads(INDEX_KEYS.read_text())["receive_started"]["slots"][: 2 * WAYS + STASH + 1]]
    # Keep the other schedule's keys out of both sets
    avoid = [started_key(bench.members[2], slot, PEER_INCARNATION << 8 | count) for slot in range(4) for count in range(4)]
    keys = [started_key(peer, slot, gen) for slot, gen in slots]
    colliding(env, keys, STARTED_BITS, avoid=avoid)
    other = OtherSchedule(bench)
    await other.load()
    replies = FinAckReplies(bench, 1, slots)
    length = 1024

    async def receive_all(base_tag, count, what):
        """Run `count` receives from rank 1 and start each with an injected SND_RDY; return the RUN cookie and the data."""
        vertices = [bench.engine_recv(tag=base_tag + index, length=length, offset=index * 0x800) for index in range(count)]
        handle = await bench.load(vertices, [])
        posted = len(bench.outbound(RCV_RDY))
        cookie = await bench.start_run(handle)
        await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) >= posted + count, f"{what}: RCV_RDY of the receives")
        await ClockCycles(dut.clk, 100)
        sent = []
        for index, (slot, gen) in enumerate(slots[:count]):
            data = pattern(f"{what}-{index}", length)
            addr = PEER_SEND_BASE + index * 0x800
            bench.rank.memory.write(addr, data)
            announce(bench, base_tag + index, slot, gen, addr, length)
            sent.append(data)
        return cookie, sent

    # Start 17 receives beside the other schedule
    other_cookie = await bench.start_run(other.handle)
    victim_cookie, _ = await receive_all(100, len(slots), "17 colliding starts")
    await victim_index_full(bench, victim_cookie, predict(keys, STARTED_BITS), "17 colliding starts")
    other.post_peer()
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.check_data()

    # Start 16 with the same keys and answer their FINs
    replies.armed = True
    cookie, sent = await receive_all(100, len(slots) - 1, "16 colliding starts")
    await bench.wait_runs({cookie: predict(keys[:-1], STARTED_BITS)}, limit=60_000)
    replies.armed = False
    for index, data in enumerate(sent):
        bench.expect_engine_recv(index * 0x800, length, data)
    bench.check_data()
    env.soft(replies.answered == len(sent), f"{replies.answered} FINs answered, expected {len(sent)}")
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)


# DR-09: INDEX_FULL of the send peer and send matched indexes

# Shuffled orders that the index model tries besides the stored one
ORDERS = 64
# First rank map entry of the communicators that the peer index case adds
RANKMAP_BASE = 0x100
PEER_TAG = 31
MATCHED_TAG = 41


def outcome_name(want):
    return f"{status_name(want[0])} {error_name(want[1])}"


def predict_any_order(env, keys, width, held, what):
    """predict() for `keys` in their stored order and in shuffled ones, which must agree because the order is free."""
    want = predict(keys, width, held)
    rand = random.Random(what)
    for _ in range(ORDERS):
        order = list(keys)
        rand.shuffle(order)
        seen = predict(order, width, held)
        if seen != want:
            env.soft(False, f"{what}: the index model predicts {outcome_name(want)} in one order and {outcome_name(seen)} in another")
            break
    env.log.info("%s: the index model predicts %s in %d orders", what, outcome_name(want), ORDERS + 1)
    return want


def fits(env, keys, width, held, what):
    """Check that keys of another index take no part in the case."""
    env.soft(predict(keys, width, held) == (D.ST_OK, 0), f"{what}: the index model finds no room for them, so the case was not built")


class PeerGroup:
    """Emulated peers beyond the bench's own, on one clock loop.

    A clock loop per peer would add a scheduler call per peer to every
    simulated cycle.
    """

    def __init__(self, bench):
        self.bench = bench
        self.endpoints = []
        cocotb.start_soon(self._run())

    def add(self, peer, comms):
        bench = self.bench
        assert peer not in bench.endpoints, f"peer {peer} is on the fabric already"
        rank = PeerRank(peer, comms, SparseBytes(), incarnation=PEER_INCARNATION)
        endpoint = PeerEndpoint(rank, bench.fabric, seed=bench.rng.random(), busy=bench.peer_busy, clocked=False)
        bench.ranks[peer] = rank
        bench.endpoints[peer] = endpoint
        self.endpoints.append(endpoint)

    async def _run(self):
        while True:
            await RisingEdge(self.bench.clock)
            for endpoint in self.endpoints:
                endpoint.step()


async def add_communicators(bench, pairs):
    """A communicator for each COMM of `pairs` (comm, peer), with the engine at rank 0 and the peers after it; return their ranks."""
    env = bench.env
    group = PeerGroup(bench)
    ranks = {}
    base = RANKMAP_BASE
    for comm in sorted({comm for comm, _ in pairs}):
        members = [ENGINE] + [peer for other, peer in pairs if other == comm]
        for rank, peer in enumerate(members):
            await env.set_peer(base + rank, peer)
        await env.set_comm(comm, len(members), 0, base)
        base += len(members)
        bench.engine_comms[comm] = Communicator(0, members)
        for rank, peer in enumerate(members[1:], start=1):
            ranks[(comm, peer)] = rank
            group.add(peer, {comm: Communicator(rank, members)})
    bench.log.info("%s: %d communicators with %d peers added", bench.name, len({comm for comm, _ in pairs}), len(pairs))
    return ranks


@top_test(cycles=200_000)
async def index_full_send_peer(dut):
    """21 unmatched sends whose peer keys fill one set of bank 0, two of bank 1 and the stash: INDEX_FULL, and 16 fit.

    At most 16 keys of the whole peer index, and 4 of one communicator,
    share both sets. Every key here lies in bank 0 set A and in bank 1 set B
    or C, so the three sets and the stash hold 20 of them in any order of
    posting, and any 16 fit.
    """
    bench = ProtocolBench(dut, "index_full_send_peer", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    pairs = [tuple(pair) for pair in json.loads(INDEX_KEYS.read_text())["send_peer"]["keys"]]
    keys = [peer_key(comm, peer) for comm, peer in pairs]
    other_keys = [peer_key(0, bench.members[2])]
    filling(env, keys, PEER_BITS, avoid=other_keys)
    ranks = await add_communicators(bench, pairs)
    other = OtherSchedule(bench)
    await other.load()
    length = 256
    data = pattern("index-peer", length)
    env.write_host(SEND_BASE + 0x2_0000, data)

    def sends(chosen):
        vertices = [Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x2_0000, length=length, comm=comm, rank=ranks[(comm, peer)], tag=PEER_TAG) for comm, peer in chosen]
        return vertices, [SendOp(comm, ranks[(comm, peer)], PEER_TAG, length, SEND_BASE + 0x2_0000) for comm, peer in chosen]

    envelopes = [envelope_key(comm, ranks[(comm, peer)], PEER_TAG) for comm, peer in pairs]
    fits(env, envelopes, ENVELOPE_BITS, [envelope_key(0, 2, 21)], "envelopes of the 21 sends")

    # Post 21 sends, whose peers have no receive
    vertices, ops = sends(pairs)
    victim = await bench.load(vertices, ops)
    other_cookie = await bench.start_run(other.handle)
    victim_cookie = await bench.start_run(victim)
    want = predict_any_order(env, keys, PEER_BITS, other_keys, "21 sends")
    await victim_index_full(bench, victim_cookie, want, "21 sends to filling peers")
    bench.board.expected_sends = [op for op in bench.board.expected_sends if op.comm == 0]
    other.post_peer()
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.check_data()

    # Hold 16 of them unmatched at once, then let their peers receive
    chosen = pairs[: 2 * WAYS + STASH]
    vertices, ops = sends(chosen)
    handle = await bench.load(vertices, ops)
    announced = len(bench.outbound(SND_RDY))
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) >= announced + len(chosen), "SND_RDY of the 16 sends")
    await ClockCycles(dut.clk, 100)
    for index, (comm, peer) in enumerate(chosen):
        offset = index * 0x400
        bench.ranks[peer].memory.write(PEER_RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        bench.post(RecvOp(comm, 0, PEER_TAG, length, PEER_RECV_BASE + offset, name=f"R{comm}.{peer}"), rank=peer)
        bench.expect_peer_recv(offset, length, data, rank=peer)
    want = predict_any_order(env, [peer_key(comm, peer) for comm, peer in chosen], PEER_BITS, other_keys, "16 sends")
    await bench.wait_runs({cookie: want}, limit=60_000)
    await bench.settle(limit=60_000)
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)


def request(bench, rank, slot, gen):
    """Inject a specific RCV_RDY of rank `rank` for the engine's send to it, naming a chosen receive slot."""
    message = Message(RCV_RDY, comm=0, src_rank=0, dst_rank=rank, tag=MATCHED_TAG)
    message.rcv_slot, message.rcv_gen = slot, gen
    bench.inject(message, rank)


def answer_acks(bench, acks, data):
    """Read each acknowledged send as its receiver would, and inject the receiver's FIN."""
    for ack in acks:
        seen = bench.env.mem.read(ack.addr, ack.length)
        bench.env.soft(seen == data, f"{ack} offers {ack.length} bytes at {ack.addr:#x} that are not the send's data")
        fin = Message(FIN, comm=ack.comm, src_rank=ack.src_rank, dst_rank=ack.dst_rank, tag=ack.tag)
        fin.snd_slot, fin.snd_gen = ack.snd_slot, ack.snd_gen
        fin.rcv_slot, fin.rcv_gen = ack.rcv_slot, ack.rcv_gen
        bench.inject(fin, ack.dst_rank)


@top_test(cycles=200_000)
async def index_full_send_matched(dut):
    """17 sends matched at once to receive slots whose keys share both sets of the matched index: INDEX_FULL, and 16 fit.

    No 17 receive slots of one peer share both sets, so each send goes to
    its own rank, whose peer number and RCV_RDY slot make the key.
    """
    bench = ProtocolBench(dut, "index_full_send_matched", peers=2, aborts=True)
    await bench.start()
    env = bench.env
    slots = [tuple(pair) for pair in json.loads(INDEX_KEYS.read_text())["send_matched"]["keys"][: 2 * WAYS + STASH + 1]]
    keys = [matched_key(peer, slot) for peer, slot in slots]
    # The other schedule's receiving peer posts into its lowest slots
    colliding(env, keys, MATCHED_BITS, avoid=[matched_key(bench.members[2], slot) for slot in range(8)])

    # Give each receiving peer a rank of communicator 0
    group = PeerGroup(bench)
    first_rank = len(bench.members)
    for peer, _ in slots:
        await env.set_peer(len(bench.members), peer)
        bench.members.append(peer)
    await env.set_comm(0, len(bench.members), 0, 0)
    for rank in range(first_rank, len(bench.members)):
        group.add(bench.members[rank], {0: Communicator(rank, bench.members)})
    other = OtherSchedule(bench)
    await other.load()
    length = 512
    data = pattern("index-matched", length)
    env.write_host(SEND_BASE + 0x3_0000, data)

    def sends(count):
        chosen = range(first_rank, first_rank + count)
        vertices = [Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=0x3_0000, length=length, comm=0, rank=rank, tag=MATCHED_TAG) for rank in chosen]
        return vertices, [SendOp(0, rank, MATCHED_TAG, length, SEND_BASE + 0x3_0000) for rank in chosen]

    def announced():
        return len([message for message in bench.outbound(SND_RDY) if message.tag == MATCHED_TAG])

    peers = [peer_key(0, peer) for peer, _ in slots]
    fits(env, peers, PEER_BITS, [peer_key(0, bench.members[2])], "peer keys of the 17 sends")
    envelopes = [envelope_key(0, rank, MATCHED_TAG) for rank in range(first_rank, len(bench.members))]
    fits(env, envelopes, ENVELOPE_BITS, [envelope_key(0, 2, 21)], "envelopes of the 17 sends")

    # Match 17 unmatched sends by RCV_RDY, with no FIN
    vertices, ops = sends(len(slots))
    victim = await bench.load(vertices, ops)
    other_cookie = await bench.start_run(other.handle)
    victim_cookie = await bench.start_run(victim)
    await bench.wait_for(lambda: announced() >= len(slots), "SND_RDY of the 17 sends")
    for index, (_, slot) in enumerate(slots):
        request(bench, first_rank + index, slot, PEER_INCARNATION << 8)
    want = predict_any_order(env, keys, MATCHED_BITS, (), "17 requests")
    await victim_index_full(bench, victim_cookie, want, "17 requests to colliding slots")
    bench.board.expected_sends = [op for op in bench.board.expected_sends if op.tag != MATCHED_TAG]
    other.post_peer()
    await bench.wait_runs({other_cookie: (D.ST_OK, 0)}, limit=60_000)
    bench.check_data()

    # Hold 16 matched at once, then finish them
    vertices, ops = sends(len(slots) - 1)
    handle = await bench.load(vertices, ops)
    before = announced()
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: announced() >= before + len(ops), "SND_RDY of the 16 sends")
    acked = len(bench.outbound(ACK))
    for index, (_, slot) in enumerate(slots[:-1]):
        request(bench, first_rank + index, slot, PEER_INCARNATION << 8 | 1)
    await bench.wait_for(lambda: len(bench.outbound(ACK)) >= acked + len(ops), "ACK of the 16 requests")
    acks = bench.outbound(ACK)[acked:]
    env.soft(len({(ack.dst_rank, ack.rcv_slot) for ack in acks}) == len(ops), f"ACKs {[str(ack) for ack in acks]} do not answer the 16 requests once each")
    dut._log.info("16 sends matched at once, answering their ACKs with FIN")
    answer_acks(bench, acks, data)
    want = predict_any_order(env, keys[:-1], MATCHED_BITS, (), "16 requests")
    await bench.wait_runs({cookie: want}, limit=60_000)
    await bench.settle(limit=60_000)
    aborts = await bench.counter(D.CNT_ABORTS)
    env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    await bench.finish(stale=None)
