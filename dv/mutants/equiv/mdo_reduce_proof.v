// Reduce datapath of both variants with the user field masked

module mdo_reduce_proof (
    clk,
    rst_n,
    mov_red_valid,
    mov_red_format,
    mov_red_operator,
    mov_red_saturate,
    mov_red_data_a,
    mov_red_data_b,
    mov_red_user,
    red_a_out_valid,
    red_a_out_data,
    red_a_out_user,
    red_h_out_valid,
    red_h_out_data,
    red_h_out_user
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  input wire clk;
  input wire rst_n;
  input wire mov_red_valid;
  input wire [MDO_FMT_W-1:0] mov_red_format;
  input wire [MDO_ROP_W-1:0] mov_red_operator;
  input wire mov_red_saturate;
  input wire [MDO_BEAT_W-1:0] mov_red_data_a;
  input wire [MDO_BEAT_W-1:0] mov_red_data_b;
  input wire [15:0] mov_red_user;
  output wire red_a_out_valid;
  output wire [MDO_BEAT_W-1:0] red_a_out_data;
  output wire [15:0] red_a_out_user;
  output wire red_h_out_valid;
  output wire [MDO_BEAT_W-1:0] red_h_out_data;
  output wire [15:0] red_h_out_user;

  wire [15:0] red_a_out_user_raw;
  wire [15:0] red_h_out_user_raw;

  mdo_reduce #(
      .VARIANT(MDO_VARIANT_A)
  ) u_reduce_a (
      .clk(clk),
      .rst_n(rst_n),
      .mov_red_valid(mov_red_valid),
      .mov_red_format(mov_red_format),
      .mov_red_operator(mov_red_operator),
      .mov_red_saturate(mov_red_saturate),
      .mov_red_data_a(mov_red_data_a),
      .mov_red_data_b(mov_red_data_b),
      .mov_red_user(mov_red_user),
      .red_out_valid(red_a_out_valid),
      .red_out_data(red_a_out_data),
      .red_out_user(red_a_out_user_raw)
  );

  mdo_reduce #(
      .VARIANT(MDO_VARIANT_H)
  ) u_reduce_h (
      .clk(clk),
      .rst_n(rst_n),
      .mov_red_valid(mov_red_valid),
      .mov_red_format(mov_red_format),
      .mov_red_operator(mov_red_operator),
      .mov_red_saturate(mov_red_saturate),
      .mov_red_data_a(mov_red_data_a),
      .mov_red_data_b(mov_red_data_b),
      .mov_red_user(mov_red_user),
      .red_out_valid(red_h_out_valid),
      .red_out_data(red_h_out_data),
      .red_out_user(red_h_out_user_raw)
  );

  // compare the user field only with its valid
  assign red_a_out_user = red_a_out_valid ? red_a_out_user_raw : 16'd0;
  assign red_h_out_user = red_h_out_valid ? red_h_out_user_raw : 16'd0;

endmodule
