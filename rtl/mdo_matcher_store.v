// Tag matcher ordered store

module mdo_matcher_store (
    clk,
    rst_n,
    sto_find_valid_s4,
    sto_find_by_slot_s4,
    sto_find_slot_s4,
    sto_find_comm_s4,
    sto_find_rank_s4,
    sto_find_tag_s4,
    sto_found_s7,
    sto_found_slot_s7,
    sto_found_seq_s7,
    sto_full_s7,
    sto_append_s7,
    sto_append_slot_s7,
    sto_append_comm_s7,
    sto_append_rank_s7,
    sto_append_tag_s7,
    sto_append_any_source_s7,
    sto_append_any_tag_s7,
    sto_append_seq_s7,
    sto_remove_s7
);

  `include "mdo_limits.vh"

  parameter SEQ_W = MDO_SEQ_W;

  localparam ENTRY_COUNT = 512;

  // entry payload {slot, comm, rank, tag, any_source, any_tag, seq}
  localparam PAYLOAD_W = MDO_SLOT_W + MDO_COMM_W + MDO_RANK_W + MDO_TAG_W + 2 + SEQ_W;
  localparam ANY_TAG_BIT = SEQ_W;
  localparam ANY_SOURCE_BIT = SEQ_W + 1;
  localparam TAG_LSB = SEQ_W + 2;
  localparam RANK_LSB = TAG_LSB + MDO_TAG_W;
  localparam COMM_LSB = RANK_LSB + MDO_RANK_W;
  localparam SLOT_LSB = COMM_LSB + MDO_COMM_W;

  // fields read out of the first hit {slot, seq}
  localparam PICK_W = MDO_SLOT_W + SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire sto_find_valid_s4;
  input wire sto_find_by_slot_s4;
  input wire [MDO_SLOT_W-1:0] sto_find_slot_s4;
  input wire [MDO_COMM_W-1:0] sto_find_comm_s4;
  input wire [MDO_RANK_W-1:0] sto_find_rank_s4;
  input wire [MDO_TAG_W-1:0] sto_find_tag_s4;
  output reg sto_found_s7;
  output reg [MDO_SLOT_W-1:0] sto_found_slot_s7;
  output reg [SEQ_W-1:0] sto_found_seq_s7;
  output wire sto_full_s7;
  input wire sto_append_s7;
  input wire [MDO_SLOT_W-1:0] sto_append_slot_s7;
  input wire [MDO_COMM_W-1:0] sto_append_comm_s7;
  input wire [MDO_RANK_W-1:0] sto_append_rank_s7;
  input wire [MDO_TAG_W-1:0] sto_append_tag_s7;
  input wire sto_append_any_source_s7;
  input wire sto_append_any_tag_s7;
  input wire [SEQ_W-1:0] sto_append_seq_s7;
  input wire sto_remove_s7;

  // Entry state, with one position above the top that reads as empty, so
  // a removal shifts an empty entry into the last position. Slice i of
  // sto_upper is the payload of entry i + 1.
  wire [ENTRY_COUNT:0] sto_valid;
  wire [ENTRY_COUNT*PAYLOAD_W-1:0] sto_upper;

  assign sto_valid[ENTRY_COUNT] = 1'b0;
  assign sto_upper[(ENTRY_COUNT-1)*PAYLOAD_W+:PAYLOAD_W] = {PAYLOAD_W{1'b0}};
  assign sto_full_s7 = sto_valid[ENTRY_COUNT-1];

  wire [PAYLOAD_W-1:0] sto_append_payload_s7 = {
    sto_append_slot_s7,
    sto_append_comm_s7,
    sto_append_rank_s7,
    sto_append_tag_s7,
    sto_append_any_source_s7,
    sto_append_any_tag_s7,
    sto_append_seq_s7
  };

  // pipeline valid bits
  reg sto_find_valid_s5;
  reg sto_find_valid_s6;
  reg sto_remove_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sto_find_valid_s5 <= 1'b0;
      sto_find_valid_s6 <= 1'b0;
      sto_remove_s8 <= 1'b0;
    end else begin
      sto_find_valid_s5 <= sto_find_valid_s4;
      sto_find_valid_s6 <= sto_find_valid_s5;
      sto_remove_s8 <= sto_remove_s7;
    end
  end

  // The shift mask is loaded in stage 5 and held until the next lookup
  // loads it, so the removal in stage 8 still finds it.
  reg [ENTRY_COUNT-1:0] sto_hit_s5;
  reg [ENTRY_COUNT-1:0] sto_mask_q;
  wire [ENTRY_COUNT:0] sto_hit_s4;
  wire [ENTRY_COUNT*PICK_W-1:0] sto_pick_s6;
  wire [ENTRY_COUNT-1:0] sto_first_s6 = sto_mask_q & ~{sto_mask_q[ENTRY_COUNT-2:0], 1'b0};

  genvar ge;
  generate
    for (ge = 0; ge < ENTRY_COUNT; ge = ge + 1) begin : g_entry
      reg valid_q;
      reg [PAYLOAD_W-1:0] payload_q;
      wire below_valid;
      wire shift_here = sto_remove_s8 & sto_mask_q[ge];
      wire append_here = sto_append_s7 & ~valid_q & below_valid;
      wire [MDO_SLOT_W-1:0] entry_slot = payload_q[SLOT_LSB+:MDO_SLOT_W];
      wire [MDO_COMM_W-1:0] entry_comm = payload_q[COMM_LSB+:MDO_COMM_W];
      wire [MDO_RANK_W-1:0] entry_rank = payload_q[RANK_LSB+:MDO_RANK_W];
      wire [MDO_TAG_W-1:0] entry_tag = payload_q[TAG_LSB+:MDO_TAG_W];
      wire rank_ok = payload_q[ANY_SOURCE_BIT] | (entry_rank == sto_find_rank_s4);
      wire tag_ok = payload_q[ANY_TAG_BIT] | (entry_tag == sto_find_tag_s4);
      wire envelope_hit = (entry_comm == sto_find_comm_s4) & rank_ok & tag_ok;
      wire slot_hit = (entry_slot == sto_find_slot_s4);

      // the tail is the lowest empty position
      if (ge == 0) begin : g_bottom
        assign below_valid = 1'b1;
      end else begin : g_above
        assign below_valid = sto_valid[ge-1];
        assign sto_upper[(ge-1)*PAYLOAD_W+:PAYLOAD_W] = payload_q;
      end

      // compare with the lookup
      assign sto_hit_s4[ge] = valid_q & (sto_find_by_slot_s4 ? slot_hit : envelope_hit);

      // select the first hit
      assign sto_pick_s6[ge*PICK_W+:PICK_W] = {PICK_W{sto_first_s6[ge]}} & {entry_slot, payload_q[SEQ_W-1:0]};

      // shift down on removal, append at the tail
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (shift_here) begin
          valid_q <= sto_valid[ge+1];
        end else if (append_here) begin
          valid_q <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (shift_here) begin
          payload_q <= sto_upper[ge*PAYLOAD_W+:PAYLOAD_W];
        end else if (append_here) begin
          payload_q <= sto_append_payload_s7;
        end
      end

      assign sto_valid[ge] = valid_q;
    end
  endgenerate

  assign sto_hit_s4[ENTRY_COUNT] = 1'b0;

  // A removal still pending in this cycle moves every entry from its
  // position up by one, so shift the new hit bits the same way.
  wire [ENTRY_COUNT-1:0] sto_shift_mask = sto_mask_q & {ENTRY_COUNT{sto_remove_s8}};
  wire [ENTRY_COUNT-1:0] sto_hit_next_s4 = (sto_hit_s4[ENTRY_COUNT:1] & sto_shift_mask)
      | (sto_hit_s4[ENTRY_COUNT-1:0] & ~sto_shift_mask);

  always @(posedge clk) begin
    if (sto_find_valid_s4) begin
      sto_hit_s5 <= sto_hit_next_s4;
    end
  end

  // mark the first hit and every position above it
  reg [ENTRY_COUNT-1:0] sto_prefix_s5;
  integer span;

  always @(*) begin
    sto_prefix_s5 = sto_hit_s5;
    for (span = 1; span < ENTRY_COUNT; span = span * 2) begin
      sto_prefix_s5 = sto_prefix_s5 | (sto_prefix_s5 << span);
    end
  end

  always @(posedge clk) begin
    if (sto_find_valid_s5) begin
      sto_mask_q <= sto_prefix_s5;
    end
  end

  // gather the selected fields, one OR tree per bit
  wire [PICK_W-1:0] sto_pick_or_s6;

  genvar gb;
  generate
    for (gb = 0; gb < PICK_W; gb = gb + 1) begin : g_pick
      wire [ENTRY_COUNT-1:0] column;
      genvar gr;
      for (gr = 0; gr < ENTRY_COUNT; gr = gr + 1) begin : g_row
        assign column[gr] = sto_pick_s6[gr*PICK_W+gb];
      end
      assign sto_pick_or_s6[gb] = |column;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sto_found_s7 <= 1'b0;
    end else if (sto_find_valid_s6) begin
      sto_found_s7 <= sto_mask_q[ENTRY_COUNT-1];
    end
  end

  always @(posedge clk) begin
    if (sto_find_valid_s6) begin
      sto_found_slot_s7 <= sto_pick_or_s6[PICK_W-1-:MDO_SLOT_W];
      sto_found_seq_s7  <= sto_pick_or_s6[SEQ_W-1:0];
    end
  end

endmodule
