"""Resets under traffic and stale messages after a reset."""

import itertools

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamFrame

from host_bench import PortLog, ReadyWatch, _post_raw, _take, fill, rng, sweep_crossing, wait_cq_settled
from mdo_clock import ClockCycles
from mdo_compile import copy_chain
from mdo_defs import D, error_name, status_name
from mdo_env import DATA_BASE, IMAGE_BASE, SQ_BASE, start, top_test, variant
from mdo_image import Buffer, ScheduleImage
from mdo_ring import SQE_BYTES, load, run, unload
from mdo_ring import abort as abort_command
from model.protocol import ACK, FIN, FIN_ACK, RCV_RDY, SND_RDY, EngineScoreboard, FaultPlan, Message
from model.protocol import Completion as TransportCompletion
from protocol_bench import ENGINE, PEER_SEND_BASE, ProtocolBench, _exchange, _expect
from recv_data_bench import OPERAND, REMOTE, RESULT, check_reduction, operands, post_send, reduce_vertex, run_schedule, settle
from recv_data_bench import setup as data_setup

PEER = ENGINE + 1

# INCARNATION after a reset; the benches write 5 (protocol) and 3 (receive data) before it
SECOND_INCARNATION = 6

# A bulk tag that nothing in these cases holds when it is offered at release
SPARE_TAG = 250


def _level(signal):
    # Count an unknown as high, so that it fails a check for low
    value = signal.value
    return int(value) if value.is_resolvable else 1


class ResetWatch:
    """Ready and valid signals of the top, sampled in every cycle while armed."""

    REGISTER = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid")
    STREAMS = ("s_axis_cpl_tready", "s_axis_ctl_tready", "s_axis_rxd_tready", "m_axis_wr_tvalid", "m_axis_ctl_tvalid")
    REQUESTS = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")
    RESPONSES = ("m_axi_rready", "m_axi_bready")
    INPUTS = ("s_axil_arvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axis_cpl_tvalid", "s_axis_ctl_tvalid", "s_axis_rxd_tvalid")
    OUTPUTS = REGISTER + STREAMS + REQUESTS + RESPONSES

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.samples = []
        self.armed = False
        self.summary = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        names = self.OUTPUTS + self.INPUTS
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.armed:
                high = frozenset(name for name in names if _level(getattr(dut, name)))
                self.samples.append((self.env.cycle, _level(dut.rst_n), high))

    def arm(self):
        self.samples.clear()
        self.armed = True

    def accepted(self, valid, ready, since):
        """Sample cycles from `since` in which `valid` and `ready` were both high."""
        return [cycle for cycle, _, high in self.samples if cycle >= since and valid in high and ready in high]

    def first_high(self, signal, since):
        return next((cycle for cycle, _, high in self.samples if cycle >= since and signal in high), None)

    def check(self, name, released, not_ready_until, ready_at):
        """Apply the reset rules of the specification to the samples; return the problems."""
        self.armed = False
        problems = []
        low = [(cycle, high & set(self.OUTPUTS)) for cycle, level, high in self.samples if not level]
        synchronizing = [(cycle, high & set(self.OUTPUTS)) for cycle, level, high in self.samples if level and released <= cycle < released + 2]
        clearing = [(cycle, high & set(self.STREAMS + self.REQUESTS)) for cycle, level, high in self.samples if level and released + 2 <= cycle < not_ready_until]
        for what, entries in (("while rst_n was low", low), ("before the synchronized release", synchronizing), ("before STATUS.READY", clearing)):
            bad = [(cycle, sorted(names)) for cycle, names in entries if names]
            if bad:
                problems.append(f"{name}: {len(bad)} cycles with ready or valid high {what}, first at cycle {bad[0][0]}: {bad[0][1]}")
        ready = [(cycle, set(self.RESPONSES) - high) for cycle, level, high in self.samples if level and cycle >= ready_at]
        bad = [(cycle, sorted(names)) for cycle, names in ready if names]
        if bad:
            problems.append(f"{name}: {len(bad)} cycles after STATUS.READY read 1 with {bad[0][1]} low, first at cycle {bad[0][0]}")
        self.summary = {"low": len(low), "synchronizing": len(synchronizing), "clearing": len(clearing), "ready": len(ready)}
        return problems


def flush(transport):
    """Drop the work requests of the engine in the transport, including a data transport's held responses."""
    transport.flush()
    for name in ("held", "in_flight"):
        if hasattr(transport, name):
            getattr(transport, name).clear()


async def assert_reset(env, watch, transport=None, cycles=6):
    """Assert rst_n at a clock edge and hold it for `cycles`; the watch samples from the edge before."""
    dut = env.dut
    watch.arm()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    asserted = env.cycle
    if transport is not None:
        flush(transport)
    await ClockCycles(dut.clk, cycles)
    env.log.info("rst_n low from cycle %d for %d cycles", asserted, cycles)
    return asserted


class Offers:
    """Transfers held on every subordinate port from the first cycle after a reset."""

    def __init__(self, messages=None, responses=None, completions=None):
        message = Message(SND_RDY, comm=0, src_rank=1, dst_rank=0, tag=4242, snd_slot=5, snd_gen=0xE05, length=128, addr=0x9000_0000)
        self.messages = list(messages) if messages is not None else [(PEER, message)]
        self.responses = list(responses) if responses is not None else [(SPARE_TAG, bytes(range(128)))]
        self.completions = list(completions) if completions is not None else [TransportCompletion(D.WR_RDMA_READ, SPARE_TAG, 0)]

    def unmatched(self):
        return sum(1 for _, message in self.messages if message.kind in (SND_RDY, RCV_RDY, ACK))

    def stale(self):
        return sum(1 for _, message in self.messages if message.kind in (FIN, FIN_ACK))


async def release(env, watch, name, offers, transport=None, board=None):
    """Release rst_n with an access on every subordinate port from the first cycle, and check the reset rules.

    Returns the cycle of the release. The register checks and the acceptance
    of every stream transfer happen here; what the stream transfers did is
    left to the case.
    """
    dut = env.dut
    if transport is not None:
        flush(transport)
    if board is not None:
        transport.scoreboards = [board]
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = env.cycle
    env.model.reset()
    env.sq_tail = env.sq_head = env.cq_head = 0
    env.cq_phase = 1
    env.image_next = IMAGE_BASE

    # Offer a transfer on each stream and both register channels
    for peer, message in offers.messages:
        env.ctl_source.send_nowait(AxiStreamFrame(message.to_bytes(), tuser=peer))
    for tag, data in offers.responses:
        env.rxd_source.send_nowait(AxiStreamFrame(data, tuser=[tag] * len(data)))
    for completion in offers.completions:
        env.cpl_source.send_nowait(AxiStreamFrame(completion.to_bytes()))
    identity = cocotb.start_soon(env.read_reg(D.REG_ID, 100))
    writer = cocotb.start_soon(env.write_reg(D.REG_IRQ_DATA, 0x5EED_0001, 100))
    ready = ReadyWatch(env)
    value = await identity
    await writer
    env.soft(value == D.ID_VALUE, f"{name}: ID read from the first cycle after reset returned {value:#x}")
    await ready.poll()
    await ClockCycles(dut.clk, 200)
    for _ in range(20):
        if env.ctl_source.empty() and env.rxd_source.empty() and env.cpl_source.empty():
            break
        await ClockCycles(dut.clk, 50)
    readback = await env.read_reg(D.REG_IRQ_DATA)
    env.soft(readback == 0x5EED_0001, f"{name}: IRQ_DATA written from the first cycle after reset reads {readback:#x}")

    # Check the register channels against the synchronized release
    register = {}
    for channel in ("ar", "aw", "w"):
        taken = watch.accepted(f"s_axil_{channel}valid", f"s_axil_{channel}ready", released)
        offered = watch.first_high(f"s_axil_{channel}valid", released)
        register[channel] = (offered - released if offered is not None else None, taken[0] - released if taken else None)
        env.soft(taken, f"{name}: the {channel.upper()} transfer offered on s_axil at release was never accepted")

    # Check the stream transfers, which may only be taken after READY
    streams = {}
    for port, count in (("s_axis_ctl", len(offers.messages)), ("s_axis_rxd", sum(-(-len(d) // 128) for _, d in offers.responses)), ("s_axis_cpl", len(offers.completions))):
        taken = watch.accepted(f"{port}_tvalid", f"{port}_tready", released)
        streams[port] = taken[0] - released if taken else None
        env.soft(len(taken) >= count, f"{name}: {len(taken)} of the {count} transfers offered on {port} at release were accepted")
    cpl = watch.accepted("s_axis_cpl_tvalid", "s_axis_cpl_tready", released)
    if cpl and offers.completions:
        env.soft(cpl[0] <= ready.ready_at, f"{name}: completion offered at release accepted at cycle {cpl[0]}, after STATUS.READY read 1 at {ready.ready_at}")
    for problem in watch.check(name, released, ready.not_ready_until, ready.ready_at):
        env.soft(False, problem)
    dut._log.info(
        "%s: released at cycle %d, READY certainly 0 until %d and read 1 at %d; cycles checked %s; s_axil valid and acceptance, cycles after release %s; first stream acceptance %s",
        name, released, ready.not_ready_until, ready.ready_at, watch.summary, register, streams,
    )

    # Clear the transport model's flags for the completions offered on purpose
    if transport is not None:
        offered = {f"completion of tag {completion.tag} that is not outstanding" for completion in offers.completions}
        transport.violations[:] = [text for text in transport.violations if text not in offered]
    return released


# Protocol benches across a reset


async def program(bench, incarnation):
    """Registers of a ProtocolBench after a reset, INCARNATION first, then the credits in both models."""
    env = bench.env
    await env.write_reg(D.REG_INCARNATION, incarnation)
    await env.setup_rings()
    await env.set_comm(0, len(bench.members), 0, 0)
    for rank, peer in enumerate(bench.members):
        await env.set_peer(rank, peer)
    await env.write_reg(D.REG_CTL_CREDITS, bench.ctl_credits)
    await env.write_reg(D.REG_BULK_CREDITS, bench.bulk_credits)
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
    assert bench.transport.load_credits(bench.ctl_credits, bench.bulk_credits), "the transport model refused the credit load after reset"


def new_board(bench, incarnation):
    """A scoreboard for the engine after a reset; peer operations from before it are no longer expected to end."""
    board = EngineScoreboard(ENGINE, bench.engine_comms, incarnation=incarnation, sends=[])
    bench.board = board
    bench.peer_names = []
    bench.pairs = []
    return board


def _message_name(message):
    return {SND_RDY: "SND_RDY", RCV_RDY: "RCV_RDY", ACK: "ACK", FIN: "FIN", FIN_ACK: "FIN_ACK"}.get(message.kind, str(message.kind))


# R2-05: stale messages after a reset


class StaleTraffic:
    """Transfers with the peer left at every stage when the engine is reset.

    Tags 100 to 105 belong to the run before the reset. The peer's FIN of
    tag 100, ACK of 101, FIN_ACK of 102, SND_RDY of 104 and RCV_RDY of 105
    are kept out of the network until after the reset, and the first RDMA
    read response of tag 103 is held by the transport.
    """

    KEPT = ((FIN, 100), (ACK, 101), (FIN_ACK, 102), (SND_RDY, 104), (RCV_RDY, 105))

    def __init__(self):
        self.faults = FaultPlan()
        for kind, tag in self.KEPT:
            self.faults.add("drop", lambda src, dst, m, kind=kind, tag=tag: src == PEER and m.kind == kind and m.tag == tag)
        held = PEER_SEND_BASE + 0x3000
        self.faults.add_completion("delay", lambda wr: wr.opcode == D.WR_RDMA_READ and wr.remote_addr == held, count=1, cycles=10_000_000)
        self.held_addr = held
        self.messages = []
        self.response = None

    async def build(self, bench):
        env = bench.env
        vertex, send, _ = bench.engine_send(tag=100, length=1500, offset=0, data_seed="stale-old-send")
        vertices = [vertex]
        for index, (tag, length) in enumerate(((101, 2048), (102, 1024), (103, 4096))):
            vertices.append(bench.engine_recv(tag=tag, length=length, offset=0x4000 * index))
        handle = await bench.load(vertices, [send])

        # Post the peer's side first, so that its sends are answered by ACK
        bench.peer_recv("R100", tag=100, length=2048)
        for index, (tag, length) in enumerate(((101, 2048), (102, 1024), (103, 4096), (104, 512))):
            bench.peer_send(f"S{tag}", tag=tag, length=length, data_seed=f"stale-old-{tag}", offset=0x1000 * (index + 1))
        bench.peer_recv("R105", tag=105, length=512, offset=0x4000)
        await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) >= 3, "the peer's SND_RDYs of tags 101 to 103 at the engine")
        await ClockCycles(bench.clock, 200)
        await bench.start_run(handle)

        # Wait for every kept message and the held read
        def ready():
            dropped = [entry for entry in self.faults.log if entry[0] == "drop"]
            held = [wr for wr in bench.transport.ledger.outstanding.values() if wr.opcode == D.WR_RDMA_READ and wr.remote_addr == self.held_addr]
            return len(dropped) == len(self.KEPT) and held

        await bench.wait_for(ready, "the kept messages and the held read", limit=40_000)
        await ClockCycles(bench.clock, 100)
        self.messages = [(entry[1], entry[3]) for entry in self.faults.log if entry[0] == "drop"]
        (wr,) = [wr for wr in bench.transport.ledger.outstanding.values() if wr.opcode == D.WR_RDMA_READ and wr.remote_addr == self.held_addr]
        data = bench.ranks[1].memory.read(wr.remote_addr, wr.length)
        self.response = (wr.tag, data + bytes(-len(data) % 128))
        self.old_sends = {(m.snd_slot, m.snd_gen) for m in bench.outbound(SND_RDY)}
        self.old_receives = {(m.rcv_slot, m.rcv_gen) for m in bench.outbound(RCV_RDY)}
        env.log.info(
            "before the reset: kept %s, held read tag %d of %d bytes, engine send slots %s, receive slots %s",
            [f"{_message_name(m)}({m.tag})" for _, m in self.messages], wr.tag, wr.length, sorted(self.old_sends), sorted(self.old_receives),
        )
        env.soft(len(self.old_receives) == 3 and len(self.old_sends) == 1, "the run before the reset did not post its send and three receives")


def stale_beats(traffic, env):
    """Watch every data write for a beat of the stale read response; return the list of hits."""
    tag, data = traffic.response
    beats = {data[i : i + 128] for i in range(0, len(data), 128) if any(data[i : i + 128])}
    hits = []

    def written(addr, beat, strb):
        if beat in beats:
            hits.append(addr)

    env.mem.watch(DATA_BASE, DATA_BASE + 0x1000_0000, written)
    return hits


async def new_run(bench, hold_peer):
    """Load the same shape with new tags after the reset and start it; return (handle, cookie, links)."""
    vertex, send, data = bench.engine_send(tag=200, length=1500, offset=0, data_seed="stale-new-send")
    vertices = [vertex]
    for index, (tag, length) in enumerate(((201, 2048), (202, 1024), (203, 4096))):
        vertices.append(bench.engine_recv(tag=tag, length=length, offset=0x4000 * index))
    handle = await bench.load(vertices, [send])
    bench.hold(hold_peer)
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 1 and len(bench.outbound(RCV_RDY)) == 3, "SND_RDY and three RCV_RDYs of the new run")
    return handle, cookie, data


async def check_drops(bench, name, counts):
    """Counters 4 and 5 against the drops that the specification gives for the stale traffic so far."""
    env = bench.env
    stale = await bench.counter(D.CNT_STALE_DROPS)
    unmatched = await bench.counter(D.CNT_UNMATCHED_DROPS)
    env.soft(stale == counts["stale"], f"{name}: counter 4 (STALE_DROPS) is {stale}, expected {counts['stale']} for the stale FIN and FIN_ACK")
    env.soft(unmatched == counts["unmatched"], f"{name}: counter 5 (UNMATCHED_DROPS) is {unmatched}, expected {counts['unmatched']}")
    env.log.info("%s: counters 4 and 5 are %d and %d", name, stale, unmatched)


def post_new_peer_ops(bench, send_data):
    receive = bench.peer_recv("R200", tag=200, length=2048, offset=0x8000)
    bench.expect_peer_recv(0x8000, 2048, send_data)
    for index, (tag, length) in enumerate(((201, 2048), (202, 1024), (203, 4096))):
        _, data = bench.peer_send(f"S{tag}", tag=tag, length=length - 100 * index, data_seed=f"stale-new-{tag}", offset=0x10000 + 0x2000 * index)
        bench.expect_engine_recv(0x4000 * index, length, data)
    return receive


async def stale_case(dut, with_traffic):
    name = "stale_with_new_traffic" if with_traffic else "stale_after_reset"
    traffic = StaleTraffic()
    bench = ProtocolBench(dut, name, busy=0.0, peer_busy=0.0, faults=traffic.faults, aborts=True)
    await bench.start()
    env = bench.env
    log = PortLog(env)
    watch = ResetWatch(env)
    await traffic.build(bench)
    hits = stale_beats(traffic, env)
    counts = {"unmatched": 0, "stale": 0}

    # Reset with every transfer open
    await assert_reset(env, watch, bench.transport)
    tag, data = traffic.response
    stale_completion = TransportCompletion(D.WR_RDMA_READ, tag, 0)
    if with_traffic:
        offers = Offers()
    else:
        offers = Offers(messages=traffic.messages, responses=[traffic.response], completions=[stale_completion])
    board = new_board(bench, SECOND_INCARNATION)
    writes = len(log.writes)
    requests = len(log.handshakes["m_axis_wr"])
    messages = len(log.handshakes["m_axis_ctl"])
    released = await release(env, watch, name, offers, bench.transport, board)
    counts["unmatched"] += offers.unmatched()
    counts["stale"] += offers.stale()
    await ClockCycles(bench.clock, 300)
    env.soft(len(log.writes) == writes, f"{name}: m_axi write after the stale traffic: {log.writes[writes:writes + 2]}")
    env.soft(len(log.handshakes["m_axis_wr"]) == requests, f"{name}: work request issued for the stale traffic")
    env.soft(len(log.handshakes["m_axis_ctl"]) == messages, f"{name}: control message sent for the stale traffic")
    await check_drops(bench, name, counts)
    await program(bench, SECOND_INCARNATION)
    handle, cookie, send_data = await new_run(bench, hold_peer=with_traffic)
    new_sends = {(m.snd_slot, m.snd_gen) for m in bench.outbound(SND_RDY)}
    new_receives = {(m.rcv_slot, m.rcv_gen) for m in bench.outbound(RCV_RDY)}
    same = sorted({slot for slot, _ in new_sends} & {slot for slot, _ in traffic.old_sends}) + sorted(
        {slot for slot, _ in new_receives} & {slot for slot, _ in traffic.old_receives}
    )
    dut._log.info("%s: new run uses send slots %s and receive slots %s; %d slot numbers reused from before the reset", name, sorted(new_sends), sorted(new_receives), len(same))

    if with_traffic:
        # Deliver the stale messages while the new run holds the same slot numbers
        if len(same) < 4:
            dut._log.warning("%s: only %d of 4 slot numbers of the new run were in use before the reset", name, len(same))
        fin_acks = len(bench.outbound(FIN_ACK))
        mark = env.cycle
        for _, message in traffic.messages:
            bench.inject(message)
        counts["unmatched"] += sum(1 for _, m in traffic.messages if m.kind in (SND_RDY, RCV_RDY, ACK))
        counts["stale"] += sum(1 for _, m in traffic.messages if m.kind in (FIN, FIN_ACK))
        await bench.wait_for(lambda: bench.fabric.quiet() and bench.transport.ctl_source.empty(), "stale messages accepted")
        await ClockCycles(bench.clock, 300)
        env.soft(len(bench.outbound(FIN_ACK)) == fin_acks, f"{name}: FIN_ACK sent for a stale FIN")
        env.soft(not bench.outbound(ACK), f"{name}: ACK sent for a stale RCV_RDY")
        env.soft(not bench.board.reads, f"{name}: RDMA read issued for a stale SND_RDY or ACK: {list(bench.board.reads.values())[:1]}")
        env.soft(not log.cq_writes(mark), f"{name}: a completion was written while only stale messages had come: {log.cq_writes(mark)[:1]}")
        await check_drops(bench, name, counts)

    # Let the new transfers run, beside the stale response while one new read is held
    if with_traffic:
        bench.faults.add_completion("delay", lambda wr: wr.opcode == D.WR_RDMA_READ and wr.remote_addr == PEER_SEND_BASE + 0x14000, count=1, cycles=1500)
    bench.hold(False)
    post_new_peer_ops(bench, send_data)
    if with_traffic:
        await bench.wait_for(lambda: any(wr.remote_addr == PEER_SEND_BASE + 0x14000 for wr in bench.transport.ledger.outstanding.values()), "the held read of the new run")
        busy = set(bench.transport.ledger.outstanding)
        offered = tag if tag not in busy else next(t for t in range(255, 63, -1) if t not in busy)
        env.log.info("%s: stale response offered on tag %d with tags %s outstanding", name, offered, sorted(busy))
        env.rxd_source.send_nowait(AxiStreamFrame(data, tuser=[offered] * len(data)))
        env.cpl_source.send_nowait(AxiStreamFrame(TransportCompletion(D.WR_RDMA_READ, offered, 0).to_bytes()))
        await ClockCycles(bench.clock, 200)
        bench.transport.violations[:] = [v for v in bench.transport.violations if v != f"completion of tag {offered} that is not outstanding"]
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=100_000)
    await bench.settle()
    env.soft(not hits, f"{name}: beats of the stale read response were written to memory at {[hex(a) for a in hits[:4]]}")
    await bench.finish(stale=None)


@top_test(cycles=300_000)
async def stale_after_reset(dut):
    """R2-05: the peer's messages and a read response of a transfer from before the reset arrive at release."""
    await stale_case(dut, with_traffic=False)


@top_test(cycles=300_000)
async def stale_with_new_traffic(dut):
    """R2-05: the same stale traffic arrives while a new run holds the same slot numbers."""
    await stale_case(dut, with_traffic=True)


# Reset in the middle of a reduction


REDUCE_FORMAT = {0: D.FMT_BF16, 1: D.FMT_FP64}


async def _reduce_program(env, transport, incarnation, members):
    await env.write_reg(D.REG_INCARNATION, incarnation)
    await env.setup_rings()
    await env.set_comm(0, len(members), 0, 0)
    for index, peer in enumerate(members):
        await env.set_peer(index, peer)
    await env.write_reg(D.REG_CTL_CREDITS, 64)
    await env.write_reg(D.REG_BULK_CREDITS, 192)
    await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
    assert transport.load_credits(64, 192), "the transport model refused the credit load after reset"


@top_test(cycles=400_000)
async def reset_mid_reduction(dut):
    """Reset while a RECV_REDUCE streams data, reads operands and writes results; then a fresh reduction."""
    fmt = REDUCE_FORMAT[variant()]
    length = 64 * 1024
    name = f"reset_mid_reduction_{'ah'[variant()]}"
    env, transport, (peer,) = await data_setup(dut, read_latency=300, write_latency=60, transport_latency=(16, 64))
    log = PortLog(env)
    watch = ResetWatch(env)
    generator = np.random.default_rng(77)
    operand, received = operands(generator, fmt, length)
    env.write_host(OPERAND, operand)
    post_send(peer, 7, received, REMOTE)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 7, length))
    handle = await env.load(image)
    await _post_raw(env, run(handle, env.next_cookie()))

    # Wait for receive data, operand reads and result writes all in flight
    base = len(log.handshakes["s_axis_rxd"])

    def in_flight():
        beats = len(log.handshakes["s_axis_rxd"]) - base
        results = [entry for entry in log.writes if RESULT <= entry[2] < RESULT + length]
        answered = [entry for entry in log.responses if entry[1] is not None and RESULT <= entry[1] < RESULT + length]
        operand_reads = [addr for addr in log.open_reads.values() if OPERAND <= addr < OPERAND + length]
        return beats >= 16 and len(results) > len(answered) and len(operand_reads) >= 4 and int(dut.s_axis_rxd_tvalid.value)

    for _ in range(20_000):
        if in_flight():
            break
        await ClockCycles(dut.clk, 1)
    else:
        raise AssertionError(f"{name}: data, operand reads and result writes were never in flight together")
    results = [entry for entry in log.writes if RESULT <= entry[2] < RESULT + length]
    dut._log.info(
        "%s: reset with %d beats accepted, %d operand reads and %d result writes outstanding",
        name, len(log.handshakes["s_axis_rxd"]) - base, log.outstanding_reads(), len(results) - len([e for e in log.responses if e[1] is not None and RESULT <= e[1] < RESULT + length]),
    )
    await assert_reset(env, watch, transport)
    await release(env, watch, name, Offers(), transport)
    for problem in transport.problems():
        env.soft(False, f"{name}: transport: {problem}")
    transport.violations.clear()

    # Load and run a fresh reduction of new data into the same buffers
    members = [0, 11]
    await _reduce_program(env, transport, 4, members)
    operand, received = operands(generator, fmt, length)
    env.write_host(OPERAND, operand)
    env.write_host(RESULT, bytes(length))
    post_send(peer, 8, received, REMOTE + 0x10_0000)
    image = ScheduleImage(buffers=[Buffer(OPERAND, length), Buffer(RESULT, length)], root=[0])
    image.add(reduce_vertex(fmt, 1, 8, length))
    handle = await env.load(image)
    env.soft(handle == 0, f"{name}: first load after reset got handle {handle}")
    cqe = await run_schedule(env, handle, transport=transport)
    env.soft(cqe.status == D.ST_OK, f"{name}: reduction after reset completed {status_name(cqe.status)} {error_name(cqe.error)}")
    await settle(env, transport)
    check_reduction(env, fmt, operand, received, RESULT, f"{name}: reduction after reset")
    env.finish(transport_idle=False)


# Reset while control messages flow both ways


@top_test(cycles=500_000)
async def reset_control_both_ways(dut):
    """Reset with SEND_INLINE requests issued, peer messages arriving and m_axis_ctl held; then a fresh exchange."""
    name = "reset_control_both_ways"
    bench = ProtocolBench(dut, name, busy=0.2, peer_busy=0.1, aborts=True)
    await bench.start()
    env = bench.env
    watch = ResetWatch(env)
    vertices, sends, links = _exchange(bench, 8, 0, send_tag=10, recv_tag=30)
    handle = await bench.load(vertices, sends)
    for op, _, _, _, _ in links:
        bench.post(op)
    await bench.start_run(handle)
    await bench.wait_for(lambda: bench.transport.received_messages >= 6 and bench.transport.sent_messages >= 6, "control traffic both ways")

    # Hold m_axis_ctl, and give the peer a backlog of RCV_RDYs to send meanwhile
    env.ctl_sink.set_pause_generator(itertools.repeat(True))
    for index in range(24):
        bench.post(bench.peer_recv(f"X{index}", tag=90 + index, length=256, offset=0x40000 + 0x400 * index, post=False))
    together = 0
    for _ in range(4000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axis_ctl_tvalid.value) and int(dut.s_axis_ctl_tvalid.value):
            together += 1
            if together >= 4:
                break
    else:
        raise AssertionError(f"{name}: m_axis_ctl was never held while s_axis_ctl carried messages")
    unpaired = len(bench.transport.inline) - len(bench.transport.beats)
    dut._log.info(
        "%s: reset with %d messages out, %d in, %d work requests waiting for their m_axis_ctl beat, m_axis_wr_tvalid %s",
        name, bench.transport.sent_messages, bench.transport.received_messages, unpaired, dut.m_axis_wr_tvalid.value,
    )
    await assert_reset(env, watch, bench.transport)
    bench.transport.set_busy(0.2)
    board = new_board(bench, SECOND_INCARNATION)
    await release(env, watch, name, Offers(), bench.transport, board)
    await program(bench, SECOND_INCARNATION)

    # Run a fresh exchange on new tags; the peer keeps its operations from before the reset
    vertices, sends, links = _exchange(bench, 8, 1, send_tag=40, recv_tag=60)
    handle = await bench.load(vertices, sends)
    env.soft(handle == 0, f"{name}: first load after reset got handle {handle}")
    for op, _, _, _, _ in links:
        bench.post(op)
    _expect(bench, links)
    cookie = await bench.start_run(handle)
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=200_000)
    await bench.settle()
    await bench.finish(stale=None)


# ABORT that loses against its run's end, then RUN at once


@top_test(cycles=600_000)
async def abort_lost_then_rerun(dut):
    """ABORT swept over the end of its run with a RUN of the same handle right behind it: the rerun ends by its own end."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("abort_lost_then_rerun")
    source = Buffer(DATA_BASE, 4096)
    dest = Buffer(DATA_BASE + 0x10_0000, 4096)
    image = copy_chain([(source, 0, dest, 0, 2048), (source, 2048, dest, 2048, 2048)])
    handle = await env.load(image)
    tally = {"finished": 0, "aborted": 0}

    def dest_responses(since, until):
        return [cycle for cycle, addr, resp in log.responses if addr is not None and dest.addr <= addr < dest.addr + dest.size and since <= cycle < until and resp == 0]

    # Time one run from its doorbell to its completion write, and count its result writes
    env.write_host(source.addr, fill(rand, source.size))
    cookie = await _post_raw(env, run(handle, env.next_cookie()))
    rung = env.cycle
    seen = await _take(env, {cookie})
    env.soft(seen[cookie].status == D.ST_OK, f"timing run: {seen[cookie]}")
    tally["finished"] += 1
    (end,) = await log.cq_response_of(cookie)
    length = end - rung
    per_run = len(dest_responses(rung, end))
    dut._log.info("a run takes %d cycles from its doorbell to its completion response and has %d result write responses", length, per_run)

    def check_copy(data, what):
        seen = env.mem.read(dest.addr, dest.size)
        if seen != data:
            first = next(i for i in range(dest.size) if seen[i] != data[i])
            env.soft(False, f"{what}: byte {first} of the copy is {seen[first]:#04x}, expected {data[first]:#04x}")

    async def attempt(delay, gap=0):
        """RUN, then ABORT `delay` cycles after its doorbell and a RUN of the same handle `gap` cycles after the ABORT."""
        # Write host memory alone, because the model does not see commands posted here
        data = fill(rand, source.size)
        env.mem.write(source.addr, data)
        env.mem.write(dest.addr, bytes(dest.size))
        first = await _post_raw(env, run(handle, env.next_cookie()))
        since = env.cycle
        await ClockCycles(dut.clk, delay)

        # Post the ABORT and the rerun behind one doorbell when there is no gap, so they are taken back to back
        stop = abort_command(handle, env.next_cookie())
        again = run(handle, env.next_cookie())
        for command in (stop, again):
            if command is again and gap:
                await env.doorbell()
                await ClockCycles(dut.clk, gap)
            await env._sq_space()
            slot = env.sq_tail % (1 << env.sq_log2)
            env.mem.write(SQ_BASE + slot * SQE_BYTES, command.encode())
            env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        await env.doorbell()
        outcome = await _take(env, {first, stop.cookie, again.cookie}, limit=40_000)
        one, two = outcome[first], outcome[again.cookie]
        what = f"delay {delay} gap {gap}"
        env.soft(outcome[stop.cookie].status == D.ST_OK, f"{what}: ABORT completed {outcome[stop.cookie]}")
        env.soft(one.status == D.ST_OK or (one.status, one.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT), f"{what}: first RUN completed {one}")
        if one.status == D.ST_OK:
            tally["finished"] += 1
            allowed = (D.ST_OK,)
        else:
            tally["aborted"] += 1
            allowed = (D.ST_OK, D.ST_BUSY)
        (first_written,) = await log.cq_response_of(first)
        (stop_written,) = await log.cq_response_of(stop.cookie)
        (written,) = await log.cq_response_of(again.cookie)
        env.soft(
            two.status in allowed,
            f"{what}: first RUN {status_name(one.status)} (completion response at cycle {first_written}), ABORT OK at {stop_written}, "
            f"rerun RUN {status_name(two.status)} {error_name(two.error)} at {written}; allowed {[status_name(code) for code in allowed]}",
        )
        if two.status == D.ST_OK:
            tally["finished"] += 1
            done = dest_responses(since, written)
            if one.status == D.ST_OK:
                env.soft(
                    len(done) >= 2 * per_run,
                    f"{what}: rerun completed at cycle {written} with {len(done) - per_run} of its {per_run} result writes answered (first run completed at {first_written})",
                )
            check_copy(data, f"{what}: rerun")
        elif two.status == D.ST_ABORTED:
            tally["aborted"] += 1
            # Let the rest of the cut-short run go by before the next attempt
            await ClockCycles(dut.clk, 2000)
        if one.status == D.ST_OK and two.status != D.ST_OK:
            check_copy(data, f"{what}: first run")
        await wait_cq_settled(env)
        return f"{status_name(one.status)}/{status_name(two.status)}"

    # Start earlier and step wider on a slow memory, where the ABORT's fetch and the completion's write response move the crossing back
    lead = max(0, env.mem.read_latency + env.mem.write_latency - 24)
    step = 8 + lead // 16
    outcomes = await sweep_crossing(attempt, max(0, length - 160 - lead), length + 16, step, lambda outcome: outcome.split("/")[0])
    dut._log.info("ABORT delay and outcomes (first RUN / rerun): %s", outcomes)
    firsts = {outcome.split("/")[0] for _, outcome in outcomes}
    env.soft(firsts == {"OK", "ABORTED"}, f"the sweep did not cross the end of the run: first RUN outcomes {sorted(firsts)}")

    # Move the rerun further behind the ABORT around the first delay that the ABORT loses
    lost = [delay for delay, outcome in outcomes if outcome.startswith("OK")]
    if lost:
        gaps = []
        for delay in range(lost[0], lost[0] + 4):
            for gap in (1, 2, 4, 8, 12, 16, 24, 32, 48, 64):
                gaps.append((delay, gap, await attempt(delay, gap)))
        dut._log.info("ABORT delay, rerun gap and outcomes: %s", gaps)
    finished = await env.read_counter(D.CNT_RUNS_FINISHED)
    aborted = await env.read_counter(D.CNT_ABORTS)
    env.soft(finished == tally["finished"], f"counter 2 (RUNS_FINISHED) is {finished}, expected {tally['finished']}")
    env.soft(aborted == tally["aborted"], f"counter 3 (ABORTS) is {aborted}, expected {tally['aborted']}")
    env.finish()



# ABORT that loses against its run's end, then UNLOAD at once


@top_test(cycles=600_000)
async def abort_lost_then_unload(dut):
    """ABORT swept over the end of its run with an UNLOAD of the same handle right behind it: the UNLOAD frees a finished run's handle."""
    env = await start(dut, read_latency=16, write_latency=8)
    log = PortLog(env)
    rand = rng("abort_lost_then_unload")
    source = Buffer(DATA_BASE, 4096)
    dest = Buffer(DATA_BASE + 0x10_0000, 4096)
    image = copy_chain([(source, 0, dest, 0, 2048), (source, 2048, dest, 2048, 2048)])
    image_addr, image_bytes = env.place_image(image)
    handle = await env.load(image)
    tally = {"finished": 0, "aborted": 0}

    # Time one run from its doorbell to its completion write
    env.write_host(source.addr, fill(rand, source.size))
    cookie = await _post_raw(env, run(handle, env.next_cookie()))
    rung = env.cycle
    seen = await _take(env, {cookie})
    env.soft(seen[cookie].status == D.ST_OK, f"timing run: {seen[cookie]}")
    tally["finished"] += 1
    (end,) = await log.cq_response_of(cookie)
    length = end - rung
    dut._log.info("a run takes %d cycles from its doorbell to its completion response", length)

    async def reload(what):
        """LOAD the image again outside the model; the lowest free handle is the one just freed."""
        cookie = await _post_raw(env, load(image_addr, image_bytes, env.next_cookie()))
        loaded = (await _take(env, {cookie}, limit=40_000))[cookie]
        env.soft(loaded.status == D.ST_OK and loaded.handle == handle, f"{what}: reload completed {loaded}, expected OK with handle {handle}")

    async def attempt(delay):
        """RUN, then ABORT `delay` cycles after its doorbell and an UNLOAD of the same handle behind one doorbell."""
        data = fill(rand, source.size)
        env.mem.write(source.addr, data)
        env.mem.write(dest.addr, bytes(dest.size))
        first = await _post_raw(env, run(handle, env.next_cookie()))
        await ClockCycles(dut.clk, delay)
        stop = abort_command(handle, env.next_cookie())
        free = unload(handle, env.next_cookie())
        for command in (stop, free):
            await _post_raw(env, command, ring=False)
        await env.doorbell()
        outcome = await _take(env, {first, stop.cookie, free.cookie}, limit=40_000)
        one, two = outcome[first], outcome[free.cookie]
        what = f"delay {delay}"
        env.soft(outcome[stop.cookie].status == D.ST_OK, f"{what}: ABORT completed {outcome[stop.cookie]}")
        env.soft(one.status == D.ST_OK or (one.status, one.error) == (D.ST_ABORTED, D.ERR_HOST_ABORT), f"{what}: first RUN completed {one}")
        if one.status == D.ST_OK:
            tally["finished"] += 1
            allowed = (D.ST_OK,)
        else:
            tally["aborted"] += 1
            allowed = (D.ST_OK, D.ST_BUSY)
        (first_written,) = await log.cq_response_of(first)
        (written,) = await log.cq_response_of(free.cookie)
        env.soft(
            two.status in allowed,
            f"{what}: first RUN {status_name(one.status)} (completion response at cycle {first_written}), "
            f"UNLOAD {status_name(two.status)} at {written}; allowed {[status_name(code) for code in allowed]}",
        )
        if one.status == D.ST_OK:
            seen = env.mem.read(dest.addr, dest.size)
            env.soft(seen == data, f"{what}: the finished run's copy differs from its source")

        # A freed handle takes no RUN until it is loaded again
        if two.status == D.ST_OK:
            probe = await _post_raw(env, run(handle, env.next_cookie()))
            after = (await _take(env, {probe}))[probe]
            env.soft(after.status == D.ST_BAD_HANDLE, f"{what}: RUN of the unloaded handle completed {after}, expected BAD_HANDLE")
            await reload(what)
        await wait_cq_settled(env)
        return f"{status_name(one.status)}/{status_name(two.status)}"

    # Sweep the ABORT over the run's end as the rerun case does
    lead = max(0, env.mem.read_latency + env.mem.write_latency - 24)
    step = 8 + lead // 16
    outcomes = await sweep_crossing(attempt, max(0, length - 160 - lead), length + 16, step, lambda outcome: outcome.split("/")[0])
    dut._log.info("ABORT delay and outcomes (first RUN / UNLOAD): %s", outcomes)
    env.soft({outcome.split("/")[0] for _, outcome in outcomes} == {"OK", "ABORTED"}, "the sweep did not cross the end of the run")
    finished = await env.read_counter(D.CNT_RUNS_FINISHED)
    aborted = await env.read_counter(D.CNT_ABORTS)
    env.soft(finished == tally["finished"], f"counter 2 (RUNS_FINISHED) is {finished}, expected {tally['finished']}")
    env.soft(aborted == tally["aborted"], f"counter 3 (ABORTS) is {aborted}, expected {tally['aborted']}")
    env.finish()


# Register access in the first cycle after the synchronized release


def _acceptance_delays(watch, channel, since):
    """(cycle valid rose, cycles until accepted) of every s_axil `channel` transfer from `since`."""
    valid, ready = f"s_axil_{channel}valid", f"s_axil_{channel}ready"
    delays = []
    rose = None
    previous = False
    for cycle, _, high in watch.samples:
        if cycle < since:
            continue
        now = valid in high
        if now and not previous:
            rose = cycle
        if now and ready in high and rose is not None:
            delays.append((rose, cycle - rose))
            rose = None
            now = False
        previous = now
    return delays


@top_test(cycles=100_000)
async def register_access_at_release(dut):
    """A read and a write held on s_axil from release are taken as in normal operation from the first cycle after the synchronized release."""
    name = "register_access_at_release"
    env = await start(dut, read_latency=16, write_latency=8)
    watch = ResetWatch(env)

    # Measure the acceptance of an idle read and write in normal operation
    watch.arm()
    await ClockCycles(dut.clk, 4)
    mark = env.cycle
    await env.read_reg(D.REG_ID)
    await ClockCycles(dut.clk, 8)
    await env.write_reg(D.REG_IRQ_DATA, 0x1234_5678)
    await ClockCycles(dut.clk, 8)
    normal = {channel: _acceptance_delays(watch, channel, mark) for channel in ("ar", "aw", "w")}
    watch.armed = False
    dut._log.info("%s: idle s_axil acceptance (cycle valid rose, cycles to acceptance): %s", name, normal)
    for channel, delays in normal.items():
        assert delays, f"{name}: no idle {channel.upper()} transfer seen"

    # Hold a read and a write from release and compare
    for round_index in range(3):
        await assert_reset(env, watch, cycles=4 + round_index)
        released = await release(env, watch, f"{name} {round_index}", Offers(messages=[], responses=[], completions=[]))
        for channel in ("ar", "aw", "w"):
            delays = _acceptance_delays(watch, channel, released)
            if not delays:
                env.soft(False, f"{name}: no {channel.upper()} transfer after release")
                continue
            rose, delay = delays[0]
            # Expect the idle latency from the first cycle after the synchronized release, two edges after rst_n rose
            expected = max(rose, released + 2) + normal[channel][0][1]
            env.soft(
                rose + delay == expected,
                f"{name}: {channel.upper()} held from cycle {rose - released} after release was accepted in cycle {rose + delay - released}, "
                f"expected {expected - released} (first cycle after the synchronized release is 2, idle acceptance takes {normal[channel][0][1]})",
            )
    env.finish()


# Reset while the tables are cleared after an earlier reset


@top_test(cycles=300_000)
async def reset_during_clear(dut):
    """Reset again early and late in the table clear that follows a reset; then a full exchange with the peer."""
    name = "reset_during_clear"
    bench = ProtocolBench(dut, name, busy=0.2, peer_busy=0.2)
    await bench.start()
    env = bench.env
    watch = ResetWatch(env)
    vertices, sends, links = _exchange(bench, 4, 0, send_tag=10, recv_tag=30)
    handle = await bench.load(vertices, sends)
    for op, _, _, _, _ in links:
        bench.post(op)
    _expect(bench, links)
    await bench.run_ok(handle)
    await bench.settle()
    bench.check_data()

    # Cut the clear short twice, with no access until the last release
    for into in (10, 2000):
        await assert_reset(env, watch, bench.transport)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        released = env.cycle
        await ClockCycles(dut.clk, into)
        issued = env.cycle
        status = await env.read_reg(D.REG_STATUS)
        env.soft(not status >> D.STATUS_READY_BIT & 1, f"{name}: STATUS.READY set {into} cycles after release (STATUS {status:#x})")
        problems = watch.check(name, released, issued, env.cycle + 1)
        for problem in problems:
            env.soft(False, problem)
        dut._log.info("%s: reset again %d cycles into the clear, STATUS %#x", name, into, status)
    await assert_reset(env, watch, bench.transport)
    board = new_board(bench, SECOND_INCARNATION)
    await release(env, watch, name, Offers(), bench.transport, board)
    await program(bench, SECOND_INCARNATION)

    # Run a fresh exchange on new tags
    vertices, sends, links = _exchange(bench, 6, 1, send_tag=40, recv_tag=60)
    handle = await bench.load(vertices, sends)
    env.soft(handle == 0, f"{name}: first load after reset got handle {handle}")
    for op, _, _, _, _ in links:
        bench.post(op)
    _expect(bench, links)
    await bench.run_ok(handle, limit=200_000)
    await bench.settle()
    await bench.finish(stale=None)


# STATUS while the tables are cleared


@top_test(cycles=60_000)
async def status_during_clear(dut):
    """STATUS read back to back from release: 0 until READY, then READY and XPORT_IDLE with nothing outstanding."""
    name = "status_during_clear"
    env = await start(dut, read_latency=16, write_latency=8)
    watch = ResetWatch(env)
    await assert_reset(env, watch)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = env.cycle
    env.model.reset()
    values = []
    while True:
        issued = env.cycle
        status = await env.read_reg(D.REG_STATUS)
        if not values or values[-1][1] != status:
            values.append((issued - released, status))
        if status >> D.STATUS_READY_BIT & 1:
            break
        if env.cycle - released > D.INIT_CYCLES + 200:
            raise AssertionError(f"{name}: STATUS.READY not set {D.INIT_CYCLES + 200} cycles after release")
    for _ in range(4):
        status = await env.read_reg(D.REG_STATUS)
        if values[-1][1] != status:
            values.append((env.cycle - released, status))
    dut._log.info("%s: STATUS values by cycle after release: %s", name, [(cycle, hex(value)) for cycle, value in values])
    ready = 1 << D.STATUS_READY_BIT | 1 << D.STATUS_XPORT_IDLE_BIT
    for cycle, value in values:
        if value >> D.STATUS_READY_BIT & 1:
            env.soft(value == ready, f"{name}: STATUS {value:#x} from cycle {cycle} after release, expected {ready:#x} (READY and XPORT_IDLE)")
        else:
            env.soft(value == 0, f"{name}: STATUS {value:#x} from cycle {cycle} after release while READY is 0, expected 0")
    watch.armed = False
    env.finish()
