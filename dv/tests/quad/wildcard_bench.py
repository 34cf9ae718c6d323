"""Wildcard receives in collectives on four engines."""

import os
import random

import cocotb
import numpy as np

from mdo_clock import ClockCycles
import mdo_compile
from mdo_defs import D, error_name, status_name
from mdo_env import top_test
from mdo_fabric import peer_of
from mdo_image import align
from model.collective import CollectiveRun, Member
from model.protocol import ACK, FIN, RCV_RDY, SND_RDY, TYPE_NAMES
from quad_bench import COMM, Collective, base_of

BLOCK = 3072

# Sends and receives of every rank, in the form mdo_compile.point_to_point takes.
# In the exchange, rank 1 posts two ANY_SOURCE receives on tag 90 that ranks 0
# and 3 race for. Rank 3 takes rank 0's two sends (tags 0 and 60) with an
# ANY_TAG receive from rank 0 and, once its other receives are done, with a
# receive that has both wildcards.
EXCHANGE = {
    0: {
        "sends": [dict(rank=1, tag=90, length=1500), dict(rank=3, tag=0, length=2200), dict(rank=3, tag=60, length=2900)],
        "receives": [dict(rank=1, tag=1, length=BLOCK), dict(rank=3, tag=3, length=BLOCK)],
    },
    1: {
        "sends": [dict(rank=0, tag=1, length=1800), dict(rank=2, tag=1, length=1000), dict(rank=3, tag=1, length=2400)],
        "receives": [dict(tag=90, length=BLOCK, any_source=True), dict(tag=90, length=BLOCK, any_source=True), dict(rank=2, tag=2, length=BLOCK)],
    },
    2: {
        "sends": [dict(rank=1, tag=2, length=2600)],
        "receives": [dict(rank=1, tag=1, length=BLOCK)],
    },
    3: {
        "sends": [dict(rank=0, tag=3, length=1300), dict(rank=1, tag=90, length=2700)],
        "receives": [dict(rank=1, tag=1, length=BLOCK), dict(rank=0, length=BLOCK, any_tag=True), dict(length=BLOCK, any_source=True, any_tag=True)],
        "after": [(0, 2), (1, 2)],
    },
}

# A gather to rank 0 whose first receive is ANY_SOURCE on tag 70. The
# specific receive from rank 1 on tag 70 waits for the receive from rank 2,
# and rank 1 sends two messages on tag 70.
GATHER = {
    0: {
        "sends": [],
        "receives": [
            dict(tag=70, length=BLOCK, any_source=True),
            dict(rank=2, tag=71, length=BLOCK),
            dict(rank=1, tag=70, length=BLOCK),
            dict(rank=3, tag=72, length=BLOCK),
        ],
        "after": [(1, 2)],
    },
    1: {"sends": [dict(rank=0, tag=70, length=2000), dict(rank=0, tag=70, length=2500)], "receives": []},
    2: {"sends": [dict(rank=0, tag=71, length=1700)], "receives": []},
    3: {"sends": [dict(rank=0, tag=72, length=900)], "receives": []},
}


def swapped(plan, rank, first, second):
    """The plan with two sends of a rank in the other order, so they are released the other way round."""
    sends = list(plan[rank]["sends"])
    sends[first], sends[second] = sends[second], sends[first]
    return {**plan, rank: {**plan[rank], "sends": sends}}


def exchange_plan(seed):
    return swapped(EXCHANGE, 0, 1, 2) if seed % 2 == 0 else EXCHANGE


def gather_plan(seed):
    return swapped(GATHER, 1, 0, 1) if seed % 2 == 0 else GATHER


def receive_vertex(plan, rank, position):
    return len(plan[rank]["sends"]) + position


def send_base(rank):
    return base_of(rank)


def receive_base(plan, rank):
    return base_of(rank) + BLOCK * max(1, len(plan[rank]["sends"]))


def images(plan):
    return {
        rank: mdo_compile.point_to_point(spec["sends"], spec["receives"], BLOCK, comm=COMM, base_addr=base_of(rank), after=spec.get("after", ()))
        for rank, spec in plan.items()
    }


def send_data(seed, plan):
    """Different bytes for every send, so each receive shows which send it took."""
    rng = np.random.default_rng(seed)
    return {(rank, index): rng.integers(0, 256, send["length"], dtype=np.uint8).tobytes() for rank, spec in plan.items() for index, send in enumerate(spec["sends"])}


def knobs(seed):
    """Fabric latency, control back-pressure and credits drawn from the seed."""
    rng = random.Random(seed * 7919)
    low = rng.randint(2, 40)
    return {
        "busy": round(rng.uniform(0.1, 0.6), 2),
        "axi_busy": round(rng.uniform(0.0, 0.4), 2),
        "message_latency": (low, low + rng.randint(10, 300)),
        "control_latency": (6, 6 + rng.randint(10, 200)),
        "credits": {"control_credits": rng.choice((2, 3, 5, 16, 64)), "bulk_credits": rng.choice((3, 8, 192))},
        "release_delay": rng.randint(0, 400),
    }


def chosen_seed():
    return int(os.environ.get("MDO_WILDCARD_SEED", "1"))


class WildcardCollective(Collective):
    """A Collective whose receives may be wildcards, checked against every outcome the rules allow."""

    def __init__(self, dut, name, plan, seed):
        self.settings = knobs(seed)
        fabric = {key: self.settings[key] for key in ("busy", "axi_busy", "message_latency", "control_latency")}
        super().__init__(dut, name, seed=seed, **fabric)
        self.plan = plan
        self.holds = []
        self.posted_before = []
        self.first_arrivals = []
        self.outcome = None
        self.log.info("%s: seed %d, %s", name, seed, self.settings)

    def board(self, rank):
        return self.quad.ranks[rank].board

    def sent(self, rank, kind, test=lambda message: True):
        """Messages of one kind that a rank's engine has sent, as (peer, message)."""
        return [(peer, message) for way, peer, message in self.board(rank).log if way == "out" and message.kind == kind and test(message)]

    def arrived(self, rank, kind, test=lambda message: True):
        """Messages of one kind that a rank's engine has accepted, as (peer, message)."""
        return [(peer, message) for way, peer, message in self.board(rank).log if way == "in" and message.kind == kind and test(message)]

    def hold_until(self, src, dst, condition, what):
        """Hold the channel from src to dst from the start until condition() holds."""
        self.quad.hold(src, dst)
        self.holds.append((src, dst, condition, what))

    async def _release_when_ready(self, src, dst, condition, what, limit):
        start = self.quad.cycle
        while not condition():
            if self.quad.cycle - start > limit:
                self.soft(False, f"channel {src} -> {dst} still held after {limit} cycles: {what} never happened")
                break
            await ClockCycles(self.quad.clock, 4)
        await ClockCycles(self.quad.clock, self.settings["release_delay"])
        count = self.quad.release(src, dst)
        self.log.info("%s: released channel %d -> %d with %d messages at cycle %d (%s)", self.name, src, dst, count, self.quad.cycle, what)

    def send_vertex(self, rank, addr):
        """Vertex of the send of a rank that reads from addr."""
        for index in range(len(self.plan[rank]["sends"])):
            if send_base(rank) + index * BLOCK == addr:
                return index
        return None

    def arrival_order(self, receiver, sender):
        """Sends of `sender` in the order their first SND_RDY or ACK reached `receiver`."""
        order = []
        for way, peer, message in self.board(receiver).log:
            if way == "in" and peer == peer_of(sender) and message.kind in (SND_RDY, ACK):
                vertex = self.send_vertex(sender, message.addr)
                if vertex not in order:
                    order.append(vertex)
        return order

    def fin_transfers(self):
        """(sender, send vertex, receiver) of every FIN the engines sent, from the announcement it names."""
        found = []
        for rank in self.ranks:
            board = self.board(rank)
            for peer, message in self.sent(rank, FIN):
                announcement = board.announcements.get((peer, message.snd_slot, message.snd_gen))
                if announcement is None:
                    found.append(("unknown", peer, rank))
                    continue
                sender = peer - peer_of(0)
                found.append((sender, self.send_vertex(sender, announcement.message.addr), rank))
        return sorted(found, key=repr)

    def unmatched_bounds(self, rank):
        """Lowest and highest UNMATCHED_DROPS count that the observed messages allow.

        On the receiving side every announcement of a send that the engine
        started, other than the one that started it, may have come before the
        receive was posted, and an announcement of a send it never started
        matched nothing. On the sending side a RCV_RDY that no send of the rank
        accepts, or whose every accepting send had its FIN before the request
        arrived, is dropped, and one answered by an ACK is not. A FIN may also
        answer a request again and find no send, which the highest count
        allows for once per FIN.
        """
        board = self.board(rank)
        announced = {}
        finished = set()
        addresses = {}
        requests = []
        for way, peer, message in board.log:
            if way == "in" and message.kind in (SND_RDY, ACK):
                key = (peer, message.snd_slot, message.snd_gen)
                announced[key] = announced.get(key, 0) + 1
            elif way == "out" and message.kind in (SND_RDY, ACK):
                addresses[message.send_key] = message.addr
            elif way == "in" and message.kind == FIN:
                addr = addresses.get(message.send_key)
                if addr is not None:
                    finished.add(addr)
            elif way == "in" and message.kind == RCV_RDY:
                requests.append((peer, message, set(finished)))
        started = {(peer, message.snd_slot, message.snd_gen) for peer, message in self.sent(rank, FIN)}
        fins = sum(1 for way, _, message in board.log if way == "in" and message.kind == FIN)
        low = sum(count for key, count in announced.items() if key not in started)
        high = low + fins + sum(count - 1 for key, count in announced.items() if key in started)
        answered = {(peer, message.rcv_slot, message.rcv_gen) for peer, message in self.sent(rank, ACK)}
        for peer, message, done in requests:
            accepting = [
                send_base(rank) + index * BLOCK
                for index, send in enumerate(self.plan[rank]["sends"])
                if peer_of(send["rank"]) == peer and (message.any_tag or send["tag"] == message.tag)
            ]
            if not set(accepting) - done:
                low += 1
                high += 1
            elif (peer, message.rcv_slot, message.rcv_gen) not in answered:
                high += 1
        return low, high

    async def execute(self, handles, limit=150_000):
        members = []
        peers = []
        for rank, group in sorted(handles.items()):
            for handle in group:
                members.append(Member(self.quad.ranks[rank].env.model, handle))
                peers.append(peer_of(rank))
        model = CollectiveRun(members, peers)

        # Make sure every outcome the rules allow finishes, or the case itself could hang
        free = model.outcomes(self.posted_before)
        self.soft(free and all(outcome.finished for outcome in free), f"{self.name}: an allowed outcome of the schedules does not finish")
        self.log.info("%s: the model allows %d outcomes before the arrival order is known", self.name, len(free))

        releases = [cocotb.start_soon(self._release_when_ready(*hold, limit)) for hold in self.holds]
        completions = await self.quad.run(handles, limit)
        for task in releases:
            await task
        for (rank, handle), cqe in completions.items():
            seen = "no completion" if cqe is None else f"{status_name(cqe.status)} {error_name(cqe.error)} handle {cqe.handle}"
            self.soft(
                cqe is not None and cqe.opcode == D.CMD_RUN and cqe.status == D.ST_OK and cqe.error == 0 and cqe.handle == handle,
                f"rank {rank}: RUN of handle {handle} completed {seen}, expected OK",
            )
        settled = await self.quad.settle()
        self.soft(settled, f"transport not idle after the runs: {[self.quad.state(rank) for rank in self.ranks]}, held {self.quad.held()}")

        # Check the counters against the scoreboard and the observed messages
        for rank in self.ranks:
            counters = await self.quad.counters(rank)
            low, high = self.unmatched_bounds(rank)
            kinds = {TYPE_NAMES[kind]: len(self.sent(rank, kind)) for kind in TYPE_NAMES}
            self.log.info("rank %d sent %s", rank, kinds)
            self.log.info("rank %d counters %s, unmatched drops allowed %d to %d", rank, counters, low, high)
            self.soft(counters["ABORTS"] == 0 and counters["WR_TIMEOUTS"] == 0, f"rank {rank}: {counters}")
            stale = self.quad.expected_stale_drops(rank)
            self.soft(counters["STALE_DROPS"] == stale, f"rank {rank}: {counters['STALE_DROPS']} stale drops, the scoreboard expects {stale}")
            self.soft(low <= counters["UNMATCHED_DROPS"] <= high, f"rank {rank}: {counters['UNMATCHED_DROPS']} unmatched drops, the messages seen allow {low} to {high}")

        # Narrow the outcomes by the arrival order the holds fixed
        first_arrival = []
        for receiver, sender in self.first_arrivals:
            order = self.arrival_order(receiver, sender)
            self.log.info("%s: sends of rank %d reached rank %d in the order %s", self.name, sender, receiver, order)
            if len(order) < 2 or None in order:
                self.soft(False, f"rank {receiver} saw announcements of rank {sender}'s sends {order}, expected two")
                continue
            first_arrival.append((receiver, (sender, order[0]), (sender, order[1])))
        allowed = model.outcomes(self.posted_before, first_arrival)
        self.log.info("%s: the model allows %d outcomes given the arrival order", self.name, len(allowed))
        self.choose(allowed)

    def choose(self, allowed):
        """Find the allowed outcome the engines reached, by every checked byte and by the FINs."""
        fins = self.fin_transfers()
        scored = []
        for outcome in allowed:
            wrong = 0
            for rank in self.ranks:
                env = self.quad.ranks[rank].env
                writes = [(addr, data) for member, addr, data in outcome.writes if member == rank]
                for addr, length in self.regions[rank]:
                    want = bytearray(env.model.memory.read(addr, length))
                    for start, data in writes:
                        low = max(addr, start)
                        high = min(addr + length, start + len(data))
                        if low < high:
                            want[low - addr : high - addr] = data[low - start : high - start]
                    seen = env.mem.read(addr, length)
                    wrong += sum(1 for index in range(length) if seen[index] != want[index])
            pairs = sorted(((sender, send, receiver) for sender, send, receiver, _ in outcome.transfers), key=repr)
            scored.append((wrong, pairs != fins, outcome))
            self.log.info("%s: outcome %s differs in %d bytes, FINs %s", self.name, outcome.pairs(), wrong, "agree" if pairs == fins else f"disagree ({fins})")
        if not scored:
            self.soft(False, "the model allows no outcome")
            return
        wrong, disagree, best = min(scored, key=lambda item: (item[0], item[1]))
        self.soft(wrong == 0 and not disagree, f"the engines reached none of the {len(allowed)} outcomes the rules allow; the nearest differs in {wrong} bytes")
        self.soft(sum(1 for item in scored if item[0] == 0) <= 1, "two allowed outcomes leave the same memory, so the case cannot tell them apart")

        # The model's memory takes the chosen outcome, so finish() checks every byte against it
        for member, addr, data in best.writes:
            self.quad.ranks[member].env.model.memory.write(addr, data)
        self.outcome = best

    def place_plan(self, seed):
        data = send_data(seed, self.plan)
        for rank in self.ranks:
            spec = self.plan[rank]
            sends = b"".join(data[(rank, index)] + bytes(align(len(data[(rank, index)]), BLOCK) - len(data[(rank, index)])) for index in range(len(spec["sends"])))
            if sends:
                self.place(rank, send_base(rank), sends, span=BLOCK * len(spec["sends"]))
            if spec["receives"]:
                self.place(rank, receive_base(self.plan, rank), b"", span=BLOCK * len(spec["receives"]))
        return data


@top_test(cycles=200_000)
async def wildcard_exchange(dut):
    """Sparse neighbor exchange with ANY_SOURCE, ANY_TAG and both, under random latency and back-pressure."""
    case_seed = chosen_seed()
    plan = exchange_plan(case_seed)
    bench = WildcardCollective(dut, f"wildcard neighbor exchange, seed {case_seed}", plan, case_seed)
    await bench.start(**bench.settings["credits"])
    bench.place_plan(case_seed)

    # Let the seed pick which of the two senders on tag 90 reaches rank 1 first
    late, early = (0, 3) if case_seed // 2 % 2 == 0 else (3, 0)
    bench.hold_until(late, 1, lambda: bool(bench.arrived(1, SND_RDY, lambda m: m.tag == 90 and m.src_rank == early)), f"rank {early}'s SND_RDY on tag 90 at rank 1")

    # Announce rank 0's two sends to rank 3 and post rank 3's ANY_TAG receive before either arrives
    def both_sends_and_any_tag():
        tags = {message.tag for _, message in bench.sent(0, SND_RDY, lambda m: m.dst_rank == 3)}
        posted = bench.sent(3, RCV_RDY, lambda m: m.any_tag and not m.any_source)
        return {0, 60} <= tags and bool(posted)

    bench.hold_until(0, 3, both_sends_and_any_tag, "rank 0's SND_RDY of tags 0 and 60 and rank 3's ANY_TAG RCV_RDY")
    bench.first_arrivals.append((3, 0))
    await bench.run(images(plan))

    # Report which send each wildcard took
    for receiver, position, what in ((1, 0, "first ANY_SOURCE"), (1, 1, "second ANY_SOURCE"), (3, 1, "ANY_TAG"), (3, 2, "ANY_SOURCE and ANY_TAG")):
        vertex = receive_vertex(plan, receiver, position)
        taken = [f"rank {s} tag {plan[s]['sends'][i]['tag']}" for s, i, r, v in (bench.outcome.transfers if bench.outcome else []) if (r, v) == (receiver, vertex)]
        bench.log.info("rank %d %s receive took %s", receiver, what, taken)
    bench.finish()


@top_test(cycles=200_000)
async def wildcard_before_specific(dut):
    """Gather whose ANY_SOURCE receive is posted before a specific receive with the same tag."""
    case_seed = chosen_seed()
    plan = gather_plan(case_seed)
    bench = WildcardCollective(dut, f"wildcard gather, seed {case_seed}", plan, case_seed)
    await bench.start(**bench.settings["credits"])
    bench.place_plan(case_seed)
    wildcard = (0, receive_vertex(plan, 0, 0))
    specific = (0, receive_vertex(plan, 0, 2))

    # Post the ANY_SOURCE receive before the receive that the specific one waits for can start
    bench.hold_until(2, 0, lambda: bool(bench.sent(0, RCV_RDY, lambda m: m.any_source)), "an ANY_SOURCE RCV_RDY copy from rank 0")
    bench.posted_before.append((wildcard, specific))

    # Announce both of rank 1's sends and post the specific receive before either announcement arrives
    def both_sends_and_specific():
        sends = {message.addr for _, message in bench.sent(1, SND_RDY, lambda m: m.dst_rank == 0)}
        posted = bench.sent(0, RCV_RDY, lambda m: not m.wildcard and m.src_rank == 1 and m.tag == 70)
        return len(sends) == 2 and bool(posted)

    bench.hold_until(1, 0, both_sends_and_specific, "rank 1's two SND_RDY on tag 70 and rank 0's specific RCV_RDY")
    bench.first_arrivals.append((0, 1))
    await bench.run(images(plan))
    order = bench.arrival_order(0, 1)
    taken = [send for sender, send, receiver, vertex in (bench.outcome.transfers if bench.outcome else []) if (receiver, vertex) == wildcard]
    bench.log.info("rank 1's sends arrived in the order %s and the ANY_SOURCE receive took %s", order, taken)
    bench.finish()
