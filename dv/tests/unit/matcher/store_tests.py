"""Tag matcher tests of the ordered store: wildcards, overflow, full store, wrap, rate and churn."""

import cocotb

from matcher_env import DECISION_BOUND, INIT_BOUND, SEQ_W, SLOT_COUNT, Bench
from matcher_model import COMM_COUNT, MatcherModel
from matcher_tests import MEET_OFFSETS, MEET_PAIRS, Meeting, TagSolver

STORE_ENTRIES = 512
WILDCARD_SHARE = 0.10

# A post presented to an idle matcher is accepted within one issue slot
POST_ACCEPT_BOUND = 8


async def started(dut, seed):
    bench = Bench(dut, seed)
    bench.model = MatcherModel(SEQ_W, store_entries=STORE_ENTRIES)
    await bench.start()
    await bench.wait_init()
    dut._log.info("init sweep took %d cycles", bench.init_cycles)
    assert bench.init_cycles <= INIT_BOUND
    return bench


def found_slots(bench, start=0):
    return [slot for _, slot in bench.decision_log[start:]]


async def decide(bench, requests):
    """Issue match requests back to back and return the slots decided."""
    start = len(bench.decision_log)
    for request in requests:
        bench.match(*request)
    await bench.drain()
    return found_slots(bench, start)


async def post_now(bench, slot, comm, rank, tag, any_source=0, any_tag=0):
    """Post into an idle matcher; return whether it was posted and the cycles until it was accepted."""
    await bench.drain()
    presented = bench.cycle + 1
    bench.post(slot, comm, rank, tag, any_source, any_tag)
    await bench.drain()
    return bench.post_log[-1][1], bench.last_accept - presented


def accepted_by(bench, slot):
    """A message (comm, rank, tag) that the posted receive in `slot` accepts, with random wildcard fields."""
    rng = bench.rng
    _, comm, _, _ = bench.model.live[slot]
    rank, tag, any_source, any_tag = bench.model.by_comm[comm][slot]
    return (comm, rng.randrange(1 << 16) if any_source else rank, rng.getrandbits(32) if any_tag else tag)


def wildcard_kind(rng):
    """ANY_SOURCE, ANY_TAG or both, in equal shares."""
    return rng.choice(((1, 0), (0, 1), (1, 1)))


# Ordering between the bins and the store


@cocotb.test()
async def wildcard_before_and_after_specific(dut):
    """The earlier of a wildcard and a specific receive wins, in both posting orders."""
    bench = await started(dut, 31)

    # Post a wildcard then a specific receive on one tag
    bench.post(10, 3, 5, 0x40, any_tag=1)
    bench.post(11, 3, 5, 0x40)

    # Post a specific then a wildcard receive on one tag
    bench.post(12, 3, 5, 0x41)
    bench.post(13, 3, 5, 0x41, any_tag=1)
    await bench.drain()
    assert all(ok for _, ok in bench.post_log), bench.post_log
    got = await decide(bench, [(3, 5, 0x40), (3, 5, 0x40), (3, 5, 0x41), (3, 5, 0x41), (3, 5, 0x41)])
    assert got == [10, 11, 12, 13, None], f"decisions {got}"

    # Check ANY_SOURCE, the specific receive and a double wildcard by rank
    bench.post(14, 3, 0, 0x50, any_source=1)
    bench.post(15, 3, 6, 0x50)
    bench.post(16, 3, 0, 0, any_source=1, any_tag=1)
    await bench.drain()
    got = await decide(bench, [(3, 6, 0x50), (3, 9, 0x50), (3, 6, 0x50), (3, 6, 0x50)])
    assert got == [14, 16, 15, None], f"decisions {got}"

    # Keep communicators apart
    bench.post(17, 4, 0, 0, any_source=1, any_tag=1)
    await bench.drain()
    got = await decide(bench, [(3, 1, 1), (5, 1, 1), (4, 1, 1), (4, 1, 1)])
    assert got == [None, None, 17, None], f"decisions {got}"
    assert len(bench.model) == 0


@cocotb.test()
async def oldest_store_entry_wins(dut):
    """Headers from several ranks each take the oldest store entry that accepts them."""
    bench = await started(dut, 32)
    comm = 8

    # Interleave ANY_SOURCE receives on tag 7 with ANY_TAG receives from rank 2
    for index in range(24):
        if index % 2:
            bench.post(100 + index, comm, 2, 0, any_tag=1)
        else:
            bench.post(100 + index, comm, 0, 7, any_source=1)
    bench.post(200, comm, 2, 7)
    bench.post(201, comm, 3, 7)
    await bench.drain()
    assert all(ok for _, ok in bench.post_log), bench.post_log

    # Rank 2 on tag 7 takes every entry in order, other ranks only the ANY_SOURCE ones
    got = await decide(bench, [(comm, 2, 7), (comm, 3, 7), (comm, 3, 7), (comm, 2, 9), (comm, 2, 7), (comm, 5, 7)])
    assert got == [100, 102, 104, 101, 103, 106], f"decisions {got}"

    # Back-to-back headers from four ranks against the rest
    requests = [(comm, rank, tag) for _ in range(6) for rank, tag in ((1, 7), (2, 7), (2, 8), (4, 7))]
    start = len(bench.decision_log)
    got = await decide(bench, requests)
    want_rest = [105, 107, 108, 109, 110, 111, 112, 113, 114, 115, 116, 117, 118, 119, 120, 121, 122, 123, 200]
    assert sorted(slot for slot in got if slot is not None) == sorted(want_rest), f"decisions {got}"
    rate, latency = bench.log_measurements("back-to-back over the store", start)
    assert rate >= 1 / 4, f"rate {rate}"
    assert latency <= DECISION_BOUND
    assert list(bench.model.live) == [201]


@cocotb.test()
async def store_removal_positions(dut):
    """Removal from the head, middle and tail of the store closes the gap and keeps the order."""
    bench = await started(dut, 33)
    comm = 9
    for slot in range(300, 310):
        bench.post(slot, comm, 0, 0x33, any_source=1)
    await bench.drain()
    for slot in (300, 305, 309, 305, 4000):
        bench.unpost(slot)
    await bench.drain()
    bench.post(310, comm, 0, 0x33, any_source=1)
    await bench.drain()
    got = await decide(bench, [(comm, rank, 0x33) for rank in range(9)])
    assert got == [301, 302, 303, 304, 306, 307, 308, 310, None], f"decisions {got}"

    # Neighbours removed back to back, then a match in the next issue slot
    for slot in range(320, 326):
        bench.post(slot, comm, 1, 0, any_tag=1)
    await bench.drain()
    bench.unpost(322)
    bench.unpost(321)
    bench.unpost(323)
    bench.match(comm, 1, 5)
    await bench.drain()
    assert found_slots(bench)[-1] == 320, found_slots(bench)[-1:]
    got = await decide(bench, [(comm, 1, 5)] * 3)
    assert got == [324, 325, None], f"decisions {got}"

    # A match and an unpost racing for one store entry
    bench.post(330, comm, 0, 0x44, any_source=1)
    bench.post(331, comm, 0, 0x44, any_source=1)
    await bench.drain()
    bench.match(comm, 4, 0x44)
    bench.unpost(330)
    bench.match(comm, 4, 0x44)
    await bench.drain()
    assert len(bench.model) == 0


@cocotb.test()
async def store_hazards_back_to_back(dut):
    """A post, match or removal of the store is seen by the operation in the next issue slot."""
    bench = await started(dut, 34)
    comm = 10
    bench.post(400, comm, 3, 0x10)
    await bench.drain()

    # Offer a wildcard post and matches together, so that they alternate in the issue slots
    bench.post(401, comm, 0, 0x10, any_source=1)
    bench.post(402, comm, 3, 0x10)
    bench.post(403, comm, 0, 0x10, any_source=1)
    for _ in range(4):
        bench.match(comm, 3, 0x10)
    await bench.drain()
    await match_out(bench)

    # Two matches wanting the same oldest entry, then posts between matches
    for slot in (410, 411, 412):
        bench.post(slot, comm, 5, 0, any_tag=1)
    await bench.drain()
    for round_index in range(40):
        slot = 420 + round_index
        bench.match(comm, 5, round_index)
        bench.post(slot, comm, 5, 0, any_tag=1)
        if round_index % 3 == 0:
            bench.unpost(slot)
    await bench.drain()
    rest = await decide(bench, [(comm, 5, 1)] * 20)
    assert rest[-1] is None
    assert len(bench.model) == 0, f"{len(bench.model)} receives left"
    dut._log.info("hazards: %d posts, %d decisions checked against the model", len(bench.post_log),
                  len(bench.decision_log))


@cocotb.test()
async def exact_overflow_keeps_order(dut):
    """Exact receives whose two sets are full go to the store and still match in posting order."""
    bench = await started(dut, 35)
    comm, rank = 12, 34
    tags = TagSolver(comm, rank).tags(0x155, 0x2AA, 10)
    for index, tag in enumerate(tags[:8]):
        bench.post(600 + index, comm, rank, tag)
    await bench.drain()
    assert all(ok for _, ok in bench.post_log)

    # The ninth envelope overflows into the store, twice, with a wildcard between
    overflow = tags[8]
    bench.post(610, comm, rank, overflow)
    bench.post(611, comm, 0, overflow, any_source=1)
    bench.post(612, comm, rank, overflow)
    await bench.drain()
    assert [ok for _, ok in bench.post_log[-3:]] == [True, True, True], bench.post_log[-3:]
    assert len(bench.model.store) == 3

    # A freed way takes the next post of the same envelope into the bins
    assert await decide(bench, [(comm, rank, tags[0])]) == [600]
    bench.post(613, comm, rank, overflow)
    await bench.drain()
    assert len(bench.model.store) == 3 and bench.model.queue_of(comm, rank, overflow) == [613]
    got = await decide(bench, [(comm, rank, overflow)] * 5)
    assert got == [610, 611, 612, 613, None], f"decisions {got}"

    # Another overflowing envelope against a bin envelope of the same set pair
    bench.post(620, comm, rank, tags[9])
    bench.post(621, comm, rank, overflow)
    await bench.drain()
    got = await decide(bench, [(comm, rank, tags[9]), (comm, rank, overflow), (comm, rank, tags[1])])
    assert got == [620, 621, 601], f"decisions {got}"


# Capacity


@cocotb.test()
async def full_store_handed_back(dut):
    """A post that needs a full store is handed back at once, and the matcher carries on."""
    bench = await started(dut, 36)
    rng = bench.rng

    # Fill the store with wildcards over every communicator
    for index in range(STORE_ENTRIES):
        any_source, any_tag = wildcard_kind(rng)
        bench.post(index, index % COMM_COUNT, rng.randrange(64), rng.randrange(64), any_source, any_tag)
    await bench.drain()
    assert bench.results["post_back"] == 0 and len(bench.model.store) == STORE_ENTRIES

    # One more wildcard is handed back without waiting
    ok, wait = await post_now(bench, 1000, 5, 0, 0x77, any_source=1)
    assert not ok and wait <= POST_ACCEPT_BOUND, f"wildcard post on a full store: ok {ok}, accepted after {wait}"

    # An exact receive with room in its sets is still posted
    ok, wait = await post_now(bench, 1001, 5, 3, 0x77)
    assert ok and wait <= POST_ACCEPT_BOUND

    # An exact receive whose sets are full is handed back too
    comm, rank = 40, 2
    tags = TagSolver(comm, rank).tags(0x0F0, 0x30F, 9)
    for index, tag in enumerate(tags[:8]):
        bench.post(1100 + index, comm, rank, tag)
    await bench.drain()
    ok, wait = await post_now(bench, 1108, comm, rank, tags[8])
    assert not ok and wait <= POST_ACCEPT_BOUND, f"overflow post on a full store: ok {ok}, accepted after {wait}"

    # Match on a full store, then a freed entry takes the next post
    assert await decide(bench, [(5, 3, 0x77)]) != [None]
    victim = next(iter(bench.model.store))
    assert await decide(bench, [accepted_by(bench, victim)]) != [None]
    ok, _ = await post_now(bench, 1000, 5, 0, 0x77, any_source=1)
    assert ok, "wildcard post refused after a store entry was freed"
    for slot in range(1200, 1200 + STORE_ENTRIES - len(bench.model.store)):
        bench.post(slot, 6, 0, 0x78, any_tag=1)
    await bench.drain()
    assert len(bench.model.store) == STORE_ENTRIES
    ok, _ = await post_now(bench, 1108, comm, rank, tags[8])
    assert not ok

    # Empty everything through decisions
    await match_out(bench)
    dut._log.info("full store: hand-backs %s, %d decisions", bench.model.handbacks, len(bench.decision_log))
    assert bench.model.handbacks["store_full"] == 3


async def match_out(bench, rounds=8):
    """Match every live receive out with messages it accepts, in random order."""
    for _ in range(rounds):
        if not bench.model.live:
            return
        requests = [accepted_by(bench, slot) for slot in bench.model.live]
        bench.rng.shuffle(requests)
        await decide(bench, requests)
    assert not bench.model.live, f"{len(bench.model.live)} receives left after {rounds} rounds"


def fill_plan(bench, count, comms=COMM_COUNT, wildcard_share=WILDCARD_SHARE):
    """`count` posts over `comms` communicators, a share of them wildcards, some envelopes repeated."""
    rng = bench.rng
    slots = list(range(SLOT_COUNT))
    rng.shuffle(slots)
    seen = {comm: [] for comm in range(comms)}
    plan = []
    for index in range(count):
        comm = index % comms
        if rng.random() < wildcard_share:
            any_source, any_tag = wildcard_kind(rng)
            plan.append((slots[index], comm, rng.randrange(16), rng.randrange(8), any_source, any_tag))
            continue
        if seen[comm] and rng.random() < 0.25:
            rank, tag = rng.choice(seen[comm])
        else:
            rank, tag = rng.randrange(16), rng.getrandbits(32) if rng.random() < 0.5 else rng.randrange(8)
            seen[comm].append((rank, tag))
        plan.append((slots[index], comm, rank, tag, 0, 0))
    return plan


@cocotb.test()
async def rate_at_capacity_with_wildcards(dut):
    """4,096 posted receives over 64 communicators, 10% wildcards: decision rate and header-to-decision latency."""
    bench = await started(dut, 37)
    rng = bench.rng
    for post in fill_plan(bench, SLOT_COUNT):
        bench.post(*post)
    await bench.drain()
    wildcards = sum(1 for _, _, _, any_source, any_tag in bench.model.store.values() if any_source or any_tag)
    dut._log.info("posted %d of %d, %d wildcards, store %d, hand-backs %s", len(bench.model), SLOT_COUNT, wildcards,
                  len(bench.model.store), bench.model.handbacks)
    assert len(bench.model) == SLOT_COUNT, f"only {len(bench.model)} of {SLOT_COUNT} posted"
    assert wildcards >= 0.09 * SLOT_COUNT

    # Measure 512 back-to-back headers at full occupancy: specific, wildcard winners and misses
    requests = []
    live = list(bench.model.live)
    for index in range(512):
        choice = index % 8
        if choice < 5:
            requests.append(accepted_by(bench, rng.choice(live)))
        elif choice < 7:
            requests.append((rng.randrange(COMM_COUNT), rng.randrange(16), rng.randrange(8)))
        else:
            requests.append((rng.randrange(COMM_COUNT), 0xFFFF, rng.getrandbits(32) | 1 << 31))
    before = len(bench.model)
    start = len(bench.decision_log)
    await decide(bench, requests)
    rate, latency = bench.log_measurements("512 headers at 4,096 posted with 10% wildcards", start)
    found = sum(1 for slot in found_slots(bench, start) if slot is not None)
    dut._log.info("capacity: posted %d before and %d after, %d found, %d missed", before, len(bench.model), found,
                  512 - found)
    assert rate >= 1 / 4, f"rate {rate:.3f} below one decision per 4 cycles"
    assert latency <= DECISION_BOUND

    # Match out the rest back to back, aiming each header at one live receive
    requests = [accepted_by(bench, slot) for slot in bench.model.live]
    rng.shuffle(requests)
    start = len(bench.decision_log)
    await decide(bench, requests)
    rate, latency = bench.log_measurements("match-out from 3,600 posted", start)
    assert rate >= 1 / 4 and latency <= DECISION_BOUND
    await match_out(bench)


@cocotb.test()
async def any_source_hot_tag_rate(dut):
    """ANY_SOURCE receives on one tag and back-to-back headers from several ranks, beside 3,600 others."""
    bench = await started(dut, 38)
    rng = bench.rng
    for post in fill_plan(bench, 3600, wildcard_share=0.0):
        bench.post(*post)
    await bench.drain()
    hot_comm, hot_tag = 17, 0xBEEF
    free = [slot for slot in range(SLOT_COUNT) if slot not in bench.model.live]
    for slot in free[:400]:
        bench.post(slot, hot_comm, 0, hot_tag, any_source=1)
    await bench.drain()
    assert len(bench.model.store) >= 400

    start = len(bench.decision_log)
    got = await decide(bench, [(hot_comm, rng.randrange(1, 64), hot_tag) for _ in range(400)])
    assert got == free[:400], "ANY_SOURCE receives not taken in posting order"
    rate, latency = bench.log_measurements("400 headers from 63 ranks on one ANY_SOURCE tag", start)
    assert rate >= 1 / 4, f"rate {rate:.3f} below one decision per 4 cycles"
    assert latency <= DECISION_BOUND


# Churn


def wildcard_churn_sources(bench, target, pool, wildcard_share=WILDCARD_SHARE):
    """Posts with a share of wildcards, matches aimed at live receives, and unposts, holding about `target` live."""
    rng = bench.rng
    model = bench.model

    def random_live_slot():
        for _ in range(16):
            slot = rng.randrange(SLOT_COUNT)
            if slot in model.live:
                return slot
        return None

    def post_source():
        if len(model) + len(bench.reserved) >= target:
            return None
        slot = bench.free_slot()
        if slot is None:
            return None
        comm, rank, tag = rng.choice(pool)
        # Wildcards leave faster than exact receives, so post one whenever their live share is short
        wild = sum(1 for entry in model.store.values() if entry[3] or entry[4])
        any_source, any_tag = wildcard_kind(rng) if wild < wildcard_share * len(model) else (0, 0)
        return dict(slot=slot, sched=rng.randrange(64), comm=comm, rank=rank, tag=tag, any_source=any_source,
                    any_tag=any_tag)

    def match_source():
        if len(model) < target - 64:
            return None
        slot = random_live_slot()
        comm, rank, tag = accepted_by(bench, slot) if slot is not None and rng.random() < 0.85 else rng.choice(pool)
        return dict(comm=comm, rank=rank, tag=tag, id=bench.take_id())

    def unpost_source():
        if len(model) < target - 64 or rng.random() < 0.8:
            return None
        slot = random_live_slot()
        return dict(slot=rng.randrange(SLOT_COUNT) if slot is None else slot)

    bench.ports["post"].source = post_source
    bench.ports["match"].source = match_source
    bench.ports["unpost"].source = unpost_source


def stop_sources(bench):
    for port in bench.ports.values():
        port.source = None


@cocotb.test()
async def churn_with_wildcards(dut):
    """Sustained posts, matches and removals near 4,096 live receives with 10% wildcards; store high-water mark."""
    bench = await started(dut, 39)
    rng = bench.rng
    target = SLOT_COUNT - 32
    pool = [(rng.randrange(COMM_COUNT), rng.randrange(32), rng.getrandbits(32) if rng.random() < 0.7
             else rng.randrange(16)) for _ in range(6000)]

    # Fill, then churn for a fixed window
    for post in fill_plan(bench, target):
        bench.post(*post)
    await bench.drain()
    bench.model.peak_store = len(bench.model.store)
    bench.model.peak_live = len(bench.model)
    low = len(bench.model)
    first = len(bench.decision_log)
    accepted = sum(bench.accepted.values())
    start_cycle = bench.cycle
    wildcard_churn_sources(bench, target, pool)
    window = 40_000
    for _ in range(window // 500):
        await bench.cycles(500)
        low = min(low, len(bench.model))
    stop_sources(bench)
    operations = sum(bench.accepted.values()) - accepted
    cycles_per_operation = (bench.cycle - start_cycle) / operations
    await bench.drain()
    decisions = len(bench.decision_log) - first
    latencies = bench.latencies[first:]
    wild_live = sum(1 for entries in bench.model.by_comm for entry in entries.values() if entry[2] or entry[3])
    dut._log.info(
        "churn: %d cycles, %d operations (one per %.2f cycles), %d decisions, %d posts handed back, live %d to %d",
        window, operations, cycles_per_operation, decisions, bench.results["post_back"], low, bench.model.peak_live)
    dut._log.info("churn: decision latency max %d cycles, store high-water mark %d of %d, %d wildcards live at the end",
                  max(latencies), bench.model.peak_store, STORE_ENTRIES, wild_live)
    assert decisions > 2000 and bench.results["found"] > 1500
    assert max(latencies) <= DECISION_BOUND
    assert cycles_per_operation <= 4.2, f"one operation per {cycles_per_operation:.2f} cycles under churn"
    assert bench.model.handbacks["store_full"] == 0, f"store full under 10% wildcards: {bench.model.handbacks}"
    await match_out(bench)


@cocotb.test()
async def reset_with_store_entries(dut):
    """A reset empties the store, and a wildcard post in the first cycle after the sweep is served."""
    bench = await started(dut, 40)
    for slot in range(64):
        any_source, any_tag = wildcard_kind(bench.rng)
        bench.post(slot, 7, 7, 7, any_source, any_tag)
    await bench.drain()

    await bench.reset()
    bench.match(7, 7, 7)
    await bench.wait_init()
    await bench.drain()
    assert found_slots(bench)[-1] is None, "a store entry survived reset"

    pool = [(comm, rank, tag) for comm in range(4) for rank in range(4) for tag in range(4)]
    for port in bench.ports.values():
        port.gap = 0.1
    wildcard_churn_sources(bench, 600, pool, wildcard_share=0.3)
    await bench.cycles(6000)
    await bench.reset(length=2)
    stop_sources(bench)
    for port in bench.ports.values():
        port.gap = 0.0
    bench.post(9, 7, 0, 7, any_source=1)
    await bench.wait_init()
    first = bench.reset_release + bench.init_cycles
    await bench.drain()
    assert bench.last_accept == first, f"first accept in cycle {bench.last_accept}, ready from {first}"
    assert bench.post_log[-1] == (9, True)
    assert await decide(bench, [(7, 3, 7), (7, 3, 7)]) == [9, None]


# Sequence wrap (narrow build)


async def advance(bench, comm, count, hot=(2, 0x99)):
    """Move a communicator's sequence on by `count` posts, each matched out again."""
    while count:
        batch = min(count, 16)
        for index in range(batch):
            bench.post(3000 + index, comm, *hot)
        await bench.drain()
        for _ in range(batch):
            bench.match(comm, *hot)
        await bench.drain()
        count -= batch


@cocotb.test()
async def store_sequence_wrap(dut):
    """Store and bin receives compare correctly across the sequence wrap, and a live store entry holds its quarter."""
    assert SEQ_W <= 10, f"sequence width {SEQ_W} is too wide to wrap in a test"
    bench = await started(dut, 41)
    space = 1 << SEQ_W
    quarter = space >> 2
    comm = 5

    # A wildcard near the top of the space against a specific receive after the wrap
    await advance(bench, comm, space - 6)
    bench.post(1, comm, 0, 9, any_source=1)
    await bench.drain()
    await advance(bench, comm, 20)
    bench.post(2, comm, 4, 9)
    await bench.drain()
    assert bench.model.next_seq[comm] < quarter
    got = await decide(bench, [(comm, 4, 9), (comm, 4, 9), (comm, 4, 9)])
    assert got == [1, 2, None], f"decisions across the wrap {got}"

    # A specific receive near the top against a wildcard after the wrap
    await advance(bench, comm, space - bench.model.next_seq[comm] - 3)
    bench.post(3, comm, 4, 10)
    await bench.drain()
    await advance(bench, comm, 10)
    bench.post(4, comm, 4, 0, any_tag=1)
    await bench.drain()
    got = await decide(bench, [(comm, 4, 10), (comm, 4, 10), (comm, 4, 10)])
    assert got == [3, 4, None], f"decisions across the wrap {got}"

    # A live store entry keeps its quarter closed on the next lap
    bench.post(5, comm, 0, 11, any_source=1)
    await bench.drain()
    held = bench.model.live[5][2] >> (SEQ_W - 2)
    steps = (held * quarter - bench.model.next_seq[comm]) % space
    await advance(bench, comm, steps)
    assert bench.model.next_seq[comm] == held * quarter
    bench.post(6, comm, 1, 12)
    await bench.drain()
    assert bench.post_log[-1] == (6, False), "post opened a quarter that holds a live store entry"
    assert await decide(bench, [(comm, 9, 11)]) == [5]
    bench.post(6, comm, 1, 12)
    await bench.drain()
    assert bench.post_log[-1] == (6, True)
    dut._log.info("wrap: hand-backs %s", bench.model.handbacks)


@cocotb.test()
async def churn_narrow_with_wildcards(dut):
    """Churn with wildcards and a narrow sequence space, so quarters open and close with store entries live."""
    assert SEQ_W <= 10, f"sequence width {SEQ_W} is too wide to wrap in a test"
    bench = await started(dut, 42)
    rng = bench.rng
    pool = [(rng.randrange(4), rng.randrange(8), rng.randrange(8)) for _ in range(64)]
    for port in bench.ports.values():
        port.gap = 0.2
    wildcard_churn_sources(bench, 300, pool, wildcard_share=0.25)
    await bench.cycles(30_000)
    stop_sources(bench)
    await bench.drain()
    dut._log.info("narrow churn: accepted %s, results %s, hand-backs %s, store high-water mark %d", bench.accepted,
                  bench.results, bench.model.handbacks, bench.model.peak_store)
    assert bench.model.handbacks["quarter"] > 0 and bench.results["found"] > 1000
    await match_out(bench)



@cocotb.test()
async def meet_beside_wildcard(dut):
    """Pairs of operations on one envelope at every offset, with an older wildcard receive that also accepts it."""
    bench = await started(dut, 45)
    meeting = Meeting(bench)
    for index, (first, second, setups) in enumerate(MEET_PAIRS):
        for offset in MEET_OFFSETS:
            wild = wildcard_kind(bench.rng)
            envelope = (index % COMM_COUNT, 60 + offset, 0x7000 + index)
            await meeting.run(envelope, setups[-1], [first + (0,), second + (offset,)], wild=wild)
    for first, second, _ in MEET_PAIRS:
        covered = meeting.seen(first[0], second[0])
        assert {4, 5, 7, 8} <= covered, f"{first[0]} then {second[0]} met only at offsets {sorted(covered)}"
    meeting.log("meet beside a wildcard")
