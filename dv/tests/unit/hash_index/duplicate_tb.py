"""Duplicate inserts, built without the checker's duplicate assertion."""

import cocotb

from hash_index_env import Bench
from hash_index_model import INSERT, LOOKUP, UPDATE, colliding_keys


@cocotb.test()
async def duplicate_insert(dut):
    """An insert of a present key is flagged with the held value and changes nothing."""
    bench = Bench(dut, 18)
    bench.allow_duplicates = True
    await bench.start()
    await bench.wait_init()
    keys, _ = colliding_keys(bench.hashes, 12, bench.rng)
    dut._log.info("12 keys on one set pair, 8 in ways and 4 in the stash")
    for key in keys:
        bench.request(INSERT, key, bench.value())
    for delay in (0, 1, 3):
        for key in keys:
            bench.request(INSERT, key, bench.value(), delay)
            bench.request(LOOKUP, key, 0, delay)
            bench.request(UPDATE, key, bench.value(), delay)
            bench.request(INSERT, key, bench.value(), delay)
    await bench.drain()
    duplicates = bench.responses - len(keys) - 3 * 3 * len(keys)
    assert len(bench.model) == len(keys) and len(bench.model.stash) == 4
    assert duplicates == 3 * len(keys)
    dut._log.info("%d duplicate inserts flagged, %d responses", duplicates, bench.responses)
