"""Reduction numerics."""


class Reducer:
    """Element-wise combine of a received beat with the local operand.

    The numerics (FP32 compute with round-to-nearest-even, FP8 saturation,
    NaN and signed-zero rules, integer wrap) are checked against NumPy with
    ml-dtypes and softfloatpy and are not modelled yet, so every call raises.
    """

    def __init__(self, variant):
        self.variant = variant

    def combine(self, fmt, op, saturate, operand, received):
        raise NotImplementedError("reduction numerics are not modelled yet")
