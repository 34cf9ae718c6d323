"""Top-level cases for the scheduling, cancel and credit cover points."""

from cocotb.triggers import ClockCycles

from mdo_defs import D
from mdo_env import DATA_BASE, start, top_test
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import load, run
from model.protocol import RCV_CANCEL, RCV_RDY, SND_RDY, UNMATCHED, RecvOp, SendOp
from protocol_bench import AREA_BYTES, PEER_RECV_BASE, PEER_SEND_BASE, RECV_BASE, SEND_BASE, ProtocolBench, pattern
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
