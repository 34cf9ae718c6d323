// Hashed key index

module mdo_hash_index #(
    parameter KEY_W   = 40,
    parameter VALUE_W = 24,
    parameter TAG_W   = 8
) (
    clk,
    rst_n,
    hix_init_done,
    hix_req_valid,
    hix_req_ready,
    hix_req_op,
    hix_req_key,
    hix_req_value,
    hix_req_tag,
    hix_rsp_valid,
    hix_rsp_tag,
    hix_rsp_hit,
    hix_rsp_full,
    hix_rsp_duplicate,
    hix_rsp_value
);

  `include "mdo_limits.vh"

  // operation codes
  localparam HIX_OP_LOOKUP = 2'd0;
  localparam HIX_OP_INSERT = 2'd1;
  localparam HIX_OP_DELETE = 2'd2;
  localparam HIX_OP_UPDATE = 2'd3;

  // geometry
  localparam SET_W = 10;
  localparam SET_COUNT = 1024;
  localparam WAY_COUNT = 4;
  localparam WAY_W = 2;
  localparam SLOT_COUNT = 2 * WAY_COUNT;
  localparam SLOT_W = 3;
  localparam STASH_COUNT = 8;
  localparam STASH_W = 3;
  localparam ENTRY_W = 1 + KEY_W + VALUE_W;
  localparam ENTRY_VALID = ENTRY_W - 1;

  // hash mixing, keys padded to whole nibbles
  localparam MIX_W = ((KEY_W + 3) / 4) * 4;
  localparam NIBBLE_COUNT = MIX_W / 4;
  localparam MIX0_ROT_A = 5 % MIX_W;
  localparam MIX0_ROT_B = 17 % MIX_W;
  localparam MIX1_ROT_A = 11 % MIX_W;
  localparam MIX1_ROT_B = 29 % MIX_W;
  localparam FOLD0_STEP = 3;
  localparam FOLD1_STEP = 7;

  input wire clk;
  input wire rst_n;
  output wire hix_init_done;
  input wire hix_req_valid;
  output wire hix_req_ready;
  input wire [1:0] hix_req_op;
  input wire [KEY_W-1:0] hix_req_key;
  input wire [VALUE_W-1:0] hix_req_value;
  input wire [TAG_W-1:0] hix_req_tag;
  output reg hix_rsp_valid;
  output reg [TAG_W-1:0] hix_rsp_tag;
  output reg hix_rsp_hit;
  output reg hix_rsp_full;
  output reg hix_rsp_duplicate;
  output reg [VALUE_W-1:0] hix_rsp_value;

  // 4-bit substitution box
  function [3:0] substitute;
    input [3:0] nibble;
    begin
      case (nibble)
        4'h0: substitute = 4'hC;
        4'h1: substitute = 4'h5;
        4'h2: substitute = 4'h6;
        4'h3: substitute = 4'hB;
        4'h4: substitute = 4'h9;
        4'h5: substitute = 4'h0;
        4'h6: substitute = 4'hA;
        4'h7: substitute = 4'hD;
        4'h8: substitute = 4'h3;
        4'h9: substitute = 4'hE;
        4'hA: substitute = 4'hF;
        4'hB: substitute = 4'h8;
        4'hC: substitute = 4'h4;
        4'hD: substitute = 4'h7;
        4'hE: substitute = 4'h1;
        default: substitute = 4'h2;
      endcase
    end
  endfunction

  function [MIX_W-1:0] rotate_left;
    input [MIX_W-1:0] data;
    input integer amount;
    begin
      rotate_left = (data << amount) | (data >> (MIX_W - amount));
    end
  endfunction

  // One round: substitute every nibble, then spread each bit to two others.
  function [MIX_W-1:0] mix_round;
    input [MIX_W-1:0] data;
    input integer rot_a;
    input integer rot_b;
    reg [MIX_W-1:0] substituted;
    integer nibble;
    begin
      for (nibble = 0; nibble < NIBBLE_COUNT; nibble = nibble + 1) begin
        substituted[4*nibble+:4] = substitute(data[4*nibble+:4]);
      end
      mix_round = substituted ^ rotate_left(substituted, rot_a) ^ rotate_left(substituted, rot_b);
    end
  endfunction

  // XOR-fold to a set number, chunk c rotated left by c * step
  function [SET_W-1:0] fold;
    input [MIX_W-1:0] data;
    input integer step;
    integer bit_index;
    integer position;
    integer column;
    begin
      fold = {SET_W{1'b0}};
      position = 0;
      column = 0;
      for (bit_index = 0; bit_index < MIX_W; bit_index = bit_index + 1) begin
        fold[position] = fold[position] ^ data[bit_index];
        position = (position == SET_W - 1) ? 0 : position + 1;
        column = column + 1;
        if (column == SET_W) begin
          column   = 0;
          position = position + step;
          if (position >= SET_W) begin
            position = position - SET_W;
          end
        end
      end
    end
  endfunction

  function [SLOT_W-1:0] encode8;
    input [7:0] onehot;
    integer index;
    begin
      encode8 = {SLOT_W{1'b0}};
      for (index = 0; index < 8; index = index + 1) begin
        if (onehot[index]) begin
          encode8 = encode8 | index[SLOT_W-1:0];
        end
      end
    end
  endfunction

  function [2:0] count4;
    input [3:0] bits;
    begin
      count4 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  function [WAY_W-1:0] first_free4;
    input [3:0] used;
    begin
      casez (used)
        4'b???0: first_free4 = 2'd0;
        4'b??01: first_free4 = 2'd1;
        4'b?011: first_free4 = 2'd2;
        default: first_free4 = 2'd3;
      endcase
    end
  endfunction

  function [STASH_W-1:0] first_free8;
    input [7:0] used;
    integer index;
    begin
      first_free8 = {STASH_W{1'b0}};
      for (index = STASH_COUNT - 1; index >= 0; index = index - 1) begin
        if (!used[index]) begin
          first_free8 = index[STASH_W-1:0];
        end
      end
    end
  endfunction

  function [STASH_W-1:0] first_set8;
    input [7:0] bits;
    begin
      first_set8 = first_free8(~bits);
    end
  endfunction

  // Clear the valid bits with a sweep of all sets after reset. Keeping
  // 8,192 valid bits in flops would cost their read multiplexers on every
  // way, while 1,024 cycles fit well inside the engine's start-up bound.
  reg hix_init_active;
  reg [SET_W-1:0] hix_init_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hix_init_active <= 1'b1;
      hix_init_index  <= {SET_W{1'b0}};
    end else if (hix_init_active) begin
      hix_init_index <= hix_init_index + 1'b1;
      if (hix_init_index == SET_COUNT[SET_W-1:0] - 1'b1) begin
        hix_init_active <= 1'b0;
      end
    end
  end

  assign hix_init_done = ~hix_init_active;

  // pipeline state
  reg hix_valid_s1;
  reg [1:0] hix_op_s1;
  reg [KEY_W-1:0] hix_key_s1;
  reg [VALUE_W-1:0] hix_value_s1;
  reg [TAG_W-1:0] hix_tag_s1;

  reg hix_valid_s2;
  reg [1:0] hix_op_s2;
  reg [KEY_W-1:0] hix_key_s2;
  reg [VALUE_W-1:0] hix_value_s2;
  reg [TAG_W-1:0] hix_tag_s2;
  reg [SET_W-1:0] hix_set0_s2;
  reg [SET_W-1:0] hix_set1_s2;

  reg hix_valid_s3;
  reg [1:0] hix_op_s3;
  reg [KEY_W-1:0] hix_key_s3;
  reg [VALUE_W-1:0] hix_value_s3;
  reg [TAG_W-1:0] hix_tag_s3;
  reg [SET_W-1:0] hix_set0_s3;
  reg [SET_W-1:0] hix_set1_s3;

  reg hix_valid_s4;
  reg [1:0] hix_op_s4;
  reg [KEY_W-1:0] hix_key_s4;
  reg [VALUE_W-1:0] hix_value_s4;
  reg [TAG_W-1:0] hix_tag_s4;
  reg [SET_W-1:0] hix_set0_s4;
  reg [SET_W-1:0] hix_set1_s4;
  reg [SLOT_COUNT-1:0] hix_way_valid_s4;
  reg [SLOT_COUNT-1:0] hix_way_hit_s4;
  reg [SLOT_COUNT*VALUE_W-1:0] hix_way_value_s4;
  reg [STASH_COUNT-1:0] hix_stash_hit_s4;
  reg [STASH_COUNT-1:0] hix_stash_home0_s4;
  reg [STASH_COUNT-1:0] hix_stash_home1_s4;

  reg hix_write_s5;
  reg [SLOT_W-1:0] hix_write_slot_s5;
  reg [SET_W-1:0] hix_write_set_s5;
  reg hix_write_live_s5;
  reg [KEY_W-1:0] hix_key_s5;
  reg [VALUE_W-1:0] hix_value_s5;

  // stash
  reg [STASH_COUNT-1:0] hix_stash_valid;
  reg [KEY_W-1:0] hix_stash_key[0:STASH_COUNT-1];
  reg [VALUE_W-1:0] hix_stash_value[0:STASH_COUNT-1];
  reg [SET_W-1:0] hix_stash_set0[0:STASH_COUNT-1];
  reg [SET_W-1:0] hix_stash_set1[0:STASH_COUNT-1];

  // Accept only when the new read cannot meet a write. A modifying
  // operation writes three cycles after its read, so it blocks the next
  // cycle and the cycle whose read would fall on its write. The one later
  // operation that still reads before that write is patched by forwarding
  // in the compare stage.
  wire hix_req_take;
  wire hix_block_s1 = hix_valid_s1 & (hix_op_s1 != HIX_OP_LOOKUP);
  wire hix_block_s3 = hix_valid_s3 & (hix_op_s3 != HIX_OP_LOOKUP);

  assign hix_req_ready = hix_init_done & ~hix_block_s1 & ~hix_block_s3;
  assign hix_req_take  = hix_req_valid & hix_req_ready;

  // Hash with two substitution rounds before the fold. A plain XOR-fold
  // sends keys built from a few small fields (peer, tag, slot) into a few
  // sets and fills them far below half load.
  wire [MIX_W-1:0] hix_key_pad_s1;
  wire [SET_W-1:0] hix_set0_s1;
  wire [SET_W-1:0] hix_set1_s1;

  assign hix_key_pad_s1 = {{(MIX_W - KEY_W) {1'b0}}, hix_key_s1};
  assign hix_set0_s1 = fold(
      mix_round(
          mix_round(hix_key_pad_s1, MIX0_ROT_A, MIX0_ROT_B), MIX0_ROT_A, MIX0_ROT_B
      ),
      FOLD0_STEP
  );
  assign hix_set1_s1 = fold(
      mix_round(
          mix_round(hix_key_pad_s1, MIX1_ROT_A, MIX1_ROT_B), MIX1_ROT_A, MIX1_ROT_B
      ),
      FOLD1_STEP
  );

  // advance valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hix_valid_s1 <= 1'b0;
      hix_valid_s2 <= 1'b0;
      hix_valid_s3 <= 1'b0;
      hix_valid_s4 <= 1'b0;
    end else begin
      hix_valid_s1 <= hix_req_take;
      hix_valid_s2 <= hix_valid_s1;
      hix_valid_s3 <= hix_valid_s2;
      hix_valid_s4 <= hix_valid_s3;
    end
  end

  // advance payloads
  always @(posedge clk) begin
    if (hix_req_take) begin
      hix_op_s1 <= hix_req_op;
      hix_key_s1 <= hix_req_key;
      hix_value_s1 <= hix_req_value;
      hix_tag_s1 <= hix_req_tag;
    end
    hix_op_s2 <= hix_op_s1;
    hix_key_s2 <= hix_key_s1;
    hix_value_s2 <= hix_value_s1;
    hix_tag_s2 <= hix_tag_s1;
    hix_set0_s2 <= hix_set0_s1;
    hix_set1_s2 <= hix_set1_s1;
    hix_op_s3 <= hix_op_s2;
    hix_key_s3 <= hix_key_s2;
    hix_value_s3 <= hix_value_s2;
    hix_tag_s3 <= hix_tag_s2;
    hix_set0_s3 <= hix_set0_s2;
    hix_set1_s3 <= hix_set1_s2;
    hix_op_s4 <= hix_op_s3;
    hix_key_s4 <= hix_key_s3;
    hix_value_s4 <= hix_value_s3;
    hix_tag_s4 <= hix_tag_s3;
    hix_set0_s4 <= hix_set0_s3;
    hix_set1_s4 <= hix_set1_s3;
  end

  // way RAMs, slot = bank * 4 + way
  wire [SLOT_COUNT-1:0] hix_way_valid_s3;
  wire [SLOT_COUNT-1:0] hix_way_hit_s3;
  wire [SLOT_COUNT*VALUE_W-1:0] hix_way_value_s3;
  wire [STASH_COUNT-1:0] hix_stash_hit_s3;
  wire [STASH_COUNT-1:0] hix_stash_home0_s3;
  wire [STASH_COUNT-1:0] hix_stash_home1_s3;
  wire hix_same_key_s3;

  assign hix_same_key_s3 = (hix_key_s5 == hix_key_s3);

  genvar gs;
  genvar ge;
  generate
    for (gs = 0; gs < SLOT_COUNT; gs = gs + 1) begin : g_slot
      wire slot_bank1 = (gs >= WAY_COUNT);
      wire [SET_W-1:0] read_set_s2 = slot_bank1 ? hix_set1_s2 : hix_set0_s2;
      wire [SET_W-1:0] read_set_s3 = slot_bank1 ? hix_set1_s3 : hix_set0_s3;
      wire write_here_s5 = hix_write_s5 & (hix_write_slot_s5 == gs);
      wire ram_en = hix_init_active | hix_valid_s2 | write_here_s5;
      wire ram_we = hix_init_active | write_here_s5;
      wire [SET_W-1:0] ram_addr;
      wire [ENTRY_W-1:0] ram_wdata;
      wire [ENTRY_W-1:0] entry_s3;
      wire forward_s3;

      assign ram_addr = hix_init_active ? hix_init_index :
          write_here_s5 ? hix_write_set_s5 : read_set_s2;
      assign ram_wdata = hix_init_active ? {ENTRY_W{1'b0}} :
          {hix_write_live_s5, hix_key_s5, hix_value_s5};

      mdo_ram_sp #(
          .WIDTH (ENTRY_W),
          .DEPTH (SET_COUNT),
          .ADDR_W(SET_W)
      ) u_way (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(entry_s3)
      );

      // Patch the way that the operation two ahead writes in this cycle,
      // because the read of this set came one cycle before that write.
      assign forward_s3 = hix_write_s5 & (hix_write_slot_s5 == gs)
          & (hix_write_set_s5 == read_set_s3);
      assign hix_way_valid_s3[gs] = forward_s3 ? hix_write_live_s5 : entry_s3[ENTRY_VALID];
      assign hix_way_hit_s3[gs] = forward_s3 ? (hix_write_live_s5 & hix_same_key_s3) :
          (entry_s3[ENTRY_VALID] & (entry_s3[VALUE_W+:KEY_W] == hix_key_s3));
      assign hix_way_value_s3[gs*VALUE_W+:VALUE_W] = forward_s3 ? hix_value_s5 :
          entry_s3[VALUE_W-1:0];
    end

    // compare stash
    for (ge = 0; ge < STASH_COUNT; ge = ge + 1) begin : g_stash
      assign hix_stash_hit_s3[ge]   = hix_stash_valid[ge] & (hix_stash_key[ge] == hix_key_s3);
      assign hix_stash_home0_s3[ge] = hix_stash_valid[ge] & (hix_stash_set0[ge] == hix_set0_s3);
      assign hix_stash_home1_s3[ge] = hix_stash_valid[ge] & (hix_stash_set1[ge] == hix_set1_s3);
    end
  endgenerate

  // register compare results
  always @(posedge clk) begin
    hix_way_valid_s4 <= hix_way_valid_s3;
    hix_way_hit_s4 <= hix_way_hit_s3;
    hix_way_value_s4 <= hix_way_value_s3;
    hix_stash_hit_s4 <= hix_stash_hit_s3;
    hix_stash_home0_s4 <= hix_stash_home0_s3;
    hix_stash_home1_s4 <= hix_stash_home1_s3;
  end

  // decide stage
  reg [VALUE_W-1:0] hix_old_value_s4;
  integer source;

  always @(*) begin
    hix_old_value_s4 = {VALUE_W{1'b0}};
    for (source = 0; source < SLOT_COUNT; source = source + 1) begin
      hix_old_value_s4 = hix_old_value_s4
          | (hix_way_value_s4[source*VALUE_W+:VALUE_W] & {VALUE_W{hix_way_hit_s4[source]}});
    end
    for (source = 0; source < STASH_COUNT; source = source + 1) begin
      hix_old_value_s4 = hix_old_value_s4
          | (hix_stash_value[source] & {VALUE_W{hix_stash_hit_s4[source]}});
    end
  end

  wire hix_hit_way_s4 = |hix_way_hit_s4;
  wire hix_hit_stash_s4 = |hix_stash_hit_s4;
  wire hix_hit_s4 = hix_hit_way_s4 | hix_hit_stash_s4;
  wire [SLOT_W-1:0] hix_hit_slot_s4 = encode8(hix_way_hit_s4);
  wire [STASH_W-1:0] hix_hit_entry_s4 = encode8(hix_stash_hit_s4);

  // choose the emptier set, bank 0 on a tie
  wire [2:0] hix_count0_s4 = count4(hix_way_valid_s4[3:0]);
  wire [2:0] hix_count1_s4 = count4(hix_way_valid_s4[7:4]);
  wire hix_pick_bank1_s4 = (hix_count1_s4 < hix_count0_s4);
  wire [3:0] hix_pick_used_s4 = hix_pick_bank1_s4 ? hix_way_valid_s4[7:4] : hix_way_valid_s4[3:0];
  wire hix_table_room_s4 = ~(&hix_pick_used_s4);
  wire [SLOT_W-1:0] hix_free_slot_s4 = {hix_pick_bank1_s4, first_free4(hix_pick_used_s4)};
  wire hix_stash_room_s4 = ~(&hix_stash_valid);
  wire [STASH_W-1:0] hix_free_entry_s4 = first_free8(hix_stash_valid);

  // classify the operation
  wire hix_insert_s4 = hix_valid_s4 & (hix_op_s4 == HIX_OP_INSERT);
  wire hix_delete_s4 = hix_valid_s4 & (hix_op_s4 == HIX_OP_DELETE);
  wire hix_update_s4 = hix_valid_s4 & (hix_op_s4 == HIX_OP_UPDATE);
  wire hix_place_way_s4 = hix_insert_s4 & ~hix_hit_s4 & hix_table_room_s4;
  wire hix_place_stash_s4 = hix_insert_s4 & ~hix_hit_s4 & ~hix_table_room_s4 & hix_stash_room_s4;
  wire hix_full_s4 = hix_insert_s4 & ~hix_hit_s4 & ~hix_table_room_s4 & ~hix_stash_room_s4;
  wire hix_change_way_s4 = (hix_delete_s4 | hix_update_s4) & hix_hit_way_s4;
  wire [SLOT_W-1:0] hix_write_slot_s4 = hix_place_way_s4 ? hix_free_slot_s4 : hix_hit_slot_s4;

  // A delete that frees a way moves in a stash entry with the same set, so
  // the stash only holds keys whose two sets are both full. It reuses the
  // delete's own write.
  wire [STASH_COUNT-1:0] hix_move_from_s4 = hix_hit_slot_s4[SLOT_W-1] ? hix_stash_home1_s4 : hix_stash_home0_s4;
  wire hix_move_s4 = hix_delete_s4 & hix_hit_way_s4 & (|hix_move_from_s4);
  wire [STASH_W-1:0] hix_move_entry_s4 = first_set8(hix_move_from_s4);

  // stage the way write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hix_write_s5 <= 1'b0;
    end else begin
      hix_write_s5 <= hix_place_way_s4 | hix_change_way_s4;
    end
  end

  always @(posedge clk) begin
    hix_write_slot_s5 <= hix_write_slot_s4;
    hix_write_set_s5 <= hix_write_slot_s4[SLOT_W-1] ? hix_set1_s4 : hix_set0_s4;
    hix_write_live_s5 <= ~hix_delete_s4 | hix_move_s4;
    hix_key_s5 <= hix_move_s4 ? hix_stash_key[hix_move_entry_s4] : hix_key_s4;
    hix_value_s5 <= hix_move_s4 ? hix_stash_value[hix_move_entry_s4] : hix_value_s4;
  end

  // update the stash
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hix_stash_valid <= {STASH_COUNT{1'b0}};
    end else if (hix_place_stash_s4) begin
      hix_stash_valid[hix_free_entry_s4] <= 1'b1;
    end else if (hix_delete_s4 & hix_hit_stash_s4) begin
      hix_stash_valid[hix_hit_entry_s4] <= 1'b0;
    end else if (hix_move_s4) begin
      hix_stash_valid[hix_move_entry_s4] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hix_place_stash_s4) begin
      hix_stash_key[hix_free_entry_s4]   <= hix_key_s4;
      hix_stash_value[hix_free_entry_s4] <= hix_value_s4;
      hix_stash_set0[hix_free_entry_s4]  <= hix_set0_s4;
      hix_stash_set1[hix_free_entry_s4]  <= hix_set1_s4;
    end else if (hix_update_s4 & hix_hit_stash_s4) begin
      hix_stash_value[hix_hit_entry_s4] <= hix_value_s4;
    end
  end

  // respond
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hix_rsp_valid <= 1'b0;
    end else begin
      hix_rsp_valid <= hix_valid_s4;
    end
  end

  always @(posedge clk) begin
    hix_rsp_tag <= hix_tag_s4;
    hix_rsp_hit <= hix_hit_s4;
    hix_rsp_full <= hix_full_s4;
    hix_rsp_duplicate <= hix_insert_s4 & hix_hit_s4;
    hix_rsp_value <= hix_old_value_s4;
  end

endmodule
