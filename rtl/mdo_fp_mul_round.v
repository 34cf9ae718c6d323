// Floating-point product normalize and round

module mdo_fp_mul_round #(
    parameter EXP_W  = 11,
    parameter FRAC_W = 52
) (
    clk,
    round_product_s4,
    round_exp_s4,
    round_sign_s4,
    round_nan_s4,
    round_inf_s4,
    round_zero_s4,
    round_result
);

  localparam W = 1 + EXP_W + FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam SCALE_W = EXP_W + 2;
  localparam SHIFT_W = clog2(PRODUCT_W + 2);
  localparam LOW_W = PRODUCT_W - SIG_W - 1;
  localparam [SCALE_W-1:0] SHIFT_LIMIT = PRODUCT_W + 1;
  localparam [SCALE_W-1:0] EXP_MAX_WIDE = {2'b00, {EXP_W{1'b1}}};
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [W-1:0] CANONICAL_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(FRAC_W - 1) {1'b0}}};

  input wire clk;
  input wire [PRODUCT_W-1:0] round_product_s4;
  input wire [SCALE_W-1:0] round_exp_s4;
  input wire round_sign_s4;
  input wire round_nan_s4;
  input wire round_inf_s4;
  input wire round_zero_s4;
  output wire [W-1:0] round_result;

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
  function [7:0] lead_zeros;
    input [127:0] value;
    reg [127:0] rest;
    integer k;
    begin
      rest = value;
      lead_zeros = 8'd0;
      for (k = 6; k >= 0; k = k - 1) begin
        if ((rest & ({128{1'b1}} << (128 - (1 << k)))) == 128'd0) begin
          lead_zeros = lead_zeros + (8'd1 << k);
          rest = rest << (1 << k);
        end
      end
      if (rest[127] == 1'b0) begin
        lead_zeros = lead_zeros + 8'd1;
      end
    end
  endfunction

  // stage 5: leading zeros and the shift
  // The product is shifted left to its leading one while the exponent stays
  // at or above the minimum, and right for a subnormal result. The scale is
  // the biased exponent of the product's top bit minus one.
  wire [7:0] zeros_full = lead_zeros({round_product_s4, {(128 - PRODUCT_W) {1'b1}}});
  wire [SCALE_W-1:0] zeros = {{(SCALE_W - 8) {1'b0}}, zeros_full};
  wire scale_negative = round_exp_s4[SCALE_W-1];
  wire normal = ~scale_negative & (zeros <= round_exp_s4);
  wire [SCALE_W-1:0] right_amount = -round_exp_s4;
  wire [SCALE_W-1:0] left_amount = normal ? zeros : round_exp_s4;
  wire [SCALE_W-1:0] exp_normal = round_exp_s4 + {{(SCALE_W - 1) {1'b0}}, 1'b1} - zeros;

  reg [PRODUCT_W-1:0] round_product_s5;
  reg round_left_s5;
  reg [SHIFT_W-1:0] round_amount_s5;
  reg [EXP_W-1:0] round_exp_s5;
  reg round_huge_s5;
  reg round_sign_s5;
  reg round_nan_s5;
  reg round_inf_s5;
  reg round_zero_s5;

  always @(posedge clk) begin
    round_product_s5 <= round_product_s4;
    round_left_s5 <= ~scale_negative;
    if (scale_negative) begin
      round_amount_s5 <= (right_amount > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] :
          right_amount[SHIFT_W-1:0];
    end else begin
      round_amount_s5 <= (left_amount > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] :
          left_amount[SHIFT_W-1:0];
    end
    round_exp_s5  <= normal ? exp_normal[EXP_W-1:0] : {EXP_W{1'b0}};
    round_huge_s5 <= normal & (exp_normal >= EXP_MAX_WIDE);
    round_sign_s5 <= round_sign_s4;
    round_nan_s5  <= round_nan_s4;
    round_inf_s5  <= round_inf_s4;
    round_zero_s5 <= round_zero_s4;
  end

  // stage 6: shift, keep guard and sticky
  wire [PRODUCT_W-1:0] shifted = round_left_s5 ? round_product_s5 << round_amount_s5 :
      round_product_s5 >> round_amount_s5;
  wire [PRODUCT_W-1:0] lost_mask = ~({PRODUCT_W{1'b1}} << round_amount_s5);
  wire right_sticky = ~round_left_s5 & (|(round_product_s5 & lost_mask));

  reg [FRAC_W-1:0] round_frac_s6;
  reg round_guard_s6;
  reg round_sticky_s6;
  reg [EXP_W-1:0] round_exp_s6;
  reg round_huge_s6;
  reg round_sign_s6;
  reg round_nan_s6;
  reg round_inf_s6;
  reg round_zero_s6;

  always @(posedge clk) begin
    round_frac_s6 <= shifted[PRODUCT_W-2:PRODUCT_W-SIG_W];
    round_guard_s6 <= shifted[LOW_W];
    round_sticky_s6 <= (|shifted[LOW_W-1:0]) | right_sticky;
    round_exp_s6 <= round_exp_s5;
    round_huge_s6 <= round_huge_s5;
    round_sign_s6 <= round_sign_s5;
    round_nan_s6 <= round_nan_s5;
    round_inf_s6 <= round_inf_s5;
    round_zero_s6 <= round_zero_s5;
  end

  // round to nearest even, a carry may reach the exponent
  wire round_up = round_guard_s6 & (round_sticky_s6 | round_frac_s6[0]);
  wire [EXP_W+FRAC_W-1:0] rounded = {round_exp_s6, round_frac_s6} +
      {{(EXP_W + FRAC_W - 1) {1'b0}}, round_up};

  assign round_result = round_nan_s6 ? CANONICAL_NAN :
      (round_inf_s6 | round_huge_s6) ? {round_sign_s6, EXP_MAX, {FRAC_W{1'b0}}} :
      round_zero_s6 ? {round_sign_s6, {(W - 1) {1'b0}}} : {round_sign_s6, rounded};

endmodule
