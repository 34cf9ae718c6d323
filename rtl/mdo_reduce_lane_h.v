// COE-H reduce lane, one 64-bit slot

module mdo_reduce_lane_h (
    clk,
    lane_a,
    lane_b,
    lane_int,
    lane_sum
);

  input wire clk;
  input wire [63:0] lane_a;
  input wire [63:0] lane_b;
  input wire lane_int;
  output wire [63:0] lane_sum;

  wire [63:0] int_sum = lane_a + lane_b;

  // FP64 adder, also INT64
  mdo_fp_add #(
      .EXP_W(11),
      .FRAC_W(52),
      .NARROW_FRAC_W(0)
  ) u_sum (
      .clk(clk),
      .add_a(lane_a),
      .add_b(lane_b),
      .add_narrow(1'b0),
      .add_bypass(lane_int),
      .add_bypass_word(int_sum),
      .add_result(lane_sum)
  );

endmodule
