"""Send protocol engine unit tests against the sender rule model."""

import logging
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from mdo_defs import D
from send_model import (ACK, FIN, FIN_ACK, NAMES, RCV_CANCEL, RCV_RDY, SND_RDY, SenderModel, decode_msg,
                        make_desc, make_msg)

INCARNATION = 5
SLOTS = 4096
SCHEDS = 64
RUN_BITS = 8


class SendEnv:
    """Drives descriptors and inbox messages, takes control messages and completions, and checks the model."""

    def __init__(self, dut, ready_chance=1.0, seed=1, ready_skip=0):
        self.dut = dut
        self.log = logging.getLogger("cocotb.send")
        self.rng = random.Random(seed)
        # draws that shift the ready pattern of the control output
        for _ in range(ready_skip):
            self.rng.randrange(1 << RUN_BITS)
        self.model = SenderModel(INCARNATION, self.log)
        self.ready_chance = ready_chance
        self.descs = deque()
        self.msgs = deque()
        self.cycle = 0
        self.ctl_prev_valid = 0
        self.ctl_prev_taken = 0
        self.shown = []
        self.out = []
        self.stale = 0
        self.unmatched = 0
        self.aborts = []
        self.completions = Counter()
        self.msg_wait = 0
        self.msg_wait_max = 0
        self.done_posts = 0
        self.intakes = []
        self.aborting_before = 0
        # every schedule starts at a run of its own, so a message that takes another's shows
        self.has_run = hasattr(dut, "hq_run_number")
        runs = random.Random(seed + 1000)
        self.runs = [runs.randrange(1 << RUN_BITS) for _ in range(SCHEDS)]
        self.taken = []

    def packed_runs(self):
        return sum(run << (RUN_BITS * sched) for sched, run in enumerate(self.runs))

    def next_run(self, sched):
        self.runs[sched] = (self.runs[sched] + 1) % (1 << RUN_BITS)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.csr_incarnation.value = INCARNATION
        dut.dsp_snd_valid.value = 0
        dut.dsp_snd_desc.value = 0
        dut.xp_snd_msg_valid.value = 0
        dut.xp_snd_msg_data.value = 0
        dut.xp_snd_msg_peer.value = 0
        dut.xp_snd_ctl_ready.value = 0
        dut.rsv_snd_cpl_ready.value = 0
        dut.abt_aborting.value = 0
        if self.has_run:
            dut.hq_run_number.value = self.packed_runs()
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        for _ in range(SLOTS + 200):
            await RisingEdge(dut.clk)
            if dut.snd_init_done.value == 1:
                break
        assert dut.snd_init_done.value == 1, "init_done not raised within 4,096 cycles"
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            # drive this cycle
            if self.descs:
                dut.dsp_snd_valid.value = 1
                dut.dsp_snd_desc.value = self.descs[0]
            else:
                dut.dsp_snd_valid.value = 0
            if self.msgs:
                dut.xp_snd_msg_valid.value = 1
                dut.xp_snd_msg_data.value = self.msgs[0][0]
                dut.xp_snd_msg_peer.value = self.msgs[0][1]
            else:
                dut.xp_snd_msg_valid.value = 0
            dut.xp_snd_ctl_ready.value = int(self.rng.random() < self.ready_chance)
            dut.rsv_snd_cpl_ready.value = int(self.rng.random() < 0.7)
            if self.has_run:
                dut.hq_run_number.value = self.packed_runs()
            await ReadOnly()
            self.cycle += 1
            # A FIN_ACK is committed once offered, because its slot is freed then.
            # A SND_RDY or ACK leaves only when taken, and an offer just names its slot.
            valid = int(dut.snd_ctl_valid.value)
            data = int(dut.snd_ctl_data.value) if valid else 0
            fin_ack = valid and decode_msg(data)["type"] == FIN_ACK
            taken = valid and int(dut.xp_snd_ctl_ready.value)
            leaves = False
            if valid and (not self.ctl_prev_valid or self.ctl_prev_taken):
                self.shown.append((self.cycle, decode_msg(data)))
                self.model.observe(data)
                leaves = fin_ack
            peer = int(dut.snd_ctl_peer.value) if valid else None
            if taken:
                self.taken.append(dict(decode_msg(data), run=int(dut.snd_ctl_run.value) if self.has_run else None,
                                       peer=peer))
            if taken and not fin_ack:
                leaves = True
            if leaves:
                run = int(dut.snd_ctl_run.value) if self.has_run else None
                self.out.append(dict(decode_msg(data), run=run, peer=peer))
                self.model.outbound(data, peer, int(dut.snd_ctl_sched.value), run)
            self.ctl_prev_valid, self.ctl_prev_taken = valid, taken
            # completions
            if int(dut.snd_cpl_valid.value) and int(dut.rsv_snd_cpl_ready.value):
                self.completions[(int(dut.snd_cpl_sched.value), int(dut.snd_cpl_vertex.value))] += 1
            # Descriptor taken at the next edge. The engine drops it when its schedule was aborting in the
            # cycle before.
            aborting = int(dut.abt_aborting.value)
            if int(dut.dsp_snd_valid.value) and int(dut.snd_dsp_ready.value):
                desc = self.descs.popleft()
                sched = (desc >> D.DSC_SCHED_LSB) & 63
                if not (self.aborting_before >> sched) & 1:
                    self.model.post(desc, self.runs[sched] if self.has_run else None)
                self.done_posts += 1
                self.intakes.append((self.cycle, "post"))
            # inbox message taken at the next edge
            if int(dut.xp_snd_msg_valid.value):
                if int(dut.snd_msg_ready.value):
                    data, peer = self.msgs.popleft()
                    self.model.inbound(data, peer)
                    self.msg_wait = 0
                    self.intakes.append((self.cycle, peer))
                else:
                    self.msg_wait += 1
                    self.msg_wait_max = max(self.msg_wait_max, self.msg_wait)
            self.aborting_before = aborting
            self.stale += int(dut.snd_cnt_stale.value)
            self.unmatched += int(dut.snd_cnt_unmatched.value)
            if int(dut.snd_abort_valid.value):
                self.aborts.append((int(dut.snd_abort_sched.value), int(dut.snd_abort_error.value)))

    # stimulus
    def post(self, sched, vertex, comm, rank, peer, tag, addr, length=256, local_rank=3):
        self.descs.append(make_desc(sched, vertex, comm, rank, peer, tag, length, addr, local_rank))

    def rcv_rdy(self, peer, comm, dst_rank, tag, rslot, rgen, any_tag=False, any_source=False):
        self.msgs.append((make_msg(RCV_RDY, comm=comm, src_rank=3, dst_rank=dst_rank, tag=0 if any_tag else tag,
                                   rslot=rslot, rgen=rgen, any_tag=any_tag, any_source=any_source), peer))

    def fin(self, peer, sslot, sgen, rslot, rgen, comm=0, tag=0):
        self.msgs.append((make_msg(FIN, comm=comm, tag=tag, sslot=sslot, sgen=sgen, rslot=rslot, rgen=rgen), peer))

    def cancel(self, peer, rslot, rgen):
        self.msgs.append((make_msg(RCV_CANCEL, rslot=rslot, rgen=rgen), peer))

    async def settle(self, cycles=400, limit=400000, ignore_descs=False):
        """Wait until every stimulus was taken, nothing is owed and the engine stayed quiet."""
        quiet = 0
        spent = 0
        while quiet < cycles:
            await RisingEdge(self.dut.clk)
            spent += 1
            assert spent < limit, (f"engine did not settle: owed {self.model.owed()}, {len(self.descs)} posts and "
                                   f"{len(self.msgs)} messages waiting, owing {[x for x in self.model.sends if x.owe]}")
            busy = (self.descs and not ignore_descs) or self.msgs or int(self.dut.snd_ctl_valid.value) or int(self.dut.snd_cpl_valid.value)
            quiet = 0 if busy else quiet + 1

    def send_of(self, addr):
        return self.model.by_addr[addr]

    def check(self):
        model = self.model
        assert not model.errors, f"{len(model.errors)} model errors, first: {model.errors[0]}"
        assert model.owed() == 0, f"messages still owed: {[s for s in model.sends if s.owe]}"
        assert self.completions == model.completions, f"completions {dict(self.completions)} != {dict(model.completions)}"
        assert self.stale == model.stale, f"stale count {self.stale}, model {model.stale}"
        assert self.unmatched == model.unmatched, f"unmatched count {self.unmatched}, model {model.unmatched}"
        self.log.info("checked: %s, %d completions, stale %d, unmatched %d", dict(model.sent),
                      sum(self.completions.values()), self.stale, self.unmatched)


async def make_env(dut, ready_chance=1.0, seed=1, ready_skip=0):
    env = SendEnv(dut, ready_chance, seed, ready_skip)
    await env.start()
    return env


@cocotb.test()
async def post_and_announce(dut):
    env = await make_env(dut, ready_chance=0.5)
    for i in range(8):
        env.post(sched=1, vertex=i, comm=2, rank=i % 3, peer=10 + i % 3, tag=i, addr=0x1000 * (i + 1))
    await env.settle()
    env.check()
    assert env.model.sent["SND_RDY"] == 8


@cocotb.test()
async def specific_ack_fin_and_reuse(dut):
    env = await make_env(dut, ready_chance=0.6, seed=2)
    env.post(sched=1, vertex=7, comm=2, rank=1, peer=11, tag=5, addr=0x1000)
    await env.settle()
    env.rcv_rdy(peer=11, comm=2, dst_rank=1, tag=5, rslot=40, rgen=0x123)
    await env.settle()
    s = env.send_of(0x1000)
    assert env.model.sent["ACK"] == 1
    slot, gen = s.slot, s.gen
    env.fin(peer=11, sslot=slot, sgen=gen, rslot=40, rgen=0x123)
    await env.settle()
    env.check()
    assert env.model.sent["FIN_ACK"] == 1 and sum(env.completions.values()) == 1
    # reuse until the same slot comes back with the next count
    for i in range(4):
        env.post(sched=1, vertex=8 + i, comm=2, rank=1, peer=11, tag=6, addr=0x2000 + 0x100 * i)
    await env.settle()
    env.check()


@cocotb.test()
async def wildcard_reannounce(dut):
    env = await make_env(dut, ready_chance=0.7, seed=3)
    env.post(sched=2, vertex=1, comm=4, rank=2, peer=20, tag=9, addr=0x1000)
    env.post(sched=2, vertex=2, comm=4, rank=2, peer=20, tag=10, addr=0x2000)
    await env.settle()
    env.rcv_rdy(peer=20, comm=4, dst_rank=2, tag=0, rslot=1, rgen=0x501, any_tag=True)
    env.rcv_rdy(peer=20, comm=4, dst_rank=2, tag=10, rslot=2, rgen=0x502, any_source=True)
    env.rcv_rdy(peer=20, comm=4, dst_rank=2, tag=11, rslot=3, rgen=0x503)
    await env.settle()
    env.check()
    assert env.model.sent["SND_RDY"] == 4 and env.model.sent["ACK"] == 0
    assert env.unmatched == 1


@cocotb.test()
async def fin_names_other_receive(dut):
    """Rule 3a restarts the send that took R, rule 3c answers the request that S took."""
    env = await make_env(dut, ready_chance=0.8, seed=4)
    for i in range(3):
        env.post(sched=3, vertex=i, comm=1, rank=4, peer=30, tag=7, addr=0x1000 * (i + 1))
    await env.settle()
    # S0 answers R0, S1 answers R1
    env.rcv_rdy(peer=30, comm=1, dst_rank=4, tag=7, rslot=100, rgen=0x510)
    env.rcv_rdy(peer=30, comm=1, dst_rank=4, tag=7, rslot=101, rgen=0x511)
    await env.settle()
    s0, s1, s2 = (env.send_of(0x1000 * (i + 1)) for i in range(3))
    assert s0.rslot == 100 and s1.rslot == 101
    # R1 was started by S0's announcement: S1 restarts and, posted before S2, takes S0's request R0
    env.fin(peer=30, sslot=s0.slot, sgen=s0.gen, rslot=101, rgen=0x511)
    await env.settle()
    env.check()
    assert s1.state == "matched" and s1.rslot == 100 and s2.state == "unmatched"
    # RCV_CANCEL of R0 restarts S1
    env.cancel(peer=30, rslot=100, rgen=0x510)
    await env.settle()
    env.check()
    assert s1.state == "unmatched"


@cocotb.test()
async def stale_and_duplicate(dut):
    env = await make_env(dut, ready_chance=0.9, seed=5)
    env.post(sched=4, vertex=1, comm=3, rank=5, peer=40, tag=1, addr=0x1000)
    env.post(sched=4, vertex=2, comm=3, rank=5, peer=40, tag=1, addr=0x2000)
    await env.settle()
    s0 = env.send_of(0x1000)
    # stale FIN: wrong generation, then a slot that is free
    env.fin(peer=40, sslot=s0.slot, sgen=s0.gen ^ 0x1, rslot=9, rgen=1)
    free_slot = (s0.slot + 1000) % SLOTS
    env.fin(peer=40, sslot=free_slot, sgen=0x500, rslot=9, rgen=1)
    # duplicate RCV_RDY of one receive
    env.rcv_rdy(peer=40, comm=3, dst_rank=5, tag=1, rslot=9, rgen=2)
    env.rcv_rdy(peer=40, comm=3, dst_rank=5, tag=1, rslot=9, rgen=2)
    env.rcv_rdy(peer=40, comm=3, dst_rank=5, tag=1, rslot=9, rgen=2)
    await env.settle()
    env.check()
    assert env.stale == 2 and env.unmatched == 1


@cocotb.test()
async def fin_cancels_pending(dut):
    """A FIN that arrives while SND_RDY and ACK are still owed cancels both."""
    env = await make_env(dut, ready_chance=0.0, seed=6)
    env.post(sched=5, vertex=1, comm=5, rank=6, peer=50, tag=2, addr=0x1000)
    env.post(sched=5, vertex=2, comm=5, rank=6, peer=50, tag=2, addr=0x2000)
    await ClockCycles(dut.clk, 200)
    # the first SND_RDY sits in the output register and binds slot 0's name
    s0 = env.send_of(0x1000)
    assert s0.slot is not None, "first SND_RDY not committed"
    env.ready_chance = 0.0
    env.rcv_rdy(peer=50, comm=5, dst_rank=6, tag=2, rslot=3, rgen=0x7)
    await ClockCycles(dut.clk, 200)
    env.fin(peer=50, sslot=s0.slot, sgen=s0.gen, rslot=3, rgen=0x7)
    await ClockCycles(dut.clk, 200)
    env.ready_chance = 0.5
    await env.settle()
    env.check()
    kinds = [m["type"] for m in env.out if m["addr"] == 0x1000 or (m["type"] == FIN_ACK and m["sslot"] == s0.slot)]
    assert kinds.count(FIN_ACK) == 1 and kinds[-1] == FIN_ACK, f"message order {kinds}"


@cocotb.test()
async def cancel_in_output_register(dut):
    """An ACK that waits in the output for control credit is withdrawn by the FIN or RCV_CANCEL that cancels it."""
    env = await make_env(dut, ready_chance=1.0, seed=28)
    env.post(sched=5, vertex=1, comm=5, rank=6, peer=50, tag=2, addr=0x1000)
    env.post(sched=5, vertex=2, comm=5, rank=6, peer=50, tag=3, addr=0x2000)
    await env.settle()
    s0, s1 = env.send_of(0x1000), env.send_of(0x2000)

    # stall the output, then let each send answer a request so its ACK waits in the register
    env.ready_chance = 0.0
    env.rcv_rdy(peer=50, comm=5, dst_rank=6, tag=2, rslot=3, rgen=0x7)
    await ClockCycles(dut.clk, 200)
    assert env.shown[-1][1]["type"] == ACK and env.shown[-1][1]["addr"] == 0x1000, "ACK(S0) not offered"
    env.log.info("ACK(S0) waits in the output, FIN(S0) arrives")
    env.fin(peer=50, sslot=s0.slot, sgen=s0.gen, rslot=3, rgen=0x7)
    await ClockCycles(dut.clk, 200)
    env.ready_chance = 1.0
    await env.settle()
    env.check()
    kinds = [m["type"] for m in env.out if m["sslot"] == s0.slot]
    assert kinds == [SND_RDY, FIN_ACK], f"S0 sent {[NAMES[k] for k in kinds]} after the FIN cancelled its ACK"

    env.ready_chance = 0.0
    start = len(env.out)
    env.rcv_rdy(peer=50, comm=5, dst_rank=6, tag=3, rslot=4, rgen=0x8)
    await ClockCycles(dut.clk, 200)
    assert env.shown[-1][1]["type"] == ACK and env.shown[-1][1]["addr"] == 0x2000, "ACK(S1) not offered"
    env.log.info("ACK(S1) waits in the output, RCV_CANCEL of its receive arrives")
    env.cancel(peer=50, rslot=4, rgen=0x8)
    await ClockCycles(dut.clk, 200)
    env.ready_chance = 1.0
    await env.settle()
    env.check()
    kinds = [m["type"] for m in env.out[start:]]
    assert kinds == [SND_RDY], f"S1 sent {[NAMES[k] for k in kinds]} after the cancel, expected one SND_RDY"
    assert s1.state == "unmatched"


@cocotb.test()
async def one_peer_many_sends(dut):
    """64 sends to one peer on one communicator, first with 64 tags, then with one tag."""
    env = await make_env(dut, ready_chance=0.8, seed=7)
    for i in range(64):
        env.post(sched=6, vertex=i, comm=7, rank=8, peer=60, tag=i, addr=0x10000 + 0x100 * i)
    for i in range(64):
        env.post(sched=7, vertex=i, comm=7, rank=8, peer=60, tag=1000, addr=0x20000 + 0x100 * i)
    await env.settle()
    for i in reversed(range(64)):
        env.rcv_rdy(peer=60, comm=7, dst_rank=8, tag=i, rslot=i, rgen=0x500)
    for i in range(64):
        env.rcv_rdy(peer=60, comm=7, dst_rank=8, tag=1000, rslot=100 + i, rgen=0x500)
    await env.settle()
    for i in range(64):
        s = env.send_of(0x20000 + 0x100 * i)
        assert s.rslot == 100 + i, "one-tag sends not answered in posting order"
    for s in list(env.model.sends):
        env.fin(peer=60, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
    await env.settle()
    env.check()
    assert not env.aborts, f"index full reported: {env.aborts}"
    assert sum(env.completions.values()) == 128


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def all_slots_in_use(dut):
    env = await make_env(dut, ready_chance=1.0, seed=8)
    for i in range(SLOTS + 1):
        env.post(sched=i % 64, vertex=i, comm=i % 64, rank=i % 5, peer=i % 7, tag=i, addr=0x100000 + 0x100 * i)
    for _ in range(SLOTS * 40):
        await RisingEdge(dut.clk)
        if env.done_posts == SLOTS:
            break
    await ClockCycles(dut.clk, 500)
    assert env.done_posts == SLOTS, f"{env.done_posts} posts taken"
    assert len(env.descs) == 1 and int(dut.snd_dsp_ready.value) == 0
    assert env.model.sent["SND_RDY"] == SLOTS
    # complete one send, which frees a slot for the last post
    s = env.send_of(0x100000 + 0x100 * 5)
    env.rcv_rdy(peer=s.peer, comm=s.comm, dst_rank=s.rank, tag=s.tag, rslot=1, rgen=0x501)
    await env.settle(ignore_descs=True)
    env.fin(peer=s.peer, sslot=s.slot, sgen=s.gen, rslot=1, rgen=0x501)
    await env.settle()
    env.check()
    last = env.send_of(0x100000 + 0x100 * SLOTS)
    assert last.slot == s.slot and (last.gen & 0xFF) == ((s.gen + 1) & 0xFF)
    assert not env.aborts


@cocotb.test()
async def control_backpressure(dut):
    """Inbox messages keep being taken while the control output is stalled."""
    env = await make_env(dut, ready_chance=0.0, seed=9)
    for i in range(32):
        env.post(sched=8, vertex=i, comm=8, rank=1, peer=70 + i % 4, tag=i % 8, addr=0x1000 * (i + 1))
    await ClockCycles(dut.clk, 2000)
    for i in range(200):
        env.rcv_rdy(peer=70 + i % 4, comm=8, dst_rank=1, tag=i % 8, rslot=i, rgen=0x500 + i % 3)
    await ClockCycles(dut.clk, 20000)
    assert not env.msgs, f"{len(env.msgs)} inbox messages still waiting under back-pressure"
    assert not env.out and len(env.shown) == 1, "a stalled output offered more than one message or let one go"
    env.log.info("longest inbox wait %d cycles", env.msg_wait_max)
    env.ready_chance = 0.3
    await env.settle()
    env.check()


@cocotb.test()
async def abort_schedule(dut):
    env = await make_env(dut, ready_chance=0.8, seed=10)
    # schedule 9 aborts, schedule 10 keeps running
    for i in range(6):
        env.post(sched=9, vertex=i, comm=9, rank=2, peer=80, tag=1, addr=0x1000 * (i + 1))
    for i in range(3):
        env.post(sched=10, vertex=i, comm=9, rank=2, peer=80, tag=1, addr=0x10000 * (i + 1))
    await env.settle()
    sends = [env.send_of(0x1000 * (i + 1)) for i in range(6)]
    for i in range(4):
        env.rcv_rdy(peer=80, comm=9, dst_rank=2, tag=1, rslot=i, rgen=0x500)
    await env.settle()
    # one done with FIN_ACK owed, held by a stalled output
    env.ready_chance = 0.0
    await ClockCycles(dut.clk, 50)
    env.fin(peer=80, sslot=sends[0].slot, sgen=sends[0].gen, rslot=0, rgen=0x500)
    await ClockCycles(dut.clk, 300)
    dut.abt_aborting.value = 1 << 9
    await ClockCycles(dut.clk, 2000)
    env.model.abort(9)
    assert int(dut.snd_busy.value) >> 9 & 1, "busy fell while the FIN_ACK waits in the output"
    env.ready_chance = 0.7
    await env.settle()
    assert not (int(dut.snd_busy.value) >> 9 & 1), "busy still set after the abort drained"
    dut.abt_aborting.value = 0
    # late FIN for an aborted send is stale; schedule 10 still completes
    env.fin(peer=80, sslot=sends[2].slot, sgen=sends[2].gen, rslot=2, rgen=0x500)
    await env.settle()
    for s in list(env.model.sends):
        if s.state == "matched":
            env.fin(peer=80, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
    await env.settle()
    env.check()
    assert int(dut.snd_busy.value) >> 10 & 1


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def random_traffic(dut):
    await random_run(dut, seed=11, steps=1500, gap=40)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def random_traffic_shifted(dut):
    """The stimulus of random_traffic against a control ready pattern started 64 draws later."""
    await random_run(dut, seed=11, steps=1500, gap=40, ready_skip=64)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def random_traffic_shifted_twice(dut):
    """The stimulus of random_traffic against a control ready pattern started 128 draws later."""
    await random_run(dut, seed=11, steps=1500, gap=40, ready_skip=128)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def random_traffic_dense(dut):
    """Stimulus in consecutive cycles, so most ops meet the previous op's slot or key."""
    await random_run(dut, seed=12, steps=3000, gap=3, mapped=True)


async def random_run(dut, seed, steps, gap, mapped=False, ready_skip=0):
    """Random posts, requests, finishes and cancels. With `mapped`, every rank of a communicator is one
    peer, as the rank map makes it, and a RCV_RDY comes from the peer of the rank it names."""
    env = await make_env(dut, ready_chance=0.5, seed=seed, ready_skip=ready_skip)
    rng = random.Random(seed)
    addr = 0x100000
    rgen = {}

    for step in range(steps):
        choice = rng.random()
        if choice < 0.3:
            addr += 0x100
            sched, comm, rank = rng.randrange(4), rng.randrange(2), rng.randrange(2)
            peer = 2 * comm + rank if mapped else rng.randrange(2)
            env.post(sched=sched, vertex=step, comm=comm, rank=rank, peer=peer, tag=rng.randrange(3), addr=addr)
        elif choice < 0.6:
            r = rng.randrange(16)
            rgen[r] = rgen.get(r, 0x500) + (1 if rng.random() < 0.5 else 0)
            kind = rng.random()
            if mapped:
                comm, rank = rng.randrange(2), rng.randrange(2)
                peer = 2 * comm + rank
            else:
                peer, comm, rank = rng.randrange(2), rng.randrange(2), rng.randrange(2)
            env.rcv_rdy(peer=peer, comm=comm, dst_rank=rank,
                        tag=rng.randrange(3), rslot=r, rgen=rgen[r], any_tag=kind < 0.2,
                        any_source=0.2 <= kind < 0.35)
        elif choice < 0.85:
            named = [s for s in env.model.sends if s.slot is not None]
            if named:
                s = rng.choice(named)
                r = rng.randrange(16) if rng.random() < 0.3 or s.rslot is None else s.rslot
                g = rgen.get(r, 0x500) if s.rslot != r else s.rgen
                sgen = s.gen if rng.random() < 0.9 else s.gen ^ 2
                env.fin(peer=s.peer, sslot=s.slot, sgen=sgen, rslot=r, rgen=g)
        elif choice < 0.9:
            r = rng.randrange(16)
            env.cancel(peer=rng.randrange(4) if mapped else rng.randrange(2), rslot=r, rgen=rgen.get(r, 0x500))
        else:
            env.ready_chance = rng.choice([0.0, 0.2, 0.9])
        await ClockCycles(dut.clk, rng.randrange(1, gap))
    env.ready_chance = 0.6
    await env.settle()
    env.check()
    assert env.model.sent["FIN_ACK"] > 20 and env.model.sent["ACK"] > 20


def intake_rate(env, start, label):
    """Intakes per cycle from the first to the last intake after `start`, and report it."""
    cycles = [cycle for cycle, _ in env.intakes[start:]]
    assert len(cycles) > 8, f"{label}: only {len(cycles)} intakes"
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    env.log.info("%s: %d intakes in %d cycles, %.3f per cycle (one every %.2f cycles)", label, len(cycles),
                 cycles[-1] - cycles[0], rate, 1 / rate)
    return rate


async def rate_stages(dut, peers, seed):
    """Posts, then answers with posts, then finishes with answers, each stage a back-to-back stream."""
    env = await make_env(dut, ready_chance=1.0, seed=seed)
    count = 192
    rates = {}

    def send_fields(i, base):
        return dict(sched=i % 8, vertex=i, comm=5, rank=i % peers, peer=100 + i % peers, tag=i % 6,
                    addr=base + 0x100 * i)

    # posts alone
    start = len(env.intakes)
    for i in range(count):
        env.post(**send_fields(i, 0x100000))
    await env.settle(cycles=100)
    rates["posts"] = intake_rate(env, start, f"{peers} peers, posts")

    # a specific RCV_RDY for every send, with a second batch of posts
    start = len(env.intakes)
    for i in range(count):
        f = send_fields(i, 0x100000)
        env.rcv_rdy(peer=f["peer"], comm=5, dst_rank=f["rank"], tag=f["tag"], rslot=i, rgen=0x500)
        env.post(**send_fields(i, 0x200000))
    await env.settle(cycles=100)
    rates["answers and posts"] = intake_rate(env, start, f"{peers} peers, RCV_RDY and posts")

    # FIN of the answered sends, with RCV_RDYs for the second batch
    start = len(env.intakes)
    for i in range(count):
        s = env.send_of(0x100000 + 0x100 * i)
        env.fin(peer=s.peer, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
        f = send_fields(i, 0x200000)
        env.rcv_rdy(peer=f["peer"], comm=5, dst_rank=f["rank"], tag=f["tag"], rslot=1000 + i, rgen=0x600)
    await env.settle(cycles=100)
    rates["finishes and answers"] = intake_rate(env, start, f"{peers} peers, FIN and RCV_RDY")
    env.check()
    assert sum(env.completions.values()) == count
    for label, rate in rates.items():
        assert rate >= 0.25, f"{peers} peers, {label}: {rate:.3f} intakes per cycle, below one every 4 cycles"


@cocotb.test()
async def sustained_rate_many_peers(dut):
    """Sustained intake of posts and inbound messages over 8 peers, one every 4 cycles."""
    await rate_stages(dut, peers=8, seed=21)


@cocotb.test()
async def sustained_rate_one_peer(dut):
    """The same streams with every send on one peer, so every op meets the last one's keys."""
    await rate_stages(dut, peers=1, seed=22)


@cocotb.test()
async def back_to_back_one_slot(dut):
    """Messages for one send slot arrive in consecutive issue slots."""
    env = await make_env(dut, ready_chance=0.0, seed=23)
    for i in range(4):
        env.post(sched=2, vertex=i, comm=3, rank=1, peer=7, tag=4, addr=0x1000 * (i + 1))
    env.ready_chance = 1.0
    await env.settle()
    s0 = env.send_of(0x1000)
    # S0 answers R1, then a FIN naming R2 (S0's SND_RDY started R2), its duplicate, and a request for R1 again
    env.rcv_rdy(peer=7, comm=3, dst_rank=1, tag=4, rslot=1, rgen=0x501)
    env.fin(peer=7, sslot=s0.slot, sgen=s0.gen, rslot=2, rgen=0x502)
    env.fin(peer=7, sslot=s0.slot, sgen=s0.gen, rslot=2, rgen=0x502)
    env.rcv_rdy(peer=7, comm=3, dst_rank=1, tag=4, rslot=3, rgen=0x503)
    await env.settle()
    env.check()
    assert s0.state == "done" or s0 not in env.model.sends
    # the request of R1 that S0 took went to S1, the next one to S2
    assert env.send_of(0x2000).rslot == 1 and env.send_of(0x3000).rslot == 3
    # a finish and a cancel of the same receive back to back
    s1 = env.send_of(0x2000)
    env.fin(peer=7, sslot=s1.slot, sgen=s1.gen, rslot=1, rgen=0x501)
    env.cancel(peer=7, rslot=3, rgen=0x503)
    env.cancel(peer=7, rslot=3, rgen=0x503)
    await env.settle()
    env.check()
    assert env.send_of(0x3000).state == "unmatched"
    assert env.stale == 0


@cocotb.test()
async def back_to_back_one_key(dut):
    """Posts and requests on one envelope alternate in consecutive issue slots."""
    env = await make_env(dut, ready_chance=1.0, seed=24)
    for i in range(40):
        env.post(sched=3, vertex=i, comm=4, rank=2, peer=9, tag=77, addr=0x10000 + 0x100 * i)
        env.rcv_rdy(peer=9, comm=4, dst_rank=2, tag=77, rslot=i, rgen=0x510)
    # requests that empty the list, then a post that must reuse the key at once
    for i in range(3):
        env.rcv_rdy(peer=9, comm=4, dst_rank=2, tag=77, rslot=100 + i, rgen=0x510)
    env.post(sched=3, vertex=50, comm=4, rank=2, peer=9, tag=77, addr=0x20000)
    env.rcv_rdy(peer=9, comm=4, dst_rank=2, tag=77, rslot=200, rgen=0x510)
    await env.settle()
    env.check()
    # whatever the interleaving of the two streams, the earliest send answers first
    taken = [env.send_of(0x10000 + 0x100 * i).rslot for i in range(40)]
    taken = [r for r in taken if r is not None]
    assert len(taken) >= 30 and taken == sorted(taken), f"sends of one envelope answered out of order: {taken}"
    for s in list(env.model.sends):
        env.fin(peer=9, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
    await env.settle()
    env.check()
    assert sum(env.completions.values()) == len([a for a in env.model.by_addr])


@cocotb.test()
async def fin_restarts_many(dut):
    """A FIN restarts 48 sends matched to its receive while other peers' messages keep being taken."""
    env = await make_env(dut, ready_chance=1.0, seed=25)
    many = 48
    for i in range(many):
        env.post(sched=4, vertex=i, comm=6, rank=1, peer=11, tag=i % 3, addr=0x10000 + 0x100 * i)
    for i in range(64):
        env.post(sched=5, vertex=i, comm=6, rank=2, peer=12, tag=5, addr=0x40000 + 0x100 * i)
    await env.settle()
    # duplicate ANY_TAG requests of one receive R match every send of peer 11 to it
    for _ in range(many):
        env.rcv_rdy(peer=11, comm=6, dst_rank=1, tag=0, rslot=9, rgen=0x520, any_tag=True)
    await env.settle()
    matched = [env.send_of(0x10000 + 0x100 * i) for i in range(many)]
    assert all(s.state == "matched" and s.rslot == 9 for s in matched)
    # R was started by the first send: the other 47 restart while peer 12 keeps talking
    first = matched[0]
    start = len(env.intakes)
    env.fin(peer=11, sslot=first.slot, sgen=first.gen, rslot=9, rgen=0x520)
    for i in range(64):
        env.rcv_rdy(peer=12, comm=6, dst_rank=2, tag=5, rslot=300 + i, rgen=0x530)
    await env.settle()
    env.check()
    assert all(s.state == "unmatched" for s in matched[1:])
    fin_cycle = env.intakes[start][0]
    others = [cycle for cycle, peer in env.intakes[start + 1:]]
    last_restart = max(cycle for cycle, _ in env.intakes[start:])
    env.log.info("FIN at cycle %d, %d requests of peer 12 taken by cycle %d (the 47 restarts share issue slots)",
                 fin_cycle, len(others), last_restart)
    assert len(others) == 64
    # every request of peer 12 went in while the walk was running, not after it
    assert others[0] - fin_cycle <= 16, f"first request of another peer waited {others[0] - fin_cycle} cycles"
    for s in list(env.model.sends):
        if s.state == "matched":
            env.fin(peer=s.peer, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
    await env.settle()
    env.check()


@cocotb.test()
async def wildcard_answered_by_snd_rdy(dut):
    """ANY_SOURCE and ANY_TAG requests get a new SND_RDY, never an ACK, and the send keeps the flags."""
    env = await make_env(dut, ready_chance=1.0, seed=26)
    for i in range(4):
        env.post(sched=6, vertex=i, comm=8, rank=3, peer=13, tag=20 + i, addr=0x1000 * (i + 1))
    await env.settle()
    env.rcv_rdy(peer=13, comm=8, dst_rank=3, tag=21, rslot=40, rgen=0x540, any_source=True)
    env.rcv_rdy(peer=13, comm=8, dst_rank=3, tag=0, rslot=41, rgen=0x541, any_tag=True)
    await env.settle()
    env.check()
    assert env.model.sent["ACK"] == 0 and env.model.sent["SND_RDY"] == 6
    s1, s0 = env.send_of(0x2000), env.send_of(0x1000)
    assert (s1.rslot, s1.wild, s1.any_tag) == (40, True, False)
    assert (s0.rslot, s0.wild, s0.any_tag) == (41, True, True)
    # S1's SND_RDY started another receive: the wildcard request of R40 is answered again by SND_RDY
    env.post(sched=6, vertex=9, comm=8, rank=3, peer=13, tag=21, addr=0x9000)
    await env.settle()
    env.fin(peer=13, sslot=s1.slot, sgen=s1.gen, rslot=50, rgen=0x550)
    await env.settle()
    env.check()
    again = env.send_of(0x9000)
    assert (again.state, again.rslot, again.wild) == ("matched", 40, True)
    assert env.model.sent["ACK"] == 0


@cocotb.test()
async def cancel_from_one_peer(dut):
    """RCV_CANCEL restarts only the sends of its own peer matched to the named receive and generation."""
    env = await make_env(dut, ready_chance=0.0, seed=27)
    for i in range(3):
        env.post(sched=7, vertex=i, comm=9, rank=1, peer=21, tag=1, addr=0x1000 * (i + 1))
        env.post(sched=7, vertex=10 + i, comm=9, rank=2, peer=22, tag=1, addr=0x10000 * (i + 1))
    env.ready_chance = 1.0
    await env.settle()
    # both peers' copies of an ANY_SOURCE receive (slot 5) and one older generation
    env.rcv_rdy(peer=21, comm=9, dst_rank=1, tag=1, rslot=5, rgen=0x560, any_source=True)
    env.rcv_rdy(peer=22, comm=9, dst_rank=2, tag=1, rslot=5, rgen=0x560, any_source=True)
    env.rcv_rdy(peer=21, comm=9, dst_rank=1, tag=1, rslot=5, rgen=0x55F)
    await env.settle()
    # a stalled output keeps the restarted SND_RDY owed, then the cancel and a duplicate arrive
    env.ready_chance = 0.0
    env.cancel(peer=21, rslot=5, rgen=0x560)
    env.cancel(peer=21, rslot=5, rgen=0x560)
    env.cancel(peer=21, rslot=6, rgen=0x560)
    await ClockCycles(dut.clk, 400)
    env.ready_chance = 1.0
    await env.settle()
    env.check()
    assert env.send_of(0x1000).state == "unmatched"
    assert env.send_of(0x2000).state == "matched" and env.send_of(0x2000).rgen == 0x55F
    assert env.send_of(0x10000).state == "matched"
    assert env.unmatched == 0


@cocotb.test()
async def wildcard_answer_meets_pending_snd_rdy(dut):
    """An ANY_SOURCE request taken while the send's first SND_RDY waits for credit leaves one SND_RDY."""
    env = await make_env(dut, ready_chance=0.0, seed=29)
    for delay in range(8):
        addr = 0x1000 * (delay + 1)
        env.post(sched=6, vertex=delay, comm=8, rank=3, peer=13, tag=40 + delay, addr=addr)
        await ClockCycles(dut.clk, 100)
        assert env.shown[-1][1]["type"] == SND_RDY and env.shown[-1][1]["addr"] == addr, "SND_RDY not offered"

        # credit returns a few cycles after the request was taken
        start = len(env.out)
        env.rcv_rdy(peer=13, comm=8, dst_rank=3, tag=40 + delay, rslot=60 + delay, rgen=0x560, any_source=True)
        for _ in range(1000):
            if not env.msgs:
                break
            await RisingEdge(dut.clk)
        assert not env.msgs, "ANY_SOURCE RCV_RDY not taken"
        await ClockCycles(dut.clk, delay)
        env.ready_chance = 1.0
        await env.settle()
        env.check()
        s = env.send_of(addr)
        kinds = [NAMES[m["type"]] for m in env.out[start:]]
        assert kinds == ["SND_RDY"], f"credit {delay} cycles after the request: {kinds}, expected one SND_RDY"
        assert (s.state, s.rslot, s.wild) == ("matched", 60 + delay, True)
        env.ready_chance = 0.0
    env.log.info("one SND_RDY for each of 8 requests met by a waiting SND_RDY")


@cocotb.test()
async def fin_ack_keeps_its_run(dut):
    """FIN_ACKs held for control credit until the next runs of their schedule have started leave with the
    run their sends were posted in, from the output register and from the pending queue alike."""
    env = await make_env(dut, ready_chance=1.0, seed=30)
    assert env.has_run, "the send engine takes no run number and gives none with its control messages"
    sched, other = 11, 12
    env.runs[sched] = 254
    for i in range(6):
        env.post(sched=sched, vertex=i, comm=10, rank=2, peer=90, tag=i, addr=0x1000 * (i + 1))
    env.post(sched=other, vertex=0, comm=10, rank=2, peer=90, tag=9, addr=0x9000)
    await env.settle()
    for i in range(6):
        env.rcv_rdy(peer=90, comm=10, dst_rank=2, tag=i, rslot=20 + i, rgen=0x570)
    env.rcv_rdy(peer=90, comm=10, dst_rank=2, tag=9, rslot=30, rgen=0x570)
    await env.settle()
    sends = [env.send_of(0x1000 * (i + 1)) for i in range(6)] + [env.send_of(0x9000)]
    assert all(s.state == "matched" for s in sends)

    env.log.info("no control credit: every send finishes and its FIN_ACK waits in the engine")
    env.ready_chance = 0.0
    for s in sends:
        env.fin(peer=90, sslot=s.slot, sgen=s.gen, rslot=s.rslot, rgen=s.rgen)
    await ClockCycles(dut.clk, 300)
    assert not env.msgs and sum(env.completions.values()) == 7, "the sends did not complete on their FINs"
    # the model counts a FIN_ACK as sent once it is offered, because its slot is freed then
    waiting = [x for x in env.model.sends if FIN_ACK in x.owe]
    assert len(waiting) == 6 and env.shown[-1][1]["type"] == FIN_ACK and int(dut.snd_ctl_valid.value), \
        "FIN_ACKs not held for credit"
    assert not [m for m in env.taken if m["type"] == FIN_ACK], "a FIN_ACK left without credit"

    env.log.info("runs 255 and 0 of schedule %d start and post a send each before credit returns", sched)
    for vertex, addr in ((10, 0x20000), (11, 0x30000)):
        env.next_run(sched)
        env.post(sched=sched, vertex=vertex, comm=10, rank=2, peer=90, tag=40 + vertex, addr=addr)
        await ClockCycles(dut.clk, 200)
    assert env.runs[sched] == 0
    env.ready_chance = 1.0
    await env.settle()
    env.check()
    fin_acks = [(m["sslot"], m["run"]) for m in env.taken if m["type"] == FIN_ACK]
    want = [(s.slot, 254 if s.sched == sched else env.runs[other]) for s in sends]
    assert sorted(fin_acks) == sorted(want), f"FIN_ACKs left as (slot, run) {fin_acks}, expected {want}"
    new = [(m["addr"], m["run"]) for m in env.taken if m["type"] == SND_RDY and m["addr"] in (0x20000, 0x30000)]
    assert new == [(0x20000, 255), (0x30000, 0)], f"SND_RDYs of the new runs left as {new}"
    env.log.info("7 FIN_ACKs kept their runs across two run changes; the new sends took runs 255 and 0")


def sent_since(env, start, *kinds):
    """(type name, send address) of every message of `kinds` that left after `start`."""
    return [(NAMES[m["type"]], m["addr"]) for m in env.out[start:] if m["type"] in kinds]


@cocotb.test()
async def restart_by_cancel_keeps_posting_order(dut):
    """A send restarted by RCV_CANCEL keeps its posting place, so the next request takes it ahead of a later post."""
    env = await make_env(dut, ready_chance=1.0, seed=31)
    for i, addr in enumerate((0x1000, 0x2000)):
        env.post(sched=2, vertex=i, comm=3, rank=1, peer=14, tag=6, addr=addr)
    await env.settle()
    first, later = env.send_of(0x1000), env.send_of(0x2000)

    # take the first send, then cancel its request
    env.rcv_rdy(peer=14, comm=3, dst_rank=1, tag=6, rslot=70, rgen=0x570)
    await env.settle()
    env.cancel(peer=14, rslot=70, rgen=0x570)
    await env.settle()
    env.check()
    assert first.state == "unmatched" and later.state == "unmatched"
    env.log.info("first send restarted by RCV_CANCEL, a new request follows")

    # answer a new request with the earliest posted send
    start = len(env.out)
    env.rcv_rdy(peer=14, comm=3, dst_rank=1, tag=6, rslot=71, rgen=0x571)
    await env.settle()
    seen = sent_since(env, start, ACK)
    assert seen == [("ACK", first.addr)], f"sent {seen} after the restart, expected ACK of the first send {first.addr:#x}"
    env.check()


@cocotb.test()
async def restart_by_fin_keeps_posting_order(dut):
    """A send restarted by the FIN of another send matched to its receive keeps its posting place."""
    env = await make_env(dut, ready_chance=1.0, seed=32)
    for i in range(3):
        env.post(sched=2, vertex=i, comm=3, rank=2, peer=15, tag=8, addr=0x1000 * (i + 1))
    await env.settle()
    first, second, third = (env.send_of(0x1000 * (i + 1)) for i in range(3))

    # match the first two sends to one receive with two copies of its request
    env.rcv_rdy(peer=15, comm=3, dst_rank=2, tag=8, rslot=80, rgen=0x580)
    env.rcv_rdy(peer=15, comm=3, dst_rank=2, tag=8, rslot=80, rgen=0x580)
    await env.settle()
    assert (first.rslot, second.rslot) == (80, 80)

    # finish the receive with the second send, which restarts the first
    env.fin(peer=15, sslot=second.slot, sgen=second.gen, rslot=80, rgen=0x580)
    await env.settle()
    env.check()
    assert first.state == "unmatched" and third.state == "unmatched"
    env.log.info("first send restarted by the FIN of the second, a new request follows")

    # answer a new request with the earliest posted send
    start = len(env.out)
    env.rcv_rdy(peer=15, comm=3, dst_rank=2, tag=8, rslot=81, rgen=0x581)
    await env.settle()
    seen = sent_since(env, start, ACK)
    assert seen == [("ACK", first.addr)], f"sent {seen} after the restart, expected ACK of the first send {first.addr:#x}"
    env.check()


@cocotb.test()
async def any_tag_restart_keeps_posting_order(dut):
    """The same order on the peer list: an ANY_TAG request after a restart takes the earliest posted send."""
    env = await make_env(dut, ready_chance=1.0, seed=33)
    for i in range(2):
        env.post(sched=3, vertex=i, comm=4, rank=3, peer=16, tag=1 + i, addr=0x1000 * (i + 1))
    await env.settle()
    first = env.send_of(0x1000)

    # take the first send with an ANY_TAG request, then cancel it
    env.rcv_rdy(peer=16, comm=4, dst_rank=3, tag=0, rslot=90, rgen=0x590, any_tag=True)
    await env.settle()
    assert (first.state, first.rslot) == ("matched", 90)
    env.cancel(peer=16, rslot=90, rgen=0x590)
    await env.settle()
    env.check()
    assert first.state == "unmatched"

    # answer a new ANY_TAG request with the earliest posted send
    start = len(env.out)
    env.rcv_rdy(peer=16, comm=4, dst_rank=3, tag=0, rslot=91, rgen=0x591, any_tag=True)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    assert seen == [("SND_RDY", first.addr)], f"sent {seen} after the restart, expected SND_RDY of the first send {first.addr:#x}"
    env.check()


@cocotb.test()
async def cancel_keyed_by_request_peer(dut):
    """A send taken by a request of another peer than its own is matched under the requesting peer, so only that
    peer's RCV_CANCEL restarts it."""
    env = await make_env(dut, ready_chance=1.0, seed=34)
    env.post(sched=4, vertex=0, comm=5, rank=1, peer=17, tag=3, addr=0x1000)
    await env.settle()
    send = env.send_of(0x1000)

    # take the send with a request from peer 18
    env.rcv_rdy(peer=18, comm=5, dst_rank=1, tag=3, rslot=100, rgen=0x5A0)
    await env.settle()
    env.check()
    assert (send.state, send.rpeer, send.rslot) == ("matched", 18, 100)

    # cancel the receive slot from the send's own peer, which holds no request there
    start = len(env.out)
    env.cancel(peer=17, rslot=100, rgen=0x5A0)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    assert not seen, f"RCV_CANCEL of peer 17 for a request of peer 18 was answered with {seen}"
    env.check()

    # cancel it from the requesting peer
    env.log.info("RCV_CANCEL of the requesting peer")
    env.cancel(peer=18, rslot=100, rgen=0x5A0)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    assert seen == [("SND_RDY", send.addr)], f"sent {seen} after RCV_CANCEL of peer 18, expected SND_RDY of the send"
    env.check()
    assert send.state == "unmatched" and env.unmatched == 0


@cocotb.test()
async def reanswer_keyed_by_request_peer(dut):
    """A request of peer 18 that a FIN hands to another send stays keyed by peer 18."""
    env = await make_env(dut, ready_chance=1.0, seed=35)
    for i in range(2):
        env.post(sched=4, vertex=i, comm=5, rank=2, peer=17, tag=4, addr=0x1000 * (i + 1))
    await env.settle()
    first, second = env.send_of(0x1000), env.send_of(0x2000)

    # take the first send with a request from peer 18
    env.rcv_rdy(peer=18, comm=5, dst_rank=2, tag=4, rslot=110, rgen=0x5B0)
    await env.settle()
    assert (first.state, first.rpeer, first.rslot) == ("matched", 18, 110)

    # finish the first send through another receive of peer 17, so the request goes to the second
    env.fin(peer=17, sslot=first.slot, sgen=first.gen, rslot=111, rgen=0x5B1)
    await env.settle()
    env.check()
    assert (second.state, second.rpeer, second.rslot) == ("matched", 18, 110)
    env.log.info("request of peer 18 answered again by the second send")

    # cancel the receive slot from peer 17, which holds no request there
    start = len(env.out)
    env.cancel(peer=17, rslot=110, rgen=0x5B0)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    assert not seen, f"RCV_CANCEL of peer 17 for a request of peer 18 was answered with {seen}"
    env.check()

    # cancel it from the requesting peer
    env.cancel(peer=18, rslot=110, rgen=0x5B0)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    assert seen == [("SND_RDY", second.addr)], f"sent {seen} after RCV_CANCEL of peer 18, expected SND_RDY of the second send"
    env.check()
    assert second.state == "unmatched"


@cocotb.test()
async def request_right_behind_cross_peer_restart(dut):
    """A RCV_CANCEL of peer 18 restarts a send of peer 17 that peer 18's request took, and a RCV_RDY of peer 17
    for the send's rank, taken right behind it, must see the restart. The rank map gives that rank to peer 17,
    so the specification leaves no freedom here."""
    env = await make_env(dut, ready_chance=1.0, seed=36)
    env.post(sched=4, vertex=0, comm=5, rank=1, peer=17, tag=9, addr=0x1000)
    await env.settle()
    send = env.send_of(0x1000)

    # take the send with a request from peer 18
    env.rcv_rdy(peer=18, comm=5, dst_rank=1, tag=9, rslot=120, rgen=0x5C0)
    await env.settle()
    assert (send.state, send.rpeer, send.rslot) == ("matched", 18, 120)

    # cancel it from peer 18 with a request of peer 17 right behind
    start = len(env.out)
    env.cancel(peer=18, rslot=120, rgen=0x5C0)
    env.rcv_rdy(peer=17, comm=5, dst_rank=1, tag=9, rslot=121, rgen=0x5C1)
    await env.settle()
    seen = sent_since(env, start, SND_RDY, ACK)
    env.log.info("after the RCV_CANCEL and the request: %s, counter 5 at %d", seen, env.unmatched)
    assert ("ACK", send.addr) in seen and env.unmatched == 0, \
        f"sent {seen} with counter 5 at {env.unmatched}, expected ACK of the restarted send for R121"
    env.check()
    assert (send.state, send.rpeer, send.rslot) == ("matched", 17, 121)


def routes_since(env, start):
    """(type name, send slot, destination peer) of every message that left after `start`."""
    return [(NAMES[m["type"]], m["sslot"], m["peer"]) for m in env.out[start:]]


@cocotb.test()
async def seek_meets_request_of_other_peer(dut):
    """A send restarted by RCV_CANCEL rejoins its empty envelope list at once and seeks its place past the earlier
    sends of its peer list. A RCV_RDY of another peer that names the send's rank takes it from the envelope list
    while the seek runs, and the seek then ends. Two rounds, with the request 40 and 80 cycles after the cancel."""
    env = await make_env(dut, ready_chance=1.0, seed=37)
    own, other = 21, 22
    for i in range(12):
        env.post(sched=5, vertex=i, comm=6, rank=1, peer=own, tag=60, addr=0x1000 * (i + 1))
    for round_index, delay in enumerate((40, 80)):
        tag, rslot, rgen = 50 + round_index, 5 + round_index, 0x5D0 + round_index
        addr = 0x20000 * (round_index + 1)
        env.post(sched=5, vertex=20 + 2 * round_index, comm=6, rank=1, peer=own, tag=tag, addr=addr)
        env.post(sched=5, vertex=21 + 2 * round_index, comm=6, rank=1, peer=own, tag=70, addr=addr + 0x10000)
        await env.settle()
        send = env.send_of(addr)

        # take the send with a request of its own peer
        env.rcv_rdy(peer=own, comm=6, dst_rank=1, tag=tag, rslot=rslot, rgen=rgen)
        await env.settle()
        assert (send.state, send.rpeer, send.rslot) == ("matched", own, rslot)

        # cancel that request, and send one of the other peer while the restarted send seeks
        env.log.info("RCV_CANCEL of peer %d, and %d cycles later a request of peer %d for the same envelope", own,
                     delay, other)
        start = len(env.out)
        env.cancel(peer=own, rslot=rslot, rgen=rgen)
        while env.msgs:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, delay)
        env.rcv_rdy(peer=other, comm=6, dst_rank=1, tag=tag, rslot=rslot + 8, rgen=rgen)
        await env.settle()
        env.check()
        assert (send.state, send.rpeer, send.rslot) == ("matched", other, rslot + 8), f"restarted send ended as {send}"
        assert env.unmatched == 0, "the request of the other peer found no send"
        seen = sorted(routes_since(env, start))
        want = sorted([("SND_RDY", send.slot, own), ("ACK", send.slot, other)])
        assert seen == want, f"sent {seen}, expected {want}"

        # finish it from the requesting peer
        start = len(env.out)
        env.fin(peer=other, sslot=send.slot, sgen=send.gen, rslot=rslot + 8, rgen=rgen)
        await env.settle()
        env.check()
        assert routes_since(env, start) == [("FIN_ACK", send.slot, other)]
    assert all(env.send_of(0x1000 * (i + 1)).state == "unmatched" for i in range(12))


@cocotb.test()
async def reanswer_of_any_tag_request_holds_every_peer(dut):
    """A FIN through another receive hands an ANY_TAG request on to the next send of the peer list (sender rule 3,
    third step). Its wildcard answer opens a chain of one peer inside the FIN's chain, which keeps holding every
    peer, and a request of another peer for that send's envelope, taken right behind the FIN, finds no send."""
    env = await make_env(dut, ready_chance=1.0, seed=38)
    own, other = 17, 18
    for i in range(2):
        env.post(sched=4, vertex=i, comm=5, rank=2, peer=own, tag=1 + i, addr=0x1000 * (i + 1))
    await env.settle()
    first, second = env.send_of(0x1000), env.send_of(0x2000)
    env.rcv_rdy(peer=own, comm=5, dst_rank=2, tag=0, rslot=40, rgen=0x5E0, any_tag=True)
    await env.settle()
    assert (first.state, first.rslot, first.any_tag) == ("matched", 40, True)

    # FIN of the first send through R41, with a request and a post of the other peer right behind
    env.log.info("FIN(first, R41), then a request of peer %d for the second send's envelope", other)
    start = len(env.out)
    env.fin(peer=own, sslot=first.slot, sgen=first.gen, rslot=41, rgen=0x5E1)
    env.rcv_rdy(peer=other, comm=5, dst_rank=2, tag=2, rslot=50, rgen=0x5F0)
    env.post(sched=4, vertex=9, comm=5, rank=3, peer=other, tag=9, addr=0x9000)
    await env.settle()
    env.check()
    assert (second.state, second.rpeer, second.rslot, second.wild) == ("matched", own, 40, True), \
        f"the ANY_TAG request was not handed to the second send: {second}"
    assert env.unmatched == 1, f"counter 5 at {env.unmatched}, expected the request of peer {other} dropped"
    seen = sorted(routes_since(env, start))
    later = env.send_of(0x9000)
    want = sorted([("FIN_ACK", first.slot, own), ("SND_RDY", second.slot, own), ("SND_RDY", later.slot, other)])
    assert seen == want, f"sent {seen}, expected {want}"


@cocotb.test()
async def reply_to_requesting_peer(dut):
    """The rank map gives rank 1 to peer 17, and the requests and the FIN come from peer 18. ACK and FIN_ACK go
    to peer 18, which sent the request and the FIN, and every SND_RDY goes to peer 17, the peer of the send's
    rank, the one that answers a wildcard request of peer 18 included."""
    env = await make_env(dut, ready_chance=1.0, seed=39)
    own, other = 17, 18
    env.post(sched=4, vertex=0, comm=5, rank=1, peer=own, tag=3, addr=0x1000)
    env.post(sched=4, vertex=1, comm=5, rank=1, peer=own, tag=4, addr=0x2000)
    await env.settle()
    first, second = env.send_of(0x1000), env.send_of(0x2000)
    assert sorted(routes_since(env, 0)) == sorted([("SND_RDY", first.slot, own), ("SND_RDY", second.slot, own)])

    # specific request of peer 18
    env.log.info("specific RCV_RDY of peer %d", other)
    start = len(env.out)
    env.rcv_rdy(peer=other, comm=5, dst_rank=1, tag=3, rslot=60, rgen=0x5A0)
    await env.settle()
    assert routes_since(env, start) == [("ACK", first.slot, other)], f"sent {routes_since(env, start)}"

    # ANY_SOURCE request of peer 18, then its RCV_CANCEL
    env.log.info("ANY_SOURCE RCV_RDY of peer %d and its RCV_CANCEL", other)
    start = len(env.out)
    env.rcv_rdy(peer=other, comm=5, dst_rank=1, tag=4, rslot=61, rgen=0x5A1, any_source=True)
    await env.settle()
    assert routes_since(env, start) == [("SND_RDY", second.slot, own)], f"sent {routes_since(env, start)}"
    start = len(env.out)
    env.cancel(peer=other, rslot=61, rgen=0x5A1)
    await env.settle()
    assert routes_since(env, start) == [("SND_RDY", second.slot, own)], f"sent {routes_since(env, start)}"

    # FIN of peer 18
    env.log.info("FIN of peer %d", other)
    start = len(env.out)
    env.fin(peer=other, sslot=first.slot, sgen=first.gen, rslot=60, rgen=0x5A0)
    await env.settle()
    assert routes_since(env, start) == [("FIN_ACK", first.slot, other)], f"sent {routes_since(env, start)}"
    env.check()

    # specific request of peer 18 while the SND_RDY of a new send waits for credit in the output
    env.log.info("specific RCV_RDY of peer %d while the new send's SND_RDY waits for credit", other)
    env.ready_chance = 0.0
    start = len(env.out)
    env.post(sched=4, vertex=2, comm=5, rank=1, peer=own, tag=5, addr=0x3000)
    await ClockCycles(dut.clk, 100)
    assert env.shown[-1][1]["type"] == SND_RDY and env.shown[-1][1]["addr"] == 0x3000, "SND_RDY not offered"
    env.rcv_rdy(peer=other, comm=5, dst_rank=1, tag=5, rslot=62, rgen=0x5A2)
    await ClockCycles(dut.clk, 100)
    env.ready_chance = 1.0
    await env.settle()
    env.check()
    third = env.send_of(0x3000)
    seen = sorted(routes_since(env, start))
    want = sorted([("SND_RDY", third.slot, own), ("ACK", third.slot, other)])
    assert seen == want, f"sent {seen}, expected {want}"
    assert (third.state, third.rpeer, third.rslot) == ("matched", other, 62)
