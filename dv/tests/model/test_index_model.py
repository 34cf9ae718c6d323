"""Hashed index model: set numbers, placement, stash and the full condition."""

import json
import random
from pathlib import Path

from model.index import (
    ENVELOPE_BITS,
    MATCHED_BITS,
    PEER_BITS,
    STARTED_BITS,
    STASH,
    WAYS,
    HashIndex,
    envelope_key,
    matched_key,
    peer_key,
    set_numbers,
    started_key,
)

INDEX_KEYS = Path(__file__).resolve().parents[1] / "cases" / "index_keys.json"


def test_reference_set_numbers():
    cases = [
        (envelope_key(5, 3, 0x1234), ENVELOPE_BITS, (677, 535)),
        (peer_key(5, 2), PEER_BITS, (754, 753)),
        (matched_key(2, 7), MATCHED_BITS, (522, 374)),
        (started_key(2, 7, 0x101), STARTED_BITS, (607, 816)),
    ]
    for key, width, want in cases:
        assert set_numbers(key, width) == want, f"key {key:#x} of {width} bits"


def colliding_tags():
    keys = json.loads(INDEX_KEYS.read_text())["send_envelope"]
    return [envelope_key(keys["comm"], keys["rank"], tag) for tag in keys["tags"]]


def test_stored_keys_collide():
    cases = json.loads(INDEX_KEYS.read_text())
    send = cases["send_envelope"]
    sets = {set_numbers(key, ENVELOPE_BITS) for key in colliding_tags()}
    assert sets == {(send["h0"], send["h1"])}
    started = cases["receive_started"]
    sets = {set_numbers(started_key(started["peer"], slot, gen), STARTED_BITS) for slot, gen in started["slots"]}
    assert sets == {(started["h0"], started["h1"])}


def test_seventeenth_colliding_key_is_full():
    index = HashIndex(ENVELOPE_BITS)
    keys = colliding_tags()[: 2 * WAYS + STASH + 1]
    results = [index.insert(key) for key in keys]
    assert results == [True] * (2 * WAYS + STASH) + [False]
    assert index.stash == keys[2 * WAYS : 2 * WAYS + STASH]

    # A held key inserts again without room
    assert index.insert(keys[0])


def test_placement_prefers_the_emptier_set_and_bank_0():
    index = HashIndex(ENVELOPE_BITS)
    keys = colliding_tags()[:3]
    for key in keys:
        index.insert(key)
    banks = [index.where[key][0] for key in keys]
    assert banks == [0, 1, 0]


def test_removal_moves_the_lowest_stash_entry_in():
    index = HashIndex(ENVELOPE_BITS)
    keys = colliding_tags()[: 2 * WAYS + 2]
    for key in keys:
        index.insert(key)
    first_stashed = keys[2 * WAYS]
    freed = index.where[keys[0]]
    index.remove(keys[0])
    assert index.where[first_stashed] == freed
    assert index.stash[:2] == [None, keys[2 * WAYS + 1]]
    assert index.insert(keys[0])
    assert index.where[keys[0]] == ("stash", 0)


def test_stored_peer_keys_overfill_three_sets():
    stored = json.loads(INDEX_KEYS.read_text())["send_peer"]
    keys = [peer_key(comm, peer) for comm, peer in stored["keys"]]
    sets = {set_numbers(key, PEER_BITS) for key in keys}
    assert {h0 for h0, _ in sets} == {stored["h0"]}
    assert {h1 for _, h1 in sets} == set(stored["h1"])
    assert len(keys) == 3 * WAYS + STASH + 1

    # Some insert fails in every order, and any 16 keys fit
    rand = random.Random("peer")
    for _ in range(32):
        rand.shuffle(keys)
        index = HashIndex(PEER_BITS)
        assert not all(index.insert(key) for key in keys)
        index = HashIndex(PEER_BITS)
        assert all(index.insert(key) for key in keys[: 2 * WAYS + STASH])


def test_stored_matched_keys_collide():
    stored = json.loads(INDEX_KEYS.read_text())["send_matched"]
    keys = [matched_key(peer, slot) for peer, slot in stored["keys"]]
    assert {set_numbers(key, MATCHED_BITS) for key in keys} == {(stored["h0"], stored["h1"])}
    assert len({peer for peer, _ in stored["keys"]}) == len(keys)
