"""Reduce datapath testbench: bit-exact sums, fixed latency, reset in traffic."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from reduce_ref import BUILT, D, FORMAT_CODE, LAYOUT, OPERATOR_CODE, expected_beat, split

VARIANT = int(os.environ.get("MDO_VARIANT", "0"))
LATENCY = D.RED_LATENCY
FORMATS = BUILT[VARIANT]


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
        self.idle = 0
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

    def _drive(self, request):
        dut = self.dut
        if request is None:
            dut.mov_red_valid.value = 0
            dut.mov_red_format.value = self.rng.randrange(8)
            dut.mov_red_operator.value = self.rng.randrange(7)
            dut.mov_red_saturate.value = self.rng.randrange(2)
            dut.mov_red_data_a.value = self.rng.getrandbits(D.BEAT_W)
            dut.mov_red_data_b.value = self.rng.getrandbits(D.BEAT_W)
            dut.mov_red_user.value = self.rng.getrandbits(16)
            return
        fmt, operator, a, b, user = request
        dut.mov_red_valid.value = 1
        dut.mov_red_format.value = FORMAT_CODE[fmt]
        dut.mov_red_operator.value = OPERATOR_CODE[operator]
        dut.mov_red_saturate.value = self.rng.randrange(2)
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
                fmt, operator, a, b, user = request
                due = self.edge + LATENCY
                self.pending.append((due, expected_beat(VARIANT, fmt, operator, a, b), user, fmt, operator, a, b))
                self.beats[(fmt, operator)] += 1
                if operator == "SUM" and fmt in FORMATS:
                    self.elements[fmt] += D.BEAT_W // LAYOUT[fmt][0]
            elif request is None:
                self.idle += 1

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
        _, data, user, fmt, operator, a, b = self.pending.popleft()
        got_user = int(dut.red_out_user.value)
        if got_user != user:
            self.errors.append(f"edge {self.edge}: user {got_user:04x}, expected {user:04x}")
        got = dut.red_out_data.value.to_unsigned()
        if got != data:
            width = LAYOUT.get(fmt, (32,))[0]
            lanes = zip(split(a, width), split(b, width), split(got, width), split(data, width))
            for lane, (x, y, g, e) in enumerate(lanes):
                if g != e:
                    digits = width // 4
                    self.errors.append(
                        f"edge {self.edge}: {fmt} {operator} lane {lane}: {x:0{digits}x} + {y:0{digits}x}"
                        f" gave {g:0{digits}x}, expected {e:0{digits}x}"
                    )
                    break

    async def reset(self, cycles):
        """Assert rst_n for some cycles, dropping every beat in flight.

        The request queued next is driven in the cycle that rst_n rises.
        """
        self.reset_left = cycles
        while self.reset_left or self.in_reset:
            await RisingEdge(self.dut.clk)

    async def drain(self):
        while self.stimulus or self.pending:
            await RisingEdge(self.dut.clk)
        for _ in range(LATENCY + 2):
            await RisingEdge(self.dut.clk)

    def finish(self, name):
        log = self.dut._log
        for (fmt, operator), count in sorted(self.beats.items()):
            log.info("%s: %d %s %s beats", name, count, fmt, operator)
        for fmt, count in sorted(self.elements.items()):
            log.info("%s: %d %s elements checked", name, count, fmt)
        for error in self.errors[:20]:
            log.error(error)
        assert not self.errors, f"{name}: {len(self.errors)} mismatches"


# operands
def fields(fmt):
    _, exp_w, frac_w = LAYOUT[fmt]
    return exp_w, frac_w


def make(fmt, sign, exponent, fraction):
    exp_w, frac_w = fields(fmt)
    return (sign << (exp_w + frac_w)) | (exponent << frac_w) | fraction


def directed_pairs(fmt):
    """Named corner cases of one format, as (a, b) pairs."""
    width = LAYOUT[fmt][0]
    if fmt.startswith("INT"):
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
        ]
    exp_w, frac_w = fields(fmt)
    emax = (1 << exp_w) - 1
    bias = emax >> 1
    fmax = (1 << frac_w) - 1
    one = make(fmt, 0, bias, 0)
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
        # infinities and NaNs
        (inf, inf),
        (sign | inf, sign | inf),
        (inf, sign | inf),
        (sign | inf, inf),
        (inf, sign | largest),
        (sign | inf, one),
        (qnan, one),
        (one, snan),
        (sign | qnan | 5, inf),
        (snan, qnan),
        (sign | inf, sign | snan),
        (qnan, 0),
        # overflow and the largest finite values
        (largest, largest),
        (sign | largest, sign | largest),
        (largest, half_ulp_largest),
        (largest, below_half_largest),
        (largest, min_sub),
        (largest, 0),
        (sign | largest, sign | half_ulp_largest),
        # ties to even
        (one, half_ulp_one),
        (one | 1, half_ulp_one),
        (one, half_ulp_one | 1),
        (sign | one, sign | half_ulp_one),
        (make(fmt, 0, bias, fmax), half_ulp_one),
        (make(fmt, 0, bias, 2), sign | make(fmt, 0, bias - frac_w - 2, 0)),
        # wide exponent gaps and deep cancellation
        (one, min_sub),
        (one, sign | min_sub),
        (one | 1, sign | one),
        (make(fmt, 0, bias + 3, 0), sign | make(fmt, 0, bias + 2, fmax)),
        (min_norm | 1, sign | min_norm),
    ]


def random_element(rng, fmt, partner=None):
    """Random bit pattern, or one whose exponent lies near the partner's."""
    width = LAYOUT[fmt][0]
    if fmt.startswith("INT") or partner is None:
        return rng.getrandbits(width)
    exp_w, frac_w = fields(fmt)
    emax = (1 << exp_w) - 1
    partner_exp = (partner >> frac_w) & emax
    style = rng.randrange(4)
    if style == 0:
        exponent = min(emax, max(0, partner_exp + rng.randint(-(frac_w + 4), frac_w + 4)))
        return make(fmt, rng.getrandbits(1), exponent, rng.getrandbits(frac_w))
    if style == 1:
        flip = partner ^ (1 << (width - 1))
        return flip ^ rng.getrandbits(rng.randint(1, frac_w))
    if style == 2:
        return make(fmt, rng.getrandbits(1), rng.choice([0, 1, emax - 1, emax]), rng.getrandbits(frac_w))
    return rng.getrandbits(width)


def random_beats(rng, fmt):
    width = LAYOUT[fmt][0]
    lanes = D.BEAT_W // width
    a_list = [random_element(rng, fmt) for _ in range(lanes)]
    b_list = [random_element(rng, fmt, a if rng.randrange(3) else None) for a in a_list]
    a = sum(x << (i * width) for i, x in enumerate(a_list))
    b = sum(x << (i * width) for i, x in enumerate(b_list))
    return a, b


def directed_beats(rng, fmt):
    """Every directed pair once in each order, packed into beats."""
    width = LAYOUT[fmt][0]
    lanes = D.BEAT_W // width
    pairs = directed_pairs(fmt)
    pairs = pairs + [(b, a) for a, b in pairs]
    beats = []
    for start in range(0, len(pairs), lanes):
        chunk = pairs[start:start + lanes]
        fill_a, fill_b = random_beats(rng, fmt)
        a = fill_a
        b = fill_b
        mask = (1 << width) - 1
        for i, (x, y) in enumerate(chunk):
            a = (a & ~(mask << (i * width))) | (x << (i * width))
            b = (b & ~(mask << (i * width))) | (y << (i * width))
        beats.append((a, b))
    return beats


@cocotb.test()
async def test_directed(dut):
    """Corner cases of every built format, formats interleaved back to back."""
    bench = Bench(dut, 11)
    await bench.start()
    per_format = {fmt: directed_beats(bench.rng, fmt) for fmt in FORMATS}
    rounds = max(len(v) for v in per_format.values())
    for index in range(rounds):
        for fmt in FORMATS:
            beats = per_format[fmt]
            a, b = beats[index % len(beats)]
            bench.stimulus.append((fmt, "SUM", a, b, bench.rng.getrandbits(16)))
    await bench.drain()
    bench.finish("directed")


@cocotb.test()
async def test_random(dut):
    """Random operands and formats, full-rate runs and gaps."""
    bench = Bench(dut, 23)
    await bench.start()
    beats = int(os.environ.get("MDO_REDUCE_BEATS", "6000"))
    for _ in range(beats):
        fmt = bench.rng.choice(FORMATS)
        a, b = random_beats(bench.rng, fmt)
        bench.stimulus.append((fmt, "SUM", a, b, bench.rng.getrandbits(16)))
        if bench.rng.randrange(8) == 0:
            for _ in range(bench.rng.randint(1, 3)):
                bench.stimulus.append(None)
        while len(bench.stimulus) > 64:
            await RisingEdge(dut.clk)
    await bench.drain()
    bench.finish("random")


@cocotb.test()
async def test_unbuilt(dut):
    """Every format and operator pair that is not built gives an all-zero beat."""
    bench = Bench(dut, 37)
    await bench.start()
    count = 0
    for fmt in FORMAT_CODE:
        for operator in OPERATOR_CODE:
            if operator == "SUM" and fmt in FORMATS:
                continue
            a = bench.rng.getrandbits(D.BEAT_W)
            b = bench.rng.getrandbits(D.BEAT_W)
            bench.stimulus.append((fmt, operator, a, b, bench.rng.getrandbits(16)))
            fmt_built = FORMATS[count % len(FORMATS)]
            a, b = random_beats(bench.rng, fmt_built)
            bench.stimulus.append((fmt_built, "SUM", a, b, bench.rng.getrandbits(16)))
            count += 1
    await bench.drain()
    dut._log.info("unbuilt: %d pairs checked for all-zero beats", count)
    bench.finish("unbuilt")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with beats in flight, then a beat in the first cycle after reset."""
    bench = Bench(dut, 41)
    await bench.start()
    for length in (2, LATENCY - 1, 1):
        for _ in range(LATENCY + 3 * length + 4):
            fmt = bench.rng.choice(FORMATS)
            a, b = random_beats(bench.rng, fmt)
            bench.stimulus.append((fmt, "SUM", a, b, bench.rng.getrandbits(16)))
        for _ in range(length + 2):
            await RisingEdge(dut.clk)
        await bench.reset(length)
        dut._log.info("reset: %d cycles with beats in flight", length)
    await bench.drain()
    bench.finish("reset")
