// Reduce datapath cover points

module reduce_cover #(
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
    red_out_valid,
    red_out_data
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_reduce.vh"

  localparam int BYTES = MDO_BEAT_W / 8;
  localparam int WORDS = MDO_BEAT_W / 32;
  localparam int DOUBLES = MDO_BEAT_W / 64;

  input logic clk;
  input logic rst_n;
  input logic mov_red_valid;
  input logic [MDO_FMT_W-1:0] mov_red_format;
  input logic [MDO_ROP_W-1:0] mov_red_operator;
  input logic mov_red_saturate;
  input logic [MDO_BEAT_W-1:0] mov_red_data_a;
  input logic [MDO_BEAT_W-1:0] mov_red_data_b;
  input logic red_out_valid;
  input logic [MDO_BEAT_W-1:0] red_out_data;

  // FP8 classes
  function automatic logic e4m3_nan(input logic [7:0] value);
    return value[6:0] == 7'h7F;
  endfunction

  function automatic logic e4m3_subnormal(input logic [7:0] value);
    return value[6:3] == 4'd0 && value[2:0] != 3'd0;
  endfunction

  // Magnitudes of 256 and up, whose same-signed sums always round past 448
  function automatic logic e4m3_large(input logic [7:0] value);
    return value[6:3] == 4'hF && value[2:0] != 3'h7;
  endfunction

  function automatic logic e5m2_nan(input logic [7:0] value);
    return value[6:2] == 5'h1F && value[1:0] != 2'd0;
  endfunction

  function automatic logic e5m2_infinity(input logic [7:0] value);
    return value[6:0] == 7'h7C;
  endfunction

  function automatic logic e5m2_subnormal(input logic [7:0] value);
    return value[6:2] == 5'd0 && value[1:0] != 2'd0;
  endfunction

  // Magnitudes of 32,768 and up, whose same-signed sums always round past 57,344
  function automatic logic e5m2_large(input logic [7:0] value);
    return value[6:2] == 5'h1E;
  endfunction

  // Classify the input bytes
  logic [BYTES-1:0] e4m3_nan_in;
  logic [BYTES-1:0] e4m3_subnormal_in;
  logic [BYTES-1:0] e4m3_overflow_in;
  logic [BYTES-1:0] e5m2_nan_in;
  logic [BYTES-1:0] e5m2_infinity_in;
  logic [BYTES-1:0] e5m2_subnormal_in;
  logic [BYTES-1:0] e5m2_overflow_in;

  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      logic [7:0] a;
      logic [7:0] b;
      a = mov_red_data_a[8*i+:8];
      b = mov_red_data_b[8*i+:8];
      e4m3_nan_in[i] = e4m3_nan(a) || e4m3_nan(b);
      e4m3_subnormal_in[i] = e4m3_subnormal(a) || e4m3_subnormal(b);
      e4m3_overflow_in[i] = e4m3_large(a) && e4m3_large(b) && a[7] == b[7];
      e5m2_nan_in[i] = e5m2_nan(a) || e5m2_nan(b);
      e5m2_infinity_in[i] = e5m2_infinity(a) || e5m2_infinity(b);
      e5m2_subnormal_in[i] = e5m2_subnormal(a) || e5m2_subnormal(b);
      e5m2_overflow_in[i] = e5m2_large(a) && e5m2_large(b) && a[7] == b[7];
    end
  end

  // Classify the wider lanes
  logic fp32_nan_in;
  logic fp32_subnormal_in;
  logic fp64_nan_in;
  logic fp64_subnormal_in;

  always_comb begin
    fp32_nan_in = 1'b0;
    fp32_subnormal_in = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      logic [31:0] a;
      a = mov_red_data_a[32*i+:32];
      fp32_nan_in |= a[30:23] == 8'hFF && a[22:0] != '0;
      fp32_subnormal_in |= a[30:23] == 8'h00 && a[22:0] != '0;
    end
    fp64_nan_in = 1'b0;
    fp64_subnormal_in = 1'b0;
    for (int i = 0; i < DOUBLES; i++) begin
      logic [63:0] a;
      a = mov_red_data_a[64*i+:64];
      fp64_nan_in |= a[62:52] == 11'h7FF && a[51:0] != '0;
      fp64_subnormal_in |= a[62:52] == 11'h000 && a[51:0] != '0;
    end
  end

  wire beat_e4m3 = mov_red_valid && mov_red_format == MDO_FMT_E4M3;
  wire beat_e5m2 = mov_red_valid && mov_red_format == MDO_FMT_E5M2;
  wire beat_sum = mov_red_operator == MDO_ROP_SUM;

  // Carry the overflowing positions to the output
  logic [MDO_RED_LATENCY-1:0] e4m3_hist;
  logic [MDO_RED_LATENCY-1:0] e5m2_hist;
  logic [MDO_RED_LATENCY-1:0] saturate_hist;
  logic [MDO_RED_LATENCY-1:0][BYTES-1:0] overflow_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4m3_hist <= '0;
      e5m2_hist <= '0;
      saturate_hist <= '0;
      overflow_hist <= '0;
    end else begin
      e4m3_hist <= {e4m3_hist[MDO_RED_LATENCY-2:0], beat_e4m3};
      e5m2_hist <= {e5m2_hist[MDO_RED_LATENCY-2:0], beat_e5m2};
      saturate_hist <= {saturate_hist[MDO_RED_LATENCY-2:0], mov_red_saturate};
      overflow_hist <= {
        overflow_hist[MDO_RED_LATENCY-2:0],
        beat_sum ? (beat_e4m3 ? e4m3_overflow_in : beat_e5m2 ? e5m2_overflow_in : '0) : '0
      };
    end
  end

  // Classify the output bytes at the overflowing positions
  logic e4m3_overflow_nan;
  logic e4m3_overflow_largest;
  logic e5m2_overflow_infinity;
  logic e5m2_overflow_largest;
  logic e4m3_subnormal_out;
  logic e5m2_subnormal_out;
  wire [BYTES-1:0] overflow_out = overflow_hist[MDO_RED_LATENCY-1];

  always_comb begin
    e4m3_overflow_nan = 1'b0;
    e4m3_overflow_largest = 1'b0;
    e5m2_overflow_infinity = 1'b0;
    e5m2_overflow_largest = 1'b0;
    e4m3_subnormal_out = 1'b0;
    e5m2_subnormal_out = 1'b0;
    for (int i = 0; i < BYTES; i++) begin
      logic [7:0] result;
      result = red_out_data[8*i+:8];
      e4m3_overflow_nan |= overflow_out[i] && result[6:0] == 7'h7F;
      e4m3_overflow_largest |= overflow_out[i] && result[6:0] == 7'h7E;
      e5m2_overflow_infinity |= overflow_out[i] && result[6:0] == 7'h7C;
      e5m2_overflow_largest |= overflow_out[i] && result[6:0] == 7'h7B;
      e4m3_subnormal_out |= e4m3_subnormal(result);
      e5m2_subnormal_out |= e5m2_subnormal(result);
    end
  end

  wire out_e4m3 = red_out_valid && e4m3_hist[MDO_RED_LATENCY-1];
  wire out_e5m2 = red_out_valid && e5m2_hist[MDO_RED_LATENCY-1];
  wire out_saturate = saturate_hist[MDO_RED_LATENCY-1];

  generate
    if (VARIANT == MDO_VARIANT_A) begin : g_fp8
      // FP8 inputs
      c_e4m3_nan_in :
      cover property (@(posedge clk) disable iff (!rst_n) beat_e4m3 && e4m3_nan_in != '0);
      c_e4m3_subnormal_in :
      cover property (@(posedge clk) disable iff (!rst_n) beat_e4m3 && e4m3_subnormal_in != '0);
      c_e5m2_nan_in :
      cover property (@(posedge clk) disable iff (!rst_n) beat_e5m2 && e5m2_nan_in != '0);
      c_e5m2_infinity_in :
      cover property (@(posedge clk) disable iff (!rst_n) beat_e5m2 && e5m2_infinity_in != '0);
      c_e5m2_subnormal_in :
      cover property (@(posedge clk) disable iff (!rst_n) beat_e5m2 && e5m2_subnormal_in != '0);

      // FP8 overflow of SUM
      c_e4m3_overflow_to_nan :
      cover property (@(posedge clk) disable iff (!rst_n) out_e4m3 && !out_saturate && e4m3_overflow_nan);
      c_e4m3_overflow_saturated :
      cover property (@(posedge clk) disable iff (!rst_n) out_e4m3 && out_saturate && e4m3_overflow_largest);
      c_e5m2_overflow_to_infinity :
      cover property (@(posedge clk) disable iff (!rst_n) out_e5m2 && !out_saturate && e5m2_overflow_infinity);
      c_e5m2_overflow_saturated :
      cover property (@(posedge clk) disable iff (!rst_n) out_e5m2 && out_saturate && e5m2_overflow_largest);

      // FP8 subnormal results
      c_e4m3_subnormal_out :
      cover property (@(posedge clk) disable iff (!rst_n) out_e4m3 && e4m3_subnormal_out);
      c_e5m2_subnormal_out :
      cover property (@(posedge clk) disable iff (!rst_n) out_e5m2 && e5m2_subnormal_out);
    end else begin : g_fp64
      // FP64 inputs
      c_fp64_nan_in :
      cover property (@(posedge clk) disable iff (!rst_n)
          mov_red_valid && mov_red_format == MDO_FMT_FP64 && fp64_nan_in);
      c_fp64_subnormal_in :
      cover property (@(posedge clk) disable iff (!rst_n)
          mov_red_valid && mov_red_format == MDO_FMT_FP64 && fp64_subnormal_in);
      c_product :
      cover property (@(posedge clk) disable iff (!rst_n) mov_red_valid && mov_red_operator == MDO_ROP_PROD);
      c_bitwise :
      cover property (@(posedge clk) disable iff (!rst_n) mov_red_valid && mov_red_operator >= MDO_ROP_AND);
    end
  endgenerate

  // FP32 inputs, both variants
  c_fp32_nan_in :
  cover property (@(posedge clk) disable iff (!rst_n) mov_red_valid && mov_red_format == MDO_FMT_FP32 && fp32_nan_in);
  c_fp32_subnormal_in :
  cover property (@(posedge clk) disable iff (!rst_n)
      mov_red_valid && mov_red_format == MDO_FMT_FP32 && fp32_subnormal_in);

endmodule

bind mdo_reduce reduce_cover #(
    .VARIANT(VARIANT)
) u_reduce_cover (
    .clk(clk),
    .rst_n(rst_n),
    .mov_red_valid(mov_red_valid),
    .mov_red_format(mov_red_format),
    .mov_red_operator(mov_red_operator),
    .mov_red_saturate(mov_red_saturate),
    .mov_red_data_a(mov_red_data_a),
    .mov_red_data_b(mov_red_data_b),
    .red_out_valid(red_out_valid),
    .red_out_data(red_out_data)
);
