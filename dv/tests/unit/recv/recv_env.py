"""Port models of the matcher, transport, mover and resolver around the receive engine, and the receiver rules."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mdo_defs import D

PIECE = 2048
SLOTS = 4096
INIT_LIMIT = 4096
INIT_BOUND = 4096 + 64
SCHEDS = 64
RUN_BITS = 8
ABORT_BOUND = 2 * 4096 + 512
ELEMENT_BYTES = {D.FMT_FP32: 4, D.FMT_BF16: 2, D.FMT_FP16: 2, D.FMT_E4M3: 1, D.FMT_E5M2: 1,
                 D.FMT_INT32: 4, D.FMT_FP64: 8, D.FMT_INT64: 8}


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pieces_of(local, remote, length, operand=None):
    """Pieces as the specification cuts them: at most 2 KB, split at every 2 KB boundary of the
    local buffer and, for a reduce, of the operand buffer as well."""
    out = []
    while length > 0:
        size = min(PIECE - local % PIECE, length)
        if operand is not None:
            size = min(size, PIECE - operand % PIECE)
            operand += size
        out.append((local, remote, size))
        local += size
        remote += size
        length -= size
    return out


def message(kind, comm=0, src=0, dst=0, tag=0, sslot=0, sgen=0, rslot=0, rgen=0, length=0, addr=0):
    value = kind << D.MSG_TYPE_LSB
    value |= comm << D.MSG_COMM_LSB
    value |= src << D.MSG_SRC_RANK_LSB
    value |= dst << D.MSG_DST_RANK_LSB
    value |= tag << D.MSG_TAG_LSB
    value |= sslot << D.MSG_SND_SLOT_LSB
    value |= sgen << D.MSG_SND_GEN_LSB
    value |= rslot << D.MSG_RCV_SLOT_LSB
    value |= rgen << D.MSG_RCV_GEN_LSB
    value |= length << D.MSG_LENGTH_LSB
    value |= addr << D.MSG_ADDR_LSB
    return value


def decode(value):
    return {
        "type": field(value, D.MSG_TYPE_LSB, 4),
        "flags": field(value, 4, 3),
        "comm": field(value, D.MSG_COMM_LSB, 6),
        "src": field(value, D.MSG_SRC_RANK_LSB, 16),
        "dst": field(value, D.MSG_DST_RANK_LSB, 16),
        "tag": field(value, D.MSG_TAG_LSB, 32),
        "sslot": field(value, D.MSG_SND_SLOT_LSB, 12),
        "sgen": field(value, D.MSG_SND_GEN_LSB, 12),
        "rslot": field(value, D.MSG_RCV_SLOT_LSB, 12),
        "rgen": field(value, D.MSG_RCV_GEN_LSB, 12),
        "length": field(value, D.MSG_LENGTH_LSB, 32),
        "addr": field(value, D.MSG_ADDR_LSB, 64),
    }


class Recv:
    """One receive operation as the dispatcher hands it out."""

    def __init__(self, sched, vertex, comm, rank, peer, tag, length, addr_b, addr_a=0, reduce=False,
                 fmt=0, op=0, sat=0, any_source=0, any_tag=0, local_rank=0):
        self.sched, self.vertex, self.comm, self.rank, self.peer, self.tag = sched, vertex, comm, rank, peer, tag
        self.length, self.addr_a, self.addr_b = length, addr_a, addr_b
        self.reduce, self.fmt, self.op, self.sat = reduce, fmt, op, sat
        self.any_source, self.any_tag = any_source, any_tag
        self.local_rank = local_rank
        self.slot = None
        self.post_cycle = 0
        self.send = None
        self.run = None

    def accepts(self, comm, src, tag):
        return comm == self.comm and (self.any_source or src == self.rank) and (self.any_tag or tag == self.tag)

    def desc(self):
        v = self.sched << D.DSC_SCHED_LSB
        v |= self.vertex << D.DSC_VERTEX_LSB
        v |= (D.OPC_RECV_REDUCE if self.reduce else D.OPC_RECV) << D.DSC_OPCODE_LSB
        v |= self.fmt << D.DSC_FORMAT_LSB
        v |= self.op << D.DSC_OPERATOR_LSB
        v |= self.sat << D.DSC_SATURATE_BIT
        v |= self.any_source << D.DSC_ANY_SOURCE_BIT
        v |= self.any_tag << D.DSC_ANY_TAG_BIT
        v |= self.comm << D.DSC_COMM_LSB
        v |= self.rank << D.DSC_RANK_LSB
        v |= self.peer << D.DSC_PEER_LSB
        v |= self.tag << D.DSC_TAG_LSB
        v |= self.length << D.DSC_LENGTH_LSB
        v |= self.addr_a << D.DSC_ADDR_A_LSB
        v |= self.addr_b << D.DSC_ADDR_B_LSB
        v |= self.local_rank << D.DSC_LOCAL_RANK_LSB
        return v


class ReceiverRules:
    """Receiver rules 1, 2 and 5 of the rendezvous protocol, applied in the order the bench delivers events."""

    def __init__(self):
        self.posted = []
        self.started = {}

    def post(self, recv):
        self.posted.append(recv)

    def announce(self, peer, m):
        key = (peer, m["sslot"], m["sgen"])
        if key in self.started:
            return "duplicate"
        for recv in self.posted:
            if recv.accepts(m["comm"], m["src"], m["tag"]):
                self.posted.remove(recv)
                self.started[key] = recv
                recv.send = dict(m, peer=peer)
                return recv
        return "unmatched"

    def unpost(self, recv):
        if recv in self.posted:
            self.posted.remove(recv)

    def finish(self, recv):
        key = (recv.send["peer"], recv.send["sslot"], recv.send["sgen"])
        self.started.pop(key, None)


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rules = ReceiverRules()
        self.incarnation = 5
        self.aborting = 0
        # dispatcher side
        self.dsp_queue = deque()
        self.dsp_current = None
        self.dsp_taken = []
        self.backs = []
        # matcher model
        self.mat_posted = []
        self.mat_results = []
        self.mat_next_free = 0
        self.mat_gap = 3
        self.mat_latency = 8
        self.mat_refuse_tags = set()
        self.posts = []
        self.post_dones = []
        self.matches = []
        self.unposts = []
        self.decisions = []
        # inbound messages
        self.msg_queue = deque()
        self.msg_current = None
        self.msg_taken = []
        # transport model
        self.ctl_ready_p = 0.7
        # Control credit: None leaves only ctl_ready_p, a count takes one per
        # message and returns it after ctl_credit_delay cycles (None keeps it).
        self.ctl_credit = None
        self.ctl_credit_delay = None
        self.ctl_credit_due = []
        # with a credit count, the credit runs out once a message of this type is taken
        self.ctl_stop_type = None
        self.ctl = []
        self.rd_ready_p = 0.8
        self.credits = 24
        self.rd_out = 0
        self.reads = []
        self.auto_complete = True
        self.rd_done_due = []
        self.wdone_due = []
        self.held_pieces = []
        # beats of an erroring read reach the mover: None at random, or always / never
        self.error_forward = None
        self.wr_delay = (2, 30)
        self.has_forwarded = hasattr(dut, "xp_rcv_rd_done_forwarded")
        self.has_done_chunk = hasattr(dut, "xp_rcv_rd_done_chunk")
        self.rd_done_log = []
        self.wdone_log = []
        self.error_slots = set()
        # mover model
        self.chunk_ready_p = 0.6
        self.chunk_free_ids = list(range(64))
        self.chunks = []
        self.chunk_frees = []
        # resolver
        self.cpl_ready_p = 0.7
        self.cpls = []
        # communicator table and rank map behind the loader's lookup ports
        self.comm_table = {}
        self.rankmap = {}
        self.loader_busy_p = 0.2
        self.comm_reads = []
        self.rankmap_reads = []
        self.comm_due = None
        self.rankmap_due = None
        self.loader_comm = False
        self.loader_rankmap = False
        # unit reports
        self.aborts = []
        self.stale = 0
        self.unmatched = 0
        self.busy = 0
        self.init_cycle = None
        self.reset_cycle = None
        # every schedule starts at a run of its own, so a message that takes another's shows
        self.has_run = hasattr(dut, "hq_run_number")
        runs = random.Random(seed + 1000)
        self.runs = [runs.randrange(1 << RUN_BITS) for _ in range(SCHEDS)]

    def packed_runs(self):
        return sum(run << (RUN_BITS * sched) for sched, run in enumerate(self.runs))

    def next_run(self, sched):
        self.runs[sched] = (self.runs[sched] + 1) % (1 << RUN_BITS)

    # ---------------------------------------------------------------- running
    async def start(self):
        dut = self.dut
        for name in ("dsp_rcv_valid", "mat_post_ready", "mat_post_done_valid", "mat_match_ready",
                     "mat_decision_valid", "mat_unpost_ready", "xp_rcv_msg_valid", "xp_rcv_ctl_ready",
                     "xp_rcv_rd_ready", "xp_rcv_rd_done_valid", "mov_wdone_valid", "mov_chunk_ready",
                     "rsv_rcv_cpl_ready", "abt_aborting"):
            getattr(dut, name).value = 0
        if self.has_forwarded:
            dut.xp_rcv_rd_done_forwarded.value = 0
        if self.has_done_chunk:
            dut.xp_rcv_rd_done_chunk.value = 0
        for name in ("ldr_comm_rd_valid", "csr_comm_rd_size", "csr_comm_rd_base", "ldr_rankmap_rd_valid",
                     "csr_rankmap_rd_peer"):
            getattr(dut, name).value = 0
        dut.csr_incarnation.value = self.incarnation
        if self.has_run:
            dut.hq_run_number.value = self.packed_runs()
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        cocotb.start_soon(self._run())
        await self.cycles(3)
        dut.rst_n.value = 1
        for _ in range(INIT_BOUND):
            await self.cycles(1)
            if self.init_cycle is not None:
                break
        assert self.init_cycle is not None, "rcv_init_done did not rise within the clearing bound"
        # cycle 1 is the first cycle after the reset release
        rise = self.init_cycle - self.reset_cycle + 1
        self.dut._log.info("init done in cycle %d after reset", rise)
        assert rise <= INIT_LIMIT, f"rcv_init_done rose in cycle {rise} after reset, over {INIT_LIMIT}"

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, predicate, limit=4000, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await self.cycles(1)
        raise AssertionError(f"timed out waiting for {what}")

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()

    # ---------------------------------------------------------------- drive
    def _drive(self):
        dut = self.dut
        rng = self.rng
        dut.abt_aborting.value = self.aborting
        if self.has_run:
            dut.hq_run_number.value = self.packed_runs()
        # dispatcher
        if self.dsp_current is None and self.dsp_queue:
            self.dsp_current = self.dsp_queue.popleft()
        dut.dsp_rcv_valid.value = int(self.dsp_current is not None)
        if self.dsp_current is not None:
            dut.dsp_rcv_desc.value = self.dsp_current.desc()
        # inbound messages
        if self.msg_current is None and self.msg_queue:
            self.msg_current = self.msg_queue.popleft()
        dut.xp_rcv_msg_valid.value = int(self.msg_current is not None)
        if self.msg_current is not None:
            dut.xp_rcv_msg_data.value = self.msg_current[0]
            dut.xp_rcv_msg_peer.value = self.msg_current[1]
        # matcher: one request every few cycles, results after a fixed latency
        post_ready = match_ready = unpost_ready = 0
        if self.cycle >= self.mat_next_free:
            pick = [n for n in ("post", "match", "unpost") if int(getattr(dut, f"rcv_{n}_valid").value)]
            if pick:
                choice = rng.choice(pick)
                post_ready = int(choice == "post")
                match_ready = int(choice == "match")
                unpost_ready = int(choice == "unpost")
        dut.mat_post_ready.value = post_ready
        dut.mat_match_ready.value = match_ready
        dut.mat_unpost_ready.value = unpost_ready
        dut.mat_post_done_valid.value = 0
        dut.mat_decision_valid.value = 0
        due = [r for r in self.mat_results if r[0] == self.cycle]
        for result in due:
            self.mat_results.remove(result)
            if result[1] == "post":
                dut.mat_post_done_valid.value = 1
                dut.mat_post_done_ok.value = result[2]
                dut.mat_post_done_slot.value = result[3]
                self.post_dones.append((self.cycle, result[2], result[3]))
            else:
                dut.mat_decision_valid.value = 1
                dut.mat_decision_found.value = result[2]
                dut.mat_decision_slot.value = result[3]
                dut.mat_decision_id.value = result[4]
                self.decisions.append((self.cycle, result[2], result[3], result[4]))
        # transport
        if self.ctl_credit is not None:
            returned = [c for c in self.ctl_credit_due if c <= self.cycle]
            for c in returned:
                self.ctl_credit_due.remove(c)
            self.ctl_credit += len(returned)
        credit = self.ctl_credit is None or self.ctl_credit > 0
        dut.xp_rcv_ctl_ready.value = int(credit and rng.random() < self.ctl_ready_p)
        dut.xp_rcv_rd_ready.value = int(self.rd_out < self.credits and rng.random() < self.rd_ready_p)
        dut.xp_rcv_rd_done_valid.value = 0
        ready = [p for p in self.rd_done_due if p["rd_due"] <= self.cycle]
        if ready:
            piece = min(ready, key=lambda p: p["rd_due"])
            self.rd_done_due.remove(piece)
            # The transport interface drops beats of an aborting schedule, and a read that
            # fails delivers all its beats or none.
            if (self.aborting >> piece["sched"]) & 1:
                forwarded = False
            elif not piece["error"]:
                forwarded = True
            elif self.error_forward is None:
                forwarded = rng.random() < 0.5
            else:
                forwarded = self.error_forward
            piece["forwarded"] = forwarded
            dut.xp_rcv_rd_done_valid.value = 1
            dut.xp_rcv_rd_done_slot.value = piece["slot"]
            dut.xp_rcv_rd_done_error.value = int(piece["error"])
            if self.has_forwarded:
                dut.xp_rcv_rd_done_forwarded.value = int(forwarded)
            if self.has_done_chunk:
                # the chunk field means nothing for a plain receive, so it carries noise there
                chunk = piece["chunk"] if piece["chunk"] is not None else rng.randrange(64)
                dut.xp_rcv_rd_done_chunk.value = chunk
            piece["rd_cycle"] = self.cycle
            self.rd_done_log.append((self.cycle, piece["slot"], piece["error"]))
            self.rd_out -= 1
            if forwarded:
                piece["wr_due"] = self.cycle + rng.randint(*self.wr_delay)
                self.wdone_due.append(piece)
        dut.mov_wdone_valid.value = 0
        ready = [p for p in self.wdone_due if p["wr_due"] <= self.cycle]
        if ready:
            piece = min(ready, key=lambda p: p["wr_due"])
            self.wdone_due.remove(piece)
            dut.mov_wdone_valid.value = 1
            dut.mov_wdone_owner.value = 0
            dut.mov_wdone_id.value = piece["slot"]
            dut.mov_wdone_error.value = 0
            piece["wr_cycle"] = self.cycle
            self.wdone_log.append((self.cycle, piece["slot"]))
            if piece.get("chunk") is not None:
                self.chunk_free_ids.append(piece["chunk"])
        elif self.rng.random() < 0.05:
            # write responses of one-sided transfers share the port
            dut.mov_wdone_valid.value = 1
            dut.mov_wdone_owner.value = 1
            dut.mov_wdone_id.value = rng.randrange(SLOTS)
            dut.mov_wdone_error.value = 0
        # mover chunk reservations
        chunk_ready = int(bool(self.chunk_free_ids) and rng.random() < self.chunk_ready_p)
        dut.mov_chunk_ready.value = chunk_ready
        if chunk_ready:
            dut.mov_chunk_id.value = self.chunk_free_ids[0]
        # resolver
        dut.rsv_rcv_cpl_ready.value = int(rng.random() < self.cpl_ready_p)
        # Lookup data follows its read by one cycle and holds until the next
        # read. A loader read in the cycle before leaves its own data there.
        if self.comm_due is not None:
            size, base = self.comm_table.get(self.comm_due, (0, 0))
            dut.csr_comm_rd_size.value = size
            dut.csr_comm_rd_base.value = base
            self.comm_due = None
        elif self.loader_comm:
            dut.csr_comm_rd_size.value = rng.randrange(1 << 16)
            dut.csr_comm_rd_base.value = rng.randrange(1 << 14)
        if self.rankmap_due is not None:
            dut.csr_rankmap_rd_peer.value = self.rankmap.get(self.rankmap_due, 0xDEAD)
            self.rankmap_due = None
        elif self.loader_rankmap:
            dut.csr_rankmap_rd_peer.value = rng.randrange(1 << 16)
        self.loader_comm = rng.random() < self.loader_busy_p
        self.loader_rankmap = rng.random() < self.loader_busy_p
        dut.ldr_comm_rd_valid.value = int(self.loader_comm)
        dut.ldr_rankmap_rd_valid.value = int(self.loader_rankmap)

    # ---------------------------------------------------------------- sample
    def _sample(self):
        dut = self.dut
        cyc = self.cycle
        if self.reset_cycle is None and int(dut.rst_n.value):
            self.reset_cycle = cyc
        if self.init_cycle is None and int(dut.rst_n.value) and int(dut.rcv_init_done.value):
            self.init_cycle = cyc
        if int(dut.rcv_comm_rd_valid.value):
            assert not self.loader_comm, "communicator read while the loader holds the port"
            self.comm_due = int(dut.rcv_comm_rd_id.value)
            self.comm_reads.append((cyc, self.comm_due))
        if int(dut.rcv_rankmap_rd_valid.value):
            assert not self.loader_rankmap, "rank map read while the loader holds the port"
            self.rankmap_due = int(dut.rcv_rankmap_rd_index.value)
            self.rankmap_reads.append((cyc, self.rankmap_due))
        if self.dsp_current is not None and int(dut.rcv_dsp_ready.value):
            self.dsp_current.run = self.runs[self.dsp_current.sched] if self.has_run else None
            self.dsp_taken.append((cyc, self.dsp_current))
            self.dsp_current = None
        if int(dut.rcv_back_valid.value):
            self.backs.append((cyc, int(dut.rcv_back_sched.value), int(dut.rcv_back_vertex.value)))
        if self.msg_current is not None and int(dut.rcv_msg_ready.value):
            self.msg_taken.append((cyc,) + self.msg_current)
            self.msg_current = None
        # matcher handshakes
        if int(dut.rcv_post_valid.value) and int(dut.mat_post_ready.value):
            post = {k: int(getattr(dut, f"rcv_post_{k}").value)
                    for k in ("slot", "sched", "comm", "rank", "tag", "any_source", "any_tag")}
            post["cycle"] = cyc
            self.posts.append(post)
            ok = int(post["tag"] not in self.mat_refuse_tags)
            if ok:
                self.mat_posted.append(post)
            self.mat_results.append((cyc + self.mat_latency, "post", ok, post["slot"]))
            self.mat_next_free = cyc + self.mat_gap + 1
        if int(dut.rcv_match_valid.value) and int(dut.mat_match_ready.value):
            req = {k: int(getattr(dut, f"rcv_match_{k}").value) for k in ("comm", "rank", "tag", "id")}
            req["cycle"] = cyc
            self.matches.append(req)
            found = None
            for post in self.mat_posted:
                if post["comm"] == req["comm"] and (post["any_source"] or post["rank"] == req["rank"]) and \
                        (post["any_tag"] or post["tag"] == req["tag"]):
                    found = post
                    break
            if found is not None:
                self.mat_posted.remove(found)
            self.mat_results.append((cyc + self.mat_latency, "decision", int(found is not None),
                                     found["slot"] if found else 0, req["id"]))
            self.mat_next_free = cyc + self.mat_gap + 1
        if int(dut.rcv_unpost_valid.value) and int(dut.mat_unpost_ready.value):
            slot = int(dut.rcv_unpost_slot.value)
            self.unposts.append((cyc, slot))
            self.mat_posted = [p for p in self.mat_posted if p["slot"] != slot]
            self.mat_next_free = cyc + self.mat_gap + 1
        # transport handshakes
        if int(dut.rcv_ctl_valid.value) and int(dut.xp_rcv_ctl_ready.value):
            m = decode(int(dut.rcv_ctl_data.value))
            m.update(cycle=cyc, peer=int(dut.rcv_ctl_peer.value), sched=int(dut.rcv_ctl_sched.value),
                     upper=int(dut.rcv_ctl_data.value) >> 256,
                     run=int(dut.rcv_ctl_run.value) if self.has_run else None)
            self.ctl.append(m)
            if self.ctl_credit is not None:
                self.ctl_credit -= 1
                if m["type"] == self.ctl_stop_type:
                    self.ctl_credit = 0
                if self.ctl_credit_delay is not None:
                    self.ctl_credit_due.append(cyc + self.ctl_credit_delay)
        if int(dut.rcv_rd_valid.value) and int(dut.xp_rcv_rd_ready.value):
            piece = {k: int(getattr(dut, f"rcv_rd_{k}").value)
                     for k in ("peer", "sched", "slot", "remote_addr", "local_addr", "bytes", "reduce",
                               "chunk", "format", "operator", "saturate")}
            piece.update(cycle=cyc, error=piece["slot"] in self.error_slots, chunk_owner=None,
                         run=int(dut.rcv_rd_run.value) if self.has_run else None)
            if piece["reduce"]:
                piece["chunk"] = piece["chunk"]
            else:
                piece["chunk"] = None
            self.reads.append(piece)
            self.rd_out += 1
            if self.auto_complete:
                piece["rd_due"] = cyc + self.rng.randint(3, 40)
                self.rd_done_due.append(piece)
            else:
                self.held_pieces.append(piece)
        if int(dut.rcv_chunk_valid.value) and int(dut.mov_chunk_ready.value):
            cid = self.chunk_free_ids.pop(0)
            self.chunks.append({"cycle": cyc, "id": cid, "sched": int(dut.rcv_chunk_sched.value),
                                "addr": int(dut.rcv_chunk_addr.value), "bytes": int(dut.rcv_chunk_bytes.value)})
        if int(dut.rcv_chunk_free_valid.value):
            cid = int(dut.rcv_chunk_free_id.value)
            self.chunk_frees.append((cyc, cid))
            self.chunk_free_ids.append(cid)
        if int(dut.rcv_cpl_valid.value) and int(dut.rsv_rcv_cpl_ready.value):
            self.cpls.append((cyc, int(dut.rcv_cpl_sched.value), int(dut.rcv_cpl_vertex.value)))
        if int(dut.rcv_abort_valid.value):
            self.aborts.append((cyc, int(dut.rcv_abort_sched.value), int(dut.rcv_abort_error.value)))
        self.stale += int(dut.rcv_cnt_stale.value)
        self.unmatched += int(dut.rcv_cnt_unmatched.value)
        self.busy = int(dut.rcv_busy.value)

    # ---------------------------------------------------------------- helpers
    def release_held(self, delay=1):
        for piece in self.held_pieces:
            piece["rd_due"] = self.cycle + delay
            self.rd_done_due.append(piece)
        self.held_pieces = []

    async def post(self, recv, wait=True):
        """Hand a receive to the engine and wait until the matcher has posted it."""
        count = len(self.posts)
        self.dsp_queue.append(recv)
        if not wait:
            return
        await self.wait_for(lambda: len(self.posts) > count, what="post")
        recv.slot = self.posts[count]["slot"]
        recv.post_cycle = self.posts[count]["cycle"]
        self.rules.post(recv)
        await self.wait_for(lambda: len(self.post_dones) > count, what="post done")
        await self.cycles(2)

    async def send_msg(self, data, peer):
        count = len(self.msg_taken)
        self.msg_queue.append((data, peer))
        await self.wait_for(lambda: len(self.msg_taken) > count, what="message taken")

    async def announce(self, peer, kind=D.MSG_SND_RDY, **fields):
        """Send SND_RDY or ACK and return the receiver rules' outcome for it."""
        m = decode(message(kind, **fields))
        outcome = self.rules.announce(peer, m)
        await self.send_msg(message(kind, **fields), peer)
        return outcome

    def set_ctl_credit(self, count, delay=None):
        """Give the transport `count` control credits, each returned `delay` cycles after its message."""
        self.ctl_credit = count
        self.ctl_credit_delay = delay
        self.ctl_credit_due = []

    def ctl_of(self, kind, slot=None, since=0):
        return [m for m in self.ctl
                if m["type"] == kind and (slot is None or m["rslot"] == slot) and m["cycle"] >= since]

    async def wait_fin(self, recv, limit=6000):
        since = recv.post_cycle
        await self.wait_for(lambda: self.ctl_of(D.MSG_FIN, recv.slot, since), limit=limit,
                            what=f"FIN of {recv.slot}")
        fins = self.ctl_of(D.MSG_FIN, recv.slot, since)
        assert len(fins) == 1, f"slot {recv.slot} sent FIN {len(fins)} times"
        return fins[0]

    async def fin_ack(self, recv, fin, gen=None):
        await self.send_msg(message(D.MSG_FIN_ACK, comm=fin["comm"], src=fin["src"], dst=fin["dst"], tag=fin["tag"],
                                    sslot=fin["sslot"], sgen=fin["sgen"], rslot=fin["rslot"],
                                    rgen=fin["rgen"] if gen is None else gen), recv.send["peer"])

    def reads_of(self, slot, since=0):
        return [p for p in self.reads if p["slot"] == slot and p["cycle"] >= since]

    def check_transfer(self, recv, fin, since=0):
        """Check pieces, reduce context, chunk order and FIN timing of one started receive."""
        send = recv.send
        expected = pieces_of(recv.addr_b, send["addr"], send["length"],
                             recv.addr_a if recv.reduce else None)
        got = self.reads_of(recv.slot, since)
        assert [(p["local_addr"], p["remote_addr"], p["bytes"]) for p in got] == expected, \
            f"slot {recv.slot}: pieces {[(hex(p['local_addr']), p['bytes']) for p in got]} expected {expected}"
        for p in got:
            assert p["peer"] == send["peer"] and p["sched"] == recv.sched
            assert p["run"] == recv.run, f"slot {recv.slot}: read of run {p['run']}, receive taken in run {recv.run}"
            assert p["bytes"] <= PIECE and p["local_addr"] // PIECE == (p["local_addr"] + p["bytes"] - 1) // PIECE
            assert p["reduce"] == int(recv.reduce)
            if recv.reduce:
                assert (p["format"], p["operator"], p["saturate"]) == (recv.fmt, recv.op, recv.sat)
                owner = [c for c in self.chunks if c["id"] == p["chunk"] and c["cycle"] < p["cycle"]]
                assert owner, f"piece at {p['cycle']} has no chunk reserved before it"
                chunk = owner[-1]
                offset = p["local_addr"] - recv.addr_b
                assert chunk["addr"] == recv.addr_a + offset and p["bytes"] <= chunk["bytes"] <= PIECE
                assert chunk["addr"] // PIECE == (chunk["addr"] + chunk["bytes"] - 1) // PIECE, \
                    f"operand read at 0x{chunk['addr']:x} of {chunk['bytes']} bytes crosses a 2 KB boundary"
                assert chunk["sched"] == recv.sched
        assert fin["peer"] == send["peer"] and fin["sched"] == recv.sched
        assert fin["run"] == recv.run, f"slot {recv.slot}: FIN of run {fin['run']}, receive taken in run {recv.run}"
        assert (fin["sslot"], fin["sgen"], fin["comm"], fin["tag"]) == (send["sslot"], send["sgen"], recv.comm,
                                                                        send["tag"])
        assert fin["src"] == send["src"] and fin["dst"] == send["dst"]
        last_rd = max([p["rd_cycle"] for p in got], default=0)
        last_wr = max([p.get("wr_cycle", 0) for p in got], default=0)
        assert fin["cycle"] > last_rd and fin["cycle"] > last_wr, \
            f"FIN at {fin['cycle']} before last read {last_rd} or write {last_wr}"

    def check_rcv_rdy(self, recv, gen):
        rdys = [m for m in self.ctl_of(D.MSG_RCV_RDY, recv.slot) if m["rgen"] == gen]
        assert len(rdys) <= 1, f"slot {recv.slot} sent RCV_RDY {len(rdys)} times"
        fins = [m for m in self.ctl_of(D.MSG_FIN, recv.slot) if m["rgen"] == gen]
        flags = (1 if recv.any_tag else 0) | (4 if recv.any_tag else 0)
        for rdy in rdys:
            assert rdy["peer"] == recv.peer and rdy["sched"] == recv.sched and rdy["run"] == recv.run
            assert (rdy["comm"], rdy["src"], rdy["tag"], rdy["flags"]) == \
                (recv.comm, recv.rank, 0 if recv.any_tag else recv.tag, flags)
            assert rdy["upper"] == 0
            for fin in fins:
                assert rdy["cycle"] < fin["cycle"], "RCV_RDY left after FIN"
        return rdys
