// COE-A reduce lane, one 32-bit slot

module mdo_reduce_lane_a (
    clk,
    lane_a,
    lane_b,
    lane_int,
    lane_bf16,
    lane_wide,
    lane_narrow
);

  input wire clk;
  input wire [31:0] lane_a;
  input wire [31:0] lane_b;
  input wire lane_int;
  input wire lane_bf16;
  output wire [31:0] lane_wide;
  output wire [15:0] lane_narrow;

  // clear the low element of a BF16 pair
  wire [31:0] wide_a = lane_bf16 ? {lane_a[31:16], 16'h0000} : lane_a;
  wire [31:0] wide_b = lane_bf16 ? {lane_b[31:16], 16'h0000} : lane_b;
  wire [31:0] int_sum = lane_a + lane_b;

  // FP32 adder, also INT32 and the high BF16 element
  mdo_fp_add #(
      .EXP_W(8),
      .FRAC_W(23),
      .NARROW_FRAC_W(7)
  ) u_wide (
      .clk(clk),
      .add_a(wide_a),
      .add_b(wide_b),
      .add_narrow(lane_bf16),
      .add_bypass(lane_int),
      .add_bypass_word(int_sum),
      .add_result(lane_wide)
  );

  // The low BF16 element is rounded once, straight to BF16. For two BF16
  // inputs this equals FP32 rounding followed by BF16 rounding: the exact
  // sum misses FP32 only when the exponents differ by 16 or more, and then
  // both roundings return the larger input.
  mdo_fp_add #(
      .EXP_W(8),
      .FRAC_W(7),
      .NARROW_FRAC_W(0)
  ) u_narrow (
      .clk(clk),
      .add_a(lane_a[15:0]),
      .add_b(lane_b[15:0]),
      .add_narrow(1'b0),
      .add_bypass(1'b0),
      .add_bypass_word(16'h0000),
      .add_result(lane_narrow)
  );

endmodule
