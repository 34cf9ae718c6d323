// Pipelined 64 x 64 multiplier

module mdo_int_mul (
    clk,
    mul_a_s1,
    mul_b_s1,
    mul_split_s1,
    mul_product_s4
);

  localparam W = 64;
  localparam PRODUCT_W = 2 * W;
  localparam DIGIT_W = 16;
  localparam DIGITS = W / DIGIT_W;
  localparam PARTIALS = DIGITS * DIGITS;

  input wire clk;
  input wire [W-1:0] mul_a_s1;
  input wire [W-1:0] mul_b_s1;
  input wire mul_split_s1;
  output reg [PRODUCT_W-1:0] mul_product_s4;

  genvar i;
  genvar j;

  // stage 2: 16 x 16 digit products
  // In split mode the low and high halves are two separate 32-bit operands,
  // so the products that cross halves are dropped.
  reg [PARTIALS*2*DIGIT_W-1:0] mul_partial_s2;
  reg mul_split_s2;

  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_row
      for (j = 0; j < DIGITS; j = j + 1) begin : g_column
        always @(posedge clk) begin
          mul_partial_s2[(i*DIGITS+j)*2*DIGIT_W+:2*DIGIT_W] <= mul_a_s1[i*DIGIT_W+:DIGIT_W] * mul_b_s1[j*DIGIT_W+:DIGIT_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    mul_split_s2 <= mul_split_s1;
  end

  // stage 3: place the digit products and compress them to two rows
  wire [PRODUCT_W-1:0] rows[0:PARTIALS-1];

  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_place_row
      for (j = 0; j < DIGITS; j = j + 1) begin : g_place_column
        wire dropped = mul_split_s2 & ((i < DIGITS / 2) != (j < DIGITS / 2));
        wire [PRODUCT_W-1:0] placed = {
          {(PRODUCT_W - 2 * DIGIT_W) {1'b0}}, mul_partial_s2[(i*DIGITS+j)*2*DIGIT_W+:2*DIGIT_W]
        };
        assign rows[i*DIGITS+j] = dropped ? {PRODUCT_W{1'b0}} : placed << ((i + j) * DIGIT_W);
      end
    end
  endgenerate

  // three-to-two carry-save adder
  function [2*PRODUCT_W-1:0] compress;
    input [PRODUCT_W-1:0] x;
    input [PRODUCT_W-1:0] y;
    input [PRODUCT_W-1:0] z;
    begin
      compress = {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
    end
  endfunction

  // six levels of carry-save adders, 16 rows to 2
  wire [PRODUCT_W-1:0] level1[0:10];
  wire [PRODUCT_W-1:0] level2[ 0:7];
  wire [PRODUCT_W-1:0] level3[ 0:5];
  wire [PRODUCT_W-1:0] level4[ 0:3];
  wire [PRODUCT_W-1:0] level5[ 0:2];
  wire [PRODUCT_W-1:0] level6[ 0:1];

  generate
    for (i = 0; i < 5; i = i + 1) begin : g_level1
      assign {level1[2*i+1], level1[2*i]} = compress(rows[3*i], rows[3*i+1], rows[3*i+2]);
    end
    for (i = 0; i < 3; i = i + 1) begin : g_level2
      assign {level2[2*i+1], level2[2*i]} = compress(level1[3*i], level1[3*i+1], level1[3*i+2]);
    end
    for (i = 0; i < 2; i = i + 1) begin : g_level3
      assign {level3[2*i+1], level3[2*i]} = compress(level2[3*i], level2[3*i+1], level2[3*i+2]);
    end
    for (i = 0; i < 2; i = i + 1) begin : g_level4
      assign {level4[2*i+1], level4[2*i]} = compress(level3[3*i], level3[3*i+1], level3[3*i+2]);
    end
  endgenerate

  assign level1[10] = rows[15];
  assign level2[6] = level1[9];
  assign level2[7] = level1[10];
  assign level3[4] = level2[6];
  assign level3[5] = level2[7];
  assign {level5[1], level5[0]} = compress(level4[0], level4[1], level4[2]);
  assign level5[2] = level4[3];
  assign {level6[1], level6[0]} = compress(level5[0], level5[1], level5[2]);

  reg [PRODUCT_W-1:0] mul_sum_s3;
  reg [PRODUCT_W-1:0] mul_carry_s3;

  always @(posedge clk) begin
    mul_sum_s3   <= level6[0];
    mul_carry_s3 <= level6[1];
  end

  // stage 4: carry-propagate add
  always @(posedge clk) begin
    mul_product_s4 <= mul_sum_s3 + mul_carry_s3;
  end

endmodule
