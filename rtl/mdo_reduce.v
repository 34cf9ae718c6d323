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

  localparam LANES_A = MDO_BEAT_W / 32;
  localparam LANES_H = MDO_BEAT_W / 64;
  localparam CONTROL_W = MDO_FMT_W + MDO_ROP_W + 1;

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

  // stage 0: register the operands, which arrive late from the reorder buffer
  reg red_valid_s0;
  reg [15:0] red_user_s0;
  reg [MDO_BEAT_W-1:0] red_a_s0;
  reg [MDO_BEAT_W-1:0] red_b_s0;

  always @(posedge clk) begin
    red_a_s0 <= mov_red_data_a;
    red_b_s0 <= mov_red_data_b;
  end

  // Every lane keeps its own copy of the format, operator and saturation
  // pipeline, because one shared register would drive several thousand
  // decode inputs across the beat.
  reg [MDO_BEAT_W-1:0] red_data_s7;

  generate
    if (VARIANT == MDO_VARIANT_A) begin : g_lanes_a
      wire [MDO_BEAT_W-1:0] result;
      reg  [MDO_BEAT_W-1:0] red_data_s6;

      for (i = 0; i < LANES_A; i = i + 1) begin : g_lane
        reg [CONTROL_W-1:0] red_control_s0;
        reg [CONTROL_W-1:0] red_control_s1;
        reg [CONTROL_W-1:0] red_control_s2;
        reg [CONTROL_W-1:0] red_control_s3;
        reg [CONTROL_W-1:0] red_control_s4;
        reg [CONTROL_W-1:0] red_control_s5;

        always @(posedge clk) begin
          red_control_s0 <= {mov_red_saturate, mov_red_operator, mov_red_format};
          red_control_s1 <= red_control_s0;
          red_control_s2 <= red_control_s1;
          red_control_s3 <= red_control_s2;
          red_control_s4 <= red_control_s3;
          red_control_s5 <= red_control_s4;
        end

        mdo_reduce_lane_a u_lane (
            .clk(clk),
            .lane_a(red_a_s0[i*32+:32]),
            .lane_b(red_b_s0[i*32+:32]),
            .lane_format(red_control_s0[MDO_FMT_W-1:0]),
            .lane_operator(red_control_s0[MDO_FMT_W+:MDO_ROP_W]),
            .lane_format_s5(red_control_s5[MDO_FMT_W-1:0]),
            .lane_operator_s5(red_control_s5[MDO_FMT_W+:MDO_ROP_W]),
            .lane_saturate_s5(red_control_s5[CONTROL_W-1]),
            .lane_result(result[i*32+:32])
        );
      end

      // The COE-A lanes finish a stage early and wait one cycle, so both
      // variants have the same latency.
      always @(posedge clk) begin
        red_data_s6 <= result;
        red_data_s7 <= red_data_s6;
      end
    end else begin : g_lanes_h
      wire [MDO_BEAT_W-1:0] result;
      wire unused_saturate = mov_red_saturate;

      for (i = 0; i < LANES_H; i = i + 1) begin : g_lane
        reg [CONTROL_W-2:0] red_control_s0;
        reg [CONTROL_W-2:0] red_control_s1;
        reg [CONTROL_W-2:0] red_control_s2;
        reg [CONTROL_W-2:0] red_control_s3;
        reg [CONTROL_W-2:0] red_control_s4;
        reg [CONTROL_W-2:0] red_control_s5;
        reg [CONTROL_W-2:0] red_control_s6;

        always @(posedge clk) begin
          red_control_s0 <= {mov_red_operator, mov_red_format};
          red_control_s1 <= red_control_s0;
          red_control_s2 <= red_control_s1;
          red_control_s3 <= red_control_s2;
          red_control_s4 <= red_control_s3;
          red_control_s5 <= red_control_s4;
          red_control_s6 <= red_control_s5;
        end

        mdo_reduce_lane_h u_lane (
            .clk(clk),
            .lane_a(red_a_s0[i*64+:64]),
            .lane_b(red_b_s0[i*64+:64]),
            .lane_format(red_control_s0[MDO_FMT_W-1:0]),
            .lane_operator(red_control_s0[MDO_FMT_W+:MDO_ROP_W]),
            .lane_format_s4(red_control_s4[MDO_FMT_W-1:0]),
            .lane_operator_s4(red_control_s4[MDO_FMT_W+:MDO_ROP_W]),
            .lane_format_s6(red_control_s6[MDO_FMT_W-1:0]),
            .lane_operator_s6(red_control_s6[MDO_FMT_W+:MDO_ROP_W]),
            .lane_result(result[i*64+:64])
        );
      end

      always @(posedge clk) begin
        red_data_s7 <= result;
      end
    end
  endgenerate

  // valid and user beside the data
  reg red_valid_s1;
  reg red_valid_s2;
  reg red_valid_s3;
  reg red_valid_s4;
  reg red_valid_s5;
  reg red_valid_s6;
  reg red_valid_s7;
  reg [15:0] red_user_s1;
  reg [15:0] red_user_s2;
  reg [15:0] red_user_s3;
  reg [15:0] red_user_s4;
  reg [15:0] red_user_s5;
  reg [15:0] red_user_s6;
  reg [15:0] red_user_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_s0 <= 1'b0;
      red_valid_s1 <= 1'b0;
      red_valid_s2 <= 1'b0;
      red_valid_s3 <= 1'b0;
      red_valid_s4 <= 1'b0;
      red_valid_s5 <= 1'b0;
      red_valid_s6 <= 1'b0;
      red_valid_s7 <= 1'b0;
      red_user_s0  <= 16'd0;
      red_user_s1  <= 16'd0;
      red_user_s2  <= 16'd0;
      red_user_s3  <= 16'd0;
      red_user_s4  <= 16'd0;
      red_user_s5  <= 16'd0;
      red_user_s6  <= 16'd0;
      red_user_s7  <= 16'd0;
    end else begin
      red_valid_s0 <= mov_red_valid;
      red_valid_s1 <= red_valid_s0;
      red_valid_s2 <= red_valid_s1;
      red_valid_s3 <= red_valid_s2;
      red_valid_s4 <= red_valid_s3;
      red_valid_s5 <= red_valid_s4;
      red_valid_s6 <= red_valid_s5;
      red_valid_s7 <= red_valid_s6;
      red_user_s0  <= mov_red_user;
      red_user_s1  <= red_user_s0;
      red_user_s2  <= red_user_s1;
      red_user_s3  <= red_user_s2;
      red_user_s4  <= red_user_s3;
      red_user_s5  <= red_user_s4;
      red_user_s6  <= red_user_s5;
      red_user_s7  <= red_user_s6;
    end
  end

  assign red_out_valid = red_valid_s7;
  assign red_out_data  = red_data_s7;
  assign red_out_user  = red_user_s7;

endmodule
