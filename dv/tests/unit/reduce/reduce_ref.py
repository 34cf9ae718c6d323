"""Reduce unit bench view of the reduction model: format names, lanes and beats."""

import numpy as np

from mdo_defs import Defs
from model.reduce import LEGAL, combine_elements

D = Defs(("mdo_limits.vh", "mdo_formats.vh", "mdo_reduce.vh"))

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
FORMAT_NAME = {code: name for name, code in FORMAT_CODE.items()}
OPERATOR_NAME = {code: name for name, code in OPERATOR_CODE.items()}
# element width and, for floating point, exponent and fraction widths
LAYOUT = {
    "FP32": (32, 8, 23),
    "BF16": (16, 8, 7),
    "FP16": (16, 5, 10),
    "E4M3": (8, 4, 3),
    "E5M2": (8, 5, 2),
    "INT32": (32, None, None),
    "FP64": (64, 11, 52),
    "INT64": (64, None, None),
}
BYTE_FORMATS = ("E4M3", "E5M2")
# legal format and operator pairs of each variant, by name
PAIRS = {
    variant: [(FORMAT_NAME[fmt], OPERATOR_NAME[op]) for fmt, ops in LEGAL[variant].items() for op in ops]
    for variant in LEGAL
}


def lanes(fmt):
    return D.BEAT_W // LAYOUT[fmt][0]


def split(beat, width):
    mask = (1 << width) - 1
    return [(beat >> (i * width)) & mask for i in range(D.BEAT_W // width)]


def join(elements, width):
    beat = 0
    for i, element in enumerate(elements):
        beat |= int(element) << (i * width)
    return beat


def all_byte_pairs():
    """Every pair of byte values, as two arrays of 65,536 elements."""
    values = np.arange(256, dtype=np.uint8)
    return np.repeat(values, 256), np.tile(values, 256)


def expected_elements(variant, fmt, operator, saturate, a, b):
    return combine_elements(variant, FORMAT_CODE[fmt], OPERATOR_CODE[operator], saturate, a, b)


def expected_beat(variant, fmt, operator, saturate, a, b):
    """Result beat of one request from the model."""
    width = LAYOUT[fmt][0]
    results = expected_elements(variant, fmt, operator, saturate, split(a, width), split(b, width))
    return join(results, width)
