// COE-H reduce lane, one 64-bit slot

module mdo_reduce_lane_h (
    clk,
    lane_a,
    lane_b,
    lane_format,
    lane_operator,
    lane_format_s4,
    lane_operator_s4,
    lane_format_s6,
    lane_operator_s6,
    lane_result
);

  `include "mdo_formats.vh"

  input wire clk;
  input wire [63:0] lane_a;
  input wire [63:0] lane_b;
  input wire [MDO_FMT_W-1:0] lane_format;
  input wire [MDO_ROP_W-1:0] lane_operator;
  input wire [MDO_FMT_W-1:0] lane_format_s4;
  input wire [MDO_ROP_W-1:0] lane_operator_s4;
  input wire [MDO_FMT_W-1:0] lane_format_s6;
  input wire [MDO_ROP_W-1:0] lane_operator_s6;
  output wire [63:0] lane_result;

  genvar i;

  // decode the request
  wire op_sum = (lane_operator == MDO_ROP_SUM);
  wire op_max = (lane_operator == MDO_ROP_MAX);
  wire op_and = (lane_operator == MDO_ROP_AND);
  wire op_or = (lane_operator == MDO_ROP_OR);
  wire op_xor = (lane_operator == MDO_ROP_XOR);
  wire fmt_fp64 = (lane_format == MDO_FMT_FP64);
  wire fmt_int64 = (lane_format == MDO_FMT_INT64);
  wire fmt_fp32 = (lane_format == MDO_FMT_FP32);
  wire fmt_int32 = (lane_format == MDO_FMT_INT32);

  // 64-bit minimum and maximum
  wire a_nan = ~fmt_int64 & (lane_a[62:52] == 11'h7FF) & (lane_a[51:0] != 52'd0);
  wire b_nan = ~fmt_int64 & (lane_b[62:52] == 11'h7FF) & (lane_b[51:0] != 52'd0);
  wire [63:0] picked_double;

  mdo_reduce_minmax #(
      .W(64)
  ) u_minmax_double (
      .minmax_a(lane_a),
      .minmax_b(lane_b),
      .minmax_a_nan(a_nan),
      .minmax_b_nan(b_nan),
      .minmax_int(fmt_int64),
      .minmax_max(op_max),
      .minmax_nan_word(64'h7FF8_0000_0000_0000),
      .minmax_result(picked_double)
  );

  // Add the integer halves apart and pick the upper half by the carry, so
  // the 64-bit sum fits in stage 1 beside the bypass multiplexers.
  wire [32:0] low_sum = {1'b0, lane_a[31:0]} + {1'b0, lane_b[31:0]};
  wire [31:0] high_sum = lane_a[63:32] + lane_b[63:32];
  wire [31:0] high_sum_carry = lane_a[63:32] + lane_b[63:32] + 32'd1;
  wire [63:0] int_sum_double = {low_sum[32] ? high_sum_carry : high_sum, low_sum[31:0]};
  wire [63:0] int_sum_single = {high_sum, low_sum[31:0]};

  // 32-bit minimum and maximum
  wire [63:0] picked_single;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_single_word
      wire [31:0] a = lane_a[i*32+:32];
      wire [31:0] b = lane_b[i*32+:32];
      wire a_single_nan = ~fmt_int32 & (a[30:23] == 8'hFF) & (a[22:0] != 23'd0);
      wire b_single_nan = ~fmt_int32 & (b[30:23] == 8'hFF) & (b[22:0] != 23'd0);

      mdo_reduce_minmax #(
          .W(32)
      ) u_minmax_single (
          .minmax_a(a),
          .minmax_b(b),
          .minmax_a_nan(a_single_nan),
          .minmax_b_nan(b_single_nan),
          .minmax_int(fmt_int32),
          .minmax_max(op_max),
          .minmax_nan_word(32'h7FC0_0000),
          .minmax_result(picked_single[i*32+:32])
      );
    end
  endgenerate

  // Every operator but the floating-point sums and the products rides the
  // bypass of the FP64 adder.
  wire word_single = fmt_fp32 | fmt_int32;
  wire [63:0] bypass_word = op_and ? (lane_a & lane_b) : op_or ? (lane_a | lane_b) :
      op_xor ? (lane_a ^ lane_b) : (fmt_int64 & op_sum) ? int_sum_double :
      word_single ? picked_single : picked_double;

  // FP64 adder
  wire [63:0] double_sum;
  wire unused_double_overflow;

  mdo_fp_add #(
      .EXP_W(11),
      .FRAC_W(52),
      .NARROW_FRAC_W(0)
  ) u_double (
      .clk(clk),
      .add_a(lane_a),
      .add_b(lane_b),
      .add_narrow(1'b0),
      .add_bypass(~(fmt_fp64 & op_sum)),
      .add_bypass_word(bypass_word),
      .add_result(double_sum),
      .add_overflow(unused_double_overflow)
  );

  // two FP32 adders, also the INT32 sums
  wire [63:0] single_sum;
  wire [ 1:0] unused_single_overflow;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_single
      mdo_fp_add #(
          .EXP_W(8),
          .FRAC_W(23),
          .NARROW_FRAC_W(0)
      ) u_single (
          .clk(clk),
          .add_a(lane_a[i*32+:32]),
          .add_b(lane_b[i*32+:32]),
          .add_narrow(1'b0),
          .add_bypass(~fmt_fp32),
          .add_bypass_word(int_sum_single[i*32+:32]),
          .add_result(single_sum[i*32+:32]),
          .add_overflow(unused_single_overflow[i])
      );
    end
  endgenerate

  // Hold the adder results until the product is ready, so every operator
  // leaves after the same number of cycles.
  wire single_s4 = (lane_operator_s4 == MDO_ROP_SUM) &
      ((lane_format_s4 == MDO_FMT_FP32) | (lane_format_s4 == MDO_FMT_INT32));

  reg [63:0] lane_sum_s5;
  reg [63:0] lane_sum_s6;

  always @(posedge clk) begin
    lane_sum_s5 <= single_s4 ? single_sum : double_sum;
    lane_sum_s6 <= lane_sum_s5;
  end

  // multiplier
  wire [63:0] product;

  mdo_fp_mul u_mul (
      .clk(clk),
      .mul_a(lane_a),
      .mul_b(lane_b),
      .mul_format(lane_format),
      .mul_result(product)
  );

  // Select the result. Pairs that the loader refuses give zero: the COE-A
  // formats, and the bitwise operators on floating-point formats.
  wire float_s6 = (lane_format_s6 == MDO_FMT_FP64) | (lane_format_s6 == MDO_FMT_FP32);
  wire int_s6 = (lane_format_s6 == MDO_FMT_INT64) | (lane_format_s6 == MDO_FMT_INT32);
  wire arithmetic_s6 = (lane_operator_s6 <= MDO_ROP_MAX);
  wire bitwise_s6 = (lane_operator_s6 == MDO_ROP_AND) | (lane_operator_s6 == MDO_ROP_OR) |
      (lane_operator_s6 == MDO_ROP_XOR);
  wire legal_s6 = (float_s6 & arithmetic_s6) | (int_s6 & (arithmetic_s6 | bitwise_s6));
  wire prod_s6 = (lane_operator_s6 == MDO_ROP_PROD);

  assign lane_result = !legal_s6 ? 64'd0 : prod_s6 ? product : lane_sum_s6;

endmodule
