"""Collective runs of the reference model against closed-form NumPy results."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "quad"))

import mdo_compile  # noqa: E402
from mdo_defs import D  # noqa: E402
from mdo_ring import load  # noqa: E402
from model import CoeModel, ModelAmbiguity  # noqa: E402
from model.collective import CollectiveRun, Member  # noqa: E402
from quad_bench import (  # noqa: E402
    COMM,
    COMM_BASE,
    base_of,
    doubling_expected,
    rank_inputs,
    ring_expected,
)

IMAGE = 0x2000_0000
RANKS = 4


def engines(variant, ranks=RANKS):
    """One model per rank with the communicator and rank map the quad bench programs."""
    models = []
    for rank in range(ranks):
        model = CoeModel(variant)
        for addr, value in (
            (D.REG_COMM_INDEX, COMM),
            (D.REG_COMM_SIZE_RANK, ranks | rank << 16),
            (D.REG_COMM_BASE, COMM_BASE | 1 << D.COMM_BASE_VALID_BIT),
            (D.REG_COMM_CMD, D.TABLE_CMD_WRITE),
        ):
            model.write_reg(addr, value)
        for index in range(ranks):
            model.write_reg(D.REG_RANKMAP_INDEX, COMM_BASE + index)
            model.write_reg(D.REG_RANKMAP_PEER, 20 + index)
            model.write_reg(D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
        models.append(model)
    return models


def run_images(models, images):
    members = []
    peers = []
    for rank, model in enumerate(models):
        group = images[rank] if isinstance(images[rank], list) else [images[rank]]
        for index, image in enumerate(group):
            addr = IMAGE + index * 0x10_0000
            model.memory.write(addr, image.encode())
            expect = model.command(load(addr, image.length(), 1 + index))
            assert expect.status == D.ST_OK, f"rank {rank}: {expect}"
            members.append(Member(model, expect.handle))
            peers.append(20 + rank)
    collective = CollectiveRun(members, peers)
    assert collective.run(), "collective run did not finish"
    return collective


@pytest.mark.parametrize(
    "variant, fmt, total",
    [(D.VARIANT_A, D.FMT_BF16, 5000), (D.VARIANT_A, D.FMT_FP32, 5000), (D.VARIANT_H, D.FMT_FP64, 6000)],
)
def test_ring_allreduce(variant, fmt, total):
    models = engines(variant)
    inputs = rank_inputs(11, fmt, total)
    for rank, model in enumerate(models):
        model.memory.write(base_of(rank), inputs[rank])
    images = {rank: mdo_compile.ring_allreduce(RANKS, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank)) for rank in range(RANKS)}
    collective = run_images(models, images)
    assert len(collective.transfers) == 2 * RANKS * (RANKS - 1)
    want = ring_expected(fmt, inputs, total)
    for rank, model in enumerate(models):
        assert model.memory.read(base_of(rank), total) == want, f"rank {rank}"


@pytest.mark.parametrize("variant, fmt", [(D.VARIANT_A, D.FMT_INT32), (D.VARIANT_H, D.FMT_INT64)])
def test_ring_allreduce_three_ranks(variant, fmt):
    total = 3000
    models = engines(variant, 3)
    inputs = rank_inputs(13, fmt, total, 3)
    for rank, model in enumerate(models):
        model.memory.write(base_of(rank), inputs[rank])
    images = {rank: mdo_compile.ring_allreduce(3, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank)) for rank in range(3)}
    run_images(models, images)
    want = ring_expected(fmt, inputs, total)
    for rank, model in enumerate(models):
        assert model.memory.read(base_of(rank), total) == want, f"rank {rank}"


@pytest.mark.parametrize("variant, fmt, ranks", [(D.VARIANT_A, D.FMT_FP32, 4), (D.VARIANT_H, D.FMT_FP64, 4), (D.VARIANT_A, D.FMT_BF16, 2)])
def test_doubling_allreduce(variant, fmt, ranks):
    total = 4096
    models = engines(variant, ranks)
    inputs = rank_inputs(12, fmt, total, ranks)
    for rank, model in enumerate(models):
        model.memory.write(base_of(rank), inputs[rank])
    images = {rank: mdo_compile.recursive_doubling_allreduce(ranks, rank, total, fmt=fmt, comm=COMM, base_addr=base_of(rank)) for rank in range(ranks)}
    run_images(models, images)
    want = doubling_expected(fmt, inputs)
    result = ((ranks.bit_length() - 1) % 2) * mdo_compile.align(total)
    for rank, model in enumerate(models):
        assert model.memory.read(base_of(rank) + result, total) == want[rank], f"rank {rank}"
    assert len({bytes(value) for value in want}) == 1, "ranks disagree on the allreduce result"


def test_ring_allgather_and_broadcast():
    block = 1500
    stride = mdo_compile.align(block)
    models = engines(D.VARIANT_A)
    blocks = [bytes([rank + 1]) * block for rank in range(RANKS)]
    for rank, model in enumerate(models):
        model.memory.write(base_of(rank) + rank * stride, blocks[rank])
    images = {rank: mdo_compile.ring_allgather(RANKS, rank, block, comm=COMM, base_addr=base_of(rank)) for rank in range(RANKS)}
    run_images(models, images)
    for rank, model in enumerate(models):
        for index in range(RANKS):
            assert model.memory.read(base_of(rank) + index * stride, block) == blocks[index]

    models = engines(D.VARIANT_A)
    models[2].memory.write(base_of(2), b"\x77" * 3000)
    images = {rank: mdo_compile.binomial_broadcast(RANKS, rank, 3000, root=2, comm=COMM, base_addr=base_of(rank)) for rank in range(RANKS)}
    run_images(models, images)
    for rank, model in enumerate(models):
        assert model.memory.read(base_of(rank), 3000) == b"\x77" * 3000


def test_two_collectives_on_one_engine():
    """Schedules on two communicators share engines; vertex numbers repeat across them."""
    models = engines(D.VARIANT_A)
    for model in models:
        for addr, value in ((D.REG_COMM_INDEX, 9), (D.REG_COMM_BASE, 200 | 1 << D.COMM_BASE_VALID_BIT)):
            model.write_reg(addr, value)
        model.write_reg(D.REG_COMM_SIZE_RANK, RANKS | models.index(model) << 16)
        model.write_reg(D.REG_COMM_CMD, D.TABLE_CMD_WRITE)
        for index in range(RANKS):
            model.write_reg(D.REG_RANKMAP_INDEX, 200 + index)
            model.write_reg(D.REG_RANKMAP_PEER, 20 + index)
            model.write_reg(D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
    models[1].memory.write(base_of(1), b"\x33" * 2000)
    images = {
        rank: [
            mdo_compile.binomial_broadcast(RANKS, rank, 2000, root=1, comm=COMM, base_addr=base_of(rank)),
            mdo_compile.ring_allgather(RANKS, rank, 700, comm=9, base_addr=base_of(rank) + 0x8_0000),
        ]
        for rank in range(RANKS)
    }
    collective = run_images(models, images)
    assert len(collective.transfers) == 3 + RANKS * (RANKS - 1)
    for rank, model in enumerate(models):
        assert model.memory.read(base_of(rank), 2000) == b"\x33" * 2000


def test_ambiguous_receives_are_refused():
    """Two sends with one envelope towards the same receive pair make the posting order matter."""
    models = engines(D.VARIANT_A, 2)
    images = {}
    for rank in range(2):
        images[rank] = mdo_compile.sparse_neighbor_exchange(2, rank, {0: [1], 1: [0]}, 512, comm=COMM, base_addr=base_of(rank))
    images[0].add(images[0].vertices[0].__class__(opcode=D.OPC_SEND, buf_a=0, length=512, comm=COMM, rank=1, tag=0))
    images[0].root.append(len(images[0].vertices) - 1)
    with pytest.raises(ModelAmbiguity):
        run_images(models, images)
