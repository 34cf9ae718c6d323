"""Transport interface unit tests against the work request model in xport_env."""

import itertools

import cocotb
from cocotb.triggers import RisingEdge

from mdo_defs import D
from xport_env import (BEAT_BYTES, CTL_POOL, WR_READ, WR_SEND_INLINE, WR_WRITE, Env, get_pieces,
                       rdma_desc)

ERR_TRANSPORT = D.ERR_TRANSPORT
ERR_WR_TIMEOUT = D.ERR_WR_TIMEOUT


def ctl_msg(peer, sched, ident, run=0):
    return {"peer": peer, "sched": sched, "data": (ident << 256) | (peer << 32) | 0x1, "run": run}


def read_req(slot, sched, local, length, remote=0x7000_0000, peer=3, reduce=0, chunk=0, run=0):
    return {"peer": peer, "sched": sched, "slot": slot, "remote": remote + local, "local": local,
            "bytes": length, "reduce": reduce, "chunk": chunk, "format": 2, "operator": 3,
            "saturate": 1, "run": run}


def message(kind, ident):
    return kind | (ident << 64)


async def autocomplete(env, opcodes, delay=5):
    """Transport model: complete every work request of the given opcodes after a delay."""
    seen = 0
    while True:
        await RisingEdge(env.dut.clk)
        while seen < len(env.wrs):
            wr = env.wrs[seen]
            seen += 1
            if wr["opcode"] in opcodes:
                cocotb.start_soon(_late_complete(env, wr, delay))


async def _late_complete(env, wr, delay):
    await env.cycles(delay)
    if wr["opcode"] == WR_READ:
        await env.respond(wr["tag"], wr["length"])
    await env.complete(wr["tag"])


@cocotb.test()
async def test_credits(dut):
    """Nothing leaves without a credit, completions return credits, loads apply only when idle."""
    env = Env(dut, seed=11)
    await env.start()
    dut._log.info("credits 3 control, 2 bulk")
    await env.load_credits(3, 2)
    for i in range(6):
        env.rcv_ctl.queue.append(ctl_msg(100 + i, 1, i))
    for i in range(5):
        env.rcv_rd.queue.append(read_req(i, 2, 0x1000 * (i + 1), 256))
    await env.cycles(100)
    assert len(env.wrs_of(WR_SEND_INLINE)) == 3, env.wrs
    assert len(env.wrs_of(WR_READ)) == 2, env.wrs
    dut._log.info("a load while busy is ignored")
    await env.load_credits(10, 10, expect_applied=False)
    await env.cycles(50)
    assert len(env.wrs) == 5
    dut._log.info("completions return credits one at a time")
    for completed in range(11):
        assert len(env.wrs) > completed, "requests wait with no work request outstanding"
        wr = env.wrs[completed]
        if wr["opcode"] == WR_READ:
            await env.respond(wr["tag"], wr["length"])
        await env.complete(wr["tag"])
        await env.cycles(30)
    await env.cycles(50)
    assert len(env.wrs_of(WR_SEND_INLINE)) == 6
    assert len(env.wrs_of(WR_READ)) == 5
    assert int(dut.xp_idle.value) == 1
    assert sorted(w["peer"] for w in env.wrs_of(WR_SEND_INLINE)) == list(range(100, 106))
    assert len(env.rxd.items) == 10, "every read answered with two beats"
    env.check_clean()


@cocotb.test()
async def test_tag_pools(dut):
    """All 64 control tags stay usable while reads that never complete hold all 192 bulk tags."""
    env = Env(dut, seed=12)
    await env.start()
    dut._log.info("credits above the pool sizes are clamped to 64 and 192")
    await env.load_credits(300, 511)
    for i in range(250):
        env.rcv_rd.queue.append(read_req(i, 4, 0x10_0000 + 0x800 * i, 2048))
    for i in range(64):
        env.snd_ctl.queue.append(ctl_msg(i, 5, i))
    await env.wait_for(lambda: len(env.wrs) >= 256, what="256 work requests")
    await env.cycles(200)
    reads = env.wrs_of(WR_READ)
    inline = env.wrs_of(WR_SEND_INLINE)
    assert len(reads) == 192, len(reads)
    assert sorted(w["tag"] for w in reads) == list(range(64, 256))
    assert sorted(w["tag"] for w in inline) == list(range(64))
    dut._log.info("control keeps flowing with the bulk pool full")
    for wr in inline:
        await env.complete(wr["tag"])
    for i in range(64, 200):
        env.snd_ctl.queue.append(ctl_msg(i, 5, i))
    task = cocotb.start_soon(autocomplete(env, {WR_SEND_INLINE}, delay=3))
    await env.wait_for(lambda: len(env.wrs_of(WR_SEND_INLINE)) == 200, what="200 control requests")
    await env.cycles(100)
    task.cancel()
    assert len(env.wrs_of(WR_READ)) == 192
    assert len(env.beats) == 200
    assert int(dut.xp_busy.value) >> 4 & 1
    env.check_clean()


@cocotb.test()
async def test_priority(dut):
    """Control requests go ahead of bulk requests."""
    env = Env(dut, seed=13)
    await env.start()
    await env.load_credits(64, 192)
    env.pause(env.wr_sink, itertools.repeat(True))
    for i in range(20):
        env.rcv_rd.queue.append(read_req(i, 1, 0x4000 + 0x800 * i, 512))
        env.rcv_ctl.queue.append(ctl_msg(200 + i, 2, i))
        env.snd_ctl.queue.append(ctl_msg(300 + i, 3, 100 + i))
    await env.cycles(40)
    env.pause(env.wr_sink, itertools.repeat(False))
    await env.wait_for(lambda: len(env.wrs) == 60, what="60 work requests")
    kinds = [w["opcode"] for w in env.wrs]
    last_inline = max(i for i, k in enumerate(kinds) if k == WR_SEND_INLINE)
    first_read = min(i for i, k in enumerate(kinds) if k == WR_READ)
    dut._log.info("last SEND_INLINE at %d, first read at %d", last_inline, first_read)
    assert last_inline < first_read
    env.check_clean()


@cocotb.test()
async def test_pairing(dut):
    """The n-th SEND_INLINE pairs with the n-th control beat under back-pressure on both."""
    env = Env(dut, seed=14)
    await env.start()
    await env.load_credits(8, 8)
    rng = env.rng
    env.pause(env.wr_sink, (rng.random() < 0.6 for _ in itertools.count()))
    env.pause(env.ctl_sink, (rng.random() < 0.5 for _ in itertools.count()))
    sent = {}
    for i in range(300):
        msg = ctl_msg(i, i % 64, i)
        sent[i] = msg
        (env.snd_ctl if rng.random() < 0.5 else env.rcv_ctl).queue.append(msg)
    task = cocotb.start_soon(autocomplete(env, {WR_SEND_INLINE}, delay=7))
    await env.wait_for(lambda: len(env.beats) == 300 and len(env.wrs) == 300, limit=60000,
                       what="300 messages")
    task.cancel()
    inline = env.wrs_of(WR_SEND_INLINE)
    for n, (wr, beat) in enumerate(zip(inline, env.beats)):
        ident = beat >> 256
        assert sent[ident]["data"] == beat, f"beat {n} corrupted"
        assert wr["peer"] == sent[ident]["peer"], f"pair {n}: WR peer {wr['peer']}, beat of {ident}"
        assert wr["length"] == 64 and wr["local"] == 0 and wr["remote"] == 0
    dut._log.info("largest skew between the two streams: %d", env.pair_skew)
    assert env.pair_skew <= 2
    env.check_clean()


@cocotb.test()
async def test_completion_routing(dut):
    """Completions reach the receive engine, the abort port or only the credit pool."""
    env = Env(dut, seed=15)
    await env.start()
    await env.load_credits(2, 1)
    env.rcv_rd.queue.append(read_req(5, 3, 0x8000, 300))
    env.rcv_rd.queue.append(read_req(6, 3, 0x9000, 128))
    await env.wait_for(lambda: len(env.wrs) == 1, what="first read")
    first = env.wrs[0]
    assert (first["length"], first["local"], first["remote"]) == (300, 0x8000, 0x7000_8000)
    assert int(dut.xp_busy.value) == 1 << 3
    dut._log.info("a completion for a tag that is not outstanding is dropped")
    bogus = 64 if first["tag"] != 64 else 65
    await env.complete(bogus, opcode=WR_READ)
    await env.complete(3, opcode=WR_SEND_INLINE)
    await env.cycles(60)
    assert len(env.wrs) == 1 and not env.dones and not env.aborts
    dut._log.info("an OK completion reports the piece done")
    await env.respond(first["tag"], 300)
    await env.complete(first["tag"])
    await env.wait_for(lambda: len(env.wrs) == 2, what="second read")
    await env.cycles(10)
    assert [(s, e) for _, s, e in env.dones] == [(5, 0)]
    dut._log.info("an error completion reports the piece and aborts the schedule")
    await env.complete(env.wrs[1]["tag"], status=7)
    await env.cycles(20)
    assert [(s, e) for _, s, e in env.dones] == [(5, 0), (6, 1)]
    assert [(s, e) for _, s, e in env.aborts] == [(3, ERR_TRANSPORT)]
    assert int(dut.xp_busy.value) == 0
    dut._log.info("a control completion with an error aborts its schedule only")
    env.snd_ctl.queue.append(ctl_msg(40, 9, 1))
    await env.wait_for(lambda: len(env.wrs) == 3, what="control request")
    await env.complete(env.wrs[2]["tag"], status=1)
    await env.cycles(20)
    assert [(s, e) for _, s, e in env.aborts] == [(3, ERR_TRANSPORT), (9, ERR_TRANSPORT)]
    assert len(env.dones) == 2
    dut._log.info("received beats carry their piece context")
    beats = env.rxd.items
    assert len(beats) == 3 and [b["last"] for b in beats] == [0, 0, 1]
    for b in beats:
        assert (b["addr"], b["bytes"], b["sched"], b["owner"], b["id"]) == (0x8000, 300, 3, 0, 5)
        assert (b["format"], b["operator"], b["saturate"]) == (2, 3, 1)
    assert [b["data"] & 0xFF for b in beats] == [0, 1, 2]
    assert int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_timeout(dut):
    """A timed-out read becomes an orphan. Its late beats and completion are discarded,
    and only that completion frees the tag and credit."""
    timeout = 300
    env = Env(dut, seed=16)
    await env.start(wr_timeout=timeout)
    await env.load_credits(4, 1)
    env.rcv_rd.queue.append(read_req(11, 2, 0x2_0000, 1024))
    await env.wait_for(lambda: len(env.wrs) == 1, what="read")
    stuck = env.wrs[0]
    env.rcv_rd.queue.append(read_req(12, 2, 0x3_0000, 256))
    await env.wait_for(lambda: env.dones, limit=timeout + 1000, what="timeout report")
    fired = env.dones[0][0] - stuck["cycle"]
    dut._log.info("timeout reported %d cycles after acceptance", fired)
    assert timeout <= fired <= timeout + 512
    assert [(s, e) for _, s, e in env.dones] == [(11, 1)]
    assert [(s, e) for _, s, e in env.aborts] == [(2, ERR_WR_TIMEOUT)]
    assert len(env.timeouts) == 1
    await env.cycles(100)
    assert len(env.wrs) == 1, "the orphan still holds its credit"
    assert int(dut.xp_busy.value) == 1 << 2
    assert int(dut.xp_idle.value) == 0
    dut._log.info("late beats are discarded")
    await env.respond(stuck["tag"], 1024)
    await env.cycles(60)
    assert not env.rxd.items
    assert len(env.wrs) == 1
    dut._log.info("the late completion frees the tag and credit and reports nothing")
    await env.complete(stuck["tag"], status=5)
    await env.wait_for(lambda: len(env.wrs) == 2, what="second read")
    await env.cycles(10)
    assert len(env.dones) == 1 and len(env.aborts) == 1
    second = env.wrs[1]
    await env.respond(second["tag"], 256)
    await env.complete(second["tag"])
    await env.cycles(30)
    assert [(s, e) for _, s, e in env.dones] == [(11, 1), (12, 0)]
    assert [(b["id"], b["addr"]) for b in env.rxd.items] == [(12, 0x3_0000)] * 2
    assert int(dut.xp_busy.value) == 0 and int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_control_demux(dut):
    """Incoming messages split by type, unknown types are dropped, and a stalled send inbox
    does not hold back receive messages queued ahead of its overflow."""
    env = Env(dut, seed=17)
    await env.start()
    env.snd_msg.stalled = True
    send_kinds = (D.MSG_RCV_RDY, D.MSG_FIN)
    recv_kinds = (D.MSG_SND_RDY, D.MSG_ACK, D.MSG_FIN_ACK)
    plan = [(D.MSG_RCV_RDY, 1), (D.MSG_FIN, 2), (7, 3), (0, 4)]
    plan += [(recv_kinds[i % 3], 10 + i) for i in range(10)]
    plan += [(D.MSG_FIN, 30)] + [(D.MSG_SND_RDY, 40 + i) for i in range(3)] + [(15, 50)]
    for kind, ident in plan:
        await env.message(message(kind, ident), peer=1000 + ident)
    await env.cycles(200)
    got = [m["data"] >> 64 for m in env.rcv_msg.items]
    assert got[:10] == list(range(10, 20)), got
    assert not env.snd_msg.items
    env.snd_msg.stalled = False
    env.snd_msg.ready_p = 0.5
    await env.cycles(200)
    assert [m["data"] >> 64 for m in env.snd_msg.items] == [1, 2, 30]
    assert [m["data"] >> 64 for m in env.rcv_msg.items] == list(range(10, 20)) + [40, 41, 42]
    for m in env.snd_msg.items + env.rcv_msg.items:
        assert m["peer"] == 1000 + (m["data"] >> 64)
        assert (m["data"] & 0xF) in (send_kinds if m in env.snd_msg.items else recv_kinds)
    env.check_clean()


@cocotb.test()
async def test_get_put(dut):
    """A GET is read in pieces cut at 2 KB local boundaries and completes after every
    piece and every write acknowledgment. A PUT is one RDMA write."""
    env = Env(dut, seed=18)
    await env.start()
    await env.load_credits(4, 3)
    env.rxd.ready_p = 0.7
    local, remote, length = 0x4_0580, 0x99_0040, 9000
    expected = get_pieces(local, remote, length)
    env.rdma.queue.append({"desc": rdma_desc(5, 77, D.OPC_GET, 9, length, local, remote)})
    task = cocotb.start_soon(autocomplete(env, {WR_READ, WR_WRITE}, delay=4))
    last_ack = [0]

    async def mover():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            while seen < len(env.rxd.items):
                beat = env.rxd.items[seen]
                seen += 1
                if beat["last"]:
                    when = env.cycle + 40
                    env.wdone_plan.append((when, beat["owner"], beat["id"], 0))
                    last_ack[0] = when

    mover_task = cocotb.start_soon(mover())
    await env.wait_for(lambda: env.cpl.items, limit=5000, what="GET completion")
    reads = env.wrs_of(WR_READ)
    assert [(w["local"], w["remote"], w["length"]) for w in reads] == expected
    assert all(w["peer"] == 9 for w in reads)
    assert env.cpl.items[0]["sched"] == 5 and env.cpl.items[0]["vertex"] == 77
    assert env.cpl.items[0]["cycle"] > last_ack[0], "GET completed before its last acknowledgment"
    firsts = [b for i, b in enumerate(env.rxd.items) if i == 0 or env.rxd.items[i - 1]["last"]]
    assert [(b["addr"], b["bytes"]) for b in firsts] == [(p[0], p[2]) for p in expected]
    assert all(b["owner"] == 1 and b["sched"] == 5 for b in env.rxd.items)
    assert len(env.rxd.items) == sum(-(-p[2] // BEAT_BYTES) for p in expected)
    dut._log.info("PUT")
    env.rdma.queue.append({"desc": rdma_desc(6, 88, D.OPC_PUT, 12, 10000, 0x5_0000, 0x66_0000)})
    await env.wait_for(lambda: len(env.cpl.items) == 2, limit=2000, what="PUT completion")
    writes = env.wrs_of(WR_WRITE)
    assert [(w["local"], w["remote"], w["length"], w["peer"]) for w in writes] == [
        (0x5_0000, 0x66_0000, 10000, 12)]
    assert (env.cpl.items[1]["sched"], env.cpl.items[1]["vertex"]) == (6, 88)
    await env.cycles(20)
    assert int(dut.xp_busy.value) == 0
    task.cancel()
    mover_task.cancel()
    assert len(env.wrs_of(WR_SEND_INLINE)) == 0 and CTL_POOL == 64
    env.check_clean()


@cocotb.test()
async def test_forwarded_flag(dut):
    """A read completion tells whether the response's beats went to the mover: kept beats, an
    error with or without beats, beats of an aborting schedule, and timeouts before and after
    the beats."""
    timeout = 400
    env = Env(dut, seed=21)
    await env.start(wr_timeout=timeout)
    await env.load_credits(4, 8)
    expected = []

    async def one_read(slot, sched, local, length, respond, status, aborting=False):
        count = len(env.wrs)
        env.rcv_rd.queue.append(read_req(slot, sched, local, length))
        await env.wait_for(lambda: len(env.wrs) > count, what=f"read of slot {slot}")
        tag = env.wrs[count]["tag"]
        if aborting:
            env.aborting = 1 << sched
            await env.cycles(2)
        if respond:
            await env.respond(tag, length)
        await env.complete(tag, status=status)
        await env.wait_for(lambda: len(env.dones) > len(expected), what=f"report of slot {slot}")
        env.aborting = 0
        expected.append((slot, int(status != 0), int(respond and not aborting)))

    await one_read(21, 4, 0x1_0000, 1024, respond=True, status=0)
    await one_read(22, 4, 0x1_1000, 2048, respond=False, status=3)
    await one_read(23, 4, 0x1_2000, 640, respond=True, status=3)
    await one_read(24, 5, 0x1_3000, 512, respond=True, status=0, aborting=True)
    got = [(s, e, f) for (_, s, e), f in zip(env.dones, env.forwarded)]
    assert got == expected, f"reports {got}, expected {expected}"
    dut._log.info("completion reports carry the forwarded flag: %s", got)

    # a timeout after the beats were kept, and one before any beat
    env.rcv_rd.queue.append(read_req(25, 6, 0x2_0000, 384))
    await env.wait_for(lambda: len(env.wrs) == 5, what="read of slot 25")
    kept = env.wrs[4]
    await env.respond(kept["tag"], 384)
    env.rcv_rd.queue.append(read_req(26, 6, 0x2_1000, 256))
    await env.wait_for(lambda: len(env.wrs) == 6, what="read of slot 26")
    lost = env.wrs[5]
    await env.wait_for(lambda: len(env.dones) == 6, limit=timeout + 2000, what="two timeouts")
    got = sorted((s, e, f) for (_, s, e), f in zip(env.dones[4:], env.forwarded[4:]))
    assert got == [(25, 1, 1), (26, 1, 0)], f"timeout reports {got}"
    await env.respond(lost["tag"], 256)
    await env.complete(kept["tag"], status=0)
    await env.complete(lost["tag"], status=0)
    await env.cycles(40)
    assert len(env.dones) == 6
    ids = [b["id"] for b in env.rxd.items if b["last"]]
    assert ids == [21, 23, 25], f"responses forwarded for slots {ids}"
    assert int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_done_chunk(dut):
    """A read completion of a reduce piece names the chunk of its request, whether the read ends
    well, fails, has its beats dropped or times out, with several reads outstanding at once."""
    timeout = 400
    env = Env(dut, seed=22)
    await env.start(wr_timeout=timeout)
    await env.load_credits(4, 8)
    assert hasattr(dut, "xp_rcv_rd_done_chunk"), "xp_rcv_rd_done_chunk is missing"

    # four reduce reads in flight, completed in another order than issued
    plan = [(31, 7, 0x3_0000, 1024, 0x2A), (32, 7, 0x3_1000, 512, 0x15), (33, 7, 0x3_2000, 256, 0x3F),
            (34, 7, 0x3_3000, 384, 0x01)]
    for slot, sched, local, length, chunk in plan:
        env.rcv_rd.queue.append(read_req(slot, sched, local, length, reduce=1, chunk=chunk))
    await env.wait_for(lambda: len(env.wrs) == 4, what="four reads")
    tags = {wr["local"]: wr["tag"] for wr in env.wrs}
    expected = {}
    for slot, _, local, length, chunk in [plan[2], plan[0]]:
        await env.respond(tags[local], length)
        await env.complete(tags[local], status=0)
        expected[slot] = chunk
    await env.complete(tags[plan[3][2]], status=3)
    expected[plan[3][0]] = plan[3][4]
    env.aborting = 1 << 7
    await env.cycles(2)
    await env.respond(tags[plan[1][2]], plan[1][3])
    await env.complete(tags[plan[1][2]], status=0)
    expected[plan[1][0]] = plan[1][4]
    await env.wait_for(lambda: len(env.dones) == 4, what="four reports")
    env.aborting = 0
    got = {s: c for (_, s, _), c in zip(env.dones, env.done_chunks)}
    assert got == expected, f"reported chunks {got}, expected {expected}"
    flags = {s: f for (_, s, _), f in zip(env.dones, env.forwarded)}
    assert flags == {33: 1, 31: 1, 34: 0, 32: 0}, f"forwarded flags {flags}"
    dut._log.info("completions name their chunks: %s", got)

    # a timeout reports the chunk of the timed-out tag, and a later read reports its own
    env.rcv_rd.queue.append(read_req(35, 8, 0x4_0000, 256, reduce=1, chunk=0x33))
    await env.wait_for(lambda: len(env.wrs) == 5, what="read of slot 35")
    stuck = env.wrs[4]
    await env.wait_for(lambda: len(env.dones) == 5, limit=timeout + 2000, what="timeout")
    assert env.dones[4][1:] == (35, 1) and env.done_chunks[4] == 0x33, \
        f"timeout report {env.dones[4]} chunk {env.done_chunks[4]:#x}"
    await env.complete(stuck["tag"], status=0)
    await env.cycles(20)
    count = len(env.wrs)
    env.rcv_rd.queue.append(read_req(36, 8, 0x4_1000, 128, reduce=1, chunk=0x0C))
    await env.wait_for(lambda: len(env.wrs) > count, what="read of slot 36")
    again = env.wrs[count]
    await env.respond(again["tag"], 128)
    await env.complete(again["tag"], status=0)
    await env.wait_for(lambda: len(env.dones) == 6, what="report of slot 36")
    assert env.dones[5][1:] == (36, 0) and env.done_chunks[5] == 0x0C and env.forwarded[5] == 1
    await env.cycles(40)
    assert int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_run_tags(dut):
    """Every error report names the run given with its request, not the run current when the request
    is taken or when the error arrives, for transport errors and timeouts and across the number's
    wrap. A PUT or GET is numbered with the run current when its descriptor is taken."""
    timeout = 300
    env = Env(dut, seed=23)
    env.runs[4] = 6
    env.runs[5] = 7
    env.runs[9] = 0
    await env.start(wr_timeout=timeout)
    await env.load_credits(8, 8)

    dut._log.info("a message of run 5 waited until run 6 started, and one of run 6 follows it")
    env.snd_ctl.queue.append(ctl_msg(10, 4, 1, run=5))
    env.snd_ctl.queue.append(ctl_msg(11, 4, 2, run=6))
    env.rcv_rd.queue.append(read_req(20, 4, 0x6_0000, 256, run=6))
    await env.wait_for(lambda: len(env.wrs) == 3, what="two control requests and a read")
    first, second = env.wrs_of(WR_SEND_INLINE)
    read = env.wrs_of(WR_READ)[0]

    dut._log.info("errors of runs 5 and 6 arrive while run 6 is current")
    await env.complete(first["tag"], status=2)
    await env.wait_for(lambda: len(env.aborts) == 1, what="first report")
    await env.complete(second["tag"], status=2)
    await env.wait_for(lambda: len(env.aborts) == 2, what="second report")
    assert [(s, e) for _, s, e in env.aborts] == [(4, ERR_TRANSPORT)] * 2
    assert env.abort_runs == [5, 6], f"runs reported {env.abort_runs}, expected the runs given, [5, 6]"

    dut._log.info("a read of run 6 times out during run 7")
    env.next_run(4)
    await env.wait_for(lambda: len(env.aborts) == 3, limit=timeout + 1000, what="timeout report")
    assert env.aborts[2][1:] == (4, ERR_WR_TIMEOUT) and env.abort_runs[2] == 6
    await env.complete(read["tag"], status=0)

    dut._log.info("a cancel of run 255 is taken after the number wrapped to 0")
    env.rcv_ctl.queue.append(ctl_msg(12, 9, 3, run=255))
    await env.wait_for(lambda: len(env.wrs) == 4, what="control request of schedule 9")
    await env.complete(env.wrs[3]["tag"], status=1)
    await env.wait_for(lambda: len(env.aborts) == 4, what="wrap report")
    assert env.aborts[3][1:] == (9, ERR_TRANSPORT) and env.abort_runs[3] == 255

    dut._log.info("a GET taken in run 7 fails after run 8 has started")
    env.bump_on_take = {5}
    env.rdma.queue.append({"desc": rdma_desc(5, 61, D.OPC_GET, 9, 512, 0x8_0000, 0x90_0000)})
    await env.wait_for(lambda: len(env.wrs) == 5, what="read of the GET")
    env.bump_on_take = set()
    assert env.runs[5] == 8 and env.rdma.taken[-1][1]["current_run"] == 7
    await env.complete(env.wrs[4]["tag"], status=3)
    await env.wait_for(lambda: len(env.aborts) == 5, what="GET report")
    assert env.aborts[4][1:] == (5, ERR_TRANSPORT) and env.abort_runs[4] == 7, \
        f"GET read reported run {env.abort_runs[4]}, expected 7"

    dut._log.info("300 control requests and reads with runs of their own while the current runs change")
    rng = env.rng
    sent = {}
    for ident in range(100, 400):
        sched = rng.randrange(4)
        if rng.random() < 0.25:
            sent[ident] = read_req(ident, sched, 0x10_0000 + 0x100 * ident, 128, run=rng.randrange(256))
            env.rcv_rd.queue.append(sent[ident])
        else:
            sent[ident] = ctl_msg(ident % 7, sched, ident, run=rng.randrange(256))
            (env.snd_ctl if rng.random() < 0.5 else env.rcv_ctl).queue.append(sent[ident])

    async def change_runs():
        while True:
            await RisingEdge(dut.clk)
            env.bump_on_take = {sched for sched in range(4) if rng.random() < 0.2}
            if rng.random() < 0.05:
                env.next_run(rng.randrange(4))

    changer = cocotb.start_soon(change_runs())
    expected = []
    reports = len(env.aborts)
    for count in range(300):
        await env.wait_for(lambda: len(env.wrs) > 5 + count, what=f"request {count}")
        wr = env.wrs[5 + count]
        if wr["opcode"] == WR_SEND_INLINE:
            await env.wait_for(lambda: len(env.beats) > wr["index"], what=f"payload of request {count}")
            req = sent[env.beats[wr["index"]] >> 256]
        else:
            req = sent[[item for _, item in env.rcv_rd.taken if item["local"] == wr["local"]][0]["slot"]]
        await env.cycles(rng.randrange(4))
        if rng.random() < 0.3:
            expected.append((req["sched"], req["run"]))
            await env.complete(wr["tag"], status=rng.randrange(1, 256))
        else:
            await env.complete(wr["tag"])
    changer.cancel()
    await env.wait_for(lambda: len(env.aborts) == reports + len(expected), what="every report")
    await env.cycles(20)
    got = [(s, r) for (_, s, _), r in zip(env.aborts[reports:], env.abort_runs[reports:])]
    for n, (report, want) in enumerate(zip(got, expected)):
        assert report == want, f"report {n}: schedule and run {report}, expected {want}"
    apart = sum(1 for item in sent.values() if item["run"] != item["current_run"])
    dut._log.info("%d error reports named the run given with their request; %d of 300 requests were given "
                  "a run other than the current one", len(expected), apart)
    assert len(expected) > 50 and apart > 250
    assert int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_data_not_outstanding(dut):
    """Beats on a tag that is not outstanding are taken and discarded, before, beside and after a real response."""
    env = Env(dut, seed=23)
    await env.start()
    await env.load_credits(4, 4)

    dut._log.info("stray beats with nothing outstanding")
    await env.respond(70, 256)
    await env.respond(5, 128)
    await env.cycles(20)
    assert not env.rxd.items and not env.dones, "beats of a tag that was never issued reached the engine"

    dut._log.info("stray beats on another bulk tag while a read is outstanding")
    env.rcv_rd.queue.append(read_req(9, 4, 0x4000, 384))
    await env.wait_for(lambda: len(env.wrs) == 1, what="read")
    read = env.wrs[0]
    stray = 64 if read["tag"] != 64 else 65
    await env.respond(stray, 512)
    await env.cycles(10)
    assert not env.rxd.items, "beats of a tag that is not outstanding reached the engine"
    await env.respond(read["tag"], 384)
    await env.complete(read["tag"])
    await env.wait_for(lambda: env.dones, what="piece done")
    beats = env.rxd.items
    assert [b["last"] for b in beats] == [0, 0, 1], beats
    assert [b["data"] & 0xFFFF for b in beats] == [0, 1, 2]
    assert all((b["id"], b["sched"], b["addr"]) == (9, 4, 0x4000) for b in beats)
    assert [(s, e) for _, s, e in env.dones] == [(9, 0)]

    dut._log.info("a late beat on the tag after its completion")
    await env.respond(read["tag"], 128)
    await env.cycles(20)
    assert len(env.rxd.items) == 3, "a beat after the completion of its tag reached the engine"
    assert len(env.dones) == 1 and not env.aborts
    assert int(dut.xp_idle.value) == 1
    env.check_clean()
