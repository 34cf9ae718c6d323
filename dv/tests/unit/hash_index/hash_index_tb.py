"""Unit testbench of the hashed index."""

import cocotb

from hash_index_env import INIT_CYCLES, KEY_W, LIVE_KEYS, Bench
from hash_index_model import DELETE, INSERT, LOOKUP, UPDATE, colliding_keys


@cocotb.test()
async def init_random_ram(dut):
    """The sweep clears every set whatever the RAMs held, and the first cycle after it accepts."""
    bench = Bench(dut, 11)
    dut._log.info("reset, then a lookup held from the first cycle")
    bench.request(LOOKUP, bench.new_key())
    await bench.start()
    await bench.wait_init()
    await bench.drain()
    assert bench.issue_cycles[0] == bench.reset_release + bench.init_cycles, "first request not taken at once"
    dut._log.info("init sweep took %d cycles", bench.init_cycles)
    assert INIT_CYCLES <= bench.init_cycles <= INIT_CYCLES + 4, f"init took {bench.init_cycles} cycles"

    dut._log.info("random lookups, then inserts and lookups")
    for _ in range(2000):
        bench.request(LOOKUP, bench.rng.getrandbits(KEY_W))
    await bench.drain()
    keys = [bench.new_key() for _ in range(500)]
    for key in keys:
        bench.request(INSERT, key, bench.value())
    for key in keys:
        bench.request(LOOKUP, key)
    await bench.drain()
    assert bench.responses == 3001
    dut._log.info("%d responses, %d hash checks", bench.responses, bench.hash_checks)


async def same_key_sequences(bench, delay):
    rng = bench.rng
    for _ in range(40):
        key = bench.new_key()
        value_a, value_b, value_c = bench.value(), bench.value(), bench.value()
        steps = [
            (INSERT, key, value_a),
            (LOOKUP, key, 0),
            (UPDATE, key, value_b),
            (LOOKUP, key, 0),
            (DELETE, key, 0),
            (INSERT, key, value_c),
            (LOOKUP, key, 0),
            (DELETE, key, 0),
            (LOOKUP, key, 0),
            (UPDATE, key, value_a),
            (DELETE, key, 0),
            (INSERT, key, value_b),
            (DELETE, key, 0),
            (INSERT, key, value_a),
        ]
        for op, k, v in steps:
            bench.request(op, k, v, delay if rng.random() < 0.8 else rng.randrange(0, 5))
    await bench.drain()


@cocotb.test()
async def back_to_back(dut):
    """Operations on one key and on one set see each other at every spacing."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.wait_init()
    for delay in range(0, 6):
        dut._log.info("same-key sequences, %d idle cycles between requests", delay)
        await same_key_sequences(bench, delay)

    dut._log.info("one set pair shared by 20 keys")
    keys, target = colliding_keys(bench.hashes, 20, bench.rng)
    dut._log.info("keys collide in set %d of bank 0 and set %d of bank 1", *target)
    for delay in range(0, 6):
        values = {}
        for key in keys:
            values[key] = bench.value()
            bench.request(INSERT, key, values[key], delay)
        for key in keys:
            bench.request(LOOKUP, key, 0, delay)
        order = keys[:]
        bench.rng.shuffle(order)
        for key in order:
            bench.request(UPDATE, key, bench.value(), delay)
            bench.request(DELETE, key, 0, delay)
            bench.request(INSERT, key, bench.value(), delay)
            bench.request(LOOKUP, key, 0, delay)
        for key in order:
            bench.request(DELETE, key, 0, delay)
            bench.request(LOOKUP, key, 0, delay)
        await bench.drain()
        assert not any(key in bench.model.values for key in keys)
    dut._log.info(
        "%d responses, %d full, %d stash entries moved, %d hash checks",
        bench.responses,
        bench.full_responses,
        bench.model.moves,
        bench.hash_checks,
    )
    assert bench.model.moves > 0, "no stash entry moved back"

    assert bench.full_responses > 0, "the shared set pair never reported full"


@cocotb.test()
async def throughput(dut):
    """Modifying requests every 2 cycles, lookups every cycle, any key pattern."""
    bench = Bench(dut, 13)
    await bench.start()
    await bench.wait_init()
    keys, _ = colliding_keys(bench.hashes, 12, bench.rng)
    patterns = {
        "random inserts": [(INSERT, bench.rng.getrandbits(KEY_W)) for _ in range(1000)],
        "one set pair": [(op, key) for _ in range(40) for key in keys for op in (INSERT, UPDATE, DELETE)],
        "random lookups": [(LOOKUP, bench.rng.getrandbits(KEY_W)) for _ in range(1000)],
        "random mix": [(None, bench.rng.choice(keys)) for _ in range(1000)],
    }
    for name, requests in patterns.items():
        start = len(bench.issue_cycles)
        for op, key in requests:
            if op is None:
                op = bench.rng.choice([LOOKUP, UPDATE, DELETE] if key in bench.planned else [LOOKUP, INSERT])
            bench.request(op, key, bench.value())
        await bench.drain()
        issued = bench.issue_cycles[start:]
        span = issued[-1] - issued[0] + 1
        rate = len(issued) / span
        dut._log.info("%s: %d requests in %d cycles, %.3f per cycle", name, len(issued), span, rate)
        assert rate >= 0.5, f"{name}: {rate:.3f} requests per cycle"
        if name == "random lookups":
            assert span == len(issued), "lookups not accepted every cycle"


@cocotb.test()
async def churn_at_capacity(dut):
    """Fill to 4,096 random keys and churn there with no full response."""
    bench = Bench(dut, 14)
    await bench.start()
    await bench.wait_init()
    dut._log.info("fill to %d keys", LIVE_KEYS)
    await bench.fill(LIVE_KEYS, gap=0.2)
    assert len(bench.model) == LIVE_KEYS
    live = list(bench.model.values)
    rng = bench.rng
    bench.gap = 0.1
    for step in range(24000):
        roll = rng.random()
        if roll < 0.25 and live:
            index = rng.randrange(len(live))
            key = live[index]
            live[index] = live[-1]
            live.pop()
            bench.request(DELETE, key)
            key = bench.new_key()
            live.append(key)
            bench.request(INSERT, key, bench.value())
        elif roll < 0.6:
            key = rng.choice(live) if rng.random() < 0.7 else rng.getrandbits(KEY_W)
            bench.request(LOOKUP, key)
        elif roll < 0.8:
            key = rng.choice(live) if rng.random() < 0.8 else rng.getrandbits(KEY_W)
            bench.request(UPDATE, key, bench.value())
        else:
            key = bench.new_key()
            bench.request(DELETE if rng.random() < 0.5 else LOOKUP, key)
        if len(bench.queue) > 64:
            await bench.cycles(32)
        if step % 6000 == 0:
            dut._log.info("churn step %d, %d live keys, stash %d", step, len(bench.model), len(bench.model.stash))
    await bench.drain()
    dut._log.info(
        "%d responses at %d live keys, stash peak %d, %d stash entries moved, %d full",
        bench.responses,
        len(bench.model),
        bench.stash_peak,
        bench.model.moves,
        bench.full_responses,
    )
    assert len(bench.model) == LIVE_KEYS
    assert bench.full_responses == 0 and bench.model.full_count == 0


@cocotb.test()
async def adversarial_full(dut):
    """Keys that collide in both hashes fill their sets, then the stash, then report full."""
    bench = Bench(dut, 15)
    await bench.start()
    await bench.wait_init()
    await bench.fill(LIVE_KEYS)
    keys, target = colliding_keys(bench.hashes, 20, bench.rng, exclude=bench.model.values)
    dut._log.info("20 keys on set %d of bank 0 and set %d of bank 1 at %d live keys", *target, len(bench.model))
    values = {key: bench.value() for key in keys}
    for key in keys:
        bench.request(INSERT, key, values[key])
    await bench.drain()
    rejected = [key for key in keys if key not in bench.model.values]
    dut._log.info("stash %d, %d full responses", len(bench.model.stash), bench.full_responses)
    assert len(bench.model.stash) == 8 and rejected and bench.full_responses == len(rejected)

    dut._log.info("a full insert left the table unchanged")
    for key in list(bench.model.values) + rejected:
        bench.request(LOOKUP, key)
    await bench.drain()

    dut._log.info("free two ways, two stash entries move in, then two rejected keys fit")
    placed_way = next(key for key in keys if bench.model.place.get(key))
    placed_stash = next(key for key in keys if key in bench.model.stash)
    bench.request(DELETE, placed_way)
    bench.request(UPDATE, placed_stash, bench.value())
    bench.request(LOOKUP, placed_stash)
    bench.request(DELETE, placed_stash)
    for key in rejected:
        bench.request(INSERT, key, values[key])
    for key in keys:
        bench.request(LOOKUP, key)
    await bench.drain()
    assert all(key not in bench.model.values for key in rejected[2:])
    assert rejected[0] in bench.model.values and (len(rejected) < 2 or rejected[1] in bench.model.values)

    dut._log.info("empty the stash and the set pair")
    for key in keys:
        bench.request(DELETE, key)
        bench.request(LOOKUP, key)
    await bench.drain()
    assert len(bench.model.stash) == 0 and len(bench.model) == LIVE_KEYS
    dut._log.info("%d responses, %d full, %d stash entries moved", bench.responses, bench.full_responses, bench.model.moves)


@cocotb.test()
async def first_full_random(dut):
    """Insert random keys up to 8,192 and record where the first full appears."""
    bench = Bench(dut, 16)
    await bench.start()
    await bench.wait_init()
    attempts = 0
    while attempts < 8192:
        bench.request(INSERT, bench.new_key(), bench.value())
        attempts += 1
        if len(bench.queue) > 64:
            await bench.cycles(16)
    await bench.drain()
    dut._log.info(
        "first full at %s live keys, %d of %d inserts full, %d live at the end",
        bench.first_full,
        bench.full_responses,
        attempts,
        len(bench.model),
    )
    assert bench.first_full is not None and bench.first_full > LIVE_KEYS


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic drops work in flight, sweeps again and empties the table."""
    bench = Bench(dut, 17)
    await bench.start()
    await bench.wait_init()
    keys = [bench.new_key() for _ in range(600)]
    for key in keys:
        bench.request(INSERT, key, bench.value())
    await bench.drain()
    for key in keys:
        bench.request(bench.rng.choice([LOOKUP, UPDATE, DELETE]), key, bench.value())
    await bench.cycles(37)
    assert bench.expected, "no request in flight at the reset"
    dut._log.info("reset with %d responses outstanding", len(bench.expected))
    bench.queue.clear()
    bench.current = None
    await bench.reset()
    assert not int(dut.hix_init_done.value) and not int(dut.hix_rsp_valid.value)
    dut._log.info("lookups held from the first cycle after reset")
    for key in keys:
        bench.request(LOOKUP, key)
    await bench.wait_init()
    await bench.drain()
    first = bench.issue_cycles[-len(keys)]
    assert first == bench.reset_release + bench.init_cycles, "first request after the sweep not taken at once"
    for key in keys[:300]:
        bench.request(INSERT, key, bench.value())
        bench.request(LOOKUP, key)
    await bench.drain()
    dut._log.info("%d responses", bench.responses)
