// COE-A reduce lane, one 32-bit slot

module mdo_reduce_lane_a (
    clk,
    lane_a,
    lane_b,
    lane_format,
    lane_operator,
    lane_format_s5,
    lane_operator_s5,
    lane_saturate_s5,
    lane_result
);

  `include "mdo_formats.vh"

  input wire clk;
  input wire [31:0] lane_a;
  input wire [31:0] lane_b;
  input wire [MDO_FMT_W-1:0] lane_format;
  input wire [MDO_ROP_W-1:0] lane_operator;
  input wire [MDO_FMT_W-1:0] lane_format_s5;
  input wire [MDO_ROP_W-1:0] lane_operator_s5;
  input wire lane_saturate_s5;
  output wire [31:0] lane_result;

  genvar i;

  // decode the request
  wire op_sum = (lane_operator == MDO_ROP_SUM);
  wire op_max = (lane_operator == MDO_ROP_MAX);
  wire fmt_fp32 = (lane_format == MDO_FMT_FP32);
  wire fmt_int32 = (lane_format == MDO_FMT_INT32);
  wire fmt_fp16 = (lane_format == MDO_FMT_FP16);
  wire fmt_e4m3 = (lane_format == MDO_FMT_E4M3);

  // 32-bit minimum, maximum and integer sum ride the adder's bypass
  wire a_nan = ~fmt_int32 & (lane_a[30:23] == 8'hFF) & (lane_a[22:0] != 23'd0);
  wire b_nan = ~fmt_int32 & (lane_b[30:23] == 8'hFF) & (lane_b[22:0] != 23'd0);
  wire [31:0] picked;
  wire [31:0] int_sum = lane_a + lane_b;

  mdo_reduce_minmax #(
      .W(32)
  ) u_minmax (
      .minmax_a(lane_a),
      .minmax_b(lane_b),
      .minmax_a_nan(a_nan),
      .minmax_b_nan(b_nan),
      .minmax_int(fmt_int32),
      .minmax_max(op_max),
      .minmax_nan_word(32'h7FC0_0000),
      .minmax_result(picked)
  );

  // FP32 adder, also INT32 and the 32-bit minimum and maximum
  wire [31:0] wide;
  wire unused_overflow;

  mdo_fp_add #(
      .EXP_W(8),
      .FRAC_W(23),
      .NARROW_FRAC_W(0)
  ) u_wide (
      .clk(clk),
      .add_a(lane_a),
      .add_b(lane_b),
      .add_narrow(1'b0),
      .add_bypass(~(fmt_fp32 & op_sum)),
      .add_bypass_word((fmt_int32 & op_sum) ? int_sum : picked),
      .add_result(wide),
      .add_overflow(unused_overflow)
  );

  reg [31:0] lane_wide_s5;

  always @(posedge clk) begin
    lane_wide_s5 <= wide;
  end

  // two BF16 or FP16 units
  wire raw_s5 = (lane_operator_s5 != MDO_ROP_SUM);
  wire [31:0] halves;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_half
      mdo_reduce_half u_half (
          .clk(clk),
          .half_a(lane_a[i*16+:16]),
          .half_b(lane_b[i*16+:16]),
          .half_fp16(fmt_fp16),
          .half_sum(op_sum),
          .half_max(op_max),
          .half_fp16_s5(lane_format_s5 == MDO_FMT_FP16),
          .half_raw_s5(raw_s5),
          .half_result(halves[i*16+:16])
      );
    end
  endgenerate

  // four FP8 units
  wire [31:0] quarters;

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_quarter
      mdo_reduce_quarter u_quarter (
          .clk(clk),
          .quarter_a(lane_a[i*8+:8]),
          .quarter_b(lane_b[i*8+:8]),
          .quarter_e4m3(fmt_e4m3),
          .quarter_sum(op_sum),
          .quarter_max(op_max),
          .quarter_e4m3_s5(lane_format_s5 == MDO_FMT_E4M3),
          .quarter_raw_s5(raw_s5),
          .quarter_saturate_s5(lane_saturate_s5),
          .quarter_result(quarters[i*8+:8])
      );
    end
  endgenerate

  // Select by format. PROD and the bitwise operators are not COE-A operators
  // and give zero, like the COE-H formats.
  wire built_s5 = (lane_operator_s5 == MDO_ROP_SUM) | (lane_operator_s5 == MDO_ROP_MIN) |
      (lane_operator_s5 == MDO_ROP_MAX);
  wire word_s5 = (lane_format_s5 == MDO_FMT_FP32) | (lane_format_s5 == MDO_FMT_INT32);
  wire half_s5 = (lane_format_s5 == MDO_FMT_BF16) | (lane_format_s5 == MDO_FMT_FP16);
  wire quarter_s5 = (lane_format_s5 == MDO_FMT_E4M3) | (lane_format_s5 == MDO_FMT_E5M2);

  assign lane_result = !built_s5 ? 32'd0 : word_s5 ? lane_wide_s5 : half_s5 ? halves :
      quarter_s5 ? quarters : 32'd0;

endmodule
