"""Rendezvous protocol model: counterexample traces, races and checkers."""

import random

import pytest

from model.memory import SparseBytes
from model.protocol import (
    ACK,
    FIN,
    FIN_ACK,
    RCV_CANCEL,
    RCV_RDY,
    SND_RDY,
    STALE,
    UNMATCHED,
    Communicator,
    Completion,
    EngineScoreboard,
    FaultPlan,
    Message,
    Network,
    Oracle,
    PeerRank,
    ProtocolEngine,
    ProtocolError,
    RecvOp,
    Rules,
    SendOp,
    WorkRequest,
    pieces,
)
from mdo_defs import D

SEND_BASE = 0x1000_0000
RECV_BASE = 0x2000_0000


class Ranks:
    """Engines of one communicator, rank r at peer 10 + r, with memories."""

    def __init__(self, count=2, rules=None, recv_slots=D.SLOT_COUNT, count_bits=8, incarnation=3, data_hook=None):
        peers = [10 + rank for rank in range(count)]
        self.engines = [
            ProtocolEngine(peers[rank], {0: Communicator(rank, peers)}, incarnation=incarnation, rules=rules, recv_slots=recv_slots, count_bits=count_bits, rng=random.Random(rank))
            for rank in range(count)
        ]
        self.memories = {peer: SparseBytes() for peer in peers}
        self.net = Network(self.engines, self.memories, data_hook=data_hook)
        self.oracle = Oracle(self.net)
        self.payload = {}
        self.addresses = {}
        self.next_addr = {}

    def peer(self, rank):
        return 10 + rank

    def _address(self, base, rank, length):
        addr = self.next_addr.get((base, rank), base + rank * 0x10_0000)
        self.next_addr[(base, rank)] = addr + (length + 0xFFF) // 0x1000 * 0x1000
        return addr

    def send(self, rank, name, to=1, tag=0, length=300, schedule=0):
        addr = self._address(SEND_BASE, rank, length)
        data = random.Random(name).randbytes(length)
        self.memories[self.peer(rank)].write(addr, data)
        self.payload[name] = data
        op = SendOp(0, to, tag, length, addr, schedule=schedule, name=name)
        self.engines[rank].post_send(op)
        return op

    def receive(self, rank, name, source=0, tag=0, length=4096, any_source=False, any_tag=False, schedule=0):
        addr = self._address(RECV_BASE, rank, length)
        self.addresses[name] = (rank, addr)
        op = RecvOp(0, source, tag, length, addr, any_source=any_source, any_tag=any_tag, schedule=schedule, name=name)
        self.engines[rank].post_receive(op)
        return op

    def emit(self, rank, kind, name, target=None):
        return self.net.emit(self.peer(rank), kind, name, target)

    def deliver(self, src, dst, count=1):
        for _ in range(count):
            self.net.deliver(self.peer(src), self.peer(dst))

    def finish(self, rank, name):
        self.net.finish_data(self.peer(rank), name)

    def settle(self):
        self.net.settle()

    def slot(self, rank, name):
        return self.engines[rank].slot_of(name)

    def completed(self, rank):
        return self.oracle.completed(self.peer(rank))

    def source(self, rank, name):
        found = self.oracle.source_of(self.peer(rank), name)
        return None if found is None else (found[0] - 10, found[1])

    def check_data(self):
        """Every completed receive holds exactly the bytes of the send that started it."""
        for rank, engine in enumerate(self.engines):
            for event in engine.events:
                if event[0] != "recv_complete" or event[1] is None:
                    continue
                source = self.source(rank, event[1])
                data = self.payload[source[1]]
                _, addr = self.addresses[event[1]]
                assert self.memories[self.peer(rank)].read(addr, len(data)) == data, f"{event[1]} data differs from {source[1]}"


def report(ranks):
    problems = ranks.oracle.problems()
    for line in problems:
        print("  ", line)
    return problems


# Message formats


def test_message_round_trip():
    rng = random.Random(5)
    for kind in (SND_RDY, RCV_RDY, ACK, FIN, FIN_ACK, RCV_CANCEL):
        message = Message(kind, comm=rng.randrange(64), src_rank=rng.randrange(1 << 16), dst_rank=rng.randrange(1 << 16), tag=rng.randrange(1 << 32), snd_slot=4095, snd_gen=0xFFF, rcv_slot=17, rcv_gen=0x301, length=0xFFFF_FFFF, addr=(1 << 64) - 128)
        assert Message.decode(message.to_bytes()) == message
    print("message fields round-trip for every type")


def test_message_format_faults():
    good = Message(RCV_RDY, wildcard=1, any_tag=1, comm=3, src_rank=1, dst_rank=2, rcv_slot=5, rcv_gen=0x305)
    assert Message.decode(good.encode()).problems() == []
    assert Message.decode(good.encode() | 1 << 7).problems()
    assert Message.decode(good.encode() | 1 << 300).problems()
    assert Message(RCV_RDY, any_tag=1, tag=4).problems()
    assert Message(RCV_RDY, any_source=1).problems()
    assert Message(RCV_CANCEL, rcv_slot=1, tag=9).problems()
    assert Message(FIN, length=64).problems()
    assert Message(9).problems()
    inline = WorkRequest(D.WR_SEND_INLINE, 3, 7, 64)
    assert WorkRequest.decode(inline.encode()).problems() == []
    assert WorkRequest(D.WR_SEND_INLINE, 70, 7, 64).problems()
    assert WorkRequest(D.WR_SEND_INLINE, 3, 7, 32).problems()
    assert WorkRequest(D.WR_RDMA_READ, 64, 7, 2048, 0x800, 0x1234).problems() == []
    assert WorkRequest(D.WR_RDMA_READ, 64, 7, 2048, 0x880, 0).problems()
    assert WorkRequest(D.WR_RDMA_READ, 64, 7, 4096, 0x0, 0).problems()
    assert WorkRequest.decode(inline.encode() | 1 << 200).problems()
    assert Completion.decode(Completion(2, 99, 5).to_bytes()) == Completion(2, 99, 5)
    print("format checks catch reserved bits, foreign fields and bad work requests")


def test_pieces_split_at_local_2k():
    parts = pieces(0x1F80, 0x9000, 0x1100)
    assert [(local, size) for _, local, _, size in parts] == [(0x1F80, 0x80), (0x2000, 0x800), (0x2800, 0x800), (0x3000, 0x80)]
    assert [remote for _, _, remote, _ in parts] == [0x9000, 0x9080, 0x9880, 0xA080]
    print("pieces never cross a 2 KB boundary of the local range")


# Counterexample traces from the protocol model check, each with its rule
# switched on (good outcome) and off (the bad outcome must come back)


def ack_after_fin_ack(rules):
    ranks = Ranks(rules=rules)
    ranks.receive(1, "R1")
    ranks.send(0, "S1")
    ranks.emit(1, RCV_RDY, "R1")
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.deliver(1, 0)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    ranks.deliver(1, 0)
    ranks.emit(0, FIN_ACK, "S1")
    ranks.deliver(0, 1)
    ranks.receive(1, "R0")
    ranks.settle()
    return ranks


def wildcard_posted_while_announced(rules):
    ranks = Ranks(rules=rules)
    ranks.send(0, "S")
    ranks.receive(1, "W", any_tag=True)
    ranks.emit(0, SND_RDY, "S")
    ranks.emit(1, RCV_RDY, "W")
    ranks.deliver(0, 1)
    ranks.deliver(1, 0)
    ranks.finish(1, "W")
    ranks.emit(1, FIN, "W")
    ranks.deliver(1, 0)
    ranks.emit(0, FIN_ACK, "S")
    ranks.deliver(0, 1)
    ranks.receive(1, "R2")
    ranks.settle()
    return ranks


def rcv_rdy_after_fin(rules):
    ranks = Ranks(rules=rules)
    ranks.send(0, "S0")
    ranks.send(0, "S1")
    ranks.receive(1, "R1", any_tag=True)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    if not rules.cancel_rcv_rdy_on_start:
        ranks.emit(1, RCV_RDY, "R1")
    ranks.net.deliver_all(ranks.peer(1), ranks.peer(0))
    ranks.emit(0, FIN_ACK, "S0")
    ranks.deliver(0, 1)
    ranks.settle()
    ranks.receive(1, "R2")
    ranks.settle()
    return ranks


def sender_missed_match(rules):
    ranks = Ranks(rules=rules)
    ranks.receive(1, "R1")
    ranks.emit(1, RCV_RDY, "R1")
    ranks.deliver(1, 0)
    ranks.send(0, "S0")
    ranks.send(0, "S1")
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.receive(1, "R0")
    ranks.emit(1, RCV_RDY, "R0")
    ranks.deliver(1, 0)
    ranks.emit(0, ACK, "S0")
    ranks.deliver(0, 1)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    ranks.deliver(1, 0)
    ranks.settle()
    return ranks


def wildcard_answer_taken(rules):
    ranks = Ranks(rules=rules)
    ranks.send(0, "S1", tag=1)
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.receive(1, "R0", any_tag=True)
    ranks.send(0, "S0", tag=0)
    ranks.emit(1, RCV_RDY, "R0")
    ranks.deliver(1, 0)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.finish(1, "R0")
    ranks.emit(1, FIN, "R0")
    ranks.deliver(1, 0)
    ranks.settle()
    ranks.receive(1, "R2", tag=1)
    ranks.settle()
    return ranks


def posted_receive_aborted(rules):
    ranks = Ranks(rules=rules)
    ranks.receive(1, "R1", any_tag=True, schedule=1)
    ranks.emit(1, RCV_RDY, "R1")
    ranks.engines[1].abort_schedule(1)
    ranks.send(0, "S0")
    ranks.deliver(1, 0)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.settle()
    ranks.receive(1, "R2")
    ranks.settle()
    return ranks


def abort_with_peer_slot_freed(rules):
    ranks = Ranks(rules=rules)
    ranks.send(0, "S0", schedule=1)
    ranks.receive(1, "R1", schedule=2)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.engines[0].abort_schedule(1)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    ranks.deliver(1, 0)
    ranks.engines[1].abort_schedule(2)
    ranks.settle()
    return ranks


def fin_ack_after_generation_wrap(rules, count_bits=8):
    ranks = Ranks(rules=rules, recv_slots=1, count_bits=count_bits)
    receiver = ranks.engines[1]
    ranks.send(0, "S1")
    ranks.receive(1, "R0", schedule=1)
    first = receiver.slot_of("R0"), receiver.recvs[receiver.slot_of("R0")].gen
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.finish(1, "R0")
    ranks.emit(1, FIN, "R0")
    receiver.abort_schedule(1)
    for index in range((1 << count_bits) - 1):
        ranks.receive(1, f"X{index}", schedule=1)
        receiver.abort_schedule(1)
    assert not receiver.recvs and receiver.gen(receiver.recv_count[first[0]]) == first[1]
    ranks.deliver(1, 0)
    ranks.emit(0, FIN_ACK, "S1")
    ranks.deliver(0, 1)
    ranks.settle()
    return ranks


def test_ack_leaves_after_fin_ack():
    ranks = ack_after_fin_ack(Rules())
    assert report(ranks) == []
    assert ranks.completed(1) == {"R1"} and ranks.source(1, "R1") == (0, "S1")
    assert ranks.engines[1].recvs[ranks.slot(1, "R0")].state == "posted"
    ranks.check_data()
    # A generation check of the ACK receive slot, which the specification does not make, would also drop it
    assert not ack_after_fin_ack(Rules(cancel_on_fin=False, ack_generation_check=True)).oracle.problems()
    bad = ack_after_fin_ack(Rules(cancel_on_fin=False, ack_generation_check=False))
    assert any("started" in line for line in bad.oracle.double_matches())
    print("ACK cancelled by FIN: R0 stays posted; without the cancel R0 is a second match")


def test_wildcard_posted_while_announced():
    ranks = wildcard_posted_while_announced(Rules())
    assert report(ranks) == []
    assert ranks.completed(1) == {"W"} and ranks.engines[1].recvs[ranks.slot(1, "R2")].state == "posted"
    ranks.check_data()
    bad = wildcard_posted_while_announced(Rules(cancel_on_fin=False))
    assert bad.oracle.double_matches()
    print("re-announced SND_RDY cancelled by FIN; without the cancel R2 is a second match")


def test_rcv_rdy_leaves_after_fin():
    ranks = rcv_rdy_after_fin(Rules())
    assert report(ranks) == []
    assert ranks.completed(1) == {"R1", "R2"} and ranks.source(1, "R2") == (0, "S1")
    ranks.check_data()
    bad = rcv_rdy_after_fin(Rules(cancel_rcv_rdy_on_start=False))
    assert any("S1 matched" in line for line in bad.oracle.stuck())
    print("RCV_RDY cancelled on start; without it S1 stays matched to a freed receive")


def test_sender_side_missed_match():
    ranks = sender_missed_match(Rules())
    assert report(ranks) == []
    assert ranks.completed(1) == {"R0", "R1"}
    assert ranks.source(1, "R1") == (0, "S0") and ranks.source(1, "R0") == (0, "S1")
    ranks.check_data()
    bad = sender_missed_match(Rules(reanswer_on_fin=False))
    assert any("never matched" in line for line in bad.oracle.stuck())
    print("FIN re-answers the request S0 took; without it R0 and S1 never meet")


def test_wildcard_answer_taken_by_another_receive():
    ranks = wildcard_answer_taken(Rules())
    assert report(ranks) == []
    assert ranks.source(1, "R0") == (0, "S0") and ranks.source(1, "R2") == (0, "S1")
    ranks.check_data()
    bad = wildcard_answer_taken(Rules(restart_on_fin=False))
    assert any("S1 matched" in line for line in bad.oracle.stuck())
    print("FIN restarts S1 held by R0; without it S1 never completes")


def test_posted_receive_aborted_after_rcv_rdy():
    ranks = posted_receive_aborted(Rules())
    assert report(ranks) == []
    assert ranks.source(1, "R2") == (0, "S0")
    assert "R1" not in ranks.completed(1)
    ranks.check_data()
    bad = posted_receive_aborted(Rules(cancel_posted_on_abort=False))
    assert any("S0 matched" in line for line in bad.oracle.stuck())
    print("RCV_CANCEL restarts S0; without it S0 stays matched to the freed receive")


def test_abort_while_peer_slot_freed():
    ranks = abort_with_peer_slot_freed(Rules())
    assert report(ranks) == []
    assert not ranks.engines[0].sends and not ranks.engines[1].recvs
    assert ranks.engines[0].counters[STALE] == 1
    assert not ranks.completed(0) and not ranks.completed(1)
    bad = abort_with_peer_slot_freed(Rules(free_without_fin_ack=False))
    assert any("R1 finwait" in line for line in bad.oracle.stuck())
    print("late FIN dropped by generation, aborted R1 freed without FIN_ACK")


@pytest.mark.parametrize("count_bits", [2, 8])
def test_fin_ack_at_free_slot_after_wrap(count_bits):
    ranks = fin_ack_after_generation_wrap(Rules(), count_bits)
    assert report(ranks) == []
    assert ranks.engines[1].counters[STALE] == 1
    assert ranks.completed(0) == {"S1"} and not ranks.completed(1)
    bad = fin_ack_after_generation_wrap(Rules(drop_at_free_slot=False), count_bits)
    assert any("free receive slot" in line for line in bad.oracle.lost())
    print(f"FIN_ACK at a free slot dropped after {1 << count_bits} reuses")


# Duplicates (DR-01) and the dropped RCV_RDY sequence (DR-02)


def duplicate_snd_rdy(rules, when):
    ranks = Ranks(rules=rules)
    ranks.send(0, "S")
    ranks.receive(1, "W1", any_tag=True)
    ranks.receive(1, "W2")
    ranks.emit(0, SND_RDY, "S")
    ranks.emit(1, RCV_RDY, "W1")
    ranks.deliver(1, 0)
    ranks.emit(0, SND_RDY, "S")
    ranks.deliver(0, 1)
    if when in ("started", "fin", "fin_left"):
        if when != "started":
            ranks.finish(1, "W1")
        if when == "fin_left":
            ranks.emit(1, FIN, "W1")
    ranks.deliver(0, 1)
    ranks.settle()
    return ranks


@pytest.mark.parametrize("when", ["back_to_back", "started", "fin", "fin_left"])
def test_duplicate_snd_rdy(when):
    ranks = duplicate_snd_rdy(Rules(), when)
    assert report(ranks) == []
    receiver = ranks.engines[1]
    assert ranks.completed(1) == {"W1"} and ranks.source(1, "W1") == (0, "S")
    assert receiver.recvs[receiver.slot_of("W2")].state == "posted"
    assert any(event[0] == "drop_duplicate" for event in receiver.events)
    ranks.check_data()
    assert duplicate_snd_rdy(Rules(duplicate_check="none"), when).oracle.double_matches()
    assert duplicate_snd_rdy(Rules(duplicate_check="after"), when).oracle.lost()
    print(f"duplicate SND_RDY ({when}) dropped before the matcher; W2 kept")


def test_duplicate_ack():
    ranks = Ranks()
    ranks.send(0, "S")
    ranks.receive(1, "R1")
    ranks.receive(1, "R2")
    ranks.emit(1, RCV_RDY, "R1")
    ranks.deliver(1, 0)
    ranks.emit(0, SND_RDY, "S")
    ranks.emit(0, ACK, "S")
    ranks.deliver(0, 1, 2)
    ranks.settle()
    assert report(ranks) == []
    assert ranks.completed(1) == {"R1"} and ranks.engines[1].recvs[ranks.slot(1, "R2")].state == "posted"
    print("SND_RDY and ACK of one send start one receive")


def dropped_rcv_rdy_then_ack(rules):
    ranks = Ranks(rules=rules)
    ranks.receive(1, "R1")
    ranks.emit(1, RCV_RDY, "R1")
    ranks.deliver(1, 0)
    ranks.send(0, "S1")
    ranks.send(0, "S2")
    ranks.receive(1, "R2")
    ranks.receive(1, "R3")
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.emit(1, RCV_RDY, "R2")
    ranks.emit(1, RCV_RDY, "R3")
    ranks.deliver(1, 0, 2)
    ranks.emit(0, ACK, "S1")
    ranks.emit(0, ACK, "S2")
    ranks.deliver(0, 1, 2)
    ranks.settle()
    ranks.send(0, "S3")
    ranks.settle()
    return ranks


def test_dropped_rcv_rdy_then_ack_names_later_receive():
    ranks = dropped_rcv_rdy_then_ack(Rules())
    assert report(ranks) == []
    assert ranks.engines[0].counters[UNMATCHED] >= 1
    assert ranks.source(1, "R1") == (0, "S1")
    assert ranks.source(1, "R2") == (0, "S2")
    assert ranks.source(1, "R3") == (0, "S3")
    ranks.check_data()
    bad = dropped_rcv_rdy_then_ack(Rules(ack_is_hint=False))
    assert bad.source(1, "R2") != (0, "S2")
    print("ACK(S2, R3) starts the earlier R2; honouring the named slot puts S2 into R3")


# Truncation, stale messages and counters


def test_truncation_moves_no_data_and_still_finishes():
    ranks = Ranks()
    ranks.send(0, "S", length=4096)
    ranks.receive(1, "R", length=1024, schedule=4)
    ranks.receive(1, "Q", length=1024, tag=5, schedule=4)
    ranks.settle()
    receiver = ranks.engines[1]
    assert any(event[0] == "truncated" for event in receiver.events)
    assert ranks.completed(0) == {"S"}
    assert not receiver.recvs, "the aborted schedule keeps a receive slot"
    _, addr = ranks.addresses["R"]
    assert ranks.memories[ranks.peer(1)].read(addr, 1024) == bytes(1024)
    print("sender LENGTH above the receive: no data, FIN sent, receiving schedule aborted")


def test_stale_fin_and_fin_ack_are_counted():
    ranks = Ranks()
    ranks.send(0, "S")
    ranks.receive(1, "R")
    ranks.settle()
    sender, receiver = ranks.engines
    old = Message(FIN, snd_slot=ranks.slot(0, "S"), snd_gen=next(e[3] for e in sender.events if e[0] == "post_send"), rcv_slot=0, rcv_gen=0)
    sender.receive(ranks.peer(1), old)
    receiver.receive(ranks.peer(0), Message(FIN_ACK, rcv_slot=0, rcv_gen=0x300))
    receiver.receive(ranks.peer(0), Message(ACK, rcv_slot=9, rcv_gen=0x300, tag=0))
    # The receive slot in an ACK is a hint, so this ACK goes to the matcher and finds nothing
    assert sender.counters[STALE] == 1 and receiver.counters[STALE] == 1
    assert receiver.counters[UNMATCHED] == 1
    assert not sender.owed and not receiver.owed
    print("FIN and FIN_ACK naming freed slots dropped as stale, the ACK dropped as unmatched")


# Random interleavings: every channel in order, everything else free


def random_run(seed, count=2, ops=6, wildcards=True, both_ways=True):
    rng = random.Random(seed)
    ranks = Ranks(count=count)
    ranks.net.rng = rng
    for engine in ranks.engines:
        engine.slot_order = "random"
        engine.rng = random.Random(rng.random())
    plan = []
    for index in range(ops):
        src = rng.randrange(count) if both_ways else 0
        dst = rng.choice([rank for rank in range(count) if rank != src])
        tag = rng.randrange(2)
        plan.append(("send", src, f"S{index}", dict(to=dst, tag=tag, length=rng.choice([128, 300, 2048, 5000]))))
        any_tag = wildcards and rng.random() < 0.3
        plan.append(("recv", dst, f"R{index}", dict(source=src, tag=tag, any_tag=any_tag, length=8192)))
    rng.shuffle(plan)
    for kind, rank, name, args in plan:
        for _ in range(rng.randrange(6)):
            ranks.net.step("random")
        if kind == "send":
            ranks.send(rank, name, **args)
        else:
            ranks.receive(rank, name, **args)
    ranks.net.settle("random")
    return ranks


def test_random_interleavings():
    failures = []
    for seed in range(400):
        ranks = random_run(seed)
        problems = ranks.oracle.problems()
        if problems:
            failures.append((seed, problems[:3]))
            continue
        ranks.check_data()
    assert not failures, failures[:3]
    print("400 random two-rank runs: no double match, nothing lost, every pair completed")


def test_three_ranks_specific_sources():
    failures = []
    for seed in range(200):
        ranks = random_run(seed, count=3, wildcards=False)
        problems = ranks.oracle.problems()
        if problems:
            failures.append((seed, problems[:3]))
        else:
            ranks.check_data()
    assert not failures, failures[:3]
    print("200 random three-rank runs without wildcards settle")


def any_source_copy_answered_twice(rules):
    ranks = Ranks(count=3, rules=rules)
    ranks.receive(2, "W", any_source=True)
    ranks.emit(2, RCV_RDY, "W", ranks.peer(0))
    ranks.emit(2, RCV_RDY, "W", ranks.peer(1))
    ranks.send(0, "S0", to=2)
    ranks.send(1, "S1", to=2)
    ranks.deliver(2, 0)
    ranks.deliver(2, 1)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 2)
    ranks.emit(1, SND_RDY, "S1")
    ranks.deliver(1, 2)
    ranks.settle()
    ranks.receive(2, "R", source=1)
    ranks.settle()
    return ranks


def test_any_source_copy_answered_by_a_second_rank():
    """An ANY_SOURCE RCV_RDY copy answered by a rank whose send loses the race.

    Rank 1 answers its copy of W with SND_RDY(S1), which arrives after S0 has
    started W and is dropped. The RCV_CANCEL that W records on its start
    restarts S1, which the later receive R from rank 1 then takes.
    """
    ranks = any_source_copy_answered_twice(Rules())
    assert report(ranks) == []
    assert ranks.source(2, "W") == (0, "S0") and ranks.source(2, "R") == (1, "S1")
    ranks.check_data()
    bad = any_source_copy_answered_twice(Rules(cancel_copies_on_start=False))
    assert any("S1 matched" in line for line in bad.oracle.stuck())
    print("RCV_CANCEL on start restarts S1; without it S1 stays matched to W and R never completes")


def any_source_started_then_aborted():
    ranks = Ranks(count=3)
    ranks.receive(2, "W", any_source=True, schedule=1)
    ranks.emit(2, RCV_RDY, "W", ranks.peer(0))
    ranks.emit(2, RCV_RDY, "W", ranks.peer(1))
    ranks.send(0, "S0", to=2)
    ranks.send(1, "S1", to=2)
    ranks.deliver(2, 0)
    ranks.deliver(2, 1)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 2)
    ranks.emit(1, SND_RDY, "S1")
    ranks.deliver(1, 2)
    ranks.finish(2, "W")
    ranks.emit(2, FIN, "W")
    ranks.engines[2].abort_schedule(1)
    assert ranks.engines[2].recvs[ranks.slot(2, "W")].state == "closing"
    ranks.settle()
    ranks.receive(2, "R", source=1)
    ranks.settle()
    return ranks


def test_any_source_started_receive_aborted_after_fin():
    """An aborted ANY_SOURCE receive keeps its slot until its RCV_CANCEL has left."""
    ranks = any_source_started_then_aborted()
    assert report(ranks) == []
    assert ranks.source(2, "R") == (1, "S1") and "W" not in ranks.completed(2)
    print("aborted W frees its slot after the RCV_CANCEL to rank 1; S1 then serves R")


def test_scoreboard_three_ranks_any_source():
    failures = []
    for seed in range(100):
        rng = random.Random(seed)
        ranks = Ranks(count=3)
        feeds = [Feed(ranks, rank) for rank in range(3)]
        ranks.net.data_hook = lambda engine, entry: [feed.data(engine, entry) for feed in feeds]
        ranks.net.rng = rng
        plan = []
        for index in range(6):
            src = rng.randrange(3)
            dst = rng.choice([rank for rank in range(3) if rank != src])
            tag = rng.randrange(2)
            plan.append((ranks.send, src, f"S{index}", dict(to=dst, tag=tag, length=256)))
            plan.append((ranks.receive, dst, f"R{index}", dict(source=src, tag=tag, length=8192, any_source=rng.random() < 0.4)))
        rng.shuffle(plan)
        for action, rank, name, args in plan:
            for _ in range(rng.randrange(6)):
                ranks.net.step("random")
            action(rank, name, **args)
        ranks.net.settle("random")
        if ranks.oracle.problems():
            failures.append((seed, "oracle", ranks.oracle.problems()[:2]))
            continue
        for rank, feed in enumerate(feeds):
            board = feed.pump()
            engine = ranks.engines[rank]
            problems = board.errors if engine.recvs or engine.sends else board.finish()
            if problems:
                failures.append((seed, rank, problems[:3]))
    assert not failures, failures[:3]
    print("scoreboards find nothing wrong in 100 three-rank ANY_SOURCE runs")


# Scoreboard of an engine under test, fed from a network trace


class Feed:
    """Replays what one engine of a network sends and receives into a scoreboard."""

    def __init__(self, ranks, rank, **kwargs):
        engine = ranks.engines[rank]
        self.peer = engine.peer
        self.board = EngineScoreboard(engine.peer, engine.comms, incarnation=engine.incarnation, **kwargs)
        self.ranks = ranks
        self.tag = 64
        self.seen = 0
        ranks.net.data_hook = self.data

    def data(self, engine, entry):
        if engine.peer != self.peer:
            return
        self.pump()
        for _, local, remote, size in pieces(entry.op.addr, entry.source.addr, entry.source.length):
            wr = WorkRequest(D.WR_RDMA_READ, self.tag, entry.source.peer, size, local, remote)
            self.board.read_request(wr)
            self.board.read_completed(self.tag)
            self.tag = 64 + (self.tag - 63) % 192

    def pump(self):
        trace = self.ranks.net.trace
        for kind, src, dst, message in trace[self.seen :]:
            if kind == "send" and src == self.peer:
                self.board.outbound(dst, message, WorkRequest(D.WR_SEND_INLINE, 0, dst, 64))
            elif kind == "deliver" and dst == self.peer:
                self.board.inbound(src, message)
        self.seen = len(trace)
        return self.board


def test_scoreboard_accepts_random_legal_runs():
    failures = []
    for seed in range(150):
        rng = random.Random(seed)
        ranks = Ranks()
        feeds = [Feed(ranks, 0), Feed(ranks, 1)]
        ranks.net.data_hook = lambda engine, entry: [feed.data(engine, entry) for feed in feeds]
        ranks.net.rng = rng
        for index in range(5):
            tag = rng.randrange(2)
            ranks.send(0, f"S{index}", to=1, tag=tag, length=rng.choice([128, 3000]))
            ranks.receive(1, f"R{index}", source=0, tag=tag)
            ranks.send(1, f"T{index}", to=0, tag=tag, length=rng.choice([128, 3000]))
            ranks.receive(0, f"Q{index}", source=1, tag=tag, any_tag=rng.random() < 0.2)
            for _ in range(rng.randrange(8)):
                ranks.net.step("random")
        ranks.net.settle("random")
        if ranks.oracle.problems():
            continue
        for rank, feed in enumerate(feeds):
            board = feed.pump()
            engine = ranks.engines[rank]
            problems = board.errors if engine.recvs or engine.sends else board.finish()
            if problems:
                failures.append((seed, rank, problems[:3]))
            if board.expected_counters()[STALE] != ranks.engines[rank].counters[STALE]:
                failures.append((seed, rank, "stale count"))
    assert not failures, failures[:3]
    print("scoreboard finds nothing wrong in 150 legal runs in both directions")


def test_scoreboard_flags_ack_after_fin_ack():
    ranks = Ranks(rules=Rules(cancel_on_fin=False, ack_generation_check=False))
    feed = Feed(ranks, 0)
    ack_after_fin_ack_trace(ranks)
    assert any("after the FIN_ACK" in error for error in feed.pump().errors)
    clean = Ranks()
    feed = Feed(clean, 0)
    ack_after_fin_ack_trace(clean)
    assert feed.pump().errors == []
    print("scoreboard flags an ACK that leaves after the send's FIN_ACK")


def ack_after_fin_ack_trace(ranks):
    ranks.receive(1, "R1")
    ranks.send(0, "S1")
    ranks.emit(1, RCV_RDY, "R1")
    ranks.emit(0, SND_RDY, "S1")
    ranks.deliver(0, 1)
    ranks.deliver(1, 0)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    ranks.deliver(1, 0)
    ranks.emit(0, FIN_ACK, "S1")
    ranks.deliver(0, 1)
    ranks.receive(1, "R0")
    ranks.settle()


def test_scoreboard_flags_rcv_rdy_after_fin():
    ranks = Ranks(rules=Rules(cancel_rcv_rdy_on_start=False))
    feed = Feed(ranks, 1)
    ranks.send(0, "S0")
    ranks.receive(1, "R1", any_tag=True)
    ranks.emit(0, SND_RDY, "S0")
    ranks.deliver(0, 1)
    ranks.finish(1, "R1")
    ranks.emit(1, FIN, "R1")
    ranks.emit(1, RCV_RDY, "R1")
    assert any("after the FIN" in error for error in feed.pump().errors)
    print("scoreboard flags a RCV_RDY that leaves after the receive's FIN")


@pytest.mark.parametrize("check", ["none", "before"])
def test_scoreboard_flags_double_match(check):
    ranks = Ranks(rules=Rules(duplicate_check=check))
    feed = Feed(ranks, 1)
    ranks.net.data_hook = feed.data
    ranks.send(0, "S")
    ranks.receive(1, "W1", any_tag=True)
    ranks.receive(1, "W2")
    ranks.emit(0, SND_RDY, "S")
    ranks.emit(1, RCV_RDY, "W1")
    ranks.deliver(1, 0)
    ranks.emit(0, SND_RDY, "S")
    ranks.deliver(0, 1, 2)
    ranks.settle()
    errors = feed.pump().errors
    if check == "none":
        assert any("double match" in error for error in errors), errors
    else:
        assert errors == []
    print(f"duplicate check {check}: scoreboard errors {len(errors)}")


def test_scoreboard_flags_protocol_faults():
    comms = {0: Communicator(0, [10, 11])}
    board = EngineScoreboard(10, comms, incarnation=2)
    snd = Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, length=256, addr=0x1000)
    board.outbound(11, snd)
    assert board.errors == []

    # ACK without a request, FIN_ACK without a FIN, wrong incarnation, wrong peer
    board.outbound(11, Message(ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=1, rcv_gen=0x100, length=256, addr=0x1000))
    board.outbound(11, Message(FIN_ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=1, rcv_gen=0x100))
    board.outbound(11, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=8, snd_gen=0x305, length=256, addr=0x1000))
    board.outbound(10, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=9, snd_gen=0x205, length=256, addr=0x1000))
    assert len(board.errors) == 4, board.errors

    # A wildcard request answered by ACK, a specific one answered twice
    board.errors.clear()
    board.inbound(11, Message(RCV_RDY, wildcard=1, any_tag=1, comm=0, src_rank=0, dst_rank=1, rcv_slot=3, rcv_gen=0x111))
    board.outbound(11, Message(ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=3, rcv_gen=0x111, length=256, addr=0x1000))
    board.inbound(11, Message(RCV_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, rcv_slot=4, rcv_gen=0x111))
    board.outbound(11, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=6, snd_gen=0x200, length=64, addr=0x2000))
    board.outbound(11, Message(ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=4, rcv_gen=0x111, length=256, addr=0x1000))
    board.outbound(11, Message(ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=6, snd_gen=0x200, rcv_slot=4, rcv_gen=0x111, length=64, addr=0x2000))
    assert len(board.errors) == 2, board.errors

    # FIN releases the request; a stale FIN is counted and gets no FIN_ACK
    board.errors.clear()
    board.inbound(11, Message(FIN, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=4, rcv_gen=0x111))
    board.outbound(11, Message(FIN_ACK, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=4, rcv_gen=0x111))
    board.inbound(11, Message(FIN, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, rcv_slot=4, rcv_gen=0x111))
    assert board.errors == [] and board.stale == 1
    board.outbound(11, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x205, length=256, addr=0x1000))
    board.outbound(11, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=4, snd_slot=7, snd_gen=0x207, length=256, addr=0x1000))
    assert len(board.errors) == 2, board.errors
    print("scoreboard flags unrequested ACK and FIN_ACK, foreign incarnation, wrong peer, double answers, reuse")


def test_scoreboard_checks_reads_before_fin():
    comms = {0: Communicator(1, [10, 11])}
    board = EngineScoreboard(11, comms)
    board.inbound(10, Message(SND_RDY, comm=0, src_rank=0, dst_rank=1, tag=1, snd_slot=2, snd_gen=0x004, length=3000, addr=0x5000))
    board.read_request(WorkRequest(D.WR_RDMA_READ, 70, 10, 2048, 0x8000, 0x5000))
    board.read_request(WorkRequest(D.WR_RDMA_READ, 71, 10, 952, 0x8800, 0x5800))
    board.read_completed(70)
    board.outbound(10, Message(FIN, comm=0, src_rank=0, dst_rank=1, tag=1, snd_slot=2, snd_gen=0x004, rcv_slot=0, rcv_gen=0))
    assert any("before its read" in error for error in board.errors)
    board.read_request(WorkRequest(D.WR_RDMA_READ, 72, 10, 128, 0x9000, 0x7000))
    assert any("no announcement offered" in error for error in board.errors)
    print("scoreboard flags FIN before the last read completed and reads nobody offered")


# Emulated peer and fault plan


def test_peer_rank_serves_and_reads():
    comms_engine = {0: Communicator(0, [10, 11])}
    comms_peer = {0: Communicator(1, [10, 11])}
    engine_memory = SparseBytes()
    peer_memory = SparseBytes()
    engine_memory.write(0x4000, bytes(range(256)) * 12)
    peer_memory.write(0x9000, bytes(range(255, -1, -1)) * 4)
    engine = ProtocolEngine(10, comms_engine)
    engine.post_send(SendOp(0, 1, 7, 3072, 0x4000, name="S"))
    engine.post_receive(RecvOp(0, 1, 8, 1024, 0x6000, name="R"))
    peer = PeerRank(11, comms_peer, peer_memory, sends=[SendOp(0, 0, 8, 1024, 0x9000)], receives=[RecvOp(0, 0, 7, 4096, 0xA000)])
    for _ in range(20):
        for dst, message in peer.outgoing():
            engine.receive(11, message)
        while engine.owed:
            dst, message = engine.emit_next()
            peer.deliver(10, message)
        for slot, gen, remote_peer, remote, local, size in peer.reads():
            assert remote_peer == 10 and size <= 2048
            peer.read_returned(slot, gen, local, engine_memory.read(remote, size))
        for entry in engine.transfers():
            engine_memory.write(entry.op.addr, peer_memory.read(entry.source.addr, entry.source.length))
            engine.data_done(entry.slot)
    assert peer_memory.read(0xA000, 3072) == engine_memory.read(0x4000, 3072)
    assert engine_memory.read(0x6000, 1024) == peer_memory.read(0x9000, 1024)
    assert len(peer.completed()) == 2 and not peer.engine.sends and not peer.engine.recvs
    print("emulated peer answers, reads the engine's buffer in 2 KB pieces and completes both ways")


def test_fault_plan_drop_duplicate_delay():
    plan = FaultPlan().add("drop", lambda s, d, m: m.kind == RCV_RDY).add("duplicate", lambda s, d, m: m.kind == SND_RDY).add("delay", cycles=40)
    assert plan.message(1, 2, Message(RCV_RDY)) == []
    assert len(plan.message(1, 2, Message(SND_RDY))) == 2
    assert plan.message(1, 2, Message(FIN)) == [(40, Message(FIN))]
    assert plan.message(1, 2, Message(RCV_RDY)) == [(0, Message(RCV_RDY))]
    plan.add_completion("timeout", lambda wr: wr.tag == 70, cycles=5000).add_completion("fail", status=3, data=False)
    assert plan.completion(WorkRequest(2, 70, 1, 128)) == (5000, 0, True)
    assert plan.completion(WorkRequest(2, 71, 1, 128)) == (0, 3, False)
    assert plan.completion(WorkRequest(2, 72, 1, 128)) == (0, 0, True)
    print("fault plan applies each rule to its first matches only")


def test_duplicated_snd_rdy_through_the_network():
    ranks = Ranks()
    ranks.net.faults.add("duplicate", lambda s, d, m: m.kind == SND_RDY, count=3)
    ranks.send(0, "S0")
    ranks.send(0, "S1")
    ranks.receive(1, "R0")
    ranks.receive(1, "R1")
    ranks.receive(1, "R2")
    ranks.settle()
    assert report(ranks) == []
    assert ranks.completed(1) == {"R0", "R1"}
    ranks.check_data()
    print("duplicated SND_RDYs never start a third receive")


def test_slot_exhaustion_raises():
    engine = ProtocolEngine(10, {0: Communicator(0, [10, 11])}, send_slots=2)
    engine.post_send(SendOp(0, 1, 0, 128, 0))
    engine.post_send(SendOp(0, 1, 0, 128, 0))
    with pytest.raises(ProtocolError):
        engine.post_send(SendOp(0, 1, 0, 128, 0))


# Transport pieces that need no simulator


def test_credit_ledger():
    from mdo_transport import CreditLedger

    ledger = CreditLedger()
    assert ledger.load(300, 2)
    assert ledger.limits == {"control": 64, "bulk": 2}
    ledger.issue(WorkRequest(D.WR_RDMA_READ, 64, 1, 128))
    ledger.issue(WorkRequest(D.WR_RDMA_READ, 65, 1, 128))
    assert ledger.violations == []
    assert not ledger.load(8, 8), "credits loaded while requests are outstanding"
    ledger.issue(WorkRequest(D.WR_RDMA_WRITE, 66, 1, 128))
    ledger.issue(WorkRequest(D.WR_RDMA_READ, 64, 1, 128))
    ledger.issue(WorkRequest(D.WR_SEND_INLINE, 100, 1, 64))
    assert len(ledger.violations) == 4, ledger.violations
    print("credit ledger flags requests past the credits, reused tags and wrong pools")


def test_response_beats():
    from mdo_transport import response_beats

    data, beats = response_beats(bytes(range(200)), 200)
    assert beats == 2 and len(data) == 256 and data[:200] == bytes(range(200)) and data[200:] == bytes(56)
    assert response_beats(bytes(2048), 2048)[1] == 16
    print("responses are whole beats, padded past LENGTH")


def test_any_source_random_with_copy_cancel():
    """Three ranks with ANY_SOURCE receives settle once the stray copies are cancelled."""
    failures = []
    for seed in range(150):
        rng = random.Random(seed)
        ranks = Ranks(count=3)
        ranks.net.rng = rng
        plan = []
        for index in range(6):
            src = rng.randrange(3)
            dst = rng.choice([rank for rank in range(3) if rank != src])
            tag = rng.randrange(2)
            plan.append((ranks.send, src, f"S{index}", dict(to=dst, tag=tag, length=256)))
            plan.append((ranks.receive, dst, f"R{index}", dict(source=src, tag=tag, length=8192, any_source=rng.random() < 0.4)))
        rng.shuffle(plan)
        for action, rank, name, args in plan:
            for _ in range(rng.randrange(6)):
                ranks.net.step("random")
            action(rank, name, **args)
        ranks.net.settle("random")
        problems = ranks.oracle.problems()
        if problems:
            failures.append((seed, problems[:2]))
        else:
            ranks.check_data()
    assert not failures, failures[:3]
    print("150 random three-rank ANY_SOURCE runs settle with the copy cancel")
