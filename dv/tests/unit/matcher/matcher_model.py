"""Reference model of the tag matcher: posting, ordered matching and removal."""

from collections import deque

COMM_COUNT = 64
WAYS = 4
SET_BITS = 10

# H3 hash masks of the two bin banks, one per set bit (bit 0 first), over the
# 54-bit envelope {comm, rank, tag}.
HASH_MASKS = (
    (
        0x2430E0394DF2D2, 0x256899C2930EED, 0x12F4993ECE5641, 0x39233490C78CFF, 0x21589A1FA24D7F,
        0x2866D74C8B580A, 0x1C541EFD019A66, 0x064712CBFE3C96, 0x39052175FA3E05, 0x3A7178A5990E22,
    ),
    (
        0x3ACE5BD016BB2A, 0x0602DD5395FF86, 0x0B4F87A9930FC7, 0x3C0AADDE789C2D, 0x182390F8131AFC,
        0x05E4645474B3CF, 0x176ECDA49B033B, 0x339B1AC10EBD01, 0x1F05A83AA5D5A2, 0x2D41DF8DC253FA,
    ),
)


def envelope_key(comm, rank, tag):
    return (comm << 48) | (rank << 32) | tag


def bin_set(bank, key):
    """Set number of `key` in `bank`: bit b is the parity of key AND mask b."""
    value = 0
    for bit, mask in enumerate(HASH_MASKS[bank]):
        value |= (bin(key & mask).count("1") & 1) << bit
    return value


class MatcherModel:
    """Posted receives per envelope in posting order, with per-communicator sequence quarters.

    Posts that need the ordered store (wildcards, or two full candidate sets)
    go to a store of `store_entries` receives and are handed back when it is
    full. With no store every such post is handed back. Posts that would open
    a quarter of their communicator's sequence space that still holds live
    receives are handed back too. A match takes the earliest posted receive
    of the communicator that accepts the envelope.
    """

    def __init__(self, seq_width=24, store_entries=0):
        self.seq_width = seq_width
        self.quarter_shift = seq_width - 2
        self.store_entries = store_entries
        self.clear()

    def clear(self):
        self.next_seq = [0] * COMM_COUNT
        self.quarter_live = [[0] * 4 for _ in range(COMM_COUNT)]
        self.queues = {}
        self.place = {}
        self.occupancy = ({}, {})
        self.live = {}
        self.post_order = 0
        self.handbacks = {"wildcard": 0, "quarter": 0, "full": 0, "store_full": 0}
        self.peak_live = 0
        self.store = {}
        self.peak_store = 0
        self.by_comm = [dict() for _ in range(COMM_COUNT)]

    def __len__(self):
        return len(self.live)

    def post(self, slot, comm, rank, tag, any_source=False, any_tag=False):
        """Return True if the receive is posted, False if it is handed back."""
        assert slot not in self.live, f"test error: slot {slot} posted twice"
        if (any_source or any_tag) and not self.store_entries:
            self.handbacks["wildcard"] += 1
            return False
        seq = self.next_seq[comm]
        quarter = seq >> self.quarter_shift
        opens_quarter = seq & ((1 << self.quarter_shift) - 1) == 0
        if opens_quarter and self.quarter_live[comm][quarter]:
            self.handbacks["quarter"] += 1
            return False
        key = envelope_key(comm, rank, tag)
        stored = bool(any_source or any_tag)
        if not stored and key not in self.queues:
            sets = (bin_set(0, key), bin_set(1, key))
            counts = [self.occupancy[bank].get(sets[bank], 0) for bank in (0, 1)]
            bank = 1 if counts[1] < counts[0] else 0
            if counts[bank] == WAYS:
                if not self.store_entries:
                    self.handbacks["full"] += 1
                    return False
                stored = True
            else:
                self.occupancy[bank][sets[bank]] = counts[bank] + 1
                self.place[key] = (bank, sets[bank])
                self.queues[key] = deque()
        if stored:
            if len(self.store) >= self.store_entries:
                self.handbacks["store_full"] += 1
                return False
            self.store[slot] = (comm, rank, tag, bool(any_source), bool(any_tag))
            self.peak_store = max(self.peak_store, len(self.store))
        else:
            self.queues[key].append(slot)
        self.by_comm[comm][slot] = (rank, tag, bool(any_source), bool(any_tag))
        self.live[slot] = (key, comm, seq, self.post_order)
        self.post_order += 1
        self.next_seq[comm] = (seq + 1) % (1 << self.seq_width)
        self.quarter_live[comm][quarter] += 1
        self.peak_live = max(self.peak_live, len(self.live))
        return True

    def match(self, comm, rank, tag):
        """Remove and return the earliest posted receive matching the envelope, or None."""
        if self.store_entries:
            return self._match_any(comm, rank, tag)
        key = envelope_key(comm, rank, tag)
        queue = self.queues.get(key)
        if not queue:
            return None
        slot = queue[0]
        self._remove(slot)
        return slot

    def _match_any(self, comm, rank, tag):
        # Scan the communicator in posting order, whatever structure holds each receive
        for slot, (want_rank, want_tag, any_source, any_tag) in self.by_comm[comm].items():
            if (any_source or want_rank == rank) and (any_tag or want_tag == tag):
                self._remove(slot)
                return slot
        return None

    def unpost(self, slot):
        """Remove a posted receive; a slot that is not posted is ignored."""
        if slot in self.live:
            self._remove(slot)
            return True
        return False

    def _remove(self, slot):
        key, comm, seq, _ = self.live.pop(slot)
        self.quarter_live[comm][seq >> self.quarter_shift] -= 1
        del self.by_comm[comm][slot]
        if self.store.pop(slot, None) is not None:
            return
        queue = self.queues[key]
        queue.remove(slot)
        if not queue:
            del self.queues[key]
            bank, number = self.place.pop(key)
            self.occupancy[bank][number] -= 1

    def live_envelopes(self):
        return list(self.queues)

    def queue_of(self, comm, rank, tag):
        return list(self.queues.get(envelope_key(comm, rank, tag), ()))
