"""Hashed protocol indexes of the send and receive engines."""

SBOX = (0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2)
# (a, c, s) of the set numbers h0 and h1, before a and c are reduced modulo m
SET_HASHES = ((5, 17, 3), (11, 29, 7))
SETS = 1024
WAYS = 4
STASH = 8

# Key widths of the four indexes
ENVELOPE_BITS = 54
PEER_BITS = 22
MATCHED_BITS = 28
STARTED_BITS = 40


def set_numbers(key, width):
    """Set numbers (h0, h1) of a key of `width` bits."""
    m = -(-width // 4) * 4
    mask = (1 << m) - 1
    sets = []
    for a, c, s in SET_HASHES:
        a %= m
        c %= m
        x = key
        for _ in range(2):
            x = sum(SBOX[(x >> i) & 0xF] << i for i in range(0, m, 4))
            x = x ^ ((x << a | x >> (m - a)) & mask) ^ ((x << c | x >> (m - c)) & mask)
        h = 0
        for j, i in enumerate(range(0, m, 10)):
            chunk, r = (x >> i) & 0x3FF, (j * s) % 10
            h ^= ((chunk << r) | (chunk >> (10 - r))) & 0x3FF
        sets.append(h)
    return tuple(sets)


def envelope_key(comm, rank, tag):
    return comm << 48 | rank << 32 | tag


def peer_key(comm, peer):
    return comm << 16 | peer


def matched_key(peer, rcv_slot):
    return peer << 12 | rcv_slot


def started_key(peer, snd_slot, snd_gen):
    return peer << 24 | snd_slot << 12 | snd_gen


class HashIndex:
    """Two banks of 4-way sets and a shared stash, with the placement rules of the engines.

    insert() returns False when the key finds no room, which is when the
    engine raises INDEX_FULL for the operation that made the insert.
    """

    def __init__(self, width):
        self.width = width
        self.banks = ({}, {})
        self.stash = [None] * STASH
        self.where = {}

    def holds(self, key):
        return key in self.where

    def insert(self, key):
        if key in self.where:
            return True
        sets = set_numbers(key, self.width)
        counts = [len(self.banks[bank].get(sets[bank], [])) for bank in (0, 1)]
        if min(counts) < WAYS:
            bank = 0 if counts[0] <= counts[1] else 1
            self.banks[bank].setdefault(sets[bank], []).append(key)
            self.where[key] = (bank, sets[bank])
            return True
        if None in self.stash:
            entry = self.stash.index(None)
            self.stash[entry] = key
            self.where[key] = ("stash", entry)
            return True
        return False

    def remove(self, key):
        place = self.where.pop(key, None)
        if place is None:
            return
        if place[0] == "stash":
            self.stash[place[1]] = None
            return
        bank, number = place
        self.banks[bank][number].remove(key)

        # Move the lowest stash entry that can use the freed way
        for entry, held in enumerate(self.stash):
            if held is not None and set_numbers(held, self.width)[bank] == number:
                self.stash[entry] = None
                self.banks[bank][number].append(held)
                self.where[held] = (bank, number)
                return
