"""Wildcard receives inside collectives on the four-rank top, and the model's outcomes for them."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

import mdo_build  # noqa: E402
from mdo_defs import D  # noqa: E402
from mdo_fabric import peer_of  # noqa: E402
from mdo_ring import load  # noqa: E402
from model import CoeModel  # noqa: E402
from model.collective import CollectiveRun, Member  # noqa: E402
from quad_bench import COMM, COMM_BASE  # noqa: E402
from quad_build import TOPLEVEL, quad_build  # noqa: E402
from wildcard_bench import BLOCK, EXCHANGE, GATHER, images, receive_base, receive_vertex, send_base, send_data  # noqa: E402

IMAGE = 0x2000_0000
SEEDS = [1, 2, 3]


# The model alone


def model_run(plan, seed=1):
    """One engine model per rank, loaded with the plan's images and send data."""
    members = []
    for rank, image in images(plan).items():
        model = CoeModel(D.VARIANT_A)
        for addr, value in (
            (D.REG_COMM_INDEX, COMM),
            (D.REG_COMM_SIZE_RANK, len(plan) | rank << 16),
            (D.REG_COMM_BASE, COMM_BASE | 1 << D.COMM_BASE_VALID_BIT),
            (D.REG_COMM_CMD, D.TABLE_CMD_WRITE),
        ):
            model.write_reg(addr, value)
        for member in range(len(plan)):
            model.write_reg(D.REG_RANKMAP_INDEX, COMM_BASE + member)
            model.write_reg(D.REG_RANKMAP_PEER, peer_of(member))
            model.write_reg(D.REG_RANKMAP_CMD, D.TABLE_CMD_WRITE)
        model.memory.write(IMAGE, image.encode())
        expect = model.command(load(IMAGE, image.length(), 1))
        assert expect.status == D.ST_OK, f"rank {rank}: {expect}"
        members.append(Member(model, expect.handle))
    for (rank, index), data in send_data(seed, plan).items():
        members[rank].model.memory.write(send_base(rank) + index * BLOCK, data)
    return CollectiveRun(members, [peer_of(rank) for rank in plan]), send_data(seed, plan)


def landed(plan, outcome, data):
    """Receive (rank, position) -> the send (rank, index) whose bytes its buffer holds in the outcome."""
    found = {}
    for member, addr, written in outcome.writes:
        position = (addr - receive_base(plan, member)) // BLOCK
        senders = [key for key, value in data.items() if value == written]
        assert len(senders) == 1, f"rank {member} receive {position} holds bytes of {senders}"
        found[(member, position)] = senders[0]
    return found


def test_model_exchange_outcomes():
    """The ANY_SOURCE pair and the ANY_TAG pair each go either way, and the arrival order fixes only the second."""
    run, data = model_run(EXCHANGE)
    free = run.outcomes()
    assert len(free) == 4 and all(outcome.finished for outcome in free)
    pairs = {tuple(sorted(landed(EXCHANGE, outcome, data).items())) for outcome in free}
    assert len(pairs) == 4
    for outcome in free:
        got = landed(EXCHANGE, outcome, data)
        assert {got[(1, 0)], got[(1, 1)]} == {(0, 0), (3, 1)}
        assert {got[(3, 1)], got[(3, 2)]} == {(0, 1), (0, 2)}
        assert got[(0, 0)] == (1, 0) and got[(0, 1)] == (3, 0) and got[(1, 2)] == (2, 0) and got[(2, 0)] == (1, 1) and got[(3, 0)] == (1, 2)

    # Tag 60 announced first: the ANY_TAG receive takes it and the receive with both wildcards gets tag 0
    ordered = run.outcomes(first_arrival=[(3, (0, 2), (0, 1))])
    assert len(ordered) == 2
    for outcome in ordered:
        got = landed(EXCHANGE, outcome, data)
        assert got[(3, 1)] == (0, 2) and got[(3, 2)] == (0, 1)


def test_model_gather_outcomes():
    """The ANY_SOURCE receive posted first takes the send announced first, the specific receive the other."""
    run, data = model_run(GATHER)
    wildcard = (0, receive_vertex(GATHER, 0, 0))
    specific = (0, receive_vertex(GATHER, 0, 2))
    free = run.outcomes()
    assert len(free) == 2 and all(outcome.finished for outcome in free)
    for first, second in ((0, 1), (1, 0)):
        (outcome,) = run.outcomes(posted_before=[(wildcard, specific)], first_arrival=[(0, (1, first), (1, second))])
        got = landed(GATHER, outcome, data)
        assert got[(0, 0)] == (1, first) and got[(0, 2)] == (1, second)
        assert got[(0, 1)] == (2, 0) and got[(0, 3)] == (3, 0)


# The four-rank top


def _run(variant, case, seed):
    letter = "ah"[variant]
    mdo_build.test(
        quad_build(variant),
        TOPLEVEL,
        "wildcard_bench",
        mdo_build.BUILD / "quad" / f"wild_{letter}_{case}_{seed}",
        [case],
        seed=seed,
        extra_env={"MDO_VARIANT": str(variant), "MDO_WILDCARD_SEED": str(seed)},
        label=f"quad/wild_{letter}_{case}_{seed}",
    )


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("case", ["wildcard_exchange", "wildcard_before_specific"])
@pytest.mark.parametrize("variant", [0, 1], ids=["a", "h"])
def test_quad_wildcard(variant, case, seed):
    _run(variant, case, seed)
