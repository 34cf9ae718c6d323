// Reduce-on-receive datapath, placeholder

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

  // Not built yet: every output is tied off and no request is accepted.
  assign red_out_valid = 0;
  assign red_out_data = 0;
  assign red_out_user = 0;

endmodule
