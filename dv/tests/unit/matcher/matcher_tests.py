"""Tag matcher unit tests: ordering, capacity, churn, removal, hand-back, reset and rate."""

import cocotb

from matcher_env import DECISION_BOUND, INIT_BOUND, SEQ_W, SLOT_COUNT, Bench
from matcher_model import COMM_COUNT, bin_set, envelope_key


async def started(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.wait_init()
    dut._log.info("init sweep took %d cycles", bench.init_cycles)
    assert bench.init_cycles <= INIT_BOUND
    return bench


def found_slots(bench, start=0):
    return [slot for _, slot in bench.decision_log[start:]]


class TagSolver:
    """Tags that place an envelope with a given comm and rank in chosen bin sets.

    The hashes are linear over GF(2), so a tag is found by elimination over
    the set bits that each tag bit flips, and tags differing by a vector of
    the kernel land in the same two sets.
    """

    def __init__(self, comm, rank):
        self.base = envelope_key(comm, rank, 0)
        self.pivots = {}
        self.kernel = []
        for bit in range(32):
            vector = self.sets_vector(1 << bit)
            combo = 1 << bit
            while vector:
                top = vector.bit_length() - 1
                if top not in self.pivots:
                    self.pivots[top] = (vector, combo)
                    break
                vector ^= self.pivots[top][0]
                combo ^= self.pivots[top][1]
            if not vector:
                self.kernel.append(combo)
        assert len(self.pivots) == 20, "hash masks do not reach every set from the tag bits"

    @staticmethod
    def sets_vector(key):
        return bin_set(0, key) | (bin_set(1, key) << 10)

    def tags(self, set0, set1, count):
        """`count` distinct tags whose envelopes fall in set0 of bank 0 and set1 of bank 1."""
        vector = (set0 | (set1 << 10)) ^ self.sets_vector(self.base)
        tag = 0
        while vector:
            pivot_vector, combo = self.pivots[vector.bit_length() - 1]
            vector ^= pivot_vector
            tag ^= combo
        found = []
        for index in range(count):
            delta = 0
            for position, combo in enumerate(self.kernel):
                if index >> position & 1:
                    delta ^= combo
            found.append(tag ^ delta)
        return found


@cocotb.test()
async def fifo_order(dut):
    """Receives on one envelope come out in posting order, envelopes stay apart."""
    bench = await started(dut, 11)
    envelopes = {"e1": (3, 7, 0x100), "e2": (3, 7, 0x101), "e3": (4, 7, 0x100)}
    plan = [("e1", 10), ("e2", 20), ("e1", 11), ("e3", 30), ("e1", 12), ("e2", 21), ("e1", 13), ("e1", 14),
            ("e2", 22), ("e3", 31), ("e1", 15), ("e1", 16), ("e2", 23), ("e1", 17)]
    for name, slot in plan:
        bench.post(slot, *envelopes[name])
    await bench.drain()
    assert bench.results["post_ok"] == len(plan)

    start = len(bench.decision_log)
    for name, count in (("e1", 9), ("e2", 5), ("e3", 3)):
        for _ in range(count):
            bench.match(*envelopes[name])
    await bench.drain()
    got = found_slots(bench, start)
    want = [10, 11, 12, 13, 14, 15, 16, 17, None, 20, 21, 22, 23, None, 30, 31, None]
    assert got == want, f"decisions {got}"
    rate, latency = bench.log_measurements("back-to-back on one envelope", start)
    assert rate >= 1 / 4 and latency <= DECISION_BOUND


@cocotb.test()
async def back_to_back_rate(dut):
    """Back-to-back match requests reach one decision every 4 cycles within 24 cycles."""
    bench = await started(dut, 12)
    hot = (1, 5, 0xCAFE)
    for slot in range(64):
        bench.post(slot, *hot)
    others = []
    for index in range(48):
        envelope = (index % COMM_COUNT, bench.rng.randrange(64), bench.rng.getrandbits(32))
        others.append(envelope)
        for copy in range(4):
            bench.post(64 + 4 * index + copy, *envelope)
    await bench.drain()

    start = len(bench.decision_log)
    for _ in range(64):
        bench.match(*hot)
    await bench.drain()
    assert found_slots(bench, start) == list(range(64))
    rate, latency = bench.log_measurements("back-to-back on one envelope", start)
    assert rate >= 1 / 4, f"rate {rate}"
    assert latency <= DECISION_BOUND

    start = len(bench.decision_log)
    for index in range(256):
        if index % 8 == 7:
            bench.match(63, 999, index)
        else:
            bench.match(*bench.rng.choice(others))
    await bench.drain()
    rate, latency = bench.log_measurements("back-to-back over 48 envelopes with misses", start)
    assert rate >= 1 / 4, f"rate {rate}"
    assert latency <= DECISION_BOUND


@cocotb.test()
async def full_capacity(dut):
    """4,096 posted receives across 64 communicators, then matched out in random order."""
    bench = await started(dut, 13)
    slots = list(range(SLOT_COUNT))
    bench.rng.shuffle(slots)
    by_comm = {comm: [] for comm in range(COMM_COUNT)}
    for index, slot in enumerate(slots):
        comm = index % COMM_COUNT
        if by_comm[comm] and bench.rng.random() < 0.25:
            envelope = bench.rng.choice(by_comm[comm])
        else:
            envelope = (comm, bench.rng.randrange(1 << 16), bench.rng.getrandbits(32))
            by_comm[comm].append(envelope)
        bench.post(slot, *envelope)
    await bench.drain()
    dut._log.info("posted %d of %d, hand-backs %s, %d envelopes", len(bench.model), SLOT_COUNT,
                  bench.model.handbacks, len(bench.model.queues))
    assert len(bench.model) + bench.results["post_back"] == SLOT_COUNT
    assert len(bench.model) >= SLOT_COUNT - 8

    start = len(bench.decision_log)
    requests = []
    for envelope in bench.model.live_envelopes():
        comm, rank, tag = envelope >> 48, (envelope >> 32) & 0xFFFF, envelope & 0xFFFFFFFF
        requests.extend([(comm, rank, tag)] * len(bench.model.queues[envelope]))
    requests.extend([(bench.rng.randrange(COMM_COUNT), 0xFFFF, bench.rng.getrandbits(32))
                     for _ in range(len(requests) // 10)])
    bench.rng.shuffle(requests)
    for request in requests:
        bench.match(*request)
    await bench.drain()
    rate, latency = bench.log_measurements("back-to-back at 4,096 posted", start)
    assert rate >= 1 / 4, f"rate {rate}"
    assert latency <= DECISION_BOUND
    assert len(bench.model) == 0


def churn_sources(bench, pool, target):
    """Random post, match and unpost sources over a small envelope pool, holding about `target` live."""
    rng = bench.rng
    model = bench.model

    def random_live_slot():
        for _ in range(16):
            slot = rng.randrange(SLOT_COUNT)
            if slot in model.live:
                return slot
        return None

    def live_envelope():
        slot = random_live_slot()
        if slot is None:
            return rng.choice(pool)
        key = model.live[slot][0]
        return key >> 48, (key >> 32) & 0xFFFF, key & 0xFFFFFFFF

    def post_source():
        if len(model) + len(bench.reserved) >= target:
            return None
        slot = bench.free_slot()
        if slot is None:
            return None
        comm, rank, tag = live_envelope() if rng.random() < 0.5 else rng.choice(pool)
        wild = rng.random() < 0.03
        return dict(slot=slot, sched=rng.randrange(64), comm=comm, rank=rank, tag=tag,
                    any_source=int(wild and rng.random() < 0.5), any_tag=int(wild))

    def filling():
        return len(model) < target - 256 and rng.random() < 0.98

    def match_source():
        if filling():
            return None
        comm, rank, tag = live_envelope() if rng.random() < 0.8 else rng.choice(pool)
        return dict(comm=comm, rank=rank, tag=tag, id=bench.take_id())

    def unpost_source():
        if filling() or rng.random() < 0.7:
            return None
        slot = random_live_slot()
        return dict(slot=rng.randrange(SLOT_COUNT) if slot is None else slot)

    bench.ports["post"].source = post_source
    bench.ports["match"].source = match_source
    bench.ports["unpost"].source = unpost_source


def stop_sources(bench):
    for port in bench.ports.values():
        port.source = None


async def churn(bench, cycles, target, pool_size=2048, comms=COMM_COUNT):
    rng = bench.rng
    pool = [(rng.randrange(comms), rng.randrange(32), rng.randrange(64)) for _ in range(pool_size)]
    for port in bench.ports.values():
        port.gap = 0.2
    churn_sources(bench, pool, target)
    await bench.cycles(cycles)
    stop_sources(bench)
    await bench.drain()
    for port in bench.ports.values():
        port.gap = 0.0


@cocotb.test()
async def churn_mixed(dut):
    """Posts, matches and unposts interleaved on all three ports around 3,500 live receives."""
    bench = await started(dut, 14)
    await churn(bench, 60_000, 3500)
    dut._log.info("churn: accepted %s, results %s, peak live %d, hand-backs %s", bench.accepted, bench.results,
                  bench.model.peak_live, bench.model.handbacks)
    dut._log.info("churn: decision latency min %d mean %.1f max %d cycles", min(bench.latencies),
                  sum(bench.latencies) / len(bench.latencies), max(bench.latencies))
    assert bench.results["found"] > 1000 and bench.accepted["unpost"] > 300
    assert bench.model.peak_live >= 3000


@cocotb.test()
async def unpost_positions(dut):
    """Unpost from the head, the middle and the tail, and of slots that are not posted."""
    bench = await started(dut, 15)
    queue_a = (9, 2, 0xABC)
    for slot in range(100, 108):
        bench.post(slot, *queue_a)
    await bench.drain()
    for slot in (100, 104, 107, 100, 555):
        bench.unpost(slot)
    await bench.drain()
    bench.post(108, *queue_a)
    await bench.drain()
    start = len(bench.decision_log)
    for _ in range(7):
        bench.match(*queue_a)
    await bench.drain()
    assert found_slots(bench, start) == [101, 102, 103, 105, 106, 108, None]

    queue_b = (9, 3, 0xABC)
    bench.post(200, *queue_b)
    await bench.drain()
    bench.unpost(200)
    await bench.drain()
    bench.post(201, *queue_b)
    await bench.drain()
    start = len(bench.decision_log)
    bench.match(*queue_b)
    bench.match(*queue_b)
    await bench.drain()
    assert found_slots(bench, start) == [201, None]

    # neighbours removed back to back
    queue_c = (10, 3, 0x77)
    for slot in range(300, 305):
        bench.post(slot, *queue_c)
    await bench.drain()
    for slot in (302, 301, 303):
        bench.unpost(slot)
    await bench.drain()
    start = len(bench.decision_log)
    for _ in range(3):
        bench.match(*queue_c)
    await bench.drain()
    assert found_slots(bench, start) == [300, 304, None]

    # tail removed, then appended to, then head and tail removed back to back
    for slot in range(400, 404):
        bench.post(slot, *queue_c)
    await bench.drain()
    bench.unpost(403)
    await bench.drain()
    bench.post(404, *queue_c)
    await bench.drain()
    bench.unpost(400)
    bench.unpost(404)
    await bench.drain()
    start = len(bench.decision_log)
    for _ in range(3):
        bench.match(*queue_c)
    await bench.drain()
    assert found_slots(bench, start) == [401, 402, None]

    # an unpost racing a match for the same receive
    bench.post(500, 11, 1, 1)
    bench.post(501, 11, 1, 1)
    await bench.drain()
    bench.match(11, 1, 1)
    bench.unpost(500)
    bench.match(11, 1, 1)
    await bench.drain()
    assert len(bench.model) == 0


@cocotb.test()
async def full_sets_use_store(dut):
    """An exact receive whose two candidate sets are full goes to the store and keeps its posting order."""
    bench = await started(dut, 16)
    comm, rank = 12, 34
    tags = TagSolver(comm, rank).tags(0x155, 0x2AA, 9)
    sets = {(bin_set(0, (comm << 48) | (rank << 32) | tag), bin_set(1, (comm << 48) | (rank << 32) | tag))
            for tag in tags}
    assert len(sets) == 1 and len(set(tags)) == 9
    for index, tag in enumerate(tags):
        bench.post(600 + index, comm, rank, tag)
    bench.post(610, comm, rank, tags[0])
    await bench.drain()
    assert bench.post_log[-2:] == [(608, True), (610, True)], bench.post_log
    assert list(bench.model.store) == [608]

    # a stored receive is matched, and its envelope goes back to the store
    start = len(bench.decision_log)
    bench.match(comm, rank, tags[8])
    await bench.drain()
    bench.post(611, comm, rank, tags[8])
    await bench.drain()
    assert list(bench.model.store) == [611]

    # Freeing a way lets the next receive of that envelope into the bins,
    # behind the older one in the store.
    bench.match(comm, rank, tags[3])
    await bench.drain()
    bench.post(612, comm, rank, tags[8])
    await bench.drain()
    assert list(bench.model.store) == [611] and bench.model.queue_of(comm, rank, tags[8]) == [612]
    for _ in range(3):
        bench.match(comm, rank, tags[8])
    await bench.drain()
    for tag in tags[:3] + tags[4:8] + [tags[0]]:
        bench.match(comm, rank, tag)
    await bench.drain()
    assert found_slots(bench, start) == [608, 603, 611, 612, None, 600, 601, 602, 604, 605, 606, 607, 610]


@cocotb.test()
async def emptier_set_choice(dut):
    """A new envelope goes to the emptier of its two sets, bank 0 on a tie."""
    bench = await started(dut, 21)
    comm, rank = 13, 35
    solver = TagSolver(comm, rank)
    set_a, set_b, set_c, set_d = 0x011, 0x022, 0x033, 0x044

    # Fill set c of bank 1 (and set d of bank 0) with envelopes that share both sets.
    for index, tag in enumerate(solver.tags(set_d, set_c, 8)):
        bench.post(700 + index, comm, rank, tag)

    # Envelope x meets two empty sets, so it takes set a of bank 0. Seven
    # more envelopes on (a, b) then alternate between the banks.
    x_tag, *others = solver.tags(set_a, set_b, 8)
    bench.post(710, comm, rank, x_tag)
    for index, tag in enumerate(others):
        bench.post(711 + index, comm, rank, tag)
    await bench.drain()
    assert all(ok for _, ok in bench.post_log), bench.post_log

    # Freeing x leaves room in set a only, which envelope z on (a, c) needs.
    bench.match(comm, rank, x_tag)
    await bench.drain()
    z_tag = solver.tags(set_a, set_c, 1)[0]
    bench.post(720, comm, rank, z_tag)
    await bench.drain()
    assert bench.post_log[-1] == (720, True), bench.post_log[-1]

    # Set d of bank 0 and set b of bank 1 are both full now, so the store takes it.
    bench.post(721, comm, rank, solver.tags(set_d, set_b, 1)[0])
    await bench.drain()
    assert bench.post_log[-1] == (721, True), bench.post_log[-1]
    assert list(bench.model.store) == [721]


@cocotb.test()
async def wildcards_in_posting_order(dut):
    """Wildcard receives match in posting order with exact ones, and a post into a full store is handed back."""
    bench = await started(dut, 17)
    bench.post(1, 2, 3, 4)
    bench.post(2, 2, 3, 4, any_source=1)
    bench.post(3, 2, 3, 4, any_tag=1)
    bench.post(4, 2, 3, 4, any_source=1, any_tag=1)
    bench.post(5, 2, 3, 4)
    bench.post(6, 3, 3, 4, any_source=1)
    await bench.drain()
    assert all(ok for _, ok in bench.post_log), bench.post_log
    for envelope in ((2, 3, 4), (2, 8, 4), (2, 3, 9), (2, 8, 9), (2, 3, 4), (2, 3, 4), (3, 1, 4), (3, 1, 4)):
        bench.match(*envelope)
    await bench.drain()
    assert found_slots(bench) == [1, 2, 3, 4, 5, None, 6, None]

    # a wildcard posted before an exact receive with the same tag wins, and the reverse
    start = len(bench.decision_log)
    bench.post(10, 4, 0, 7, any_source=1)
    bench.post(11, 4, 2, 7)
    bench.post(12, 4, 2, 7)
    bench.post(13, 4, 0, 7, any_source=1)
    await bench.drain()
    for _ in range(5):
        bench.match(4, 2, 7)
    await bench.drain()
    assert found_slots(bench, start) == [10, 11, 12, 13, None]

    # fill the store, then one more wildcard is handed back while exact posts go on
    for slot in range(512):
        bench.post(1000 + slot, slot % COMM_COUNT, 0, slot, any_source=1)
    bench.post(1600, 5, 0, 77, any_tag=1)
    bench.post(1601, 5, 6, 77)
    await bench.drain()
    assert bench.post_log[-2:] == [(1600, False), (1601, True)], bench.post_log[-2:]
    assert len(bench.model.store) == 512

    # match from the middle of the store, then the freed entry takes a new post
    start = len(bench.decision_log)
    bench.match(5, 9, 261)
    await bench.drain()
    bench.post(1600, 5, 0, 77, any_tag=1)
    await bench.drain()
    assert bench.post_log[-1] == (1600, True)
    bench.match(5, 6, 77)
    bench.match(5, 0, 77)
    bench.match(5, 0, 77)
    await bench.drain()
    assert found_slots(bench, start) == [1261, 1601, 1600, None]

    # unpost from the bottom, the middle and the top, then empty the store by matches
    for slot in (1000, 1300, 1511, 1511):
        bench.unpost(slot)
    await bench.drain()
    start = len(bench.decision_log)
    for slot in range(512):
        bench.match(slot % COMM_COUNT, 1, slot)
    await bench.drain()
    want = [None if slot in (0, 261, 300, 511) else 1000 + slot for slot in range(512)]
    assert found_slots(bench, start) == want
    assert len(bench.model) == 0
    rate, latency = bench.log_measurements("back-to-back from the store", start)
    assert rate >= 1 / 4 and latency <= DECISION_BOUND


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset alone, in the middle of churn, and a request in the first cycle after the sweep."""
    bench = await started(dut, 18)
    for slot in range(32):
        bench.post(slot, 7, 7, 7)
    await bench.drain()

    await bench.reset()
    assert bench.ports["post"].idle()
    bench.match(7, 7, 7)
    await bench.wait_init()
    first = bench.reset_release + bench.init_cycles
    await bench.drain()
    assert found_slots(bench)[-1] is None
    assert bench.last_accept == first, f"first accept in cycle {bench.last_accept}, ready from {first}"

    rng = bench.rng
    pool = [(rng.randrange(COMM_COUNT), rng.randrange(16), rng.randrange(16)) for _ in range(256)]
    for port in bench.ports.values():
        port.gap = 0.1
    churn_sources(bench, pool, 1500)
    await bench.cycles(8000)
    await bench.reset(length=2)
    stop_sources(bench)
    for port in bench.ports.values():
        port.gap = 0.0
    bench.post(9, 7, 7, 7)
    await bench.wait_init()
    first = bench.reset_release + bench.init_cycles
    await bench.drain()
    assert bench.last_accept == first
    assert bench.post_log[-1] == (9, True)
    bench.match(7, 7, 7)
    bench.match(7, 7, 7)
    await bench.drain()
    assert found_slots(bench)[-2:] == [9, None]


@cocotb.test()
async def quarter_handback(dut):
    """A post that would open a quarter still holding live receives is handed back."""
    assert SEQ_W <= 10, f"sequence width {SEQ_W} is too wide to wrap in a test"
    bench = await started(dut, 19)
    quarter = 1 << (SEQ_W - 2)
    comm = 5
    old = [(comm, 1, tag) for tag in range(8)]
    for slot, envelope in enumerate(old):
        bench.post(slot, *envelope)
    await bench.drain()

    # Post and match in batches on one envelope until the sequence wraps.
    hot = (comm, 2, 0x99)
    batch = 16
    posted = len(old)
    while posted < 4 * quarter + 2 * batch:
        for index in range(batch):
            bench.post(100 + index, *hot)
        await bench.drain()
        for _ in range(batch):
            bench.match(*hot)
        await bench.drain()
        posted += batch
    assert bench.model.handbacks["quarter"] >= batch, bench.model.handbacks
    assert not bench.post_log[-1][1]

    # other communicators carry on
    bench.post(200, comm + 1, 2, 0x99)
    await bench.drain()
    assert bench.post_log[-1] == (200, True)

    # the quarter opens only after its last old receive leaves
    for envelope in old[:-1]:
        bench.match(*envelope)
    bench.post(201, *hot)
    await bench.drain()
    assert bench.post_log[-1] == (201, False)
    bench.match(*old[-1])
    await bench.drain()
    bench.post(202, *hot)
    await bench.drain()
    assert bench.post_log[-1] == (202, True)
    assert bench.model.next_seq[comm] == 1


@cocotb.test()
async def churn_narrow_sequence(dut):
    """Churn with a narrow sequence space, so quarters open and close all the time."""
    assert SEQ_W <= 10, f"sequence width {SEQ_W} is too wide to wrap in a test"
    bench = await started(dut, 20)
    await churn(bench, 40_000, 500, pool_size=256, comms=4)
    dut._log.info("narrow churn: accepted %s, results %s, hand-backs %s", bench.accepted, bench.results,
                  bench.model.handbacks)
    assert bench.model.handbacks["quarter"] > 0 and bench.results["found"] > 1000


@cocotb.test()
async def unpost_before_any_post(dut):
    """Unposts of slots that were never posted leave every quarter count at zero."""
    assert SEQ_W <= 10, f"sequence width {SEQ_W} is too wide to wrap in a test"
    bench = await started(dut, 22)
    for slot in range(SLOT_COUNT):
        bench.unpost(slot)
    await bench.drain()

    # Walk four communicators through every quarter, which needs each count at zero.
    quarter = 1 << (SEQ_W - 2)
    batch = 16
    for comm in range(4):
        envelope = (comm, 3, 0x55)
        for _ in range((4 * quarter + batch) // batch):
            for index in range(batch):
                bench.post(comm * batch + index, *envelope)
            await bench.drain()
            for _ in range(batch):
                bench.match(*envelope)
            await bench.drain()
    assert bench.results["post_back"] == 0
    assert bench.results["found"] == bench.results["post_ok"]


# Operations that meet on one bin or one receive. Each scenario posts a few
# receives on one envelope, then offers two or three operations at chosen
# cycle offsets, so that the later ones reach the bins and slot tables while
# the earlier ones are still between their reads and their writes.
MEET_OFFSETS = (4, 5, 6, 7, 8, 9)
MEET_PAIRS = (
    (("post", "new"), ("match", None), (0, 1, 2)),
    (("post", "new"), ("unpost", "new"), (0, 1, 2)),
    (("post", "new"), ("post", "next"), (0, 1)),
    (("post", "new"), ("unpost", "head"), (1, 2)),
    (("match", None), ("post", "new"), (1, 2)),
    (("match", None), ("match", None), (1, 2, 3)),
    (("match", None), ("unpost", "second"), (2, 3)),
    (("match", None), ("unpost", "head"), (1, 2)),
    (("unpost", "head"), ("match", None), (1, 2, 3)),
    (("unpost", "tail"), ("match", None), (1, 2)),
    (("unpost", "tail"), ("post", "new"), (1, 2, 3)),
    (("unpost", "head"), ("post", "new"), (1,)),
    (("unpost", "head"), ("unpost", "second"), (2, 3)),
    (("unpost", "second"), ("unpost", "tail"), (3,)),
)


class Meeting:
    """Runs operations on one envelope at chosen offsets and checks the receives left, via the model."""

    def __init__(self, bench, first_slot=1000, slot_span=3000):
        self.bench = bench
        self.first_slot = first_slot
        self.slot_span = slot_span
        self.count = 0
        self.offsets = {}

    def take_slot(self):
        slot = self.first_slot + self.count % self.slot_span
        self.count += 1
        assert slot not in self.bench.model.live, f"test error: slot {slot} still posted"
        return slot

    async def run(self, envelope, setup, steps, wild=None):
        """Post `setup` receives, and a wildcard receive accepting the envelope if `wild` gives its
        (any_source, any_tag) flags, then offer each (kind, target, at) `at` cycles after the first."""
        bench = self.bench
        for _ in range(setup):
            bench.post(self.take_slot(), *envelope)
        wild_slot = None
        if wild is not None:
            wild_slot = self.take_slot()
            bench.post(wild_slot, *envelope, any_source=wild[0], any_tag=wild[1])
        await bench.drain()
        queue = bench.model.queue_of(*envelope)
        fresh = {"new": self.take_slot(), "next": self.take_slot()}
        targets = dict(fresh)
        if queue:
            targets.update(head=queue[0], second=queue[1 % len(queue)], tail=queue[-1])

        # same kind twice goes through one port, which presents the second
        # request one cycle after the first is taken plus its delay
        start = len(bench.accept_log)
        port_at = {}
        for kind, target, at in steps:
            delay = at if kind not in port_at else at - port_at[kind] - 1
            port_at[kind] = at
            if kind == "post":
                bench.post(targets[target], *envelope, delay=delay)
            elif kind == "match":
                bench.match(*envelope, delay=delay)
            else:
                bench.unpost(targets[target], delay=delay)
        await bench.drain()
        taken = bench.accept_log[start:]
        assert len(taken) == len(steps)
        for (earlier, at_earlier), (later, at_later) in zip(taken, taken[1:]):
            key = (earlier, later, at_later - at_earlier)
            self.offsets[key] = self.offsets.get(key, 0) + 1

        # match the envelope out; every decision is checked against the model
        for _ in range(setup + len(steps) + 2):
            bench.match(*envelope)
        if wild_slot is not None:
            bench.unpost(wild_slot)
        await bench.drain()
        assert not bench.model.queue_of(*envelope)
        assert bench.decision_log[-1][1] is None

    def log(self, label):
        spread = {}
        for (earlier, later, offset), count in sorted(self.offsets.items()):
            spread.setdefault(f"{earlier}->{later}", []).append(f"{offset}:{count}")
        for pair, counts in spread.items():
            self.bench.dut._log.info("%s: %s at offsets %s", label, pair, " ".join(counts))

    def seen(self, earlier, later):
        return {offset for (first, second, offset) in self.offsets if (first, second) == (earlier, later)}


@cocotb.test()
async def meet_on_one_bin(dut):
    """A post, a match and an unpost on one bin or receive, at every issue offset the pipeline overlaps."""
    bench = await started(dut, 23)
    meeting = Meeting(bench)
    envelope_index = 0

    def envelope():
        nonlocal envelope_index
        envelope_index += 1
        return (envelope_index % COMM_COUNT, 40 + envelope_index // COMM_COUNT, 0x5000 + envelope_index)

    # pairs at each offset
    for first, second, setups in MEET_PAIRS:
        for setup in setups:
            for offset in MEET_OFFSETS:
                await meeting.run(envelope(), setup, [first + (0,), second + (offset,)])
    for first, second, _ in MEET_PAIRS:
        covered = meeting.seen(first[0], second[0])
        assert {4, 5, 7, 8} <= covered, f"{first[0]} then {second[0]} met only at offsets {sorted(covered)}"

    # all three, in every order, two offsets each
    kinds = (("post", "new"), ("match", None), ("unpost", "tail"))
    orders = [(a, b, c) for a in kinds for b in kinds for c in kinds if len({a[0], b[0], c[0]}) == 3]
    for order in orders:
        for setup in (1, 2):
            for gap_one in (4, 5, 6):
                for gap_two in (4, 5, 6):
                    steps = [order[0] + (0,), order[1] + (gap_one,), order[2] + (gap_one + gap_two,)]
                    await meeting.run(envelope(), setup, steps)
    meeting.log("meet")
    dut._log.info("meet: %d posts, %d decisions checked against the model", len(bench.post_log),
                  len(bench.decision_log))


@cocotb.test()
async def meet_on_one_set(dut):
    """A way freed or taken in a full set is seen by the next post of another envelope at every offset."""
    bench = await started(dut, 24)
    meeting = Meeting(bench)
    comm, rank = 14, 36
    solver = TagSolver(comm, rank)
    next_slot = 1000

    def slot():
        nonlocal next_slot
        next_slot += 1
        return next_slot

    for round_index, offset in enumerate(MEET_OFFSETS * 2):
        set0, set1 = 0x100 + round_index, 0x300 + round_index
        tags = solver.tags(set0, set1, 10)

        # Seven envelopes leave one way free. The eighth takes it and the
        # ninth, offered `offset` cycles later, must then go to the store.
        for tag in tags[:7]:
            bench.post(slot(), comm, rank, tag)
        await bench.drain()
        bench.post(slot(), comm, rank, tags[7])
        bench.post(slot(), comm, rank, tags[8], delay=offset - 1)
        await bench.drain()
        assert [ok for _, ok in bench.post_log[-2:]] == [True, True]
        assert len(bench.model.store) == 1

        # A match empties one way and a new envelope offered `offset` cycles
        # later takes it.
        bench.match(comm, rank, tags[0])
        bench.post(slot(), comm, rank, tags[9], delay=offset)
        await bench.drain()
        assert bench.model.queue_of(comm, rank, tags[9]), "the freed way was not taken"
        taken = bench.accept_log[-2:]
        meeting.offsets[(taken[0][0], taken[1][0], taken[1][1] - taken[0][1])] = 1

        # empty both sets and the store
        for tag in tags[1:]:
            bench.match(comm, rank, tag)
        await bench.drain()
        assert len(bench.model) == 0, f"{len(bench.model)} receives left"
    assert {4, 5, 7, 8} <= meeting.seen("match", "post")
    meeting.log("meet on one set")
