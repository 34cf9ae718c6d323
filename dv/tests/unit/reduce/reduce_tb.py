"""Reduce datapath testbench."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from reduce_ref import (
    BYTE_FORMATS,
    D,
    FORMAT_CODE,
    LAYOUT,
    OPERATOR_CODE,
    PAIRS,
    all_byte_pairs,
    expected_beat,
    expected_elements,
    join,
    lanes,
    split,
)

VARIANT = int(os.environ.get("MDO_VARIANT", "0"))
LATENCY = D.RED_LATENCY


def selected_pairs():
    """Pairs named by MDO_REDUCE_PAIRS ("FP32:SUM,E4M3:MAX"), or every legal pair."""
    text = os.environ.get("MDO_REDUCE_PAIRS", "")
    if not text:
        return list(PAIRS[VARIANT])
    pairs = [tuple(item.split(":")) for item in text.split(",")]
    for pair in pairs:
        assert pair in PAIRS[VARIANT], f"{pair} is not a legal pair of variant {VARIANT}"
    return pairs


class Bench:
    """Drives one request per cycle at most and checks every output cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.edge = 0
        self.pending = collections.deque()
        self.stimulus = collections.deque()
        self.in_reset = True
        self.errors = []
        self.beats = collections.Counter()
        self.elements = collections.Counter()
        self.reset_left = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self._drive(None)
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        cocotb.start_soon(self._run())

    def request(self, fmt, operator, saturate, a, b, expected=None):
        """Queue one beat; the expected result is computed here unless given."""
        if expected is None:
            expected = expected_beat(VARIANT, fmt, operator, saturate, a, b)
        self.stimulus.append((fmt, operator, saturate, a, b, self.rng.getrandbits(16), expected))

    def gap(self, cycles=1):
        for _ in range(cycles):
            self.stimulus.append(None)

    def _drive(self, request):
        dut = self.dut
        if request is None:
            # Drive random values while idle, so a datapath that ignores valid is caught
            dut.mov_red_valid.value = 0
            dut.mov_red_format.value = self.rng.randrange(8)
            dut.mov_red_operator.value = self.rng.randrange(7)
            dut.mov_red_saturate.value = self.rng.randrange(2)
            dut.mov_red_data_a.value = self.rng.getrandbits(D.BEAT_W)
            dut.mov_red_data_b.value = self.rng.getrandbits(D.BEAT_W)
            dut.mov_red_user.value = self.rng.getrandbits(16)
            return
        fmt, operator, saturate, a, b, user, _ = request
        dut.mov_red_valid.value = 1
        dut.mov_red_format.value = FORMAT_CODE[fmt]
        dut.mov_red_operator.value = OPERATOR_CODE[operator]
        dut.mov_red_saturate.value = saturate
        dut.mov_red_data_a.value = a
        dut.mov_red_data_b.value = b
        dut.mov_red_user.value = user

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            await ReadOnly()
            self._check()
            await FallingEdge(dut.clk)
            if self.reset_left:
                dut.rst_n.value = 0
                self.in_reset = True
                self.pending.clear()
                self.reset_left -= 1
            elif self.in_reset:
                dut.rst_n.value = 1
                self.in_reset = False
            request = self.stimulus.popleft() if self.stimulus else None
            self._drive(request)
            if request is not None and not self.in_reset:
                fmt, operator, saturate, a, b, user, expected = request
                self.pending.append((self.edge + LATENCY, expected, user, fmt, operator, saturate, a, b))
                self.beats[(fmt, operator, saturate)] += 1
                self.elements[(fmt, operator)] += lanes(fmt)

    def _check(self):
        dut = self.dut
        valid = int(dut.red_out_valid.value)
        if self.pending and self.pending[0][0] < self.edge:
            self.errors.append(f"edge {self.edge}: result due at edge {self.pending[0][0]} never came")
            self.pending.popleft()
        expecting = bool(self.pending) and self.pending[0][0] == self.edge
        if valid != int(expecting):
            self.errors.append(f"edge {self.edge}: red_out_valid {valid}, expected {int(expecting)}")
        if not expecting:
            return
        _, data, user, fmt, operator, saturate, a, b = self.pending.popleft()
        got_user = int(dut.red_out_user.value)
        if got_user != user:
            self.errors.append(f"edge {self.edge}: user {got_user:04x}, expected {user:04x}")
        got = dut.red_out_data.value.to_unsigned()
        if got == data:
            return
        width = LAYOUT[fmt][0]
        digits = width // 4
        bad = 0
        for lane, (x, y, g, e) in enumerate(zip(split(a, width), split(b, width), split(got, width), split(data, width))):
            if g != e:
                bad += 1
                if bad <= 2:
                    self.errors.append(
                        f"edge {self.edge}: {fmt} {operator} saturate {saturate} lane {lane}: a {int(x):0{digits}x}"
                        f" b {int(y):0{digits}x} gave {int(g):0{digits}x}, expected {int(e):0{digits}x}"
                    )
        self.errors.append(f"edge {self.edge}: {fmt} {operator} saturate {saturate}: {bad} of {lanes(fmt)} lanes wrong")

    async def reset(self, cycles):
        """Assert rst_n for some cycles, dropping every beat in flight.

        The request queued next is driven in the cycle that rst_n rises.
        """
        self.reset_left = cycles
        while self.reset_left or self.in_reset:
            await RisingEdge(self.dut.clk)

    async def throttle(self, depth=64):
        while len(self.stimulus) > depth:
            await RisingEdge(self.dut.clk)

    async def drain(self):
        while self.stimulus or self.pending:
            await RisingEdge(self.dut.clk)
        for _ in range(LATENCY + 2):
            await RisingEdge(self.dut.clk)

    def finish(self, name):
        log = self.dut._log
        for (fmt, operator, saturate), count in sorted(self.beats.items()):
            log.info("%s: %d beats of %s %s, saturate %d", name, count, fmt, operator, saturate)
        for (fmt, operator), count in sorted(self.elements.items()):
            log.info("%s: %d %s %s elements checked", name, count, fmt, operator)
        for error in self.errors[:24]:
            log.error(error)
        assert self.beats, f"{name}: no beat was driven"
        assert not self.errors, f"{name}: {len(self.errors)} mismatches"


# Operands


def fields(fmt):
    _, exp_w, frac_w = LAYOUT[fmt]
    return exp_w, frac_w


def make(fmt, sign, exponent, fraction):
    exp_w, frac_w = fields(fmt)
    return (sign << (exp_w + frac_w)) | (exponent << frac_w) | fraction


def integer_pairs(fmt):
    width = LAYOUT[fmt][0]
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    return [
        (top - 1, 1),
        (top, mask),
        (mask, 1),
        (0, 0),
        (top, top),
        (12345, (-12345) & mask),
        (top - 1, top - 1),
        (top, 0),
        (top - 1, top),
        (mask, 0),
        (mask, mask),
        (1 << (width // 2), 1 << (width // 2)),
        ((1 << (width // 2)) + 1, (1 << (width // 2)) - 1),
        (top | 3, 5),
        (0x5A5A5A5A5A5A5A5A & mask, 0xA5A5A5A5A5A5A5A5 & mask),
    ]


def float_pairs(fmt):
    """Named corner cases of an IEEE-like format, as (a, b) pairs."""
    width = LAYOUT[fmt][0]
    exp_w, frac_w = fields(fmt)
    emax = (1 << exp_w) - 1
    bias = emax >> 1
    fmax = (1 << frac_w) - 1
    one = make(fmt, 0, bias, 0)
    two = make(fmt, 0, bias + 1, 0)
    half = make(fmt, 0, bias - 1, 0)
    min_sub = make(fmt, 0, 0, 1)
    max_sub = make(fmt, 0, 0, fmax)
    min_norm = make(fmt, 0, 1, 0)
    largest = make(fmt, 0, emax - 1, fmax)
    inf = make(fmt, 0, emax, 0)
    qnan = make(fmt, 0, emax, 1 << (frac_w - 1))
    snan = make(fmt, 0, emax, 1)
    sign = 1 << (width - 1)
    half_ulp_one = make(fmt, 0, bias - frac_w - 1, 0)
    half_ulp_largest = make(fmt, 0, emax - 2 - frac_w, 0)
    below_half_largest = make(fmt, 0, emax - 3 - frac_w, fmax)
    return [
        # subnormals
        (min_sub, min_sub),
        (max_sub, min_sub),
        (max_sub, max_sub),
        (min_norm, sign | min_sub),
        (min_norm, sign | max_sub),
        (make(fmt, 0, 0, 5), sign | make(fmt, 0, 0, 3)),
        (sign | min_sub, sign | min_sub),
        (min_sub, half),
        (max_sub, two),
        (min_norm, half),
        (make(fmt, 0, 1, 1), make(fmt, 0, bias - 1, fmax)),
        # exact cancellation and signed zeros
        (one, sign | one),
        (sign | largest, largest),
        (max_sub, sign | max_sub),
        (sign, sign),
        (0, sign),
        (sign, 0),
        (0, 0),
        (sign | min_sub, 0),
        (one, sign),
        (sign | one, 0),
        (largest, sign),
        # infinities and NaNs
        (inf, inf),
        (sign | inf, sign | inf),
        (inf, sign | inf),
        (sign | inf, inf),
        (inf, sign | largest),
        (sign | inf, one),
        (inf, 0),
        (sign | inf, sign),
        (qnan, one),
        (one, snan),
        (sign | qnan | 5, inf),
        (snan, qnan),
        (sign | inf, sign | snan),
        (qnan, 0),
        (sign | snan, sign),
        (sign | qnan, sign | qnan),
        (snan | 3, sign | inf),
        # overflow and the largest finite values
        (largest, largest),
        (sign | largest, sign | largest),
        (largest, half_ulp_largest),
        (largest, below_half_largest),
        (largest, min_sub),
        (largest, 0),
        (sign | largest, sign | half_ulp_largest),
        (largest, two),
        (sign | largest, two),
        (largest, half),
        # ties to even
        (one, half_ulp_one),
        (one | 1, half_ulp_one),
        (one, half_ulp_one | 1),
        (sign | one, sign | half_ulp_one),
        (make(fmt, 0, bias, fmax), half_ulp_one),
        (make(fmt, 0, bias, 2), sign | make(fmt, 0, bias - frac_w - 2, 0)),
        (make(fmt, 0, bias, 1), make(fmt, 0, bias, 1)),
        (make(fmt, 0, bias, 3), make(fmt, 0, bias, 3)),
        (make(fmt, 0, bias, 1 << (frac_w - 1) | 1), make(fmt, 0, bias, 1 << (frac_w - 1) | 1)),
        # wide exponent gaps and deep cancellation
        (one, min_sub),
        (one, sign | min_sub),
        (one | 1, sign | one),
        (make(fmt, 0, bias + 3, 0), sign | make(fmt, 0, bias + 2, fmax)),
        (min_norm | 1, sign | min_norm),
        (largest, sign | min_sub),
        # products that land on subnormals
        (min_norm, make(fmt, 0, bias - 1, 1)),
        (make(fmt, 0, 1, fmax), make(fmt, 0, bias - 2, fmax)),
        (make(fmt, 0, 3, 1), make(fmt, 1, bias - frac_w - 4, 3)),
        (max_sub, make(fmt, 0, bias - 1, fmax)),
        (min_sub, make(fmt, 0, bias + frac_w, 0)),
    ]


def random_element(rng, fmt, operator, partner=None):
    """Random bit pattern, or one whose exponent suits the partner and operator."""
    width = LAYOUT[fmt][0]
    if fmt.startswith("INT") or partner is None:
        return rng.getrandbits(width)
    exp_w, frac_w = fields(fmt)
    emax = (1 << exp_w) - 1
    bias = emax >> 1
    partner_exp = (partner >> frac_w) & emax
    style = rng.randrange(5)
    if style == 0 and operator == "PROD":
        # Keep the product near the ends of the range
        target = rng.choice([1, emax - 1, rng.randrange(1, emax)])
        exponent = min(emax - 1, max(0, target - partner_exp + bias + rng.randint(-2, 2)))
        return make(fmt, rng.getrandbits(1), exponent, rng.getrandbits(frac_w))
    if style <= 1:
        exponent = min(emax, max(0, partner_exp + rng.randint(-(frac_w + 4), frac_w + 4)))
        return make(fmt, rng.getrandbits(1), exponent, rng.getrandbits(frac_w))
    if style == 2:
        flip = partner ^ (1 << (width - 1))
        return flip ^ rng.getrandbits(rng.randint(1, frac_w))
    if style == 3:
        return make(fmt, rng.getrandbits(1), rng.choice([0, 1, emax - 1, emax]), rng.getrandbits(frac_w))
    return rng.getrandbits(width)


def random_beat(rng, fmt, operator):
    width = LAYOUT[fmt][0]
    a_list = [random_element(rng, fmt, operator) for _ in range(lanes(fmt))]
    b_list = [random_element(rng, fmt, operator, a if rng.randrange(4) else None) for a in a_list]
    if operator in ("MIN", "MAX") and rng.randrange(4) == 0:
        # Give some lanes equal magnitudes or equal values
        b_list = [a ^ (rng.getrandbits(1) << (width - 1)) if rng.randrange(2) else b for a, b in zip(a_list, b_list)]
    return join(a_list, width), join(b_list, width)


def directed_beats(rng, fmt, operator):
    """Every directed pair once in each order, packed into beats over random fill."""
    width = LAYOUT[fmt][0]
    pairs = integer_pairs(fmt) if fmt.startswith("INT") else float_pairs(fmt)
    pairs = pairs + [(b, a) for a, b in pairs]
    beats = []
    for start in range(0, len(pairs), lanes(fmt)):
        a, b = random_beat(rng, fmt, operator)
        a_list = list(split(a, width))
        b_list = list(split(b, width))
        for index, (x, y) in enumerate(pairs[start : start + lanes(fmt)]):
            a_list[index] = x
            b_list[index] = y
        beats.append((join(a_list, width), join(b_list, width)))
    return beats


def pair_from_environment():
    fmt = os.environ["MDO_REDUCE_FORMAT"]
    operator = os.environ["MDO_REDUCE_OPERATOR"]
    assert (fmt, operator) in PAIRS[VARIANT], f"{fmt} {operator} is not legal in variant {VARIANT}"
    return fmt, operator


# Tests


@cocotb.test()
async def exhaustive(dut):
    """Every pair of 8-bit inputs of one FP8 format and operator, both saturation settings, back to back."""
    fmt, operator = pair_from_environment()
    assert fmt in BYTE_FORMATS, f"{fmt} is not an 8-bit format"
    bench = Bench(dut, 5)
    await bench.start()
    a_all, b_all = all_byte_pairs()
    per_beat = lanes(fmt)
    for saturate in (0, 1):
        results = expected_elements(VARIANT, fmt, operator, saturate, a_all, b_all)
        for start in range(0, len(a_all), per_beat):
            end = start + per_beat
            bench.request(
                fmt,
                operator,
                saturate,
                join(a_all[start:end], 8),
                join(b_all[start:end], 8),
                join(results[start:end], 8),
            )
            await bench.throttle()
        dut._log.info("exhaustive: %s %s saturate %d queued", fmt, operator, saturate)
    await bench.drain()
    bench.finish(f"exhaustive {fmt} {operator}")


@cocotb.test()
async def directed(dut):
    """Special values of one format and operator: NaN payloads, infinities, zeros, subnormals, overflow, ties."""
    fmt, operator = pair_from_environment()
    bench = Bench(dut, 11)
    await bench.start()
    for saturate in (0, 1):
        for a, b in directed_beats(bench.rng, fmt, operator):
            bench.request(fmt, operator, saturate, a, b)
    await bench.drain()
    bench.finish(f"directed {fmt} {operator}")


@cocotb.test()
async def random_beats(dut):
    """Random operands of one format and operator, full-rate runs and gaps."""
    fmt, operator = pair_from_environment()
    bench = Bench(dut, 23)
    await bench.start()
    beats = int(os.environ.get("MDO_REDUCE_BEATS", "1500"))
    for _ in range(beats):
        a, b = random_beat(bench.rng, fmt, operator)
        bench.request(fmt, operator, bench.rng.randrange(2), a, b)
        if bench.rng.randrange(8) == 0:
            bench.gap(bench.rng.randint(1, 3))
        await bench.throttle()
    await bench.drain()
    bench.finish(f"random {fmt} {operator}")


@cocotb.test()
async def mixed(dut):
    """Beats of different formats, operators and saturation back to back with no gap, results in order."""
    pairs = selected_pairs()
    bench = Bench(dut, 29)
    await bench.start()
    beats = int(os.environ.get("MDO_REDUCE_BEATS", "1500"))
    for index in range(beats):
        # Walk every pair in turn, then at random
        fmt, operator = pairs[index] if index < len(pairs) else bench.rng.choice(pairs)
        a, b = random_beat(bench.rng, fmt, operator)
        bench.request(fmt, operator, bench.rng.randrange(2), a, b)
        await bench.throttle()
    await bench.drain()
    bench.finish("mixed")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with beats in flight, then a beat in the first cycle after reset."""
    pairs = selected_pairs()
    bench = Bench(dut, 41)
    await bench.start()
    for length in (2, LATENCY - 1, 1):
        for _ in range(LATENCY + 3 * length + 4):
            fmt, operator = bench.rng.choice(pairs)
            a, b = random_beat(bench.rng, fmt, operator)
            bench.request(fmt, operator, bench.rng.randrange(2), a, b)
        for _ in range(length + 2):
            await RisingEdge(dut.clk)
        await bench.reset(length)
        dut._log.info("reset: %d cycles with beats in flight", length)
    await bench.drain()
    bench.finish("reset")
