// Reduce unit for one BF16 or FP16 element

module mdo_reduce_half (
    clk,
    half_a,
    half_b,
    half_fp16,
    half_sum,
    half_max,
    half_fp16_s5,
    half_raw_s5,
    half_result
);

  localparam W = 16;
  localparam INNER_EXP_W = 8;
  localparam INNER_FRAC_W = 10;
  localparam INNER_W = 1 + INNER_EXP_W + INNER_FRAC_W;
  localparam BF16_FRAC_W = 7;
  localparam [3:0] FRAC_TOP = INNER_FRAC_W - 1;
  localparam FP16_EXP_W = 5;
  localparam [INNER_EXP_W-1:0] FP16_REBIAS = 8'd112;
  localparam [INNER_EXP_W-1:0] FP16_FIRST_NORMAL = 8'd113;
  localparam [INNER_EXP_W-1:0] FP16_FIRST_OVERFLOW = 8'd143;
  localparam [W-1:0] BF16_NAN = 16'h7FC0;
  localparam [W-1:0] FP16_NAN = 16'h7E00;

  input wire clk;
  input wire [W-1:0] half_a;
  input wire [W-1:0] half_b;
  input wire half_fp16;
  input wire half_sum;
  input wire half_max;
  input wire half_fp16_s5;
  input wire half_raw_s5;
  output wire [W-1:0] half_result;

  // Widen FP16 to 8 exponent bits and normalize its subnormals. BF16 only
  // gains three zero fraction bits.
  function [INNER_W-1:0] widen;
    input [W-1:0] value;
    input fp16;
    reg [FP16_EXP_W-1:0] value_exp;
    reg [INNER_FRAC_W-1:0] value_frac;
    reg [3:0] zeros;
    integer k;
    begin
      value_exp = value[14:10];
      value_frac = value[9:0];
      zeros = 4'd0;
      for (k = 0; k < INNER_FRAC_W; k = k + 1) begin
        if (value_frac[k]) begin
          zeros = FRAC_TOP - k[3:0];
        end
      end
      if (!fp16) begin
        widen = {value, 3'b000};
      end else if (value_exp == {FP16_EXP_W{1'b1}}) begin
        widen = {value[15], {INNER_EXP_W{1'b1}}, value_frac};
      end else if (value_exp != {FP16_EXP_W{1'b0}}) begin
        widen = {value[15], {3'b000, value_exp} + FP16_REBIAS, value_frac};
      end else if (value_frac == {INNER_FRAC_W{1'b0}}) begin
        widen = {value[15], {(INNER_W - 1) {1'b0}}};
      end else begin
        widen = {value[15], FP16_REBIAS - {4'd0, zeros}, value_frac << (zeros + 4'd1)};
      end
    end
  endfunction

  // NaN inputs and the minimum or maximum on the raw bits
  wire a_nan = half_fp16 ? (half_a[14:10] == 5'h1F) & (half_a[9:0] != 10'd0) :
      (half_a[14:7] == 8'hFF) & (half_a[6:0] != 7'd0);
  wire b_nan = half_fp16 ? (half_b[14:10] == 5'h1F) & (half_b[9:0] != 10'd0) :
      (half_b[14:7] == 8'hFF) & (half_b[6:0] != 7'd0);
  wire [W-1:0] picked;

  mdo_reduce_minmax #(
      .W(W)
  ) u_minmax (
      .minmax_a(half_a),
      .minmax_b(half_b),
      .minmax_a_nan(a_nan),
      .minmax_b_nan(b_nan),
      .minmax_int(1'b0),
      .minmax_max(half_max),
      .minmax_nan_word(half_fp16 ? FP16_NAN : BF16_NAN),
      .minmax_result(picked)
  );

  // add in the wide format, rounding BF16 at its own precision
  wire [INNER_W-1:0] sum;
  wire unused_overflow;

  mdo_fp_add #(
      .EXP_W(INNER_EXP_W),
      .FRAC_W(INNER_FRAC_W),
      .NARROW_FRAC_W(BF16_FRAC_W)
  ) u_add (
      .clk(clk),
      .add_a(widen(half_a, half_fp16)),
      .add_b(widen(half_b, half_fp16)),
      .add_narrow(~half_fp16 & half_sum),
      .add_bypass(~half_sum),
      .add_bypass_word({3'b000, picked}),
      .add_result(sum),
      .add_overflow(unused_overflow)
  );

  reg [INNER_W-1:0] half_sum_s5;

  always @(posedge clk) begin
    half_sum_s5 <= sum;
  end

  // narrow back to FP16
  // An FP16 sum below the normal range is exact, so the subnormal shift
  // drops only zeros.
  wire sign = half_sum_s5[INNER_W-1];
  wire [INNER_EXP_W-1:0] exponent = half_sum_s5[INNER_W-2:INNER_FRAC_W];
  wire [INNER_FRAC_W-1:0] fraction = half_sum_s5[INNER_FRAC_W-1:0];
  wire [INNER_EXP_W-1:0] subnormal_shift = FP16_FIRST_NORMAL - exponent;
  wire [INNER_FRAC_W:0] subnormal = {1'b1, fraction} >> subnormal_shift;
  wire unused_subnormal = subnormal[INNER_FRAC_W];
  wire [W-1:0] narrow_fp16 = (exponent == {INNER_EXP_W{1'b1}}) ? {sign, 5'h1F, fraction} :
      (exponent >= FP16_FIRST_OVERFLOW) ? {sign, 5'h1F, {INNER_FRAC_W{1'b0}}} :
      (exponent >= FP16_FIRST_NORMAL) ? {sign, exponent[4:0] - FP16_REBIAS[4:0], fraction} :
      {sign, 5'h00, subnormal[INNER_FRAC_W-1:0]};

  // select the result
  assign half_result = half_raw_s5 ? half_sum_s5[W-1:0] : half_fp16_s5 ? narrow_fp16 :
      half_sum_s5[INNER_W-1:3];

endmodule
