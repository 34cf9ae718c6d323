"""Reduction reference: softfloatpy for FP32 and FP64, ml-dtypes for BF16 rounding."""

import ml_dtypes
import numpy as np
import softfloatpy as sf

from mdo_defs import Defs

D = Defs(("mdo_limits.vh", "mdo_formats.vh", "mdo_reduce.vh"))

CANONICAL_NAN = {"FP32": 0x7FC00000, "BF16": 0x7FC0, "FP64": 0x7FF8000000000000}
# element width and, for floating point, exponent and fraction widths
LAYOUT = {
    "FP32": (32, 8, 23),
    "BF16": (16, 8, 7),
    "INT32": (32, None, None),
    "FP64": (64, 11, 52),
    "INT64": (64, None, None),
}
FORMAT_CODE = {
    "FP32": D.FMT_FP32,
    "BF16": D.FMT_BF16,
    "FP16": D.FMT_FP16,
    "E4M3": D.FMT_E4M3,
    "E5M2": D.FMT_E5M2,
    "INT32": D.FMT_INT32,
    "FP64": D.FMT_FP64,
    "INT64": D.FMT_INT64,
}
OPERATOR_CODE = {
    "SUM": D.ROP_SUM,
    "PROD": D.ROP_PROD,
    "MIN": D.ROP_MIN,
    "MAX": D.ROP_MAX,
    "AND": D.ROP_AND,
    "OR": D.ROP_OR,
    "XOR": D.ROP_XOR,
}
BUILT = {0: ("FP32", "BF16", "INT32"), 1: ("FP64", "INT64")}


def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def sum_fp32(a, b):
    result = sf.f32_add(_f32(a), _f32(b))
    return CANONICAL_NAN["FP32"] if result.is_nan() else _bits(result)


def sum_fp64(a, b):
    result = sf.f64_add(sf.Float64.from_bytes(a.to_bytes(8, "big")), sf.Float64.from_bytes(b.to_bytes(8, "big")))
    return CANONICAL_NAN["FP64"] if result.is_nan() else _bits(result)


def sum_bf16(a, b):
    """FP32 sum rounded to FP32, then that FP32 value rounded to BF16."""
    wide = sf.f32_add(_f32(a << 16), _f32(b << 16))
    if wide.is_nan():
        return CANONICAL_NAN["BF16"]
    narrow = np.array([_bits(wide)], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16)
    result = int(narrow.view(np.uint16)[0])
    check = _bits(sf.f32_to_bf16(wide))
    assert result == check, f"references disagree on BF16 rounding of {_bits(wide):08x}"
    return result


def element_sum(fmt, a, b):
    if fmt == "FP32":
        return sum_fp32(a, b)
    if fmt == "BF16":
        return sum_bf16(a, b)
    if fmt == "FP64":
        return sum_fp64(a, b)
    width = LAYOUT[fmt][0]
    return (a + b) & ((1 << width) - 1)


def split(beat, width):
    mask = (1 << width) - 1
    return [(beat >> (i * width)) & mask for i in range(D.BEAT_W // width)]


def join(elements, width):
    beat = 0
    for i, element in enumerate(elements):
        beat |= element << (i * width)
    return beat


def expected_beat(variant, fmt, operator, a, b):
    """Result beat of one request, all zeros for a pair that is not built."""
    if operator != "SUM" or fmt not in BUILT[variant]:
        return 0
    width = LAYOUT[fmt][0]
    return join([element_sum(fmt, x, y) for x, y in zip(split(a, width), split(b, width))], width)
