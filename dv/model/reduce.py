"""Reduction numerics."""

import numpy as np
import softfloatpy as sf

from mdo_defs import D

ELEMENT_BYTES = {
    D.FMT_FP32: 4,
    D.FMT_BF16: 2,
    D.FMT_FP16: 2,
    D.FMT_E4M3: 1,
    D.FMT_E5M2: 1,
    D.FMT_INT32: 4,
    D.FMT_FP64: 8,
    D.FMT_INT64: 8,
}
UNSIGNED = {1: np.uint8, 2: np.uint16, 4: np.uint32, 8: np.uint64}
SIGNED = {4: np.int32, 8: np.int64}


class FloatTypes(dict):
    """Floating-point view of the bits of each format.

    The ml_dtypes formats are added at their first lookup. Importing ml_dtypes
    takes about half a second of processor time, which a simulation that
    never reduces BF16 or FP8 need not spend.
    """

    def __missing__(self, fmt):
        import ml_dtypes

        self.update({D.FMT_BF16: ml_dtypes.bfloat16, D.FMT_E4M3: ml_dtypes.float8_e4m3fn, D.FMT_E5M2: ml_dtypes.float8_e5m2})
        if fmt not in self:
            raise KeyError(fmt)
        return self[fmt]


FLOAT_TYPE = FloatTypes({D.FMT_FP32: np.float32, D.FMT_FP16: np.float16, D.FMT_FP64: np.float64})
INTEGER_FORMATS = (D.FMT_INT32, D.FMT_INT64)
CANONICAL_NAN = {
    D.FMT_FP64: 0x7FF8_0000_0000_0000,
    D.FMT_FP32: 0x7FC0_0000,
    D.FMT_BF16: 0x7FC0,
    D.FMT_FP16: 0x7E00,
    D.FMT_E4M3: 0x7F,
    D.FMT_E5M2: 0x7E,
}
# Largest finite magnitude of the FP8 formats, as bits
FP8_LARGEST = {D.FMT_E4M3: 0x7E, D.FMT_E5M2: 0x7B}

LEGAL = {
    D.VARIANT_A: {
        fmt: (D.ROP_SUM, D.ROP_MIN, D.ROP_MAX)
        for fmt in (D.FMT_FP32, D.FMT_BF16, D.FMT_FP16, D.FMT_E4M3, D.FMT_E5M2, D.FMT_INT32)
    },
    D.VARIANT_H: {
        D.FMT_FP64: (D.ROP_SUM, D.ROP_PROD, D.ROP_MIN, D.ROP_MAX),
        D.FMT_FP32: (D.ROP_SUM, D.ROP_PROD, D.ROP_MIN, D.ROP_MAX),
        D.FMT_INT64: (D.ROP_SUM, D.ROP_PROD, D.ROP_MIN, D.ROP_MAX, D.ROP_AND, D.ROP_OR, D.ROP_XOR),
        D.FMT_INT32: (D.ROP_SUM, D.ROP_PROD, D.ROP_MIN, D.ROP_MAX, D.ROP_AND, D.ROP_OR, D.ROP_XOR),
    },
}


def _subnormals_kept():
    """True unless the host FPU flushes FP32 subnormals."""
    tiny = np.array([1, 1], dtype=np.uint32).view(np.float32)
    return int((tiny[:1] + tiny[1:]).view(np.uint32)[0]) == 2


# Elements of any floating-point format, as unsigned bit arrays


def is_nan(fmt, bits):
    with np.errstate(invalid="ignore"):
        return np.isnan(bits.view(FLOAT_TYPE[fmt]).astype(np.float64))


def order_key(fmt, bits):
    """Signed key in numeric order for non-NaN bits; -0 sorts below +0."""
    width = 8 * ELEMENT_BYTES[fmt]
    bits = bits.astype(np.uint64)
    sign = (bits >> np.uint64(width - 1)) & np.uint64(1)
    magnitude = (bits & np.uint64((1 << (width - 1)) - 1)).astype(np.int64)
    return np.where(sign == 1, -magnitude - 1, magnitude)


def float_min_max(fmt, op, a, b):
    """minimumNumber or maximumNumber on bits, NaN pairs canonical."""
    nan_a = is_nan(fmt, a)
    nan_b = is_nan(fmt, b)
    key_a = order_key(fmt, a)
    key_b = order_key(fmt, b)
    take_a = key_a <= key_b if op == D.ROP_MIN else key_a >= key_b
    result = np.where(take_a, a, b)
    result = np.where(nan_a & ~nan_b, b, result)
    result = np.where(nan_b & ~nan_a, a, result)
    return np.where(nan_a & nan_b, a.dtype.type(CANONICAL_NAN[fmt]), result).astype(a.dtype)


def _softfloat(kind, function, a, b, size):
    """Element-wise softfloat operation on unsigned bit arrays."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    out = np.empty(len(a), dtype=np.uint64)
    for index, (x, y) in enumerate(zip(a.tolist(), b.tolist())):
        result = function(kind.from_bytes(x.to_bytes(size, "big")), kind.from_bytes(y.to_bytes(size, "big")))
        out[index] = int.from_bytes(result.to_bytes(), "big")
    return out


def fp32_add_softfloat(a, b):
    """FP32 sums of FP32 bit arrays, NaN canonical."""
    out = _softfloat(sf.Float32, sf.f32_add, a, b, 4).astype(np.uint32)
    out[is_nan(D.FMT_FP32, out)] = CANONICAL_NAN[D.FMT_FP32]
    return out


def widen(fmt, bits):
    """Exact FP32 value of every element."""
    return bits.view(FLOAT_TYPE[fmt]).astype(np.float32)


def narrow(fmt, wide, saturate):
    """Round FP32 values to `fmt` to nearest even, with the FP8 overflow rules."""
    nan = np.isnan(wide)
    with np.errstate(all="ignore"):
        out = wide.astype(FLOAT_TYPE[fmt]).view(UNSIGNED[ELEMENT_BYTES[fmt]]).copy()
    if fmt in FP8_LARGEST:
        width = 8
        rounded_over = np.isfinite(wide) & ~np.isfinite(out.view(FLOAT_TYPE[fmt]).astype(np.float32))
        if saturate:
            sign = (wide.view(np.uint32) >> np.uint32(31)).astype(np.uint8) << np.uint8(width - 1)
            out[rounded_over] = (sign | np.uint8(FP8_LARGEST[fmt]))[rounded_over]
        if fmt == D.FMT_E4M3:
            nan = nan | np.isinf(wide) | (rounded_over & (not saturate))
    out[nan] = CANONICAL_NAN[fmt]
    return out


# Per-format sums and products


def coe_a_sum(fmt, a, b, saturate):
    if fmt == D.FMT_FP32:
        return fp32_add_softfloat(a, b)
    if fmt == D.FMT_FP16:
        return fp16_sum_softfloat(a, b)
    assert _subnormals_kept(), "the host FPU flushes FP32 subnormals, so NumPy sums are wrong"
    with np.errstate(all="ignore"):
        wide = widen(fmt, a) + widen(fmt, b)
    return narrow(fmt, wide, saturate)


def fp16_sum_softfloat(a, b):
    """convert(fp32(a) + fp32(b)) for FP16, all in softfloat."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    out = np.empty(len(a), dtype=np.uint16)
    for index, (x, y) in enumerate(zip(a.tolist(), b.tolist())):
        wide = sf.f32_add(
            sf.f16_to_f32(sf.Float16.from_bytes(x.to_bytes(2, "big"))),
            sf.f16_to_f32(sf.Float16.from_bytes(y.to_bytes(2, "big"))),
        )
        if wide.is_nan():
            out[index] = CANONICAL_NAN[D.FMT_FP16]
        else:
            out[index] = int.from_bytes(sf.f32_to_f16(wide).to_bytes(), "big")
    return out


def coe_h_float(fmt, op, a, b):
    size = ELEMENT_BYTES[fmt]
    kind, add, mul = (sf.Float64, sf.f64_add, sf.f64_mul) if fmt == D.FMT_FP64 else (sf.Float32, sf.f32_add, sf.f32_mul)
    out = _softfloat(kind, add if op == D.ROP_SUM else mul, a, b, size).astype(UNSIGNED[size])
    out[is_nan(fmt, out)] = CANONICAL_NAN[fmt]
    return out


def integer(fmt, op, a, b):
    size = ELEMENT_BYTES[fmt]
    if op == D.ROP_SUM:
        return a + b
    if op == D.ROP_PROD:
        return a * b
    if op in (D.ROP_MIN, D.ROP_MAX):
        signed_a = a.view(SIGNED[size])
        signed_b = b.view(SIGNED[size])
        pick = np.minimum if op == D.ROP_MIN else np.maximum
        return pick(signed_a, signed_b).view(UNSIGNED[size])
    if op == D.ROP_AND:
        return a & b
    if op == D.ROP_OR:
        return a | b
    return a ^ b


def combine_elements(variant, fmt, op, saturate, a, b):
    """Result bits of element-wise `op` on two unsigned arrays of `fmt`."""
    assert op in LEGAL[variant].get(fmt, ()), f"operator {op} is not legal for format {fmt} in variant {variant}"
    dtype = UNSIGNED[ELEMENT_BYTES[fmt]]
    a = np.asarray(a, dtype=dtype)
    b = np.asarray(b, dtype=dtype)
    if fmt in INTEGER_FORMATS:
        with np.errstate(all="ignore"):
            return integer(fmt, op, a, b).astype(dtype)
    if op in (D.ROP_MIN, D.ROP_MAX):
        return float_min_max(fmt, op, a, b)
    if variant == D.VARIANT_A:
        return coe_a_sum(fmt, a, b, saturate)
    return coe_h_float(fmt, op, a, b)


class Reducer:
    """Element-wise combine of a received segment with the local operand.

    Results follow the reduction numerics of the specification. Expected
    values come from NumPy with ml-dtypes (BF16, FP8, integers) and from
    softfloatpy (FP16, FP32, FP64).
    """

    def __init__(self, variant):
        self.variant = variant

    def legal(self, fmt, op):
        return op in LEGAL[self.variant].get(fmt, ())

    def combine(self, fmt, op, saturate, operand, received):
        """Result bytes of `op` over two little-endian byte strings of `fmt` elements."""
        dtype = np.dtype(UNSIGNED[ELEMENT_BYTES[fmt]]).newbyteorder("<")
        assert len(operand) == len(received) and len(operand) % dtype.itemsize == 0
        a = np.frombuffer(operand, dtype).astype(dtype.type)
        b = np.frombuffer(received, dtype).astype(dtype.type)
        result = combine_elements(self.variant, fmt, op, saturate, a, b)
        return result.astype(dtype).tobytes()
