"""Protocol model counterexamples through mdo_coe_top."""

from collections import Counter
from dataclasses import replace


from mdo_clock import ClockCycles
from mdo_defs import D
from mdo_env import top_test
from model.protocol import (
    ACK,
    FIN,
    FIN_ACK,
    RCV_CANCEL,
    RCV_RDY,
    SND_RDY,
    STALE,
    UNMATCHED,
    FaultPlan,
    Message,
    ProtocolEngine,
    RecvOp,
)
from protocol_bench import (BACKGROUND, ENGINE, INCARNATION, PEER_INCARNATION, PEER_RECV_BASE, RECV_BASE, SEND_BASE, ProtocolBench,
                            pattern)

OK = (D.ST_OK, 0)
HOST_ABORT = (D.ST_ABORTED, D.ERR_HOST_ABORT)
COUNT_MASK = (1 << D.GEN_COUNT_W) - 1


class Timeline:
    """Cycle of every control message, RDMA read and read completion at the transport ports."""

    def __init__(self, bench):
        self.bench = bench
        self.entries = []

    def _add(self, *entry):
        self.entries.append((self.bench.env.cycle, *entry))

    def outbound(self, peer, message, wr=None):
        self._add("out", peer, message)

    def inbound(self, peer, message):
        # Keep the control credits in use, which show whether the engine could send then
        self._add("in", peer, message, self.bench.transport.ledger.in_use("control"))

    def read_request(self, wr):
        self._add("read", wr.peer, wr)

    def read_completed(self, tag, status=0):
        self._add("read_done", tag, status)

    def messages(self, direction, kind, since=0):
        return [entry for entry in self.entries[since:] if entry[1] == direction and entry[3].kind == kind]

    def reads(self, since=0):
        return [entry for entry in self.entries[since:] if entry[1] == "read"]


class RaceBench(ProtocolBench):
    """ProtocolBench with a timeline of the transport ports and a few shortcuts."""

    async def start(self):
        await super().start()
        self.timeline = Timeline(self)
        self.transport.watch(self.timeline)

    async def send_handle(self, tag, length, offset, seed):
        vertex, send, data = self.engine_send(tag, length, offset, seed)
        return await self.load([vertex], [send]), data

    async def recv_handle(self, tag, length, offset, **flags):
        return await self.load([self.engine_recv(tag, length, offset, **flags)], [])

    def peer_any_tag(self, name, length, offset=0, rank=1):
        """ANY_TAG receive from rank 0 at a peer."""
        self.ranks[rank].memory.write(PEER_RECV_BASE + offset, bytes([BACKGROUND]) * (length + 256))
        op = RecvOp(0, 0, 0, length, PEER_RECV_BASE + offset, any_tag=True, name=name)
        self.post(op, rank)
        return op

    def owes(self, kind, name, rank=1):
        engine = self.ranks[rank].engine
        side, slot = engine.by_name[name]
        return engine.owes(side, slot, kind)

    def peer_slot(self, name, rank=1):
        return self.ranks[rank].engine.slot_of(name)

    def peer_abort(self, name, rank=1):
        """Abort a peer operation, which then never completes."""
        engine = self.ranks[rank].engine
        side, slot = engine.by_name[name]
        if side == "s":
            engine.abort_send(slot)
        else:
            engine.abort_receive(slot)
        self.peer_names.remove((rank, name))

    def peer_seen(self, kind, name, rank=1):
        """Peer events of `kind` that name operation `name`."""
        return [event for event in self.peer_events(kind, rank) if event[1] == name]

    async def unmatched(self):
        return await self.counter(D.CNT_UNMATCHED_DROPS)

    async def expect_counter(self, index, want, what):
        seen = await self.counter(index)
        self.env.soft(seen == want, f"counter {index} is {seen} {what}, expected {want}")

    def outgoing_since(self, since):
        return [str(entry[3]) for entry in self.timeline.entries[since:] if entry[1] == "out"]

    async def finish(self, stale=None):
        # Log the port trace for failure reports
        for cycle, direction, who, what, *_ in self.timeline.entries:
            if direction in ("in", "out"):
                self.log.info("%s: cycle %d %s peer %d %s", self.name, cycle, direction, who, what)
            elif direction == "read":
                self.log.info("%s: cycle %d RDMA_READ tag %d peer %d %#x+%d", self.name, cycle, what.tag, who, what.remote_addr, what.length)
        await super().finish(stale)


# Wildcard receive posted while its send is announced (CANCEL_ON_FIN, the SND_RDY case)


@top_test(cycles=200_000)
async def wildcard_posted_while_announced(dut):
    """SND_RDY(S) starts wildcard W at the peer while W's RCV_RDY makes the engine owe a second SND_RDY(S).

    The engine holds its only control credit, so the re-announcement is still
    owed when FIN(S) arrives and must be cancelled. A later receive R2 of the
    same envelope is then taken by another send, never by S.
    """
    faults = FaultPlan()
    faults.add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=1, cycles=3000)
    faults.add("delay", lambda src, dst, m: src == ENGINE and m.kind == SND_RDY, count=1, cycles=600)
    bench = RaceBench(dut, "wildcard_posted_while_announced", ctl_credits=1, faults=faults)
    await bench.start()
    first, data = await bench.send_handle(20, 1024, 0, "announced-one")
    second, data_two = await bench.send_handle(20, 700, 0x1000, "announced-two")

    # Post W at the peer while SND_RDY(S) is held in the fabric
    bench.hold(True)
    bench.peer_any_tag("W", 2048)
    cookie = await bench.start_run(first)
    await bench.wait_for(lambda: bench.outbound(SND_RDY), "SND_RDY(S) sent")
    bench.emit(RCV_RDY, "W")
    await bench.wait_for(lambda: bench.inbound(RCV_RDY), "RCV_RDY(W) at the engine")

    # Start W by SND_RDY(S) and return FIN while the credit is still out
    await bench.wait_for(lambda: bench.owes(FIN, "W"), "W read the data of S")
    bench.emit(FIN, "W")
    await bench.wait_for(lambda: bench.inbound(FIN), "FIN(S) at the engine")
    (fin,) = bench.timeline.messages("in", FIN)
    bench.env.soft(fin[4] == 1, f"{fin[4]} control credits in use when FIN arrived, so the re-announcement was not owed")
    bench.env.soft(len(bench.outbound(SND_RDY)) == 1, "SND_RDY(S) re-announced before FIN arrived, so the case does not hold")
    bench.hold(False)
    await bench.wait_runs({cookie: OK})
    await bench.wait_for(lambda: "W" in bench.peer_completed(), "W completion")

    # Give a late SND_RDY(S) a receive to start
    bench.peer_recv("R2", tag=20, length=2048, offset=0x4000)
    await ClockCycles(bench.clock, 2000)
    sent = [str(message) for message in bench.outbound(SND_RDY)]
    bench.env.soft(len(sent) == 1, f"the engine sent {sent}, expected the first SND_RDY(S) only")
    bench.env.soft(len(bench.peer_events("start")) == 1, f"peer starts {bench.peer_events('start')}, expected W only")

    # Serve R2 with S2
    await bench.run_ok(second)
    await bench.settle()
    bench.expect_peer_recv(0, 2048, data)
    bench.expect_peer_recv(0x4000, 2048, data_two)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after RCV_RDY(R2) found no send")
    await bench.finish()


# RCV_RDY leaves after FIN (CANCEL_RCV_RDY_ON_START)


@top_test(cycles=300_000)
async def rcv_rdy_after_fin_cancelled(dut):
    """Wildcard R1 is started by SND_RDY(S0) while its RCV_RDY waits for control credit.

    When the credit comes back, FIN(R1) must leave and RCV_RDY(R1) must not,
    because the peer's unmatched S1 would answer it and stay matched to a
    receive that is gone. S1 then serves the next wildcard receive R2.
    """
    faults = FaultPlan().add_completion("delay", lambda wr: wr.opcode == D.WR_SEND_INLINE, count=1, cycles=6000)
    bench = RaceBench(dut, "rcv_rdy_after_fin_cancelled", ctl_credits=1, faults=faults)
    await bench.start()
    send_handle, send_data = await bench.send_handle(95, 1024, 0, "after-fin-send")
    first = await bench.recv_handle(0, 2048, 0, any_tag=True)
    second = await bench.recv_handle(0, 2048, 0x4000, any_tag=True)
    bench.hold(True)

    # Take the only control credit with SND_RDY(E), whose completion is held
    send_cookie = await bench.start_run(send_handle)
    await bench.wait_for(lambda: bench.outbound(SND_RDY), "SND_RDY(E) sent")

    # Post R1, whose RCV_RDY now waits for the credit
    cookie = await bench.start_run(first)
    await ClockCycles(bench.clock, 1000)
    bench.env.soft(len(bench.outgoing_since(0)) == 1, f"engine sent {bench.outgoing_since(0)} before the credit came back")

    # Start R1 by SND_RDY(S0) and leave S1 unmatched at the peer
    _, data_zero = bench.peer_send("S0", tag=3, length=1500, data_seed="after-fin-zero")
    _, data_one = bench.peer_send("S1", tag=4, length=1200, data_seed="after-fin-one", offset=0x1000)
    bench.emit(SND_RDY, "S0")
    await bench.wait_for(lambda: bench.board.reads, "RDMA read of R1")
    bench.env.soft(len(bench.outgoing_since(0)) == 1, f"R1 started after the credit came back (engine sent {bench.outgoing_since(0)})")

    # Let the credit return with FIN(R1) owed
    await bench.wait_for(lambda: bench.outbound(FIN), "FIN(R1) sent", limit=20_000)
    await bench.wait_for(lambda: bench.peer_seen("send_complete", "S0"), "FIN at the peer")
    await ClockCycles(bench.clock, 600)
    late = [str(message) for message in bench.outbound(RCV_RDY)]
    bench.env.soft(not late, f"the engine sent {late} for a receive that had started")
    bench.env.soft(not bench.peer_seen("answer", "S1"), "S1 answered a RCV_RDY of R1")

    # Complete R1 and drop SND_RDY(S1)
    bench.hold(False)
    await bench.wait_runs({cookie: OK})
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "SND_RDY(S1) at the engine")
    await ClockCycles(bench.clock, 200)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after SND_RDY(S1) with nothing posted")

    # Serve R2 with S1 and a peer receive with E
    cookies = {await bench.start_run(second): OK}
    bench.peer_recv("RE", tag=95, length=1024, offset=0x4000)
    cookies[send_cookie] = OK
    await bench.wait_runs(cookies, limit=100_000)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, data_zero)
    bench.expect_engine_recv(0x4000, 2048, data_one)
    bench.expect_peer_recv(0x4000, 1024, send_data)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "at the end")
    await bench.finish()


# Sender-side missed match (REANSWER_ON_FIN)


@top_test(cycles=300_000)
async def sender_missed_match_reanswered(dut):
    """S0 starts R1 by SND_RDY, answers R0 with an ACK that the peer drops as a duplicate, then gets FIN(S0, R1).

    The FIN must make the engine answer the request of R0 again, with S1,
    whose own SND_RDY was dropped by the peer before R0 was posted.
    """
    bench = RaceBench(dut, "sender_missed_match_reanswered")
    await bench.start()
    first, data_zero = await bench.send_handle(12, 1500, 0, "missed-zero")
    second, data_one = await bench.send_handle(12, 900, 0x1000, "missed-one")
    bench.hold(True)

    # Drop RCV_RDY(R1) at the engine, which has no send yet
    bench.peer_recv("R1", tag=12, length=2048)
    bench.emit(RCV_RDY, "R1")
    await bench.wait_for(lambda: bench.inbound(RCV_RDY), "RCV_RDY(R1) at the engine")
    await ClockCycles(bench.clock, 300)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after RCV_RDY(R1) with no send")

    # Post S0 and S1, start R1 by SND_RDY(S0) and drop SND_RDY(S1) at the peer
    cookies = {await bench.start_run(first): OK}
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 1, "SND_RDY(S0) sent")
    cookies[await bench.start_run(second)] = OK
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 2, "SND_RDY(S1) sent")
    await bench.wait_for(lambda: bench.peer_seen("start", "R1") and bench.rank.engine.counters[UNMATCHED] == 1, "R1 started, SND_RDY(S1) dropped")
    zero, one = bench.outbound(SND_RDY)

    # Answer R0 with ACK(S0), a duplicate at the peer
    bench.peer_recv("R0", tag=12, length=2048, offset=0x4000)
    bench.emit(RCV_RDY, "R0")
    await bench.wait_for(lambda: bench.outbound(ACK), "ACK for R0")
    (ack,) = bench.outbound(ACK)
    bench.env.soft(ack.send_key == zero.send_key, f"{ack} does not name S0, the earliest unmatched send")
    await bench.wait_for(lambda: bench.peer_events("drop_duplicate"), "ACK(S0) dropped at the peer")

    # Return FIN(S0, R1), which must hand the request of R0 to S1
    await bench.wait_for(lambda: bench.owes(FIN, "R1"), "R1 read the data of S0")
    bench.emit(FIN, "R1")
    bench.hold(False)
    await bench.wait_runs(cookies, limit=50_000)
    await bench.settle()
    acks = bench.outbound(ACK)
    bench.env.soft(
        [m.send_key for m in acks] == [zero.send_key, one.send_key] and len({m.recv_key for m in acks}) == 1,
        f"ACKs {[str(m) for m in acks]}, expected S0 then S1 for R0",
    )
    bench.expect_peer_recv(0, 2048, data_zero)
    bench.expect_peer_recv(0x4000, 2048, data_one)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "at the end")
    await bench.finish()


# Wildcard answer taken by another receive (RESTART_ON_FIN)


@top_test(cycles=300_000)
async def wildcard_answer_restarted_on_fin(dut):
    """S1 answers wildcard R0, but SND_RDY(S0) reaches the peer first and starts R0.

    FIN(S0, R0) must restart S1, which is matched to R0, so that the later
    receive R2 with S1's tag takes it.
    """
    faults = FaultPlan().add("delay", lambda src, dst, m: src == ENGINE and m.kind == SND_RDY and m.tag == 0, count=1, cycles=1500)
    bench = RaceBench(dut, "wildcard_answer_restarted_on_fin", faults=faults)
    await bench.start()
    late, data_one = await bench.send_handle(1, 1100, 0, "restart-one")
    early, data_zero = await bench.send_handle(0, 1300, 0x1000, "restart-zero")

    # Announce S1 and drop it at the peer
    cookies = {await bench.start_run(late): OK}
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 1, "SND_RDY(S1) dropped at the peer")

    # Announce S0 slowly and answer R0 with S1 behind it
    bench.hold(True)
    bench.peer_any_tag("R0", 2048)
    cookies[await bench.start_run(early)] = OK
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 2, "SND_RDY(S0) sent")
    bench.emit(RCV_RDY, "R0")
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 3, "SND_RDY(S1) answering R0")
    one, zero, answer = bench.outbound(SND_RDY)
    bench.env.soft(answer.send_key == one.send_key, f"{answer} does not answer R0 with S1, the earliest unmatched send")
    bench.env.soft(not bench.peer_events("start"), "SND_RDY(S0) reached the peer before the answer left, so the case does not hold")

    # Start R0 by SND_RDY(S0), drop the answer and return FIN(S0, R0)
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 2, "SND_RDY(S1) dropped at the peer")
    await bench.wait_for(lambda: bench.owes(FIN, "R0"), "R0 read the data of S0")
    bench.emit(FIN, "R0")
    bench.hold(False)
    await bench.wait_for(lambda: len(bench.outbound(SND_RDY)) == 4, "SND_RDY(S1) after its restart")
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 3, "restarted SND_RDY(S1) dropped at the peer")

    # Serve R2, which has the tag of S1
    bench.peer_recv("R2", tag=1, length=2048, offset=0x4000)
    await bench.wait_runs(cookies, limit=50_000)
    await bench.settle()
    keys = [m.send_key for m in bench.outbound(SND_RDY)]
    bench.env.soft(keys == [one.send_key, zero.send_key, one.send_key, one.send_key], f"SND_RDY order {keys}")
    bench.env.soft(len(bench.outbound(ACK)) == 1, f"ACKs {[str(m) for m in bench.outbound(ACK)]}, expected one for R2")
    bench.expect_peer_recv(0, 2048, data_zero)
    bench.expect_peer_recv(0x4000, 2048, data_one)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 0, "at the end")
    await bench.finish()


# Posted receive aborted after its RCV_RDY left (CANCEL_POSTED_ON_ABORT)


@top_test(cycles=300_000)
async def posted_receive_aborted_after_rcv_rdy(dut):
    """Wildcard R1 is aborted while its RCV_RDY is in flight; S0 answers it and its SND_RDY is dropped.

    The abort must send RCV_CANCEL, which restarts S0 at the peer, so the
    receive of the rerun takes S0.
    """
    faults = FaultPlan()
    faults.add("delay", lambda src, dst, m: src == ENGINE and m.kind == RCV_RDY, count=1, cycles=3000)
    faults.add("delay", lambda src, dst, m: src == ENGINE and m.kind == RCV_CANCEL, count=1, cycles=5000)
    bench = RaceBench(dut, "posted_receive_aborted_after_rcv_rdy", faults=faults, aborts=True)
    await bench.start()
    handle = await bench.recv_handle(0, 2048, 0, any_tag=True)
    bench.hold(True)

    # Post R1 and abort it after its RCV_RDY left
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.outbound(RCV_RDY), "RCV_RDY(R1) sent")
    stop = await bench.start_abort(handle)
    await bench.wait_runs({cookie: HOST_ABORT, stop: OK}, aborts=(stop,))
    cancels = [(e[2], e[3]) for e in bench.timeline.messages("out", RCV_CANCEL)]
    (rcv_rdy,) = bench.outbound(RCV_RDY)
    bench.env.soft(
        len(cancels) == 1 and cancels[0][0] == ENGINE + 1 and cancels[0][1].recv_key == rcv_rdy.recv_key,
        f"RCV_CANCEL sent {[(p, str(m)) for p, m in cancels]}, expected one for {rcv_rdy}",
    )
    bench.env.soft(not bench.peer_events("drop_unmatched"), "RCV_RDY(R1) reached the peer before the abort ended, so the case does not hold")

    # Answer the RCV_RDY with S0 and drop its SND_RDY at the engine
    _, data = bench.peer_send("S0", tag=6, length=1400, data_seed="posted-abort")
    await bench.wait_for(lambda: bench.peer_seen("answer", "S0"), "S0 answers RCV_RDY(R1)")
    bench.emit(SND_RDY, "S0")
    await bench.wait_for(lambda: bench.inbound(SND_RDY), "SND_RDY(S0) at the engine")
    bench.env.soft(not bench.peer_events("restart"), "RCV_CANCEL reached the peer before SND_RDY(S0) left, so the case does not hold")

    # Restart S0 by RCV_CANCEL and drop its SND_RDY again
    await bench.wait_for(lambda: bench.peer_events("restart"), "S0 restarted by RCV_CANCEL", limit=20_000)
    bench.hold(False)
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "restarted SND_RDY(S0) at the engine")
    await ClockCycles(bench.clock, 200)
    bench.env.soft(not bench.board.reads, "the aborted receive started a transfer")
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 2, "after two SND_RDY(S0) with nothing posted")

    # Serve the rerun with S0
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, data)
    await bench.expect_counter(D.CNT_ABORTS, 1, "after one abort")
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 2, "at the end")
    await bench.finish(stale=0)


# Abort while the peer slot is already freed (FREE_WITHOUT_FIN_ACK)


@top_test(cycles=300_000)
async def receive_timeout_after_peer_send_freed(dut):
    """S0 starts the engine's R1 and is then aborted and freed at the peer, so FIN(R1) is dropped there.

    R1 never gets FIN_ACK. The run timeout must abort its schedule, and the
    abort must free R1 without waiting for FIN_ACK.
    """
    bench = RaceBench(dut, "receive_timeout_after_peer_send_freed", aborts=True)
    await bench.start()
    await bench.env.write_reg(D.REG_RUN_TIMEOUT, 8000)
    handle = await bench.recv_handle(61, 2048, 0)
    bench.hold(True)

    # Answer R1 with S0 and start it by SND_RDY(S0)
    bench.peer_send("S0", tag=61, length=1500, data_seed="freed-peer")
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.peer_seen("answer", "S0"), "S0 answers RCV_RDY(R1)")
    bench.emit(SND_RDY, "S0")
    await bench.wait_for(lambda: bench.board.reads, "RDMA read of R1")

    # Abort and free S0 at the peer
    bench.peer_abort("S0")
    await bench.wait_for(lambda: bench.outbound(FIN), "FIN(R1) sent")
    await bench.wait_for(lambda: bench.peer_events("drop_stale"), "FIN(R1) dropped at the peer")

    # Wait for the run timeout, since no FIN_ACK comes
    await bench.wait_runs({cookie: (D.ST_ABORTED, D.ERR_RUN_TIMEOUT)}, limit=30_000)
    bench.env.soft(len(bench.outbound(FIN)) == 1, f"{len(bench.outbound(FIN))} FINs sent, expected 1")
    bench.env.soft(not bench.outbound(RCV_CANCEL), "RCV_CANCEL sent for a started specific receive")
    await bench.expect_counter(D.CNT_ABORTS, 1, "after the run timeout")
    bench.env.soft(bench.rank.engine.counters[STALE] == 1, f"peer stale count {bench.rank.engine.counters[STALE]}, expected 1 (the FIN of R1)")

    # Rerun with a new send
    await bench.env.write_reg(D.REG_RUN_TIMEOUT, 0)
    bench.hold(False)
    _, data = bench.peer_send("S1", tag=61, length=1800, data_seed="freed-again", offset=0x1000)
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "SND_RDY(S1) at the engine")
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_engine_recv(0, 2048, data)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after SND_RDY(S1) with nothing posted")
    await bench.finish(stale=0)


@top_test(cycles=300_000)
async def send_aborted_before_peer_fin(dut):
    """The engine's S0 starts R1 at the peer and is aborted before FIN(S0, R1) comes back.

    The abort must free S0 without waiting for FIN. The late FIN names a free
    slot, so it is dropped, counted as stale and gets no FIN_ACK.
    """
    bench = RaceBench(dut, "send_aborted_before_peer_fin", aborts=True)
    await bench.start()
    handle, data = await bench.send_handle(62, 1024, 0, "aborted-send")
    bench.hold(True)

    # Start R1 by SND_RDY(S0) and hold its FIN
    bench.peer_recv("R1", tag=62, length=2048)
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.owes(FIN, "R1"), "R1 read the data of S0")

    # Abort S0, which owes nothing
    stop = await bench.start_abort(handle)
    await bench.wait_runs({cookie: HOST_ABORT, stop: OK}, aborts=(stop,))

    # Return the late FIN
    bench.emit(FIN, "R1")
    await bench.wait_for(lambda: bench.inbound(FIN), "FIN(S0, R1) at the engine")
    await ClockCycles(bench.clock, 1000)
    bench.env.soft(not bench.outbound(FIN_ACK), f"the engine sent {[str(m) for m in bench.outbound(FIN_ACK)]} for a freed send")
    await bench.expect_counter(D.CNT_STALE_DROPS, 1, "after a FIN for a freed send")

    # Time out R1 at the peer
    bench.peer_abort("R1")
    bench.env.soft("R1" not in bench.peer_completed(), "R1 completed without FIN_ACK")

    # Rerun S0 for a new receive
    bench.hold(False)
    bench.peer_recv("R2", tag=62, length=2048, offset=0x4000)
    await bench.wait_for(lambda: bench.inbound(RCV_RDY), "RCV_RDY(R2) at the engine")
    await bench.run_ok(handle)
    await bench.settle()
    bench.expect_peer_recv(0x4000, 2048, data)
    await bench.expect_counter(D.CNT_ABORTS, 1, "after one abort")
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after RCV_RDY(R2) with no send")
    await bench.finish(stale=1)


# FIN_ACK at a free receive slot after abort wraps its generation


@top_test(cycles=1_000_000)
async def fin_ack_after_generation_wrap(dut):
    """R0 sends FIN and is aborted; its slot is posted and aborted until its next generation is R0's again.

    FIN_ACK(S1, R0) then arrives at the free slot with a matching
    generation. It must be dropped and counted as stale, and the slot must
    still serve the next receive. The specification leaves the order of slot
    allocation free. The wrap is reached only if the freed slot serves the
    next post, as it does in this engine, so the test fails when a round
    takes another slot rather than run 4,096 times longer.
    """
    bench = RaceBench(dut, "fin_ack_after_generation_wrap", busy=0, peer_busy=0, aborts=True)
    await bench.start()
    handle = await bench.recv_handle(63, 1024, 0)
    bench.hold(True)

    # Start and finish R0 by S1 and hold FIN_ACK
    _, data_one = bench.peer_send("S1", tag=63, length=1000, data_seed="wrap-one")
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.peer_seen("answer", "S1"), "S1 answers RCV_RDY(R0)")
    bench.emit(SND_RDY, "S1")
    await bench.wait_for(lambda: bench.peer_seen("send_complete", "S1"), "FIN(S1, R0) at the peer")
    (fin,) = bench.outbound(FIN)
    slot, gen = fin.recv_key

    # Abort R0, which needs no FIN_ACK
    stop = await bench.start_abort(handle)
    await bench.wait_runs({cookie: HOST_ABORT, stop: OK}, aborts=(stop,))

    # Post and abort the receive until the slot's next generation is R0's
    rounds = 0
    while True:
        sent = len(bench.outbound(RCV_RDY))
        cookie = await bench.start_run(handle)
        await bench.wait_for(lambda: len(bench.outbound(RCV_RDY)) > sent, "RCV_RDY of the next use")
        use = bench.outbound(RCV_RDY)[-1]
        stop = await bench.start_abort(handle)
        await bench.wait_runs({cookie: HOST_ABORT, stop: OK}, aborts=(stop,))
        rounds += 1
        if use.rcv_slot != slot:
            bench.env.soft(False, f"round {rounds} posted slot {use.rcv_slot}, not slot {slot} of R0; the wrap cannot be reached")
            break
        if rounds % 32 == 0:
            bench.log.info("fin_ack_after_generation_wrap: %d rounds, slot %d at %#x", rounds, slot, use.rcv_gen)
        if (use.rcv_gen + 1) & COUNT_MASK == gen & COUNT_MASK:
            break
        if rounds > COUNT_MASK + 1:
            bench.env.soft(False, f"generation of slot {slot} did not come round to {gen:#x} in {rounds} rounds")
            break
    bench.log.info("fin_ack_after_generation_wrap: slot %d freed %d times after R0 at %#x", slot, rounds + 1, gen)

    # Return FIN_ACK(S1, R0) to the free slot
    await bench.expect_counter(D.CNT_STALE_DROPS, 0, "before FIN_ACK")
    bench.emit(FIN_ACK, "S1")
    await bench.wait_for(lambda: bench.inbound(FIN_ACK), "FIN_ACK at the engine")
    await ClockCycles(bench.clock, 300)
    await bench.expect_counter(D.CNT_STALE_DROPS, 1, "after FIN_ACK at the free slot")

    # Reuse the slot at the generation of R0, which the abort freed without a message
    bench.board.recv_uses.pop((slot, gen), None)
    bench.env.write_host(RECV_BASE, bytes([BACKGROUND]) * 1280)
    bench.hold(False)
    _, data_two = bench.peer_send("S2", tag=63, length=900, data_seed="wrap-two", offset=0x1000)
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "SND_RDY(S2) at the engine")
    await bench.run_ok(handle)
    await bench.settle()
    last = bench.outbound(RCV_RDY)[-1]
    bench.log.info("fin_ack_after_generation_wrap: receive after the wrap at %d.%#x", last.rcv_slot, last.rcv_gen)
    bench.env.soft(data_one != data_two, "the two sends carry the same data")
    bench.expect_engine_recv(0, 1024, data_two)
    await bench.expect_counter(D.CNT_ABORTS, rounds + 1, f"after {rounds + 1} aborts")
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 1, "after SND_RDY(S2) with nothing posted")
    await bench.finish(stale=1)


# ANY_SOURCE copy answered by a second rank (CANCEL_COPIES_ON_START)


@top_test(cycles=300_000)
async def any_source_copy_answered_by_second_rank(dut):
    """SND_RDY(S1) of rank 1 starts ANY_SOURCE W while rank 2's S0 holds W's copy.

    The answer SND_RDY(S0) arrives after W has completed and is dropped. The
    RCV_CANCEL that W's start owes rank 2 must restart S0, so the next
    ANY_SOURCE receive takes it.
    """
    faults = FaultPlan().add("delay", lambda src, dst, m: src == ENGINE and m.kind == RCV_CANCEL, count=1, cycles=3000)
    bench = RaceBench(dut, "any_source_copy_answered_by_second_rank", faults=faults, peers=2)
    await bench.start()
    first = await bench.recv_handle(9, 2048, 0, any_source=True)
    second = await bench.recv_handle(9, 2048, 0x4000, any_source=True)
    bench.hold(True)
    _, data_one = bench.peer_send("S1", tag=9, length=1100, data_seed="copy-one", rank=1)
    _, data_zero = bench.peer_send("S0", tag=9, length=1300, data_seed="copy-zero", rank=2)

    # Answer both copies of W
    cookie = await bench.start_run(first)
    await bench.wait_for(lambda: bench.peer_seen("answer", "S1", 1) and bench.peer_seen("answer", "S0", 2), "both copies answered")

    # Start and complete W by SND_RDY(S1)
    bench.emit(SND_RDY, "S1", rank=1)
    await bench.wait_for(lambda: bench.owes(FIN_ACK, "S1", 1), "FIN(S1, W) at rank 1")
    bench.endpoints[1].hold = False
    await bench.wait_runs({cookie: OK})

    # Drop the answer SND_RDY(S0) at the engine
    bench.emit(SND_RDY, "S0", rank=2)
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 2, "SND_RDY(S0) at the engine")
    bench.env.soft(not bench.peer_events("restart", 2), "RCV_CANCEL reached rank 2 before SND_RDY(S0) left, so the case does not hold")

    # Restart S0 by RCV_CANCEL
    await bench.wait_for(lambda: bench.peer_events("restart", 2), "S0 restarted at rank 2")
    bench.endpoints[2].hold = False
    await bench.wait_for(lambda: len(bench.inbound(SND_RDY)) == 3, "restarted SND_RDY(S0) at the engine")
    await ClockCycles(bench.clock, 200)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, 2, "after two SND_RDY(S0) with nothing posted")

    # Serve the second ANY_SOURCE receive with S0
    await bench.run_ok(second)
    await bench.settle()
    cancels = [(e[2], e[3].recv_key) for e in bench.timeline.messages("out", RCV_CANCEL)]
    keys = [m.recv_key for m in bench.outbound(RCV_RDY)]
    want = [(ENGINE + 2, keys[0]), (ENGINE + 1, keys[-1])]
    bench.env.soft(cancels == want, f"RCV_CANCEL {cancels}, expected {want}")
    bench.expect_engine_recv(0, 2048, data_one)
    bench.expect_engine_recv(0x4000, 2048, data_zero)
    await bench.finish()


# Duplicate SND_RDY within and after the matcher latency


# A second frame emitted two cycles behind the first is taken on the next cycle, so gap 2 is left out
DUPLICATE_GAPS = [1] + list(range(3, 13)) + [None]


@top_test(cycles=400_000)
async def duplicate_snd_rdy_gap_sweep(dut):
    """SND_RDY(S) and the peer's answer to wildcard W1, a second SND_RDY(S), reach the engine on consecutive cycles, 3 to 12 cycles apart and after W1 starts.

    W1 (ANY_TAG) and W2 (specific) both accept S, and W1 was posted first.
    The first SND_RDY starts W1. The second is a duplicate and must be
    dropped before the matcher is asked, without a count, so W2 stays
    posted for the next send.
    """
    bench = RaceBench(dut, "duplicate_snd_rdy_gap_sweep", busy=0, peer_busy=0)
    await bench.start()
    bench.fabric.latency = (1, 1)
    wild = await bench.recv_handle(0, 2048, 0, any_tag=True)
    specific = await bench.recv_handle(30, 2048, 0x4000)

    rows = []
    for index, gap in enumerate(DUPLICATE_GAPS):
        first, second = f"S{index}", f"T{index}"
        bench.hold(True)
        bench.env.write_host(RECV_BASE, bytes([BACKGROUND]) * 2048)
        bench.env.write_host(RECV_BASE + 0x4000, bytes([BACKGROUND]) * 2048)
        dropped = await bench.unmatched()
        mark = len(bench.timeline.entries)

        # Send SND_RDY(S) slowly, then post W1 and W2 behind it
        _, data = bench.peer_send(first, tag=30, length=1000 + 40 * index, data_seed=f"dup-{index}", offset=(index % 4) * 0x1000)
        bench.faults.add("delay", lambda src, dst, m: src == ENGINE + 1 and m.kind == SND_RDY, count=1, cycles=1500)
        due = bench.fabric.cycle + 1501
        bench.emit(SND_RDY, first)
        cookies = {await bench.start_run(wild): OK}
        await bench.wait_for(lambda: len(bench.timeline.messages("out", RCV_RDY, mark)) == 1, "RCV_RDY(W1)")
        cookies[await bench.start_run(specific)] = OK
        await bench.wait_for(lambda: bench.peer_seen("answer", first), "S answers W1")
        bench.env.soft(bench.fabric.cycle < due - 20, f"gap {gap}: W1 answered too late for the first SND_RDY")

        # Send the answer the given number of cycles behind, or after W1's first read
        if gap is None:
            await bench.wait_for(lambda: bench.timeline.reads(mark), "first read of W1")
        else:
            while bench.fabric.cycle < due + gap - 1:
                await ClockCycles(bench.clock, 1)
        bench.emit(SND_RDY, first)
        await bench.wait_for(lambda: bench.timeline.reads(mark), "first read of W1")
        _, data_two = bench.peer_send(second, tag=30, length=700 + 40 * index, data_seed=f"dup-two-{index}", offset=0x8000)
        bench.hold(False)
        await bench.wait_runs(cookies)
        await bench.settle()

        # Check that W1 took S, W2 took T and the duplicate went uncounted
        bench.expect_engine_recv(0, 2048, data)
        bench.expect_engine_recv(0x4000, 2048, data_two)
        bench.check_data()
        arrivals = [e[0] for e in bench.timeline.messages("in", SND_RDY, mark) if e[2] == ENGINE + 1 and e[3].snd_slot == bench.peer_slot(first)]
        reads = bench.timeline.reads(mark)
        seen = arrivals[1] - arrivals[0] if len(arrivals) == 2 else None
        started = reads[0][0] - arrivals[1] if len(arrivals) == 2 else None
        rows.append((gap, seen, started))
        bench.env.soft(len(arrivals) == 2, f"gap {gap}: {len(arrivals)} SND_RDY(S) at the engine, expected 2")
        bench.env.soft(len(reads) == 2, f"gap {gap}: {len(reads)} RDMA reads for two sends")
        await bench.expect_counter(D.CNT_UNMATCHED_DROPS, dropped, f"after gap {gap}")

    for gap, seen, started in rows:
        bench.log.info("duplicate_snd_rdy_gap_sweep: %s, accepted %s cycles apart, first read %s cycles after the duplicate", "after the start" if gap is None else f"gap {gap}", seen, started)
    await bench.finish()


# A peer's announcement and the local post in the same cycle


async def _calibrate(bench, handle, kind, peer_op, peer_kind):
    """Cycles from RUN to the engine's announcement, and from emit to acceptance at s_axis_ctl."""
    start = bench.env.cycle
    cookie = await bench.start_run(handle)
    await bench.wait_for(lambda: bench.timeline.messages("out", kind), "announcement of the calibration run")
    lead = bench.timeline.messages("out", kind)[-1][0] - start
    bench.post(peer_op)
    emitted = bench.env.cycle
    bench.emit(peer_kind, peer_op.name)
    await bench.wait_for(lambda: bench.timeline.messages("in", peer_kind), "calibration message at the engine")
    flight = bench.timeline.messages("in", peer_kind)[-1][0] - emitted
    bench.hold(False)
    await bench.wait_runs({cookie: OK})
    await bench.settle()
    bench.log.info("%s: announcement %d cycles after RUN, peer message accepted %d cycles after emit", bench.name, lead, flight)
    return lead, flight


async def _aim(bench, start, lead, offset, flight):
    """Wait until a message emitted now is accepted `offset` cycles after the predicted announcement."""
    wait = start + lead + offset - flight - bench.env.cycle
    if wait < 0:
        raise AssertionError(f"{bench.name}: offset {offset} is {-wait} cycles too early to reach")
    if wait:
        await ClockCycles(bench.clock, wait)


def _report(bench, rows):
    for offset, seen, path in rows:
        bench.log.info("%s: offset %+d, seen %s, %s", bench.name, offset, "none" if seen is None else f"{seen:+d}", path)
    paths = sorted({path for _, _, path in rows})
    bench.log.info("%s: %d offsets, outcomes %s", bench.name, len(rows), paths)


SWEEP = range(-40, 9)


async def _receive_sweep(dut, name, any_tag):
    bench = RaceBench(dut, name, busy=0, peer_busy=0)
    await bench.start()
    bench.fabric.latency = (1, 1)
    handle = await bench.recv_handle(70, 1024, 0, any_tag=any_tag)
    bench.hold(True)
    calibration = bench.peer_send("C", tag=70, length=600, data_seed=f"{name}-c", post=False)[0]
    lead, flight = await _calibrate(bench, handle, RCV_RDY, calibration, SND_RDY)

    rows = []
    for index, offset in enumerate(SWEEP):
        send = f"S{index}"
        bench.hold(True)
        _, data = bench.peer_send(send, tag=70, length=300 + 8 * index, data_seed=f"{name}-{index}", offset=(index % 4) * 0x1000)
        bench.env.write_host(RECV_BASE, bytes([BACKGROUND]) * 1280)
        dropped = await bench.unmatched()
        mark = len(bench.timeline.entries)
        start = bench.env.cycle
        cookie = await bench.start_run(handle)
        await _aim(bench, start, lead, offset, flight)
        bench.emit(SND_RDY, send)
        bench.hold(False)
        await bench.wait_runs({cookie: OK})
        await bench.settle()
        bench.expect_engine_recv(0, 1024, data)
        bench.check_data()

        # Check the path the race took
        delta = await bench.unmatched() - dropped
        arrival = bench.timeline.messages("in", SND_RDY, mark)[0][0]
        posted = [e[0] for e in bench.timeline.messages("out", RCV_RDY, mark)]
        reads = [e[0] for e in bench.timeline.reads(mark)]
        seen = arrival - posted[0] if posted else None
        answer = "SND_RDY again" if any_tag else "ACK"
        path = {0: "started by SND_RDY", 1: f"SND_RDY dropped, started by {answer}"}.get(delta, f"counter 5 moved by {delta}")
        rows.append((offset, seen, path))
        bench.env.soft(delta in (0, 1), f"offset {offset}: counter 5 moved by {delta}")
        if delta == 1:
            bench.env.soft(bool(posted), f"offset {offset}: SND_RDY dropped and no RCV_RDY left")
        if posted and posted[0] < arrival:
            bench.env.soft(delta == 0, f"offset {offset}: SND_RDY accepted {arrival - posted[0]} cycles after RCV_RDY(R) left was dropped as unmatched")
        if delta == 0 and posted and reads:
            bench.env.soft(posted[0] <= reads[0], f"offset {offset}: RCV_RDY(R) left {posted[0] - reads[0]} cycles after R's first RDMA read")
        bench.env.soft(len(posted) <= 1, f"offset {offset}: {len(posted)} RCV_RDY of one receive")
        bench.env.soft(len(reads) == 1, f"offset {offset}: {len(reads)} RDMA reads for one send")

    _report(bench, rows)
    await bench.finish()


@top_test(cycles=800_000)
async def snd_rdy_meets_receive_post(dut):
    """SND_RDY(S) accepted on s_axis_ctl at every cycle from 40 before to 8 after the engine's RCV_RDY(R) leaves.

    The post of R lies inside that window, so the sweep covers the arrival
    before, in the same cycle as, and after the post. Each offset must end
    in one transfer with S's data. A SND_RDY dropped as unmatched (counter
    5) means R was posted after it, so R's RCV_RDY must leave and the ACK
    start R. A SND_RDY that starts R leaves counter 5 alone, and no RCV_RDY
    of R leaves after R's first RDMA read.
    """
    await _receive_sweep(dut, "snd_rdy_meets_receive_post", False)


@top_test(cycles=800_000)
async def snd_rdy_meets_wildcard_post(dut):
    """The same sweep with an ANY_TAG receive, whose RCV_RDY the peer answers with a second SND_RDY(S).

    Where R has started from the first SND_RDY, the second is a duplicate
    and must be dropped without a count.
    """
    await _receive_sweep(dut, "snd_rdy_meets_wildcard_post", True)


async def _send_sweep(dut, name, wildcard):
    bench = RaceBench(dut, name, busy=0, peer_busy=0)
    await bench.start()
    bench.fabric.latency = (1, 1)
    handle, data = await bench.send_handle(71, 800, 0, f"{name}-c")
    bench.hold(True)
    if wildcard:
        calibration = RecvOp(0, 0, 0, 1024, PEER_RECV_BASE, any_tag=True, name="C")
    else:
        calibration = bench.peer_recv("C", tag=71, length=1024, post=False)
    bench.ranks[1].memory.write(PEER_RECV_BASE, bytes([BACKGROUND]) * 1280)
    lead, flight = await _calibrate(bench, handle, SND_RDY, calibration, RCV_RDY)
    bench.expect_peer_recv(0, 1024, data)
    bench.check_data()

    rows = []
    for index, offset in enumerate(SWEEP):
        receive = f"R{index}"
        where = (index % 4) * 0x1000
        bench.hold(True)
        data = pattern(f"{name}-{index}", 800)
        bench.env.write_host(SEND_BASE, data)
        if wildcard:
            bench.peer_any_tag(receive, 1024, where)
        else:
            bench.peer_recv(receive, tag=71, length=1024, offset=where)

        # Hold SND_RDY(S) in the fabric so that the two announcements cross
        bench.faults.add("delay", lambda src, dst, m: src == ENGINE and m.kind == SND_RDY, count=1, cycles=200)
        dropped = await bench.unmatched()
        mark = len(bench.timeline.entries)
        start = bench.env.cycle
        cookie = await bench.start_run(handle)
        await _aim(bench, start, lead, offset, flight)
        bench.emit(RCV_RDY, receive)
        bench.hold(False)
        await bench.wait_runs({cookie: OK})
        await bench.settle()
        bench.expect_peer_recv(where, 1024, data)
        bench.check_data()

        # Check the path the race took
        delta = await bench.unmatched() - dropped
        arrival = bench.timeline.messages("in", RCV_RDY, mark)[0][0]
        announced = [e[0] for e in bench.timeline.messages("out", SND_RDY, mark)]
        acks = bench.timeline.messages("out", ACK, mark)
        seen = arrival - announced[0] if announced else None
        answer = "SND_RDY again" if wildcard else "ACK"
        path = {0: f"answered with {answer}", 1: "RCV_RDY dropped, started by SND_RDY"}.get(delta, f"counter 5 moved by {delta}")
        rows.append((offset, seen, path))
        bench.env.soft(delta in (0, 1), f"offset {offset}: counter 5 moved by {delta}")
        if wildcard:
            # An answer owed while the first SND_RDY is still owed is the same entry
            bench.env.soft(not acks, f"offset {offset}: ACK {[str(e[3]) for e in acks]} for a wildcard RCV_RDY")
            want = (1,) if delta else ((2,) if announced and announced[0] < arrival else (1, 2))
            bench.env.soft(len(announced) in want, f"offset {offset}: {len(announced)} SND_RDY with counter 5 moved by {delta}")
        else:
            bench.env.soft(len(acks) == 1 - delta, f"offset {offset}: {len(acks)} ACKs with counter 5 moved by {delta}")
            bench.env.soft(len(announced) == 1, f"offset {offset}: {len(announced)} SND_RDY of one send")
        if announced and announced[0] < arrival:
            bench.env.soft(delta == 0, f"offset {offset}: RCV_RDY accepted {arrival - announced[0]} cycles after SND_RDY(S) left was dropped as unmatched")
        starts = bench.peer_seen("start", receive)
        bench.env.soft(len(starts) == 1, f"offset {offset}: {receive} started {len(starts)} times")

    _report(bench, rows)
    await bench.finish()


@top_test(cycles=800_000)
async def rcv_rdy_meets_send_post(dut):
    """RCV_RDY(R) accepted on s_axis_ctl at every cycle from 40 before to 8 after the engine's SND_RDY(S) leaves.

    The post of S lies inside that window, and SND_RDY(S) is held in the
    fabric, so the two announcements cross. Each offset must end in one
    transfer of S's data into R. A RCV_RDY that finds S is answered with
    ACK(S, R) and leaves counter 5 alone. A RCV_RDY that finds no send is
    dropped (counter 5), which is allowed only while S's SND_RDY has not
    left, and SND_RDY(S) then starts R.
    """
    await _send_sweep(dut, "rcv_rdy_meets_send_post", False)


@top_test(cycles=800_000)
async def rcv_rdy_any_tag_meets_send_post(dut):
    """The same sweep with an ANY_TAG receive at the peer, whose RCV_RDY S answers with SND_RDY, never ACK.

    An answer recorded while the first SND_RDY is still owed merges with it,
    so one or two SND_RDY leave. Two must leave when the first had left
    before the RCV_RDY arrived.
    """
    await _send_sweep(dut, "rcv_rdy_any_tag_meets_send_post", True)


# Sender order and matched keys after restarts


class SenderShadow:
    """The engine's sender side on the protocol model, fed with the messages that the engine takes.

    After each step of a case, what the model owes must be what the engine
    sent in that step, counted by type, send and destination.
    """

    def __init__(self, bench):
        self.bench = bench
        self.model = ProtocolEngine(ENGINE, bench.engine_comms, incarnation=INCARNATION)
        self.names = {}
        self.keys = {}
        self.seen = 0

    def post(self, name, op):
        op.name = name
        self.names[op.addr] = name
        self.model.post_send(op)

    def _translate(self, message):
        if message.kind != FIN:
            return message
        name = self.keys.get(message.send_key)
        if name is None:
            return replace(message, snd_slot=(1 << D.SLOT_W) - 1)
        slot = self.model.slot_of(name)
        entry = self.model.sends.get(slot)
        return replace(message, snd_slot=slot, snd_gen=entry.gen if entry else message.snd_gen)

    def step(self, label):
        got = Counter()
        for direction, peer, message in self.bench.board.log[self.seen:]:
            if direction == "out" and message.kind in (SND_RDY, ACK, FIN_ACK):
                if message.kind != FIN_ACK:
                    self.keys[message.send_key] = self.names.get(message.addr)
                got[(message.name, self.keys.get(message.send_key), peer)] += 1
            elif direction == "in" and message.kind in (RCV_RDY, FIN, RCV_CANCEL):
                self.model.receive(peer, self._translate(message))
        self.seen = len(self.bench.board.log)
        want = Counter()
        for side, slot, kind, peer in self.model.pending():
            if side == "s":
                want[(Message(kind).name, self.model.sends[slot].op.name, peer)] += 1
                self.model.emit((side, slot, kind, peer))
        self.bench.log.info("%s: %s: engine sent %s", self.bench.name, label, sorted(got.elements()))
        self.bench.env.soft(got == want, f"{label}: engine sent {sorted(got.elements())}, the sender model owes {sorted(want.elements())}")


async def _step(bench, shadow, label, arrivals=1):
    """Wait for `arrivals` more messages at s_axis_ctl and for the engine's answers, then compare with the model."""
    count = len([entry for entry in bench.board.log if entry[0] == "in"]) + arrivals
    await bench.wait_for(lambda: len([entry for entry in bench.board.log if entry[0] == "in"]) >= count, label)
    await ClockCycles(bench.clock, 800)
    shadow.step(label)


async def _run_send(bench, shadow, name, tag, length, offset):
    """Load and run one SEND, and wait until its SND_RDY has been dropped at rank 1."""
    vertex, op, data = bench.engine_send(tag, length, offset, f"{bench.name}-{name}")
    handle = await bench.load([vertex], [op])
    dropped = bench.rank.engine.counters[UNMATCHED]
    cookie = await bench.start_run(handle)
    shadow.post(name, op)
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] > dropped, f"SND_RDY({name}) dropped at rank 1")
    await ClockCycles(bench.clock, 200)
    shadow.step(f"post {name}")
    return cookie, data


PEER_GEN = PEER_INCARNATION << D.GEN_COUNT_W


def _wildcard_request(rcv_slot, rcv_gen, tag):
    """An ANY_SOURCE RCV_RDY copy that names rank 1 as the receiver, whichever peer sends it."""
    return Message(RCV_RDY, wildcard=1, any_source=1, comm=0, src_rank=0, dst_rank=1, tag=tag, rcv_slot=rcv_slot, rcv_gen=rcv_gen)


@top_test(cycles=300_000)
async def restart_by_cancel_keeps_posting_order(dut):
    """A is posted before B with one envelope. A answers R1, whose RCV_CANCEL restarts A, and R2 must then take A.

    The ACK(A) for R1 is held in the fabric while rank 1 aborts R1, so it
    starts nothing. Sender rule 2 gives R2 the earliest posted unmatched send.
    """
    faults = FaultPlan().add("delay", lambda src, dst, m: src == ENGINE and m.kind == ACK, count=1, cycles=3000)
    bench = RaceBench(dut, "restart_by_cancel_keeps_posting_order", busy=0, peer_busy=0, faults=faults)
    await bench.start()
    shadow = SenderShadow(bench)
    cookies = {}
    cookie, data_a = await _run_send(bench, shadow, "A", 33, 1000, 0)
    cookies[cookie] = OK
    cookie, data_b = await _run_send(bench, shadow, "B", 33, 800, 0x1000)
    cookies[cookie] = OK

    # A answers R1, and R1 is aborted at rank 1 while ACK(A) is held
    bench.peer_recv("R1", tag=33, length=2048)
    await _step(bench, shadow, "RCV_RDY(R1)")
    bench.peer_abort("R1")
    await _step(bench, shadow, "RCV_CANCEL(R1)")
    await bench.wait_for(lambda: bench.fabric.quiet(), "held ACK(A) delivered", limit=10_000)

    # R2 must take A, and R3 then takes B. Rank 1 holds its FIN, so the step shows the answer alone
    bench.hold(True)
    bench.peer_recv("R2", tag=33, length=2048, offset=0x4000)
    bench.emit(RCV_RDY, "R2")
    await _step(bench, shadow, "RCV_RDY(R2)")
    bench.hold(False)
    bench.peer_recv("R3", tag=33, length=2048, offset=0x8000)
    await bench.wait_runs(cookies)
    await bench.settle()
    bench.expect_peer_recv(0x4000, 2048, data_a)
    bench.expect_peer_recv(0x8000, 2048, data_b)
    await bench.finish()


@top_test(cycles=300_000)
async def restart_by_fin_keeps_posting_order(dut):
    """A and C are posted, then B. B starts R at rank 1 while R's RCV_RDY is in flight, and that RCV_RDY takes A.

    FIN(B, R) restarts A (sender rule 3, first step), and the next receive R2
    must take A, posted first, not C.
    """
    faults = FaultPlan().add("delay", lambda src, dst, m: src == ENGINE + 1 and m.kind == RCV_RDY, count=1, cycles=2500)
    bench = RaceBench(dut, "restart_by_fin_keeps_posting_order", busy=0, peer_busy=0, faults=faults)
    await bench.start()
    shadow = SenderShadow(bench)
    cookies = {}
    cookie, data_a = await _run_send(bench, shadow, "A", 36, 1000, 0)
    cookies[cookie] = OK
    cookie, data_c = await _run_send(bench, shadow, "C", 36, 900, 0x1000)
    cookies[cookie] = OK

    # R is posted at rank 1 and its RCV_RDY held in the fabric, then B starts R
    vertex, op, data_b = bench.engine_send(36, 700, 0x2000, f"{bench.name}-B")
    handle = await bench.load([vertex], [op])
    bench.hold(True)
    bench.peer_recv("R", tag=36, length=2048)
    bench.emit(RCV_RDY, "R")
    cookies[await bench.start_run(handle)] = OK
    shadow.post("B", op)
    await bench.wait_for(lambda: bench.peer_seen("start", "R"), "R started by SND_RDY(B)")
    await ClockCycles(bench.clock, 200)
    shadow.step("post B")

    # The late RCV_RDY(R) takes A, whose ACK rank 1 drops
    await _step(bench, shadow, "RCV_RDY(R)")
    await bench.wait_for(lambda: bench.rank.engine.counters[UNMATCHED] == 3, "ACK(A) dropped at rank 1")

    # FIN(B, R) restarts A
    await bench.wait_for(lambda: bench.owes(FIN, "R"), "R read the data of B")
    bench.emit(FIN, "R")
    await _step(bench, shadow, "FIN(B, R)")

    # R2 must take A, and R3 then takes C. Rank 1 holds its FIN, so the step shows the answer alone
    bench.peer_recv("R2", tag=36, length=2048, offset=0x4000)
    bench.emit(RCV_RDY, "R2")
    await _step(bench, shadow, "RCV_RDY(R2)")
    bench.hold(False)
    bench.peer_recv("R3", tag=36, length=2048, offset=0x8000)
    await bench.wait_runs(cookies)
    await bench.settle()
    bench.expect_peer_recv(0, 2048, data_b)
    bench.expect_peer_recv(0x4000, 2048, data_a)
    bench.expect_peer_recv(0x8000, 2048, data_c)
    await bench.finish()


@top_test(cycles=300_000)
async def rcv_cancel_keyed_by_request_peer(dut):
    """Rank 2 sends a RCV_RDY that names rank 1, whose peer is rank 1's, and it takes A, a send to rank 1.

    The matched index keys A by rank 2's peer, the sender of the RCV_RDY, so
    a RCV_CANCEL of that receive slot from rank 1 restarts nothing and one
    from rank 2 restarts A.
    """
    bench = RaceBench(dut, "rcv_cancel_keyed_by_request_peer", busy=0, peer_busy=0, peers=2)
    await bench.start()
    shadow = SenderShadow(bench)
    cookie, data = await _run_send(bench, shadow, "A", 34, 1000, 0)

    # A answers a wildcard request from rank 2 with a new SND_RDY
    request = _wildcard_request(200, PEER_GEN | 5, 34)
    bench.inject(request, rank=2)
    await _step(bench, shadow, "RCV_RDY(X) from rank 2")

    # RCV_CANCEL of X from rank 1, then from rank 2
    bench.inject(Message(RCV_CANCEL, rcv_slot=request.rcv_slot, rcv_gen=request.rcv_gen), rank=1)
    await _step(bench, shadow, "RCV_CANCEL(X) from rank 1")
    bench.inject(Message(RCV_CANCEL, rcv_slot=request.rcv_slot, rcv_gen=request.rcv_gen), rank=2)
    await _step(bench, shadow, "RCV_CANCEL(X) from rank 2")

    # A then serves a receive of rank 1
    bench.peer_recv("R", tag=34, length=2048)
    await bench.wait_runs({cookie: OK})
    await bench.settle()
    bench.expect_peer_recv(0, 2048, data)
    await bench.finish()


@top_test(cycles=300_000)
async def reanswer_keyed_by_request_peer(dut):
    """A wildcard request of rank 2 that names rank 1 takes A. A's SND_RDY starts R at rank 1, and FIN(A, R)
    hands the request to B (sender rule 3, third step).

    B must stay keyed by rank 2's peer, so a RCV_CANCEL of the request's
    receive slot from rank 1 restarts nothing and one from rank 2 restarts B.
    """
    bench = RaceBench(dut, "reanswer_keyed_by_request_peer", busy=0, peer_busy=0, peers=2)
    await bench.start()
    shadow = SenderShadow(bench)
    cookies = {}
    cookie, data_a = await _run_send(bench, shadow, "A", 35, 1000, 0)
    cookies[cookie] = OK
    cookie, data_b = await _run_send(bench, shadow, "B", 35, 800, 0x1000)
    cookies[cookie] = OK

    # R is posted at rank 1 with its RCV_RDY held, and the request of rank 2 takes A
    bench.hold(True)
    bench.peer_recv("R", tag=35, length=2048)
    request = _wildcard_request(210, PEER_GEN | 6, 35)
    bench.inject(request, rank=2)
    await _step(bench, shadow, "RCV_RDY(X) from rank 2")
    await bench.wait_for(lambda: bench.peer_seen("start", "R"), "R started by SND_RDY(A)")

    # FIN(A, R) completes A and answers the request again with B
    await bench.wait_for(lambda: bench.owes(FIN, "R"), "R read the data of A")
    bench.emit(FIN, "R")
    await _step(bench, shadow, "FIN(A, R)")

    # RCV_CANCEL of X from rank 1, then from rank 2
    bench.inject(Message(RCV_CANCEL, rcv_slot=request.rcv_slot, rcv_gen=request.rcv_gen), rank=1)
    await _step(bench, shadow, "RCV_CANCEL(X) from rank 1")
    bench.inject(Message(RCV_CANCEL, rcv_slot=request.rcv_slot, rcv_gen=request.rcv_gen), rank=2)
    await _step(bench, shadow, "RCV_CANCEL(X) from rank 2")

    # B then serves R2 at rank 1
    bench.hold(False)
    bench.peer_recv("R2", tag=35, length=2048, offset=0x4000)
    await bench.wait_runs(cookies)
    await bench.settle()
    bench.expect_peer_recv(0, 2048, data_a)
    bench.expect_peer_recv(0x4000, 2048, data_b)
    await bench.finish()


@top_test(cycles=300_000)
async def request_right_behind_cross_peer_restart(dut):
    """Rank 2's wildcard request naming rank 1 takes A, a send to rank 1. Rank 2's RCV_CANCEL restarts A, and
    rank 1's RCV_RDY(R), taken right behind it, must see the restart and take A.

    The rank map gives rank 1 to rank 1's peer, so the ordering table leaves
    no freedom for that RCV_RDY.
    """
    bench = RaceBench(dut, "request_right_behind_cross_peer_restart", busy=0, peer_busy=0, peers=2)
    await bench.start()
    bench.fabric.latency = (1, 1)
    shadow = SenderShadow(bench)
    cookie, data = await _run_send(bench, shadow, "A", 37, 1000, 0)

    # A answers a wildcard request from rank 2
    request = _wildcard_request(220, PEER_GEN | 7, 37)
    bench.inject(request, rank=2)
    await _step(bench, shadow, "RCV_RDY(X) from rank 2")

    # RCV_CANCEL(X) from rank 2, then RCV_RDY(R) from rank 1 one cycle behind
    bench.hold(True)
    bench.peer_recv("R", tag=37, length=2048)
    bench.inject(Message(RCV_CANCEL, rcv_slot=request.rcv_slot, rcv_gen=request.rcv_gen), rank=2)
    await ClockCycles(bench.clock, 1)
    bench.emit(RCV_RDY, "R")
    await _step(bench, shadow, "RCV_CANCEL(X) from rank 2 and RCV_RDY(R) from rank 1", arrivals=2)
    arrivals = [(entry[1], entry[2].name) for entry in bench.board.log if entry[0] == "in"][-2:]
    bench.log.info("%s: taken in the order %s", bench.name, arrivals)
    await bench.expect_counter(D.CNT_UNMATCHED_DROPS, shadow.model.counters[UNMATCHED], "after the two messages")

    # Stop on a mismatch here. An engine whose RCV_CANCEL missed A never announces it again, so the run
    # would only end in a time-out.
    assert not bench.env.errors, f"{len(bench.env.errors)} checks failed: " + "; ".join(bench.env.errors)

    # A completes through R
    bench.hold(False)
    await bench.wait_runs({cookie: OK})
    await bench.settle()
    bench.expect_peer_recv(0, 2048, data)
    await bench.finish()
