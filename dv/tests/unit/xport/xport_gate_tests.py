"""Receive data gate of the transport interface: the open bit of each tag against its chunk,
read failures, aborting schedules, timeouts, orphans and tags reissued after a completion."""

import logging

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from xport_env import BULK_POOL, Env
from xport_tests import read_req

TIMEOUT = 300

log = logging.getLogger("cocotb.xport_gate")
log.setLevel(logging.INFO)


class Watch:
    """Samples s_axis_rxd once per cycle, after the cycle's inputs have settled."""

    def __init__(self, env):
        self.env = env
        self.samples = {}
        self.takes = []
        self.timeouts = []
        cocotb.start_soon(self._run())

    async def _run(self):
        d = self.env.dut
        middle = False
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            cycle = self.env.cycle
            valid = int(d.s_axis_rxd_tvalid.value)
            ready = int(d.s_axis_rxd_tready.value)
            tag = int(d.s_axis_rxd_tuser.value) if valid else None
            self.samples[cycle] = (valid, ready, tag, not middle)
            if int(d.xp_cnt_timeout.value):
                self.timeouts.append(cycle)
            if valid and ready:
                self.takes.append((cycle, tag, not middle))
                middle = not int(d.s_axis_rxd_tlast.value)

    def first_take(self, tag, after=0):
        for cycle, taken, first in self.takes:
            if taken == tag and first and cycle > after:
                return cycle
        return None

    def offers(self, tag, start, end):
        """Cycles in which a first beat of the tag was offered."""
        return [c for c in range(start, end) if c in self.samples and self.samples[c][0]
                and self.samples[c][2] == tag and self.samples[c][3]]

    def check_held(self, tag, chunk, start, end):
        """For a reduce read outstanding and not timed out, the port is ready for its first beat
        in exactly the cycles that follow a cycle in which the mover flagged the chunk open."""
        cycles = self.offers(tag, start, end)
        for cycle in cycles:
            expected = (self.env.chunk_drive[cycle - 1] >> chunk) & 1
            ready = self.samples[cycle][1]
            assert ready == expected, \
                f"tag {tag} cycle {cycle}: ready {ready}, chunk {chunk} open a cycle before: {expected}"
        return cycles


async def issue(env, request):
    count = len(env.wrs)
    env.rcv_rd.queue.append(request)
    await env.wait_for(lambda: len(env.wrs) > count, what=f"read of slot {request['slot']}")
    return env.wrs[count]


async def settle(env, count):
    await env.wait_for(lambda: len(env.dones) >= count, what=f"{count} completion reports")


@cocotb.test()
async def test_gate_chunk_open_close(dut):
    """A first beat waits while its chunk is closed and is taken in the cycle after the chunk
    opens. A chunk that closes in the cycle before the beat is offered holds it."""
    env = Env(dut, seed=41)
    await env.start()
    await env.load_credits(4, 16)
    watch = Watch(env)
    chunk = 5
    env.chunks.sched[chunk] = 2
    env.chunks.waiting.add(chunk)

    log.info("a response waits for its operand while the chunk flag toggles")
    wr = await issue(env, read_req(40, 2, 0x5_0000, 384, reduce=1, chunk=chunk))
    start = env.cycle
    task = cocotb.start_soon(env.respond(wr["tag"], 384))
    await env.cycles(40)
    assert not env.rxd.items, "a beat left before its chunk opened"
    toggles = 0
    while watch.first_take(wr["tag"]) is None and toggles < 200:
        if env.rng.random() < 0.3:
            env.chunks.waiting ^= {chunk}
        toggles += 1
        await env.cycles(1)
    env.chunks.waiting.discard(chunk)
    await task
    taken = watch.first_take(wr["tag"])
    offered = watch.check_held(wr["tag"], chunk, start, taken + 1)
    log.info("first beat offered for %d cycles, taken in cycle %d", len(offered), taken)
    assert taken is not None and len(offered) > 40
    await env.complete(wr["tag"])
    await settle(env, 1)

    log.info("the chunk closes around the cycle in which a first beat is offered")
    seen = set()
    for shift in range(-3, 4):
        env.rxd_src.pause = True
        wr = await issue(env, read_req(41 + shift + 3, 2, 0x6_0000 + 0x800 * (shift + 3), 256,
                                       reduce=1, chunk=chunk))
        await env.cycles(5)
        task = cocotb.start_soon(env.respond(wr["tag"], 256))
        await env.cycles(5)
        if shift < 0:
            env.rxd_src.pause = False
            await env.cycles(-shift)
        mark = env.cycle - 1
        env.chunks.waiting.add(chunk)
        if shift >= 0:
            await env.cycles(shift)
            env.rxd_src.pause = False
        await env.cycles(20)
        env.chunks.waiting.discard(chunk)
        await task
        close = min(c for c, v in env.chunk_drive.items() if c > mark and not (v >> chunk) & 1)
        offered = watch.check_held(wr["tag"], chunk, close - 10, env.cycle)
        assert offered, f"no first beat offered for shift {shift}"
        seen.add(offered[0] - close)
        await env.complete(wr["tag"])
        await settle(env, 2 + shift + 3)
    log.info("first offers relative to the closing cycle: %s", sorted(seen))
    assert min(seen) <= 0 and 1 in seen, f"offers {sorted(seen)} miss the closing cycle"
    assert all(e == 0 for _, _, e in env.dones)
    assert len(env.rxd.items) == 3 + 7 * 2
    env.check_clean()


@cocotb.test()
async def test_gate_read_failure(dut):
    """A failed operand read opens the chunk, and the held response is taken and forwarded to
    the mover in the cycle after."""
    env = Env(dut, seed=42)
    await env.start()
    await env.load_credits(4, 16)
    watch = Watch(env)
    chunk = 7
    env.chunks.sched[chunk] = 3
    env.chunks.waiting.add(chunk)
    wr = await issue(env, read_req(50, 3, 0x7_0000, 300, reduce=1, chunk=chunk))
    start = env.cycle
    task = cocotb.start_soon(env.respond(wr["tag"], 300))
    await env.cycles(60)
    assert not env.rxd.items
    env.chunks.failed.add(chunk)
    await task
    taken = watch.first_take(wr["tag"])
    watch.check_held(wr["tag"], chunk, start, taken + 1)
    failed_at = min(c for c, v in env.chunk_drive.items() if v >> chunk & 1 and c > start)
    log.info("read failure flagged in cycle %d, first beat taken in cycle %d", failed_at, taken)
    assert taken == failed_at + 1
    await env.complete(wr["tag"])
    await settle(env, 1)
    assert [(s, e) for _, s, e in env.dones] == [(50, 0)] and env.forwarded == [1]
    assert len(env.rxd.items) == 3 and all(b["chunk"] == chunk and b["reduce"] == 1 for b in env.rxd.items)
    env.check_clean()


@cocotb.test()
async def test_gate_aborting(dut):
    """An aborting schedule opens its chunks, and the held response is taken in the cycle
    after and discarded."""
    env = Env(dut, seed=43)
    await env.start()
    await env.load_credits(4, 16)
    watch = Watch(env)
    chunk = 9
    env.chunks.sched[chunk] = 6
    env.chunks.waiting.add(chunk)
    wr = await issue(env, read_req(60, 6, 0x8_0000, 512, reduce=1, chunk=chunk))
    start = env.cycle
    task = cocotb.start_soon(env.respond(wr["tag"], 512))
    await env.cycles(50)
    log.info("another schedule aborting leaves the chunk closed")
    env.aborting = 1 << 5
    await env.cycles(30)
    assert watch.first_take(wr["tag"]) is None
    env.aborting = 1 << 6
    await task
    taken = watch.first_take(wr["tag"])
    watch.check_held(wr["tag"], chunk, start, taken + 1)
    await env.complete(wr["tag"])
    await settle(env, 1)
    env.aborting = 0
    log.info("aborting schedule's response taken in cycle %d and discarded", taken)
    assert not env.rxd.items
    assert [(s, e) for _, s, e in env.dones] == [(60, 0)] and env.forwarded == [0]
    env.check_clean()


@cocotb.test()
async def test_gate_timeout_orphan(dut):
    """A timeout opens the gate of a held response in the cycle in which it is reported, and
    a response that arrives after its read timed out is taken at once. Both are discarded."""
    env = Env(dut, seed=44)
    await env.start(wr_timeout=TIMEOUT)
    await env.load_credits(4, 16)
    watch = Watch(env)
    chunk = 11
    env.chunks.sched[chunk] = 4
    env.chunks.waiting.add(chunk)

    held = await issue(env, read_req(70, 4, 0x9_0000, 256, reduce=1, chunk=chunk))
    start = env.cycle
    task = cocotb.start_soon(env.respond(held["tag"], 256))
    await env.wait_for(lambda: watch.timeouts, limit=TIMEOUT + 1000, what="timeout")
    await task
    taken = watch.first_take(held["tag"])
    watch.check_held(held["tag"], chunk, start, watch.timeouts[0])
    log.info("timeout reported in cycle %d, held beat taken in cycle %d", watch.timeouts[0], taken)
    assert taken == watch.timeouts[0]

    log.info("a response after its timeout")
    late = await issue(env, read_req(71, 4, 0x9_1000, 384, reduce=1, chunk=chunk))
    env.rxd_src.pause = True
    await env.wait_for(lambda: len(watch.timeouts) == 2, limit=TIMEOUT + 1000, what="second timeout")
    task = cocotb.start_soon(env.respond(late["tag"], 384))
    await env.cycles(3)
    env.rxd_src.pause = False
    await task
    offered = watch.offers(late["tag"], watch.timeouts[1], env.cycle)
    assert offered and watch.first_take(late["tag"]) == offered[0], "an orphan's beat waited"
    await env.cycles(20)
    assert not env.rxd.items, "beats of timed-out reads were kept"
    await env.complete(held["tag"])
    await env.complete(late["tag"])
    await env.cycles(20)
    assert [(s, e) for _, s, e in env.dones] == [(70, 1), (71, 1)]
    assert int(dut.xp_idle.value) == 1
    env.check_clean()


@cocotb.test()
async def test_gate_tag_reissue(dut):
    """With every bulk tag out, a completion frees one tag that a waiting reduce read takes at
    once. Its response, offered as soon as the work request is out, waits for its own closed
    chunk, whether the tag's last read was plain, a reduce read on an open chunk or an orphan.
    The last read's one-beat response is kept with its own context."""
    env = Env(dut, seed=45)
    await env.start()
    await env.load_credits(4, BULK_POOL)
    watch = Watch(env)
    env.chunks.sched.update({20: 8, 21: 8, 22: 8, 23: 8})
    env.chunks.waiting.update({21, 22, 23})

    log.info("fill all but one bulk tag with reads that stay outstanding")
    for slot in range(BULK_POOL - 1):
        env.rcv_rd.queue.append(read_req(1000 + slot, 9, 0x100_0000 + 0x800 * slot, 128))
    await env.wait_for(lambda: len(env.wrs) == BULK_POOL - 1, what="filler reads")
    fillers = list(env.wrs)

    def reported(slot):
        return any(s == slot for _, s, _ in env.dones)

    cases = [
        ("plain", read_req(80, 8, 0xA_0000, 128), 21),
        ("reduce on an open chunk", read_req(81, 8, 0xA_1000, 128, reduce=1, chunk=20), 22),
        ("orphan", read_req(82, 8, 0xA_2000, 128, reduce=1, chunk=20), 23),
    ]
    for index, (name, old_request, chunk) in enumerate(cases):
        log.info("last read %s, next read on closed chunk %d", name, chunk)
        if name == "orphan":
            # every filler times out as well and becomes an orphan
            dut.csr_wr_timeout.value = TIMEOUT
        old = await issue(env, old_request)
        kept_before = len(env.rxd.items)
        if name == "orphan":
            await env.wait_for(lambda: reported(old_request["slot"]), limit=TIMEOUT + 1000,
                               what="timeout of the last read")
        count = len(env.wrs)
        slot = 90 + index
        local = 0xB_0000 + 0x800 * index
        env.rcv_rd.queue.append(read_req(slot, 8, local, 256, reduce=1, chunk=chunk))
        await env.cycles(20)
        assert len(env.wrs) == count, "a read went out with every bulk tag in use"
        await env.respond(old["tag"], 128)
        await env.complete(old["tag"])
        completed = env.cycle
        await env.wait_for(lambda: len(env.wrs) > count, what="reissued tag")
        new = env.wrs[count]
        assert new["tag"] == old["tag"], f"new read took tag {new['tag']}, freed tag {old['tag']}"
        start = env.cycle
        task = cocotb.start_soon(env.respond(new["tag"], 256))
        log.info("tag %d completion sent in cycle %d, reissue accepted in cycle %d",
                      old["tag"], completed, new["cycle"])
        assert new["cycle"] - completed <= 8
        await env.cycles(40)
        assert watch.first_take(new["tag"], start) is None, "the new read's beat left on the old bit"
        env.chunks.waiting.discard(chunk)
        await task
        taken = watch.first_take(new["tag"], start)
        offered = watch.check_held(new["tag"], chunk, start, taken + 1)
        assert len(offered) >= 40
        await env.complete(new["tag"])
        await env.wait_for(lambda: reported(slot), what=f"report of slot {slot}")
        kept = env.rxd.items[kept_before:]
        expected = [] if name == "orphan" else [(old_request["slot"], old_request["local"], 1)]
        expected += [(slot, local, 0), (slot, local, 1)]
        got = [(b["id"], b["addr"], b["last"]) for b in kept]
        assert got == expected, f"{name}: beats {got}, expected {expected}"
        assert all(b["chunk"] == chunk and b["reduce"] == 1 for b in kept[-2:])

    own = [(s, e) for _, s, e in env.dones if s < 1000]
    assert own == [(80, 0), (90, 0), (81, 0), (91, 0), (82, 1), (92, 0)], f"reports {own}"
    for wr in fillers:
        await env.complete(wr["tag"])
    await env.wait_for(lambda: int(dut.xp_idle.value) == 1, limit=2000, what="idle after the fillers")
    env.check_clean()
