"""Random mixed-traffic stress of mdo_coe_top."""

import bisect
import os
import random
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import Event

from mdo_clock import ClockCycles
from mdo_compile import ELEMENT_BYTES
from mdo_defs import D
from mdo_env import CQ_BASE, DATA_BASE, SQ_BASE, top_test, variant
from mdo_image import Buffer, ScheduleImage, Vertex
from mdo_ring import CQE_BYTES, SQE_BYTES, abort, load, run
from mdo_transport import pauses
from model.protocol import FaultPlan, RecvOp, SendOp, pieces
from model.reduce import LEGAL, Reducer
from protocol_bench import ProtocolBench
from recv_data_bench import FORMAT_NAMES, OPERATOR_NAMES, operands

# Areas of one schedule, each AREA bytes, in host memory and in every peer's memory
AREA = 0x10_0000
SOURCE_BASE = DATA_BASE
DEST_BASE = DATA_BASE + 0x0100_0000
PEER_SEND_BASE = 0x8000_0000
PEER_RECV_BASE = 0x9000_0000
REMOTE_BASE = 0xA000_0000
GAP = 256

# Wildcard receives take any send of their group, so every one is as long as the longest send
WILDCARD_BYTES = 4096
ANY_SOURCE_TAG = 50
ANY_TAG_RANK = 1
SPECIFIC_RANKS = (2, 3)

FAULTS = ("none", "read error", "transport error", "host abort")

KINDS = {
    "nop": 1,
    "copy": 2,
    "send": 2,
    "recv": 2,
    "any_tag": 1,
    "any_source": 1,
    "reduce": 2,
    "put": 1,
    "get": 1,
}


def stress_seed():
    return int(os.environ.get("MDO_STRESS_SEED", "1"))


class Area:
    """Memory that the bench fills before the runs; `expect` follows every write the schedules must make."""

    def __init__(self, base, rand):
        self.base = base
        self.rand = rand
        self.init = bytearray()
        self.expect = bytearray()

    def take(self, length):
        offset = len(self.init)
        fill = self.rand.randbytes(-(-(length + GAP) // 128) * 128)
        self.init += fill
        self.expect += fill
        return offset

    def fill(self, offset, data):
        self.init[offset : offset + len(data)] = data
        self.expect[offset : offset + len(data)] = data

    def read(self, offset, length):
        return bytes(self.expect[offset : offset + length])

    def write(self, offset, data):
        self.expect[offset : offset + len(data)] = data


class Operation:
    """One vertex with the regions it writes and how its result is judged."""

    def __init__(self, kind, vertex):
        self.kind = kind
        self.vertex = vertex
        self.writes = []
        self.output = None
        self.group = None
        self.description = kind

    def __str__(self):
        return self.description


class Schedule:
    def __init__(self, number, rand, ranks):
        self.number = number
        self.rand = rand
        self.source = Area(SOURCE_BASE + number * AREA, rand)
        self.dest = Area(DEST_BASE + number * AREA, rand)
        self.peer_send = {rank: Area(PEER_SEND_BASE + number * AREA, rand) for rank in ranks}
        self.peer_recv = {rank: Area(PEER_RECV_BASE + number * AREA, rand) for rank in ranks}
        self.remote = {rank: Area(REMOTE_BASE + number * AREA, rand) for rank in ranks}
        self.image = ScheduleImage(
            buffers=[
                Buffer(self.source.base, AREA),
                Buffer(self.dest.base, AREA),
                Buffer(REMOTE_BASE + number * AREA, AREA, remote=True),
            ]
        )
        self.operations = []
        self.sends = []
        self.one_sided = []
        self.peer_ops = []
        self.weight = 0
        self.limit = 0
        self.handle = None
        self.cookie = None
        self.victim = False
        self.blocked = False
        self.held = set()

    def areas(self):
        yield "host source", None, self.source
        yield "host destination", None, self.dest
        for rank in self.peer_recv:
            yield f"rank {rank} receive area", rank, self.peer_recv[rank]
            yield f"rank {rank} remote area", rank, self.remote[rank]


class StressBench(ProtocolBench):
    """Several random schedules at once against emulated peers, with one optional fault."""

    def __init__(self, dut, seed):
        self.seed = seed
        self.draw = random.Random(f"stress-{seed}-{variant()}")
        self.fault = FAULTS[seed % len(FAULTS)]
        # Half of the seeds without a fault rerun each schedule on its own, without wildcard receives
        self.pipelined = self.fault == "none" and seed // len(FAULTS) % 2 == 1
        rand = self.draw
        super().__init__(
            dut,
            f"stress seed {seed}",
            busy=rand.choice((0.0, 0.2, 0.5)),
            peer_busy=rand.choice((0.0, 0.2, 0.5)),
            ctl_credits=rand.choice((1, 3, 64)),
            bulk_credits=rand.choice((2, 7, 192)),
            faults=FaultPlan(),
            aborts=self.fault != "none",
            peers=3,
        )
        self.numbers = np.random.default_rng(seed)
        self.reducer = Reducer(variant())
        self.tag = 1000
        self.schedules = []
        self.groups = {"any_tag": ([], []), "any_source": ([], [])}
        self.allowed = []
        self.stray_writes = []
        self.race_cookies = set()

    def next_tag(self):
        self.tag += 1
        return self.tag

    # Random stimulus

    def plain_length(self):
        rand = self.draw
        if rand.random() < 0.05:
            return rand.randint(8193, 32768)
        return rand.choice((rand.randint(1, 256), rand.randint(257, 2048), rand.randint(2049, 8192)))

    def source_of(self, schedule, preds, length):
        """Host bytes for a read: the output of a predecessor, cut to its length, or a fresh source region; returns (buffer, offset, data)."""
        rand = self.draw
        ready = [op for op in preds if op.output is not None]
        if ready and rand.random() < 0.6:
            offset, output = rand.choice(ready).output
            return 1, offset, schedule.dest.read(offset, min(length, len(output)))
        offset = schedule.source.take(length)
        return 0, offset, schedule.source.read(offset, length)

    def add_operation(self, schedule, kind, preds):
        rand = self.draw
        number = schedule.number
        if kind == "nop":
            return Operation(kind, Vertex())

        if kind == "copy":
            length = self.plain_length()
            buf_a, off_a, data = self.source_of(schedule, preds, length)
            length = len(data)
            off_b = schedule.dest.take(length)
            schedule.dest.write(off_b, data)
            op = Operation(kind, Vertex(opcode=D.OPC_COPY, buf_a=buf_a, off_a=off_a, buf_b=1, off_b=off_b, length=length))
            op.writes.append((off_b, length))
            op.output = (off_b, data)
            op.description = f"COPY of {length} bytes from buffer {buf_a} offset {off_a:#x} to offset {off_b:#x}"
            return op

        if kind == "send":
            rank = rand.randint(1, 3)
            tag = self.next_tag()
            length = self.plain_length()
            buf_a, off_a, data = self.source_of(schedule, preds, length)
            length = len(data)
            area = schedule.peer_recv[rank]
            room = length + rand.choice((0, 0, rand.randint(1, 700)))
            offset = area.take(room)
            area.write(offset, data)
            schedule.peer_ops.append((rank, RecvOp(0, 0, tag, room, area.base + offset, schedule=number + 1, name=f"s{number}.recv{tag}")))
            send = SendOp(0, rank, tag, length, schedule.image.buffers[buf_a].addr + off_a)
            schedule.sends.append(send)
            op = Operation(kind, Vertex(opcode=D.OPC_SEND, buf_a=buf_a, off_a=off_a, length=length, comm=0, rank=rank, tag=tag))
            op.description = f"SEND of {length} bytes to rank {rank} tag {tag}"
            return op

        if kind in ("recv", "any_tag", "any_source"):
            if kind == "recv":
                rank = rand.choice(SPECIFIC_RANKS)
                tag = self.next_tag()
                room = self.plain_length()
                length = rand.choice((room, rand.randint(1, room)))
                vertex = Vertex(opcode=D.OPC_RECV, buf_b=1, length=room, comm=0, rank=rank, tag=tag)
            elif kind == "any_tag":
                rank = ANY_TAG_RANK
                tag = self.next_tag()
                room = WILDCARD_BYTES
                length = rand.randint(1, room)
                vertex = Vertex(opcode=D.OPC_RECV, buf_b=1, length=room, comm=0, rank=rank, any_tag=True)
            else:
                rank = rand.choice(SPECIFIC_RANKS)
                tag = ANY_SOURCE_TAG
                room = WILDCARD_BYTES
                length = rand.randint(1, room)
                vertex = Vertex(opcode=D.OPC_RECV, buf_b=1, length=room, comm=0, any_source=True, tag=tag)
            vertex.off_b = schedule.dest.take(room)
            area = schedule.peer_send[rank]
            offset = area.take(length)
            data = area.read(offset, length)
            name = f"s{number}.send{tag}.{len(schedule.peer_ops)}"
            schedule.peer_ops.append((rank, SendOp(0, 0, tag, length, area.base + offset, schedule=number + 1, name=name)))
            op = Operation(kind, vertex)
            op.writes.append((vertex.off_b, room))
            if kind == "recv":
                schedule.dest.write(vertex.off_b, data)
                op.output = (vertex.off_b, schedule.dest.read(vertex.off_b, room))
            else:
                regions, candidates = self.groups[kind]
                regions.append((schedule, vertex.off_b, room))
                candidates.append((name, data))
                op.group = kind
            label = {"recv": "RECV", "any_tag": "ANY_TAG RECV", "any_source": "ANY_SOURCE RECV"}[kind]
            op.description = f"{label} of {length} of {room} bytes from rank {rank} tag {tag} to offset {vertex.off_b:#x}"
            return op

        if kind == "reduce":
            rank = rand.choice(SPECIFIC_RANKS)
            tag = self.next_tag()
            fmt = rand.choice(sorted(LEGAL[variant()]))
            operator = rand.choice(LEGAL[variant()][fmt])
            saturate = rand.random() < 0.5
            element = ELEMENT_BYTES[fmt]
            length = rand.randint(1, (32768 if rand.random() < 0.05 else 8192) // 8) * 8
            operand, received = operands(self.numbers, fmt, length)
            off_b = schedule.dest.take(length)

            # Reduce in place in a quarter of the cases, with the operand in the result region
            in_place = rand.random() < 0.25
            if in_place:
                buf_a, off_a = 1, off_b
                schedule.dest.fill(off_b, operand)
            else:
                buf_a, off_a = 0, schedule.source.take(length)
                schedule.source.fill(off_a, operand)
            result = self.reducer.combine(fmt, operator, saturate, operand, received)
            schedule.dest.write(off_b, result)
            area = schedule.peer_send[rank]
            offset = area.take(length)
            area.fill(offset, received)
            schedule.peer_ops.append((rank, SendOp(0, 0, tag, length, area.base + offset, schedule=number + 1, name=f"s{number}.send{tag}")))
            vertex = Vertex(
                opcode=D.OPC_RECV_REDUCE, fmt=fmt, op=operator, saturate=saturate, buf_a=buf_a, off_a=off_a, buf_b=1, off_b=off_b, length=length, comm=0, rank=rank, tag=tag
            )
            op = Operation(kind, vertex)
            op.writes.append((off_b, length))
            op.output = (off_b, result)
            op.description = (
                f"RECV_REDUCE {FORMAT_NAMES[fmt]} {OPERATOR_NAMES[operator]}{' saturating' if saturate else ''} of {length // element} elements "
                f"from rank {rank} tag {tag}, " + (f"in place at {off_b:#x}" if in_place else f"operand {off_a:#x}, result {off_b:#x}")
            )
            return op

        if kind == "put":
            rank = rand.randint(1, 3)
            length = self.plain_length()
            buf_a, off_a, data = self.source_of(schedule, preds, length)
            length = len(data)
            area = schedule.remote[rank]
            off_b = area.take(length)
            area.write(off_b, data)
            peer = self.members[rank]
            schedule.one_sided.append((D.WR_RDMA_WRITE, peer, schedule.image.buffers[buf_a].addr + off_a, area.base + off_b, length))
            op = Operation(kind, Vertex(opcode=D.OPC_PUT, buf_a=buf_a, off_a=off_a, buf_b=2, off_b=off_b, length=length, comm=0, rank=rank))
            op.description = f"PUT of {length} bytes to rank {rank} remote offset {off_b:#x}"
            return op

        if kind == "get":
            rank = rand.randint(1, 3)
            length = self.plain_length()
            area = schedule.remote[rank]
            off_b = area.take(length)
            data = area.read(off_b, length)
            off_a = schedule.dest.take(length)
            schedule.dest.write(off_a, data)
            peer = self.members[rank]
            for _, local, remote, size in pieces(schedule.dest.base + off_a, area.base + off_b, length):
                schedule.one_sided.append((D.WR_RDMA_READ, peer, local, remote, size))
            op = Operation(kind, Vertex(opcode=D.OPC_GET, buf_a=1, off_a=off_a, buf_b=2, off_b=off_b, length=length, comm=0, rank=rank))
            op.writes.append((off_a, length))
            op.output = (off_a, schedule.dest.read(off_a, length))
            op.description = f"GET of {length} bytes from rank {rank} remote offset {off_b:#x} to offset {off_a:#x}"
            return op
        raise ValueError(kind)

    def build_schedule(self, number, victim):
        """A random DAG; a victim has no wildcard receive, so its leftover peer sends cannot reach another schedule."""
        rand = self.draw
        schedule = Schedule(number, rand, range(1, 4))
        schedule.victim = victim
        kinds = [kind for kind in KINDS if not ((victim or self.pipelined) and kind in ("any_tag", "any_source"))]
        weights = [KINDS[kind] for kind in kinds]
        count = rand.randint(8, 32)
        for index in range(count):
            kind = rand.choices(kinds, weights)[0]
            preds = rand.sample(range(index), min(index, rand.choice((0, 1, 1, 2)))) if index else []
            op = self.add_operation(schedule, kind, [schedule.operations[p] for p in preds])
            schedule.operations.append(op)
            schedule.image.add(op.vertex)
            for pred in preds:
                schedule.image.vertices[pred].succ.append(index)
        reached = {s for vertex in schedule.image.vertices for s in vertex.succ}
        schedule.image.root = [index for index in range(count) if index not in reached]

        # Make sure the fault has something to hit
        if victim and self.fault == "read error" and not any(op.kind in ("copy", "reduce") for op in schedule.operations):
            self._append(schedule, rand.choice(("copy", "reduce")))
        if victim and self.fault == "transport error" and not any(op.kind in ("recv", "reduce", "put", "get") for op in schedule.operations):
            self._append(schedule, rand.choice(("recv", "reduce", "put", "get")))
        if victim and self.fault == "host abort" and rand.random() < 0.5:
            blocker = self._append(schedule, "recv")
            schedule.held.add(schedule.peer_ops[-1][1].name)
            blocker.description += ", its send held back in the first round"
            schedule.blocked = True
        schedule.weight = rand.choice((0, 1, 2, 4, 8, 15))
        schedule.limit = rand.choice((0, 1, 2, 3, 8, 4096, 5000))
        return schedule

    def _append(self, schedule, kind):
        op = self.add_operation(schedule, kind, [])
        schedule.operations.append(op)
        schedule.image.root.append(schedule.image.add(op.vertex))
        return op

    def describe(self, schedule):
        role = " (fault victim)" if schedule.victim else ""
        lines = [f"schedule {schedule.number}{role}: weight {schedule.weight}, limit {schedule.limit}, roots {schedule.image.root}"]
        for index, (op, vertex) in enumerate(zip(schedule.operations, schedule.image.vertices)):
            lines.append(f"  vertex {index}: {op}, successors {vertex.succ}")
        return "\n".join(lines)

    # Host write checks

    def allow(self, low, high, what):
        self.allowed.append((low, high, what))

    def watch_writes(self):
        self.allowed.sort()
        self.starts = [low for low, _, _ in self.allowed]
        self.env.mem.watch(0, 1 << 48, self._written)

    def _written(self, addr, data, strb):
        if not strb:
            return
        full = (1 << D.BEAT_BYTES) - 1
        low = addr if strb == full else addr + (strb & -strb).bit_length() - 1
        high = addr + strb.bit_length()
        index = bisect.bisect_right(self.starts, low) - 1
        if index < 0 or high > self.allowed[index][1]:
            self.stray_writes.append((self.env.cycle, low, high))

    # Stimulus timing

    async def post_peer_ops(self, ops):
        """Post peer operations at their drawn cycles."""
        start = self.env.cycle
        for due, rank, op in sorted(ops, key=lambda entry: entry[0]):
            if start + due > self.env.cycle:
                await ClockCycles(self.clock, start + due - self.env.cycle)
            self.post(op, rank)

    async def post_run(self, schedule, faulty):
        env = self.env
        schedule.cookie = env.next_cookie()
        env.model.run_posted(schedule.handle, schedule.cookie)
        if faulty and schedule.victim and self.fault == "read error":
            env.model.charge_error(schedule.handle, D.ERR_AXI_READ)
        if faulty and schedule.victim and self.fault == "transport error":
            env.model.charge_error(schedule.handle, D.ERR_TRANSPORT)
        self.board.expected_sends.extend(schedule.sends)
        for key in schedule.one_sided:
            self.board.expect_one_sided(*key)
        await env._sq_space()
        slot = env.sq_tail % (1 << env.sq_log2)
        env.mem.write(SQ_BASE + slot * SQE_BYTES, run(schedule.handle, schedule.cookie).encode())
        env.sq_tail = (env.sq_tail + 1) % (1 << env.sq_log2)
        await env.doorbell()
        self.log.info("%s: RUN of schedule %d on handle %d (cookie %#x)", self.name, schedule.number, schedule.handle, schedule.cookie)

    async def host_abort(self, schedule, delay):
        env = self.env
        await ClockCycles(self.clock, delay)
        expect = env.model.pending.get(schedule.cookie)
        command = abort(schedule.handle, env.next_cookie())
        await env.post(command)
        if expect is not None and not schedule.blocked:
            # The run can end before the ABORT is taken, so both outcomes are allowed
            expect.status = None
            expect.error = None
            self.race_cookies.add(schedule.cookie)
        await env.doorbell()
        self.log.info("%s: ABORT of handle %d posted %d cycles after its RUN", self.name, schedule.handle, delay)

    def inject_fault(self, victim):
        rand = self.draw
        if self.fault == "read error":
            op = rand.choice([op for op in victim.operations if op.kind in ("copy", "reduce")])
            vertex = op.vertex
            base = victim.image.buffers[vertex.buf_a].addr + vertex.off_a
            beat = rand.randrange(0, -(-vertex.length // D.BEAT_BYTES))
            low = base + beat * D.BEAT_BYTES
            self.env.inject_read_error(low, low + D.BEAT_BYTES)
            return f"SLVERR on the read at {low:#x} of {op}"
        if self.fault == "transport error":
            op = rand.choice([op for op in victim.operations if op.kind in ("recv", "reduce", "put", "get")])
            vertex = op.vertex
            status = rand.randint(1, 255)
            with_data = rand.random() < 0.5
            peer = self.members[vertex.rank]
            if op.kind == "put":
                remote = REMOTE_BASE + victim.number * AREA + vertex.off_b
                opcode = D.WR_RDMA_WRITE
            elif op.kind == "get":
                remote = REMOTE_BASE + victim.number * AREA + vertex.off_b
                opcode = D.WR_RDMA_READ
            else:
                send = next(peer_op for _, peer_op in victim.peer_ops if isinstance(peer_op, SendOp) and peer_op.tag == vertex.tag)
                remote = send.addr
                opcode = D.WR_RDMA_READ

            def match(wr, opcode=opcode, peer=peer, remote=remote):
                return wr.opcode == opcode and wr.peer == peer and wr.remote_addr == remote

            self.faults.add_completion("fail", match, status=status, data=with_data)
            return f"completion status {status} {'after' if with_data else 'without'} data for the first work request of {op}"
        return "host ABORT"

    # Waiting and checking

    async def take_completion(self, limit):
        """Take the next completion, check it against the model and return it."""
        env = self.env
        cqe = await env.next_completion(limit)
        await env.write_reg(D.REG_CQ_HEAD, env.cq_head)
        expect = env.model.pending.get(cqe.cookie)
        if expect is None:
            env.soft(False, f"unexpected completion {cqe}")
            return cqe
        problems = expect.mismatches(cqe)
        env.soft(not problems, f"{cqe}: {', '.join(problems)} ({expect})")
        if cqe.cookie in self.race_cookies:
            env.soft(env.model.run_outcome_allowed(cqe), f"{cqe}: a RUN that met its ABORT must end OK or ABORTED HOST_ABORT")
        env.model.retire(cqe.cookie, cqe)
        self.log.info("%s: %s", self.name, cqe)
        return cqe

    async def collect(self, count, limit):
        for _ in range(count):
            await self.take_completion(limit)

    async def settle_round(self, names, limit=200_000):
        """Wait until the peer operations `names` (rank, name) completed and nothing is in flight."""

        def done():
            finished = {rank: self.peer_completed(rank) for rank in self.ranks}
            complete = all(name in finished[rank] for rank, name in names)
            return complete and self.fabric.quiet() and self.transport.idle()

        await self.wait_for(done, "every peer operation of the round", limit)
        await ClockCycles(self.clock, 200)

    async def abort_leftovers(self, schedule):
        """Abort at the peers what the aborted run left, so that none of it matches the rerun."""
        for rank, peer in self.ranks.items():
            peer.engine.abort_schedule(schedule.number + 1)
        await self.wait_for(lambda: self.fabric.quiet() and self.transport.idle(), "quiet after the peer aborts")
        await ClockCycles(self.clock, 200)

    def reset_areas(self, schedules=None):
        """Write the starting bytes of every area again, so that a rerun must rewrite each result."""
        for schedule in schedules or self.schedules:
            self.env.write_host(schedule.dest.base, bytes(schedule.dest.init))
            for rank in range(1, 4):
                memory = self.ranks[rank].memory
                for area in (schedule.peer_recv[rank], schedule.remote[rank]):
                    memory.write(area.base, bytes(area.init))

    def check_areas(self, aborted, schedules=None):
        """Compare every area with its expected bytes, except wildcard regions and what an aborted run wrote."""
        for schedule in schedules or self.schedules:
            for name, rank, area in schedule.areas():
                memory = self.env.mem if rank is None else self.ranks[rank].memory
                seen = bytearray(memory.read(area.base, len(area.expect)))
                want = area.expect
                skipped = [span for op in schedule.operations if op.group is not None and name == "host destination" for span in op.writes]
                skipped = [(offset, offset + length) for offset, length in skipped]
                if schedule.victim and aborted:
                    skipped += self.victim_ranges(schedule, name, rank)
                for low, high in skipped:
                    seen[low:high] = want[low:high]
                if seen != want:
                    first = next(i for i in range(len(want)) if seen[i] != want[i])
                    owner = self.owner(schedule, name, first)
                    self.env.soft(False, f"schedule {schedule.number} {name} at {area.base + first:#x} (offset {first:#x}, {owner}) is {seen[first]:#04x}, expected {want[first]:#04x}")
                else:
                    self.log.info("%s: schedule %d %s correct (%d bytes%s)", self.name, schedule.number, name, len(want), ", aborted run left out" if schedule.victim and aborted else "")

    def victim_ranges(self, schedule, name, rank):
        """Bytes that an aborted run may have left in any state."""
        ranges = []
        for op in schedule.operations:
            vertex = op.vertex
            if name == "host destination":
                ranges += [(offset, offset + length) for offset, length in op.writes]
            elif op.kind == "send" and name.endswith("receive area") and vertex.rank == rank:
                receive = next(peer_op for _, peer_op in schedule.peer_ops if isinstance(peer_op, RecvOp) and peer_op.tag == vertex.tag)
                offset = receive.addr - schedule.peer_recv[rank].base
                ranges.append((offset, offset + receive.length))
            elif op.kind == "put" and name.endswith("remote area") and vertex.rank == rank:
                ranges.append((vertex.off_b, vertex.off_b + vertex.length))
        return ranges

    def owner(self, schedule, name, offset):
        for index, op in enumerate(schedule.operations):
            vertex = op.vertex
            spans = list(op.writes) if name == "host destination" else []
            if name.endswith("remote area") and op.kind in ("put", "get"):
                spans.append((vertex.off_b, vertex.length))
            if name.endswith("receive area") and op.kind == "send":
                receive = next(peer_op for _, peer_op in schedule.peer_ops if isinstance(peer_op, RecvOp) and peer_op.tag == vertex.tag)
                spans.append((receive.addr - PEER_RECV_BASE - schedule.number * AREA, receive.length))
            if name == "host source" and op.kind in ("copy", "send", "put", "reduce") and vertex.buf_a == 0:
                spans.append((vertex.off_a, vertex.length))
            for low, length in spans:
                if low <= offset < low + length:
                    return f"vertex {index}, {op}"
        return "outside every region a vertex uses"

    def check_groups(self):
        """Every wildcard receive holds exactly one send of its group, and every send landed once."""
        for kind, (regions, candidates) in self.groups.items():
            unused = dict(candidates)
            for schedule, offset, room in regions:
                seen = self.env.mem.read(schedule.dest.base + offset, room)
                background = schedule.dest.init[offset : offset + room]
                found = [name for name, data in unused.items() if seen == data + background[len(data) :]]
                if not found:
                    self.env.soft(False, f"{kind} receive of schedule {schedule.number} at offset {offset:#x} holds no send of its group")
                    continue
                del unused[found[0]]
            self.env.soft(not unused, f"{kind} sends that no receive holds: {sorted(unused)}")
            if regions:
                self.log.info("%s: %d %s receives each hold one send of their group", self.name, len(regions), kind)

    async def check_counters(self):
        env = self.env
        for _ in range(200):
            if await env.read_reg(D.REG_CQ_TAIL) == env.cq_head:
                break
            await ClockCycles(self.clock, 16)
        else:
            env.soft(False, f"CQ_TAIL never reached {env.cq_head}")
        for index in (D.CNT_COMMANDS, D.CNT_COMPLETIONS, D.CNT_RUNS_FINISHED, D.CNT_ABORTS):
            seen = await env.read_counter(index)
            want = env.model.counter(index)
            env.soft(seen == want, f"counter {index} is {seen}, model {want}")
        for index in (D.CNT_WR_TIMEOUTS, D.CNT_INTERRUPTS):
            seen = await env.read_counter(index)
            env.soft(seen == 0, f"counter {index} is {seen} with timeouts and interrupts off")
        status = await env.read_reg(D.REG_STATUS)
        env.soft(status >> D.STATUS_XPORT_IDLE_BIT & 1, f"STATUS.XPORT_IDLE clear at the end (STATUS {status:#x})")


async def stress(dut, seed):
    bench = StressBench(dut, seed)
    rand = bench.draw
    log = bench.log
    await bench.start()
    env = bench.env

    # Draw host memory timing and AXI back-pressure
    env.mem.read_latency = rand.choice((16, 64, 200, 640))
    env.mem.write_latency = rand.choice((8, 32, 100))
    env.mem.reorder = rand.random() < 0.5
    env.mem.interleave = rand.random() < 0.3
    channels = (env.mem.read_if.ar_channel, env.mem.read_if.r_channel, env.mem.write_if.aw_channel, env.mem.write_if.w_channel, env.mem.write_if.b_channel)
    stall = rand.choice((0.0, 0.1, 0.3))
    for channel in channels:
        if stall:
            channel.set_pause_generator(pauses(random.Random(rand.random()), stall))
    bench.transport.read_latency = rand.choice(((16, 64), (100, 400)))
    bench.transport.write_latency = rand.choice(((16, 64), (100, 400)))

    # Draw how widely the peers spread their posts, which sets how much waits in the engine at once
    bench.spread = rand.choice((500, 3000, 8000))

    # Arm timeouts in some seeds, far beyond any wait of the bench, so that neither may fire
    wr_timeout = rand.choice((0, 200_000))
    run_timeout = rand.choice((0, 1_000_000))
    await env.write_reg(D.REG_WR_TIMEOUT, wr_timeout)
    await env.write_reg(D.REG_RUN_TIMEOUT, run_timeout)
    log.info(
        "seed %d, fault %s: memory read latency %d, write latency %d, reorder %s, interleave %s, AXI stalls %.1f, "
        "transport busy %.1f, peers busy %.1f, peer posts within %d cycles, credits %d control %d bulk, WR_TIMEOUT %d, RUN_TIMEOUT %d",
        seed,
        bench.fault,
        env.mem.read_latency,
        env.mem.write_latency,
        env.mem.reorder,
        env.mem.interleave,
        stall,
        bench.busy,
        bench.peer_busy,
        bench.spread,
        bench.ctl_credits,
        bench.bulk_credits,
        wr_timeout,
        run_timeout,
    )

    # Draw and load the schedules
    count = rand.randint(2, 8)
    victim = rand.randrange(count) if bench.fault != "none" else None
    for number in range(count):
        schedule = bench.build_schedule(number, number == victim)
        bench.schedules.append(schedule)
        env.write_host(schedule.source.base, bytes(schedule.source.init))
        env.write_host(schedule.dest.base, bytes(schedule.dest.init))
        for rank in range(1, 4):
            memory = bench.ranks[rank].memory
            for area in (schedule.peer_send[rank], schedule.peer_recv[rank], schedule.remote[rank]):
                memory.write(area.base, bytes(area.init))
        for op in schedule.operations:
            for offset, length in op.writes:
                bench.allow(schedule.dest.base + offset, schedule.dest.base + offset + length, f"schedule {number} {op}")
        log.info("%s", bench.describe(schedule))

        # Load through the ring directly, because TopEnv.load() takes `limit` as its own wait in cycles
        addr, length = env.place_image(schedule.image)
        _, (cqe,) = await env.command(load(addr, length, env.next_cookie(), weight=schedule.weight, limit=schedule.limit))
        assert cqe.status == D.ST_OK, f"LOAD of schedule {number} failed: {cqe}"
        schedule.handle = cqe.handle
    bench.allow(CQ_BASE, CQ_BASE + (CQE_BYTES << env.cq_log2), "completion ring")
    bench.watch_writes()

    # Run every schedule twice, the fault in the first round, or three times in a pipelined seed
    if bench.pipelined:
        await run_pipelined(bench, 3)
    else:
        for round_index in range(2):
            await run_round(bench, round_index)

    await bench.check_counters()
    await bench.finish()


async def run_round(bench, round_index):
    env = bench.env
    rand = bench.draw
    log = bench.log
    faulty = round_index == 0 and bench.fault != "none"
    victim = next((schedule for schedule in bench.schedules if schedule.victim), None)
    if round_index:
        bench.reset_areas()
        env.clear_errors()
        bench.faults.completion_rules.clear()

    # Arm the fault
    if faulty:
        fault = bench.inject_fault(victim)
        log.info("round %d: fault on schedule %d: %s", round_index, victim.number, fault)

    # Start peer operations and runs
    peer_ops = []
    for schedule in bench.schedules:
        for rank, op in schedule.peer_ops:
            if round_index == 0 and op.name in schedule.held:
                continue
            op = replace(op, name=f"{op.name}.r{round_index}")
            due = rand.randint(0, bench.spread) if rand.random() < 0.8 else 0
            peer_ops.append((due, rank, op, schedule))
    rand.shuffle(peer_ops)
    for due, rank, op, _ in peer_ops:
        if not due:
            bench.post(op, rank)
    poster = cocotb.start_soon(bench.post_peer_ops([(due, rank, op) for due, rank, op, _ in peer_ops if due]))
    order = list(bench.schedules)
    rand.shuffle(order)
    commands = 0
    for schedule in order:
        await bench.post_run(schedule, faulty)
        commands += 1
        if faulty and schedule.victim and bench.fault == "host abort":
            commands += 1
            cocotb.start_soon(bench.host_abort(schedule, rand.randint(0, bench.spread)))
        await ClockCycles(bench.clock, rand.choice((0, 1, 20, 300)))

    # Collect every completion and let the other schedules' transfers end
    await bench.collect(commands, limit=400_000)
    await poster
    log.info("%s: round %d, every RUN completed at cycle %d", bench.name, round_index, env.cycle)
    await bench.settle_round([(rank, op.name) for _, rank, op, schedule in peer_ops if not (faulty and schedule.victim)])

    # Check memory, wildcard groups and writes
    bench.check_areas(aborted=faulty)
    bench.check_groups()
    env.soft(not bench.stray_writes, f"round {round_index}: {len(bench.stray_writes)} host writes outside every destination, first (cycle, low, high) {bench.stray_writes[:4]}")

    # Leave out what the aborted run owed and abort its peer operations
    if faulty:
        for send in victim.sends:
            if send in bench.board.expected_sends:
                bench.board.expected_sends.remove(send)
        for key in victim.one_sided:
            if key in bench.board.one_sided:
                bench.board.one_sided.remove(key)
        await bench.abort_leftovers(victim)


async def run_pipelined(bench, rounds):
    """Each schedule reruns as soon as its last run is checked, so runs of different rounds overlap."""
    env = bench.env
    completions = {}
    arrived = Event()

    async def dispatch(total):
        for _ in range(total):
            cqe = await bench.take_completion(400_000)
            completions[cqe.cookie] = cqe
            arrived.set()

    async def rounds_of(schedule):
        rand = random.Random(bench.draw.random())
        for round_index in range(rounds):
            bench.reset_areas([schedule])
            ops = [(rand.randint(0, bench.spread) if rand.random() < 0.8 else 0, rank, replace(op, name=f"{op.name}.r{round_index}")) for rank, op in schedule.peer_ops]
            poster = cocotb.start_soon(bench.post_peer_ops(ops))
            await bench.post_run(schedule, False)
            while schedule.cookie not in completions:
                arrived.clear()
                await arrived.wait()
            await poster
            await bench.wait_for(
                lambda: all(op.name in bench.peer_completed(rank) for _, rank, op in ops), f"peer operations of schedule {schedule.number} round {round_index}", 100_000
            )
            bench.check_areas(aborted=False, schedules=[schedule])
            bench.log.info("%s: schedule %d round %d checked at cycle %d", bench.name, schedule.number, round_index, env.cycle)

    dispatcher = cocotb.start_soon(dispatch(rounds * len(bench.schedules)))
    tasks = [cocotb.start_soon(rounds_of(schedule)) for schedule in bench.schedules]
    for task in tasks:
        await task
    await dispatcher
    await bench.settle_round([])
    env.soft(not bench.stray_writes, f"{len(bench.stray_writes)} host writes outside every destination, first (cycle, low, high) {bench.stray_writes[:4]}")


@top_test(cycles=2_000_000)
async def random_traffic(dut):
    """Random schedules of every operation kind with one optional fault, checked against the model."""
    await stress(dut, stress_seed())
