"""Rendezvous protocol model at the transport ports."""

import random
from collections import deque
from dataclasses import dataclass, field

from mdo_defs import D

SND_RDY = D.MSG_SND_RDY
RCV_RDY = D.MSG_RCV_RDY
ACK = D.MSG_ACK
FIN = D.MSG_FIN
FIN_ACK = D.MSG_FIN_ACK
RCV_CANCEL = D.MSG_RCV_CANCEL

TYPE_NAMES = {SND_RDY: "SND_RDY", RCV_RDY: "RCV_RDY", ACK: "ACK", FIN: "FIN", FIN_ACK: "FIN_ACK", RCV_CANCEL: "RCV_CANCEL"}

STALE = D.CNT_STALE_DROPS
UNMATCHED = D.CNT_UNMATCHED_DROPS

GEN_MASK = (1 << D.GEN_W) - 1
COUNT_BITS = D.GEN_COUNT_W
CONTROL_TAGS = range(0, 64)
BULK_TAGS = range(64, D.WR_COUNT)
PIECE = D.PIECE_BYTES


# Message, work request and completion formats

MESSAGE_FIELDS = {
    "kind": (D.MSG_TYPE_LSB, D.MSG_TYPE_W),
    "wildcard": (D.MSG_WILDCARD_BIT, 1),
    "any_source": (D.MSG_ANY_SOURCE_BIT, 1),
    "any_tag": (D.MSG_ANY_TAG_BIT, 1),
    "comm": (D.MSG_COMM_LSB, D.COMM_W),
    "src_rank": (D.MSG_SRC_RANK_LSB, D.RANK_W),
    "dst_rank": (D.MSG_DST_RANK_LSB, D.RANK_W),
    "tag": (D.MSG_TAG_LSB, D.TAG_W),
    "snd_slot": (D.MSG_SND_SLOT_LSB, D.SLOT_W),
    "snd_gen": (D.MSG_SND_GEN_LSB, D.GEN_W),
    "rcv_slot": (D.MSG_RCV_SLOT_LSB, D.SLOT_W),
    "rcv_gen": (D.MSG_RCV_GEN_LSB, D.GEN_W),
    "length": (D.MSG_LENGTH_LSB, D.LEN_W),
    "addr": (D.MSG_ADDR_LSB, D.ADDR_W),
}
MESSAGE_MASK = sum(((1 << width) - 1) << lsb for lsb, width in MESSAGE_FIELDS.values())

ENVELOPE = ("comm", "src_rank", "dst_rank", "tag")
CARRIED = {
    SND_RDY: {"kind", *ENVELOPE, "snd_slot", "snd_gen", "length", "addr"},
    RCV_RDY: {"kind", *ENVELOPE, "rcv_slot", "rcv_gen", "wildcard", "any_source", "any_tag"},
    ACK: {"kind", *ENVELOPE, "snd_slot", "snd_gen", "rcv_slot", "rcv_gen", "length", "addr"},
    FIN: {"kind", *ENVELOPE, "snd_slot", "snd_gen", "rcv_slot", "rcv_gen"},
    FIN_ACK: {"kind", *ENVELOPE, "snd_slot", "snd_gen", "rcv_slot", "rcv_gen"},
    RCV_CANCEL: {"kind", "rcv_slot", "rcv_gen"},
}


@dataclass
class Message:
    kind: int
    wildcard: int = 0
    any_source: int = 0
    any_tag: int = 0
    comm: int = 0
    src_rank: int = 0
    dst_rank: int = 0
    tag: int = 0
    snd_slot: int = 0
    snd_gen: int = 0
    rcv_slot: int = 0
    rcv_gen: int = 0
    length: int = 0
    addr: int = 0
    raw: int = field(default=None, compare=False, repr=False)

    def encode(self):
        word = 0
        for name, (lsb, width) in MESSAGE_FIELDS.items():
            word |= (int(getattr(self, name)) & ((1 << width) - 1)) << lsb
        return word

    def to_bytes(self):
        return self.encode().to_bytes(D.CTL_DATA_W // 8, "little")

    @classmethod
    def decode(cls, word):
        if isinstance(word, (bytes, bytearray)):
            word = int.from_bytes(word, "little")
        values = {name: word >> lsb & ((1 << width) - 1) for name, (lsb, width) in MESSAGE_FIELDS.items()}
        return cls(raw=word, **values)

    def problems(self):
        """Format faults: reserved bits, unknown type, fields the type does not carry."""
        found = []
        if self.raw is not None and self.raw & ~MESSAGE_MASK:
            found.append(f"reserved bits set {self.raw & ~MESSAGE_MASK:#x}")
        carried = CARRIED.get(self.kind)
        if carried is None:
            return found + [f"unknown type {self.kind}"]
        for name in MESSAGE_FIELDS:
            if name not in carried and getattr(self, name):
                found.append(f"{name} set in {self.name}")
        if self.kind == RCV_RDY:
            if self.wildcard != (self.any_source | self.any_tag):
                found.append("WILDCARD differs from ANY_SOURCE | ANY_TAG")
            if self.any_tag and self.tag:
                found.append("TAG not 0 with ANY_TAG")
        return found

    @property
    def name(self):
        return TYPE_NAMES.get(self.kind, f"type{self.kind}")

    @property
    def envelope(self):
        return (self.comm, self.src_rank, self.dst_rank, self.tag)

    @property
    def send_key(self):
        return (self.snd_slot, self.snd_gen)

    @property
    def recv_key(self):
        return (self.rcv_slot, self.rcv_gen)

    def __str__(self):
        text = f"{self.name}(c{self.comm} {self.src_rank}->{self.dst_rank} t{self.tag}"
        if "snd_slot" in CARRIED.get(self.kind, ()):
            text += f" S{self.snd_slot}.{self.snd_gen:03x}"
        if "rcv_slot" in CARRIED.get(self.kind, ()):
            text += f" R{self.rcv_slot}.{self.rcv_gen:03x}"
        if self.wildcard:
            text += " wild"
        return text + ")"


@dataclass
class WorkRequest:
    opcode: int
    tag: int
    peer: int
    length: int
    local_addr: int = 0
    remote_addr: int = 0
    raw: int = field(default=None, compare=False, repr=False)

    LAYOUT = {
        "opcode": (D.WR_OPCODE_LSB, 8),
        "tag": (D.WR_TAG_LSB, D.WR_TAG_W),
        "peer": (D.WR_PEER_LSB, D.PEER_W),
        "length": (D.WR_LENGTH_LSB, D.LEN_W),
        "local_addr": (D.WR_LOCAL_ADDR_LSB, D.ADDR_W),
        "remote_addr": (D.WR_REMOTE_ADDR_LSB, D.ADDR_W),
    }

    def encode(self):
        word = 0
        for name, (lsb, width) in self.LAYOUT.items():
            word |= (getattr(self, name) & ((1 << width) - 1)) << lsb
        return word

    @classmethod
    def decode(cls, word):
        if isinstance(word, (bytes, bytearray)):
            word = int.from_bytes(word, "little")
        values = {name: word >> lsb & ((1 << width) - 1) for name, (lsb, width) in cls.LAYOUT.items()}
        return cls(raw=word, **values)

    def problems(self):
        found = []
        if self.raw is not None and self.raw >> 192:
            found.append("bits [255:192] set")
        if self.opcode == D.WR_SEND_INLINE:
            if self.length != D.WR_INLINE_BYTES or self.local_addr or self.remote_addr:
                found.append(f"SEND_INLINE with length {self.length}, addresses {self.local_addr:#x} {self.remote_addr:#x}")
            if self.tag not in CONTROL_TAGS:
                found.append(f"SEND_INLINE with bulk tag {self.tag}")
        elif self.opcode in (D.WR_RDMA_READ, D.WR_RDMA_WRITE):
            if self.tag not in BULK_TAGS:
                found.append(f"RDMA with control tag {self.tag}")
            if self.length == 0:
                found.append("RDMA of length 0")
        else:
            found.append(f"unknown opcode {self.opcode}")
        if self.opcode == D.WR_RDMA_READ:
            if self.length > PIECE:
                found.append(f"RDMA_READ of {self.length} bytes")
            elif self.length and self.local_addr // PIECE != (self.local_addr + self.length - 1) // PIECE:
                found.append(f"RDMA_READ to {self.local_addr:#x} + {self.length} crosses a 2 KB boundary")
        return found


@dataclass
class Completion:
    opcode: int
    tag: int
    status: int = 0

    def encode(self):
        return self.opcode << D.CPL_OPCODE_LSB | self.tag << D.CPL_TAG_LSB | self.status << D.CPL_STATUS_LSB

    def to_bytes(self):
        return self.encode().to_bytes(D.CPL_DATA_W // 8, "little")

    @classmethod
    def decode(cls, word):
        if isinstance(word, (bytes, bytearray)):
            word = int.from_bytes(word, "little")
        return cls(word >> D.CPL_OPCODE_LSB & 0xFF, word >> D.CPL_TAG_LSB & 0xFF, word >> D.CPL_STATUS_LSB & 0xFF)


def pieces(local_addr, remote_addr, length):
    """Split a transfer at every 2 KB boundary of its local range."""
    out = []
    offset = 0
    while offset < length:
        size = min(length - offset, PIECE - (local_addr + offset) % PIECE)
        out.append((offset, local_addr + offset, remote_addr + offset, size))
        offset += size
    return out


# Operations and communicators


@dataclass
class Communicator:
    """One rank's view of a communicator: its own rank and every rank's peer."""

    rank: int
    peers: list

    @property
    def size(self):
        return len(self.peers)

    def peer(self, rank):
        return self.peers[rank]


@dataclass
class SendOp:
    comm: int
    rank: int
    tag: int
    length: int
    addr: int
    schedule: int = 0
    name: str = ""


@dataclass
class RecvOp:
    comm: int
    rank: int
    tag: int
    length: int
    addr: int
    any_source: bool = False
    any_tag: bool = False
    schedule: int = 0
    name: str = ""
    element: int = 1

    def accepts(self, comm, src_rank, tag):
        return comm == self.comm and (self.any_source or src_rank == self.rank) and (self.any_tag or tag == self.tag)


@dataclass(frozen=True)
class Request:
    """A receive request as the sender holds it after a RCV_RDY."""

    peer: int
    rcv_slot: int
    rcv_gen: int
    comm: int
    src_rank: int
    dst_rank: int
    tag: int
    any_source: bool
    any_tag: bool

    @property
    def key(self):
        return (self.peer, self.rcv_slot, self.rcv_gen)

    @property
    def wildcard(self):
        return self.any_source or self.any_tag

    @classmethod
    def of(cls, peer, m):
        return cls(peer, m.rcv_slot, m.rcv_gen, m.comm, m.src_rank, m.dst_rank, m.tag, bool(m.any_source), bool(m.any_tag))

    def accepts(self, comm, src_rank, tag):
        return comm == self.comm and (self.any_source or src_rank == self.src_rank) and (self.any_tag or tag == self.tag)


@dataclass
class Rules:
    """Each rule can be switched off to bring its counterexample back."""

    cancel_on_fin: bool = True
    cancel_rcv_rdy_on_start: bool = True
    reanswer_on_fin: bool = True
    restart_on_fin: bool = True
    cancel_posted_on_abort: bool = True
    free_without_fin_ack: bool = True
    drop_at_free_slot: bool = True
    # "before": started index checked before the matcher decision (the rule);
    # "after": the decision removes a receive before the check; "none": no check
    duplicate_check: str = "before"
    ack_is_hint: bool = True
    # A started ANY_SOURCE receive sends RCV_CANCEL to the other ranks that got
    # a copy of its RCV_RDY
    cancel_copies_on_start: bool = True
    # Slots and generations: an ACK naming a free or reused receive slot is dropped
    ack_generation_check: bool = False


class ProtocolError(AssertionError):
    pass


# One rank's send and receive protocol engines


class SendSlot:
    def __init__(self, slot, gen, op, seq, peer, src_rank):
        self.slot = slot
        self.gen = gen
        self.op = op
        self.seq = seq
        self.peer = peer
        self.src_rank = src_rank
        self.state = "unmatched"
        self.request = None
        self.answered = None
        self.fin = None
        self.aborting = False

    @property
    def live(self):
        return self.state in ("unmatched", "matched")


class RecvSlot:
    def __init__(self, slot, gen, op, seq, targets):
        self.slot = slot
        self.gen = gen
        self.op = op
        self.seq = seq
        self.targets = targets
        self.state = "posted"
        self.rdy_sent = set()
        self.source = None
        self.aborting = False
        self.truncated = False
        self.orphan = False


@dataclass
class Source:
    """The announcement that started a receive."""

    peer: int
    snd_slot: int
    snd_gen: int
    comm: int
    src_rank: int
    dst_rank: int
    tag: int
    length: int
    addr: int

    @property
    def key(self):
        return (self.peer, self.snd_slot, self.snd_gen)


class _Counts(dict):
    """Reuse count of every slot, from its first value on demand."""

    def __init__(self, first):
        super().__init__()
        self.first = first

    def __missing__(self, slot):
        self[slot] = self.first(slot)
        return self[slot]


class ProtocolEngine:
    """The send and receive protocol engines of one rank, at message level.

    Every inbound message is handled atomically by receive(). Replies and
    announcements are recorded as pending work, one entry per slot, message
    type and destination, and leave only through emit(), in any order the
    caller chooses. A started receive waits for data_done() before it owes FIN.
    """

    def __init__(self, peer, comms, incarnation=0, send_slots=D.SLOT_COUNT, recv_slots=D.SLOT_COUNT, rules=None, rng=None, first_count=None, count_bits=COUNT_BITS, name=None):
        self.peer = peer
        self.comms = comms
        self.incarnation = incarnation
        self.send_slot_count = send_slots
        self.recv_slot_count = recv_slots
        self.rules = rules or Rules()
        self.rng = rng or random.Random(peer)
        self.count_bits = count_bits
        self.name = name or f"rank{peer}"
        self.first_count = first_count or (lambda slot: 0)
        self.send_count = _Counts(self.first_count)
        self.recv_count = _Counts(self.first_count)
        self.sends = {}
        self.recvs = {}
        self.matcher = []
        self.owed = {}
        self.stamp = 0
        self.seq = 0
        self.counters = {STALE: 0, UNMATCHED: 0}
        self.events = []
        self.by_name = {}
        self.errors = []
        self.slot_order = "lowest"

    # Generations

    def gen(self, count):
        return (self.incarnation << COUNT_BITS | count) & GEN_MASK

    def _next(self, count):
        return (count + 1) % (1 << self.count_bits)

    def _allocate(self, used, total):
        if len(used) >= total:
            return None
        if self.slot_order == "random":
            while True:
                slot = self.rng.randrange(total)
                if slot not in used:
                    return slot
        return next(slot for slot in range(total) if slot not in used)

    # Pending work

    def _owe(self, side, slot, kind, peer):
        self.stamp += 1
        self.owed.setdefault((side, slot, kind, peer), self.stamp)

    def _cancel(self, side, slot, kinds):
        for key in [key for key in self.owed if key[0] == side and key[1] == slot and key[2] in kinds]:
            del self.owed[key]

    def owes(self, side, slot, kind):
        return any(key[0] == side and key[1] == slot and key[2] == kind for key in self.owed)

    def pending(self):
        return sorted(self.owed, key=self.owed.get)

    # Posting

    def post_send(self, op):
        slot = self._allocate(self.sends, self.send_slot_count)
        if slot is None:
            raise ProtocolError(f"{self.name}: no free send slot")
        comm = self.comms[op.comm]
        self.seq += 1
        entry = SendSlot(slot, self.gen(self.send_count[slot]), op, self.seq, comm.peer(op.rank), comm.rank)
        self.sends[slot] = entry
        if op.name:
            self.by_name[op.name] = ("s", slot)
        self._owe("s", slot, SND_RDY, entry.peer)
        self.events.append(("post_send", op.name, slot, entry.gen))
        return slot

    def post_receive(self, op):
        slot = self._allocate(self.recvs, self.recv_slot_count)
        if slot is None:
            raise ProtocolError(f"{self.name}: no free receive slot")
        comm = self.comms[op.comm]
        if op.any_source:
            targets = [comm.peer(rank) for rank in range(comm.size) if rank != comm.rank]
        else:
            targets = [comm.peer(op.rank)]
        self.seq += 1
        entry = RecvSlot(slot, self.gen(self.recv_count[slot]), op, self.seq, targets)
        self.recvs[slot] = entry
        self.matcher.append(slot)
        if op.name:
            self.by_name[op.name] = ("r", slot)
        for target in targets:
            self._owe("r", slot, RCV_RDY, target)
        self.events.append(("post_receive", op.name, slot, entry.gen))
        return slot

    def slot_of(self, name):
        return self.by_name[name][1]

    # Outbound messages

    def emit(self, key):
        """Send one pending entry; return (destination peer, message)."""
        if key not in self.owed:
            raise ProtocolError(f"{self.name}: nothing owed for {key}")
        del self.owed[key]
        side, slot, kind, peer = key
        if side == "s":
            entry = self.sends[slot]
            message = self._send_message(entry, kind)
            if entry.state == "done" and not any(owed[0] == "s" and owed[1] == slot for owed in self.owed):
                self._free_send(entry)
            return peer, message
        entry = self.recvs[slot]
        message = self._recv_message(entry, kind, peer)
        if kind == RCV_RDY:
            entry.rdy_sent.add(peer)
        elif kind == FIN:
            if entry.aborting and self.rules.free_without_fin_ack:
                self._close_recv(entry)
        elif kind == RCV_CANCEL:
            if entry.state in ("cancelling", "closing") and not self.owes("r", slot, RCV_CANCEL):
                self._free_recv(entry)
        return peer, message

    def emit_next(self, policy="fifo"):
        keys = self.pending()
        if not keys:
            return None
        key = keys[0] if policy == "fifo" else self.rng.choice(keys)
        return self.emit(key)

    def find(self, kind, name, peer=None):
        """The pending entry of a named operation, for traces."""
        side, slot = self.by_name[name]
        for key in self.pending():
            if key[0] == side and key[1] == slot and key[2] == kind and (peer is None or key[3] == peer):
                return key
        raise ProtocolError(f"{self.name}: {name} owes no {TYPE_NAMES[kind]}")

    def _send_message(self, entry, kind):
        op = entry.op
        comm = self.comms[op.comm]
        message = Message(kind, comm=op.comm, src_rank=comm.rank, dst_rank=op.rank, tag=op.tag, snd_slot=entry.slot, snd_gen=entry.gen)
        if kind in (SND_RDY, ACK):
            message.length = op.length
            message.addr = op.addr
        if kind == ACK:
            message.rcv_slot = entry.answered.rcv_slot
            message.rcv_gen = entry.answered.rcv_gen
        if kind == FIN_ACK:
            message.rcv_slot = entry.fin[1]
            message.rcv_gen = entry.fin[2]
        return message

    def _recv_message(self, entry, kind, peer):
        op = entry.op
        comm = self.comms[op.comm]
        if kind == RCV_RDY:
            rank = comm.peers.index(peer) if op.any_source else op.rank
            return Message(
                RCV_RDY,
                wildcard=int(op.any_source or op.any_tag),
                any_source=int(op.any_source),
                any_tag=int(op.any_tag),
                comm=op.comm,
                src_rank=rank,
                dst_rank=comm.rank,
                tag=0 if op.any_tag else op.tag,
                rcv_slot=entry.slot,
                rcv_gen=entry.gen,
            )
        if kind == RCV_CANCEL:
            return Message(RCV_CANCEL, rcv_slot=entry.slot, rcv_gen=entry.gen)
        source = entry.source
        return Message(
            FIN,
            comm=source.comm,
            src_rank=source.src_rank,
            dst_rank=source.dst_rank,
            tag=source.tag,
            snd_slot=source.snd_slot,
            snd_gen=source.snd_gen,
            rcv_slot=entry.slot,
            rcv_gen=entry.gen,
        )

    # Inbound messages

    def receive(self, peer, message):
        handler = {
            SND_RDY: self._announce,
            ACK: self._announce,
            RCV_RDY: self._rcv_rdy,
            FIN: self._fin,
            FIN_ACK: self._fin_ack,
            RCV_CANCEL: self._rcv_cancel,
        }.get(message.kind)
        if handler is None:
            self.events.append(("drop_type", peer, message))
            return
        handler(peer, message)

    # Sender side

    def _accepting(self, request, exclude=()):
        """Earliest unmatched send that the request accepts."""
        best = None
        for entry in self.sends.values():
            if entry.state != "unmatched" or entry.aborting or entry.slot in exclude:
                continue
            # An ANY_TAG request finds the sends to its own peer, any other request the sends to the rank it names,
            # which may belong to another peer when the rank maps disagree
            if (entry.peer != request.peer) if request.any_tag else (entry.op.rank != request.dst_rank):
                continue
            if not request.accepts(entry.op.comm, entry.src_rank, entry.op.tag):
                continue
            if best is None or entry.seq < best.seq:
                best = entry
        return best

    def _answer(self, entry, request):
        entry.state = "matched"
        entry.request = request
        entry.answered = request
        if request.wildcard:
            self._owe("s", entry.slot, SND_RDY, entry.peer)
        else:
            self._owe("s", entry.slot, ACK, entry.peer)
        self.events.append(("answer", entry.op.name, request.key))

    def _serve(self, request, exclude=()):
        entry = self._accepting(request, exclude)
        if entry is None:
            self.counters[UNMATCHED] += 1
            self.events.append(("drop_unmatched", request.peer, request))
            return None
        self._answer(entry, request)
        return entry

    def _restart(self, entry):
        entry.state = "unmatched"
        entry.request = None
        self._cancel("s", entry.slot, (ACK,))
        if not entry.aborting:
            self._owe("s", entry.slot, SND_RDY, entry.peer)
        self.events.append(("restart", entry.op.name))

    def _rcv_rdy(self, peer, message):
        self._serve(Request.of(peer, message))

    def _fin(self, peer, message):
        entry = self.sends.get(message.snd_slot)
        live = entry is not None and entry.gen == message.snd_gen and entry.live
        held = (peer, message.rcv_slot, message.rcv_gen)

        # Step a: restart other sends that hold this receive's request
        if self.rules.restart_on_fin:
            for other in list(self.sends.values()):
                if other.state == "matched" and other.request.key == held and not (other is entry and live):
                    self._restart(other)
        if not live:
            if entry is None or entry.gen != message.snd_gen:
                self.counters[STALE] += 1
                self.events.append(("drop_stale", peer, message))
            else:
                self.events.append(("drop_done", peer, message))
            return

        # Step b: the send is done, whatever it was matched to
        taken = entry.request if entry.state == "matched" else None
        entry.state = "done"
        entry.request = None
        entry.fin = held
        if self.rules.cancel_on_fin:
            self._cancel("s", entry.slot, (SND_RDY, ACK))
        self._owe("s", entry.slot, FIN_ACK, peer)
        self.events.append(("send_complete", entry.op.name, entry.slot, entry.gen, held))

        # Step c: a request the send took but never served is answered again
        if self.rules.reanswer_on_fin and taken is not None and taken.key != held and not entry.aborting:
            self._serve(taken, exclude=(entry.slot,))

    def _rcv_cancel(self, peer, message):
        held = (peer, message.rcv_slot, message.rcv_gen)
        for other in list(self.sends.values()):
            if other.state == "matched" and other.request.key == held:
                self._restart(other)

    def _free_send(self, entry):
        del self.sends[entry.slot]
        self.send_count[entry.slot] = self._next(self.send_count[entry.slot])
        self.events.append(("free_send", entry.op.name, entry.slot, entry.gen))

    # Receiver side

    def _started(self, key):
        for entry in self.recvs.values():
            if entry.state in ("started", "finwait") and entry.source.key == key:
                return entry
        return None

    def _earliest(self, message):
        for slot in self.matcher:
            entry = self.recvs[slot]
            if entry.op.accepts(message.comm, message.src_rank, message.tag):
                return entry
        return None

    def _announce(self, peer, message):
        source = Source(peer, message.snd_slot, message.snd_gen, message.comm, message.src_rank, message.dst_rank, message.tag, message.length, message.addr)
        if message.kind == ACK and self.rules.ack_generation_check:
            named = self.recvs.get(message.rcv_slot)
            if named is None or named.gen != message.rcv_gen:
                self.counters[STALE] += 1
                self.events.append(("drop_stale", peer, message))
                return
        duplicate = self._started(source.key) is not None
        if duplicate and self.rules.duplicate_check == "before":
            self.events.append(("drop_duplicate", peer, message))
            return
        target = self._earliest(message)
        if message.kind == ACK and not self.rules.ack_is_hint:
            named = self.recvs.get(message.rcv_slot)
            if named is not None and named.state == "posted" and named.gen == message.rcv_gen:
                target = named
        if target is None:
            if not duplicate:
                self.counters[UNMATCHED] += 1
            self.events.append(("drop_unmatched", peer, message))
            return
        if duplicate and self.rules.duplicate_check == "after":
            self.matcher.remove(target.slot)
            target.state = "lost"
            self.events.append(("drop_duplicate", peer, message))
            return
        self._start(target, source)

    def _start(self, entry, source):
        self.matcher.remove(entry.slot)
        entry.state = "started"
        entry.source = source
        if self.rules.cancel_rcv_rdy_on_start:
            self._cancel("r", entry.slot, (RCV_RDY,))
        if self.rules.cancel_copies_on_start:
            for target in sorted(entry.rdy_sent - {source.peer}):
                self._owe("r", entry.slot, RCV_CANCEL, target)
        op = entry.op
        entry.truncated = source.length > op.length or source.length % op.element != 0
        self.events.append(("start", op.name, entry.slot, entry.gen, source.key, source))
        if entry.truncated:
            self.events.append(("truncated", op.name, entry.slot))
            self.abort_schedule(op.schedule)

    def transfers(self):
        """Started receives still waiting for their data."""
        return [entry for entry in self.recvs.values() if entry.state == "started"]

    def data_done(self, slot):
        entry = self.recvs[slot]
        if entry.state != "started":
            raise ProtocolError(f"{self.name}: data done for receive slot {slot} in state {entry.state}")
        entry.state = "finwait"
        self._owe("r", slot, FIN, entry.source.peer)
        self.events.append(("data_done", entry.op.name, slot))

    def _fin_ack(self, peer, message):
        entry = self.recvs.get(message.rcv_slot)
        if entry is None:
            if self.rules.drop_at_free_slot or self.recv_count[message.rcv_slot] != message.rcv_gen & ((1 << self.count_bits) - 1):
                self.counters[STALE] += 1
                self.events.append(("drop_stale", peer, message))
            else:
                self.events.append(("recv_complete", None, message.rcv_slot, message.rcv_gen, None))
            return
        if entry.gen != message.rcv_gen or (entry.aborting and entry.state == "closing"):
            # An aborted receive held only for its RCV_CANCELs counts as freed
            self.counters[STALE] += 1
            self.events.append(("drop_stale", peer, message))
            return
        if entry.state != "finwait" or self.owes("r", entry.slot, FIN):
            self.errors.append(f"FIN_ACK {message} for receive in state {entry.state}")
            return
        if entry.source.key != (peer, message.snd_slot, message.snd_gen):
            self.errors.append(f"FIN_ACK {message} from a send other than {entry.source.key}")
        self.events.append(("recv_complete", entry.op.name, entry.slot, entry.gen, entry.source.key))
        self._close_recv(entry)

    def _close_recv(self, entry):
        """Free a receive, or hold it until its owed RCV_CANCELs have left."""
        if self.owes("r", entry.slot, RCV_CANCEL):
            entry.state = "closing"
            return
        self._free_recv(entry)

    def _free_recv(self, entry):
        if entry.slot in self.matcher:
            self.matcher.remove(entry.slot)
        self._cancel("r", entry.slot, (RCV_RDY, FIN, RCV_CANCEL))
        del self.recvs[entry.slot]
        self.recv_count[entry.slot] = self._next(self.recv_count[entry.slot])
        self.events.append(("free_recv", entry.op.name, entry.slot, entry.gen))

    # Abort

    def abort_schedule(self, schedule):
        for entry in list(self.sends.values()):
            if entry.op.schedule == schedule:
                self.abort_send(entry.slot)
        for entry in list(self.recvs.values()):
            if entry.op.schedule == schedule:
                self.abort_receive(entry.slot)

    def abort_send(self, slot):
        entry = self.sends[slot]
        if entry.aborting:
            return
        entry.aborting = True
        self._cancel("s", slot, (SND_RDY, ACK))
        if self.owes("s", slot, FIN_ACK):
            return
        taken = entry.request if entry.state == "matched" else None
        self._free_send(entry)
        if taken is not None and self.rules.reanswer_on_fin:
            entry = self._accepting(taken)
            if entry is not None:
                self._answer(entry, taken)

    def abort_receive(self, slot):
        entry = self.recvs[slot]
        if entry.aborting:
            return
        entry.aborting = True
        if entry.state == "posted":
            self.matcher.remove(slot)
            self._cancel("r", slot, (RCV_RDY,))
            if entry.rdy_sent and self.rules.cancel_posted_on_abort:
                entry.state = "cancelling"
                for target in sorted(entry.rdy_sent):
                    self._owe("r", slot, RCV_CANCEL, target)
            else:
                self._free_recv(entry)
        elif entry.state == "finwait" and not self.owes("r", slot, FIN) and self.rules.free_without_fin_ack:
            self._close_recv(entry)

    # Checks

    def owed_summary(self):
        return [(side, slot, TYPE_NAMES[kind], peer) for side, slot, kind, peer in self.pending()]


# A network of protocol engines with in-order channels


class FaultPlan:
    """Message and completion faults, each rule applied to its first `count` matches.

    Message actions: drop, duplicate, delay (cycles). Completion actions:
    delay (cycles), fail (status, with or without data), timeout (cycles of
    silence, then the late response and completion).
    """

    def __init__(self):
        self.message_rules = []
        self.completion_rules = []
        self.log = []

    def add(self, action, match=None, count=1, cycles=0):
        self.message_rules.append({"action": action, "match": match or (lambda src, dst, m: True), "count": count, "cycles": cycles})
        return self

    def add_completion(self, action, match=None, count=1, cycles=0, status=1, data=True):
        self.completion_rules.append({"action": action, "match": match or (lambda wr: True), "count": count, "cycles": cycles, "status": status, "data": data})
        return self

    def message(self, src, dst, message):
        """Return [(extra delay, message)] to deliver in place of message."""
        for rule in self.message_rules:
            if rule["count"] and rule["match"](src, dst, message):
                rule["count"] -= 1
                self.log.append((rule["action"], src, dst, message))
                if rule["action"] == "drop":
                    return []
                if rule["action"] == "duplicate":
                    return [(0, message), (0, message)]
                if rule["action"] == "delay":
                    return [(rule["cycles"], message)]
        return [(0, message)]

    def completion(self, wr):
        """Return (delay, status, deliver data) for a work request."""
        for rule in self.completion_rules:
            if rule["count"] and rule["match"](wr):
                rule["count"] -= 1
                self.log.append((rule["action"], wr))
                if rule["action"] in ("delay", "timeout"):
                    return rule["cycles"], D.CPL_STATUS_OK, True
                if rule["action"] == "fail":
                    return 0, rule["status"], rule["data"]
        return 0, D.CPL_STATUS_OK, True


class Network:
    """Protocol engines joined by channels that keep order per source and destination."""

    def __init__(self, engines, memories=None, faults=None, rng=None, data_hook=None):
        self.engines = {engine.peer: engine for engine in engines}
        self.data_hook = data_hook
        self.channels = {}
        self.memories = memories or {}
        self.faults = faults or FaultPlan()
        self.rng = rng or random.Random(0)
        self.trace = []

    def emit(self, peer, kind, name, target=None):
        """Send the pending `kind` of operation `name` at `peer`."""
        engine = self.engines[peer]
        return self.send(peer, engine.emit(engine.find(kind, name, target)))

    def send(self, src, emitted):
        dst, message = emitted
        self.trace.append(("send", src, dst, message))
        for _, copy in self.faults.message(src, dst, message):
            self.channels.setdefault((src, dst), deque()).append(copy)
        return message

    def head(self, src, dst):
        channel = self.channels.get((src, dst))
        return channel[0] if channel else None

    def deliver(self, src, dst):
        message = self.channels[(src, dst)].popleft()
        self.trace.append(("deliver", src, dst, message))
        self.engines[dst].receive(src, message)
        return message

    def deliver_all(self, src, dst):
        while self.channels.get((src, dst)):
            self.deliver(src, dst)

    def finish_data(self, peer, name):
        engine = self.engines[peer]
        slot = engine.slot_of(name)
        self.copy(engine, engine.recvs[slot])
        engine.data_done(slot)

    def copy(self, engine, entry):
        """Move a started receive's data from the sender's memory."""
        if entry.truncated or entry.aborting or entry.orphan:
            return
        if self.data_hook is not None:
            self.data_hook(engine, entry)
        source = entry.source
        sender = self.memories.get(source.peer)
        receiver = self.memories.get(engine.peer)
        if sender is not None and receiver is not None:
            receiver.write(entry.op.addr, sender.read(source.addr, source.length))

    def busy(self):
        return any(self.channels.values()) or any(engine.owed or engine.transfers() for engine in self.engines.values())

    def step(self, policy="fifo"):
        """Make one random move: deliver a channel head, emit an entry or finish a transfer."""
        moves = [("deliver", key) for key, channel in self.channels.items() if channel]
        for peer, engine in self.engines.items():
            if engine.owed:
                moves.append(("emit", peer))
            for entry in engine.transfers():
                moves.append(("data", (peer, entry.slot)))
        if not moves:
            return False
        kind, arg = moves[0] if policy == "fifo" else self.rng.choice(moves)
        if kind == "deliver":
            self.deliver(*arg)
        elif kind == "emit":
            self.send(arg, self.engines[arg].emit_next("fifo" if policy == "fifo" else "random"))
        else:
            engine = self.engines[arg[0]]
            self.copy(engine, engine.recvs[arg[1]])
            engine.data_done(arg[1])
        return True

    def settle(self, policy="fifo", limit=100_000):
        for _ in range(limit):
            if not self.step(policy):
                return
        raise ProtocolError("network did not settle")


class Oracle:
    """Safety and progress checks over a network, from the engines' events."""

    def __init__(self, network):
        self.network = network

    def double_matches(self):
        """Send uses started by more than one receive, or by a receive that was lost."""
        starts = {}
        found = []
        for peer, engine in self.network.engines.items():
            for event in engine.events:
                if event[0] == "start":
                    starts.setdefault(event[4], []).append((peer, event[1]))
        for key, who in starts.items():
            if len(who) > 1:
                found.append(f"send {key} started {who}")
        return found

    def lost(self):
        found = []
        for peer, engine in self.network.engines.items():
            for entry in engine.recvs.values():
                if entry.state == "lost":
                    found.append(f"{engine.name} {entry.op.name} removed from the matcher and never started")
            found += [f"{engine.name}: {text}" for text in engine.errors]
            for event in engine.events:
                if event[0] == "recv_complete" and event[1] is None:
                    found.append(f"{engine.name} completed free receive slot {event[2]}")
        return found

    def stuck(self):
        """What keeps a settled network from being finished."""
        found = []
        for peer, engine in self.network.engines.items():
            for entry in engine.sends.values():
                if entry.state == "matched":
                    found.append(f"{engine.name} {entry.op.name} matched to {entry.request.key} and never answered")
                elif entry.state == "done" or entry.aborting:
                    found.append(f"{engine.name} {entry.op.name} {entry.state} and not freed")
            for entry in engine.recvs.values():
                if entry.state != "posted" or entry.aborting:
                    found.append(f"{engine.name} {entry.op.name} {entry.state} and not freed")
                    continue
                for other_peer, other in self.network.engines.items():
                    for send in other.sends.values():
                        if send.state == "unmatched" and send.peer == peer and entry.op.accepts(send.op.comm, send.src_rank, send.op.tag):
                            found.append(f"{engine.name} {entry.op.name} and {other.name} {send.op.name} never matched")
        return found

    def completed(self, peer):
        engine = self.network.engines[peer]
        return {event[1] for event in engine.events if event[0] in ("send_complete", "recv_complete") and event[1]}

    def source_of(self, peer, name):
        """The send (peer, name) whose data the named receive completed with."""
        engine = self.network.engines[peer]
        for event in engine.events:
            if event[0] == "recv_complete" and event[1] == name:
                src = event[4]
                sender = self.network.engines[src[0]]
                for other in sender.events:
                    if other[0] == "post_send" and (other[2], other[3]) == src[1:]:
                        return (src[0], other[1])
        return None

    def problems(self):
        return self.double_matches() + self.lost() + self.stuck()


# The engine under test, checked from its transport ports


class SendUse:
    def __init__(self, slot, gen, message, peer):
        self.slot = slot
        self.gen = gen
        self.envelope = message.envelope
        self.length = message.length
        self.addr = message.addr
        self.peer = peer
        self.fins = []
        self.closed = False
        self.acks = set()


class RecvUse:
    def __init__(self, slot, gen):
        self.slot = slot
        self.gen = gen
        self.pattern = None
        self.targets = set()
        self.fin = None
        self.cancelled = set()
        self.fin_acked = False
        self.closed = False


class Announcement:
    def __init__(self, peer, message):
        self.peer = peer
        self.message = message
        self.claimed = None


class EngineScoreboard:
    """Checks what one engine sends against the rules, given what it received.

    The engine's own slot numbers are learned from its messages. Checks are
    made in the order of the engine's streams, so they hold whatever the
    engine's internal latency is. Generation reuse is checked exactly unless
    `aborts` is set, because an abort frees slots without a message. With
    `aborts` clear, expected_counters() gives the exact stale-drop count.
    """

    def __init__(self, peer, comms, incarnation=0, aborts=False, rules=None, sends=None):
        self.peer = peer
        self.comms = comms
        self.incarnation = incarnation
        self.aborts = aborts
        self.rules = rules or Rules()
        self.expected_sends = list(sends) if sends is not None else None
        self.send_uses = {}
        self.send_last = {}
        self.recv_uses = {}
        self.recv_last = {}
        self.requests = {}
        self.holders = {}
        self.announcements = {}
        self.reads = {}
        self.open_reads = {}
        self.stale = 0
        self.errors = []
        self.log = []
        self.one_sided = []
        self.check_one_sided = False

    def error(self, text):
        self.errors.append(text)

    def expect_one_sided(self, opcode, peer, local_addr, remote_addr, length):
        """An RDMA read of a GET piece or the RDMA write of a PUT that the engine must issue once.

        A bench that names its PUTs this way has every RDMA write checked against them; other
        benches check what a PUT leaves in the peer's memory instead.
        """
        self.check_one_sided = True
        self.one_sided.append((opcode, peer, local_addr, remote_addr, length))

    def _take_one_sided(self, wr):
        key = (wr.opcode, wr.peer, wr.local_addr, wr.remote_addr, wr.length)
        if key in self.one_sided:
            self.one_sided.remove(key)
            return True
        return False

    # Engine outputs

    def outbound(self, peer, message, wr=None):
        """A SEND_INLINE and its paired m_axis_ctl beat."""
        self.log.append(("out", peer, message))
        if wr is not None:
            for problem in wr.problems():
                self.error(f"work request of {message}: {problem}")
            if wr.opcode != D.WR_SEND_INLINE:
                self.error(f"{message} paired with opcode {wr.opcode}")
        for problem in message.problems():
            self.error(f"{message} to peer {peer}: {problem}")
        handler = {
            SND_RDY: self._out_snd_rdy,
            ACK: self._out_ack,
            FIN_ACK: self._out_fin_ack,
            RCV_RDY: self._out_rcv_rdy,
            FIN: self._out_fin,
            RCV_CANCEL: self._out_rcv_cancel,
        }.get(message.kind)
        if handler is not None:
            handler(peer, message)

    def _incarnation(self, gen, what):
        if gen >> COUNT_BITS != self.incarnation:
            self.error(f"{what} generation {gen:#x} not of incarnation {self.incarnation}")

    def _successor(self, last, uses, slot, gen, what):
        if slot not in last:
            return
        old = uses[(slot, last[slot])]
        if not old.closed and not self.aborts:
            self.error(f"{what} slot {slot} reused at {gen:#x} while generation {old.gen:#x} is live")
        if not self.aborts and (gen - old.gen) & ((1 << COUNT_BITS) - 1) != 1:
            self.error(f"{what} slot {slot} reused at {gen:#x} after {old.gen:#x}")

    def _check_rank(self, comm, rank, peer, what):
        info = self.comms.get(comm)
        if info is None:
            self.error(f"{what} on unknown communicator {comm}")
        elif rank >= info.size or info.peer(rank) != peer:
            self.error(f"{what} for rank {rank} sent to peer {peer}")

    def _send_use(self, peer, message):
        key = message.send_key
        use = self.send_uses.get(key)
        if use is None:
            self._incarnation(message.snd_gen, "send")
            self._successor(self.send_last, self.send_uses, message.snd_slot, message.snd_gen, "send")
            use = SendUse(message.snd_slot, message.snd_gen, message, peer)
            self.send_uses[key] = use
            self.send_last[message.snd_slot] = message.snd_gen
            info = self.comms.get(message.comm)
            if info is not None and message.src_rank != info.rank:
                self.error(f"{message} with SRC_RANK other than the local rank {info.rank}")
            self._check_rank(message.comm, message.dst_rank, peer, str(message))
            if self.expected_sends is not None:
                match = [op for op in self.expected_sends if (op.comm, op.rank, op.tag, op.length, op.addr) == (message.comm, message.dst_rank, message.tag, message.length, message.addr)]
                if match:
                    self.expected_sends.remove(match[0])
                else:
                    self.error(f"{message} announces no expected send")
            return use
        if use.closed:
            self.error(f"{message} after the FIN_ACK of its send")
        if message.envelope != use.envelope or peer != use.peer:
            self.error(f"{message} to peer {peer} differs from the envelope of its send")
        if message.kind != FIN_ACK and (message.length, message.addr) != (use.length, use.addr):
            self.error(f"{message} differs in LENGTH or ADDR from its send")
        return use

    def _out_snd_rdy(self, peer, message):
        self._send_use(peer, message)

    def _out_ack(self, peer, message):
        use = self._send_use(peer, message)
        key = (peer, message.rcv_slot, message.rcv_gen)
        request = self.requests.get(key)
        if request is None:
            self.error(f"{message} answers no RCV_RDY the engine received from peer {peer}")
            return
        if request.wildcard:
            self.error(f"{message} answers wildcard request {key}")
        if not request.accepts(message.comm, message.src_rank, message.tag):
            self.error(f"{message} does not match request {request}")
        holder = self.holders.get(key)
        if holder is not None and holder is not use:
            self.error(f"{message}: request {key} already answered by send {holder.slot}.{holder.gen:#x}")
        if key in use.acks:
            self.error(f"second {message} for request {key}")
        use.acks.add(key)
        self.holders[key] = use

    def _out_fin_ack(self, peer, message):
        use = self.send_uses.get(message.send_key)
        fin = (peer, message.rcv_slot, message.rcv_gen)
        if use is None or fin not in use.fins:
            self.error(f"{message} answers no FIN the engine received")
            return
        if use.closed:
            self.error(f"second FIN_ACK {message}")
        if message.envelope != use.envelope:
            self.error(f"{message} differs from the envelope of its send")
        use.closed = True

    def _recv_use(self, message):
        key = message.recv_key
        use = self.recv_uses.get(key)
        if use is None:
            self._incarnation(message.rcv_gen, "receive")
            self._successor(self.recv_last, self.recv_uses, message.rcv_slot, message.rcv_gen, "receive")
            use = RecvUse(message.rcv_slot, message.rcv_gen)
            self.recv_uses[key] = use
            self.recv_last[message.rcv_slot] = message.rcv_gen
        elif use.closed:
            self.error(f"{message} after its receive was freed")
        return use

    def _out_rcv_rdy(self, peer, message):
        use = self._recv_use(message)
        if use.fin is not None:
            self.error(f"{message} after the FIN of its receive")
        if use.cancelled:
            self.error(f"{message} after a RCV_CANCEL of its receive")
        if peer in use.targets:
            self.error(f"second {message} to peer {peer}")
        use.targets.add(peer)
        pattern = (message.comm, bool(message.any_source), bool(message.any_tag), message.tag, message.dst_rank)
        if use.pattern is not None and (use.pattern[:4] != pattern[:4] or (not message.any_source and use.pattern[4] != message.src_rank)):
            self.error(f"{message} differs from the earlier RCV_RDY of its receive")
        use.pattern = (message.comm, bool(message.any_source), bool(message.any_tag), message.tag, message.src_rank)
        info = self.comms.get(message.comm)
        if info is not None and message.dst_rank != info.rank:
            self.error(f"{message} with DST_RANK other than the local rank {info.rank}")
        self._check_rank(message.comm, message.src_rank, peer, str(message))

    def _out_fin(self, peer, message):
        use = self._recv_use(message)
        if use.fin is not None:
            self.error(f"second FIN {message}")
        if peer in use.cancelled:
            self.error(f"{message} to peer {peer}, which already got RCV_CANCEL")
        use.fin = (peer, message.snd_slot, message.snd_gen)
        announcement = self.announcements.get(use.fin)
        if announcement is None:
            self.error(f"{message} names a send the engine never heard from peer {peer}")
            return
        if announcement.claimed is not None and announcement.claimed is not use and not self.aborts:
            other = announcement.claimed
            self.error(f"{message}: send {use.fin} already taken by receive {other.slot}.{other.gen:#x} (double match)")
        announcement.claimed = use
        source = announcement.message
        if message.envelope != source.envelope:
            self.error(f"{message} envelope differs from the announcement {source}")
        if use.pattern is not None:
            comm, any_source, any_tag, tag, rank = use.pattern
            if comm != source.comm or (not any_tag and tag != source.tag) or (not any_source and rank != source.src_rank):
                self.error(f"{message}: receive pattern {use.pattern} does not accept {source}")
        self._claim_reads(peer, use, source, message)

    def _claim_reads(self, peer, use, source, message):
        mine = [read for read in self.reads.values() if read["peer"] == peer and read["owner"] is None and source.addr <= read["remote"] < source.addr + source.length]
        for read in mine:
            read["owner"] = use
            if not read["done"]:
                self.error(f"{message} before its read at {read['remote']:#x} completed")
        if not mine:
            return
        covered = sorted((read["remote"] - source.addr, read["length"]) for read in mine)
        position = 0
        for offset, length in covered:
            if offset != position:
                self.error(f"{message}: reads cover {covered}, not [0, {source.length})")
                return
            position += length
        if position != source.length and not self.aborts:
            self.error(f"{message}: reads cover {position} of {source.length} bytes")

    def _out_rcv_cancel(self, peer, message):
        use = self.recv_uses.get(message.recv_key)
        if use is None or peer not in use.targets:
            self.error(f"{message} to peer {peer}, which got no RCV_RDY of it")
            return
        any_source = use.pattern is not None and use.pattern[1]
        if not self.aborts and not any_source:
            self.error(f"{message} of a receive without ANY_SOURCE and without an abort")
        if peer in use.cancelled:
            self.error(f"second {message} to peer {peer}")
        if use.fin is not None and use.fin[0] == peer:
            self.error(f"{message} to peer {peer}, whose send the receive started")
        use.cancelled.add(peer)
        self._settle_recv(use)

    def _settle_recv(self, use):
        """A receive is closed by its FIN_ACK and a RCV_CANCEL to every other copy.

        Without its FIN a receive is never closed here, because a RCV_CANCEL
        of a start and one of an abort look alike until the FIN leaves.
        """
        if use.fin is None:
            return
        any_source = use.pattern is not None and use.pattern[1]
        owed = use.targets - {use.fin[0]} - use.cancelled if any_source and self.rules.cancel_copies_on_start else set()
        use.closed = use.fin_acked and not owed

    def read_request(self, wr):
        """An RDMA_READ work request."""
        for problem in wr.problems():
            self.error(f"RDMA_READ tag {wr.tag}: {problem}")
        if self._take_one_sided(wr):
            return
        offered = [a for a in self.announcements.values() if a.peer == wr.peer and a.message.addr <= wr.remote_addr and wr.remote_addr + wr.length <= a.message.addr + a.message.length]
        if not offered:
            self.error(f"RDMA_READ of {wr.remote_addr:#x}+{wr.length} at peer {wr.peer} that no announcement offered")
        # Key each read by its order, because a tag is reused once its completion is in
        self.open_reads[wr.tag] = len(self.reads)
        self.reads[len(self.reads)] = {"tag": wr.tag, "peer": wr.peer, "remote": wr.remote_addr, "length": wr.length, "local": wr.local_addr, "done": False, "owner": None}

    def write_request(self, wr):
        """An RDMA_WRITE work request, which only a PUT issues."""
        if not self._take_one_sided(wr) and self.check_one_sided:
            self.error(f"RDMA_WRITE of {wr.length} bytes from {wr.local_addr:#x} to {wr.remote_addr:#x} at peer {wr.peer} that no PUT asked for")

    def read_completed(self, tag, status=0):
        read = self.reads.get(self.open_reads.pop(tag, None))
        if read is not None:
            read["done"] = True
            read["status"] = status

    # Engine inputs

    def inbound(self, peer, message):
        """A message the engine accepted on s_axis_ctl."""
        self.log.append(("in", peer, message))
        kind = message.kind
        if kind == RCV_RDY:
            self.requests[(peer, message.rcv_slot, message.rcv_gen)] = Request.of(peer, message)
        elif kind in (SND_RDY, ACK):
            key = (peer, message.snd_slot, message.snd_gen)
            if key not in self.announcements:
                self.announcements[key] = Announcement(peer, message)
            if kind == ACK and self.rules.ack_generation_check and not self._recv_live(message.recv_key):
                self.stale += 1
        elif kind == FIN:
            use = self.send_uses.get(message.send_key)
            held = (peer, message.rcv_slot, message.rcv_gen)
            for key, holder in list(self.holders.items()):
                if key == held or holder is use:
                    del self.holders[key]
            if use is None or use.closed:
                self.stale += 1
            elif not use.fins:
                use.fins.append(held)
        elif kind == FIN_ACK:
            use = self.recv_uses.get(message.recv_key)
            if use is None or use.closed or use.fin_acked or use.fin is None:
                self.stale += 1
            else:
                use.fin_acked = True
                self._settle_recv(use)
        elif kind == RCV_CANCEL:
            self.holders.pop((peer, message.rcv_slot, message.rcv_gen), None)

    def _recv_live(self, key):
        use = self.recv_uses.get(key)
        return use is not None and not use.closed

    # End of test

    def expected_counters(self):
        return {STALE: None if self.aborts else self.stale}

    def finish(self):
        problems = list(self.errors)
        if not self.aborts:
            for use in self.send_uses.values():
                if not use.closed:
                    problems.append(f"send {use.slot}.{use.gen:#x} never sent FIN_ACK")
            for use in self.recv_uses.values():
                if not use.closed:
                    problems.append(f"receive {use.slot}.{use.gen:#x} never completed")
        if self.expected_sends:
            problems.append(f"sends never announced: {self.expected_sends}")
        if self.one_sided:
            problems.append(f"PUT and GET transfers never issued: {self.one_sided[:6]}")
        for read in self.reads.values():
            if read["owner"] is None and not self.aborts:
                problems.append(f"read tag {read['tag']} of {read['remote']:#x} belongs to no FIN")
        return problems


# An emulated peer rank


class PeerRank:
    """A peer rank behind the transport: its protocol engine and its memory.

    The transport delivers messages with deliver() and collects what the
    peer sends with outgoing(). A started receive reads the engine's send
    buffer in pieces returned by reads(); each piece's data is given back
    with read_returned(), and the receive owes FIN when all have come back.
    """

    def __init__(self, peer, comms, memory, sends=(), receives=(), incarnation=0, policy="fifo", rng=None, rules=None):
        self.engine = ProtocolEngine(peer, comms, incarnation=incarnation, rng=rng, rules=rules)
        self.peer = peer
        self.memory = memory
        self.policy = policy
        self.waiting = {}
        self.issued = set()
        for op in sends:
            self.engine.post_send(op)
        for op in receives:
            self.engine.post_receive(op)

    def post_send(self, op):
        return self.engine.post_send(op)

    def post_receive(self, op):
        return self.engine.post_receive(op)

    def deliver(self, src, message):
        self.engine.receive(src, message)

    def outgoing(self, limit=None):
        out = []
        while self.engine.owed and (limit is None or len(out) < limit):
            out.append(self.engine.emit_next(self.policy))
        return out

    def reads(self):
        """New pieces to read: (slot, gen, remote peer, remote address, local address, length)."""
        out = []
        for entry in self.engine.transfers():
            key = (entry.slot, entry.gen)
            if key in self.issued:
                continue
            self.issued.add(key)
            source = entry.source
            if entry.truncated or entry.aborting:
                self.waiting[key] = 0
                self._check_done(entry)
                continue
            parts = pieces(entry.op.addr, source.addr, source.length)
            self.waiting[key] = len(parts)
            for _, local, remote, size in parts:
                out.append((entry.slot, entry.gen, source.peer, remote, local, size))
            if not parts:
                self._check_done(entry)
        return out

    def read_returned(self, slot, gen, local, data):
        entry = self.engine.recvs.get(slot)
        if entry is None or entry.gen != gen:
            return
        self.memory.write(local, data)
        self.waiting[(slot, gen)] -= 1
        self._check_done(entry)

    def _check_done(self, entry):
        if self.waiting.get((entry.slot, entry.gen)) == 0 and entry.state == "started":
            del self.waiting[(entry.slot, entry.gen)]
            self.engine.data_done(entry.slot)

    def completed(self):
        return [event for event in self.engine.events if event[0] in ("send_complete", "recv_complete")]
