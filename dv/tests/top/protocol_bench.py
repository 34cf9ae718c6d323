"""Rendezvous protocol through mdo_coe_top with an emulated peer."""

import random


from mdo_clock import ClockCycles
from mdo_defs import D, error_name, status_name
from mdo_env import DATA_BASE, SQ_BASE, TopEnv, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import SQE_BYTES, abort, run
from mdo_transport import EngineTransport, Fabric, PeerEndpoint
from model.memory import SparseBytes
from model.protocol import (
    ACK,
    FIN,
    FIN_ACK,
    RCV_CANCEL,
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
    """The engine (peer 10, rank 0) and emulated peers (peer 10 + r, rank r) on communicator 0."""

    def __init__(self, dut, name, busy=0.2, peer_busy=0.3, ctl_credits=64, bulk_credits=192, faults=None, aborts=False, peers=1):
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
        self.members = [ENGINE + rank for rank in range(peers + 1)]
        self.engine_comms = {0: Communicator(0, self.members)}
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
        await env.set_comm(0, len(self.members), 0, 0)
        for rank, peer in enumerate(self.members):
            await env.set_peer(rank, peer)
        await env.write_reg(D.REG_CTL_CREDITS, self.ctl_credits)
        await env.write_reg(D.REG_BULK_CREDITS, self.bulk_credits)

        # Attach the transport to the streams that TopEnv already drives
        self.fabric = Fabric(self.clock, seed=self.rng.random(), faults=self.faults)
        streams = {"wr": env.wr_sink, "ctl": env.ctl_sink, "cpl": env.cpl_source, "ctl_in": env.ctl_source, "rxd": env.rxd_source}
        self.transport = EngineTransport(self.dut, ENGINE, self.fabric, env.mem, streams=streams, seed=self.rng.random(), busy=self.busy, faults=self.faults)
        self.transport.watch(self.board)
        await env.write_reg(D.REG_CONTROL, 1 << D.CONTROL_ENABLE_BIT | 1 << D.CONTROL_CREDIT_LOAD_BIT)
        assert self.transport.load_credits(self.ctl_credits, self.bulk_credits), "credit load refused by the transport model"

        self.ranks = {}
        self.endpoints = {}
        for rank, peer in enumerate(self.members[1:], start=1):
            self.ranks[rank] = PeerRank(peer, {0: Communicator(rank, self.members)}, SparseBytes(), incarnation=PEER_INCARNATION)
            self.endpoints[rank] = PeerEndpoint(self.ranks[rank], self.fabric, seed=self.rng.random(), busy=self.peer_busy)
        self.rank = self.ranks[1]
        self.peer = self.endpoints[1]
        self.log.info("%s: engine ready, credits %d control %d bulk", self.name, self.ctl_credits, self.bulk_credits)

    # Engine schedules

    def engine_send(self, tag, length, offset, data_seed):
        """SEND vertex from the engine's send area, with its data placed in host memory."""
        data = pattern(data_seed, length)
        self.env.write_host(SEND_BASE + offset, data)
        vertex = Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=offset, length=length, comm=0, rank=1, tag=tag)
        return vertex, SendOp(0, 1, tag, length, SEND_BASE + offset), data

    def engine_recv(self, tag, length, offset, rank=1, any_source=False, any_tag=False):
        """RECV vertex into the engine's receive area, which is filled with the background first."""
        self.env.write_host(RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        return Vertex(opcode=D.OPC_RECV, buf_b=1, off_b=offset, length=length, comm=0, rank=rank, tag=0 if any_tag else tag, any_source=any_source, any_tag=any_tag)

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

    async def start_abort(self, handle):
        """Post ABORT of a handle; its own completion is OK."""
        env = self.env
        cookie = env.next_cookie()
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, abort(handle, cookie).encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        await env.doorbell()
        self.log.info("%s: ABORT of handle %d posted (cookie %#x)", self.name, handle, cookie)
        return cookie

    async def wait_runs(self, expected, limit=100_000, aborts=()):
        """Take one completion per cookie in `expected` (cookie: (status, error)), in any order.

        Cookies in `aborts` belong to ABORT commands, all others to RUNs.
        """
        env = self.env
        seen = {}
        while len(seen) < len(expected):
            cqe = await env.next_completion(limit)
            await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
            if cqe.cookie not in expected or cqe.cookie in seen:
                raise AssertionError(f"unexpected completion {cqe}")
            status, error = expected[cqe.cookie]
            want = D.CMD_ABORT if cqe.cookie in aborts else D.CMD_RUN
            env.soft(cqe.opcode == want, f"completion {cqe} is not of the command posted")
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

    def peer_send(self, name, tag, length, data_seed, offset=0, post=True, rank=1):
        data = pattern(data_seed, length)
        self.ranks[rank].memory.write(PEER_SEND_BASE + offset, data)
        op = SendOp(0, 0, tag, length, PEER_SEND_BASE + offset, name=name)
        if post:
            self.post(op, rank)
        return op, data

    def peer_recv(self, name, tag, length, offset=0, post=True, rank=1):
        self.ranks[rank].memory.write(PEER_RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        op = RecvOp(0, 0, tag, length, PEER_RECV_BASE + offset, name=name)
        if post:
            self.post(op, rank)
        return op

    def post(self, op, rank=1):
        if isinstance(op, SendOp):
            self.ranks[rank].post_send(op)
        else:
            self.ranks[rank].post_receive(op)
        self.peer_names.append((rank, op.name))

    def emit(self, kind, name, rank=1):
        """Send one pending message of a named peer operation now, ahead of the rest."""
        engine = self.ranks[rank].engine
        dst, message = engine.emit(engine.find(kind, name))
        self.fabric.send(self.members[rank], dst, message)
        self.log.info("%s: rank %d sends %s", self.name, rank, message)
        return message

    def inject(self, message, rank=1):
        """Deliver a copy of a message from a peer to the engine."""
        self.fabric.send(self.members[rank], ENGINE, message)
        self.log.info("%s: injected %s", self.name, message)

    def hold(self, value):
        for endpoint in self.endpoints.values():
            endpoint.hold = value

    # Expected data

    def expect_engine_recv(self, offset, length, data):
        """The engine's receive at offset got `data`; the rest up to `length` keeps the background."""
        self.pairs.append(("host", RECV_BASE + offset, data, length))

    def expect_peer_recv(self, offset, length, data, rank=1):
        self.pairs.append((rank, PEER_RECV_BASE + offset, data, length))

    def received(self, offset, length, candidates):
        """Which of `candidates` (name: data) the engine's receive at offset holds, or None."""
        seen = self.env.mem.read(RECV_BASE + offset, length)
        for name, data in candidates.items():
            if seen == data + bytes([BACKGROUND]) * (length - len(data)):
                return name
        return None

    def check_data(self):
        for where, addr, data, length in self.pairs:
            memory = self.env.mem if where == "host" else self.ranks[where].memory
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

    def peer_events(self, kind, rank=1):
        return [event for event in self.ranks[rank].engine.events if event[0] == kind]

    def peer_completed(self, rank=1):
        return {event[1] for event in self.ranks[rank].completed()}

    def peer_done(self):
        return all(name in self.peer_completed(rank) for rank, name in self.peer_names)

    def state(self):
        owed = {rank: peer.engine.owed_summary() for rank, peer in self.ranks.items()}
        done = {rank: sorted(self.peer_completed(rank)) for rank in self.ranks}
        return (
            f"peers owe {owed}, peers done {done} of {self.peer_names}, "
            f"transport outstanding {sorted(self.transport.ledger.outstanding)}, fabric quiet {self.fabric.quiet()}, "
            f"{self.transport.sent_messages} messages out, {self.transport.received_messages} in"
        )

    async def settle(self, limit=40_000):
        """Wait until every peer operation completed and nothing is in flight."""
        await self.wait_for(
            lambda: self.peer_done() and self.fabric.quiet() and all(e.settled() for e in self.endpoints.values()) and self.transport.idle(), "settled", limit
        )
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
        for rank, peer in self.ranks.items():
            for problem in peer.engine.errors:
                env.soft(False, f"rank {rank}: {problem}")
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

    # Keep s_axis_ctl free of gaps so that the copies arrive on consecutive
    # cycles. Clearing the generator leaves its last pause value in place, so
    # the pause is released as well.
    bench.env.ctl_source.clear_pause_generator()
    bench.env.ctl_source.pause = False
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


# Wildcard receives and several peers


async def _posted(bench, handle, copies, settle=0):
    """Run a handle and wait until its receive's RCV_RDY copies have left."""
    sent = len(bench.outbound(RCV_RDY))
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) >= sent + copies, f"{copies} RCV_RDY of handle {handle}")
    await ClockCycles(bench.clock, settle)
    return cookie


def _one_each(bench, offsets, length, candidates):
    """Every receive holds the data of exactly one candidate send, and no send went to two receives."""
    got = [bench.received(offset, length, candidates) for offset in offsets]
    bench.env.soft(None not in got, f"receives at {[hex(o) for o in offsets]} hold {got}, not one candidate each")
    taken = [name for name in got if name is not None]
    bench.env.soft(len(set(taken)) == len(taken), f"one send landed in two receives: {got}")
    return got


async def _wildcard_order(dut, name, wildcard_first, sends_first):
    """An ANY_TAG receive and a specific receive with the same tag, posted in either order."""
    bench = ProtocolBench(dut, name)
    await bench.start()
    wild = await bench.load([bench.engine_recv(tag=5, length=2048, offset=0, any_tag=True)], [])
    specific = await bench.load([bench.engine_recv(tag=5, length=2048, offset=0x4000)], [])
    first, second = (wild, specific) if wildcard_first else (specific, wild)
    first_offset, second_offset = (0, 0x4000) if wildcard_first else (0x4000, 0)
    one = two = None
    if sends_first:
        # Both sends announced and dropped before any receive exists
        one = bench.peer_send("S1", tag=5, length=1500, data_seed=f"{name}-one")[1]
        two = bench.peer_send("S2", tag=5, length=1700, data_seed=f"{name}-two", offset=0x1000)[1]
        await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "both SND_RDY at the engine")
        await ClockCycles(bench.clock, 300)
    cookies = {await _posted(bench, first, 1, settle=200): (D.ST_OK, 0)}
    cookies[await _posted(bench, second, 1)] = (D.ST_OK, 0)
    if not sends_first:
        await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 2, "both RCV_RDY dropped at the peer")
        one = bench.peer_send("S1", tag=5, length=1500, data_seed=f"{name}-one")[1]
        two = bench.peer_send("S2", tag=5, length=1700, data_seed=f"{name}-two", offset=0x1000)[1]
    await bench.wait_runs(cookies)
    await bench.settle()

    # The receive posted first takes the send announced first
    bench.expect_engine_recv(first_offset, 2048, one)
    bench.expect_engine_recv(second_offset, 2048, two)
    bench.env.soft(not bench.outbound(ACK), "the engine sent an ACK without a send")
    await bench.finish()


@top_test(cycles=300_000)
async def wildcard_first_sends_later(dut):
    await _wildcard_order(dut, "wildcard_first_sends_later", True, False)


@top_test(cycles=300_000)
async def specific_first_sends_later(dut):
    await _wildcard_order(dut, "specific_first_sends_later", False, False)


@top_test(cycles=300_000)
async def wildcard_first_sends_earlier(dut):
    await _wildcard_order(dut, "wildcard_first_sends_earlier", True, True)


@top_test(cycles=300_000)
async def specific_first_sends_earlier(dut):
    await _wildcard_order(dut, "specific_first_sends_earlier", False, True)


@top_test(cycles=300_000)
async def wildcard_crossing_send(dut):
    """An ANY_SOURCE RCV_RDY and the peer's SND_RDY cross in flight; one transfer, both sides complete."""
    bench = ProtocolBench(dut, "wildcard_crossing_send", peers=2)
    await bench.start()
    handle = await bench.load([bench.engine_recv(tag=6, length=4096, offset=0, any_source=True)], [])
    cookie = await bench.start_run(handle)
    _, data = bench.peer_send("S", tag=6, length=3000, data_seed="crossing", rank=2)
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()
    bench.expect_engine_recv(0, 4096, data)
    reads = sum(length for _, length in ((r["remote"], r["length"]) for r in bench.board.reads.values()))
    bench.env.soft(reads == 3000, f"{reads} bytes read for one 3,000-byte send")
    await bench.finish()


@top_test(cycles=400_000)
async def any_source_three_peers_at_once(dut):
    """Three peers answer the copies of one ANY_SOURCE receive together; the losers' sends stay free for later receives."""
    bench = ProtocolBench(dut, "any_source_three_peers_at_once", peers=3)
    await bench.start()
    handles = [await bench.load([bench.engine_recv(tag=7, length=2048, offset=index * 0x4000, any_source=True)], []) for index in range(3)]

    # Every peer's send is announced and dropped first
    sends = {}
    for rank in (1, 2, 3):
        sends[f"S{rank}"] = bench.peer_send(f"S{rank}", tag=7, length=1000 + 200 * rank, data_seed=f"three-{rank}", rank=rank)[1]
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 3, "three SND_RDY at the engine")
    await ClockCycles(bench.clock, 300)

    # The copies reach all three peers, which re-announce at once
    bench.hold(True)
    first = await _posted(bench, handles[0], 3)
    await bench.wait_for(lambda: all(bench.peer_events("answer", rank) for rank in (1, 2, 3)), "three answers")
    bench.hold(False)
    await bench.wait_runs({first: (D.ST_OK, 0)})
    winner = bench.received(0, 2048, sends)
    bench.log.info("any_source_three_peers_at_once: %s won the first receive", winner)

    # Two later ANY_SOURCE receives take the two other sends
    cookies = {await bench.start_run(handle): (D.ST_OK, 0) for handle in handles[1:]}
    await bench.wait_runs(cookies)
    await bench.settle()
    _one_each(bench, [0, 0x4000, 0x8000], 2048, sends)
    cancels = len(bench.outbound(RCV_CANCEL))
    bench.log.info("any_source_three_peers_at_once: %d RCV_CANCEL sent", cancels)
    await bench.finish()


@top_test(cycles=300_000)
async def any_tag_one_peer(dut):
    """ANY_TAG receives from one peer and a specific receive between them take the sends in arrival order."""
    bench = ProtocolBench(dut, "any_tag_one_peer", peers=2)
    await bench.start()
    specs = [(0, dict(any_tag=True)), (0x4000, dict(tag=9)), (0x8000, dict(any_tag=True)), (0xC000, dict(any_tag=True, rank=2))]
    handles = []
    for offset, spec in specs:
        tag = spec.pop("tag", 0)
        handles.append(await bench.load([bench.engine_recv(tag=tag, length=2048, offset=offset, **spec)], []))
    cookies = {}
    for handle in handles:
        cookies[await _posted(bench, handle, 1, settle=100)] = (D.ST_OK, 0)
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 3, "three RCV_RDY dropped at rank 1")

    # Rank 1 sends tags 4, 9 and 5; rank 2 sends tag 4 to its own ANY_TAG receive
    data = {}
    for index, tag in enumerate((4, 9, 5)):
        data[tag] = bench.peer_send(f"T{tag}", tag=tag, length=600 + 100 * index, data_seed=f"anytag-{tag}", offset=index * 0x1000)[1]
    other = bench.peer_send("U4", tag=4, length=900, data_seed="anytag-rank2", rank=2)[1]
    await bench.wait_runs(cookies)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, data[4])
    bench.expect_engine_recv(0x4000, 2048, data[9])
    bench.expect_engine_recv(0x8000, 2048, data[5])
    bench.expect_engine_recv(0xC000, 2048, other)
    await bench.finish()


@top_test(cycles=400_000)
async def wildcard_abort_after_copies_left(dut):
    """A posted ANY_SOURCE receive aborted after its copies left owes RCV_CANCEL to every copy's peer."""
    bench = ProtocolBench(dut, "wildcard_abort_after_copies_left", peers=3, aborts=True)
    await bench.start()
    handle = await bench.load([bench.engine_recv(tag=8, length=2048, offset=0, any_source=True)], [])

    # Rank 1's send is announced and dropped, then answers the copy it gets
    _, data = bench.peer_send("S0", tag=8, length=1200, data_seed="abort-copies")
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 1, "SND_RDY(S0) at the engine")
    await ClockCycles(bench.clock, 300)
    bench.hold(True)
    cookie = await _posted(bench, handle, 3)
    await bench.wait_for(lambda: bench.peer_events("answer"), "S0 answers the copy")
    await bench.wait_for(lambda: bench.ranks[3].engine.counters[UNMATCHED] and bench.ranks[2].engine.counters[UNMATCHED], "copies at ranks 2 and 3")

    # Abort while the answer is held, then let it go
    stop = await bench.start_abort(handle)
    await bench.wait_runs({cookie: (D.ST_ABORTED, D.ERR_HOST_ABORT), stop: (D.ST_OK, 0)}, aborts=(stop,))
    cancels = sorted(peer for peer, message in ((e[1], e[2]) for e in bench.board.log if e[0] == "out") if message.kind == RCV_CANCEL)
    bench.env.soft(cancels == bench.members[1:], f"RCV_CANCEL sent to peers {cancels}, expected one to each of {bench.members[1:]}")
    bench.hold(False)
    await ClockCycles(bench.clock, 1000)
    bench.env.soft(not bench.board.reads, "the aborted receive started a transfer")

    # A rerun posts the receive again and takes S0
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, data)
    await bench.finish(stale=None)


def _wildcard_mix(bench, count):
    """Receives of four kinds whose sends cannot be taken by a receive of another kind.

    Specific receives come from ranks 2 and 3 on tags 100 and up, ANY_TAG
    receives from rank 1, ANY_SOURCE receives on tag 50 from ranks 2 and 3,
    so the transfers complete whatever the arrival order.
    """
    rand = bench.rng
    vertices = []
    sends = []
    for index in range(count):
        offset = index * 0x2000
        length = rand.randint(1, 6000)
        kind = index % 3
        if kind == 0:
            rank = rand.choice((2, 3))
            tag = 100 + index
            vertices.append(bench.engine_recv(tag, 6144, offset, rank=rank))
        elif kind == 1:
            rank = 1
            tag = 200 + index
            vertices.append(bench.engine_recv(0, 6144, offset, rank=1, any_tag=True))
        else:
            rank = rand.choice((2, 3))
            tag = 50
            vertices.append(bench.engine_recv(tag, 6144, offset, any_source=True))
        op, data = bench.peer_send(f"M{index}", tag, length, f"{bench.name}-{index}", offset=index * 0x2000, post=False, rank=rank)
        sends.append((rank, op, data, kind))
    return vertices, sends


async def _wildcard_random(dut, name, busy, ctl_credits=64, faults=None):
    bench = ProtocolBench(dut, name, busy=busy, peer_busy=busy, ctl_credits=ctl_credits, faults=faults, peers=3)
    await bench.start()
    vertices, sends = _wildcard_mix(bench, 12)
    handle = await bench.load(vertices, [])
    cookie = await bench.start_run(handle)
    for rank, op, _, _ in sends:
        await ClockCycles(bench.clock, bench.rng.randint(0, 80))
        bench.post(op, rank)
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=300_000)
    await bench.settle(limit=100_000)

    # Each receive holds one send of its own kind, and every send landed once
    for kind in range(3):
        offsets = [index * 0x2000 for index, (_, _, _, k) in enumerate(sends) if k == kind]
        candidates = {op.name: data for _, op, data, k in sends if k == kind}
        got = _one_each(bench, offsets, 6144, candidates)
        if kind == 0:
            bench.env.soft(got == [op.name for _, op, _, k in sends if k == 0], f"specific receives hold {got}")
    await bench.finish()


@top_test(cycles=800_000)
async def wildcard_random_backpressure(dut):
    await _wildcard_random(dut, "wildcard_random_backpressure", 0.6)


@top_test(cycles=800_000)
async def wildcard_single_control_credit(dut):
    faults = FaultPlan().add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=10_000, cycles=150)
    await _wildcard_random(dut, "wildcard_single_control_credit", 0.3, ctl_credits=1, faults=faults)


# Counterexamples of the protocol model


@top_test(cycles=300_000)
async def ack_after_fin_ack_cancelled(dut):
    """The engine's owed ACK is cancelled by the FIN of its send, so it never starts a later receive."""
    faults = FaultPlan()
    faults.add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=1, cycles=3000)
    faults.add("delay", lambda src, dst, m: src == ENGINE and m.kind == SND_RDY, count=1, cycles=600)
    bench = ProtocolBench(dut, "ack_after_fin_ack_cancelled", ctl_credits=1, faults=faults)
    await bench.start()
    vertex, send, data = bench.engine_send(tag=20, length=1024, offset=0, data_seed="cancel-one")
    first = await bench.load([vertex], [send])
    vertex, send_two, data_two = bench.engine_send(tag=20, length=800, offset=0x1000, data_seed="cancel-two")
    second = await bench.load([vertex], [send_two])

    # R1 at the peer; its RCV_RDY reaches the engine while SND_RDY(S1) is delayed
    bench.hold(True)
    bench.peer_recv("R1", tag=20, length=1024)
    cookie = await bench.start_run(first)
    await bench.wait_for(lambda: bench.outbound(SND_RDY), "SND_RDY(S1) sent")
    bench.emit(RCV_RDY, "R1")
    bench.hold(False)

    # S1 finishes through R1 while the ACK still waits for the only control credit
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.wait_for(lambda: "R1" in bench.peer_completed(), "R1 completion")
    bench.peer_recv("R0", tag=20, length=1024, offset=0x4000)
    await ClockCycles(bench.clock, 2000)
    bench.env.soft(not bench.outbound(ACK), f"the engine sent {[str(m) for m in bench.outbound(ACK)]} after FIN")
    bench.env.soft(len(bench.peer_events("start")) == 1, f"peer starts {bench.peer_events('start')}, expected R1 only")

    # S2 then serves R0
    await bench.run_ok(second)
    await bench.settle()
    bench.expect_peer_recv(0, 1024, data)
    bench.expect_peer_recv(0x4000, 1024, data_two)
    await bench.finish()


@top_test(cycles=300_000)
async def rcv_rdy_held_at_start(dut):
    """A RCV_RDY that waits for control credit is cancelled when a SND_RDY starts its receive."""
    faults = FaultPlan().add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=1, cycles=6000)
    bench = ProtocolBench(dut, "rcv_rdy_held_at_start", ctl_credits=1, faults=faults)
    await bench.start()
    vertex, send, data = bench.engine_send(tag=90, length=1024, offset=0, data_seed="held-send")
    first = await bench.load([vertex], [send])
    second = await bench.load([bench.engine_recv(tag=91, length=2048, offset=0)], [])

    # Take the only control credit with SND_RDY(S1), whose completion is held
    send_cookie = await bench.start_run(first)
    await bench.wait_for(lambda: bench.outbound(SND_RDY), "SND_RDY(S1) sent")

    # Post R1, whose RCV_RDY now waits for the credit
    recv_cookie = await bench.start_run(second)
    await ClockCycles(bench.clock, 1500)
    sent = [str(entry[2]) for entry in bench.board.log if entry[0] == "out"]
    bench.env.soft(len(sent) == 1, f"engine sent {sent} before the credit came back, expected SND_RDY(S1) only")

    # Start R1 from the peer's SND_RDY while the credit is still held
    _, peer_data = bench.peer_send("S0", tag=91, length=1800, data_seed="held-peer")
    await bench.wait_for(lambda: bench.board.reads, "RDMA read of R1")
    sent = [str(entry[2]) for entry in bench.board.log if entry[0] == "out"]
    bench.env.soft(len(sent) == 1, f"R1 started after the credit came back (engine sent {sent}), so the case does not hold")
    dropped = await bench.counter(D.CNT_UNMATCHED_DROPS)
    bench.env.soft(dropped == 0, f"counter 5 is {dropped}, so SND_RDY(S0) did not start the posted R1")

    # R1 ends, and no RCV_RDY follows its start
    await bench.wait_runs({recv_cookie: (D.ST_OK, 0)}, limit=100_000)
    late = [str(message) for message in bench.outbound(RCV_RDY)]
    bench.env.soft(not late, f"the engine sent {late} after R1 started")

    # S1 then finishes through a receive at the peer
    bench.peer_recv("R0", tag=90, length=1024)
    await bench.wait_runs({send_cookie: (D.ST_OK, 0)}, limit=100_000)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, peer_data)
    bench.expect_peer_recv(0, 1024, data)
    await bench.finish()


@top_test(cycles=300_000)
async def late_ack_after_receive_slot_reused(dut):
    """An ACK naming a receive that was aborted and whose slot was reused starts the earliest eligible receive."""
    faults = FaultPlan().add("delay", lambda src, dst, m: src == ENGINE + 1 and m.kind == ACK, count=1, cycles=4000)
    bench = ProtocolBench(dut, "late_ack_after_receive_slot_reused", faults=faults, aborts=True)
    await bench.start()
    handle = await bench.load([bench.engine_recv(tag=30, length=2048, offset=0)], [])
    _, data = bench.peer_send("S", tag=30, length=1500, data_seed="late-ack")
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 1, "SND_RDY(S) dropped at the engine")
    await ClockCycles(bench.clock, 200)

    # R1 is answered by ACK(S), which the fabric holds back; R1 is aborted
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.peer_events("answer"), "RCV_RDY(R1) answered with ACK")
    stop = await bench.start_abort(handle)
    await bench.wait_runs({cookie: (D.ST_ABORTED, D.ERR_HOST_ABORT), stop: (D.ST_OK, 0)}, aborts=(stop,))

    # The rerun reuses a receive slot; the late ACK and the restarted S meet it
    cookie = await bench.start_run(handle)
    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=200_000)
    await bench.settle()
    reads = len({(r["remote"], r["length"]) for r in bench.board.reads.values()})
    bench.env.soft(reads == 1, f"{reads} distinct RDMA reads for one send")
    bench.expect_engine_recv(0, 2048, data)
    await bench.finish(stale=None)


# Timeouts


@top_test(cycles=400_000)
async def read_timeout_late_completion(dut):
    """An RDMA read answered after WR_TIMEOUT aborts its schedule; its late data and completion free the tag."""
    wait = 2000
    faults = FaultPlan().add_completion("timeout", lambda wr: wr.opcode == D.WR_RDMA_READ, count=1, cycles=wait + 1500)
    bench = ProtocolBench(dut, "read_timeout_late_completion", bulk_credits=1, faults=faults, aborts=True)
    await bench.start()
    await bench.env.write_reg(D.REG_WR_TIMEOUT, wait)
    handle = await bench.load([bench.engine_recv(tag=40, length=4096, offset=0)], [])
    bench.peer_send("S0", tag=40, length=3000, data_seed="timeout-first")
    cookie = await bench.start_run(handle)

    # The RUN ends ABORTED only after the late completion has been taken
    await bench.wait_for(lambda: bench.board.reads, "RDMA read issued")
    (tag,) = bench.board.reads
    await bench.wait_runs({cookie: (D.ST_ABORTED, D.ERR_WR_TIMEOUT)}, limit=50_000)
    bench.env.soft(bench.board.reads[tag]["done"], "the RUN completed before the late read completion was accepted")
    timeouts = await bench.counter(D.CNT_WR_TIMEOUTS)
    bench.env.soft(timeouts == 1, f"counter 6 is {timeouts}, expected 1")

    # The peer's send still completes through the FIN of the aborted receive
    await bench.wait_for(lambda: "S0" in bench.peer_completed(), "S0 completion")

    # With the one bulk credit back, a rerun moves new data
    await bench.env.write_reg(D.REG_WR_TIMEOUT, 0)
    _, data = bench.peer_send("S1", tag=40, length=2500, data_seed="timeout-second", offset=0x2000)
    await bench.run_ok(handle, limit=200_000)
    await bench.settle()
    bench.expect_engine_recv(0, 4096, data)
    await bench.finish(stale=None)
