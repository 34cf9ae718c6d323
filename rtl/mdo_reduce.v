// Reduce-on-receive datapath

module mdo_reduce #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    mov_red_valid,
    mov_red_format,
    mov_red_operator,
    mov_red_saturate,
    mov_red_data_a,
    mov_red_data_b,
    mov_red_user,
    red_out_valid,
    red_out_data,
    red_out_user
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"
  `include "mdo_reduce.vh"

  localparam SEL_W = 2;
  localparam [SEL_W-1:0] SEL_ZERO = 2'd0;
  localparam [SEL_W-1:0] SEL_SUM = 2'd1;
  localparam [SEL_W-1:0] SEL_PAIR = 2'd2;
  localparam LANES_A = MDO_BEAT_W / 32;
  localparam LANES_H = MDO_BEAT_W / 64;

  input wire clk;
  input wire rst_n;
  input wire mov_red_valid;
  input wire [MDO_FMT_W-1:0] mov_red_format;
  input wire [MDO_ROP_W-1:0] mov_red_operator;
  input wire mov_red_saturate;
  input wire [MDO_BEAT_W-1:0] mov_red_data_a;
  input wire [MDO_BEAT_W-1:0] mov_red_data_b;
  input wire [15:0] mov_red_user;
  output wire red_out_valid;
  output wire [MDO_BEAT_W-1:0] red_out_data;
  output wire [15:0] red_out_user;

  genvar i;

  // saturation applies only to FP8
  wire unused_saturate = mov_red_saturate;

  // stage 0: register the operands, which arrive late from the reorder buffer
  reg red_valid_s0;
  reg [15:0] red_user_s0;
  reg [MDO_FMT_W-1:0] red_format_s0;
  reg [MDO_ROP_W-1:0] red_operator_s0;
  reg [MDO_BEAT_W-1:0] red_a_s0;
  reg [MDO_BEAT_W-1:0] red_b_s0;

  always @(posedge clk) begin
    red_format_s0 <= mov_red_format;
    red_operator_s0 <= mov_red_operator;
    red_a_s0 <= mov_red_data_a;
    red_b_s0 <= mov_red_data_b;
  end

  // decode format and operator
  wire op_sum = (red_operator_s0 == MDO_ROP_SUM);
  wire fmt_fp32 = (red_format_s0 == MDO_FMT_FP32);
  wire fmt_bf16 = (red_format_s0 == MDO_FMT_BF16);
  wire fmt_int32 = (red_format_s0 == MDO_FMT_INT32);
  wire fmt_fp64 = (red_format_s0 == MDO_FMT_FP64);
  wire fmt_int64 = (red_format_s0 == MDO_FMT_INT64);
  wire lane_int;
  wire lane_bf16;
  wire [SEL_W-1:0] select;

  // Pairs the loader rejects, and every operator not built yet, give an
  // all-zero beat.
  generate
    if (VARIANT == MDO_VARIANT_A) begin : g_decode_a
      wire unused_decode = fmt_fp64 | fmt_int64;
      assign lane_int = fmt_int32;
      assign lane_bf16 = fmt_bf16;
      assign select = !op_sum ? SEL_ZERO : (fmt_fp32 | fmt_int32) ? SEL_SUM :
          fmt_bf16 ? SEL_PAIR : SEL_ZERO;
    end else begin : g_decode_h
      wire unused_decode = fmt_fp32 | fmt_bf16 | fmt_int32;
      assign lane_int = fmt_int64;
      assign lane_bf16 = 1'b0;
      assign select = (op_sum & (fmt_fp64 | fmt_int64)) ? SEL_SUM : SEL_ZERO;
    end
  endgenerate

  // stages 1 to 4: result select beside the lanes
  reg [SEL_W-1:0] red_select_s1;
  reg [SEL_W-1:0] red_select_s2;
  reg [SEL_W-1:0] red_select_s3;
  reg [SEL_W-1:0] red_select_s4;

  always @(posedge clk) begin
    red_select_s1 <= select;
    red_select_s2 <= red_select_s1;
    red_select_s3 <= red_select_s2;
    red_select_s4 <= red_select_s3;
  end

  // lanes
  wire [MDO_BEAT_W-1:0] result;

  generate
    if (VARIANT == MDO_VARIANT_A) begin : g_lanes_a
      for (i = 0; i < LANES_A; i = i + 1) begin : g_lane
        wire [31:0] wide;
        wire [15:0] narrow;

        mdo_reduce_lane_a u_lane (
            .clk(clk),
            .lane_a(red_a_s0[i*32+:32]),
            .lane_b(red_b_s0[i*32+:32]),
            .lane_int(lane_int),
            .lane_bf16(lane_bf16),
            .lane_wide(wide),
            .lane_narrow(narrow)
        );

        assign result[i*32+:32] = (red_select_s4 == SEL_SUM) ? wide :
            (red_select_s4 == SEL_PAIR) ? {wide[31:16], narrow} : 32'd0;
      end
    end else begin : g_lanes_h
      wire unused_bf16 = lane_bf16;

      for (i = 0; i < LANES_H; i = i + 1) begin : g_lane
        wire [63:0] sum;

        mdo_reduce_lane_h u_lane (
            .clk(clk),
            .lane_a(red_a_s0[i*64+:64]),
            .lane_b(red_b_s0[i*64+:64]),
            .lane_int(lane_int),
            .lane_sum(sum)
        );

        assign result[i*64+:64] = (red_select_s4 == SEL_SUM) ? sum : 64'd0;
      end
    end
  endgenerate

  // stage 5: output register
  reg [MDO_BEAT_W-1:0] red_data_s5;

  always @(posedge clk) begin
    red_data_s5 <= result;
  end

  // valid and user beside the data
  reg red_valid_s1;
  reg red_valid_s2;
  reg red_valid_s3;
  reg red_valid_s4;
  reg red_valid_s5;
  reg [15:0] red_user_s1;
  reg [15:0] red_user_s2;
  reg [15:0] red_user_s3;
  reg [15:0] red_user_s4;
  reg [15:0] red_user_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_s0 <= 1'b0;
      red_valid_s1 <= 1'b0;
      red_valid_s2 <= 1'b0;
      red_valid_s3 <= 1'b0;
      red_valid_s4 <= 1'b0;
      red_valid_s5 <= 1'b0;
      red_user_s0  <= 16'd0;
      red_user_s1  <= 16'd0;
      red_user_s2  <= 16'd0;
      red_user_s3  <= 16'd0;
      red_user_s4  <= 16'd0;
      red_user_s5  <= 16'd0;
    end else begin
      red_valid_s0 <= mov_red_valid;
      red_valid_s1 <= red_valid_s0;
      red_valid_s2 <= red_valid_s1;
      red_valid_s3 <= red_valid_s2;
      red_valid_s4 <= red_valid_s3;
      red_valid_s5 <= red_valid_s4;
      red_user_s0  <= mov_red_user;
      red_user_s1  <= red_user_s0;
      red_user_s2  <= red_user_s1;
      red_user_s3  <= red_user_s2;
      red_user_s4  <= red_user_s3;
      red_user_s5  <= red_user_s4;
    end
  end

  assign red_out_valid = red_valid_s5;
  assign red_out_data  = red_data_s5;
  assign red_out_user  = red_user_s5;

endmodule
