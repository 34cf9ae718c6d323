"""Errors of control messages that leave after their run has ended."""

import heapq


from errors_bench import HELD, stray_completion
from mdo_clock import ClockCycles
from mdo_defs import D, error_name
from mdo_env import top_test
from model.protocol import FIN, FIN_ACK, RCV_CANCEL, RCV_RDY, SND_RDY, Completion
from protocol_bench import BACKGROUND, RECV_BASE, ProtocolBench

# WR_TIMEOUT of the timeout cases, longer than any completion held to keep the credit
TIMEOUT = 6000
TRANSPORT_STATUS = 1

# Ranks beside the engine in the RCV_CANCEL cases. The control queue and
# output register of the receive engine hold 9 messages, and a start that owes
# 14 RCV_CANCELs leaves some of them to drain after the FIN.
CANCEL_PEERS = 15


class CompletionGate:
    """Holds the completions of chosen SEND_INLINE work requests until they are released.

    It watches the transport to learn which message each SEND_INLINE
    carried, and passes every other completion to the fault plan.
    """

    def __init__(self, transport):
        self.transport = transport
        self.plan = transport.faults
        self.rules = {}
        self.held = {}
        self.released = {}
        self.taken = {}
        self.message = None
        transport.watch(self)
        transport.faults = self

        # Note the cycle at which each work request is taken
        issue = transport.ledger.issue

        def taken(wr):
            self.taken[wr.tag] = transport.cycle
            issue(wr)

        transport.ledger.issue = taken

    def inbound(self, src, message):
        pass

    def outbound(self, peer, message, wr=None):
        self.message = message

    def read_request(self, wr):
        pass

    def read_completed(self, tag, status):
        pass

    def hold(self, name, match):
        """Hold the completion of the next SEND_INLINE whose message `match` accepts."""
        self.rules[name] = match

    def completion(self, wr):
        message = self.message
        if wr.opcode == D.WR_SEND_INLINE:
            for name, match in list(self.rules.items()):
                if match(message):
                    del self.rules[name]
                    self.held[name] = (wr.tag, self.taken[wr.tag], message)
                    return HELD, D.CPL_STATUS_OK, True
        return self.plan.completion(wr)

    def release(self, name, status=D.CPL_STATUS_OK):
        """Return the held completion now, with `status`."""
        tag = self.held[name][0]
        queue = self.transport.completions
        for index, (due, sequence, cpl) in enumerate(queue):
            if cpl.tag == tag and due >= HELD:
                queue[index] = (self.transport.cycle, sequence, Completion(cpl.opcode, cpl.tag, status))
        heapq.heapify(queue)
        self.released[name] = self.transport.cycle

    def returned(self, name):
        return self.held[name][0] not in self.transport.ledger.outstanding

    def cycles_held(self, name):
        return self.released[name] - self.held[name][1]


async def modelled_run(bench, handle):
    """Post a RUN and its prediction in the engine model; return the cookie and the Expect."""
    cookie = await bench.start_run(handle)
    return cookie, bench.env.model.run_posted(handle, cookie)


async def finish_run(bench, cookie, expect, limit=60_000):
    await bench.wait_runs({cookie: (expect.status, expect.error)}, limit=limit)
    bench.env.model.retire(cookie)


async def run_taken(bench, limit=5000):
    """Wait until SQ_HEAD has passed the last command posted; return the transport cycle."""
    env = bench.env
    start = env.cycle
    while await env.read_reg(D.REG_SQ_HEAD) != env.sq_tail:
        if env.cycle - start > limit:
            raise AssertionError(f"{bench.name}: RUN not taken within {limit} cycles")
        await ClockCycles(bench.clock, 16)
    return bench.transport.cycle


async def set_timeout(bench, error):
    await bench.env.write_reg(D.REG_WR_TIMEOUT, TIMEOUT if error == D.ERR_WR_TIMEOUT else 0)


def check_held(bench, gate, name, error):
    """A completion held to keep the credit must come back before WR_TIMEOUT, or it would be a second error."""
    if error == D.ERR_WR_TIMEOUT:
        held = gate.cycles_held(name)
        bench.env.soft(held < TIMEOUT, f"completion of the {gate.held[name][2]} held {held} cycles, past WR_TIMEOUT {TIMEOUT}")


async def report_error(bench, gate, name, error, handle, run, taken):
    """Fail the held work request of run `run` with `error` while the next run waits for its peer; the model decides the outcome."""
    env = bench.env
    _, issued, message = gate.held[name]

    # Fail here if the work request was taken before the RUN, because the case is then not built
    assert issued > taken, f"{bench.name}: work request of the {message} taken at cycle {issued}, before the next RUN was taken at cycle {taken}"
    bench.log.info("%s: work request of the %s of run %d taken at cycle %d, after the next RUN was taken at cycle %d", bench.name, message, run, issued, taken)
    if error == D.ERR_WR_TIMEOUT:
        await ClockCycles(bench.clock, max(1, issued + TIMEOUT + 512 + 100 - bench.transport.cycle))
        aborts = env.model.work_request_timed_out(handle, run=run)
        timeouts = await bench.counter(D.CNT_WR_TIMEOUTS)
        want = env.model.counter(D.CNT_WR_TIMEOUTS)
        env.soft(timeouts == want, f"counter 6 is {timeouts} after the timeout of the {message}, the model gives {want}")
        gate.release(name)
    else:
        gate.release(name, TRANSPORT_STATUS)
        aborts = env.model.charge_error(handle, error, run=run)
    await bench.wait_for(lambda: gate.returned(name), f"completion of the {message}")
    verdict = "aborts run" if aborts else "drops it, and runs on with run"
    bench.log.info("%s: %s of the %s returned, the model %s %d", bench.name, error_name(error), message, verdict, env.model.run_number(handle))

    # Stop here if the next run completed, because its peer is not posted yet
    await ClockCycles(bench.clock, 200)
    stray = stray_completion(env)
    env.soft(stray is None, f"completion {stray} written while the next run waits for its peer")
    if stray is not None:
        env.finish(transport_idle=False)


async def check_counters(bench):
    env = bench.env
    seen_all = {}
    for index in (D.CNT_COMMANDS, D.CNT_COMPLETIONS, D.CNT_RUNS_FINISHED, D.CNT_ABORTS, D.CNT_WR_TIMEOUTS):
        seen = await bench.counter(index)
        want = env.model.counter(index)
        env.soft(seen == want, f"counter {index} is {seen}, the model gives {want}")
        seen_all[index] = seen
    bench.log.info("%s: counters %s", bench.name, ", ".join(f"{index}: {value}" for index, value in seen_all.items()))


async def fin_ack_next_run(dut, name, error):
    """The engine's send of run k completes on FIN while the only control credit is held, and its FIN_ACK leaves during run k + 1."""
    bench = ProtocolBench(dut, name, ctl_credits=1)
    await bench.start()
    env = bench.env
    await set_timeout(bench, error)
    gate = CompletionGate(bench.transport)
    send, op, data = bench.engine_send(tag=1, length=3000, offset=0x100, data_seed=name)
    handle = await bench.load([send], [op])

    # Post the peer's receive first, so the SND_RDY starts it
    requests = len(bench.inbound(RCV_RDY))
    bench.peer_recv("R-k", 1, 4096, offset=0)
    bench.expect_peer_recv(0, 4096, data)
    await bench.wait_for(lambda: len(bench.inbound(RCV_RDY)) > requests, "RCV_RDY of the peer's receive")

    # Run k ends on FIN, with the SND_RDY's completion holding the credit
    gate.hold("SND_RDY", lambda message: message.kind == SND_RDY)
    cookie, expect = await modelled_run(bench, handle)
    earlier = env.model.run_number(handle)
    await finish_run(bench, cookie, expect)
    bench.check_data()
    env.soft("SND_RDY" in gate.held and not gate.returned("SND_RDY"), "the SND_RDY of run k does not hold the control credit")
    env.soft(not bench.outbound(FIN_ACK), "FIN_ACK left without a control credit")

    # Run k + 1 starts, and only then does the credit come back
    gate.hold("FIN_ACK", lambda message: message.kind == FIN_ACK)
    cookie, expect = await modelled_run(bench, handle)
    taken = await run_taken(bench)
    await ClockCycles(dut.clk, 100)
    env.soft(not bench.outbound(FIN_ACK), "FIN_ACK left without a control credit")
    gate.release("SND_RDY")
    check_held(bench, gate, "SND_RDY", error)
    await bench.wait_for(lambda: "FIN_ACK" in gate.held, "FIN_ACK of run k")
    await report_error(bench, gate, "FIN_ACK", error, handle, earlier, taken)

    # Post the peer side of run k + 1
    bench.peer_recv("R-k1", 1, 4096, offset=0x2000)
    bench.expect_peer_recv(0x2000, 4096, data)
    await finish_run(bench, cookie, expect)
    await bench.settle()
    bench.check_data()
    await check_counters(bench)
    await bench.finish()


async def rcv_cancel_next_run(dut, name, error):
    """The engine's ANY_SOURCE receive of run k completes while RCV_CANCELs are owed, and one of them leaves during run k + 1.

    With one control credit, the completion of the last RCV_RDY copy holds
    it until the data has been written, and the completion of the FIN holds
    it until run k + 1 has been taken. Rank 1 starts the receive, so a
    RCV_CANCEL is owed to each of the other ranks. The FIN and the
    RCV_CANCELs may leave in any order, and the case needs the FIN to leave
    while one of them is still owed.
    """
    bench = ProtocolBench(dut, name, ctl_credits=1, peers=CANCEL_PEERS)
    await bench.start()
    env = bench.env
    await set_timeout(bench, error)
    gate = CompletionGate(bench.transport)
    receive = bench.engine_recv(tag=2, length=4096, offset=0, any_source=True)
    handle = await bench.load([receive], [])
    ranks = len(bench.members) - 1

    # Run k sends a copy to every rank, and the last one keeps the credit
    copies = len(bench.outbound(RCV_RDY))
    gate.hold("RCV_RDY", lambda message: message.kind == RCV_RDY and len(bench.outbound(RCV_RDY)) == copies + ranks)
    cookie, expect = await modelled_run(bench, handle)
    earlier = env.model.run_number(handle)
    await bench.wait_for(lambda: "RCV_RDY" in gate.held, "every RCV_RDY copy of run k")

    # Start the receive from rank 1 and let its data land
    _, data = bench.peer_send("S-k", tag=2, length=3000, data_seed=f"{name}-k", offset=0)
    bench.expect_engine_recv(0, 4096, data)
    await bench.wait_for(lambda: bench.received(0, 4096, {"S-k": data}) == "S-k", "data of run k in host memory")
    await ClockCycles(dut.clk, 300)
    env.soft(not bench.outbound(FIN) and not bench.outbound(RCV_CANCEL), "FIN or RCV_CANCEL left without a control credit")

    # Hold the credit with the FIN, wherever it falls among the RCV_CANCELs
    gate.hold("FIN", lambda message: message.kind == FIN)
    gate.release("RCV_RDY")
    check_held(bench, gate, "RCV_RDY", error)
    await bench.wait_for(lambda: "FIN" in gate.held, "FIN of run k")
    key = gate.held["FIN"][2].recv_key
    order = [str(entry[2]) for entry in bench.board.log if entry[0] == "out" and entry[2].kind in (FIN, RCV_CANCEL)]
    owed = ranks - 1 - len(bench.outbound(RCV_CANCEL))
    assert owed > 0, f"{name}: the engine sent {order}, every RCV_CANCEL of run k ahead of its FIN, so none can leave in run k + 1 and the case is not built"
    bench.log.info("%s: FIN of run k left after %d of %d RCV_CANCELs", name, ranks - 1 - owed, ranks - 1)
    await finish_run(bench, cookie, expect)
    bench.check_data()
    env.write_host(RECV_BASE, bytes([BACKGROUND]) * (4096 + 256))
    bench.log.info("%s: run k completed with %d RCV_CANCELs owed", name, owed)

    # Run k + 1 starts, and only then does the credit come back
    gate.hold("RCV_CANCEL", lambda message: message.kind == RCV_CANCEL and message.recv_key == key)
    cookie, expect = await modelled_run(bench, handle)
    taken = await run_taken(bench)
    await ClockCycles(dut.clk, 100)
    env.soft(len(bench.outbound(RCV_CANCEL)) == ranks - 1 - owed, "RCV_CANCEL left without a control credit")
    gate.release("FIN")
    check_held(bench, gate, "FIN", error)
    await bench.wait_for(lambda: "RCV_CANCEL" in gate.held, "RCV_CANCEL of run k")
    await report_error(bench, gate, "RCV_CANCEL", error, handle, earlier, taken)

    # Post the peer side of run k + 1 on rank 2
    _, data = bench.peer_send("S-k1", tag=2, length=2500, data_seed=f"{name}-k1", offset=0x2000, rank=2)
    bench.expect_engine_recv(0, 4096, data)
    await finish_run(bench, cookie, expect)
    await bench.settle()
    bench.check_data()

    # Check that run k cancelled its receive at every rank but the one that started it
    cancels = sorted(entry[1] for entry in bench.board.log if entry[0] == "out" and entry[2].kind == RCV_CANCEL and entry[2].recv_key == key)
    env.soft(cancels == bench.members[2:], f"RCV_CANCELs of run k sent to peers {cancels}, expected one to each of {bench.members[2:]}")
    await check_counters(bench)
    await bench.finish()


@top_test(cycles=60_000)
async def fin_ack_next_run_transport(dut):
    """A FIN_ACK of run k that leaves during run k + 1 completes with a transport error: dropped, run k + 1 finishes."""
    await fin_ack_next_run(dut, "fin_ack_next_run_transport", D.ERR_TRANSPORT)


@top_test(cycles=60_000)
async def fin_ack_next_run_timeout(dut):
    """A FIN_ACK of run k that leaves during run k + 1 times out: counted and dropped, run k + 1 finishes."""
    await fin_ack_next_run(dut, "fin_ack_next_run_timeout", D.ERR_WR_TIMEOUT)


@top_test(cycles=60_000)
async def rcv_cancel_next_run_transport(dut):
    """A RCV_CANCEL of a receive of run k that leaves during run k + 1 completes with a transport error: dropped, run k + 1 finishes."""
    await rcv_cancel_next_run(dut, "rcv_cancel_next_run_transport", D.ERR_TRANSPORT)


@top_test(cycles=60_000)
async def rcv_cancel_next_run_timeout(dut):
    """A RCV_CANCEL of a receive of run k that leaves during run k + 1 times out: counted and dropped, run k + 1 finishes."""
    await rcv_cancel_next_run(dut, "rcv_cancel_next_run_timeout", D.ERR_WR_TIMEOUT)
