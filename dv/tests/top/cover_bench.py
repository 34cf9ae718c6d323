"""Top-level cases for the scheduling, cancel, credit and incarnation cover points."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from mdo_defs import D
from mdo_env import DATA_BASE, SQ_BASE, start, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import SQE_BYTES, load, run
from model.protocol import ACK, COUNT_BITS, FIN, FIN_ACK, RCV_CANCEL, RCV_RDY, SND_RDY, UNMATCHED, FaultPlan, RecvOp, SendOp
from protocol_bench import (
    AREA_BYTES,
    BACKGROUND,
    ENGINE,
    INCARNATION,
    PEER_RECV_BASE,
    PEER_SEND_BASE,
    RECV_BASE,
    SEND_BASE,
    ProtocolBench,
    pattern,
)
from top_bench import expect_bytes, fill, rng

COPY_BYTES = 8192
PUT_AREA = PEER_RECV_BASE + 0x40_0000


def copy_schedule(source, dest, count):
    """`count` independent copies of COPY_BYTES from source to dest."""
    image = ScheduleImage(buffers=[source, dest])
    for index in range(count):
        offset = index * COPY_BYTES
        image.add(Vertex(opcode=D.OPC_COPY, buf_a=0, off_a=offset, buf_b=1, off_b=offset, length=COPY_BYTES))
    image.root = list(range(count))
    return image


async def load_weighted(env, image, weight, limit):
    """LOAD with a WEIGHT and a LIMIT; return the handle."""
    addr, length = env.place_image(image)
    (_,), (cqe,) = await env.command(load(addr, length, env.next_cookie(), weight=weight, limit=limit))
    assert cqe.status == D.ST_OK, f"load failed: {cqe}"
    return cqe.handle


@top_test(cycles=200_000)
async def weighted_copies(dut):
    """Copies of two schedules with weights 4 and 1 share the mover, with interleaved read data."""
    env = await start(dut, read_latency=200, write_latency=40)
    env.mem.interleave = True
    rand = rng("weighted")
    count = 8
    heavy_source = Buffer(DATA_BASE, count * COPY_BYTES)
    heavy_dest = Buffer(DATA_BASE + 0x10_0000, count * COPY_BYTES)
    light_source = Buffer(DATA_BASE + 0x20_0000, count * COPY_BYTES)
    light_dest = Buffer(DATA_BASE + 0x30_0000, count * COPY_BYTES)
    env.write_host(heavy_source.addr, fill(rand, heavy_source.size))
    env.write_host(light_source.addr, fill(rand, light_source.size))
    heavy = await load_weighted(env, copy_schedule(heavy_source, heavy_dest, count), 4, 0)
    light = await load_weighted(env, copy_schedule(light_source, light_dest, count), 1, 0)
    env.log.info("loaded handle %d (weight 4) and handle %d (weight 1)", heavy, light)

    # Both runs in one doorbell, so their copies compete for the mover
    await env.submit(run(heavy, env.next_cookie()), run(light, env.next_cookie()))
    seen = await env.collect(2)
    for cqe in seen:
        env.soft(cqe.status == D.ST_OK, f"run of handle {cqe.handle} completed {cqe}")
    await expect_bytes(env, heavy_dest.addr, heavy_dest.size, "copies of the weighted schedule")
    await expect_bytes(env, light_dest.addr, light_dest.size, "copies of the other schedule")
    env.log.info("%d read beats interleaved with an open burst of another ID", env.mem.interleaved_beats)
    env.soft(env.mem.interleaved_beats > 0, "no read data interleaved, so the interleaving memory model went unused")
    env.finish()


@top_test(cycles=200_000)
async def limit_held_receives(dut):
    """A schedule of six receives with LIMIT 3 posts at most three before any send arrives."""
    bench = ProtocolBench(dut, "limit_held_receives")
    await bench.start()
    env = bench.env
    limit = 3
    receives = 6
    image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES)])
    for index in range(receives):
        image.add(bench.engine_recv(tag=50 + index, length=3000, offset=index * 0x1000))
    image.root = list(range(receives))
    handle = await load_weighted(env, image, 0, limit)
    bench.images[handle] = []
    cookie = await bench.start_run(handle)

    # Every RCV_RDY finds no send at the peer and is dropped there
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] >= 1, "RCV_RDY at the peer")
    await ClockCycles(bench.clock, 2000)
    posted = {message.rcv_slot for message in bench.outbound(RCV_RDY)}
    bench.log.info("limit_held_receives: %d receives posted with LIMIT %d", len(posted), limit)
    env.soft(len(posted) <= limit, f"{len(posted)} receives of a schedule with LIMIT {limit} posted before any completed")

    # The sends arrive one at a time, and each completion lets another receive start
    sent = []
    for index in range(receives):
        op, data = bench.peer_send(f"S{index}", tag=50 + index, length=2000 + 100 * index, data_seed=f"limit-{index}", offset=index * 0x1000)
        sent.append(data)
        await ClockCycles(bench.clock, 300)
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()
    for index, data in enumerate(sent):
        bench.expect_engine_recv(index * 0x1000, 3000, data)
    await bench.finish()


@top_test(cycles=200_000)
async def rcv_cancel_from_peer(dut):
    """A peer's ANY_SOURCE receive answered by the engine is started by another rank, and the peer cancels it."""
    bench = ProtocolBench(dut, "rcv_cancel_from_peer", peers=2)
    await bench.start()
    bench.env.mem.interleave = True
    engine_rank, starter = 1, 2

    # The engine's send finds no receive at rank 1 and is dropped there. A PUT
    # to rank 1 runs beside it.
    vertex, send, data = bench.engine_send(tag=7, length=2500, offset=0x200, data_seed="cancel-engine")
    put_data = pattern("cancel-put", 3000)
    bench.env.write_host(SEND_BASE + 0x4000, put_data)
    bench.ranks[engine_rank].memory.write(PUT_AREA, bytes([0xA5]) * 4096)
    image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES), Buffer(PUT_AREA, 0x1_0000, remote=True)])
    image.add(vertex)
    image.add(Vertex(opcode=D.OPC_PUT, buf_a=0, off_a=0x4000, buf_b=2, off_b=0, length=3000, comm=0, rank=engine_rank))
    image.root = [0, 1]
    handle = await bench.env.load(image)
    bench.images[handle] = [send]
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.ranks[engine_rank].engine.counters[UNMATCHED] >= 1, "SND_RDY dropped at rank 1")

    # Rank 2 announces a send to rank 1 before any receive is posted there
    other_data = pattern("cancel-other", 1800)
    bench.ranks[starter].memory.write(PEER_SEND_BASE, other_data)
    bench.post(SendOp(0, engine_rank, 7, 1800, PEER_SEND_BASE, name="S2"), rank=starter)
    await bench.wait_for(lambda: bench.ranks[engine_rank].engine.counters[UNMATCHED] >= 2, "SND_RDY of rank 2 dropped at rank 1")

    # Hold the engine's answer to the wildcard copy, so that rank 2 starts the receive
    delay = 1500
    bench.faults.add("delay", match=lambda src, dst, m: src == bench.members[0] and dst == bench.members[engine_rank] and m.kind == SND_RDY, cycles=delay)
    bench.ranks[engine_rank].memory.write(PEER_RECV_BASE, bytes([0xA5]) * 4096)
    wildcard = RecvOp(0, 0, 7, 4000, PEER_RECV_BASE, any_source=True, name="R")
    bench.post(wildcard, rank=engine_rank)
    await bench.wait_for(lambda: bench.inbound(RCV_CANCEL), "RCV_CANCEL at the engine")
    cancel_at = len(bench.board.log)
    bench.log.info("rcv_cancel_from_peer: RCV_CANCEL taken, %d SND_RDY sent so far", len(bench.outbound(SND_RDY)))

    # The cancel returns the send to unmatched, so it is announced again
    await bench.wait_for(
        lambda: any(entry[0] == "out" and entry[2].kind == SND_RDY for entry in bench.board.log[cancel_at:]), "SND_RDY after the RCV_CANCEL"
    )
    await ClockCycles(bench.clock, delay + 200)

    # A specific receive at rank 1 now takes the engine's send
    bench.peer_recv("R2", tag=7, length=4096, offset=0x2000, rank=engine_rank)
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()
    bench.expect_peer_recv(0x2000, 4096, data, rank=engine_rank)
    bench.expect_peer_recv(0, 4000, other_data, rank=engine_rank)
    put_seen = bench.ranks[engine_rank].memory.read(PUT_AREA, 4096)
    bench.env.soft(put_seen == put_data + bytes([0xA5]) * (4096 - 3000), "PUT data at rank 1 differs")
    cancels = bench.inbound(RCV_CANCEL)
    bench.env.soft(len(cancels) == 1, f"engine got {len(cancels)} RCV_CANCELs, expected 1")
    await bench.finish()


@top_test(cycles=300_000)
async def bulk_tags_all_out(dut):
    """Plain receives hold every bulk tag out under a long read latency while a control message leaves."""
    bench = ProtocolBench(dut, "bulk_tags_all_out", busy=0.0, peer_busy=0.0)
    await bench.start()
    bench.transport.read_latency = (3000, 3200)
    receives = 5
    length = 48 * D.PIECE_BYTES
    vertices = [bench.engine_recv(tag=20 + index, length=length, offset=index * length) for index in range(receives)]
    vertex, send, send_data = bench.engine_send(tag=40, length=1000, offset=0x100, data_seed="bulk-engine")
    handle = await bench.load(vertices + [vertex], [send])
    sent = []
    for index in range(receives):
        op, data = bench.peer_send(f"S{index}", tag=20 + index, length=length, data_seed=f"bulk-{index}", offset=index * length, post=False)
        sent.append((op, data))
    cookie = await bench.start_run(handle)
    for op, _ in sent:
        bench.post(op)

    # Once the bulk pool is empty, a receive at the peer makes the engine answer with ACK
    ledger = bench.transport.ledger
    await bench.wait_for(lambda: ledger.in_use("bulk") == bench.bulk_credits, "every bulk tag outstanding")
    bench.log.info("bulk_tags_all_out: %d bulk work requests outstanding", ledger.in_use("bulk"))
    issued = ledger.issued
    bench.peer_recv("R", tag=40, length=1000, offset=0)
    await bench.wait_for(lambda: ledger.issued > issued, "a control work request with the bulk pool empty", limit=2000)
    bench.env.soft(ledger.in_use("bulk") == bench.bulk_credits, "bulk tags came back before the control message left")

    await bench.wait_runs({cookie: (D.ST_OK, 0)}, limit=200_000)
    await bench.settle()
    for index, (_, data) in enumerate(sent):
        bench.expect_engine_recv(index * length, length, data)
    bench.expect_peer_recv(0, 1000, send_data)
    await bench.finish()


def stamp_log(bench):
    """Cycle at which each entry of the scoreboard's log was seen, in log order."""
    stamps = []

    async def watch():
        while True:
            await RisingEdge(bench.clock)
            while len(stamps) < len(bench.board.log):
                stamps.append(bench.env.cycle)

    cocotb.start_soon(watch())
    return stamps


def incarnation(gen):
    return gen >> COUNT_BITS


@top_test(cycles=200_000)
async def limit_held_sends(dut):
    """A schedule of six sends with LIMIT 2 announces two, and each later one only after a FIN."""
    bench = ProtocolBench(dut, "limit_held_sends")
    await bench.start()
    env = bench.env
    limit = 2
    count = 6
    image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES)])
    sends = []
    sent = []
    for index in range(count):
        vertex, send, data = bench.engine_send(tag=60 + index, length=1500 + 100 * index, offset=index * 0x1000, data_seed=f"limit-send-{index}")
        image.add(vertex)
        sends.append(send)
        sent.append(data)
    image.root = list(range(count))
    handle = await load_weighted(env, image, 0, limit)
    bench.images[handle] = sends
    stamps = stamp_log(bench)
    cookie = await bench.start_run(handle)

    # Every SND_RDY finds no receive at the peer and is dropped there
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] >= 1, "SND_RDY at the peer")
    await ClockCycles(bench.clock, 2000)
    announced = {(message.snd_slot, message.snd_gen) for message in bench.outbound(SND_RDY)}
    bench.log.info("limit_held_sends: %d sends announced with LIMIT %d", len(announced), limit)
    env.soft(len(announced) == limit, f"{len(announced)} sends of a schedule with LIMIT {limit} announced before any completed, expected {limit}")

    # The receives are posted one at a time, and each FIN lets another send start
    for index in range(count):
        bench.peer_recv(f"R{index}", tag=60 + index, length=4096, offset=index * 0x1000)
        await ClockCycles(bench.clock, 600)
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()

    # A send is open at the ports from its first message until its FIN arrives,
    # and it is outstanding for at least that long
    started = set()
    open_sends = set()
    widest = 0
    last_fin = None
    refills = []
    for (direction, _, message), cycle in zip(bench.board.log, stamps):
        key = (message.snd_slot, message.snd_gen)
        if direction == "out" and message.kind in (SND_RDY, ACK) and key not in started:
            if last_fin is not None:
                refills.append(cycle - last_fin)
            started.add(key)
            open_sends.add(key)
            widest = max(widest, len(open_sends))
        elif direction == "in" and message.kind == FIN and key in open_sends:
            open_sends.discard(key)
            last_fin = cycle
    bench.log.info("limit_held_sends: at most %d sends open, cycles from the last FIN to each later send: %s", widest, refills)
    env.soft(len(started) == count, f"{len(started)} sends started, expected {count}")
    env.soft(widest <= limit, f"{widest} sends open at once under LIMIT {limit}")
    for index, data in enumerate(sent):
        bench.expect_peer_recv(index * 0x1000, 4096, data)
    await bench.finish()


async def start_runs(bench, handles):
    """Post one RUN for each handle and ring the doorbell once, so the runs start together."""
    env = bench.env
    cookies = []
    for handle in handles:
        cookie = env.next_cookie()
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, run(handle, cookie).encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        bench.board.expected_sends.extend(bench.images[handle])
        cookies.append(cookie)
    await env.doorbell()
    bench.log.info("%s: RUN of handles %s posted", bench.name, handles)
    return cookies


@top_test(cycles=300_000)
async def weighted_transfers(dut):
    """Sends, receives and PUTs of two schedules of WEIGHT 4 and 1, each with a peer of its own."""
    bench = ProtocolBench(dut, "weighted_transfers", peers=2)
    await bench.start()
    env = bench.env

    # The roots of a run are released one per cycle, and a queue gives one
    # operation in 4 cycles, so the schedule that runs first keeps a backlog in
    # each class when the other's operations arrive, if it has enough of them.
    plan = {1: (4, 32), 2: (1, 8)}
    handles = []
    peer_side = []
    puts = []
    for rank, (weight, count) in plan.items():
        base = (rank - 1) * 0x8_0000
        image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES), Buffer(PUT_AREA, 0x1_0000, remote=True)])
        sends = []
        lengths = [200 + 40 * (index % 16) for index in range(count)]
        for index, length in enumerate(lengths):
            offset = base + index * 0x800
            data = pattern(f"share-send-{rank}-{index}", length)
            env.write_host(SEND_BASE + offset, data)
            image.add(Vertex(opcode=D.OPC_SEND, buf_a=0, off_a=offset, length=length, comm=0, rank=rank, tag=100 + index))
            sends.append(SendOp(0, rank, 100 + index, length, SEND_BASE + offset))
            peer_side.append((rank, "receive", index, offset, length, data))
        for index, length in enumerate(lengths):
            offset = base + index * 0x800
            image.add(bench.engine_recv(tag=200 + index, length=length + 128, offset=offset, rank=rank))
            peer_side.append((rank, "send", index, offset, length, pattern(f"share-recv-{rank}-{index}", length)))
        for index, length in enumerate(lengths):
            put_offset = base + 0x4_0000 + index * 0x800
            put_data = pattern(f"share-put-{rank}-{index}", length)
            env.write_host(SEND_BASE + put_offset, put_data)
            bench.ranks[rank].memory.write(PUT_AREA + index * 0x800, bytes([BACKGROUND]) * 0x800)
            image.add(Vertex(opcode=D.OPC_PUT, buf_a=0, off_a=put_offset, buf_b=2, off_b=index * 0x800, length=length, comm=0, rank=rank))
            puts.append((rank, index * 0x800, put_data))
        image.root = list(range(len(image.vertices)))
        handle = await load_weighted(env, image, weight, 0)
        bench.images[handle] = sends
        handles.append(handle)
        bench.log.info("weighted_transfers: handle %d has WEIGHT %d and %d transfers of each kind with rank %d", handle, weight, count, rank)
    cookies = await start_runs(bench, handles)

    # Every announcement finds nothing posted at the peers and is dropped there
    announcements = 2 * sum(count for _, count in plan.values())

    def dropped():
        return sum(bench.ranks[rank].engine.counters[UNMATCHED] for rank in plan)

    await bench.wait_for(lambda: dropped() >= announcements, "every SND_RDY and RCV_RDY dropped at the peers", limit=40_000)
    for kind, name in ((SND_RDY, "sends"), (RCV_RDY, "receives")):
        order = "".join(str(message.dst_rank if kind == SND_RDY else message.src_rank) for message in bench.outbound(kind))
        bench.log.info("weighted_transfers: ranks of the %s in the order announced: %s", name, order)

    # The peers post their side, and every transfer completes
    for rank, kind, index, offset, length, data in peer_side:
        if kind == "receive":
            bench.peer_recv(f"R{rank}.{index}", tag=100 + index, length=length + 64, offset=offset, rank=rank)
            bench.expect_peer_recv(offset, length + 64, data, rank=rank)
        else:
            bench.ranks[rank].memory.write(PEER_SEND_BASE + offset, data)
            bench.post(SendOp(0, 0, 200 + index, length, PEER_SEND_BASE + offset, name=f"S{rank}.{index}"), rank=rank)
            bench.expect_engine_recv(offset, length + 128, data)
    await bench.wait_runs({cookie: (D.ST_OK, 0) for cookie in cookies}, limit=200_000)
    await bench.settle()
    for rank, offset, data in puts:
        seen = bench.ranks[rank].memory.read(PUT_AREA + offset, 0x800)
        env.soft(seen == data + bytes([BACKGROUND]) * (0x800 - len(data)), f"PUT data at rank {rank} offset {offset:#x} differs")
    await bench.finish()


@top_test(cycles=200_000)
async def incarnation_written_mid_run(dut):
    """Slots taken before an INCARNATION write keep its old value in SND_RDY, ACK, FIN and FIN_ACK."""
    new_incarnation = INCARNATION + 1
    faults = FaultPlan()
    bench = ProtocolBench(dut, "incarnation_written_mid_run", faults=faults)
    await bench.start()
    env = bench.env

    # S0 and S1 and receive R0 start the run, and R0 releases S2 and R1
    image = ScheduleImage(buffers=[Buffer(SEND_BASE, AREA_BYTES), Buffer(RECV_BASE, AREA_BYTES)])
    sends = []
    sent = []
    for index, tag in enumerate((1, 2)):
        vertex, send, data = bench.engine_send(tag=tag, length=1200 + 300 * index, offset=index * 0x1000, data_seed=f"incarnation-s{index}")
        image.add(vertex)
        sends.append(send)
        sent.append(data)
    image.add(bench.engine_recv(tag=3, length=4096, offset=0))
    vertex, send, data = bench.engine_send(tag=4, length=2100, offset=0x2000, data_seed="incarnation-s2")
    image.add(vertex)
    sends.append(send)
    sent.append(data)
    image.add(bench.engine_recv(tag=5, length=4096, offset=0x2000))
    image.root = [0, 1, 2]
    image.vertices[2].succ = [3, 4]
    handle = await env.load(image)
    bench.images[handle] = sends

    # The peer's send for R0 is announced before R0 is posted and is dropped
    _, early_data = bench.peer_send("P3", tag=3, length=2500, data_seed="incarnation-p3")
    await bench.wait_for(lambda: bench.transport.received_messages >= 1, "SND_RDY(P3) at the engine")
    await ClockCycles(bench.clock, 300)

    # The peer's ACK to R0's RCV_RDY is held in the network across the write
    faults.add("delay", match=lambda src, dst, message: src == bench.members[1] and dst == ENGINE and message.kind == ACK, cycles=3000)
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 2 and len(bench.outbound(RCV_RDY)) == 1, "SND_RDY(S0, S1) and RCV_RDY(R0)")
    await bench.wait_for(lambda: faults.log, "the peer's ACK to R0")
    await env.write_reg(D.REG_INCARNATION, new_incarnation)
    bench.board.incarnation = new_incarnation
    bench.log.info("incarnation_written_mid_run: INCARNATION %d written with S0, S1 and R0 posted", new_incarnation)

    # A specific receive at the peer gets an ACK from S0
    bench.peer_recv("Q1", tag=1, length=4096, offset=0)
    await bench.wait_for(lambda: bench.inbound(ACK) and bench.outbound(ACK), "the held ACK and the engine's ACK", limit=10_000)
    await bench.wait_for(lambda: len(bench.outbound(FIN_ACK)) >= 1 and len(bench.outbound(SND_RDY)) >= 3 and len(bench.outbound(RCV_RDY)) >= 2, "S0 done, S2 and R1 posted")

    # Let S2's SND_RDY reach the peer and be dropped there first. An ANY_TAG
    # receive posted while it is still in the network may take S2, which
    # leaves S1 without a receive.
    await ClockCycles(bench.clock, 300)

    # An ANY_TAG receive at the peer is answered by S1, the earliest unmatched send
    bench.rank.memory.write(PEER_RECV_BASE + 0x2000, bytes([BACKGROUND]) * (4096 + 256))
    bench.post(RecvOp(0, 0, 0, 4096, PEER_RECV_BASE + 0x2000, any_tag=True, name="Q2"))
    await bench.wait_for(lambda: len(bench.outbound(FIN_ACK)) >= 2, "S1 done")
    bench.peer_recv("Q4", tag=4, length=4096, offset=0x4000)
    _, late_data = bench.peer_send("P5", tag=5, length=3100, data_seed="incarnation-p5", offset=0x1000)
    await bench.wait_runs({cookie: (D.ST_OK, 0)})
    await bench.settle()

    # Generations by slot: the slots taken before the write keep the old INCARNATION
    by_operation = {}
    for direction, _, message in bench.board.log:
        if direction == "out" and message.kind in (SND_RDY, ACK, FIN_ACK):
            by_operation.setdefault(("send", message.tag), []).append((message.kind, incarnation(message.snd_gen)))
        if direction == "out" and message.kind in (RCV_RDY, FIN):
            by_operation.setdefault(("receive", message.tag), []).append((message.kind, incarnation(message.rcv_gen)))
    bench.log.info("incarnation_written_mid_run: INCARNATION of each message by operation: %s", by_operation)
    for key, want in ((("send", 1), INCARNATION), (("send", 2), INCARNATION), (("receive", 3), INCARNATION), (("send", 4), new_incarnation), (("receive", 5), new_incarnation)):
        seen = {value for _, value in by_operation.get(key, [])}
        env.soft(seen == {want}, f"{key[0]} of tag {key[1]} sent INCARNATION {sorted(seen)}, expected {want}")
    kinds = [kind for kind, _ in by_operation.get(("send", 1), [])]
    env.soft(ACK in kinds, f"S0 sent {kinds}, expected an ACK after the write")
    kinds = [kind for kind, _ in by_operation.get(("send", 2), [])]
    env.soft(kinds.count(SND_RDY) == 2, f"S1 sent {kinds}, expected a second SND_RDY after the write")
    held = bench.inbound(ACK)[0]
    env.soft(incarnation(held.rcv_gen) == INCARNATION, f"the held ACK names receive generation {held.rcv_gen:#x}")

    bench.expect_peer_recv(0, 4096, sent[0])
    bench.expect_peer_recv(0x2000, 4096, sent[1])
    bench.expect_peer_recv(0x4000, 4096, sent[2])
    bench.expect_engine_recv(0, 4096, early_data)
    bench.expect_engine_recv(0x2000, 4096, late_data)
    await bench.finish()
