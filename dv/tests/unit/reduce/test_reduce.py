"""Reduce datapath benches and checks of their reference."""

import bisect
import functools
import sys
from fractions import Fraction
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[2] / "lib", HERE.parents[2], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import ml_dtypes  # noqa: E402
import numpy as np  # noqa: E402
import pytest  # noqa: E402
import softfloatpy as sf  # noqa: E402

import mdo_build  # noqa: E402
from model.reduce import CANONICAL_NAN, combine_elements  # noqa: E402
from reduce_ref import BYTE_FORMATS, PAIRS, D, all_byte_pairs  # noqa: E402

LETTER = {D.VARIANT_A: "a", D.VARIANT_H: "h"}


def bench(variant, testcases, label, env):
    """Run reduce_tb cases on the shared unit build of the variant."""
    letter = LETTER[variant]
    build_dir = mdo_build.build(
        f"reduce/{letter}",
        "mdo_reduce",
        mdo_build.file_list(letter)
        + [mdo_build.ROOT / "dv" / "sva" / "reduce_checker.sv", mdo_build.ROOT / "dv" / "sva" / "reduce_cover.sv"],
        parameters={"VARIANT": variant},
    )
    env = dict(env, MDO_VARIANT=str(variant))
    mdo_build.test(
        build_dir,
        "mdo_reduce",
        "reduce_tb",
        mdo_build.BUILD / "reduce" / "runs" / label,
        testcases,
        extra_env=env,
        label=f"reduce/{label}",
    )


def pair_cases():
    return [
        pytest.param(variant, fmt, operator, id=f"{LETTER[variant]}-{fmt}-{operator}")
        for variant in (D.VARIANT_A, D.VARIANT_H)
        for fmt, operator in PAIRS[variant]
    ]


# Datapath benches


@pytest.mark.parametrize("variant, fmt, operator", pair_cases())
def test_reduce_pair(variant, fmt, operator):
    """Every input pair of 8-bit formats; directed and random beats of wider ones."""
    cases = ["exhaustive"] if fmt in BYTE_FORMATS else ["directed", "random_beats"]
    env = {"MDO_REDUCE_FORMAT": fmt, "MDO_REDUCE_OPERATOR": operator}
    bench(variant, cases, f"{LETTER[variant]}_{fmt}_{operator}", env)


@pytest.mark.parametrize("variant", [pytest.param(variant, id=LETTER[variant]) for variant in (D.VARIANT_A, D.VARIANT_H)])
def test_reduce_mixed(variant):
    """Every legal pair of the variant back to back with no gap."""
    bench(variant, ["mixed"], f"{LETTER[variant]}_mixed", {})


@pytest.mark.parametrize("variant", [pytest.param(variant, id=LETTER[variant]) for variant in (D.VARIANT_A, D.VARIANT_H)])
def test_reduce_reset(variant):
    """Reset with beats of every pair in flight, and a beat in the first cycle after it."""
    bench(variant, ["reset_in_traffic"], f"{LETTER[variant]}_reset", {})


# Reference checks against independent arithmetic


@functools.lru_cache(maxsize=None)
def _fp8_table(fmt):
    """Positive finite FP8 codes and exact values, plus the next step of an unbounded exponent."""
    dtype = {"E4M3": ml_dtypes.float8_e4m3fn, "E5M2": ml_dtypes.float8_e5m2}[fmt]
    floats = np.arange(0x80, dtype=np.uint8).view(dtype).astype(np.float64)
    codes = [code for code in range(0x80) if np.isfinite(floats[code])]
    values = [Fraction(float(floats[code])) for code in codes]

    # Append the next step of an unbounded exponent (480 in E4M3, 65,536 in E5M2)
    codes.append(codes[-1] + 1)
    values.append(2 * values[-1] - values[-2])
    return codes, values


def _fp8_round(value, fmt):
    """FP8 bits nearest to a nonzero exact value, ties to even, or None past the largest finite value."""
    codes, values = _fp8_table(fmt)
    magnitude = abs(value)
    if magnitude >= values[-1]:
        return None
    index = bisect.bisect_right(values, magnitude) - 1
    low, high = values[index], values[index + 1]
    middle = (low + high) / 2
    up = magnitude > middle or (magnitude == middle and codes[index + 1] % 2 == 0)
    if magnitude == low:
        up = False
    code = codes[index + 1] if up else codes[index]
    if code == codes[-1]:
        return None
    return code | (0x80 if value < 0 else 0)


@pytest.mark.parametrize("fmt", BYTE_FORMATS)
def test_reference_fp8_sum(fmt):
    """FP8 SUM of the model against exact sums rounded by table search, every input pair."""
    code = {"E4M3": D.FMT_E4M3, "E5M2": D.FMT_E5M2}[fmt]
    dtype = {"E4M3": ml_dtypes.float8_e4m3fn, "E5M2": ml_dtypes.float8_e5m2}[fmt]
    largest = {"E4M3": 0x7E, "E5M2": 0x7B}[fmt]
    a, b = all_byte_pairs()
    plain = combine_elements(D.VARIANT_A, code, D.ROP_SUM, 0, a, b)
    saturated = combine_elements(D.VARIANT_A, code, D.ROP_SUM, 1, a, b)
    values_a = a.view(dtype).astype(np.float64)
    values_b = b.view(dtype).astype(np.float64)
    checked = 0
    for index in range(len(a)):
        x, y = values_a[index], values_b[index]
        if np.isnan(x) or np.isnan(y) or (np.isinf(x) and np.isinf(y) and x != y):
            want_plain = want_saturated = CANONICAL_NAN[code]
        elif np.isinf(x) or np.isinf(y):
            infinite = x if np.isinf(x) else y
            want_plain = want_saturated = 0x7C | (0x80 if infinite < 0 else 0)
        else:
            exact = Fraction(x) + Fraction(y)
            sign = 0x80 if exact < 0 else 0
            if exact == 0:
                # Give +0 for opposite values and -0 only for two -0 inputs
                sign = 0x80 if (a[index] == 0x80 and b[index] == 0x80) else 0
                want_plain = want_saturated = sign
            else:
                rounded = _fp8_round(exact, fmt)
                if rounded is None:
                    want_plain = CANONICAL_NAN[code] if fmt == "E4M3" else 0x7C | sign
                    want_saturated = largest | sign
                else:
                    want_plain = want_saturated = rounded
        assert int(plain[index]) == want_plain, f"{fmt} {a[index]:02x} + {b[index]:02x}: model {int(plain[index]):02x}, exact {want_plain:02x}"
        assert int(saturated[index]) == want_saturated, (
            f"{fmt} saturating {a[index]:02x} + {b[index]:02x}: model {int(saturated[index]):02x}, exact {want_saturated:02x}"
        )
        checked += 1
    print(f"{fmt}: {checked} pairs agree with exact rounding")


def _random_bits(rng, width, count):
    """Uniform random bit patterns of `width` bits."""
    high = rng.integers(0, 1 << 32, count, dtype=np.uint64)
    low = rng.integers(0, 1 << 32, count, dtype=np.uint64)
    return ((high << np.uint64(32)) | low) & np.uint64((1 << width) - 1)


def test_reference_fp16_sum():
    """FP16 SUM through FP32 equals one rounding of the exact sum (FP32 has 2p + 2 bits)."""
    rng = np.random.default_rng(1)
    a = _random_bits(rng, 16, 20000).astype(np.uint16)
    b = a ^ rng.integers(0, 1 << 12, len(a), dtype=np.uint16)
    b[::3] = rng.integers(0, 1 << 16, len(b[::3]), dtype=np.uint16)
    model = combine_elements(D.VARIANT_A, D.FMT_FP16, D.ROP_SUM, 0, a, b)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for x, y, got in zip(a.tolist(), b.tolist(), model.tolist()):
        result = sf.f16_add(sf.Float16.from_bytes(x.to_bytes(2, "big")), sf.Float16.from_bytes(y.to_bytes(2, "big")))
        want = CANONICAL_NAN[D.FMT_FP16] if result.is_nan() else int.from_bytes(result.to_bytes(), "big")
        assert got == want, f"FP16 {x:04x} + {y:04x}: model {got:04x}, f16_add {want:04x}"
    # Compare with NumPy's own FP32 add and FP16 conversion too
    with np.errstate(all="ignore"):
        wide = a.view(np.float16).astype(np.float32) + b.view(np.float16).astype(np.float32)
        numpy_bits = wide.astype(np.float16).view(np.uint16).copy()
    numpy_bits[np.isnan(wide)] = CANONICAL_NAN[D.FMT_FP16]
    assert np.array_equal(numpy_bits, model), "FP16 sums differ from NumPy"


def test_reference_bf16_sum():
    """BF16 SUM of the model against softfloat FP32 add and its BF16 conversion."""
    rng = np.random.default_rng(2)
    a = _random_bits(rng, 16, 20000).astype(np.uint16)
    b = a ^ rng.integers(0, 1 << 12, len(a), dtype=np.uint16)
    b[::3] = rng.integers(0, 1 << 16, len(b[::3]), dtype=np.uint16)
    model = combine_elements(D.VARIANT_A, D.FMT_BF16, D.ROP_SUM, 0, a, b)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for x, y, got in zip(a.tolist(), b.tolist(), model.tolist()):
        wide = sf.f32_add(sf.Float32.from_bytes((x << 16).to_bytes(4, "big")), sf.Float32.from_bytes((y << 16).to_bytes(4, "big")))
        want = CANONICAL_NAN[D.FMT_BF16] if wide.is_nan() else int.from_bytes(sf.f32_to_bf16(wide).to_bytes(), "big")
        assert got == want, f"BF16 {x:04x} + {y:04x}: model {got:04x}, softfloat {want:04x}"


@pytest.mark.parametrize("fmt", ["FP64", "FP32", "FP16", "BF16", "E4M3", "E5M2"])
def test_reference_min_max(fmt):
    """MIN and MAX of the model against float64 comparisons, with the NaN and signed-zero rules."""
    code = {"FP64": D.FMT_FP64, "FP32": D.FMT_FP32, "FP16": D.FMT_FP16, "BF16": D.FMT_BF16, "E4M3": D.FMT_E4M3, "E5M2": D.FMT_E5M2}[fmt]
    view = {"FP64": np.float64, "FP32": np.float32, "FP16": np.float16, "BF16": ml_dtypes.bfloat16, "E4M3": ml_dtypes.float8_e4m3fn, "E5M2": ml_dtypes.float8_e5m2}[fmt]
    width = {"FP64": 64, "FP32": 32, "FP16": 16, "BF16": 16, "E4M3": 8, "E5M2": 8}[fmt]
    unsigned = {64: np.uint64, 32: np.uint32, 16: np.uint16, 8: np.uint8}[width]
    variant = D.VARIANT_H if fmt == "FP64" else D.VARIANT_A
    rng = np.random.default_rng(3)
    a = _random_bits(rng, width, 20000).astype(unsigned)
    b = _random_bits(rng, width, 20000).astype(unsigned)
    b[::4] = a[::4] ^ (unsigned(1) << unsigned(width - 1))
    b[1::4] = a[1::4]
    for op, pick in ((D.ROP_MIN, np.fmin), (D.ROP_MAX, np.fmax)):
        model = combine_elements(variant, code, op, 0, a, b)
        with np.errstate(invalid="ignore"):
            x = a.view(view).astype(np.float64)
            y = b.view(view).astype(np.float64)
        for index in range(len(a)):
            got = int(model[index])
            if np.isnan(x[index]) and np.isnan(y[index]):
                assert got == CANONICAL_NAN[code]
            elif np.isnan(x[index]) or np.isnan(y[index]):
                assert got == int(b[index] if np.isnan(x[index]) else a[index])
            elif x[index] == y[index] == 0:
                negative = (int(a[index]) >> (width - 1), int(b[index]) >> (width - 1))
                want_negative = max(negative) if op == D.ROP_MIN else min(negative)
                assert got >> (width - 1) == want_negative and got & ((1 << (width - 1)) - 1) == 0
            else:
                assert float(np.array([got], unsigned).view(view).astype(np.float64)[0]) == pick(x[index], y[index])
                assert got in (int(a[index]), int(b[index]))


@pytest.mark.parametrize("fmt, width", [(D.FMT_INT32, 32), (D.FMT_INT64, 64)])
def test_reference_integers(fmt, width):
    """Integer operators of the model against Python integers."""
    rng = np.random.default_rng(4)
    unsigned = np.uint32 if width == 32 else np.uint64
    a = _random_bits(rng, width, 4000).astype(unsigned)
    b = _random_bits(rng, width, 4000).astype(unsigned)
    a[:4] = [0, (1 << (width - 1)) - 1, 1 << (width - 1), (1 << width) - 1]
    b[:4] = [(1 << width) - 1, 1, 1 << (width - 1), (1 << width) - 1]
    mask = (1 << width) - 1

    def signed(value):
        return value - (1 << width) if value >> (width - 1) else value

    operators = {
        D.ROP_SUM: lambda x, y: (x + y) & mask,
        D.ROP_PROD: lambda x, y: (signed(x) * signed(y)) & mask,
        D.ROP_MIN: lambda x, y: min(signed(x), signed(y)) & mask,
        D.ROP_MAX: lambda x, y: max(signed(x), signed(y)) & mask,
        D.ROP_AND: lambda x, y: x & y,
        D.ROP_OR: lambda x, y: x | y,
        D.ROP_XOR: lambda x, y: x ^ y,
    }
    for op, function in operators.items():
        model = combine_elements(D.VARIANT_H, fmt, op, 0, a, b)
        for x, y, got in zip(a.tolist(), b.tolist(), model.tolist()):
            assert got == function(x, y), f"operator {op}: {x:#x}, {y:#x} gave {got:#x}"
