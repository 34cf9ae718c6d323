"""Collectives end to end on four engines."""

import json
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np

import mdo_compile
from mdo_compile import ELEMENT_BYTES
from mdo_defs import D, error_name, status_name
from mdo_env import DATA_BASE, top_test, variant
from mdo_fabric import RANKS, QuadFabric, peer_of
from model.collective import CollectiveRun, Member
from model.protocol import FaultPlan

CASES = Path(__file__).resolve().parents[1] / "cases"
GUARD = 256
RANK_STRIDE = 0x10_0000
COMM = 3
COMM_BASE = 64
FORMAT_NAMES = {D.FMT_BF16: "BF16", D.FMT_FP32: "FP32", D.FMT_FP64: "FP64", D.FMT_INT32: "INT32", D.FMT_INT64: "INT64"}
CANONICAL_NAN = {D.FMT_BF16: 0x7FC0, D.FMT_FP32: 0x7FC0_0000, D.FMT_FP64: 0x7FF8_0000_0000_0000}
EXPONENT_BITS = {D.FMT_BF16: 8, D.FMT_FP32: 8, D.FMT_FP64: 11}
UNSIGNED = {2: np.uint16, 4: np.uint32, 8: np.uint64}


def base_of(rank):
    """Each rank's buffers sit at its own address, so a local address used as a remote one shows."""
    return DATA_BASE + rank * RANK_STRIDE


def guard_pattern(length, rank):
    return bytes((0x5A + 13 * rank + 7 * index) & 0xFF for index in range(length))


# Input data


def float_data(rng, fmt, length):
    """Normals of mixed exponents, a few subnormals, and pairs that nearly cancel across ranks."""
    size = ELEMENT_BYTES[fmt]
    count = length // size
    width = 8 * size
    exponent_bits = EXPONENT_BITS[fmt]
    mantissa_bits = width - 1 - exponent_bits
    bias = (1 << (exponent_bits - 1)) - 1
    sign = rng.integers(0, 2, count, dtype=np.uint64)
    mantissa = rng.integers(0, 1 << mantissa_bits, count, dtype=np.uint64)
    exponent = rng.integers(bias - 10, bias + 10, count, dtype=np.uint64)
    exponent[rng.random(count) < 0.05] = 0
    values = sign << np.uint64(width - 1) | exponent << np.uint64(mantissa_bits) | mantissa
    return values.astype(UNSIGNED[size]).tobytes()


def rank_inputs(seed, fmt, length, ranks=RANKS):
    rng = np.random.default_rng(seed)
    if fmt not in EXPONENT_BITS:
        return [rng.integers(0, 256, length, dtype=np.uint8).tobytes() for _ in range(ranks)]
    inputs = [float_data(rng, fmt, length) for _ in range(ranks)]

    # Make a tenth of rank 1's elements the negation of rank 0's, so sums cancel
    size = ELEMENT_BYTES[fmt]
    dtype = UNSIGNED[size]
    first = np.frombuffer(inputs[0], dtype)
    second = np.frombuffer(inputs[1], dtype).copy()
    near = rng.random(len(second)) < 0.1
    second[near] = first[near] ^ dtype(1 << (8 * size - 1))
    inputs[1] = second.tobytes()
    return inputs


# Independent sums in NumPy (ml-dtypes for BF16), with canonical NaN


def numpy_sum(fmt, a, b):
    if fmt not in EXPONENT_BITS:
        dtype = UNSIGNED[ELEMENT_BYTES[fmt]]
        return (np.frombuffer(a, dtype) + np.frombuffer(b, dtype)).tobytes()
    if fmt == D.FMT_BF16:
        wide_a = (np.frombuffer(a, np.uint16).astype(np.uint32) << 16).view(np.float32)
        wide_b = (np.frombuffer(b, np.uint16).astype(np.uint32) << 16).view(np.float32)
        with np.errstate(all="ignore"):
            wide = wide_a + wide_b
        out = wide.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    else:
        kind = np.float32 if fmt == D.FMT_FP32 else np.float64
        with np.errstate(all="ignore"):
            wide = np.frombuffer(a, kind) + np.frombuffer(b, kind)
        out = wide.view(UNSIGNED[ELEMENT_BYTES[fmt]]).copy()
    out[np.isnan(wide)] = CANONICAL_NAN[fmt]
    return out.tobytes()


def ring_expected(fmt, inputs, total):
    """Chunk c is summed from rank c around the ring: x[c+k] + (... + x[c])."""
    ranks = len(inputs)
    result = bytearray(total)
    for index, (offset, length) in enumerate(mdo_compile._chunks(total, ranks, ELEMENT_BYTES[fmt])):
        if not length:
            continue
        value = inputs[index][offset : offset + length]
        for step in range(1, ranks):
            value = numpy_sum(fmt, inputs[(index + step) % ranks][offset : offset + length], value)
        result[offset : offset + length] = value
    return bytes(result)


def doubling_expected(fmt, inputs):
    values = list(inputs)
    distance = 1
    while distance < len(values):
        values = [numpy_sum(fmt, values[rank], values[rank ^ distance]) for rank in range(len(values))]
        distance <<= 1
    return values


# Bench flow


class Collective:
    """One collective on a QuadFabric: images, inputs, model prediction and checks."""

    def __init__(self, dut, name, ranks=range(RANKS), seed=1, **fabric_args):
        self.dut = dut
        self.name = name
        self.ranks = list(ranks)
        self.quad = QuadFabric(dut, ranks=self.ranks, seed=seed, **fabric_args)
        self.log = self.quad.log
        self.errors = []
        self.regions = {rank: [] for rank in self.ranks}
        self.initial = {rank: [] for rank in self.ranks}
        self.aborts = {rank: 0 for rank in self.ranks}

    def soft(self, condition, text):
        if not condition:
            self.log.error("%s", text)
            self.errors.append(text)

    async def start(self, **credits):
        await self.quad.start(comm=COMM, comm_base=COMM_BASE, size=len(self.ranks), **credits)

    def place(self, rank, addr, data, span=None):
        """Write data at addr of a rank and guard bytes up to span + GUARD; check all of it later."""
        span = span if span is not None else len(data)
        env = self.quad.ranks[rank].env
        env.write_host(addr, guard_pattern(span + GUARD, rank))
        env.write_host(addr, data)
        self.regions[rank].append((addr, span + GUARD))
        self.initial[rank].append(env.model.memory.read(addr, span + GUARD))

    async def run(self, images, limit=150_000):
        """Load one image per rank (or a list per rank) and run them all; return rank -> handles."""
        groups = {rank: image if isinstance(image, list) else [image] for rank, image in images.items()}
        loaded = {}

        # load every rank at once, since each has its own host queue
        async def load(rank, group):
            loaded[rank] = [await self.quad.ranks[rank].env.load(image) for image in group]

        tasks = [cocotb.start_soon(load(rank, group)) for rank, group in sorted(groups.items())]
        for task in tasks:
            await task
        handles = {rank: loaded[rank] for rank in sorted(groups)}
        await self.execute(handles, limit)
        return handles

    async def execute(self, handles, limit=150_000):
        """Run loaded handles on every rank; check completions and counters against the collective model."""
        members = []
        peers = []
        for rank, group in sorted(handles.items()):
            for handle in group:
                members.append(Member(self.quad.ranks[rank].env.model, handle))
                peers.append(peer_of(rank))
        model = CollectiveRun(members, peers)
        finished = model.run()
        assert finished, f"{self.name}: the model does not finish these schedules"
        self.log.info("%s: model predicts %d transfers", self.name, len(model.transfers))

        completions = await self.quad.run(handles, limit)
        for (rank, handle), cqe in completions.items():
            if cqe is None:
                self.soft(False, f"rank {rank}: RUN of handle {handle} got no completion (expected OK)")
                continue
            self.soft(
                cqe.opcode == D.CMD_RUN and cqe.status == D.ST_OK and cqe.error == 0 and cqe.handle == handle,
                f"rank {rank}: RUN completed {status_name(cqe.status)} {error_name(cqe.error)} handle {cqe.handle}, expected OK handle {handle}",
            )
        settled = await self.quad.settle()
        self.soft(settled, f"transport not idle after the runs: {[self.quad.state(rank) for rank in self.ranks]}")
        for rank in self.ranks:
            counters = await self.quad.counters(rank)
            self.log.info("rank %d counters %s", rank, counters)
            self.soft(counters["ABORTS"] == self.aborts[rank] and counters["WR_TIMEOUTS"] == 0, f"rank {rank}: {counters}")
            stale = self.quad.expected_stale_drops(rank)
            if stale is not None:
                self.soft(counters["STALE_DROPS"] == stale, f"rank {rank}: {counters['STALE_DROPS']} stale drops, the scoreboard expects {stale}")
        return model

    def check_model(self, rank, addr, want, what):
        """The model's memory against the independent NumPy result."""
        seen = self.quad.ranks[rank].env.model.memory.read(addr, len(want))
        self.soft(seen == want, f"{what}: the reference model disagrees with NumPy at rank {rank}")

    def check_memory(self):
        """Every placed region of every rank, engine against model, bit for bit."""
        for rank in self.ranks:
            env = self.quad.ranks[rank].env
            for addr, length in self.regions[rank]:
                want = env.model.memory.read(addr, length)
                seen = env.mem.read(addr, length)
                if seen == want:
                    continue
                bad = [index for index in range(length) if seen[index] != want[index]]
                self.soft(
                    False,
                    f"rank {rank}: {len(bad)} bytes differ in {addr:#x}+{length:#x}, first at +{bad[0]:#x} "
                    f"(seen {seen[bad[0] : bad[0] + 8].hex()} expected {want[bad[0] : bad[0] + 8].hex()})",
                )

    def finish(self):
        self.check_memory()

        # Make sure the runs were expected to write something, so an idle engine fails
        moved = {}
        for rank in self.ranks:
            env = self.quad.ranks[rank].env
            moved[rank] = sum(
                sum(1 for old, new in zip(initial, env.model.memory.read(addr, len(initial))) if old != new)
                for (addr, _), initial in zip(self.regions[rank], self.initial[rank])
            )
        self.log.info("%s: bytes changed by the runs per rank %s", self.name, moved)
        self.soft(sum(moved.values()) > 0, "the model predicts no change to any checked region")
        for problem in self.quad.problems():
            self.soft(False, problem)
        assert not self.errors, f"{self.name}: {len(self.errors)} checks failed: " + "; ".join(self.errors[:6])
        self.log.info("%s: every check passed at cycle %d", self.name, self.quad.cycle)


# Allreduce


async def ring_allreduce(dut, fmt, total, seed, runs=1, credits=None, ranks=RANKS, **fabric_args):
    bench = Collective(dut, f"ring allreduce {FORMAT_NAMES[fmt]} {total} bytes on {ranks} ranks", ranks=range(ranks), seed=seed, **fabric_args)
    await bench.start(**(credits or {}))
    inputs = rank_inputs(seed, fmt, total, ranks)
    images = {}
    for rank in bench.ranks:
        bench.place(rank, base_of(rank), inputs[rank], span=mdo_compile.align(total))
        images[rank] = mdo_compile.ring_allreduce(ranks, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank))
    handles = await bench.run(images)
    want = ring_expected(fmt, inputs, total)
    for rank in bench.ranks:
        bench.check_model(rank, base_of(rank), want, "ring allreduce result")

    # Rerun without a new LOAD, each result feeding the next run
    for again in range(1, runs):
        bench.check_memory()
        await bench.execute(handles)
        want = ring_expected(fmt, [want] * ranks, total)
        for rank in bench.ranks:
            bench.check_model(rank, base_of(rank), want, f"ring allreduce result of run {again + 1}")
    bench.finish()


async def doubling_allreduce(dut, fmt, total, seed, ranks=RANKS):
    bench = Collective(dut, f"recursive-doubling allreduce {FORMAT_NAMES[fmt]} {total} bytes on {ranks} ranks", ranks=range(ranks), seed=seed)
    await bench.start()
    inputs = rank_inputs(seed, fmt, total, ranks)
    size = mdo_compile.align(total)
    images = {}
    for rank in bench.ranks:
        bench.place(rank, base_of(rank), inputs[rank] + guard_pattern(size - total, rank) + guard_pattern(size, rank + 8), span=2 * size)
        images[rank] = mdo_compile.recursive_doubling_allreduce(ranks, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank))
    await bench.run(images)
    result_buffer = (ranks.bit_length() - 1) % 2
    want = doubling_expected(fmt, inputs)
    for rank in bench.ranks:
        bench.check_model(rank, base_of(rank) + result_buffer * size, want[rank], "recursive-doubling result")
    bench.finish()


@top_test(cycles=150_000)
async def ring_allreduce_bf16(dut):
    """Ring allreduce of 5,000 bytes of BF16 per rank on COE-A."""
    assert variant() == D.VARIANT_A, "BF16 needs COE-A"
    await ring_allreduce(dut, D.FMT_BF16, 5000, seed=1)


@top_test(cycles=150_000)
async def ring_allreduce_fp32(dut):
    """Ring allreduce of 5,000 bytes of FP32 per rank on COE-A."""
    assert variant() == D.VARIANT_A, "this case runs on COE-A"
    await ring_allreduce(dut, D.FMT_FP32, 5000, seed=2)


@top_test(cycles=150_000)
async def ring_allreduce_fp64(dut):
    """Ring allreduce of 6,000 bytes of FP64 per rank on COE-H."""
    assert variant() == D.VARIANT_H, "FP64 needs COE-H"
    await ring_allreduce(dut, D.FMT_FP64, 6000, seed=3)


@top_test(cycles=200_000)
async def ring_allreduce_bf16_large(dut):
    """Ring allreduce of 16 KB of BF16 per rank, so every receive takes several pieces."""
    assert variant() == D.VARIANT_A, "BF16 needs COE-A"
    await ring_allreduce(dut, D.FMT_BF16, 16 * 1024, seed=15)


@top_test(cycles=150_000)
async def ring_allreduce_int_three_ranks(dut):
    """Ring allreduce of 3,000 bytes of INT32 (COE-A) or INT64 (COE-H) on ranks 0 to 2."""
    fmt = D.FMT_INT32 if variant() == D.VARIANT_A else D.FMT_INT64
    await ring_allreduce(dut, fmt, 3000, seed=16, ranks=3)


@top_test(cycles=200_000)
async def ring_allreduce_bf16_rerun(dut):
    """Ring allreduce of 2,048 bytes of BF16 run twice from one LOAD."""
    assert variant() == D.VARIANT_A, "BF16 needs COE-A"
    await ring_allreduce(dut, D.FMT_BF16, 2048, seed=12, runs=2)


@top_test(cycles=200_000)
async def ring_allreduce_tight_credits(dut):
    """Ring allreduce with 2 control and 3 bulk credits per engine and heavy back-pressure."""
    fmt = D.FMT_FP32 if variant() == D.VARIANT_A else D.FMT_FP64
    credits = {"control_credits": 2, "bulk_credits": 3}
    await ring_allreduce(dut, fmt, 4096, seed=13, credits=credits, busy=0.5, axi_busy=0.4)


@top_test(cycles=150_000)
async def doubling_allreduce_fp32(dut):
    """Recursive-doubling allreduce of 4,096 bytes of FP32 per rank on COE-A."""
    assert variant() == D.VARIANT_A, "this case runs on COE-A"
    await doubling_allreduce(dut, D.FMT_FP32, 4096, seed=4)


@top_test(cycles=150_000)
async def doubling_allreduce_fp64(dut):
    """Recursive-doubling allreduce of 4,000 bytes of FP64 per rank on COE-H."""
    assert variant() == D.VARIANT_H, "FP64 needs COE-H"
    await doubling_allreduce(dut, D.FMT_FP64, 4000, seed=5)


@top_test(cycles=100_000)
async def doubling_allreduce_two_ranks(dut):
    """Recursive doubling on ranks 0 and 1 alone; ranks 2 and 3 get no clock."""
    fmt = D.FMT_BF16 if variant() == D.VARIANT_A else D.FMT_FP64
    await doubling_allreduce(dut, fmt, 3072, seed=6, ranks=2)


# Data movement without reduction


@top_test(cycles=120_000)
async def binomial_broadcast(dut):
    """Binomial broadcast of 3,000 bytes from rank 2."""
    total = 3000
    root = 2
    bench = Collective(dut, "binomial broadcast", seed=7)
    await bench.start()
    rng = np.random.default_rng(7)
    payload = rng.integers(0, 256, total, dtype=np.uint8).tobytes()
    images = {}
    for rank in bench.ranks:
        data = payload if rank == root else guard_pattern(total, rank + 16)
        bench.place(rank, base_of(rank), data, span=mdo_compile.align(total))
        images[rank] = mdo_compile.binomial_broadcast(RANKS, rank, total, root=root, comm=COMM, base_addr=base_of(rank))
    await bench.run(images)
    for rank in bench.ranks:
        bench.check_model(rank, base_of(rank), payload, "broadcast payload")
    bench.finish()


@top_test(cycles=120_000)
async def ring_allgather(dut):
    """Ring allgather of 1,500-byte blocks."""
    block = 1500
    stride = mdo_compile.align(block)
    bench = Collective(dut, "ring allgather", seed=8)
    await bench.start()
    rng = np.random.default_rng(8)
    blocks = [rng.integers(0, 256, block, dtype=np.uint8).tobytes() for _ in bench.ranks]
    images = {}
    for rank in bench.ranks:
        layout = b"".join(
            (blocks[index] if index == rank else guard_pattern(block, 32 + index)) + guard_pattern(stride - block, 40 + index) for index in bench.ranks
        )
        bench.place(rank, base_of(rank), layout, span=stride * RANKS)
        images[rank] = mdo_compile.ring_allgather(RANKS, rank, block, comm=COMM, base_addr=base_of(rank))
    await bench.run(images)
    for rank in bench.ranks:
        for index in bench.ranks:
            bench.check_model(rank, base_of(rank) + index * stride, blocks[index], f"allgather block {index}")
    bench.finish()


@top_test(cycles=120_000)
async def sparse_neighbor_exchange(dut):
    """Sparse neighbor exchange of 1,000-byte blocks over the graph in cases/quad_neighbors.json."""
    spec = json.loads((CASES / "quad_neighbors.json").read_text())
    neighbors = {int(rank): peers for rank, peers in spec["neighbors"].items()}
    block = 1000
    stride = mdo_compile.align(block)
    bench = Collective(dut, "sparse neighbor exchange", seed=9)
    await bench.start()
    rng = np.random.default_rng(9)
    blocks = [rng.integers(0, 256, block, dtype=np.uint8).tobytes() for _ in bench.ranks]
    images = {}
    for rank in bench.ranks:
        count = len(neighbors[rank])
        bench.place(rank, base_of(rank), blocks[rank] + guard_pattern(stride - block + stride * count, rank + 48), span=stride * (1 + count))
        images[rank] = mdo_compile.sparse_neighbor_exchange(RANKS, rank, neighbors, block, comm=COMM, base_addr=base_of(rank))
    await bench.run(images)
    for rank in bench.ranks:
        for position, peer in enumerate(sorted(neighbors[rank])):
            bench.check_model(rank, base_of(rank) + stride * (1 + position), blocks[peer], f"block from rank {peer}")
    bench.finish()


@top_test(cycles=150_000)
async def two_collectives_at_once(dut):
    """A broadcast on one communicator and an allgather on another, run together on every rank."""
    other_comm, other_base = 9, 200
    total = 2000
    block = 700
    stride = mdo_compile.align(block)
    gather_base = 0x8_0000
    bench = Collective(dut, "broadcast and allgather at once", seed=14)
    await bench.start()
    for rank in bench.ranks:
        await bench.quad.add_comm(rank, other_comm, other_base)
    rng = np.random.default_rng(14)
    payload = rng.integers(0, 256, total, dtype=np.uint8).tobytes()
    blocks = [rng.integers(0, 256, block, dtype=np.uint8).tobytes() for _ in bench.ranks]
    images = {}
    for rank in bench.ranks:
        bench.place(rank, base_of(rank), payload if rank == 1 else guard_pattern(total, rank + 60), span=mdo_compile.align(total))
        layout = b"".join(
            (blocks[index] if index == rank else guard_pattern(block, 64 + index)) + guard_pattern(stride - block, 72 + index) for index in bench.ranks
        )
        bench.place(rank, base_of(rank) + gather_base, layout, span=stride * RANKS)
        images[rank] = [
            mdo_compile.binomial_broadcast(RANKS, rank, total, root=1, comm=COMM, base_addr=base_of(rank)),
            mdo_compile.ring_allgather(RANKS, rank, block, comm=other_comm, base_addr=base_of(rank) + gather_base),
        ]
    await bench.run(images)
    for rank in bench.ranks:
        bench.check_model(rank, base_of(rank), payload, "broadcast payload")
        for index in bench.ranks:
            bench.check_model(rank, base_of(rank) + gather_base + index * stride, blocks[index], f"allgather block {index}")
    bench.finish()


async def ring_allreduce_read_error(dut, with_data, seed):
    """A failed RDMA read aborts rank 1's run, the others end by their run timeout, and a new collective then runs."""
    assert variant() == D.VARIANT_A, "this case runs on COE-A"
    fmt = D.FMT_FP32
    total = 4096
    run_timeout = 6_000
    bench = Collective(dut, f"ring allreduce with a failed read ({'with' if with_data else 'without'} data)", seed=seed, aborts=True)
    await bench.start()
    for rank in bench.ranks:
        await bench.quad.ranks[rank].env.write_reg(D.REG_RUN_TIMEOUT, run_timeout)

    # Fail the first RDMA read of rank 1
    plan = FaultPlan().add_completion("fail", match=lambda wr: wr.opcode == D.WR_RDMA_READ, status=1, data=with_data)
    bench.quad.ranks[1].transport.faults = plan
    inputs = rank_inputs(seed, fmt, total)
    handles = {}
    for rank in bench.ranks:
        env = bench.quad.ranks[rank].env
        env.write_host(base_of(rank), inputs[rank])
        handles[rank] = [await env.load(mdo_compile.ring_allreduce(RANKS, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank)))]
    start = bench.quad.cycle
    completions = await bench.quad.run(handles, limit=run_timeout + 20_000)
    for action, wr in plan.log:
        bench.log.info("rank 1: %s of RDMA_READ tag %d, %d bytes from peer %d, remote %#x", action, wr.tag, wr.length, wr.peer, wr.remote_addr)
    bench.soft(len(plan.log) == 1, f"the read failure was applied {len(plan.log)} times")
    bench.log.info("failing allreduce ended %d cycles after its RUN", bench.quad.cycle - start)
    for (rank, handle), cqe in completions.items():
        want = D.ERR_TRANSPORT if rank == 1 else D.ERR_RUN_TIMEOUT
        seen = "no completion" if cqe is None else f"{status_name(cqe.status)} {error_name(cqe.error)}"
        bench.soft(
            cqe is not None and cqe.status == D.ST_ABORTED and cqe.error == want,
            f"rank {rank}: RUN of the failing allreduce completed {seen}, expected ABORTED {error_name(want)}",
        )
        bench.aborts[rank] += 1

    # Run an allgather on a fresh communicator, so no late message of the aborted runs can match it
    other_comm, other_base = 9, 200
    block = 900
    stride = mdo_compile.align(block)
    gather_base = 0x8_0000
    rng = np.random.default_rng(seed)
    blocks = [rng.integers(0, 256, block, dtype=np.uint8).tobytes() for _ in bench.ranks]
    images = {}
    for rank in bench.ranks:
        await bench.quad.add_comm(rank, other_comm, other_base)
        layout = b"".join(
            (blocks[index] if index == rank else guard_pattern(block, 80 + index)) + guard_pattern(stride - block, 88 + index) for index in bench.ranks
        )
        bench.place(rank, base_of(rank) + gather_base, layout, span=stride * RANKS)
        images[rank] = mdo_compile.ring_allgather(RANKS, rank, block, comm=other_comm, base_addr=base_of(rank) + gather_base)
    await bench.run(images)
    for rank in bench.ranks:
        for index in bench.ranks:
            bench.check_model(rank, base_of(rank) + gather_base + index * stride, blocks[index], f"allgather block {index} after the aborts")
    bench.finish()


@top_test(cycles=80_000)
async def read_error_without_data(dut):
    """Rank 1's first RDMA read completes with an error status and no data beats."""
    await ring_allreduce_read_error(dut, with_data=False, seed=17)


@top_test(cycles=80_000)
async def read_error_with_data(dut):
    """Rank 1's first RDMA read delivers its beats and then completes with an error status."""
    await ring_allreduce_read_error(dut, with_data=True, seed=18)
