"""Reference model of the hashed index: hash functions, placement and results."""

import numpy as np

LOOKUP, INSERT, DELETE, UPDATE = 0, 1, 2, 3
OP_NAMES = {LOOKUP: "lookup", INSERT: "insert", DELETE: "delete", UPDATE: "update"}

SET_BITS = 10
SETS = 1 << SET_BITS
WAYS = 4
STASH = 8

SUBSTITUTION = [0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2]

# per hash: the two rotations of each mixing round and the fold step
HASH_PARAMS = ((5, 17, 3), (11, 29, 7))


class Hashes:
    """The two set hashes for one key width, scalar and vectorized."""

    def __init__(self, key_bits):
        self.key_bits = key_bits
        self.width = -(-key_bits // 4) * 4
        self.mask = (1 << self.width) - 1

    def _rotate(self, value, amount):
        amount %= self.width
        return ((value << amount) | (value >> (self.width - amount))) & self.mask

    def _round(self, value, rot_a, rot_b):
        nibbles = [SUBSTITUTION[(value >> shift) & 0xF] for shift in range(0, self.width, 4)]
        value = sum(n << (4 * i) for i, n in enumerate(nibbles))
        return value ^ self._rotate(value, rot_a) ^ self._rotate(value, rot_b)

    def set_of(self, bank, key):
        rot_a, rot_b, step = HASH_PARAMS[bank]
        mixed = self._round(self._round(key, rot_a, rot_b), rot_a, rot_b)
        result = 0
        for chunk, start in enumerate(range(0, self.width, SET_BITS)):
            piece = (mixed >> start) & (SETS - 1)
            turn = (chunk * step) % SET_BITS
            result ^= ((piece << turn) | (piece >> (SET_BITS - turn))) & (SETS - 1)
        return result

    def sets_np(self, bank, keys):
        """Vectorized set_of over a uint64 array (key width up to 64 bits)."""
        assert self.width <= 64
        rot_a, rot_b, step = HASH_PARAMS[bank]
        # substitute four nibbles per table look-up
        wide = np.arange(1 << 16, dtype=np.uint64)
        table = np.zeros_like(wide)
        for shift in range(0, 16, 4):
            table |= np.array(SUBSTITUTION, dtype=np.uint64)[(wide >> np.uint64(shift)) & np.uint64(0xF)] << np.uint64(shift)
        mask = np.uint64(self.mask)
        width = self.width

        def rotate(value, amount):
            amount %= width
            return ((value << np.uint64(amount)) | (value >> np.uint64(width - amount))) & mask

        value = keys.astype(np.uint64)
        for _ in range(2):
            substituted = np.zeros_like(value)
            for shift in range(0, width, 16):
                piece = (value >> np.uint64(shift)) & np.uint64(0xFFFF)
                substituted |= table[piece] << np.uint64(shift)
            substituted &= mask
            value = substituted ^ rotate(substituted, rot_a) ^ rotate(substituted, rot_b)
        result = np.zeros_like(value)
        limit = np.uint64(SETS - 1)
        for chunk, start in enumerate(range(0, width, SET_BITS)):
            piece = (value >> np.uint64(start)) & limit
            turn = (chunk * step) % SET_BITS
            if turn:
                piece = ((piece << np.uint64(turn)) | (piece >> np.uint64(SET_BITS - turn))) & limit
            result ^= piece
        return result


class IndexModel:
    """Keys with values, placed as the specification says so that `full` is exact."""

    def __init__(self, hashes):
        self.hashes = hashes
        self.values = {}
        self.place = {}
        self.counts = ({}, {})
        self.slots = [None] * STASH
        self.full_count = 0
        self.moves = 0

    def __len__(self):
        return len(self.values)

    @property
    def stash(self):
        return [key for key in self.slots if key is not None]

    def candidate_sets(self, key):
        return self.hashes.set_of(0, key), self.hashes.set_of(1, key)

    def apply(self, op, key, value):
        """Return (hit, full, duplicate, old value or None) and update the table."""
        hit = key in self.values
        old = self.values.get(key)
        if op == LOOKUP:
            return hit, False, False, old
        if op == UPDATE:
            if hit:
                self.values[key] = value
            return hit, False, False, old
        if op == DELETE:
            if hit:
                del self.values[key]
                where = self.place.pop(key)
                if where is None:
                    self.slots[self.slots.index(key)] = None
                else:
                    self._refill(*where)
            return hit, False, False, old
        if hit:
            return True, False, True, old
        set0, set1 = self.candidate_sets(key)
        used0 = self.counts[0].get(set0, 0)
        used1 = self.counts[1].get(set1, 0)
        if min(used0, used1) < WAYS:
            bank, index = (1, set1) if used1 < used0 else (0, set0)
            self.counts[bank][index] = self.counts[bank].get(index, 0) + 1
            self.place[key] = (bank, index)
        elif None in self.slots:
            self.slots[self.slots.index(None)] = key
            self.place[key] = None
        else:
            self.full_count += 1
            return False, True, False, None
        self.values[key] = value
        return False, False, False, None

    def _refill(self, bank, index):
        """A freed way takes the lowest stash entry whose set in this bank is the freed set."""
        for slot, key in enumerate(self.slots):
            if key is not None and self.hashes.set_of(bank, key) == index:
                self.slots[slot] = None
                self.place[key] = (bank, index)
                self.moves += 1
                return
        self.counts[bank][index] -= 1

    def clear(self):
        self.__init__(self.hashes)


def colliding_keys(hashes, count, rng, exclude=(), chunk=1 << 21):
    """Return `count` distinct keys that share both candidate sets."""
    key_mask = (1 << hashes.key_bits) - 1
    first = rng.getrandbits(hashes.key_bits)
    target = (hashes.set_of(0, first), hashes.set_of(1, first))
    found = [first]
    generator = np.random.default_rng(rng.getrandbits(32))
    while len(found) < count:
        keys = generator.integers(0, 1 << 63, size=chunk, dtype=np.uint64) & np.uint64(key_mask)
        keys = keys[hashes.sets_np(0, keys) == target[0]]
        match = hashes.sets_np(1, keys) == target[1]
        for key in keys[match].tolist():
            if key not in found and key not in exclude:
                found.append(key)
    return found[:count], target
