"""Receive engine unit tests against the receiver rules and the port models in recv_env."""

import cocotb

from mdo_defs import D
from recv_env import ABORT_BOUND, Env, Recv, message, pieces_of

PEER = 0x0123
COMM = 5


async def bench(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    return env


def recv(vertex, tag, length, addr_b, sched=1, rank=3, peer=PEER, **kw):
    return Recv(sched=sched, vertex=vertex, comm=COMM, rank=rank, peer=peer, tag=tag, length=length,
                addr_b=addr_b, **kw)


def snd(sslot, sgen, tag, length, addr, rank=3, dst=9):
    return dict(comm=COMM, src=rank, dst=dst, tag=tag, sslot=sslot, sgen=sgen, length=length, addr=addr)


async def finish(env, r):
    """Wait for FIN, check the transfer, answer FIN_ACK and expect exactly one completion."""
    fin = await env.wait_fin(r)
    env.check_transfer(r, fin, since=r.post_cycle)
    env.check_rcv_rdy(r, fin["rgen"])
    count = len([c for c in env.cpls if c[2] == r.vertex])
    await env.fin_ack(r, fin)
    await env.wait_for(lambda: len([c for c in env.cpls if c[2] == r.vertex]) > count, what="completion")
    assert [c[1] for c in env.cpls if c[2] == r.vertex][-1] == r.sched
    env.rules.finish(r)
    return fin


def no_aborts(env):
    assert not env.aborts, f"unexpected abort reports {env.aborts}"


@cocotb.test()
async def test_post_and_rcv_rdy(dut):
    """Posts reach the matcher with the descriptor fields and each records one RCV_RDY."""
    env = await bench(dut, 1)
    recvs = [recv(10 + i, 0x100 + i, 512, 0x10000 + 0x1000 * i, sched=i % 3, rank=2 + i) for i in range(6)]
    for r in recvs:
        await env.post(r)
    for r, post in zip(recvs, env.posts):
        assert (post["sched"], post["comm"], post["rank"], post["tag"]) == (r.sched, r.comm, r.rank, r.tag)
        assert post["any_source"] == 0 and post["any_tag"] == 0
    await env.wait_for(lambda: len(env.ctl_of(D.MSG_RCV_RDY)) == 6, what="six RCV_RDY")
    for r in recvs:
        (rdy,) = env.ctl_of(D.MSG_RCV_RDY, r.slot)
        assert rdy["rgen"] >> 8 == env.incarnation
        env.check_rcv_rdy(r, rdy["rgen"])
    dut._log.info("six posts with RCV_RDY checked")

    # wildcard receives reach the matcher with their flags
    env.comm_table[COMM] = (2, 40)
    wild_tag = recv(39, 0x200, 64, 0x30000, sched=4, any_tag=1)
    wild_source = recv(40, 0x201, 64, 0x40000, sched=4, any_source=1, local_rank=1)
    await env.post(wild_tag)
    await env.post(wild_source)
    assert (env.posts[6]["any_source"], env.posts[6]["any_tag"]) == (0, 1)
    assert (env.posts[7]["any_source"], env.posts[7]["any_tag"]) == (1, 0)
    assert not env.backs

    # a post refused by the matcher frees its slot and goes back; the slot's next use advances the count
    env.mat_refuse_tags.add(0xBAD)
    refused = recv(41, 0xBAD, 64, 0x50000, sched=5)
    await env.post(refused)
    await env.wait_for(lambda: any(b[2] == 41 for b in env.backs), what="refused hand-back")
    await env.cycles(10)
    assert not (env.busy >> 5) & 1, "refused post still holds its slot"
    again = recv(42, 0x300, 64, 0x60000, sched=5)
    await env.post(again)
    assert again.slot == refused.slot, "lowest free slot expected for the reuse check"
    await env.wait_for(lambda: env.ctl_of(D.MSG_RCV_RDY, again.slot), what="RCV_RDY after reuse")
    first = [p for p in env.posts if p["slot"] == refused.slot]
    assert len(first) == 2
    dut._log.info("hand-backs checked, slot %d reused", again.slot)
    no_aborts(env)


@cocotb.test()
async def test_snd_rdy_before_and_after_post(dut):
    """A SND_RDY that matches nothing is dropped and counted; after the post it starts the receive."""
    env = await bench(dut, 2)
    m = snd(7, 0x123, 0x77, 5000, 0x9000_0100)
    outcome = await env.announce(PEER, **m)
    assert outcome == "unmatched"
    await env.wait_for(lambda: env.unmatched == 1, what="unmatched count")
    r = recv(20, 0x77, 8192, 0x20080)
    await env.post(r)
    assert not env.reads
    outcome = await env.announce(PEER, **m)
    assert outcome is r
    await finish(env, r)
    await env.wait_for(lambda: env.busy == 0, what="busy low", limit=ABORT_BOUND)
    assert env.unmatched == 1
    no_aborts(env)


@cocotb.test()
async def test_ack_takes_earliest(dut):
    """An ACK's receive slot is a hint: the earliest posted receive of the envelope starts."""
    env = await bench(dut, 3)
    r1 = recv(30, 0x55, 4096, 0x30000)
    r2 = recv(31, 0x55, 4096, 0x38000)
    await env.post(r1)
    await env.post(r2)
    outcome = await env.announce(PEER, kind=D.MSG_ACK, rslot=r2.slot, rgen=0, **snd(3, 0x10, 0x55, 3000, 0x7000))
    assert outcome is r1
    await finish(env, r1)
    outcome = await env.announce(PEER, kind=D.MSG_ACK, rslot=r2.slot, rgen=0, **snd(4, 0x11, 0x55, 100, 0x8000))
    assert outcome is r2
    await finish(env, r2)
    no_aborts(env)


@cocotb.test()
async def test_rcv_rdy_withdrawn_at_start(dut):
    """A RCV_RDY queued for control credit never leaves once a SND_RDY has started its receive."""
    env = await bench(dut, 4)
    env.ctl_ready_p = 0.0

    # Fill the output register and queue with RCV_RDYs, with one more still owed
    recvs = [recv(60 + i, 0x600 + i, 2048, 0x60000 + 0x1000 * i, sched=3) for i in range(5)]
    for r in recvs:
        await env.post(r)
    await env.cycles(100)
    assert not env.ctl, "a control message left without ready"

    # Start every other receive while its RCV_RDY waits
    started = recvs[0::2]
    waiting = recvs[1::2]
    for index, r in enumerate(started):
        outcome = await env.announce(PEER, **snd(20 + index, 0x30 + index, r.tag, 1500, 0xA000 + 0x1000 * index))
        assert outcome is r
        await env.wait_for(lambda r=r: env.reads_of(r.slot), what=f"start of slot {r.slot}")
    dut._log.info("started slots %s, RCV_RDY held for all", [r.slot for r in started])

    # Let the messages out: only the receives that did not start announce themselves
    env.ctl_ready_p = 0.8
    for r in started:
        await finish(env, r)
        late = env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle)
        assert not late, f"slot {r.slot} sent RCV_RDY after its start: {late}"
    for r in waiting:
        await env.wait_for(lambda r=r: env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle), what=f"RCV_RDY of {r.slot}")
    for index, r in enumerate(waiting):
        outcome = await env.announce(PEER, **snd(30 + index, 0x40 + index, r.tag, 700, 0xB000 + 0x1000 * index))
        assert outcome is r
        await finish(env, r)
        assert len(env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle)) == 1

    # The withdrawn messages leave nothing held by the schedule
    await env.wait_for(lambda: env.busy == 0, what="busy low", limit=ABORT_BOUND)
    dut._log.info("%d RCV_RDY sent for %d receives", len(env.ctl_of(D.MSG_RCV_RDY)), len(recvs))
    no_aborts(env)


@cocotb.test()
async def test_duplicate_announcements(dut):
    """A second SND_RDY of one send, within the pipeline latency or after it, removes no receive."""
    env = await bench(dut, 4)
    r1 = recv(50, 0x66, 6000, 0x50000)
    r2 = recv(51, 0x66, 6000, 0x60000)
    await env.post(r1)
    await env.post(r2)
    m = snd(9, 0x201, 0x66, 4500, 0xA000)
    env.auto_complete = False
    first = env.rules.announce(PEER, dict(m, type=D.MSG_SND_RDY))
    second = env.rules.announce(PEER, dict(m, type=D.MSG_SND_RDY))
    assert first is r1 and second == "duplicate"
    env.msg_queue.append((message(D.MSG_SND_RDY, **m), PEER))
    env.msg_queue.append((message(D.MSG_SND_RDY, **m), PEER))
    await env.wait_for(lambda: len(env.msg_taken) == 2, what="both messages taken")
    await env.cycles(60)
    assert {p["slot"] for p in env.reads} == {r1.slot}
    assert [p["slot"] for p in env.mat_posted] == [r2.slot], "duplicate removed the second receive"
    assert env.unmatched == 0
    dut._log.info("duplicate inside the latency dropped")

    # after the start, with its reads still out
    outcome = await env.announce(PEER, **m)
    assert outcome == "duplicate"
    await env.cycles(60)
    assert [p["slot"] for p in env.mat_posted] == [r2.slot]
    assert {p["slot"] for p in env.reads} == {r1.slot}
    env.auto_complete = True
    env.release_held()
    await finish(env, r1)
    dut._log.info("duplicate after the start dropped")

    outcome = await env.announce(PEER, **snd(10, 0x202, 0x66, 2000, 0xB000))
    assert outcome is r2
    await finish(env, r2)
    assert env.unmatched == 0
    no_aborts(env)


@cocotb.test()
async def test_piece_cutting(dut):
    """Lengths of 1 to 9,000 bytes at offsets that cross 2 KB boundaries, several receives at once."""
    env = await bench(dut, 5)
    cases = [(1, 0), (127, 128), (128, 1920), (129, 1920), (2047, 0), (2048, 0), (2048, 128), (2049, 1920),
             (4096, 384), (6000, 1664), (9000, 1920), (9000, 0), (7777, 640)]
    batch = []
    for index, (length, offset) in enumerate(cases):
        r = recv(100 + index, 0x1000 + index, 9216, 0x100000 * (index + 1) + offset, sched=index % 4)
        await env.post(r)
        batch.append((r, length))
    sslot = 100
    for r, length in batch:
        outcome = await env.announce(PEER, **snd(sslot, 0x300 + sslot, r.tag, length, 0x7700_0000 + 0x40 * sslot))
        assert outcome is r
        sslot += 1
    for r, length in batch:
        await finish(env, r)
        dut._log.info("length %d at local 0x%x: %d pieces", length, r.addr_b,
                      len(pieces_of(r.addr_b, 0, length)))
    await env.wait_for(lambda: env.busy == 0, what="busy low", limit=ABORT_BOUND)
    no_aborts(env)


@cocotb.test()
async def test_fin_waits_for_reads_and_writes(dut):
    """FIN is recorded only after the last read completion and the last write response."""
    env = await bench(dut, 6)
    env.auto_complete = False
    r = recv(60, 0x88, 8000, 0x80400)
    await env.post(r)
    await env.announce(PEER, **snd(12, 0x44, 0x88, 7000, 0xC000))
    expected = len(pieces_of(r.addr_b, 0, 7000))
    await env.wait_for(lambda: len(env.held_pieces) == expected, what="all pieces issued")
    await env.cycles(100)
    assert not env.ctl_of(D.MSG_FIN, r.slot)
    env.auto_complete = True
    env.release_held(delay=5)
    await finish(env, r)
    no_aborts(env)


@cocotb.test()
async def test_stale_fin_ack(dut):
    """A FIN_ACK at another generation, or after the slot was freed, is dropped and counted."""
    env = await bench(dut, 7)
    r = recv(70, 0x99, 300, 0x90000)
    await env.post(r)
    await env.announce(PEER, **snd(13, 0x45, 0x99, 300, 0xD000))
    fin = await env.wait_fin(r)
    await env.fin_ack(r, fin, gen=(fin["rgen"] + 1) & 0xFFF)
    await env.wait_for(lambda: env.stale == 1, what="stale count")
    await env.cycles(20)
    assert not env.cpls
    await env.fin_ack(r, fin)
    await env.wait_for(lambda: len(env.cpls) == 1, what="completion")
    await env.fin_ack(r, fin)
    await env.wait_for(lambda: env.stale == 2, what="second stale count")
    await env.cycles(20)
    assert len(env.cpls) == 1
    no_aborts(env)


@cocotb.test()
async def test_reduce_chunks(dut):
    """A reduce receive reserves a chunk and reads its operand before each piece's RDMA read."""
    env = await bench(dut, 8)
    a = recv(80, 0xA1, 9000, 0x200300, reduce=True, fmt=D.FMT_BF16, op=2, sat=1, addr_a=0x300780)
    b = recv(81, 0xA2, 4096, 0x210000, reduce=True, fmt=D.FMT_FP32, op=0, sat=0, addr_a=0x320000, sched=2)
    await env.post(a)
    await env.post(b)
    await env.announce(PEER, **snd(20, 0x50, 0xA1, 8998, 0xE000))
    await env.announce(PEER, **snd(21, 0x51, 0xA2, 4096, 0xF000))
    await finish(env, a)
    await finish(env, b)
    assert len(env.chunks) == len(pieces_of(a.addr_b, 0, 8998, a.addr_a)) + len(pieces_of(b.addr_b, 0, 4096, b.addr_a))
    no_aborts(env)


@cocotb.test()
async def test_truncation(dut):
    """A longer send, or a reduce send of a partial element, moves no data and aborts with TRUNCATED."""
    env = await bench(dut, 9)
    r = recv(90, 0xB1, 1000, 0xA0000, sched=7)
    await env.post(r)
    await env.announce(PEER, **snd(22, 0x60, 0xB1, 1001, 0x1000))
    fin = await env.wait_fin(r)
    assert env.aborts and env.aborts[0][1:] == (7, D.ERR_TRUNCATED)
    assert not env.reads_of(r.slot)
    assert fin["sslot"] == 22
    env.aborting = 1 << 7
    await env.wait_for(lambda: not (env.busy >> 7) & 1, what="truncated slot freed", limit=ABORT_BOUND)
    env.aborting = 0
    assert not env.cpls

    q = recv(91, 0xB2, 1000, 0xB0000, sched=8, reduce=True, fmt=D.FMT_FP32, addr_a=0xC0000)
    await env.post(q)
    await env.announce(PEER, **snd(23, 0x61, 0xB2, 998, 0x2000))
    await env.wait_fin(q)
    assert env.aborts[-1][1:] == (8, D.ERR_TRUNCATED)
    assert not env.reads_of(q.slot)
    env.aborting = 1 << 8
    await env.wait_for(lambda: not (env.busy >> 8) & 1, what="truncated reduce freed", limit=ABORT_BOUND)
    env.aborting = 0
    assert sorted(c["id"] for c in env.chunks) == sorted(f[1] for f in env.chunk_frees), \
        "prefetched operand chunks of a truncated receive must be freed"
    dut._log.info("truncation checked")


@cocotb.test()
async def test_abort_posted(dut):
    """An aborting posted receive leaves the matcher; it owes RCV_CANCEL only if its RCV_RDY left."""
    env = await bench(dut, 10)
    left = recv(110, 0xC1, 64, 0xD0000, sched=3)
    await env.post(left)
    await env.wait_for(lambda: env.ctl_of(D.MSG_RCV_RDY, left.slot), what="RCV_RDY left")
    gen = env.ctl_of(D.MSG_RCV_RDY, left.slot)[0]["rgen"]
    env.aborting = 1 << 3
    await env.wait_for(lambda: env.ctl_of(D.MSG_RCV_CANCEL, left.slot), what="RCV_CANCEL", limit=ABORT_BOUND)
    (cancel,) = env.ctl_of(D.MSG_RCV_CANCEL, left.slot)
    assert cancel["rgen"] == gen and cancel["peer"] == left.peer
    assert (left.slot,) in [(u[1],) for u in env.unposts]
    assert not any(p["slot"] == left.slot for p in env.mat_posted)
    await env.wait_for(lambda: not (env.busy >> 3) & 1, what="busy low", limit=ABORT_BOUND)
    env.aborting = 0
    dut._log.info("posted receive with RCV_RDY gone cancelled")

    # fill the control queue so the last RCV_RDY stays pending, then abort its schedule
    env.ctl_ready_p = 0.0
    others = [recv(120 + i, 0xD0 + i, 64, 0xE0000 + 0x1000 * i, sched=4) for i in range(4)]
    for r in others:
        await env.post(r)
    pending = recv(130, 0xE1, 64, 0xF0000, sched=6)
    await env.post(pending)
    await env.cycles(30)
    env.aborting = 1 << 6
    await env.wait_for(lambda: not (env.busy >> 6) & 1, what="busy low", limit=ABORT_BOUND)
    env.aborting = 0
    env.ctl_ready_p = 0.8
    await env.wait_for(lambda: len(env.ctl_of(D.MSG_RCV_RDY)) >= 5, what="queued RCV_RDY drained")
    await env.cycles(50)
    sent = env.ctl_of(D.MSG_RCV_RDY, pending.slot)
    cancels = env.ctl_of(D.MSG_RCV_CANCEL, pending.slot)
    assert len(cancels) == len(sent), "RCV_CANCEL must follow exactly a RCV_RDY that left"
    assert not sent, "a RCV_RDY still queued for control credit left after its receive was unposted"
    for c, s in zip(cancels, sent):
        assert s["cycle"] < c["cycle"]
    assert any(u[1] == pending.slot for u in env.unposts)
    dut._log.info("pending RCV_RDY %s", "cancelled" if not sent else "left first")
    no_aborts(env)


@cocotb.test()
async def test_abort_started(dut):
    """An aborting started receive stops issuing, waits for its reads, sends FIN and frees its slot."""
    env = await bench(dut, 11)
    env.auto_complete = False
    env.credits = 2
    r = recv(140, 0xF1, 9000, 0x400000, sched=9)
    await env.post(r)
    await env.announce(PEER, **snd(30, 0x70, 0xF1, 9000, 0x5000))
    await env.wait_for(lambda: len(env.held_pieces) == 2, what="two pieces out")
    env.aborting = 1 << 9
    await env.cycles(50)
    env.credits = 24
    env.auto_complete = True
    env.release_held(delay=10)
    fin = await env.wait_fin(r)
    issued = env.reads_of(r.slot)
    assert len(issued) <= 3 < len(pieces_of(r.addr_b, 0, 9000))
    last_rd = max(p["rd_cycle"] for p in issued)
    assert fin["cycle"] > last_rd
    await env.wait_for(lambda: not (env.busy >> 9) & 1, what="slot freed", limit=ABORT_BOUND)
    env.aborting = 0
    assert not env.cpls
    dut._log.info("aborted after %d of %d pieces", len(issued), len(pieces_of(r.addr_b, 0, 9000)))

    # the slot is free again: a later FIN_ACK for it is stale
    await env.fin_ack(r, fin)
    await env.wait_for(lambda: env.stale == 1, what="stale FIN_ACK")
    no_aborts(env)


@cocotb.test()
async def test_prefetch_limit(dut):
    """Reduce receives prefetch the operands of their first 8 pieces at post, 32 chunks at most in all."""
    env = await bench(dut, 12)
    group = [recv(150 + i, 0x400 + i, 9 * 2048, 0x800000 + 0x10000 * i, sched=10 + (i > 0), reduce=True,
                  fmt=D.FMT_FP32, addr_a=0xA00000 + 0x10000 * i + 0x80) for i in range(6)]
    for r in group:
        await env.post(r)
    await env.cycles(300)
    assert len(env.chunks) == 32, f"{len(env.chunks)} chunks prefetched"
    for r in group[:4]:
        mine = [c for c in env.chunks if c["sched"] == r.sched and r.addr_a <= c["addr"] < r.addr_a + r.length]
        expected = pieces_of(r.addr_b, 0, r.length, r.addr_a)[:8]
        assert [(c["addr"] - r.addr_a, c["bytes"]) for c in mine] == \
            [(local - r.addr_b, size) for local, _, size in expected]
    dut._log.info("prefetch stopped at 32 chunks")

    first = group[0]
    before = len(env.chunks)
    late_pieces = len(pieces_of(first.addr_b, 0, first.length, first.addr_a)) - 8
    await env.announce(PEER, **snd(40, 0x90, first.tag, first.length, 0x3000))
    await finish(env, first)
    assert len(env.chunks) == before + late_pieces, "only pieces past the eighth reserve at issue time"
    dut._log.info("prefetched chunks used by the first receive")

    # aborting the posted receives frees their prefetched chunks at once
    env.aborting = 1 << 11
    await env.wait_for(lambda: not (env.busy >> 11) & 1, what="busy low", limit=ABORT_BOUND)
    env.aborting = 0
    assert len(env.chunk_frees) == 24, f"{len(env.chunk_frees)} chunks freed"
    held = {c["id"] for c in env.chunks} - {p["chunk"] for p in env.reads}
    assert held == {f[1] for f in env.chunk_frees}
    late = recv(160, 0x4F0, 9 * 2048, 0x900000, sched=12, reduce=True, fmt=D.FMT_FP32, addr_a=0xB00000)
    await env.post(late)
    await env.cycles(200)
    assert len(env.chunks) == before + late_pieces + 8, "freed chunks go back to the pool for new prefetches"
    no_aborts(env)


@cocotb.test()
async def test_operand_boundaries(dut):
    """Reduce pieces are cut at the 2 KB boundaries of both the result and the operand buffer."""
    env = await bench(dut, 13)
    cases = [(0x000, 0x780, 9000), (0x300, 0x080, 6144), (0x780, 0x000, 5000), (0x100, 0x100, 4096),
             (0x000, 0x400, 2048), (0x680, 0x200, 3000)]
    batch = []
    for index, (local, operand, length) in enumerate(cases):
        r = recv(170 + index, 0x500 + index, 12288, 0xC00000 + 0x10000 * index + local, sched=14,
                 reduce=True, fmt=D.FMT_FP32, addr_a=0xD00000 + 0x10000 * index + operand)
        await env.post(r)
        batch.append((r, length))
    for index, (r, length) in enumerate(batch):
        outcome = await env.announce(PEER, **snd(60 + index, 0x400 + index, r.tag, length, 0x6600_0000))
        assert outcome is r
    for r, length in batch:
        await finish(env, r)
        dut._log.info("local offset 0x%x, operand offset 0x%x, %d bytes: %d pieces", r.addr_b % 2048,
                      r.addr_a % 2048, length, len(pieces_of(r.addr_b, 0, length, r.addr_a)))
    for c in env.chunks:
        assert c["addr"] // 2048 == (c["addr"] + c["bytes"] - 1) // 2048, f"operand read {c} crosses 2 KB"
    no_aborts(env)


@cocotb.test()
async def test_abort_waits_for_forwarded_writes(dut):
    """An aborting started receive keeps its slot until the writes of its forwarded pieces are
    acknowledged, so a late acknowledgment never counts toward the slot's next receive."""
    env = await bench(dut, 14)
    env.auto_complete = False
    r = recv(180, 0x5A, 6144, 0x600000, sched=9)
    await env.post(r)
    await env.announce(PEER, **snd(70, 0x71, 0x5A, 6144, 0x5000))
    expected = len(pieces_of(r.addr_b, 0, 6144))
    await env.wait_for(lambda: len(env.held_pieces) == expected, what="all pieces out")
    # the beats reach the mover, and their writes are acknowledged late
    env.wr_delay = (400, 420)
    env.release_held(delay=1)
    await env.wait_for(lambda: len([d for d in env.rd_done_log if d[1] == r.slot]) == expected,
                       what="read completions")
    env.aborting = 1 << 9
    env.auto_complete = True
    fin = await env.wait_fin(r, limit=2000)
    mine = env.reads_of(r.slot, r.post_cycle)
    assert all(p["forwarded"] for p in mine)
    late = [p for p in mine if p.get("wr_cycle") is None or p["wr_cycle"] >= fin["cycle"]]
    assert not late, f"FIN at {fin['cycle']} before the write acknowledgment of {len(late)} forwarded pieces"
    last_wr = max(p["wr_cycle"] for p in mine)
    await env.wait_for(lambda: not (env.busy >> 9) & 1, what="slot freed", limit=ABORT_BOUND)
    env.aborting = 0
    dut._log.info("aborted receive sent FIN at %d after its last write at %d", fin["cycle"], last_wr)

    # the slot's next receive sends FIN only after its own writes
    env.wr_delay = (2, 30)
    q = recv(181, 0x5B, 6144, 0x680000, sched=10)
    await env.post(q)
    assert q.slot == r.slot, "lowest free slot expected for the reuse check"
    await env.announce(PEER, **snd(71, 0x72, 0x5B, 6144, 0x6000))
    await finish(env, q)
    assert all(c[2] != r.vertex for c in env.cpls), "an aborted receive must not complete"
    assert env.aborts == [], f"unexpected abort reports {env.aborts}"


@cocotb.test()
async def test_failed_reduce_frees_chunks(dut):
    """Chunks of reduce pieces whose reads fail without delivering beats are returned to the mover."""
    env = await bench(dut, 15)
    env.auto_complete = False
    r = recv(190, 0x6A, 6144, 0x700000, sched=13, reduce=True, fmt=D.FMT_FP32, addr_a=0x780000)
    await env.post(r)
    await env.announce(PEER, **snd(80, 0x81, 0x6A, 6144, 0x7000))
    expected = len(pieces_of(r.addr_b, 0, 6144, r.addr_a))
    await env.wait_for(lambda: len(env.held_pieces) == expected, what="all pieces out")
    reserved = sorted(c["id"] for c in env.chunks if c["sched"] == 13)
    assert len(reserved) == expected
    # every read fails with no beats delivered; the transport interface aborts the schedule
    env.error_slots.add(r.slot)
    for piece in env.held_pieces:
        piece["error"] = True
    env.error_forward = False
    env.release_held(delay=1)
    await env.wait_for(lambda: len([d for d in env.rd_done_log if d[1] == r.slot]) == expected,
                       what="read completions")
    env.aborting = 1 << 13
    env.auto_complete = True
    fin = await env.wait_fin(r, limit=2000)
    assert fin["cycle"] > max(p["rd_cycle"] for p in env.reads_of(r.slot, r.post_cycle))
    await env.wait_for(lambda: not (env.busy >> 13) & 1, what="slot freed", limit=ABORT_BOUND)
    await env.wait_for(lambda: sorted(f[1] for f in env.chunk_frees) == reserved, limit=200,
                       what=f"chunks {reserved} freed, got {[f[1] for f in env.chunk_frees]}")
    env.aborting = 0
    assert sorted(env.chunk_free_ids) == list(range(64)), "every chunk is free again"
    dut._log.info("%d chunks of failed pieces freed", len(reserved))

    # a receive in the same slot afterwards runs normally and frees nothing more
    env.error_slots.clear()
    env.error_forward = None
    q = recv(191, 0x6B, 4096, 0x710000, sched=14, reduce=True, fmt=D.FMT_FP32, addr_a=0x790000)
    await env.post(q)
    await env.announce(PEER, **snd(81, 0x82, 0x6B, 4096, 0x8000))
    await finish(env, q)
    await env.cycles(20)
    assert len(env.chunk_frees) == len(reserved), "a completed receive must leave its chunks to the mover"


@cocotb.test()
async def test_mixed_abort_returns_chunks(dut):
    """A reduce receive with some pieces forwarded, one failed read and then an abort returns the
    chunk of every piece that never reached the mover, and only those, exactly once."""
    env = await bench(dut, 16)
    env.auto_complete = False
    r = recv(200, 0x7A, 12288, 0x800000, sched=15, reduce=True, fmt=D.FMT_FP32, addr_a=0x880000)
    await env.post(r)
    await env.announce(PEER, **snd(90, 0x91, 0x7A, 12288, 0x9000))
    expected = len(pieces_of(r.addr_b, 0, 12288, r.addr_a))
    await env.wait_for(lambda: len(env.held_pieces) == expected, what="all pieces out")
    reserved = sorted(c["id"] for c in env.chunks if c["sched"] == 15)
    pieces = list(env.held_pieces)
    env.held_pieces = []
    assert sorted(p["chunk"] for p in pieces) == reserved and len(set(reserved)) == expected

    def complete(batch):
        for piece in batch:
            piece["rd_due"] = env.cycle + 1
            env.rd_done_due.append(piece)

    def reported():
        return len([d for d in env.rd_done_log if d[1] == r.slot])

    # two pieces reach the mover, the third read fails with no beats
    complete(pieces[:2])
    await env.wait_for(lambda: reported() == 2, what="two read completions")
    pieces[2]["error"] = True
    env.error_forward = False
    complete(pieces[2:3])
    await env.wait_for(lambda: reported() == 3, what="failed read completion")

    # the schedule aborts and the beats of the remaining pieces are dropped
    env.aborting = 1 << 15
    complete(pieces[3:])
    await env.wait_for(lambda: reported() == expected, what="remaining read completions")
    forwarded = [p["chunk"] for p in pieces if p["forwarded"]]
    dropped = [p["chunk"] for p in pieces if not p["forwarded"]]
    assert len(forwarded) == 2 and len(dropped) == expected - 2
    dut._log.info("chunks %s forwarded, %s dropped", forwarded, dropped)

    env.auto_complete = True
    await env.wait_fin(r, limit=2000)
    await env.wait_for(lambda: not (env.busy >> 15) & 1, what="slot freed", limit=ABORT_BOUND)
    await env.wait_for(lambda: len(env.chunk_free_ids) >= 64, limit=400,
                       what=f"chunks back, {sorted(set(range(64)) - set(env.chunk_free_ids))} missing")
    await env.cycles(100)
    returned = sorted(f[1] for f in env.chunk_frees)
    assert returned == sorted(dropped), f"engine returned chunks {returned}, expected {sorted(dropped)}"
    assert sorted(env.chunk_free_ids) == list(range(64)), \
        f"free chunks {sorted(env.chunk_free_ids)} after the abort, every chunk expected once"
    env.aborting = 0
    dut._log.info("%d dropped chunks returned once each, %d left to the mover", len(dropped), len(forwarded))

    # a reduce receive afterwards runs to the end and returns nothing
    env.error_forward = None
    q = recv(201, 0x7B, 8192, 0x810000, sched=16, reduce=True, fmt=D.FMT_FP32, addr_a=0x890000)
    await env.post(q)
    await env.announce(PEER, **snd(91, 0x92, 0x7B, 8192, 0xA000))
    await finish(env, q)
    await env.cycles(40)
    assert len(env.chunk_frees) == len(dropped), "a completed receive must leave its chunks to the mover"
    no_aborts(env)


def copies_of(env, r):
    return env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle)


def cancels_of(env, r):
    return env.ctl_of(D.MSG_RCV_CANCEL, r.slot, since=r.post_cycle)


async def finish_wild(env, r):
    """finish() for a receive whose RCV_RDY went to more than one rank."""
    fin = await env.wait_fin(r)
    env.check_transfer(r, fin, since=r.post_cycle)
    count = len(env.cpls)
    await env.fin_ack(r, fin)
    await env.wait_for(lambda: len(env.cpls) > count, what="completion")
    assert env.cpls[-1][1:] == (r.sched, r.vertex)
    env.rules.finish(r)
    return fin


@cocotb.test()
async def test_any_tag_from_one_source(dut):
    """ANY_TAG with a specific source sends one wildcard RCV_RDY, and the FIN names the send's tag."""
    env = await bench(dut, 20)
    r = recv(200, 0x10, 4096, 0x700000, any_tag=1, rank=3)
    await env.post(r)
    await env.wait_for(lambda: env.ctl_of(D.MSG_RCV_RDY, r.slot), what="RCV_RDY")
    (rdy,) = env.ctl_of(D.MSG_RCV_RDY, r.slot)
    env.check_rcv_rdy(r, rdy["rgen"])
    outcome = await env.announce(PEER, **snd(40, 0x90, 0x4242, 3000, 0x8800, rank=4))
    assert outcome == "unmatched"
    await env.wait_for(lambda: env.unmatched == 1, what="other source dropped")
    outcome = await env.announce(PEER, **snd(41, 0x91, 0x4242, 3000, 0x9900))
    assert outcome is r
    fin = await finish_wild(env, r)
    assert fin["tag"] == 0x4242 and not env.ctl_of(D.MSG_RCV_CANCEL)
    dut._log.info("ANY_TAG receive took tag 0x4242 from rank 3 only")
    no_aborts(env)


@cocotb.test()
async def test_any_source_copies_and_cancel(dut):
    """ANY_SOURCE copies go to every other member through the rank map; a start cancels the rest."""
    env = await bench(dut, 21)
    size, local, base = 12, 5, 1000
    env.comm_table[COMM] = (size, base)
    env.rankmap = {base + rank: 0x200 + 3 * rank for rank in range(size)}

    # Three copies leave and the transport then holds its credit, so later
    # copies wait in the engine when the receive starts and must never leave.
    env.ctl_ready_p = 1.0
    env.set_ctl_credit(3)
    w = recv(210, 0x31, 8192, 0x800000, sched=2, any_source=1, local_rank=local)
    await env.post(w)
    await env.wait_for(lambda: len(copies_of(env, w)) == 3, what="three copies")
    await env.cycles(80)
    start_rank = 2
    outcome = await env.announce(0x200 + 3 * start_rank, **snd(50, 0xA0, 0x31, 5000, 0xA000, rank=start_rank,
                                                                dst=local))
    assert outcome is w
    # the receive has started once its first RDMA read is out
    await env.wait_for(lambda: env.reads_of(w.slot), what="first read")
    start_cycle = env.cycle
    env.set_ctl_credit(None)
    env.ctl_ready_p = 0.8
    await finish_wild(env, w)
    await env.wait_for(lambda: not (env.busy >> 2) & 1, what="slot freed", limit=ABORT_BOUND)
    copies = copies_of(env, w)
    ranks = [m["src"] for m in copies]
    assert ranks == [rank for rank in range(len(ranks) + 1) if rank != local][:len(ranks)], ranks
    assert len(ranks) == 3, f"{len(ranks)} copies left, expected the 3 that had credit before the start"
    assert all(m["cycle"] < start_cycle for m in copies), "a copy queued at the start left after it"
    for m in copies:
        assert m["peer"] == env.rankmap[base + m["src"]] and m["flags"] == 3 and m["dst"] == local
        assert (m["comm"], m["tag"], m["sched"]) == (COMM, 0x31, 2)
    cancels = cancels_of(env, w)
    assert sorted(m["peer"] for m in cancels) == sorted(env.rankmap[base + r] for r in ranks if r != start_rank)
    assert max(m["cycle"] for m in copies) < min(m["cycle"] for m in cancels)
    assert all(m["rgen"] == copies[0]["rgen"] for m in copies + cancels)
    dut._log.info("%d copies before the start, %d cancels", len(copies), len(cancels))

    # every copy leaves before an ACK from the last rank starts the receive
    w2 = recv(211, 0x32, 8192, 0x900000, sched=2, any_source=1, local_rank=local)
    await env.post(w2)
    await env.wait_for(lambda: len(copies_of(env, w2)) == size - 1, what="all copies")
    last = size - 1
    outcome = await env.announce(0x200 + 3 * last, kind=D.MSG_ACK, rslot=w2.slot, rgen=copies_of(env, w2)[0]["rgen"],
                                 **snd(51, 0xA1, 0x32, 100, 0xB000, rank=last, dst=local))
    assert outcome is w2
    await finish_wild(env, w2)
    await env.wait_for(lambda: not (env.busy >> 2) & 1, what="slot freed", limit=ABORT_BOUND)
    cancelled = sorted(m["peer"] for m in cancels_of(env, w2))
    assert cancelled == sorted(env.rankmap[base + r] for r in range(size) if r not in (local, last))
    # the copy waiting in the output register at the start was looked up before it was withdrawn
    assert len(env.comm_reads) == 2
    assert len(env.rankmap_reads) == len(copies) + 1 + len(cancels) + size - 1 + size - 2
    no_aborts(env)


@cocotb.test()
async def test_any_source_abort(dut):
    """An aborted ANY_SOURCE receive stops its copies and cancels exactly those that left."""
    env = await bench(dut, 22)
    size, local, base = 9, 0, 64
    env.comm_table[COMM] = (size, base)
    env.rankmap = {base + rank: 0x300 + rank for rank in range(size)}
    env.ctl_ready_p = 1.0
    env.set_ctl_credit(3)
    w = recv(220, 0x41, 64, 0xA00000, sched=3, any_source=1, local_rank=local)
    await env.post(w)
    await env.wait_for(lambda: len(copies_of(env, w)) == 3, what="three copies")
    await env.cycles(80)
    env.aborting = 1 << 3
    await env.wait_for(lambda: any(u[1] == w.slot for u in env.unposts), what="unpost", limit=ABORT_BOUND)
    await env.cycles(40)
    env.set_ctl_credit(None)
    env.ctl_ready_p = 0.8
    await env.wait_for(lambda: not (env.busy >> 3) & 1, what="busy low", limit=ABORT_BOUND)
    env.aborting = 0
    copies = copies_of(env, w)
    cancels = cancels_of(env, w)
    assert len(copies) == 3, f"{len(copies)} copies left, expected the 3 that had credit before the abort"
    assert sorted(m["peer"] for m in cancels) == sorted(m["peer"] for m in copies)
    assert max(m["cycle"] for m in copies) < min(m["cycle"] for m in cancels)
    assert any(u[1] == w.slot for u in env.unposts) and not env.cpls
    dut._log.info("aborted after %d of %d copies", len(copies), size - 1)

    # a communicator of one member owes no copy, and its abort frees the slot at once
    env.comm_table[COMM] = (1, base)
    alone = recv(221, 0x42, 64, 0xA10000, sched=4, any_source=1, local_rank=0)
    await env.post(alone)
    await env.cycles(40)
    assert not copies_of(env, alone)
    env.aborting = 1 << 4
    await env.wait_for(lambda: not (env.busy >> 4) & 1, what="busy low", limit=ABORT_BOUND)
    env.aborting = 0
    assert not cancels_of(env, alone)
    no_aborts(env)


async def post_many(env, count, sched, vertex, tag):
    """Queue `count` receives of one schedule and wait until the matcher holds them all."""
    start = len(env.posts)
    batch = [recv(vertex + i, tag, 64, 0x1000_0000 + 0x100 * i, sched=sched) for i in range(count)]
    for r in batch:
        env.dsp_queue.append(r)
    await env.wait_for(lambda: len(env.post_dones) >= start + count, limit=8 * count + 2000,
                       what=f"{count} posts of schedule {sched}")
    return batch


async def abort_cycles(env, sched, limit):
    env.aborting = 1 << sched
    begin = env.cycle
    await env.wait_for(lambda: not (env.busy >> sched) & 1, limit=limit, what=f"abort of schedule {sched}")
    env.aborting = 0
    return env.cycle - begin


@cocotb.test()
async def test_abort_walks_own_slots(dut):
    """An abort visits only its own schedule's slots: 4,096 posted receives, then 8 beside 4,088."""
    env = await bench(dut, 23)
    env.ctl_ready_p = 1.0
    await post_many(env, 4096, 5, 0, 0x51)
    await env.wait_for(lambda: len(env.ctl_of(D.MSG_RCV_RDY)) == 4096, limit=20000, what="4,096 RCV_RDY")
    cycles = await abort_cycles(env, 5, 8 * 4096)
    cancels = env.ctl_of(D.MSG_RCV_CANCEL)
    assert len(env.unposts) == 4096 and len(cancels) == 4096 and not env.mat_posted
    dut._log.info("abort of 4,096 posted receives: %d cycles, %.2f per receive", cycles, cycles / 4096)
    # the matcher takes one unpost every 4 cycles, which bounds this abort
    assert cycles <= 4 * 4096 + 1024, f"abort of 4,096 posted receives took {cycles} cycles"

    # a small schedule beside a full one is walked alone
    await post_many(env, 4088, 6, 0, 0x52)
    small = await post_many(env, 8, 7, 5000, 0x53)
    await env.wait_for(lambda: len(env.ctl_of(D.MSG_RCV_RDY)) == 8192, limit=20000, what="RCV_RDY drained")
    cycles = await abort_cycles(env, 7, 4096)
    dut._log.info("abort of 8 posted receives beside 4,088 others: %d cycles", cycles)
    assert cycles <= 128, f"abort of 8 posted receives took {cycles} cycles"
    assert len([p for p in env.mat_posted if p["sched"] == 6]) == 4088
    assert not [p for p in env.mat_posted if p["sched"] == 7]
    sevens = [p["slot"] for p in env.posts if p["sched"] == 7]
    assert len(sevens) == len(small) and all(any(u[1] == slot for u in env.unposts) for slot in sevens)
    no_aborts(env)


@cocotb.test()
async def test_abort_after_first_posts(dut):
    """The first posts after reset, two schedules side by side, then an abort of the one posted first."""
    env = await bench(dut, 24)
    first = [recv(150 + i, 0xA0 + i, 64, 0x110000 + 0x1000 * i, sched=20) for i in range(2)]
    other = recv(152, 0xA2, 64, 0x118000, sched=21)
    for r in first + [other]:
        await env.post(r)
    dut._log.info("first posts after reset in slots %s, other schedule in slot %d",
                  [r.slot for r in first], other.slot)

    # every posted receive of the aborting schedule leaves the matcher, the other one stays
    env.aborting = 1 << 20
    await env.wait_for(lambda: not (env.busy >> 20) & 1, what="abort of schedule 20", limit=ABORT_BOUND)
    env.aborting = 0
    for r in first:
        assert any(u[1] == r.slot for u in env.unposts), f"posted receive in slot {r.slot} never left the matcher"
        env.rules.unpost(r)
        cancels = env.ctl_of(D.MSG_RCV_CANCEL, r.slot)
        assert len(cancels) == len(env.ctl_of(D.MSG_RCV_RDY, r.slot)), \
            f"slot {r.slot}: RCV_CANCEL must follow exactly a RCV_RDY that left"
    assert not any(u[1] == other.slot for u in env.unposts), "a receive of another schedule left the matcher"
    assert (env.busy >> 21) & 1
    dut._log.info("abort of schedule 20 took its two receives out")

    # the receive of the other schedule still starts and completes
    outcome = await env.announce(PEER, **snd(12, 0x71, 0xA2, 64, 0x6000))
    assert outcome is other
    await finish(env, other)
    no_aborts(env)


# Owed work meeting the owe queue's head check (review finding T-01)


async def fill_control_queue(env, count, sched, vertex, tag):
    """Post `count` receives of one schedule whose RCV_RDYs fill the engine's control queue."""
    fillers = [recv(vertex + i, tag + i, 64, 0x2000_0000 + 0x1000 * i, sched=sched, rank=7) for i in range(count)]
    for r in fillers:
        await env.post(r)
    await env.cycles(40)
    return fillers


@cocotb.test()
async def test_fin_owed_around_head_check(dut):
    """A FIN that becomes owed in each cycle around the head check of its slot's queued entry leaves once."""
    env = await bench(dut, 30)
    env.ctl_ready_p = 1.0
    env.auto_complete = False
    env.wr_delay = (24, 24)
    offsets = list(range(-12, 13))
    for index, offset in enumerate(offsets):
        # With no control credit the queue fills, so R's RCV_RDY entry waits in the owe queue
        env.set_ctl_credit(0)
        await fill_control_queue(env, 9, 9, 3000 + 20 * index, 0x7000 + 0x20 * index)
        r = recv(600 + index, 0x6000 + index, 256, 0x3000_0000 + 0x10000 * index, sched=8)
        await env.post(r)
        await env.cycles(20)
        assert not env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle)

        # The start cancels the RCV_RDY but the entry stays queued. The write
        # response that makes FIN owed comes at a known cycle, and control
        # credit returns at that cycle plus the offset.
        outcome = await env.announce(PEER, **snd(100 + index, 0x300 + index, 0x6000 + index, 256, 0x40000))
        assert outcome is r
        await env.wait_for(lambda: env.held_pieces, what="held read")
        env.release_held(delay=2)
        await env.wait_for(lambda: any("wr_due" in p for p in env.reads_of(r.slot, r.post_cycle)),
                           what="write response scheduled")
        (piece,) = env.reads_of(r.slot, r.post_cycle)
        release = piece["wr_due"] + offset
        assert release > env.cycle, "the sweep starts too late for its offset"
        await env.cycles(release - env.cycle)
        env.set_ctl_credit(None)
        fin = await env.wait_fin(r)
        dut._log.info("offset %+d: write response in cycle %d, credit back in %d, FIN left in %d",
                      offset, piece["wr_due"], release, fin["cycle"])
        assert not env.ctl_of(D.MSG_RCV_RDY, r.slot, since=r.post_cycle), "a cancelled RCV_RDY left"
        env.check_transfer(r, fin, since=r.post_cycle)
        count = len(env.cpls)
        await env.fin_ack(r, fin)
        await env.wait_for(lambda: len(env.cpls) > count, what="completion")
        assert env.cpls[-1][1:] == (r.sched, r.vertex)
        env.rules.finish(r)
        await env.cycles(60)
        assert len(env.ctl_of(D.MSG_FIN, r.slot, since=r.post_cycle)) == 1
    await env.wait_for(lambda: not (env.busy >> 8) & 1, what="slots of schedule 8 freed")
    no_aborts(env)


@cocotb.test()
async def test_abort_and_reuse_with_queued_entry(dut):
    """Abort and reuse of a slot whose owe queue entry waits while control credit is exhausted."""
    env = await bench(dut, 31)
    env.ctl_ready_p = 1.0
    env.set_ctl_credit(0)
    await fill_control_queue(env, 9, 9, 4000, 0x7800)

    # Each receive is aborted before its RCV_RDY can leave, and its slot is
    # taken again at once by the next post.
    owners = []
    for round_index in range(3):
        r = recv(700 + round_index, 0x6100 + round_index, 64, 0x3800_0000 + 0x1000 * round_index,
                 sched=10 + round_index)
        await env.post(r)
        owners.append(r)
        if owners[0] is not r:
            assert r.slot == owners[0].slot, "the freed slot was expected back first"
        await env.cycles(20)
        env.aborting = 1 << r.sched
        await env.wait_for(lambda: not (env.busy >> r.sched) & 1, what="abort with credit exhausted",
                           limit=ABORT_BOUND)
        env.aborting = 0
        env.rules.unpost(r)
        assert any(u[1] == r.slot for u in env.unposts)
    dut._log.info("three aborts of slot %d with control credit exhausted", owners[0].slot)

    # The slot's last owner is served by the entry that the first one queued
    last = recv(710, 0x6200, 512, 0x3900_0000, sched=14)
    await env.post(last)
    assert last.slot == owners[0].slot
    await env.cycles(20)
    env.set_ctl_credit(None)
    await env.wait_for(lambda: env.ctl_of(D.MSG_RCV_RDY, last.slot, since=last.post_cycle), what="RCV_RDY")
    await env.cycles(100)
    for r in owners:
        assert not [m for m in env.ctl_of(D.MSG_RCV_RDY, r.slot) if m["cycle"] < last.post_cycle], \
            "a RCV_RDY of an aborted owner left"
        assert not env.ctl_of(D.MSG_RCV_CANCEL, r.slot), "an aborted owner whose RCV_RDY never left sent RCV_CANCEL"
    (rdy,) = env.ctl_of(D.MSG_RCV_RDY, last.slot, since=last.post_cycle)
    env.check_rcv_rdy(last, rdy["rgen"])
    outcome = await env.announce(PEER, **snd(200, 0x333, 0x6200, 500, 0x50000))
    assert outcome is last
    await finish(env, last)
    no_aborts(env)


@cocotb.test()
async def test_any_source_one_credit(dut):
    """With one control credit, an ANY_SOURCE receive that starts stops its queued copies and cancels the rest."""
    env = await bench(dut, 32)
    size, local, base = 10, 4, 2000
    env.comm_table[COMM] = (size, base)
    env.rankmap = {base + rank: 0x400 + rank for rank in range(size)}
    env.ctl_ready_p = 1.0
    env.set_ctl_credit(1, delay=60)
    for trial, (start_rank, wait_copies) in enumerate([(1, 2), (7, 5), (9, 1)]):
        w = recv(800 + trial, 0x51 + trial, 4096, 0x4000_0000 + 0x10000 * trial, sched=15, any_source=1,
                 local_rank=local)
        await env.post(w)
        await env.wait_for(lambda: len(copies_of(env, w)) == wait_copies, what=f"{wait_copies} copies")
        outcome = await env.announce(env.rankmap[base + start_rank],
                                     **snd(300 + trial, 0x400 + trial, 0x51 + trial, 2000, 0x60000, rank=start_rank,
                                           dst=local))
        assert outcome is w
        await finish_wild(env, w)
        await env.wait_for(lambda: not (env.busy >> 15) & 1, what="slot freed", limit=ABORT_BOUND)
        first_read = min(p["cycle"] for p in env.reads_of(w.slot, w.post_cycle))
        copies = copies_of(env, w)
        ranks = [m["src"] for m in copies]
        assert ranks == [rank for rank in range(size) if rank != local][:len(ranks)], ranks
        assert len(ranks) < size - 1, "every copy left, so the case tested nothing"
        assert all(m["cycle"] < first_read for m in copies), "a copy left after its receive started"
        cancels = cancels_of(env, w)
        assert sorted(m["peer"] for m in cancels) == sorted(env.rankmap[base + r] for r in ranks if r != start_rank)
        assert max(m["cycle"] for m in copies) < min([m["cycle"] for m in cancels] + [1 << 40])
        dut._log.info("start by rank %d after %d copies: %d copies left, %d cancels", start_rank, wait_copies,
                      len(copies), len(cancels))
    no_aborts(env)



@cocotb.test()
async def test_cancel_keeps_its_run(dut):
    """RCV_CANCELs of an ANY_SOURCE receive that completed while they waited for control credit leave with
    the run the receive was posted in, after the next two runs of its schedule have started."""
    env = await bench(dut, 34)
    assert env.has_run, "the receive engine takes no run number and gives none with its messages and reads"
    size, local, start_rank, sched = 24, 1, 2, 6
    base = 3000
    env.comm_table[COMM] = (size, base)
    env.rankmap = {base + rank: 0x500 + rank for rank in range(size)}
    env.runs[sched] = 254
    env.ctl_ready_p = 1.0
    w = recv(900, 0x61, 4096, 0x5000_0000, sched=sched, any_source=1, local_rank=local)
    await env.post(w)
    await env.wait_for(lambda: len(copies_of(env, w)) == size - 1, what="every copy")

    dut._log.info("no control credit: the start queues cancels and the FIN waits behind them")
    env.set_ctl_credit(0)
    outcome = await env.announce(env.rankmap[base + start_rank],
                                 **snd(310, 0x410, 0x61, 4096, 0x70000, rank=start_rank, dst=local))
    assert outcome is w
    await env.wait_for(lambda: len(env.reads_of(w.slot)) == 2 and not env.rd_done_due and not env.wdone_due,
                       what="reads and writes of the transfer")
    await env.cycles(100)
    assert not cancels_of(env, w) and not env.ctl_of(D.MSG_FIN, w.slot, w.post_cycle)

    dut._log.info("credit returns until the FIN has left, then the receive completes")
    env.ctl_stop_type = D.MSG_FIN
    env.set_ctl_credit(1000)
    fin = await env.wait_fin(w)
    env.check_transfer(w, fin, since=w.post_cycle)
    await env.fin_ack(w, fin)
    await env.wait_for(lambda: (sched, w.vertex) in [c[1:] for c in env.cpls], what="completion")
    env.rules.finish(w)
    early = len(cancels_of(env, w))
    assert early < size - 2, "every cancel left before the FIN, so the case tested nothing"

    dut._log.info("runs 255 and 0 start, and run 255 posts a receive, while %d cancels still wait",
                  size - 2 - early)
    env.next_run(sched)
    r = recv(901, 0x62, 256, 0x5100_0000, sched=sched, rank=5)
    await env.post(r)
    env.next_run(sched)
    await env.cycles(200)
    env.ctl_stop_type = None
    env.set_ctl_credit(None)
    await env.wait_for(lambda: len(cancels_of(env, w)) == size - 2 and env.ctl_of(D.MSG_RCV_RDY, r.slot, r.post_cycle),
                       what="the cancels and the new RCV_RDY")
    cancels = cancels_of(env, w)
    assert sorted(m["peer"] for m in cancels) == sorted(env.rankmap[base + k] for k in range(size)
                                                        if k not in (local, start_rank))
    runs = sorted({m["run"] for m in cancels})
    assert runs == [254], f"cancels of a receive of run 254 left with runs {runs}"
    assert r.run == 255
    env.check_rcv_rdy(r, env.ctl_of(D.MSG_RCV_RDY, r.slot, r.post_cycle)[0]["rgen"])
    dut._log.info("%d cancels before the FIN and %d after the run changes, all of run 254", early,
                  size - 2 - early)
    no_aborts(env)


# Intake rate


def intake_rate(env, since, label):
    events = sorted([c for c, _ in env.dsp_taken if c >= since] + [m[0] for m in env.msg_taken if m[0] >= since])
    rate = (len(events) - 1) / (events[-1] - events[0])
    env.dut._log.info("%s: %d intakes in %d cycles, %.3f per cycle", label, len(events), events[-1] - events[0], rate)
    return rate


@cocotb.test()
async def test_sustained_intake(dut):
    """Posts, SND_RDYs and FIN_ACKs taken back to back, one every 4 cycles or better in each stage."""
    env = await bench(dut, 33)
    env.ctl_ready_p = env.rd_ready_p = env.cpl_ready_p = env.chunk_ready_p = 1.0
    env.loader_busy_p = 0.0
    env.mat_gap = 1
    count = 192
    rates = {}

    def batch(first, sgen):
        return [(recv(1000 + first + i, 0x9000 + first + i, 64, 0x5000_0000 + 0x100 * (first + i), sched=i % 8,
                      rank=i % 8), dict(sslot=i, sgen=sgen)) for i in range(count)]

    def snd_rdy(r, s):
        return (message(D.MSG_SND_RDY, comm=COMM, src=r.rank, dst=9, tag=r.tag, sslot=s["sslot"], sgen=s["sgen"],
                        length=64, addr=0x70000 + 0x40 * s["sslot"]), PEER)

    # posts alone
    first, second = batch(0, 0x110), batch(count, 0x220)
    since = env.cycle
    for r, _ in first:
        env.dsp_queue.append(r)
    await env.wait_for(lambda: len(env.post_dones) >= count, limit=20 * count, what="first posts")
    rates["posts"] = intake_rate(env, since, "posts")

    # an SND_RDY for every posted receive, with a second batch of posts
    since = env.cycle
    for (r, s), (r2, _) in zip(first, second):
        env.msg_queue.append(snd_rdy(r, s))
        env.dsp_queue.append(r2)
    await env.wait_for(lambda: len(env.ctl_of(D.MSG_FIN)) >= count and len(env.post_dones) >= 2 * count,
                       limit=40 * count, what="first FINs and second posts")
    rates["SND_RDY and posts"] = intake_rate(env, since, "SND_RDY and posts")

    # FIN_ACK for the first batch, with SND_RDYs for the second
    since = env.cycle
    fins = env.ctl_of(D.MSG_FIN)
    for fin, (r2, s2) in zip(fins, second):
        env.msg_queue.append((message(D.MSG_FIN_ACK, comm=fin["comm"], src=fin["src"], dst=fin["dst"], tag=fin["tag"],
                                      sslot=fin["sslot"], sgen=fin["sgen"], rslot=fin["rslot"], rgen=fin["rgen"]),
                              PEER))
        env.msg_queue.append(snd_rdy(r2, s2))
    await env.wait_for(lambda: len(env.cpls) >= count and len(env.ctl_of(D.MSG_FIN)) >= 2 * count,
                       limit=40 * count, what="completions and second FINs")
    rates["FIN_ACK and SND_RDY"] = intake_rate(env, since, "FIN_ACK and SND_RDY")

    assert sorted(c[2] for c in env.cpls) == sorted(r.vertex for r, _ in first)
    assert env.stale == 0 and env.unmatched == 0
    for label, rate in rates.items():
        assert rate >= 0.25, f"{label}: {rate:.3f} intakes per cycle, below one every 4 cycles"
    no_aborts(env)
