// Reduce datapath checker

module reduce_checker #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    mov_red_valid,
    mov_red_format,
    mov_red_operator,
    mov_red_user,
    red_out_valid,
    red_out_data,
    red_out_user
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_reduce.vh"

  input logic clk;
  input logic rst_n;
  input logic mov_red_valid;
  input logic [MDO_FMT_W-1:0] mov_red_format;
  input logic [MDO_ROP_W-1:0] mov_red_operator;
  input logic [15:0] mov_red_user;
  input logic red_out_valid;
  input logic [MDO_BEAT_W-1:0] red_out_data;
  input logic [15:0] red_out_user;

  // legal pairs of each variant
  wire op_arithmetic = (mov_red_operator == MDO_ROP_SUM) || (mov_red_operator == MDO_ROP_MIN) ||
      (mov_red_operator == MDO_ROP_MAX);
  wire op_bitwise = (mov_red_operator == MDO_ROP_AND) || (mov_red_operator == MDO_ROP_OR) ||
      (mov_red_operator == MDO_ROP_XOR);
  wire legal_a = op_arithmetic && (mov_red_format <= MDO_FMT_INT32);
  wire float_h = (mov_red_format == MDO_FMT_FP64) || (mov_red_format == MDO_FMT_FP32);
  wire int_h = (mov_red_format == MDO_FMT_INT64) || (mov_red_format == MDO_FMT_INT32);
  wire arithmetic_h = op_arithmetic || (mov_red_operator == MDO_ROP_PROD);
  wire legal_h = (float_h && arithmetic_h) || (int_h && (arithmetic_h || op_bitwise));
  wire built = (VARIANT == MDO_VARIANT_A) ? legal_a : legal_h;

  // shadow of the pipeline
  logic [MDO_RED_LATENCY-1:0] valid_hist;
  logic [MDO_RED_LATENCY-1:0] zero_hist;
  logic [MDO_RED_LATENCY-1:0][MDO_FMT_W-1:0] format_hist;
  logic [MDO_RED_LATENCY-1:0][15:0] user_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_hist  <= '0;
      zero_hist   <= '0;
      format_hist <= '0;
      user_hist   <= '0;
    end else begin
      valid_hist  <= {valid_hist[MDO_RED_LATENCY-2:0], mov_red_valid};
      zero_hist   <= {zero_hist[MDO_RED_LATENCY-2:0], mov_red_valid && !built};
      format_hist <= {format_hist[MDO_RED_LATENCY-2:0], mov_red_format};
      user_hist   <= {user_hist[MDO_RED_LATENCY-2:0], mov_red_user};
    end
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_out_valid == valid_hist[MDO_RED_LATENCY-1]);

  a_valid_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      mov_red_valid |-> ##MDO_RED_LATENCY red_out_valid);

  a_user_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_out_valid |-> red_out_user == user_hist[MDO_RED_LATENCY-1]);

  a_unbuilt_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      red_out_valid && zero_hist[MDO_RED_LATENCY-1] |-> red_out_data == '0);

  a_idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !red_out_valid);

  c_format_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      red_out_valid && valid_hist[MDO_RED_LATENCY-1] && $past(
      red_out_valid
  ) && format_hist[MDO_RED_LATENCY-1] != $past(
      format_hist[MDO_RED_LATENCY-1]
  ));

  c_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) red_out_valid [* MDO_RED_LATENCY * 2]);

endmodule

bind mdo_reduce reduce_checker #(
    .VARIANT(VARIANT)
) u_reduce_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mov_red_valid(mov_red_valid),
    .mov_red_format(mov_red_format),
    .mov_red_operator(mov_red_operator),
    .mov_red_user(mov_red_user),
    .red_out_valid(red_out_valid),
    .red_out_data(red_out_data),
    .red_out_user(red_out_user)
);
