// Reduce minimum and maximum

module mdo_reduce_minmax #(
    parameter W = 32
) (
    minmax_a,
    minmax_b,
    minmax_a_nan,
    minmax_b_nan,
    minmax_int,
    minmax_max,
    minmax_nan_word,
    minmax_result
);

  input wire [W-1:0] minmax_a;
  input wire [W-1:0] minmax_b;
  input wire minmax_a_nan;
  input wire minmax_b_nan;
  input wire minmax_int;
  input wire minmax_max;
  input wire [W-1:0] minmax_nan_word;
  output wire [W-1:0] minmax_result;

  // order by sign, then by magnitude
  wire a_sign = minmax_a[W-1];
  wire b_sign = minmax_b[W-1];
  wire magnitude_less = (minmax_a[W-2:0] < minmax_b[W-2:0]);
  wire magnitude_equal = (minmax_a[W-2:0] == minmax_b[W-2:0]);

  // Sign and magnitude order -0 below +0, which is the rule for floats. A
  // negative float with the larger magnitude is the smaller value, while two's
  // complement keeps the magnitude order for negative integers.
  wire same_sign_less = (a_sign & ~minmax_int) ? ~(magnitude_less | magnitude_equal) :
      magnitude_less;
  wire a_less = (a_sign != b_sign) ? a_sign : same_sign_less;

  // pick an input, one NaN loses
  wire take_a = minmax_max ? ~a_less : a_less;
  wire [W-1:0] ordered = take_a ? minmax_a : minmax_b;

  assign minmax_result = (minmax_a_nan & minmax_b_nan) ? minmax_nan_word :
      minmax_a_nan ? minmax_b : minmax_b_nan ? minmax_a : ordered;

endmodule
