// Reduce unit for one FP8 element

module mdo_reduce_quarter (
    clk,
    quarter_a,
    quarter_b,
    quarter_e4m3,
    quarter_sum,
    quarter_max,
    quarter_e4m3_s5,
    quarter_raw_s5,
    quarter_saturate_s5,
    quarter_result
);

  localparam W = 8;
  localparam INNER_EXP_W = 5;
  localparam INNER_FRAC_W = 3;
  localparam INNER_W = 1 + INNER_EXP_W + INNER_FRAC_W;
  localparam E5M2_FRAC_W = 2;
  localparam [INNER_EXP_W-1:0] E4M3_REBIAS = 5'd8;
  localparam [INNER_EXP_W-1:0] E4M3_FIRST_NORMAL = 5'd9;
  localparam [INNER_EXP_W-1:0] E4M3_TOP_EXP = 5'd23;
  localparam [W-1:0] E4M3_NAN = 8'h7F;
  localparam [W-1:0] E5M2_NAN = 8'h7E;
  localparam [W-2:0] E4M3_LARGEST = 7'h7E;
  localparam [W-2:0] E5M2_LARGEST = 7'h7B;

  input wire clk;
  input wire [W-1:0] quarter_a;
  input wire [W-1:0] quarter_b;
  input wire quarter_e4m3;
  input wire quarter_sum;
  input wire quarter_max;
  input wire quarter_e4m3_s5;
  input wire quarter_raw_s5;
  input wire quarter_saturate_s5;
  output wire [W-1:0] quarter_result;

  // Widen both FP8 formats to 5 exponent and 3 fraction bits. E4M3 has no
  // infinity, its top exponent holds normal values, and its subnormals are
  // normalized on the way in.
  function [INNER_W-1:0] widen;
    input [W-1:0] value;
    input e4m3;
    reg [3:0] value_exp;
    reg [INNER_FRAC_W-1:0] value_frac;
    begin
      value_exp  = value[6:3];
      value_frac = value[2:0];
      if (!e4m3) begin
        widen = {value, 1'b0};
      end else if (value[6:0] == 7'h7F) begin
        widen = {value[7], {INNER_EXP_W{1'b1}}, 3'b100};
      end else if (value_exp != 4'd0) begin
        widen = {value[7], {1'b0, value_exp} + E4M3_REBIAS, value_frac};
      end else if (value_frac[2]) begin
        widen = {value[7], 5'd8, value_frac[1:0], 1'b0};
      end else if (value_frac[1]) begin
        widen = {value[7], 5'd7, value_frac[0], 2'b00};
      end else if (value_frac[0]) begin
        widen = {value[7], 5'd6, 3'b000};
      end else begin
        widen = {value[7], {(INNER_W - 1) {1'b0}}};
      end
    end
  endfunction

  // NaN inputs and the minimum or maximum on the raw bits
  wire a_nan = quarter_e4m3 ? (quarter_a[6:0] == 7'h7F) :
      (quarter_a[6:2] == 5'h1F) & (quarter_a[1:0] != 2'd0);
  wire b_nan = quarter_e4m3 ? (quarter_b[6:0] == 7'h7F) :
      (quarter_b[6:2] == 5'h1F) & (quarter_b[1:0] != 2'd0);
  wire [W-1:0] picked;

  mdo_reduce_minmax #(
      .W(W)
  ) u_minmax (
      .minmax_a(quarter_a),
      .minmax_b(quarter_b),
      .minmax_a_nan(a_nan),
      .minmax_b_nan(b_nan),
      .minmax_int(1'b0),
      .minmax_max(quarter_max),
      .minmax_nan_word(quarter_e4m3 ? E4M3_NAN : E5M2_NAN),
      .minmax_result(picked)
  );

  // add in the wide format, rounding E5M2 at its own precision
  wire [INNER_W-1:0] sum;
  wire overflow;

  mdo_fp_add #(
      .EXP_W(INNER_EXP_W),
      .FRAC_W(INNER_FRAC_W),
      .NARROW_FRAC_W(E5M2_FRAC_W)
  ) u_add (
      .clk(clk),
      .add_a(widen(quarter_a, quarter_e4m3)),
      .add_b(widen(quarter_b, quarter_e4m3)),
      .add_narrow(~quarter_e4m3 & quarter_sum),
      .add_bypass(~quarter_sum),
      .add_bypass_word({1'b0, picked}),
      .add_result(sum),
      .add_overflow(overflow)
  );

  reg [INNER_W-1:0] quarter_sum_s5;
  reg quarter_overflow_s5;

  always @(posedge clk) begin
    quarter_sum_s5 <= sum;
    quarter_overflow_s5 <= overflow;
  end

  // narrow back to E4M3 or E5M2
  // A sum below the E4M3 normal range is exact, so the subnormal shift drops
  // only zeros. E4M3 overflows above 448, where the wide format is still
  // finite.
  wire sign = quarter_sum_s5[INNER_W-1];
  wire [INNER_EXP_W-1:0] exponent = quarter_sum_s5[INNER_W-2:INNER_FRAC_W];
  wire [INNER_FRAC_W-1:0] fraction = quarter_sum_s5[INNER_FRAC_W-1:0];
  wire [INNER_EXP_W-1:0] subnormal_shift = E4M3_FIRST_NORMAL - exponent;
  wire [INNER_FRAC_W:0] subnormal = {1'b1, fraction} >> subnormal_shift;
  wire unused_subnormal = subnormal[INNER_FRAC_W];
  wire e4m3_special = (exponent == {INNER_EXP_W{1'b1}});
  wire e4m3_overflow = (exponent > E4M3_TOP_EXP) |
      ((exponent == E4M3_TOP_EXP) & (fraction == 3'b111));
  wire [W-1:0] narrow_e4m3 = e4m3_special ? E4M3_NAN :
      e4m3_overflow ? (quarter_saturate_s5 ? {sign, E4M3_LARGEST} : E4M3_NAN) :
      (exponent >= E4M3_FIRST_NORMAL) ? {sign, exponent[3:0] - E4M3_REBIAS[3:0], fraction} :
      {sign, 4'h0, subnormal[INNER_FRAC_W-1:0]};
  wire [W-1:0] narrow_e5m2 = (quarter_overflow_s5 & quarter_saturate_s5) ? {sign, E5M2_LARGEST} :
      quarter_sum_s5[INNER_W-1:1];

  // select the result
  assign quarter_result = quarter_raw_s5 ? quarter_sum_s5[W-1:0] :
      quarter_e4m3_s5 ? narrow_e4m3 : narrow_e5m2;

endmodule
