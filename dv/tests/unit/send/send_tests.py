"""Send protocol engine unit tests against the sender rule model."""

import logging
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from mdo_defs import D
from send_model import (ACK, FIN, FIN_ACK, RCV_CANCEL, RCV_RDY, SND_RDY, SenderModel, decode_msg, make_desc,
                        make_msg)

INCARNATION = 5
SLOTS = 4096


class SendEnv:
    """Drives descriptors and inbox messages, takes control messages and completions, and checks the model."""

    def __init__(self, dut, ready_chance=1.0, seed=1):
        self.dut = dut
        self.log = logging.getLogger("send")
        self.rng = random.Random(seed)
        self.model = SenderModel(INCARNATION, self.log)
        self.ready_chance = ready_chance
        self.descs = deque()
        self.msgs = deque()
        self.cycle = 0
        self.ctl_prev_valid = 0
        self.ctl_prev_taken = 0
        self.out = []
        self.stale = 0
        self.unmatched = 0
        self.aborts = []
        self.completions = Counter()
        self.msg_wait = 0
        self.msg_wait_max = 0
        self.done_posts = 0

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
            await ReadOnly()
            self.cycle += 1
            # a control message that became visible is committed
            valid = int(dut.snd_ctl_valid.value)
            if valid and (not self.ctl_prev_valid or self.ctl_prev_taken):
                data = int(dut.snd_ctl_data.value)
                self.out.append(decode_msg(data))
                self.model.outbound(data, int(dut.snd_ctl_peer.value), int(dut.snd_ctl_sched.value))
            taken = valid and int(dut.xp_snd_ctl_ready.value)
            self.ctl_prev_valid, self.ctl_prev_taken = valid, taken
            # completions
            if int(dut.snd_cpl_valid.value) and int(dut.rsv_snd_cpl_ready.value):
                self.completions[(int(dut.snd_cpl_sched.value), int(dut.snd_cpl_vertex.value))] += 1
            # descriptor taken at the next edge
            if int(dut.dsp_snd_valid.value) and int(dut.snd_dsp_ready.value):
                desc = self.descs.popleft()
                sched = (desc >> D.DSC_SCHED_LSB) & 63
                if not (int(dut.abt_aborting.value) >> sched) & 1:
                    self.model.post(desc)
                self.done_posts += 1
            # inbox message taken at the next edge
            if int(dut.xp_snd_msg_valid.value):
                if int(dut.snd_msg_ready.value):
                    data, peer = self.msgs.popleft()
                    self.model.inbound(data, peer)
                    self.msg_wait = 0
                else:
                    self.msg_wait += 1
                    self.msg_wait_max = max(self.msg_wait_max, self.msg_wait)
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
            assert spent < limit, f"engine did not settle: owed {self.model.owed()}"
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


async def make_env(dut, ready_chance=1.0, seed=1):
    env = SendEnv(dut, ready_chance, seed)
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
    # R1 was started by S0's announcement: S1 restarts, S0's request R0 goes to S2
    env.fin(peer=30, sslot=s0.slot, sgen=s0.gen, rslot=101, rgen=0x511)
    await env.settle()
    env.check()
    assert s1.state == "unmatched" and s2.state == "matched" and s2.rslot == 100
    # RCV_CANCEL of R0 restarts S2
    env.cancel(peer=30, rslot=100, rgen=0x510)
    await env.settle()
    env.check()
    assert s2.state == "unmatched"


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
    assert len([m for m in env.out]) == 1, "more than one message left a stalled output"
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
    env = await make_env(dut, ready_chance=0.5, seed=11)
    rng = random.Random(11)
    addr = 0x100000
    rgen = {}
    for step in range(1500):
        choice = rng.random()
        if choice < 0.3:
            addr += 0x100
            env.post(sched=rng.randrange(4), vertex=step, comm=rng.randrange(2), rank=rng.randrange(2),
                     peer=rng.randrange(2), tag=rng.randrange(3), addr=addr)
        elif choice < 0.6:
            r = rng.randrange(16)
            rgen[r] = rgen.get(r, 0x500) + (1 if rng.random() < 0.5 else 0)
            kind = rng.random()
            env.rcv_rdy(peer=rng.randrange(2), comm=rng.randrange(2), dst_rank=rng.randrange(2),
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
            env.cancel(peer=rng.randrange(2), rslot=r, rgen=rgen.get(r, 0x500))
        else:
            env.ready_chance = rng.choice([0.0, 0.2, 0.9])
        await ClockCycles(dut.clk, rng.randrange(1, 40))
    env.ready_chance = 0.6
    await env.settle()
    env.check()
    assert env.model.sent["FIN_ACK"] > 20 and env.model.sent["ACK"] > 20
