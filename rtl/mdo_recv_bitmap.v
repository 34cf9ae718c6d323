// Receive slot bitmap with first-set pick

module mdo_recv_bitmap #(
    parameter RESET_ONES = 0
) (
    clk,
    rst_n,
    map_set_valid,
    map_set_index,
    map_clear_valid,
    map_clear_index,
    map_pick_valid,
    map_pick_index,
    map_any
);

  `include "mdo_limits.vh"

  localparam GROUP_COUNT = 64;
  localparam GROUP_W = 6;
  localparam BIT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire map_set_valid;
  input wire [MDO_SLOT_W-1:0] map_set_index;
  input wire map_clear_valid;
  input wire [MDO_SLOT_W-1:0] map_clear_index;
  output reg map_pick_valid;
  output reg [MDO_SLOT_W-1:0] map_pick_index;
  output wire map_any;

  reg [MDO_SLOT_COUNT-1:0] bits_q;
  reg [GROUP_COUNT-1:0] group_any;
  reg [GROUP_W-1:0] group_pick;
  reg [GROUP_COUNT-1:0] group_word;
  reg [BIT_W-1:0] bit_pick;
  integer g;
  integer b;

  // update bits, a set wins over a clear of the same bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q <= RESET_ONES ? {MDO_SLOT_COUNT{1'b1}} : {MDO_SLOT_COUNT{1'b0}};
    end else begin
      if (map_clear_valid) begin
        bits_q[map_clear_index] <= 1'b0;
      end
      if (map_set_valid) begin
        bits_q[map_set_index] <= 1'b1;
      end
    end
  end

  // summarize groups of 64
  always @(*) begin
    for (g = 0; g < GROUP_COUNT; g = g + 1) begin
      group_any[g] = |bits_q[g*GROUP_COUNT+:GROUP_COUNT];
    end
  end

  // pick the lowest group, then the lowest bit in it
  always @(*) begin
    group_pick = {GROUP_W{1'b0}};
    for (g = GROUP_COUNT - 1; g >= 0; g = g - 1) begin
      if (group_any[g]) begin
        group_pick = g[GROUP_W-1:0];
      end
    end
    group_word = bits_q[group_pick*GROUP_COUNT+:GROUP_COUNT];
    bit_pick   = {BIT_W{1'b0}};
    for (b = GROUP_COUNT - 1; b >= 0; b = b - 1) begin
      if (group_word[b]) begin
        bit_pick = b[BIT_W-1:0];
      end
    end
  end

  assign map_any = |group_any;

  // register the pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_pick_valid <= 1'b0;
      map_pick_index <= {MDO_SLOT_W{1'b0}};
    end else begin
      map_pick_valid <= |group_any;
      map_pick_index <= {group_pick, bit_pick};
    end
  end

endmodule
