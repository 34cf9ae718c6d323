// COE-H lane multiplier, FP64, INT64 or two FP32 or INT32

module mdo_fp_mul (
    clk,
    mul_a,
    mul_b,
    mul_format,
    mul_result
);

  `include "mdo_formats.vh"

  localparam W = 64;
  localparam D_EXP_W = 11;
  localparam D_FRAC_W = 52;
  localparam D_SCALE_W = D_EXP_W + 2;
  localparam D_PRODUCT_W = 2 * (D_FRAC_W + 1);
  localparam S_EXP_W = 8;
  localparam S_FRAC_W = 23;
  localparam S_SCALE_W = S_EXP_W + 2;
  localparam S_PRODUCT_W = 2 * (S_FRAC_W + 1);
  localparam FLAGS_W = 4;

  input wire clk;
  input wire [W-1:0] mul_a;
  input wire [W-1:0] mul_b;
  input wire [MDO_FMT_W-1:0] mul_format;
  output wire [W-1:0] mul_result;

  genvar i;

  // Special operands and the unbiased scale of one product: sign, NaN,
  // infinity and zero flags, and the exponent sum less the bias.
  function [FLAGS_W-1:0] classify;
    input sign;
    input a_special;
    input a_frac_zero;
    input a_exp_clear;
    input b_special;
    input b_frac_zero;
    input b_exp_clear;
    reg a_zero;
    reg b_zero;
    reg a_inf;
    reg b_inf;
    reg nan;
    begin
      a_zero = a_exp_clear & a_frac_zero;
      b_zero = b_exp_clear & b_frac_zero;
      a_inf = a_special & a_frac_zero;
      b_inf = b_special & b_frac_zero;
      nan = (a_special & ~a_frac_zero) | (b_special & ~b_frac_zero) | (a_inf & b_zero) |
          (b_inf & a_zero);
      classify = {sign, nan, (a_inf | b_inf) & ~nan, (a_zero | b_zero) & ~nan & ~(a_inf | b_inf)};
    end
  endfunction

  // stage 1: digit operands and flags
  wire fmt_fp64 = (mul_format == MDO_FMT_FP64);
  wire fmt_fp32 = (mul_format == MDO_FMT_FP32);
  wire fmt_int32 = (mul_format == MDO_FMT_INT32);

  wire [D_EXP_W-1:0] a_exp = mul_a[62:52];
  wire [D_EXP_W-1:0] b_exp = mul_b[62:52];
  wire a_exp_zero = (a_exp == {D_EXP_W{1'b0}});
  wire b_exp_zero = (b_exp == {D_EXP_W{1'b0}});
  wire [D_SCALE_W-1:0] a_exp_eff = {2'b00, a_exp[D_EXP_W-1:1], a_exp[0] | a_exp_zero};
  wire [D_SCALE_W-1:0] b_exp_eff = {2'b00, b_exp[D_EXP_W-1:1], b_exp[0] | b_exp_zero};
  wire [FLAGS_W-1:0] double_flags = classify(
      mul_a[63] ^ mul_b[63],
      &a_exp,
      mul_a[51:0] == 52'd0,
      a_exp_zero,
      &b_exp,
      mul_b[51:0] == 52'd0,
      b_exp_zero
  );
  wire [W-1:0] double_a = {11'd0, ~a_exp_zero, mul_a[51:0]};
  wire [W-1:0] double_b = {11'd0, ~b_exp_zero, mul_b[51:0]};

  wire [2*FLAGS_W-1:0] single_flags;
  wire [2*S_SCALE_W-1:0] single_scale;
  wire [W-1:0] single_a;
  wire [W-1:0] single_b;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_single
      wire [31:0] a = mul_a[i*32+:32];
      wire [31:0] b = mul_b[i*32+:32];
      wire a_zero_exp = (a[30:23] == 8'd0);
      wire b_zero_exp = (b[30:23] == 8'd0);
      wire [S_SCALE_W-1:0] a_eff = {2'b00, a[30:24], a[23] | a_zero_exp};
      wire [S_SCALE_W-1:0] b_eff = {2'b00, b[30:24], b[23] | b_zero_exp};

      assign single_flags[i*FLAGS_W+:FLAGS_W] = classify(
          a[31] ^ b[31],
          &a[30:23],
          a[22:0] == 23'd0,
          a_zero_exp,
          &b[30:23],
          b[22:0] == 23'd0,
          b_zero_exp
      );
      assign single_scale[i*S_SCALE_W+:S_SCALE_W] = a_eff + b_eff - 10'd127;
      assign single_a[i*32+:32] = {8'd0, ~a_zero_exp, a[22:0]};
      assign single_b[i*32+:32] = {8'd0, ~b_zero_exp, b[22:0]};
    end
  endgenerate

  reg [W-1:0] mul_a_s1;
  reg [W-1:0] mul_b_s1;
  reg mul_split_s1;
  reg [MDO_FMT_W-1:0] mul_format_s1;
  reg [FLAGS_W-1:0] mul_double_flags_s1;
  reg [D_SCALE_W-1:0] mul_double_scale_s1;
  reg [2*FLAGS_W-1:0] mul_single_flags_s1;
  reg [2*S_SCALE_W-1:0] mul_single_scale_s1;

  always @(posedge clk) begin
    mul_a_s1 <= fmt_fp64 ? double_a : fmt_fp32 ? single_a : mul_a;
    mul_b_s1 <= fmt_fp64 ? double_b : fmt_fp32 ? single_b : mul_b;
    mul_split_s1 <= fmt_fp32 | fmt_int32;
    mul_format_s1 <= mul_format;
    mul_double_flags_s1 <= double_flags;
    mul_double_scale_s1 <= a_exp_eff + b_exp_eff - 13'd1023;
    mul_single_flags_s1 <= single_flags;
    mul_single_scale_s1 <= single_scale;
  end

  // stages 2 to 4: integer product
  wire [2*W-1:0] product_s4;
  wire [15:0] unused_product = product_s4[2*W-1:2*W-16];

  mdo_int_mul u_product (
      .clk(clk),
      .mul_a_s1(mul_a_s1),
      .mul_b_s1(mul_b_s1),
      .mul_split_s1(mul_split_s1),
      .mul_product_s4(product_s4)
  );

  // flags beside the product
  reg [MDO_FMT_W-1:0] mul_format_s2;
  reg [MDO_FMT_W-1:0] mul_format_s3;
  reg [MDO_FMT_W-1:0] mul_format_s4;
  reg [FLAGS_W-1:0] mul_double_flags_s2;
  reg [FLAGS_W-1:0] mul_double_flags_s3;
  reg [FLAGS_W-1:0] mul_double_flags_s4;
  reg [D_SCALE_W-1:0] mul_double_scale_s2;
  reg [D_SCALE_W-1:0] mul_double_scale_s3;
  reg [D_SCALE_W-1:0] mul_double_scale_s4;
  reg [2*FLAGS_W-1:0] mul_single_flags_s2;
  reg [2*FLAGS_W-1:0] mul_single_flags_s3;
  reg [2*FLAGS_W-1:0] mul_single_flags_s4;
  reg [2*S_SCALE_W-1:0] mul_single_scale_s2;
  reg [2*S_SCALE_W-1:0] mul_single_scale_s3;
  reg [2*S_SCALE_W-1:0] mul_single_scale_s4;

  always @(posedge clk) begin
    mul_format_s2 <= mul_format_s1;
    mul_format_s3 <= mul_format_s2;
    mul_format_s4 <= mul_format_s3;
    mul_double_flags_s2 <= mul_double_flags_s1;
    mul_double_flags_s3 <= mul_double_flags_s2;
    mul_double_flags_s4 <= mul_double_flags_s3;
    mul_double_scale_s2 <= mul_double_scale_s1;
    mul_double_scale_s3 <= mul_double_scale_s2;
    mul_double_scale_s4 <= mul_double_scale_s3;
    mul_single_flags_s2 <= mul_single_flags_s1;
    mul_single_flags_s3 <= mul_single_flags_s2;
    mul_single_flags_s4 <= mul_single_flags_s3;
    mul_single_scale_s2 <= mul_single_scale_s1;
    mul_single_scale_s3 <= mul_single_scale_s2;
    mul_single_scale_s4 <= mul_single_scale_s3;
  end

  // stages 5 and 6: normalize and round each floating-point product
  wire [W-1:0] double_result;
  wire [W-1:0] single_result;

  mdo_fp_mul_round #(
      .EXP_W (D_EXP_W),
      .FRAC_W(D_FRAC_W)
  ) u_double (
      .clk(clk),
      .round_product_s4(product_s4[D_PRODUCT_W-1:0]),
      .round_exp_s4(mul_double_scale_s4),
      .round_sign_s4(mul_double_flags_s4[3]),
      .round_nan_s4(mul_double_flags_s4[2]),
      .round_inf_s4(mul_double_flags_s4[1]),
      .round_zero_s4(mul_double_flags_s4[0]),
      .round_result(double_result)
  );

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_single_round
      mdo_fp_mul_round #(
          .EXP_W (S_EXP_W),
          .FRAC_W(S_FRAC_W)
      ) u_single (
          .clk(clk),
          .round_product_s4(product_s4[i*W+:S_PRODUCT_W]),
          .round_exp_s4(mul_single_scale_s4[i*S_SCALE_W+:S_SCALE_W]),
          .round_sign_s4(mul_single_flags_s4[i*FLAGS_W+3]),
          .round_nan_s4(mul_single_flags_s4[i*FLAGS_W+2]),
          .round_inf_s4(mul_single_flags_s4[i*FLAGS_W+1]),
          .round_zero_s4(mul_single_flags_s4[i*FLAGS_W]),
          .round_result(single_result[i*32+:32])
      );
    end
  endgenerate

  // integer products keep their low bits
  reg [MDO_FMT_W-1:0] mul_format_s5;
  reg [MDO_FMT_W-1:0] mul_format_s6;
  reg [W-1:0] mul_int_s5;
  reg [W-1:0] mul_int_s6;

  always @(posedge clk) begin
    mul_format_s5 <= mul_format_s4;
    mul_format_s6 <= mul_format_s5;
    mul_int_s5 <= (mul_format_s4 == MDO_FMT_INT32) ? {product_s4[95:64], product_s4[31:0]} :
        product_s4[63:0];
    mul_int_s6 <= mul_int_s5;
  end

  assign mul_result = (mul_format_s6 == MDO_FMT_FP64) ? double_result :
      (mul_format_s6 == MDO_FMT_FP32) ? single_result : mul_int_s6;

endmodule
