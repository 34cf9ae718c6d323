"""Unit testbench of the dispatcher."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dispatch_model import (
    C,
    LOCAL,
    NOP,
    RDMA,
    RECV,
    SEND,
    STREAM_NAMES,
    TRANSFER_STREAMS,
    DispatchModel,
    expected_desc,
    pack_op,
    random_op,
    stream_of,
)

OPC = {
    "nop": C["MDO_OPC_NOP"],
    "send": C["MDO_OPC_SEND"],
    "recv": C["MDO_OPC_RECV"],
    "recv_reduce": C["MDO_OPC_RECV_REDUCE"],
    "put": C["MDO_OPC_PUT"],
    "get": C["MDO_OPC_GET"],
    "copy": C["MDO_OPC_COPY"],
}
STREAM_OPCODES = {
    SEND: ["send"],
    RECV: ["recv", "recv_reduce"],
    RDMA: ["put", "get"],
    LOCAL: ["copy"],
    NOP: ["nop"],
}
FILLER = 63
CLASS_ROOM = 8


class Env:
    """Drives every input once per cycle and records what the dispatcher hands out."""

    PORTS = (
        ("dsp_snd_valid", "snd_dsp_ready", "dsp_snd_desc"),
        ("dsp_rcv_valid", "rcv_dsp_ready", "dsp_rcv_desc"),
        ("dsp_rdma_valid", "xp_dsp_ready", "dsp_rdma_desc"),
        ("dsp_local_valid", "mov_dsp_ready", "dsp_local_desc"),
    )

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ops = {}
        self.releases = deque()
        self.op_writes = deque()
        self.cfgs = deque()
        self.cpls = deque()
        self.backs = deque()
        self.ready = [1.0] * 5
        self.aborting = 0
        self.taken = []
        self.on_take = None
        self.busy = 0
        self.next_vertex = self.rng.randrange(0, 64)
        # cycles seen on internal pop events, sampled only when watch is set
        self.watch = False
        self.events = {"pick": 0, "forward": 0, "forward_at_write": 0, "stale_drop": 0}

    async def start(self):
        dut = self.dut
        for name in (
            "rsv_release_valid",
            "ldr_op_wr_valid",
            "hq_sched_cfg_valid",
            "rcv_back_valid",
            "rsv_cpl_taken_valid",
            "snd_dsp_ready",
            "rcv_dsp_ready",
            "xp_dsp_ready",
            "mov_dsp_ready",
            "rsv_dsp_cpl_ready",
        ):
            getattr(dut, name).value = 0
        dut.abt_aborting.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())
        await FallingEdge(dut.clk)

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1

            release = self.releases.popleft() if self.releases else None
            dut.rsv_release_valid.value = int(release is not None)
            if release is not None:
                dut.rsv_release_sched.value = release[0]
                dut.rsv_release_vertex.value = release[1]

            write = self.op_writes[0] if self.op_writes else None
            dut.ldr_op_wr_valid.value = int(write is not None)
            if write is not None:
                dut.ldr_op_wr_vertex.value = write[0]
                dut.ldr_op_wr_data.value = write[1]

            cfg = self.cfgs.popleft() if self.cfgs else None
            dut.hq_sched_cfg_valid.value = int(cfg is not None)
            if cfg is not None:
                dut.hq_sched_cfg_handle.value = cfg[0]
                dut.hq_sched_cfg_weight.value = cfg[1]
                dut.hq_sched_cfg_limit.value = cfg[2]

            cpl = self.cpls.popleft() if self.cpls else None
            dut.rsv_cpl_taken_valid.value = int(cpl is not None)
            if cpl is not None:
                dut.rsv_cpl_taken_sched.value = cpl

            back = self.backs.popleft() if self.backs else None
            dut.rcv_back_valid.value = int(back is not None)
            if back is not None:
                dut.rcv_back_sched.value = back[0]
                dut.rcv_back_vertex.value = back[1]

            ready = [int(self.rng.random() < p) for p in self.ready]
            for stream, (_, ready_name, _) in enumerate(self.PORTS):
                getattr(dut, ready_name).value = ready[stream]
            dut.rsv_dsp_cpl_ready.value = ready[NOP]
            dut.abt_aborting.value = self.aborting

            await ReadOnly()
            self.busy = dut.dsp_busy.value.to_unsigned()
            if self.watch:
                self._sample_events()
            if write is not None and int(dut.dsp_op_wr_ready.value):
                self.op_writes.popleft()
            for stream, (valid_name, _, desc_name) in enumerate(self.PORTS):
                if ready[stream] and int(getattr(dut, valid_name).value):
                    desc = getattr(dut, desc_name).value.to_unsigned()
                    sched = desc & 0x3F
                    vertex = (desc >> C["MDO_DSC_VERTEX_LSB"]) & 0x7FFF
                    self._taken(stream, sched, vertex, desc)
            if ready[NOP] and int(dut.dsp_cpl_valid.value):
                sched = int(dut.dsp_cpl_sched.value)
                vertex = int(dut.dsp_cpl_vertex.value)
                self._taken(NOP, sched, vertex, None)

    def _sample_events(self):
        dut = self.dut
        self.events["pick"] += int(dut.commit.value)
        if int(dut.p4_valid_q.value):
            self.events["forward"] += int(dut.p4_forward_q.value)
            self.events["forward_at_write"] += int(dut.p4_catch.value)
            sched = int(dut.p4_sched_q.value)
            aborting = (dut.aborting_q.value.to_unsigned() >> sched) & 1
            self.events["stale_drop"] += int(dut.p4_drop.value) & (aborting ^ 1)

    def _taken(self, stream, sched, vertex, desc):
        assert vertex in self.ops, f"cycle {self.cycle}: unknown vertex {vertex} on {STREAM_NAMES[stream]}"
        op = self.ops[vertex]
        assert stream_of(op["opcode"]) == stream, (
            f"vertex {vertex} opcode {op['opcode']} came out on {STREAM_NAMES[stream]}"
        )
        if desc is not None:
            want = expected_desc(sched, vertex, op)
            assert desc == want, f"vertex {vertex} descriptor {desc:#x}, expected {want:#x}"
        self.taken.append((self.cycle, stream, sched, vertex))
        if self.on_take:
            self.on_take(stream, sched, vertex)

    def new_op(self, vertex, opcode_name):
        op = random_op(self.rng, OPC[opcode_name])
        self.ops[vertex] = op
        self.op_writes.append((vertex, pack_op(op)))
        return op

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain_writes(self):
        while self.op_writes:
            await FallingEdge(self.dut.clk)
        await self.cycles(2)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"timed out waiting for {what}"


def vertices_of(env, stream):
    return [t for t in env.taken if t[1] == stream]


def make_ops(env, plan):
    """plan: list of (sched, stream, count); returns {(stream, sched): [vertices]} in release order."""
    made = {}
    vertex = env.next_vertex
    order = []
    for sched, stream, count in plan:
        for _ in range(count):
            vertex += env.rng.randrange(1, 9)
            env.new_op(vertex, env.rng.choice(STREAM_OPCODES[stream]))
            made.setdefault((stream, sched), []).append(vertex)
            order.append((sched, vertex, stream))
    env.next_vertex = vertex
    return made, order


async def check_order(env, model, streams, total, limit, ahead=None, after=None, strict=True):
    """Check every pick of `streams` against the order of the model.

    `ahead` lists, per stream, the picks that the model made before the
    check began, which must come out first and in that order. Unless
    `strict` is set, the faults are returned rather than raised.
    """
    ahead = {st: deque(ahead.get(st, ())) for st in streams} if ahead else {st: deque() for st in streams}
    seen = {st: 0 for st in streams}
    errors = []

    def on_take(stream, sched, vertex):
        if stream not in streams:
            return
        seen[stream] += 1
        if ahead[stream]:
            want = ahead[stream].popleft()
            if want != (sched, vertex):
                errors.append(f"{STREAM_NAMES[stream]} #{seen[stream]}: got {(sched, vertex)}, picked ahead {want}")
            if after:
                after(stream, sched, vertex)
            return
        fault = model.take(stream, sched, vertex)
        if fault:
            errors.append(f"#{seen[stream]} {fault}")
        if after:
            after(stream, sched, vertex)

    env.on_take = on_take
    await env.wait_for(lambda: sum(seen.values()) >= total or (strict and errors), limit, "all descriptors")
    await env.cycles(20)
    env.on_take = None
    if strict:
        assert not errors, "\n".join(errors[:10])
    assert sum(seen.values()) == total, f"{sum(seen.values())} handed out, expected {total}"
    return errors


async def prime(env, model, streams, weight=1):
    """Fill every class of `streams` with filler picks while its engine is held.

    A class holds 8 operations that its engine has not taken, so with the
    engines held the dispatcher makes exactly 8 filler picks per class, and
    work released afterwards is all ready at the first pick after the
    engines open. Returns those picks per stream, in order.
    """
    env.cfgs.append((FILLER, weight, 0))
    model.configure(FILLER, weight, 0)
    _, filler_order = make_ops(env, [(FILLER, st, CLASS_ROOM) for st in streams])
    await env.drain_writes()
    env.ready = [0.0] * 5
    for sched, vertex, stream in filler_order:
        env.releases.append((sched, vertex))
        model.release(sched, vertex, stream)
    await env.wait_for(lambda: not env.releases, 200, "filler releases")
    await env.cycles(80)
    ahead = {st: [model.next(st) for _ in range(CLASS_ROOM)] for st in streams}
    return ahead, len(filler_order)


@cocotb.test()
async def descriptors_and_routing(dut):
    """Every opcode reaches its own port with a complete descriptor, NOPs complete."""
    env = Env(dut, 11)
    await env.start()
    dut._log.info("writing operation records")
    plan = []
    for sched in (0, 5, 17, 42):
        for stream in range(5):
            plan.append((sched, stream, 6))
    made, order = make_ops(env, plan)
    await env.drain_writes()
    env.rng.shuffle(order)
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    env.ready = [0.6] * 5
    dut._log.info("releasing %d vertices", len(order))
    await env.wait_for(lambda: len(env.taken) >= len(order), 4000, "every vertex")
    await env.cycles(20)
    got = sorted(t[3] for t in env.taken)
    assert got == sorted(v for _, v, _ in order), "a vertex was lost or duplicated"
    for (stream, sched), vertices in made.items():
        out = [t[3] for t in env.taken if t[1] == stream and t[2] == sched]
        released = [v for s, v, st in order if s == sched and st == stream]
        assert out == released, f"{STREAM_NAMES[stream]} {sched}: order {out}, released {released}"
    assert env.busy == 0, f"busy {env.busy:#x} after drain"
    dut._log.info("%d descriptors checked", len(env.taken))


@cocotb.test()
async def class_does_not_block_class(dut):
    """A stalled engine holds only its own class."""
    env = Env(dut, 12)
    await env.start()
    plan = [(s, st, 5) for s in (1, 2) for st in range(5)]
    _, order = make_ops(env, plan)
    await env.drain_writes()
    env.ready = [0.0, 1.0, 1.0, 1.0, 1.0]
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    others = len([o for o in order if o[2] != SEND])
    await env.wait_for(lambda: len(env.taken) >= others, 2000, "the other classes")
    assert all(t[1] != SEND for t in env.taken)
    assert env.busy & 0b110, "schedules with queued sends must stay busy"
    env.ready[SEND] = 1.0
    await env.wait_for(lambda: len(env.taken) >= len(order), 2000, "the sends")
    await env.cycles(10)
    assert env.busy == 0


@cocotb.test()
async def weighted_round_robin(dut):
    """Every class follows the credit rounds of the model."""
    env = Env(dut, 13)
    await env.start()
    model = DispatchModel()
    weights = {0: 1, 3: 3, 4: 0, 9: 15, 20: 2, 33: 5}
    for sched, weight in weights.items():
        env.cfgs.append((sched, weight, 0))
        model.configure(sched, weight, 0)
    ahead, primed = await prime(env, model, range(5))

    # Release the real work behind the filler and a second filler share
    plan = [(FILLER, st, 8) for st in range(5)]
    for sched in weights:
        for stream in range(5):
            plan.append((sched, stream, env.rng.randrange(4, 24)))
    _, order = make_ops(env, plan)
    await env.drain_writes()
    env.rng.shuffle(order)
    for sched, vertex, stream in order:
        env.releases.append((sched, vertex))
        model.release(sched, vertex, stream)
    await env.wait_for(lambda: not env.releases, 2000, "releases")
    await env.cycles(10)
    dut._log.info("released %d vertices, opening the engines", len(order) + primed)
    env.ready = [0.7, 0.5, 1.0, 0.3, 0.8]
    await check_order(env, model, range(5), len(order) + primed, 20000, ahead)
    dut._log.info("credit round order matched for %d descriptors over %s rounds", len(env.taken), [r.rounds for r in model.rounds])


@cocotb.test()
async def transfer_limit(dut):
    """A schedule at its limit is skipped until a transfer completes or comes back."""
    env = Env(dut, 14)
    await env.start()
    model = DispatchModel()
    config = {2: (4, 2), 7: (1, 3), 8: (2, 0)}
    for sched, (weight, limit) in config.items():
        env.cfgs.append((sched, weight, limit))
        model.configure(sched, weight, limit)
    ahead, primed = await prime(env, model, [SEND])
    _, order = make_ops(env, [(2, SEND, 10), (7, SEND, 10), (8, SEND, 10)])
    await env.drain_writes()
    for sched, vertex, stream in order:
        env.releases.append((sched, vertex))
        model.release(sched, vertex, stream)
    await env.wait_for(lambda: not env.releases, 200, "releases")
    await env.cycles(10)
    env.ready = [0.8] * 5

    # phase 1: no completions, schedules 2 and 7 stop at their limits
    stable = primed + 2 + 3 + 10
    await check_order(env, model, [SEND], stable, 3000, ahead)
    count_before = len(env.taken)
    await env.cycles(100)
    assert len(env.taken) == count_before, "a schedule at its limit was served"

    # phase 2: one completion for schedule 2 lets exactly one more through
    env.cpls.append(2)
    model.complete(2)
    await check_order(env, model, [SEND], 1, 500)
    await env.cycles(100)
    assert len(env.taken) == count_before + 1, "one completion released more than one transfer"

    # phase 3: complete everything as it is taken
    def complete_all(stream, sched, vertex):
        env.cpls.append(sched)

    for sched in (2, 2, 7, 7, 7):
        env.cpls.append(sched)
    env.on_take = complete_all
    await env.wait_for(lambda: len(env.taken) >= len(order) + primed, 4000, "every send")
    await env.cycles(50)
    assert env.busy == 0


@cocotb.test()
async def nop_completion(dut):
    """NOPs complete on dsp_cpl, never on an engine and never under the limit."""
    env = Env(dut, 15)
    await env.start()
    env.cfgs.append((6, 1, 1))
    _, order = make_ops(env, [(6, LOCAL, 2), (6, NOP, 12)])
    await env.drain_writes()
    env.ready = [1.0, 1.0, 1.0, 1.0, 0.5]
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    await env.wait_for(lambda: len(env.taken) >= 13, 2000, "one copy and every NOP")
    await env.cycles(50)
    copies = vertices_of(env, LOCAL)
    nops = vertices_of(env, NOP)
    assert len(copies) == 1, "the second copy went out past a limit of 1"
    assert [t[3] for t in nops] == [v for _, v, st in order if st == NOP]
    env.cpls.append(6)
    await env.wait_for(lambda: len(vertices_of(env, LOCAL)) == 2, 200, "the second copy")


@cocotb.test()
async def nop_throughput(dut):
    """NOP trees over 8 schedules keep up with releases near one per cycle."""
    env = Env(dut, 16)
    await env.start()
    plan = [(s, NOP, 250) for s in range(8)]
    _, order = make_ops(env, plan)
    await env.drain_writes()
    env.rng.shuffle(order)
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    start = env.cycle
    await env.wait_for(lambda: len(env.taken) >= len(order), 6000, "every NOP")
    cycles = env.taken[-1][0] - start
    rate = len(order) / cycles
    dut._log.info("%d NOPs in %d cycles: %.3f per cycle", len(order), cycles, rate)
    assert rate >= 0.8, f"NOP rate {rate:.3f} below 0.8 per cycle"


@cocotb.test()
async def hand_back_to_head(dut):
    """A receive handed back goes out again before its schedule's other receives."""
    env = Env(dut, 17)
    await env.start()
    env.cfgs.append((3, 1, 1))
    env.cfgs.append((4, 1, 0))
    made, order = make_ops(env, [(3, RECV, 4), (4, RECV, 40), (10, RECV, 1)])
    await env.drain_writes()
    env.ready = [1.0, 0.5, 1.0, 1.0, 1.0]
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    a = made[(RECV, 3)]
    await env.wait_for(lambda: any(t[2] == 3 for t in env.taken), 500, "the first receive of 3")
    first_at = len(env.taken)
    await env.cycles(30)
    served_meanwhile = [t for t in env.taken[first_at:] if t[2] == 4]
    assert served_meanwhile, "schedule 4 was not served while 3 sat at its limit"
    assert [t[3] for t in env.taken if t[2] == 3] == [a[0]]
    dut._log.info("handing back vertex %d", a[0])
    env.backs.append((3, a[0]))
    await env.wait_for(lambda: len([t for t in env.taken if t[2] == 3]) == 2, 300, "the re-issue")
    assert [t[3] for t in env.taken if t[2] == 3] == [a[0], a[0]], "the handed-back receive was not first"
    for _ in range(3):
        env.cpls.append(3)
        count = len([t for t in env.taken if t[2] == 3])
        await env.wait_for(lambda: len([t for t in env.taken if t[2] == 3]) == count + 1, 300, "next")
    assert [t[3] for t in env.taken if t[2] == 3] == [a[0], a[0], a[1], a[2], a[3]]

    # hand back into an empty queue
    lone = made[(RECV, 10)][0]
    await env.wait_for(lambda: any(t[3] == lone for t in env.taken), 500, "the lone receive")
    env.backs.append((10, lone))
    await env.wait_for(lambda: len([t for t in env.taken if t[3] == lone]) == 2, 300, "the lone re-issue")
    env.cpls.append(3)
    env.cpls.append(10)
    await env.wait_for(lambda: len(env.taken) >= len(order) + 2, 2000, "the rest")
    await env.cycles(20)
    assert env.busy == 0


@cocotb.test()
async def abort_drops_queues(dut):
    """An aborting schedule gets nothing new, keeps what sits on a port, and restarts clean."""
    env = Env(dut, 18)
    await env.start()
    env.cfgs.append((12, 1, 1))
    made, order = make_ops(env, [(12, SEND, 8), (12, NOP, 6), (13, SEND, 8), (12, RECV, 3)])
    _, late = make_ops(env, [(12, SEND, 2)])
    await env.drain_writes()
    env.ready = [0.0] * 5
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    await env.wait_for(lambda: not env.releases, 200, "releases")
    await env.cycles(10)
    assert env.busy & (1 << 12) and env.busy & (1 << 13)
    env.aborting = 1 << 12
    await env.cycles(3)
    env.releases.append((late[0][0], late[0][1]))
    await env.cycles(10)
    env.ready = [1.0] * 5
    await env.wait_for(lambda: len([t for t in env.taken if t[2] == 13]) == 8, 500, "schedule 13")
    await env.cycles(20)
    mine = [t for t in env.taken if t[2] == 12]
    dut._log.info("schedule 12 handed out %d descriptors that sat on ports", len(mine))
    for stream in (SEND, RECV, NOP):
        out = [t[3] for t in mine if t[1] == stream]
        assert out == made[(stream, 12)][: len(out)], "not a prefix of the queue"
    sends = [t for t in mine if t[1] == SEND]
    assert len(sends) <= 1, "more sends than the limit went out"
    assert len(mine) <= 6, "queued work of an aborting schedule went out"
    assert late[0][1] not in [t[3] for t in env.taken], "a release during abort was queued"
    assert not env.busy & (1 << 12), "busy after the queues were dropped"

    # end the abort, the outstanding count starts from zero
    env.aborting = 0
    await env.cycles(2)
    before = len(env.taken)
    env.releases.append((late[1][0], late[1][1]))
    await env.wait_for(lambda: len(env.taken) > before, 200, "a send after the abort")
    assert env.taken[-1][3] == late[1][1]
    await env.cycles(10)
    assert env.busy == 0


@cocotb.test()
async def random_traffic(dut):
    """Random releases, loads, back-pressure, completions and hand-backs."""
    env = Env(dut, 19)
    await env.start()
    rng = env.rng
    for sched in range(16):
        env.cfgs.append((sched, rng.randrange(16), rng.choice([0, 0, 1, 2, 5, 16])))
    pending = []
    released = {}
    first_out = {}
    handed_back = set()
    reissues = 0

    def on_take(stream, sched, vertex):
        nonlocal reissues
        if vertex in first_out:
            assert vertex in handed_back, f"vertex {vertex} dispatched twice"
            handed_back.discard(vertex)
            reissues += 1
        else:
            first_out[vertex] = (stream, sched)
            assert released.get(vertex) == sched, f"vertex {vertex} not released by {sched}"
        if stream != NOP:
            pending.append((env.cycle + rng.randrange(1, 40), stream, sched, vertex))

    env.on_take = on_take
    next_vertex = 0
    order = {}
    for batch in range(12):
        dut._log.info("batch %d", batch)
        vertices = []
        for _ in range(rng.randrange(20, 60)):
            next_vertex += rng.randrange(1, 300)
            vertex = next_vertex % C["MDO_VERTEX_PHYS"]
            if vertex in env.ops:
                continue
            stream = rng.randrange(5)
            env.new_op(vertex, rng.choice(STREAM_OPCODES[stream]))
            vertices.append((rng.randrange(16), vertex, stream))
        for sched, vertex, stream in vertices:
            released[vertex] = sched
            order.setdefault((stream, sched), []).append(vertex)
        await env.wait_for(lambda: not env.op_writes, 2000, "operation writes")
        for sched, vertex, _ in vertices:
            env.releases.append((sched, vertex))
        env.ready = [rng.choice([0.2, 0.6, 1.0]) for _ in range(5)]
        for _ in range(rng.randrange(50, 300)):
            await env.cycles(1)
            due = [p for p in pending if p[0] <= env.cycle]
            for item in due:
                pending.remove(item)
                _, stream, sched, vertex = item
                if stream == RECV and rng.random() < 0.3:
                    env.backs.append((sched, vertex))
                    handed_back.add(vertex)
                else:
                    env.cpls.append(sched)
    dut._log.info("draining")
    total = len(released)
    for _ in range(20000):
        await env.cycles(1)
        for item in [p for p in pending if p[0] <= env.cycle]:
            pending.remove(item)
            env.cpls.append(item[2])
        if len(first_out) == total and not handed_back and not pending and not env.cpls:
            break
    await env.cycles(50)
    assert len(first_out) == total, f"{total - len(first_out)} vertices never dispatched"
    assert not handed_back, f"{len(handed_back)} hand-backs never re-issued"
    for (stream, sched), vertices in order.items():
        firsts = [t[3] for t in env.taken if t[2] == sched and t[1] == stream]
        seen = []
        for v in firsts:
            if v not in seen:
                seen.append(v)
        assert seen == vertices, f"{STREAM_NAMES[stream]} {sched}: first issues out of release order"
    assert env.busy == 0, f"busy {env.busy:#x} at the end"
    dut._log.info("%d vertices, %d re-issued after hand-back", total, reissues)


@cocotb.test()
async def hand_backs_every_cycle(dut):
    """Hand-backs from many schedules in back-to-back cycles, with releases, loads and completions at once."""
    env = Env(dut, 20)
    await env.start()
    rng = env.rng
    scheds = list(range(0, 64, 3))
    plan = [(s, RECV, 6) for s in scheds] + [(s, rng.choice((SEND, RDMA, LOCAL, NOP)), 3) for s in scheds]
    made, order = make_ops(env, plan)
    _, late = make_ops(env, [(s, RECV, 2) for s in scheds])
    await env.drain_writes()

    backs_left = {v: 3 for (stream, _), vs in made.items() if stream == RECV for v in vs}
    backs_left.update({v: 2 for _, v, _ in late})
    issues = {}
    held = []
    back_run = 0
    longest_run = 0

    # Hold the hand-backs and send them in bursts, one per cycle.
    def on_take(stream, sched, vertex):
        issues[vertex] = issues.get(vertex, 0) + 1
        if stream == RECV and backs_left.get(vertex, 0) > 0:
            backs_left[vertex] -= 1
            held.append((sched, vertex))
        elif stream != NOP:
            env.cpls.append(sched)

    env.on_take = on_take
    env.ready = [1.0, 1.0, 1.0, 1.0, 1.0]
    dut._log.info("releasing %d vertices and handing receives back three times", len(order))
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))

    # Release the late receives and keep the loader busy while hand-backs flow.
    spare = env.next_vertex
    for step in range(3000):
        await env.cycles(1)
        if int(dut.rcv_back_valid.value):
            back_run += 1
            longest_run = max(longest_run, back_run)
        else:
            back_run = 0
        if step == 40:
            for sched, vertex, _ in late:
                env.releases.append((sched, vertex))
        if step % 50 == 49 or (held and not env.releases and len(held) >= len(scheds)):
            env.backs.extend(held)
            held.clear()
        if step % 7 == 0 and spare < C["MDO_VERTEX_PHYS"] - 16:
            spare += rng.randrange(1, 9)
            env.new_op(spare, rng.choice(STREAM_OPCODES[rng.randrange(5)]))
        if not env.releases and not env.backs and not held and not env.cpls and step > 100 and env.busy == 0:
            break
    env.on_take = None
    await env.cycles(20)
    dut._log.info("longest run of back-to-back hand-backs: %d cycles", longest_run)
    assert longest_run >= 16, f"hand-backs never ran back to back (longest run {longest_run})"
    for sched, vertex, stream in order + late:
        want = 1 + (3 if vertex in made.get((RECV, sched), []) else 2 if stream == RECV else 0)
        assert issues.get(vertex, 0) == want, f"vertex {vertex} of {sched} issued {issues.get(vertex, 0)} times, expected {want}"
    assert env.busy == 0, f"busy {env.busy:#x} at the end"


@cocotb.test()
async def append_while_popped(dut):
    """Releases append into one queue while it is popped back to back, with the append in every pop stage."""
    env = Env(dut, 21)
    await env.start()
    env.watch = True
    rng = env.rng
    total = 0

    def complete(stream, sched, vertex):
        if stream != NOP:
            env.cpls.append(sched)

    env.on_take = complete
    for stream in (NOP, SEND):
        _, order = make_ops(env, [(5, stream, 160)])
        await env.drain_writes()
        env.ready = [1.0] * 5
        before = len(env.taken)

        # Gaps of 0 to 6 cycles keep the queue near empty, so appends land
        # behind a head whose pop is in flight.
        dut._log.info("releasing %d %s vertices into one queue", len(order), STREAM_NAMES[stream])
        for _, vertex, _ in order:
            env.releases.append((5, vertex))
            for _ in range(rng.randrange(7)):
                await env.cycles(1)
        await env.wait_for(lambda: len(env.taken) >= before + len(order), 3000, "every vertex")
        await env.cycles(20)
        out = [t[3] for t in env.taken[before:]]
        assert out == [v for _, v, _ in order], f"{STREAM_NAMES[stream]}: order or count differs from the releases"
        total += len(order)
    dut._log.info("%d vertices in release order; pop events %s", total, env.events)
    assert env.events["forward"] > 0, "no pop took its next head from an append in flight"
    assert env.events["forward_at_write"] > 0, "no append met a pop at its head write"
    assert env.busy == 0


@cocotb.test()
async def pops_across_queues_every_cycle(dut):
    """Pops of different queues go one per cycle."""
    env = Env(dut, 22)
    await env.start()
    plan = [(s, st, 40) for s in range(8) for st in (SEND, RDMA, LOCAL, NOP)]
    _, order = make_ops(env, plan)
    await env.drain_writes()
    env.ready = [0.0] * 5
    for sched, vertex, _ in order:
        env.releases.append((sched, vertex))
    await env.wait_for(lambda: not env.releases, 2000, "releases")
    await env.cycles(10)

    def complete(stream, sched, vertex):
        if stream != NOP:
            env.cpls.append(sched)

    env.on_take = complete
    env.watch = True
    env.ready = [1.0] * 5
    start = env.cycle
    picks_before = env.events["pick"]
    await env.wait_for(lambda: env.events["pick"] - picks_before >= 1000, 3000, "1,000 picks")
    cycles = env.cycle - start
    rate = (env.events["pick"] - picks_before) / cycles
    dut._log.info("1,000 picks over 32 queues in %d cycles: %.3f per cycle", cycles, rate)
    print(f"RATE picks across 32 queues: {rate:.3f} per cycle", flush=True)
    assert rate >= 0.95, f"pick rate {rate:.3f} across queues, expected one per cycle"
    await env.wait_for(lambda: len(env.taken) >= len(order), 3000, "every vertex")
    await env.cycles(20)
    assert sorted(t[3] for t in env.taken) == sorted(v for _, v, _ in order)
    assert env.busy == 0


@cocotb.test()
async def single_queue_pop_rate(dut):
    """One queue alone gives at least one pop every 4 cycles."""
    env = Env(dut, 23)
    await env.start()
    for stream in (SEND, RECV, NOP):
        _, order = make_ops(env, [(17, stream, 200)])
        await env.drain_writes()
        before = len(env.taken)

        def complete(stream, sched, vertex):
            if stream != NOP:
                env.cpls.append(sched)

        # Releases come one per cycle, faster than one queue pops, so the
        # queue fills and the rate is that of its pops alone.
        env.on_take = complete
        env.ready = [1.0] * 5
        for sched, vertex, _ in order:
            env.releases.append((sched, vertex))
        await env.wait_for(lambda: len(env.taken) >= before + len(order), 3000, "every vertex")
        env.on_take = None
        mine = env.taken[before:]
        steady = mine[10:]
        cycles = steady[-1][0] - steady[0][0]
        rate = (len(steady) - 1) / cycles
        dut._log.info("%s queue alone: %d pops in %d cycles, %.3f per cycle", STREAM_NAMES[stream], len(mine), cycles, rate)
        assert [t[3] for t in mine] == [v for _, v, _ in order]
        print(f"RATE {STREAM_NAMES[stream]} queue alone: {rate:.3f} pops per cycle", flush=True)
        assert rate >= 0.25, f"{STREAM_NAMES[stream]} queue alone gives {rate:.3f} pops per cycle, below one per 4"
        assert rate <= 0.255, f"{STREAM_NAMES[stream]} queue alone gives {rate:.3f} pops per cycle, more than one per 4"
        await env.cycles(10)
        assert env.busy == 0


@cocotb.test()
async def stale_entry_dropped_at_pop(dut):
    """A one-cycle abort swept across a burst of releases and pops, each followed by an immediate rerun."""
    env = Env(dut, 24)
    await env.start()
    env.watch = True
    sched = 9
    _, order = make_ops(env, [(sched, SEND, 4), (sched, NOP, 2)])
    _, other = make_ops(env, [(30, SEND, 6 * 14)])
    await env.drain_writes()
    vertices = [v for _, v, _ in order]
    others = [v for _, v, _ in other]
    env.ready = [1.0] * 5
    abort_end = -1

    # Transfers of the aborted run complete inside the abort, as the engines
    # drain them before the abort ends, so the bench leaves them out.
    def complete(stream, s, vertex):
        if stream != NOP and (s != sched or env.cycle > abort_end):
            env.cpls.append(s)

    env.on_take = complete
    for offset in range(14):
        first = len(env.taken)
        # Another schedule's releases go in between and must all go out.
        for index, vertex in enumerate(vertices):
            env.releases.append((sched, vertex))
            env.releases.append((30, others[offset * 6 + index]))
        await env.cycles(offset)

        # The resolver releases nothing more of the run once it sees the abort.
        env.releases = deque(r for r in env.releases if r[0] != sched)
        env.cpls = deque(c for c in env.cpls if c != sched)
        env.aborting = 1 << sched
        abort_end = env.cycle + 2
        await env.cycles(1)
        env.aborting = 0
        await env.cycles(1)

        # rerun at once, then let it drain
        rerun = len(env.taken)
        rerun_cycle = env.cycle
        for vertex in vertices:
            env.releases.append((sched, vertex))
        await env.wait_for(lambda: not env.releases, 200, "rerun releases")
        await env.cycles(40)
        old = [t[3] for t in env.taken[first:rerun] if t[2] == sched]
        new = [t[3] for t in env.taken[rerun:] if t[2] == sched and t[0] > rerun_cycle]
        assert len(old) == len(set(old)), f"offset {offset}: a vertex went out twice before the abort"
        assert sorted(new) == sorted(vertices), f"offset {offset}: rerun handed out {new}, expected each of {vertices} once"
        assert not env.busy & (1 << sched), f"offset {offset}: schedule still busy after its rerun"

    dut._log.info("14 aborts swept across releases and pops; pop events %s", env.events)
    assert env.events["stale_drop"] > 0, "no stale entry reached a pop"
    got = [t[3] for t in env.taken if t[2] == 30]
    assert got == others, "the other schedule lost or reordered work"
    assert env.busy == 0



def spread(first, count):
    """`count` schedule handles spread over the 64, starting at `first`."""
    return [(first + 11 * index) % 64 for index in range(count)]


def class_takes(env, stream, since):
    return [t for t in env.taken[since:] if t[1] == stream]


def pops_per_cycle(takes):
    return (len(takes) - 1) / (takes[-1][0] - takes[0][0])


@cocotb.test()
async def equal_weights_one_pop_per_cycle(dut):
    """Four or more schedules of equal weight in one class give one operation per cycle."""
    env = Env(dut, 25)
    await env.start()
    model = DispatchModel()

    def complete(stream, sched, vertex):
        if stream != NOP:
            env.cpls.append(sched)
            model.complete(sched)

    # Every rate is measured before the order is judged, so that both are reported
    configs = [(NOP, 8, 4, 0), (NOP, 8, 1, 1), (SEND, 4, 1, 2), (SEND, 4, 4, 3), (LOCAL, 6, 4, 4), (RDMA, 5, 1, 5)]
    faults = []
    for stream, count, weight, first in configs:
        scheds = spread(first, count)
        for sched in scheds:
            env.cfgs.append((sched, weight, 0))
            model.configure(sched, weight, 0)
        ahead, primed = await prime(env, model, [stream])

        # Queue 60 operations per schedule behind the filler, then open the engine
        _, order = make_ops(env, [(sched, stream, 60) for sched in scheds])
        await env.drain_writes()
        for sched, vertex, _ in sorted(order, key=lambda item: item[1] % 7):
            env.releases.append((sched, vertex))
            model.release(sched, vertex, stream)
        await env.wait_for(lambda: not env.releases, 2000, "releases")
        await env.cycles(10)
        before = len(env.taken)
        env.ready[stream] = 1.0
        errors = await check_order(env, model, [stream], len(order) + primed, 4000, ahead, complete, strict=False)
        env.ready = [0.0] * 5

        # Measure past the filler and before the queues run short
        takes = class_takes(env, stream, before)[primed:]
        window = takes[8 : len(takes) - 3 * count]
        rate = pops_per_cycle(window)
        what = f"{STREAM_NAMES[stream]}, {count} schedules of weight {weight}"
        dut._log.info("%s: %d picks in %d cycles, %.3f per cycle", what, len(window), window[-1][0] - window[0][0], rate)
        print(f"RATE {what}: {rate:.3f} picks per cycle", flush=True)
        if rate < 0.95:
            faults.append(f"{what}: {rate:.3f} picks per cycle, expected one per cycle")
        faults += [f"{what}: {error}" for error in errors[:3]]
        await env.cycles(20)
        assert env.busy == 0, f"busy {env.busy:#x} after {what}"
    assert not faults, "\n".join(faults)


class NopSet:
    """Schedules kept ready in the NOP class: every NOP is released again when it completes.

    Each pick is checked against the model. The NOPs in `late` go out once.
    They reach the model only after `late_after` further picks, because the
    class held those picks before the late release reached the dispatcher.
    """

    def __init__(self, env, model, ahead):
        self.env = env
        self.model = model
        self.ahead = deque(ahead)
        self.errors = []
        self.picks = []
        self.refill = True
        self.late = []
        self.late_after = 0
        self.once = set()

    def on_take(self, stream, sched, vertex):
        if stream != NOP:
            return
        if self.ahead:
            want = self.ahead.popleft()
            if want != (sched, vertex):
                self.errors.append(f"got {(sched, vertex)}, picked ahead {want}")
            return
        fault = self.model.take(stream, sched, vertex)
        if fault:
            self.errors.append(f"#{len(self.picks) + 1} {fault}")
        self.picks.append((self.env.cycle, sched))
        if self.refill and (sched, vertex) not in self.once:
            self.env.releases.append((sched, vertex))
            self.model.release(sched, vertex, NOP)
        if self.late_after:
            self.late_after -= 1
            if not self.late_after:
                for late in self.late:
                    self.model.release(*late, NOP)
                    self.once.add(late)
                self.late = []

    async def start(self, scheds, depth):
        env = self.env
        _, order = make_ops(env, [(sched, NOP, depth) for sched in scheds])
        await env.drain_writes()
        for sched, vertex, _ in order:
            env.releases.append((sched, vertex))
            self.model.release(sched, vertex, NOP)
        await env.wait_for(lambda: not env.releases, 2000, "releases")
        await env.cycles(10)
        env.on_take = self.on_take
        env.ready[NOP] = 1.0

    async def until(self, count, limit, strict=True):
        await self.env.wait_for(lambda: len(self.picks) >= count or (strict and self.errors), limit, f"{count} picks")
        if strict:
            assert not self.errors, "\n".join(self.errors[:10])

    async def drain(self, scheds):
        self.refill = False
        await self.env.wait_for(lambda: not self.env.releases, 500, "the last releases")
        await self.env.wait_for(lambda: all(not self.model.queues[(NOP, s)] for s in scheds), 2000, "the drain")
        await self.env.cycles(20)
        self.env.on_take = None


async def shares(dut, env, model, weights, picks, what):
    """Keep every schedule of `weights` ready in the NOP class for `picks` picks; check shares and waits."""
    scheds = sorted(weights)
    for sched in scheds:
        env.cfgs.append((sched, weights[sched], 0))
        model.configure(sched, weights[sched], 0)
    total_weight = sum(model.weight_of(s) for s in scheds)
    ahead, _ = await prime(env, model, [NOP])
    nops = NopSet(env, model, ahead[NOP])
    await nops.start(scheds, 24)
    await nops.until(picks, 4 * picks, strict=False)
    window = nops.picks[:picks]
    await nops.drain(scheds)

    # Shares and longest waits over the window
    counts = {s: 0 for s in scheds}
    last_at = {}
    longest = {s: 0 for s in scheds}
    for index, (_, sched) in enumerate(window):
        counts[sched] += 1
        if sched in last_at:
            longest[sched] = max(longest[sched], index - last_at[sched] - 1)
        last_at[sched] = index
    cycles = window[-1][0] - window[0][0]
    rate = (len(window) - 1) / cycles
    largest = max(model.weight_of(s) for s in scheds)
    dut._log.info("%s: %d picks in %d cycles, %.3f per cycle", what, len(window), cycles, rate)
    print(f"RATE NOP, {what}: {rate:.3f} picks per cycle, specification at most {total_weight / (4 * largest):.3f}", flush=True)
    faults = []
    for sched in scheds:
        weight = model.weight_of(sched)
        share = counts[sched] / picks
        want = weight / total_weight
        bound = 2 * (total_weight - weight)
        dut._log.info(
            "%s: schedule %d weight %d took %d picks, share %.4f against %.4f (%+.2f%%), longest wait %d picks of others, bound %d",
            what, sched, weight, counts[sched], share, want, 100 * (share - want) / want, longest[sched], bound,
        )
        print(f"SHARE {what}: schedule {sched} weight {weight}: {share:.4f} against {want:.4f}, longest wait {longest[sched]} of bound {bound}", flush=True)
        if abs(share - want) > 0.05 * want:
            faults.append(f"schedule {sched} weight {weight}: share {share:.4f}, the weight gives {want:.4f}")
        if abs(counts[sched] - picks * want) > 2 * weight:
            faults.append(f"schedule {sched} weight {weight}: {counts[sched]} picks, expected {picks * want:.1f} within {2 * weight}")
        if longest[sched] > bound:
            faults.append(f"schedule {sched} weight {weight}: waited {longest[sched]} picks of others, bound {bound}")
    if rate > 1.02 * total_weight / (4 * largest):
        faults.append(f"{rate:.3f} picks per cycle, so a queue gave more than one in 4 cycles")
    faults += nops.errors[:3]
    return [f"{what}: {fault}" for fault in faults]


@cocotb.test()
async def shares_over_10000_picks(dut):
    """Shares of 10,000 picks follow the weights, within 5%, and no ready schedule waits past its bound."""
    env = Env(dut, 26)
    await env.start()
    model = DispatchModel()
    weights = dict(zip(spread(3, 5), (8, 1, 1, 1, 8)))
    faults = await shares(dut, env, model, weights, 10_000, "weights 8, 1, 1, 1, 8")

    # A random set on other handles, WEIGHT 0 counting as 1
    rng = random.Random(2612)
    handles = rng.sample([s for s in range(FILLER) if s not in weights], 7)
    weights = {sched: rng.randrange(16) for sched in handles}
    faults += await shares(dut, env, model, weights, 10_000, f"random weights {[weights[s] for s in sorted(weights)]}")
    assert not faults, "\n".join(faults)
    assert env.busy == 0, f"busy {env.busy:#x} at the end"


@cocotb.test()
async def longest_wait_from_ready(dut):
    """A schedule that becomes ready in any phase of a round is picked within its bound."""
    env = Env(dut, 27)
    await env.start()
    model = DispatchModel()
    weights = dict(zip(spread(5, 5), (8, 1, 1, 1, 8)))
    late = {60: 1, 61: 8}
    for sched, weight in list(weights.items()) + list(late.items()):
        env.cfgs.append((sched, weight, 0))
        model.configure(sched, weight, 0)
    ahead, _ = await prime(env, model, [NOP])
    nops = NopSet(env, model, ahead[NOP])
    await nops.start(sorted(weights), 24)

    # Hold the class full, release one NOP of the late schedule, then open
    worst = {}
    faults = []
    for join in range(38):
        sched = 60 if join < 19 else 61
        total_weight = sum(weights.values()) + late[sched]
        bound = 2 * (total_weight - late[sched])
        await nops.until(len(nops.picks) + 7 + join % 19, 2000, strict=False)
        env.ready[NOP] = 0.0
        await env.cycles(30)
        _, made = make_ops(env, [(sched, NOP, 1)])
        await env.drain_writes()
        vertex = made[0][1]
        nops.late = [(sched, vertex)]
        nops.late_after = CLASS_ROOM
        env.releases.append((sched, vertex))
        await env.cycles(20)
        start = len(nops.picks)
        env.ready[NOP] = 1.0
        await env.wait_for(lambda: any(s == sched for _, s in nops.picks[start:]), 1000, "the late pick")
        picks = [s for _, s in nops.picks[start:]]
        if sched in picks[:CLASS_ROOM]:
            faults.append(f"join {join}: schedule {sched} went out among the {CLASS_ROOM} picks held before its release")
            continue
        waited = picks[CLASS_ROOM:].index(sched)
        worst[sched] = max(worst.get(sched, 0), waited)
        if waited > bound:
            faults.append(f"join {join}: schedule {sched} of weight {late[sched]} waited {waited} picks of others, bound {bound}")
    for sched, waited in worst.items():
        total_weight = sum(weights.values()) + late[sched]
        print(f"WAIT NOP, weights 8, 1, 1, 1, 8 and a late schedule of weight {late[sched]}: longest {waited} picks of others, bound {2 * (total_weight - late[sched])}", flush=True)
    await nops.drain(sorted(weights))
    faults += nops.errors[:3]
    assert not faults, "\n".join(faults)
    assert env.busy == 0, f"busy {env.busy:#x} at the end"
