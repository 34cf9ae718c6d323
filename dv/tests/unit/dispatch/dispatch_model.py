"""Transaction-level model of the dispatcher: ready queues, credit rounds, limit."""

from collections import deque

from mdo_defs import D

# shared constants under their full localparam names
C = {f"MDO_{name}": value for name, value in D.values.items()}
SCHEDS = C["MDO_SCHED_COUNT"]

# output streams: one per engine plus the NOP completion port
SEND, RECV, RDMA, LOCAL, NOP = range(5)
STREAM_NAMES = ("send", "recv", "rdma", "local", "nop")
TRANSFER_STREAMS = (SEND, RECV, RDMA, LOCAL)


def stream_of(opcode):
    """Map an operation code to the port that must carry it."""
    if opcode == C["MDO_OPC_SEND"]:
        return SEND
    if opcode in (C["MDO_OPC_RECV"], C["MDO_OPC_RECV_REDUCE"]):
        return RECV
    if opcode in (C["MDO_OPC_PUT"], C["MDO_OPC_GET"]):
        return RDMA
    if opcode == C["MDO_OPC_COPY"]:
        return LOCAL
    return NOP


def _put(word, value, lsb, width):
    return word | ((value & ((1 << width) - 1)) << lsb)


def pack_op(op):
    """Pack an operation record dict as the loader writes it."""
    word = 0
    word = _put(word, op["opcode"], C["MDO_OPR_OPCODE_LSB"], C["MDO_OPC_W"])
    word = _put(word, op["format"], C["MDO_OPR_FORMAT_LSB"], C["MDO_FMT_W"])
    word = _put(word, op["operator"], C["MDO_OPR_OPERATOR_LSB"], C["MDO_ROP_W"])
    word = _put(word, op["saturate"], C["MDO_OPR_SATURATE_BIT"], 1)
    word = _put(word, op["any_source"], C["MDO_OPR_ANY_SOURCE_BIT"], 1)
    word = _put(word, op["any_tag"], C["MDO_OPR_ANY_TAG_BIT"], 1)
    word = _put(word, op["comm"], C["MDO_OPR_COMM_LSB"], C["MDO_COMM_W"])
    word = _put(word, op["rank"], C["MDO_OPR_RANK_LSB"], C["MDO_RANK_W"])
    word = _put(word, op["peer"], C["MDO_OPR_PEER_LSB"], C["MDO_PEER_W"])
    word = _put(word, op["tag"], C["MDO_OPR_TAG_LSB"], C["MDO_TAG_W"])
    word = _put(word, op["length"], C["MDO_OPR_LENGTH_LSB"], C["MDO_LEN_W"])
    word = _put(word, op["addr_a"] >> 7, C["MDO_OPR_ADDR_A_LSB"], C["MDO_ALIGNED_ADDR_W"])
    word = _put(word, op["addr_b"] >> 7, C["MDO_OPR_ADDR_B_LSB"], C["MDO_ALIGNED_ADDR_W"])
    word = _put(word, op.get("local_rank", 0), C["MDO_OPR_LOCAL_RANK_LSB"], C["MDO_RANK_W"])
    return word


def expected_desc(sched, vertex, op):
    """Descriptor an engine must receive for this operation."""
    word = 0
    word = _put(word, sched, C["MDO_DSC_SCHED_LSB"], C["MDO_SCHED_W"])
    word = _put(word, vertex, C["MDO_DSC_VERTEX_LSB"], C["MDO_VERTEX_W"])
    word = _put(word, op["opcode"], C["MDO_DSC_OPCODE_LSB"], C["MDO_OPC_W"])
    word = _put(word, op["format"], C["MDO_DSC_FORMAT_LSB"], C["MDO_FMT_W"])
    word = _put(word, op["operator"], C["MDO_DSC_OPERATOR_LSB"], C["MDO_ROP_W"])
    word = _put(word, op["saturate"], C["MDO_DSC_SATURATE_BIT"], 1)
    word = _put(word, op["any_source"], C["MDO_DSC_ANY_SOURCE_BIT"], 1)
    word = _put(word, op["any_tag"], C["MDO_DSC_ANY_TAG_BIT"], 1)
    word = _put(word, op["comm"], C["MDO_DSC_COMM_LSB"], C["MDO_COMM_W"])
    word = _put(word, op["rank"], C["MDO_DSC_RANK_LSB"], C["MDO_RANK_W"])
    word = _put(word, op["peer"], C["MDO_DSC_PEER_LSB"], C["MDO_PEER_W"])
    word = _put(word, op["tag"], C["MDO_DSC_TAG_LSB"], C["MDO_TAG_W"])
    word = _put(word, op["length"], C["MDO_DSC_LENGTH_LSB"], C["MDO_LEN_W"])
    word = _put(word, op["addr_a"], C["MDO_DSC_ADDR_A_LSB"], C["MDO_ADDR_W"])
    word = _put(word, op["addr_b"], C["MDO_DSC_ADDR_B_LSB"], C["MDO_ADDR_W"])
    word = _put(word, op.get("local_rank", 0), C["MDO_DSC_LOCAL_RANK_LSB"], C["MDO_RANK_W"])
    return word


def random_op(rng, opcode):
    """Random operation record fields with 128-byte aligned addresses."""
    return {
        "opcode": opcode,
        "format": rng.randrange(8),
        "operator": rng.randrange(8),
        "saturate": rng.randrange(2),
        "any_source": rng.randrange(2),
        "any_tag": rng.randrange(2),
        "comm": rng.randrange(64),
        "rank": rng.randrange(1 << 16),
        "peer": rng.randrange(1 << 16),
        "tag": rng.randrange(1 << 32),
        "length": rng.randrange(1 << 32),
        "addr_a": rng.randrange(1 << 57) << 7,
        "addr_b": rng.randrange(1 << 57) << 7,
        "local_rank": rng.randrange(1 << 16),
    }


class Rounds:
    """Credit rounds of one class.

    A pick cannot be predicted exactly from the ports, because a schedule
    picked in the last 3 cycles (5 when the pick emptied its queue) is busy
    and is passed over. Picks are at most one per cycle, so such a schedule
    is among the last 3 (or 5) picks of the class, and only those may be
    passed over while they are ready and have credit.
    """

    def __init__(self):
        self.credit = [0] * SCHEDS
        self.last = SCHEDS - 1
        self.recent = deque(maxlen=5)
        self.rounds = 0

    def _maybe_busy(self, sched):
        for age, (picked, window) in enumerate(reversed(self.recent), 1):
            if picked == sched and age <= window:
                return True
        return False

    def allowed(self, ready, weight):
        """Schedules the next pick may take, in pick order; starts a round when no ready schedule has credit."""
        if not any(self.credit[s] > 0 for s in ready):
            self.credit = [weight(s) for s in range(SCHEDS)]
            self.rounds += 1
        found = []
        for step in range(1, SCHEDS + 1):
            sched = (self.last + step) % SCHEDS
            if sched in ready and self.credit[sched] > 0:
                found.append(sched)
                if not self._maybe_busy(sched):
                    break
        return found

    def take(self, sched, emptied):
        self.credit[sched] -= 1
        self.last = sched
        self.recent.append((sched, 5 if emptied else 3))


class DispatchModel:
    """Ready queues per stream and schedule, with the pick order of each stream."""

    def __init__(self):
        self.queues = {(st, s): deque() for st in range(5) for s in range(SCHEDS)}
        self.weight = [0] * SCHEDS
        self.limit = [0] * SCHEDS
        self.outstanding = [0] * SCHEDS
        self.aborting = set()
        self.rounds = [Rounds() for _ in range(5)]

    def configure(self, sched, weight, limit):
        self.weight[sched] = weight
        self.limit[sched] = limit

    def weight_of(self, sched):
        return self.weight[sched] or 1

    def limit_of(self, sched):
        return self.limit[sched] or 4096

    def release(self, sched, vertex, stream):
        if sched not in self.aborting:
            self.queues[(stream, sched)].append(vertex)

    def eligible(self, stream):
        return {
            s
            for s in range(SCHEDS)
            if self.queues[(stream, s)]
            and s not in self.aborting
            and (stream == NOP or self.outstanding[s] < self.limit_of(s))
        }

    def _pop(self, stream, sched):
        queue = self.queues[(stream, sched)]
        vertex = queue.popleft()
        self.rounds[stream].take(sched, not queue)
        if stream != NOP:
            self.outstanding[sched] += 1
        return vertex

    def next(self, stream):
        """Pop the next (schedule, vertex) of a stream with no schedule busy, or None."""
        ready = self.eligible(stream)
        if not ready:
            return None
        sched = self.rounds[stream].allowed(ready, self.weight_of)[0]
        return sched, self._pop(stream, sched)

    def take(self, stream, sched, vertex):
        """Check a pick seen at a port against the order and apply it; return a fault or None.

        A pick out of order is still applied, so that the queues stay those of
        the design and later picks can be checked.
        """
        ready = self.eligible(stream)
        if not ready:
            return f"{STREAM_NAMES[stream]}: picked {(sched, vertex)} with no schedule ready"
        allowed = self.rounds[stream].allowed(ready, self.weight_of)
        if sched not in ready:
            return f"{STREAM_NAMES[stream]}: picked schedule {sched}, which is not ready"
        head = self.queues[(stream, sched)][0]
        self._pop(stream, sched)
        if sched not in allowed:
            return f"{STREAM_NAMES[stream]}: picked schedule {sched}, the order allows {allowed}"
        if head != vertex:
            return f"{STREAM_NAMES[stream]} {sched}: vertex {vertex}, the head of the queue is {head}"
        return None

    def complete(self, sched):
        self.outstanding[sched] -= 1

    def hand_back(self, sched, vertex):
        self.outstanding[sched] -= 1
        if sched not in self.aborting:
            self.queues[(RECV, sched)].appendleft(vertex)

    def abort_begin(self, sched):
        self.aborting.add(sched)
        for stream in range(5):
            self.queues[(stream, sched)].clear()

    def abort_end(self, sched):
        self.aborting.discard(sched)
        self.outstanding[sched] = 0
