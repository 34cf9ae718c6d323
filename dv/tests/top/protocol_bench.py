"""Rendezvous protocol through mdo_coe_top with an emulated peer."""

import random

from cocotb.triggers import ClockCycles

from mdo_defs import D, error_name, status_name
from mdo_env import DATA_BASE, SQ_BASE, TopEnv, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import SQE_BYTES, run
from mdo_transport import EngineTransport, Fabric, PeerEndpoint
from model.memory import SparseBytes
from model.protocol import (
    ACK,
    FIN,
    FIN_ACK,
    RCV_RDY,
    SND_RDY,
    STALE,
    UNMATCHED,
    Communicator,
    EngineScoreboard,
    FaultPlan,
    PeerRank,
    RecvOp,
    SendOp,
    pieces,
)

ENGINE = 10
PEER = 11
INCARNATION = 5
PEER_INCARNATION = 9

# Engine buffers in host memory and the peer's buffers in its own memory
SEND_BASE = DATA_BASE
RECV_BASE = DATA_BASE + 0x10_0000
AREA_BYTES = 0x10_0000
PEER_SEND_BASE = 0x8000_0000
PEER_RECV_BASE = 0x9000_0000
BACKGROUND = 0xA5


def pattern(seed, length):
    rand = random.Random(seed)
    return bytes(rand.getrandbits(8) for _ in range(length))


class ProtocolBench:
    """One engine (peer 10, rank 0) and one emulated peer (peer 11, rank 1) on communicator 0."""

    def __init__(self, dut, name, busy=0.2, peer_busy=0.3, ctl_credits=64, bulk_credits=192, faults=None, aborts=False):
        self.dut = dut
        self.name = name
        self.rng = random.Random(name)
        self.env = TopEnv(dut)
        self.log = self.env.log
        self.busy = busy
        self.peer_busy = peer_busy
        self.ctl_credits = ctl_credits
        self.bulk_credits = bulk_credits
        self.faults = faults or FaultPlan()
        self.engine_comms = {0: Communicator(0, [ENGINE, PEER])}
        self.peer_comms = {0: Communicator(1, [ENGINE, PEER])}
        self.board = EngineScoreboard(ENGINE, self.engine_comms, incarnation=INCARNATION, aborts=aborts, sends=[])
        self.images = {}
        self.peer_names = []
        self.pairs = []
        self.fabric = None

    @property
    def clock(self):
        return self.dut.clk

    async def start(self):
        env = self.env
        await env.reset()
        await env.write_reg(D.REG_INCARNATION, INCARNATION)
        await env.setup_rings()
        await env.set_comm(0, 2, 0, 0)
        await env.set_peer(0, ENGINE)
        await env.set_peer(1, PEER)
        await env.write_reg(D.REG_CTL_CREDITS, self.ctl_credits)
        await env.write_reg(D.REG_BULK_CREDITS, self.bulk_credits)

        # Attach the transport to the streams that TopEnv already drives
        self.fabric = Fabric(self.clock, seed=self.rng.random(), faults=self.faults)
        streams = {"wr": env.wr_sink, "ctl": env.ctl_sink, "cpl": env.cpl_source, "ctl_in": env.ctl_source, "rxd": env.rxd_source}
        self.transport = EngineTransport(self.dut, ENGINE, self.fabric, env.mem, streams=streams, seed=self.rng.random(), busy=self.busy, faults=self.faults)
        self.transport.watch(self.board)
        await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
        assert self.transport.load_credits(self.ctl_credits, self.bulk_credits), "credit load refused by the transport model"

        self.rank = PeerRank(PEER, self.peer_comms, SparseBytes(), incarnation=PEER_INCARNATION)
        self.peer = PeerEndpoint(self.rank, self.fabric, seed=self.rng.random(), busy=self.peer_busy)
        self.log.info("%s: engine ready, credits %d control %d bulk", self.name, self.ctl_credits, self.bulk_credits)

    # Engine schedules

    def engine_send(self, tag, length, offset, data_seed):
        """SEND vertex from the engine's send area, with its data placed in host memory."""
        data = pattern(data_seed, length)
        self.env.write_host(SEND_BASE + offset, data)
        vertex = Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=offset, length=length, comm=0, rank=1, tag=tag)
        return vertex, SendOp(0, 1, tag, length, SEND_BASE + offset), data

    def engine_recv(self, tag, length, offset):
        """RECV vertex into the engine's receive area, which is filled with the background first."""
        self.env.write_host(RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        return Vertex(opcode=D.OPC_RECV, buf_b=1, off_b=offset, length=length, comm=0, rank=1, tag=tag)

    async def load(self, vertices, sends, chain=False):
        image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES)])
        for vertex in vertices:
            image.add(vertex)
        if chain:
            image.root = [0]
            for index in range(len(vertices) - 1):
                image.vertices[index].succ = [index + 1]
        else:
            image.root = list(range(len(vertices)))
        handle = await self.env.load(image)
        self.images[handle] = list(sends)
        self.log.info("%s: loaded handle %d with %d vertices", self.name, handle, len(vertices))
        return handle

    async def start_run(self, handle):
        """Post RUN outside the engine model, which does not cover SEND and RECV."""
        env = self.env
        cookie = env.next_cookie()
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, run(handle, cookie).encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        self.board.expected_sends.extend(self.images[handle])
        await env.doorbell()
        self.log.info("%s: RUN of handle %d posted (cookie %#x)", self.name, handle, cookie)
        return cookie

    async def wait_runs(self, expected, limit=100_000):
        """Take one completion per cookie in `expected` (cookie: (status, error)), in any order."""
        env = self.env
        seen = {}
        while len(seen) < len(expected):
            cqe = await env.next_completion(limit)
            await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
            if cqe.cookie not in expected or cqe.cookie in seen:
                raise AssertionError(f"unexpected completion {cqe}")
            status, error = expected[cqe.cookie]
            env.soft(cqe.opcode == D.CMD_RUN, f"completion {cqe} is not of a RUN")
            env.soft(
                (cqe.status, cqe.error) == (status, error),
                f"RUN cookie {cqe.cookie:#x} completed {status_name(cqe.status)} {error_name(cqe.error)}, expected {status_name(status)} {error_name(error)}",
            )
            seen[cqe.cookie] = cqe
            self.log.info("%s: %s", self.name, cqe)
        return seen

    async def run_ok(self, handle, limit=100_000):
        cookie = await self.start_run(handle)
        await self.wait_runs({cookie: (D.ST_OK, 0)}, limit)

    # Peer operations

    def peer_send(self, name, tag, length, data_seed, offset=0, post=True):
        data = pattern(data_seed, length)
        self.rank.memory.write(PEER_SEND_BASE + offset, data)
        op = SendOp(0, 0, tag, length, PEER_SEND_BASE + offset, name=name)
        if post:
            self.rank.post_send(op)
            self.peer_names.append(name)
        return op, data

    def peer_recv(self, name, tag, length, offset=0, post=True):
        self.rank.memory.write(PEER_RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        op = RecvOp(0, 0, tag, length, PEER_RECV_BASE + offset, name=name)
        if post:
            self.rank.post_receive(op)
            self.peer_names.append(name)
        return op

    def post(self, op):
        if isinstance(op, SendOp):
            self.rank.post_send(op)
        else:
            self.rank.post_receive(op)
        self.peer_names.append(op.name)

    def emit(self, kind, name):
        """Send one pending message of a named peer operation now, ahead of the rest."""
        engine = self.rank.engine
        dst, message = engine.emit(engine.find(kind, name))
        self.fabric.send(PEER, dst, message)
        self.log.info("%s: peer sends %s", self.name, message)
        return message

    def inject(self, message):
        """Deliver a copy of a message from the peer to the engine."""
        self.fabric.send(PEER, ENGINE, message)
        self.log.info("%s: injected %s", self.name, message)

    # Expected data

    def expect_engine_recv(self, offset, length, data):
        """The engine's receive at offset got `data`; the rest up to `length` keeps the background."""
        self.pairs.append(("host", RECV_BASE + offset, data, length))

    def expect_peer_recv(self, offset, length, data):
        self.pairs.append(("peer", PEER_RECV_BASE + offset, data, length))

    def check_data(self):
        for where, addr, data, length in self.pairs:
            memory = self.env.mem if where == "host" else self.rank.memory
            seen = memory.read(addr, length)
            want = data + bytes([BACKGROUND]) * (length - len(data))
            if seen != want:
                first = next(i for i in range(length) if seen[i] != want[i])
                self.env.soft(False, f"{where} memory at {addr:#x}: byte {first} is {seen[first]:#04x}, expected {want[first]:#04x}")
            else:
                self.log.info("%s: %s data at %#x correct (%d bytes)", self.name, where, addr, len(data))
        self.pairs.clear()

    # Waiting

    async def wait_for(self, condition, what, limit=20_000):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start > limit:
                raise AssertionError(f"{self.name}: {what} not seen within {limit} cycles; {self.state()}")
            await ClockCycles(self.clock, 4)

    def outbound(self, kind):
        return [entry[2] for entry in self.board.log if entry[0] == "out" and entry[2].kind == kind]

    def inbound(self, kind):
        return [entry[2] for entry in self.board.log if entry[0] == "in" and entry[2].kind == kind]

    def peer_events(self, kind):
        return [event for event in self.rank.engine.events if event[0] == kind]

    def peer_done(self):
        done = {event[1] for event in self.rank.completed()}
        return all(name in done for name in self.peer_names)

    def state(self):
        return (
            f"peer owes {self.rank.engine.owed_summary()}, peer done {[e[1] for e in self.rank.completed()]} of {self.peer_names}, "
            f"transport outstanding {sorted(self.transport.ledger.outstanding)}, fabric quiet {self.fabric.quiet()}, "
            f"{self.transport.sent_messages} messages out, {self.transport.received_messages} in"
        )

    async def settle(self, limit=40_000):
        """Wait until every peer operation completed and nothing is in flight."""
        await self.wait_for(lambda: self.peer_done() and self.fabric.quiet() and self.peer.settled() and self.transport.idle(), "settled", limit)
        await ClockCycles(self.clock, 200)
        self.env.soft(self.fabric.quiet() and self.transport.idle(), f"traffic after settling: {self.state()}")

    async def counter(self, index):
        return await self.env.read_counter(index)

    async def finish(self, stale=None):
        """Scoreboard, transport, peer and counter checks; then fail on any error."""
        env = self.env
        self.check_data()
        for problem in self.board.finish():
            env.soft(False, f"scoreboard: {problem}")
        for problem in self.transport.problems():
            env.soft(False, f"transport: {problem}")
        for problem in self.rank.engine.errors:
            env.soft(False, f"peer: {problem}")
        want = self.board.expected_counters()[STALE] if stale is None else stale
        if want is not None:
            seen = await self.counter(D.CNT_STALE_DROPS)
            env.soft(seen == want, f"counter 4 (stale drops) is {seen}, expected {want}")
        self.log.info(
            "%s: %d messages out, %d in, %d work requests, scoreboard stale %d",
            self.name,
            self.transport.sent_messages,
            self.transport.received_messages,
            self.transport.ledger.issued,
            self.board.stale,
        )
        env.finish(transport_idle=False)


# Single send and single receive, both arrival orders


async def _one_send(dut, name, peer_first):
    bench = ProtocolBench(dut, name)
    await bench.start()
    vertex, send, data = bench.engine_send(tag=1, length=3000, offset=0x100, data_seed=f"{name}-send")
    handle = await bench.load([vertex], [send])
    receive = bench.peer_recv("R", tag=1, length=4096, offset=0x80, post=False)

    if peer_first:
        # RCV_RDY reaches the engine before the send is posted and is dropped
        bench.post(receive)
        await bench.wait_for(lambda: bench.transport.received_messages >= 1, "RCV_RDY at the engine")
        await ClockCycles(bench.clock, 300)
        dropped = await bench.counter(D.CNT_UNMATCHED_DROPS)
        bench.env.soft(dropped == 1, f"counter 5 is {dropped} after a RCV_RDY with no send, expected 1")
        await bench.run_ok(handle)
    else:
        # SND_RDY reaches the peer first and is dropped; the RCV_RDY then gets an ACK
        cookie = await bench.start_run(handle)
        await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] >= 1, "SND_RDY dropped at the peer")
        bench.post(receive)
        await bench.wait_runs({cookie: (D.ST_OK, 0)})
        bench.env.soft(len(bench.outbound(ACK)) == 1, f"engine sent {len(bench.outbound(ACK))} ACKs, expected 1")
    await bench.settle()
    bench.expect_peer_recv(0x80, 4096, data)
    await bench.finish()


@top_test(cycles=200_000)
async def send_peer_receive_first(dut):
    await _one_send(dut, "send_peer_receive_first", True)


@top_test(cycles=200_000)
async def send_peer_receive_later(dut):
    await _one_send(dut, "send_peer_receive_later", False)


async def _one_receive(dut, name, peer_first):
    bench = ProtocolBench(dut, name)
    await bench.start()
    handle = await bench.load([bench.engine_recv(tag=2, length=4096, offset=0x80)], [])
    send, data = bench.peer_send("S", tag=2, length=3500, data_seed=f"{name}-peer", offset=0x40, post=False)

    if peer_first:
        # SND_RDY reaches the engine before the receive is posted and is dropped
        bench.post(send)
        await bench.wait_for(lambda: bench.transport.received_messages >= 1, "SND_RDY at the engine")
        await ClockCycles(bench.clock, 300)
        dropped = await bench.counter(D.CNT_UNMATCHED_DROPS)
        bench.env.soft(dropped == 1, f"counter 5 is {dropped} after a SND_RDY with no receive, expected 1")
        await bench.run_ok(handle)
        bench.env.soft(len(bench.inbound(ACK)) >= 1, "the receive did not start from an ACK")
    else:
        # RCV_RDY reaches the peer first and is dropped; the later SND_RDY starts the receive
        cookie = await bench.start_run(handle)
        await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] >= 1, "RCV_RDY dropped at the peer")
        bench.post(send)
        await bench.wait_runs({cookie: (D.ST_OK, 0)})
        dropped = await bench.counter(D.CNT_UNMATCHED_DROPS)
        bench.env.soft(dropped == 0, f"counter 5 is {dropped}, expected 0")
    await bench.settle()
    bench.expect_engine_recv(0x80, 4096, data)
    reads = sorted((read["local"], read["length"]) for read in bench.board.reads.values())
    want = sorted((local, size) for _, local, _, size in pieces(RECV_BASE + 0x80, PEER_SEND_BASE + 0x40, 3500))
    bench.env.soft(reads == want, f"RDMA reads {reads}, expected the 2 KB pieces {want}")
    await bench.finish()


@top_test(cycles=200_000)
async def receive_peer_send_first(dut):
    await _one_receive(dut, "receive_peer_send_first", True)


@top_test(cycles=200_000)
async def receive_peer_send_later(dut):
    await _one_receive(dut, "receive_peer_send_later", False)


# Many transfers with back-pressure


def _exchange(bench, count, run_index, send_tag=10, recv_tag=30):
    """One schedule of `count` sends and `count` receives, and the peer's side of each.

    Returns the vertices, the expected announcements and links of
    (peer operation, where, offset, length, data) for the data checks.
    """
    rand = bench.rng
    vertices = []
    sends = []
    links = []
    offset = 0
    for index in range(count):
        length = rand.choice([rand.randint(1, 300), rand.randint(128, 2048), rand.randint(2049, 6000)])
        vertex, send, data = bench.engine_send(send_tag + index, length, offset, f"{bench.name}-{run_index}-e{index}")
        vertices.append(vertex)
        sends.append(send)
        peer_length = length + rand.choice([0, 0, rand.randint(1, 700)])
        peer_offset = index * 0x4000 + rand.choice([0, 0x80, 0x700])
        op = bench.peer_recv(f"R{run_index}.{index}", send_tag + index, peer_length, peer_offset, post=False)
        links.append((op, "peer", peer_offset, peer_length, data))
        offset += (length + 0xFF) // 0x80 * 0x80
    for index in range(count):
        length = rand.randint(1, 6000)
        recv_length = length + rand.choice([0, rand.randint(1, 500)])
        recv_offset = index * 0x4000 + rand.choice([0, 0x80, 0x780])
        vertices.append(bench.engine_recv(recv_tag + index, recv_length, recv_offset))
        op, data = bench.peer_send(f"S{run_index}.{index}", recv_tag + index, length, f"{bench.name}-{run_index}-p{index}", index * 0x2000, post=False)
        links.append((op, "host", recv_offset, recv_length, data))
    rand.shuffle(vertices)
    return vertices, sends, links


def _expect(bench, links):
    for _, where, offset, length, data in links:
        if where == "peer":
            bench.expect_peer_recv(offset, length, data)
        else:
            bench.expect_engine_recv(offset, length, data)


def _exchange_again(bench, links, run_index):
    """Fresh peer data and cleared destinations for a rerun of one schedule."""
    again = []
    for op, where, offset, length, data in links:
        name = f"{op.name[0]}{run_index}.{op.name.split('.')[1]}"
        if isinstance(op, SendOp):
            data = pattern(f"{bench.name}-{name}", op.length)
            bench.rank.memory.write(op.addr, data)
            bench.env.write_host(RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
            op = SendOp(op.comm, op.rank, op.tag, op.length, op.addr, name=name)
        else:
            bench.rank.memory.write(op.addr, bytes([BACKGROUND]) * (op.length + 256))
            op = RecvOp(op.comm, op.rank, op.tag, op.length, op.addr, name=name)
        again.append((op, where, offset, length, data))
    return again


async def _many(dut, name, busy):
    bench = ProtocolBench(dut, name, busy=busy, peer_busy=busy)
    await bench.start()
    vertices, sends, links = _exchange(bench, 8, 0)
    handle = await bench.load(vertices, sends)

    # Run twice, so every slot is reused and its generation checked
    for run_index in range(2):
        if run_index:
            links = _exchange_again(bench, links, run_index)
        _expect(bench, links)
        cookie = await bench.start_run(handle)
        for op, *_ in links:
            await ClockCycles(bench.clock, bench.rng.randint(0, 60))
            bench.post(op)
        await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=200_000)
        await bench.settle()
        bench.check_data()
        bench.log.info("%s: run %d of 16 transfers complete", name, run_index)
    await bench.finish()


@top_test(cycles=600_000)
async def many_transfers_backpressure(dut):
    await _many(dut, "many_transfers_backpressure", 0.5)


@top_test(cycles=600_000)
async def many_transfers_heavy_backpressure(dut):
    await _many(dut, "many_transfers_heavy_backpressure", 0.8)


# DR-01: duplicate SND_RDY


async def _duplicate(dut, name, by_ack):
    """Two receives of one envelope posted, then one send announced twice and again after its start."""
    faults = FaultPlan()
    if not by_ack:
        # Drop the engine's RCV_RDYs so that only the peer's SND_RDY copies start transfers
        faults.add("drop", lambda src, dst, m: src == ENGINE and m.kind == RCV_RDY, count=2)
    bench = ProtocolBench(dut, name, faults=faults)
    await bench.start()
    first = bench.engine_recv(tag=30, length=2048, offset=0)
    second = bench.engine_recv(tag=30, length=2048, offset=0x4000)
    handle = await bench.load([first, second], [])
    bench.peer.hold = True
    _, data_one = bench.peer_send("S1", tag=30, length=1500, data_seed=f"{name}-one")

    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) == 2, "both receives posted")
    if by_ack:
        await bench.wait_for(lambda: len(bench.peer_events("answer")) == 1, "RCV_RDY answered by S1")
    await ClockCycles(bench.clock, 200)
    posted = [message.recv_key for message in bench.outbound(RCV_RDY)]

    # Keep s_axis_ctl free of gaps so that the copies arrive on consecutive cycles
    bench.env.ctl_source.clear_pause_generator()
    if by_ack:
        message = bench.emit(ACK, "S1")
        bench.emit(SND_RDY, "S1")
    else:
        message = bench.emit(SND_RDY, "S1")
        bench.inject(message)
    await bench.wait_for(lambda: bench.board.reads, "RDMA read of S1")
    bench.inject(message)
    await ClockCycles(bench.clock, 600)
    reads = len(bench.board.reads)
    bench.env.soft(reads == 1, f"{reads} RDMA reads after three announcements of S1, expected 1")

    # S1 completes one receive and the other stays posted
    bench.peer.hold = False
    await bench.wait_for(lambda: "S1" in {e[1] for e in bench.rank.completed()}, "S1 completion")
    await ClockCycles(bench.clock, 1000)
    bench.env.soft(len(bench.board.reads) == 1, f"{len(bench.board.reads)} RDMA reads before S2, expected 1")
    _, data_two = bench.peer_send("S2", tag=30, length=1800, data_seed=f"{name}-two")
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()

    # Each receive got exactly one of the two sends
    got = [bench.env.mem.read(RECV_BASE, 2048), bench.env.mem.read(RECV_BASE + 0x4000, 2048)]
    pad = bytes([BACKGROUND])
    one = data_one + pad * (2048 - len(data_one))
    two = data_two + pad * (2048 - len(data_two))
    bench.env.soft(sorted(got) == sorted([one, two]), "the two receives do not hold S1 and S2 once each")
    bench.log.info("%s: RCV_RDY order %s, receive at offset 0 got %s", name, posted, "S1" if got[0] == one else "S2")
    await bench.finish()


@top_test(cycles=300_000)
async def duplicate_snd_rdy(dut):
    await _duplicate(dut, "duplicate_snd_rdy", False)


@top_test(cycles=300_000)
async def duplicate_ack_and_snd_rdy(dut):
    await _duplicate(dut, "duplicate_ack_and_snd_rdy", True)


# DR-02: ACK overtaking order


@top_test(cycles=300_000)
async def dr02_ack_order(dut):
    bench = ProtocolBench(dut, "dr02_ack_order")
    await bench.start()
    offsets = [0, 0x4000, 0x8000]
    handles = []
    for index, offset in enumerate(offsets):
        handles.append(await bench.load([bench.engine_recv(tag=40, length=2048, offset=offset)], []))
    bench.peer.hold = True

    # R1 posted while the peer has no send: its RCV_RDY is dropped there
    cookies = [await bench.start_run(handles[0])]
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 1, "RCV_RDY(R1) dropped at the peer")
    _, data_one = bench.peer_send("S1", tag=40, length=2000, data_seed="dr02-one")
    _, data_two = bench.peer_send("S2", tag=40, length=1200, data_seed="dr02-two", offset=0x1000)

    # R2 and R3 posted: S1 answers R2 and S2 answers R3, both with ACK
    cookies.append(await bench.start_run(handles[1]))
    await bench.wait_for(lambda: len(bench.peer_events("answer")) == 1, "RCV_RDY(R2) answered")
    cookies.append(await bench.start_run(handles[2]))
    await bench.wait_for(lambda: len(bench.peer_events("answer")) == 2, "RCV_RDY(R3) answered")

    # SND_RDY(S1), ACK(S1, R2), ACK(S2, R3) in this order
    bench.emit(SND_RDY, "S1")
    bench.emit(ACK, "S1")
    bench.emit(ACK, "S2")
    await bench.wait_for(lambda: len(bench.board.reads) >= 2, "two transfers started")
    await ClockCycles(bench.clock, 500)
    bench.env.soft(len(bench.board.reads) == 2, f"{len(bench.board.reads)} RDMA reads, expected 2 (R1 from S1, R2 from S2)")
    bench.peer.hold = False
    await bench.wait_runs({cookies[0]: (D.ST_OK, 0), cookies[1]: (D.ST_OK, 0)})
    await bench.wait_for(lambda: {"S1", "S2"} <= {e[1] for e in bench.rank.completed()}, "S1 and S2 completions")
    bench.expect_engine_recv(offsets[0], 2048, data_one)
    bench.expect_engine_recv(offsets[1], 2048, data_two)
    bench.check_data()

    # R3 is still posted and takes the next send
    _, data_three = bench.peer_send("S3", tag=40, length=700, data_seed="dr02-three", offset=0x2000)
    await bench.wait_runs({cookies[2]: (D.ST_OK, 0)})
    await bench.settle()
    bench.expect_engine_recv(offsets[2], 2048, data_three)
    await bench.finish()


# Stale FIN and FIN_ACK


@top_test(cycles=300_000)
async def stale_fin_and_fin_ack(dut):
    bench = ProtocolBench(dut, "stale_fin_and_fin_ack")
    await bench.start()
    vertex, send, data = bench.engine_send(tag=50, length=1024, offset=0, data_seed="stale-e0")
    handle = await bench.load([vertex, bench.engine_recv(tag=51, length=1024, offset=0)], [send])
    bench.peer_recv("R0", tag=50, length=1024)
    _, peer_data = bench.peer_send("S0", tag=51, length=1024, data_seed="stale-p0")
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_peer_recv(0, 1024, data)
    bench.expect_engine_recv(0, 1024, peer_data)
    bench.check_data()

    # Late copies of the FIN and FIN_ACK after both slots were freed
    (fin,) = bench.inbound(FIN)
    (fin_ack,) = bench.inbound(FIN_ACK)
    old_send = bench.outbound(SND_RDY)[0]
    old_recv = bench.outbound(RCV_RDY)[0]
    bench.inject(fin)
    bench.inject(fin_ack)
    await ClockCycles(bench.clock, 400)
    stale = await bench.counter(D.CNT_STALE_DROPS)
    bench.env.soft(stale == 2, f"counter 4 is {stale} after a late FIN and FIN_ACK, expected 2")

    # Rerun: both slots live again while the old messages arrive once more
    bench.peer.hold = True
    data = pattern("stale-e1", 1024)
    bench.env.write_host(SEND_BASE, data)
    bench.env.write_host(RECV_BASE, bytes([BACKGROUND]) * 1280)
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 2, "SND_RDY and RCV_RDY dropped at the peer")
    new_send = bench.outbound(SND_RDY)[-1]
    new_recv = bench.outbound(RCV_RDY)[-1]
    bench.log.info(
        "stale_fin_and_fin_ack: send slot %d.%#x -> %d.%#x, receive slot %d.%#x -> %d.%#x",
        old_send.snd_slot, old_send.snd_gen, new_send.snd_slot, new_send.snd_gen,
        old_recv.rcv_slot, old_recv.rcv_gen, new_recv.rcv_slot, new_recv.rcv_gen,
    )
    bench.inject(fin)
    bench.inject(fin_ack)
    await ClockCycles(bench.clock, 400)
    stale = await bench.counter(D.CNT_STALE_DROPS)
    bench.env.soft(stale == 4, f"counter 4 is {stale} after the second late FIN and FIN_ACK, expected 4")
    bench.env.soft(len(bench.outbound(FIN_ACK)) == 1, f"{len(bench.outbound(FIN_ACK))} FIN_ACKs sent, expected 1 (the stale FIN must get none)")
    bench.env.soft(len(bench.board.reads) == 1, "the stale messages started or ended a transfer")

    # Now let the transfers of the rerun happen
    bench.peer.hold = False
    bench.peer_recv("R1", tag=50, length=1024)
    _, peer_data = bench.peer_send("S1", tag=51, length=1000, data_seed="stale-p1")
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()
    bench.expect_peer_recv(0, 1024, data)
    bench.expect_engine_recv(0, 1024, peer_data)
    await bench.finish(stale=4)


# One control credit with held completions


@top_test(cycles=600_000)
async def control_credit_one(dut):
    faults = FaultPlan().add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=10_000, cycles=120)
    bench = ProtocolBench(dut, "control_credit_one", ctl_credits=1, bulk_credits=2, faults=faults)
    await bench.start()
    vertices, sends, links = _exchange(bench, 4, 0, send_tag=60, recv_tag=70)
    handle = await bench.load(vertices, sends)
    _expect(bench, links)
    cookie = await bench.start_run(handle)
    for op, *_ in links:
        bench.post(op)
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=300_000)
    await bench.settle(limit=100_000)
    await bench.finish()


# Truncation


@top_test(cycles=300_000)
async def truncated_receive(dut):
    bench = ProtocolBench(dut, "truncated_receive", aborts=True)
    await bench.start()
    handle = await bench.load([bench.engine_recv(tag=80, length=1024, offset=0)], [])
    bench.peer_send("S0", tag=80, length=2048, data_seed="trunc-long")
    cookie = await bench.start_run(handle)
    await bench.wait_runs({cookie: (D.ST_ABORTED, D.ERR_TRUNCATED)})
    await bench.settle()

    # No data moved, the peer send completed, the late FIN_ACK hit a freed slot
    bench.env.soft(not bench.board.reads, f"{len(bench.board.reads)} RDMA reads for a truncated receive")
    bench.expect_engine_recv(0, 1024 + 128, b"")
    bench.check_data()
    bench.env.soft(len(bench.outbound(FIN)) == 1, f"{len(bench.outbound(FIN))} FINs for the truncated receive, expected 1")
    aborts = await bench.counter(D.CNT_ABORTS)
    bench.env.soft(aborts == 1, f"counter 3 is {aborts}, expected 1")
    stale = await bench.counter(D.CNT_STALE_DROPS)
    bench.env.soft(stale == 1, f"counter 4 is {stale}, expected 1 (FIN_ACK after the aborted receive was freed)")

    # A rerun with a send that fits completes
    _, data = bench.peer_send("S1", tag=80, length=1000, data_seed="trunc-fit")
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_engine_recv(0, 1024, data)
    await bench.finish(stale=1)
