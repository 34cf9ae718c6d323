// Pipelined floating-point adder

module mdo_fp_add #(
    parameter EXP_W = 8,
    parameter FRAC_W = 23,
    parameter NARROW_FRAC_W = 0
) (
    clk,
    add_a,
    add_b,
    add_narrow,
    add_bypass,
    add_bypass_word,
    add_result,
    add_overflow
);

  localparam W = 1 + EXP_W + FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam ALIGN_W = SIG_W + 3;
  localparam SUM_W = ALIGN_W + 1;
  localparam SHIFT_W = clog2(ALIGN_W + 1);
  localparam LZ_W = clog2(SUM_W + 1);
  localparam NARROW_POS = FRAC_W - NARROW_FRAC_W;
  localparam [EXP_W-1:0] ALIGN_LIMIT = ALIGN_W;
  localparam [SHIFT_W-1:0] SHIFT_MAX = ALIGN_W;
  localparam [EXP_W-1:0] EXP_ONE = 1;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [W-1:0] CANONICAL_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(FRAC_W - 1) {1'b0}}};

  input wire clk;
  input wire [W-1:0] add_a;
  input wire [W-1:0] add_b;
  input wire add_narrow;
  input wire add_bypass;
  input wire [W-1:0] add_bypass_word;
  output wire [W-1:0] add_result;
  output wire add_overflow;

  function integer clog2;
    input integer value;
    begin
      clog2 = 0;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  // Count leading zeros by halving, so the depth grows with log2 of the width.
  function [6:0] lead_zeros;
    input [63:0] value;
    reg [63:0] rest;
    integer k;
    begin
      rest = value;
      lead_zeros = 7'd0;
      for (k = 5; k >= 0; k = k - 1) begin
        if ((rest & ({64{1'b1}} << (64 - (1 << k)))) == 64'd0) begin
          lead_zeros = lead_zeros + (7'd1 << k);
          rest = rest << (1 << k);
        end
      end
      if (rest[63] == 1'b0) begin
        lead_zeros = lead_zeros + 7'd1;
      end
    end
  endfunction

  // stage 1: classify, order by magnitude, exponent difference
  wire a_sign = add_a[W-1];
  wire b_sign = add_b[W-1];
  wire [EXP_W-1:0] a_exp = add_a[W-2:FRAC_W];
  wire [EXP_W-1:0] b_exp = add_b[W-2:FRAC_W];
  wire a_frac_zero = (add_a[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire b_frac_zero = (add_b[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire a_special = (a_exp == EXP_MAX);
  wire b_special = (b_exp == EXP_MAX);
  wire a_nan = a_special & ~a_frac_zero;
  wire b_nan = b_special & ~b_frac_zero;
  wire a_inf = a_special & a_frac_zero;
  wire b_inf = b_special & b_frac_zero;
  wire nan_in = a_nan | b_nan | (a_inf & b_inf & (a_sign ^ b_sign));
  wire inf_in = (a_inf | b_inf) & ~nan_in;

  wire a_larger = (add_a[W-2:0] >= add_b[W-2:0]);
  wire [EXP_W-1:0] a_exp_eff = (a_exp == {EXP_W{1'b0}}) ? EXP_ONE : a_exp;
  wire [EXP_W-1:0] b_exp_eff = (b_exp == {EXP_W{1'b0}}) ? EXP_ONE : b_exp;
  wire [EXP_W-1:0] diff_ab = a_exp_eff - b_exp_eff;
  wire [EXP_W-1:0] diff_ba = b_exp_eff - a_exp_eff;
  wire [EXP_W-1:0] diff = a_larger ? diff_ab : diff_ba;
  wire [SHIFT_W-1:0] shift = (diff > ALIGN_LIMIT) ? SHIFT_MAX : diff[SHIFT_W-1:0];

  reg [W-1:0] add_big_s1;
  reg [W-1:0] add_small_s1;
  reg [SHIFT_W-1:0] add_shift_s1;
  reg add_nan_s1;
  reg add_inf_s1;
  reg add_narrow_s1;
  reg add_bypass_s1;

  always @(posedge clk) begin
    add_big_s1 <= add_bypass ? add_bypass_word : (a_larger ? add_a : add_b);
    add_small_s1 <= a_larger ? add_b : add_a;
    add_shift_s1 <= shift;
    add_nan_s1 <= nan_in & ~add_bypass;
    add_inf_s1 <= inf_in & ~add_bypass;
    add_narrow_s1 <= add_narrow;
    add_bypass_s1 <= add_bypass;
  end

  // stage 2: align the smaller significand, keep guard, round and sticky
  wire [EXP_W-1:0] small_exp = add_small_s1[W-2:FRAC_W];
  wire [ALIGN_W-2:0] small_ext = {(small_exp != {EXP_W{1'b0}}), add_small_s1[FRAC_W-1:0], 2'b00};
  wire [ALIGN_W-2:0] small_shifted = small_ext >> add_shift_s1;
  wire [ALIGN_W-2:0] lost_mask = ~({(ALIGN_W - 1) {1'b1}} << add_shift_s1);
  wire small_sticky = |(small_ext & lost_mask);

  reg [W-1:0] add_big_s2;
  reg [ALIGN_W-1:0] add_aligned_s2;
  reg add_sub_s2;
  reg add_nan_s2;
  reg add_inf_s2;
  reg add_narrow_s2;
  reg add_bypass_s2;

  // A bypassed word rides the big operand and meets a zero addend.
  always @(posedge clk) begin
    add_big_s2 <= add_big_s1;
    add_aligned_s2 <= add_bypass_s1 ? {ALIGN_W{1'b0}} : {small_shifted, small_sticky};
    add_sub_s2 <= (add_big_s1[W-1] ^ add_small_s1[W-1]) & ~add_bypass_s1;
    add_nan_s2 <= add_nan_s1;
    add_inf_s2 <= add_inf_s1;
    add_narrow_s2 <= add_narrow_s1;
    add_bypass_s2 <= add_bypass_s1;
  end

  // stage 3: add or subtract significands, never negative
  wire [EXP_W-1:0] big_exp = add_big_s2[W-2:FRAC_W];
  wire [SUM_W-1:0] big_ext = {1'b0, (big_exp != {EXP_W{1'b0}}), add_big_s2[FRAC_W-1:0], 3'b000};
  wire [SUM_W-1:0] small_addend = {1'b0, add_aligned_s2};
  wire [SUM_W-1:0] sum = add_sub_s2 ? big_ext - small_addend : big_ext + small_addend;

  reg [SUM_W-1:0] add_sum_s3;
  reg [EXP_W-1:0] add_exp_s3;
  reg add_sign_s3;
  reg add_sub_s3;
  reg add_nan_s3;
  reg add_inf_s3;
  reg add_narrow_s3;
  reg add_bypass_s3;

  always @(posedge clk) begin
    add_sum_s3 <= sum;
    add_exp_s3 <= big_exp;
    add_sign_s3 <= add_big_s2[W-1];
    add_sub_s3 <= add_sub_s2;
    add_nan_s3 <= add_nan_s2;
    add_inf_s3 <= add_inf_s2;
    add_narrow_s3 <= add_narrow_s2;
    add_bypass_s3 <= add_bypass_s2;
  end

  // stage 4: normalize, stopping at the minimum exponent
  wire [EXP_W-1:0] exp_eff = (add_exp_s3 == {EXP_W{1'b0}}) ? EXP_ONE : add_exp_s3;
  wire [SUM_W-1:0] floor_bit = {1'b1, {(SUM_W - 1) {1'b0}}} >> exp_eff;
  wire [ 6-LZ_W:0] unused_zeros;
  wire [ LZ_W-1:0] zeros;
  assign {unused_zeros, zeros} = lead_zeros({add_sum_s3 | floor_bit, {(64 - SUM_W) {1'b1}}});
  wire [SUM_W-1:0] normalized = add_sum_s3 << zeros;
  wire [EXP_W-1:0] exp_norm = exp_eff + EXP_ONE - {{(EXP_W - LZ_W) {1'b0}}, zeros};
  wire sum_zero = (add_sum_s3 == {SUM_W{1'b0}});

  reg [FRAC_W+1:0] add_sig_s4;
  reg [EXP_W-1:0] add_exp_s4;
  reg add_ovf_s4;
  reg add_sign_s4;
  reg add_nan_s4;
  reg add_inf_s4;
  reg add_narrow_s4;
  reg add_bypass_s4;

  // Exact cancellation gives +0, and only -0 + -0 keeps the minus sign.
  always @(posedge clk) begin
    add_sig_s4 <= {normalized[SUM_W-2:SUM_W-SIG_W-1], |normalized[SUM_W-SIG_W-2:0]};
    add_exp_s4 <= normalized[SUM_W-1] ? exp_norm[EXP_W-1:0] : {EXP_W{1'b0}};
    add_ovf_s4 <= (exp_norm[EXP_W-1:0] == EXP_MAX) & ~add_bypass_s3;
    add_sign_s4 <= add_sign_s3 & ~(sum_zero & add_sub_s3);
    add_nan_s4 <= add_nan_s3;
    add_inf_s4 <= add_inf_s3;
    add_narrow_s4 <= add_narrow_s3;
    add_bypass_s4 <= add_bypass_s3;
  end

  // stage 5: round to nearest even, at the full or the narrow precision
  wire [FRAC_W-1:0] frac = add_sig_s4[FRAC_W+1:2];
  wire guard = add_sig_s4[1];
  wire sticky = add_sig_s4[0];
  wire round_up = guard & (sticky | frac[0]);
  wire [EXP_W+FRAC_W-1:0] unrounded = {add_exp_s4, frac};
  wire [EXP_W+FRAC_W-1:0] increment;
  wire [EXP_W+FRAC_W-1:0] truncated;

  generate
    if (NARROW_FRAC_W > 0) begin : g_narrow
      wire [NARROW_POS+1:0] narrow_low = {frac[NARROW_POS-1:0], guard, sticky};
      wire narrow_guard = narrow_low[NARROW_POS+1];
      wire narrow_sticky = |narrow_low[NARROW_POS:0];
      wire narrow_up = narrow_guard & (narrow_sticky | frac[NARROW_POS]);
      assign truncated = add_narrow_s4 ?
          {unrounded[EXP_W+FRAC_W-1:NARROW_POS], {NARROW_POS{1'b0}}} : unrounded;
      assign increment = add_narrow_s4 ?
          {{(EXP_W + NARROW_FRAC_W - 1) {1'b0}}, narrow_up, {NARROW_POS{1'b0}}} :
          {{(EXP_W + FRAC_W - 1) {1'b0}}, round_up};
    end else begin : g_full
      wire unused_narrow = add_narrow_s4;
      assign truncated = unrounded;
      assign increment = {{(EXP_W + FRAC_W - 1) {1'b0}}, round_up};
    end
  endgenerate

  wire [EXP_W+FRAC_W-1:0] rounded = truncated + increment;

  assign add_result = add_nan_s4 ? CANONICAL_NAN :
      (add_inf_s4 | add_ovf_s4) ? {add_sign_s4, EXP_MAX, {FRAC_W{1'b0}}} :
      {add_sign_s4, rounded};

  // flag a finite sum that rounded to infinity
  assign add_overflow = ~add_nan_s4 & ~add_inf_s4 & ~add_bypass_s4 &
      (add_ovf_s4 | (rounded[EXP_W+FRAC_W-1:FRAC_W] == EXP_MAX));

endmodule
