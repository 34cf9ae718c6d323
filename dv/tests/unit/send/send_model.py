"""Sender side of the rendezvous protocol, written from the protocol rules."""

from bisect import insort
from collections import Counter, defaultdict

from mdo_defs import D

SND_RDY = D.MSG_SND_RDY
RCV_RDY = D.MSG_RCV_RDY
ACK = D.MSG_ACK
FIN = D.MSG_FIN
FIN_ACK = D.MSG_FIN_ACK
RCV_CANCEL = D.MSG_RCV_CANCEL

FREE, UNMATCHED, MATCHED, DONE = "free", "unmatched", "matched", "done"
NAMES = {SND_RDY: "SND_RDY", ACK: "ACK", FIN_ACK: "FIN_ACK", RCV_RDY: "RCV_RDY", FIN: "FIN", RCV_CANCEL: "RCV_CANCEL"}

# Reserved SEND descriptor field for the local rank (ADDR_B above the alignment bits)
LOCAL_RANK_LSB = D.DSC_LOCAL_RANK_LSB


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def make_desc(sched, vertex, comm, rank, peer, tag, length, addr, local_rank):
    value = sched << D.DSC_SCHED_LSB
    value |= vertex << D.DSC_VERTEX_LSB
    value |= D.OPC_SEND << D.DSC_OPCODE_LSB if hasattr(D, "OPC_SEND") else 0
    value |= comm << D.DSC_COMM_LSB
    value |= rank << D.DSC_RANK_LSB
    value |= peer << D.DSC_PEER_LSB
    value |= tag << D.DSC_TAG_LSB
    value |= length << D.DSC_LENGTH_LSB
    value |= addr << D.DSC_ADDR_A_LSB
    value |= local_rank << LOCAL_RANK_LSB
    return value


def make_msg(kind, comm=0, src_rank=0, dst_rank=0, tag=0, sslot=0, sgen=0, rslot=0, rgen=0,
             any_source=False, any_tag=False):
    value = kind << D.MSG_TYPE_LSB
    if any_source or any_tag:
        value |= 1 << D.MSG_WILDCARD_BIT
    value |= int(any_source) << D.MSG_ANY_SOURCE_BIT
    value |= int(any_tag) << D.MSG_ANY_TAG_BIT
    value |= comm << D.MSG_COMM_LSB
    value |= src_rank << D.MSG_SRC_RANK_LSB
    value |= dst_rank << D.MSG_DST_RANK_LSB
    value |= tag << D.MSG_TAG_LSB
    value |= sslot << D.MSG_SND_SLOT_LSB
    value |= sgen << D.MSG_SND_GEN_LSB
    value |= rslot << D.MSG_RCV_SLOT_LSB
    value |= rgen << D.MSG_RCV_GEN_LSB
    return value


def decode_msg(value):
    return {
        "type": field(value, D.MSG_TYPE_LSB, 4),
        "flags": field(value, 4, 4),
        "comm": field(value, D.MSG_COMM_LSB, D.COMM_W),
        "src_rank": field(value, D.MSG_SRC_RANK_LSB, 16),
        "dst_rank": field(value, D.MSG_DST_RANK_LSB, 16),
        "tag": field(value, D.MSG_TAG_LSB, 32),
        "sslot": field(value, D.MSG_SND_SLOT_LSB, 12),
        "sgen": field(value, D.MSG_SND_GEN_LSB, 12),
        "rslot": field(value, D.MSG_RCV_SLOT_LSB, 12),
        "rgen": field(value, D.MSG_RCV_GEN_LSB, 12),
        "length": field(value, D.MSG_LENGTH_LSB, 32),
        "addr": field(value, D.MSG_ADDR_LSB, 64),
        "rest": value >> 256,
    }


class Send:
    def __init__(self, order, sched, vertex, comm, rank, peer, tag, length, addr, local_rank):
        self.order = order
        self.sched = sched
        self.vertex = vertex
        self.comm = comm
        self.rank = rank
        self.peer = peer
        self.tag = tag
        self.length = length
        self.addr = addr
        self.local_rank = local_rank
        self.state = UNMATCHED
        self.slot = None
        self.gen = None
        self.rslot = None
        self.rgen = None
        self.rpeer = None
        self.fin_peer = None
        self.any_tag = False
        self.wild = False
        self.owe = {SND_RDY}
        self.run = None

    def __repr__(self):
        return f"Send(addr={self.addr:#x} slot={self.slot} gen={self.gen} {self.state} owe={sorted(self.owe)})"


class SenderModel:
    """Applies accepted descriptors and inbox messages and checks every control message that leaves."""

    def __init__(self, incarnation, log):
        self.incarnation = incarnation
        self.log = log
        self.sends = []
        self.by_addr = {}
        self.env = defaultdict(list)
        self.peers = defaultdict(list)
        self.matched = defaultdict(list)
        self.slot_owner = {}
        self.slot_last_gen = {}
        self.completions = Counter()
        self.stale = 0
        self.unmatched = 0
        self.errors = []
        self.sent = Counter()
        self.order = 0

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    # Unmatched lists stay in posting order, so a restarted send goes back to its
    # place and the earliest posted send still answers first.
    def _link_unmatched(self, s):
        insort(self.env[(s.comm, s.rank, s.tag)], s, key=lambda x: x.order)
        insort(self.peers[(s.comm, s.peer)], s, key=lambda x: x.order)

    def _unlink_unmatched(self, s):
        self.env[(s.comm, s.rank, s.tag)].remove(s)
        self.peers[(s.comm, s.peer)].remove(s)

    # rule 1, with the run of the schedule when the engine took the descriptor
    def post(self, desc, run=None):
        s = Send(
            self.order,
            field(desc, D.DSC_SCHED_LSB, 6),
            field(desc, D.DSC_VERTEX_LSB, 15),
            field(desc, D.DSC_COMM_LSB, 6),
            field(desc, D.DSC_RANK_LSB, 16),
            field(desc, D.DSC_PEER_LSB, 16),
            field(desc, D.DSC_TAG_LSB, 32),
            field(desc, D.DSC_LENGTH_LSB, 32),
            field(desc, D.DSC_ADDR_A_LSB, 64),
            field(desc, LOCAL_RANK_LSB, 16),
        )
        s.run = run
        self.order += 1
        assert s.addr not in self.by_addr, "test addresses must be unique"
        self.sends.append(s)
        self.by_addr[s.addr] = s
        self._link_unmatched(s)
        return s

    # rule 2, the earliest unmatched send of the list answers, and the matched
    # list is that of the peer that sent the request
    def answer(self, comm, rank, tag, peer, any_tag, wild, rslot, rgen):
        queue = self.peers[(comm, peer)] if any_tag else self.env[(comm, rank, tag)]
        if not queue:
            return None
        c = queue[0]
        self._unlink_unmatched(c)
        self.matched[(peer, rslot)].append(c)
        c.state = MATCHED
        c.rslot, c.rgen, c.rpeer, c.any_tag, c.wild = rslot, rgen, peer, any_tag, wild
        c.owe.add(SND_RDY if wild else ACK)
        return c

    def restart(self, c):
        self.matched[(c.rpeer, c.rslot)].remove(c)
        c.state = UNMATCHED
        self._link_unmatched(c)
        c.owe.discard(ACK)
        c.owe.add(SND_RDY)

    def restart_matched(self, peer, rslot, rgen, keep=None):
        for c in list(self.matched[(peer, rslot)]):
            if c.state == MATCHED and c.rslot == rslot and c.rgen == rgen and c is not keep:
                self.restart(c)

    def inbound(self, data, peer):
        m = decode_msg(data)
        kind = m["type"]
        if kind == RCV_RDY:
            any_tag = bool(m["flags"] & 0x4)
            wild = bool(m["flags"] & 0x7)
            if self.answer(m["comm"], m["dst_rank"], m["tag"], peer, any_tag, wild, m["rslot"], m["rgen"]) is None:
                self.unmatched += 1
        elif kind == FIN:
            self.fin(m, peer)
        elif kind == RCV_CANCEL:
            self.restart_matched(peer, m["rslot"], m["rgen"])

    # rule 3
    def fin(self, m, peer):
        s = self.slot_owner.get(m["sslot"])
        live = s is not None and s.gen == m["sgen"] and s.state in (UNMATCHED, MATCHED)
        if s is None or s.gen != m["sgen"]:
            self.stale += 1
        self.restart_matched(peer, m["rslot"], m["rgen"], keep=s if live else None)
        if not live:
            return
        if s.state == MATCHED and (s.rpeer, s.rslot, s.rgen) != (peer, m["rslot"], m["rgen"]):
            self.answer(s.comm, s.rank, s.tag, s.rpeer, s.any_tag, s.wild, s.rslot, s.rgen)
        if s.state == UNMATCHED:
            self._unlink_unmatched(s)
        else:
            self.matched[(s.rpeer, s.rslot)].remove(s)
        s.state = DONE
        s.rslot, s.rgen = m["rslot"], m["rgen"]
        s.fin_peer = peer
        s.owe = {FIN_ACK}
        self.completions[(s.sched, s.vertex)] += 1

    # abort of a schedule, one send at a time in posting order
    def abort(self, sched):
        for s in sorted(self.sends, key=lambda x: x.order):
            if s.sched != sched or s.state not in (UNMATCHED, MATCHED):
                continue
            s.owe.discard(SND_RDY)
            s.owe.discard(ACK)
            if s.state == UNMATCHED:
                self._unlink_unmatched(s)
                self.free(s)
            else:
                self.matched[(s.rpeer, s.rslot)].remove(s)
                s.state = FREE
                self.answer(s.comm, s.rank, s.tag, s.rpeer, s.any_tag, s.wild, s.rslot, s.rgen)
                self.free(s)

    def free(self, s):
        s.state = FREE
        s.owe = set()
        if s.slot is not None:
            self.slot_owner.pop(s.slot, None)
        self.sends.remove(s)

    def live_count(self, sched):
        return sum(1 for s in self.sends if s.sched == sched)

    # a control message offered to the transport names its send's slot
    def observe(self, data):
        m = decode_msg(data)
        if m["type"] in (SND_RDY, ACK):
            s = self.by_addr.get(m["addr"])
            if s is not None and s in self.sends and s.slot is None:
                self.bind(s, m["sslot"], m["sgen"])

    # a control message taken by the transport
    def outbound(self, data, peer, sched, run=None):
        m = decode_msg(data)
        kind = m["type"]
        name = NAMES.get(kind, str(kind))
        self.sent[name] += 1
        if kind in (SND_RDY, ACK):
            s = self.by_addr.get(m["addr"])
            if s is None or s not in self.sends:
                self.error(f"{name} for no live send: {m}")
                return
        elif kind == FIN_ACK:
            s = self.slot_owner.get(m["sslot"])
            if s is None or s.gen != m["sgen"]:
                self.error(f"FIN_ACK for no known send: {m}")
                return
        else:
            self.error(f"unexpected message type {kind}")
            return
        if s.slot is None:
            self.bind(s, m["sslot"], m["sgen"])
        elif (s.slot, s.gen) != (m["sslot"], m["sgen"]):
            self.error(f"{name} names slot {m['sslot']} gen {m['sgen']:#x}, send holds {s.slot} {s.gen:#x}")
        if kind not in s.owe:
            self.error(f"{name} left without being owed: {s}")
            return
        s.owe.discard(kind)
        self.check_fields(s, m, kind, peer, sched)
        if run is not None and run != s.run:
            self.error(f"{name} of a send posted in run {s.run} left with run {run}")
        if kind == FIN_ACK and s.state == DONE:
            self.free(s)

    def bind(self, s, slot, gen):
        if slot in self.slot_owner:
            self.error(f"slot {slot} given to two live sends")
        if gen >> 8 != self.incarnation:
            self.error(f"generation {gen:#x} without incarnation {self.incarnation}")
        last = self.slot_last_gen.get(slot)
        if last is not None and (gen & 0xFF) != ((last + 1) & 0xFF):
            self.error(f"slot {slot} reused at count {gen & 0xFF}, last {last & 0xFF}")
        self.slot_last_gen[slot] = gen
        self.slot_owner[slot] = s
        s.slot, s.gen = slot, gen

    def check_fields(self, s, m, kind, peer, sched):
        want = {
            "comm": s.comm, "src_rank": s.local_rank, "dst_rank": s.rank, "tag": s.tag, "flags": 0, "rest": 0,
        }
        if kind in (SND_RDY, ACK):
            want.update(length=s.length, addr=s.addr)
        else:
            want.update(length=0, addr=0)
        if kind in (ACK, FIN_ACK):
            want.update(rslot=s.rslot, rgen=s.rgen)
        else:
            want.update(rslot=0, rgen=0)
        for key, value in want.items():
            if m[key] != value:
                self.error(f"{NAMES[kind]} field {key} is {m[key]:#x}, expected {value:#x}" if value is not None else
                           f"{NAMES[kind]} field {key} is {m[key]:#x} for {s}, which holds no request")
        want_peer = self.destination(s, kind)
        if peer != want_peer or sched != s.sched:
            self.error(f"{NAMES[kind]} routed to peer {peer} sched {sched}, expected {want_peer} {s.sched}")

    # ACK goes to the peer that sent the request and FIN_ACK to the peer that
    # sent the FIN. Every SND_RDY, the answer to a wildcard request included,
    # goes to the peer of the send's rank.
    @staticmethod
    def destination(s, kind):
        if kind == FIN_ACK:
            return s.fin_peer
        if kind == ACK:
            return s.rpeer
        return s.peer

    def owed(self):
        return sum(len(s.owe) for s in self.sends)
