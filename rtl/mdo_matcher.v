// Tag matcher

module mdo_matcher (
    clk,
    rst_n,
    mat_init_done,
    rcv_post_valid,
    mat_post_ready,
    rcv_post_slot,
    rcv_post_sched,
    rcv_post_comm,
    rcv_post_rank,
    rcv_post_tag,
    rcv_post_any_source,
    rcv_post_any_tag,
    mat_post_done_valid,
    mat_post_done_ok,
    mat_post_done_slot,
    rcv_match_valid,
    mat_match_ready,
    rcv_match_comm,
    rcv_match_rank,
    rcv_match_tag,
    rcv_match_id,
    mat_decision_valid,
    mat_decision_found,
    mat_decision_slot,
    mat_decision_id,
    rcv_unpost_valid,
    mat_unpost_ready,
    rcv_unpost_slot
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  // The unit testbench narrows the sequence space to reach a quarter wrap.
  parameter SEQ_W = MDO_SEQ_W;

  // operations
  localparam OP_POST = 2'd0;
  localparam OP_MATCH = 2'd1;
  localparam OP_UNPOST = 2'd2;

  // bin table, cell = bank * 4 + way
  localparam KEY_W = MDO_COMM_W + MDO_RANK_W + MDO_TAG_W;
  localparam SET_W = 10;
  localparam CELL_COUNT = 8;
  localparam CELL_W = 3;
  localparam LOC_W = CELL_W + SET_W;

  // way entry {valid, key, head, tail}
  localparam ENTRY_W = 1 + KEY_W + 2 * MDO_SLOT_W;
  localparam ENTRY_VALID = ENTRY_W - 1;
  localparam ENTRY_KEY_LSB = 2 * MDO_SLOT_W;
  localparam ENTRY_HEAD_LSB = MDO_SLOT_W;

  // slot record {live, stored, comm, seq, cell, set}
  localparam RECORD_W = 2 + MDO_COMM_W + SEQ_W + LOC_W;
  localparam RECORD_LIVE = RECORD_W - 1;
  localparam RECORD_STORED = RECORD_W - 2;
  localparam RECORD_COMM_LSB = SEQ_W + LOC_W;
  localparam RECORD_SEQ_LSB = LOC_W;
  localparam RECORD_CELL_LSB = SET_W;

  // communicator word {count3, count2, count1, count0, next sequence}
  localparam COUNT_W = MDO_SLOT_W + 1;
  localparam COMM_WORD_W = SEQ_W + 4 * COUNT_W;
  localparam QUARTER_LOW_W = SEQ_W - 2;

  // H3 hash masks, one per set bit, for the two banks
  localparam [10*KEY_W-1:0] HASH0_MASKS = {
    54'h3a7178a5990e22,
    54'h39052175fa3e05,
    54'h064712cbfe3c96,
    54'h1c541efd019a66,
    54'h2866d74c8b580a,
    54'h21589a1fa24d7f,
    54'h39233490c78cff,
    54'h12f4993ece5641,
    54'h256899c2930eed,
    54'h2430e0394df2d2
  };
  localparam [10*KEY_W-1:0] HASH1_MASKS = {
    54'h2d41df8dc253fa,
    54'h1f05a83aa5d5a2,
    54'h339b1ac10ebd01,
    54'h176ecda49b033b,
    54'h05e4645474b3cf,
    54'h182390f8131afc,
    54'h3c0aadde789c2d,
    54'h0b4f87a9930fc7,
    54'h0602dd5395ff86,
    54'h3ace5bd016bb2a
  };

  input wire clk;
  input wire rst_n;
  output wire mat_init_done;
  input wire rcv_post_valid;
  output wire mat_post_ready;
  input wire [MDO_SLOT_W-1:0] rcv_post_slot;
  input wire [MDO_SCHED_W-1:0] rcv_post_sched;
  input wire [MDO_COMM_W-1:0] rcv_post_comm;
  input wire [MDO_RANK_W-1:0] rcv_post_rank;
  input wire [MDO_TAG_W-1:0] rcv_post_tag;
  input wire rcv_post_any_source;
  input wire rcv_post_any_tag;
  output reg mat_post_done_valid;
  output reg mat_post_done_ok;
  output reg [MDO_SLOT_W-1:0] mat_post_done_slot;
  input wire rcv_match_valid;
  output wire mat_match_ready;
  input wire [MDO_COMM_W-1:0] rcv_match_comm;
  input wire [MDO_RANK_W-1:0] rcv_match_rank;
  input wire [MDO_TAG_W-1:0] rcv_match_tag;
  input wire [7:0] rcv_match_id;
  output reg mat_decision_valid;
  output reg mat_decision_found;
  output reg [MDO_SLOT_W-1:0] mat_decision_slot;
  output reg [7:0] mat_decision_id;
  input wire rcv_unpost_valid;
  output wire mat_unpost_ready;
  input wire [MDO_SLOT_W-1:0] rcv_unpost_slot;

  function [SET_W-1:0] hash_set;
    input [KEY_W-1:0] key;
    input [10*KEY_W-1:0] masks;
    integer bit_index;
    begin
      hash_set = {SET_W{1'b0}};
      for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin
        hash_set[bit_index] = ^(key & masks[bit_index*KEY_W+:KEY_W]);
      end
    end
  endfunction

  function [2:0] count4;
    input [3:0] bits;
    begin
      count4 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  function [1:0] first_free4;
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

  function [CELL_W-1:0] encode8;
    input [CELL_COUNT-1:0] onehot;
    integer index;
    begin
      encode8 = {CELL_W{1'b0}};
      for (index = 0; index < CELL_COUNT; index = index + 1) begin
        if (onehot[index]) begin
          encode8 = encode8 | index[CELL_W-1:0];
        end
      end
    end
  endfunction

  // Round-robin grant over post, match and unpost, starting after the
  // operation granted last.
  function [2:0] grant3;
    input [2:0] request;
    input [1:0] last;
    reg [2:0] order;
    reg [2:0] pick;
    begin
      case (last)
        OP_POST:  order = {request[0], request[2], request[1]};
        OP_MATCH: order = {request[1], request[0], request[2]};
        default:  order = request;
      endcase
      casez (order)
        3'b??1:  pick = 3'b001;
        3'b?10:  pick = 3'b010;
        3'b100:  pick = 3'b100;
        default: pick = 3'b000;
      endcase
      case (last)
        OP_POST:  grant3 = {pick[1], pick[0], pick[2]};
        OP_MATCH: grant3 = {pick[0], pick[2], pick[1]};
        default:  grant3 = pick;
      endcase
    end
  endfunction

  function [COUNT_W-1:0] quarter_count;
    input [COMM_WORD_W-1:0] word;
    input [1:0] quarter;
    begin
      quarter_count = word[SEQ_W+quarter*COUNT_W+:COUNT_W];
    end
  endfunction

  // Rewrite one quarter count by +1 or -1 and optionally advance the sequence.
  function [COMM_WORD_W-1:0] comm_update;
    input [COMM_WORD_W-1:0] word;
    input [1:0] quarter;
    input increment;
    reg [COUNT_W-1:0] count;
    begin
      comm_update = word;
      count = word[SEQ_W+quarter*COUNT_W+:COUNT_W];
      if (increment) begin
        comm_update[SEQ_W+quarter*COUNT_W+:COUNT_W] = count + 1'b1;
        comm_update[SEQ_W-1:0] = word[SEQ_W-1:0] + 1'b1;
      end else begin
        comm_update[SEQ_W+quarter*COUNT_W+:COUNT_W] = count - 1'b1;
      end
    end
  endfunction

  // Order two live sequence numbers of one communicator. Every live number
  // lies in the 2^SEQ_W values just below the next one to be given out, so
  // the comparison is taken relative to that origin.
  function seq_older;
    input [SEQ_W-1:0] first;
    input [SEQ_W-1:0] second;
    input [SEQ_W-1:0] origin;
    reg first_early;
    reg second_early;
    begin
      first_early = (first >= origin);
      second_early = (second >= origin);
      seq_older = (first_early & ~second_early) | ((first_early == second_early) & (first < second));
    end
  endfunction

  // Clear the bin valid bits, the slot live bits and the communicator words
  // with one sweep after reset.
  reg mat_init_active;
  reg [SET_W-1:0] mat_init_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_init_active <= 1'b1;
      mat_init_index  <= {SET_W{1'b0}};
    end else if (mat_init_active) begin
      mat_init_index <= mat_init_index + 1'b1;
      if (&mat_init_index) begin
        mat_init_active <= 1'b0;
      end
    end
  end

  assign mat_init_done = ~mat_init_active;
  // pipeline valid bits
  reg mat_valid_s1;
  reg mat_valid_s2;
  reg mat_valid_s3;
  reg mat_valid_s4;
  reg mat_valid_s5;
  reg mat_valid_s6;
  reg mat_valid_s7;

  // Issue at most once every 4 cycles. The tables are read in stage 2 or 5
  // and written in stage 8, so an operation issued 6 cycles after another
  // would read a table in the cycle that the other writes it. That cycle is
  // skipped. The one write that lands between a stage 2 read and its use in
  // stage 4 is forwarded by the table.
  reg [1:0] mat_gap;
  reg [1:0] mat_last_op;
  wire mat_issue_free = ~mat_init_active & (mat_gap == 2'd0) & ~mat_valid_s6;
  wire [2:0] mat_request = {rcv_unpost_valid, rcv_match_valid, rcv_post_valid};
  wire [2:0] mat_grant = grant3(mat_request, mat_last_op) & {3{mat_issue_free}};
  wire mat_issue_s0 = |mat_grant;

  assign mat_post_ready   = mat_grant[0];
  assign mat_match_ready  = mat_grant[1];
  assign mat_unpost_ready = mat_grant[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_gap <= 2'd0;
      mat_last_op <= OP_UNPOST;
    end else if (mat_issue_s0) begin
      mat_gap <= 2'd3;
      mat_last_op <= mat_grant[0] ? OP_POST : mat_grant[1] ? OP_MATCH : OP_UNPOST;
    end else if (mat_gap != 2'd0) begin
      mat_gap <= mat_gap - 1'b1;
    end
  end

  // pipeline state
  reg [1:0] mat_op_s1;
  reg [KEY_W-1:0] mat_key_s1;
  reg [MDO_SLOT_W-1:0] mat_slot_s1;
  reg [7:0] mat_id_s1;
  reg mat_any_source_s1;
  reg mat_any_tag_s1;

  reg [1:0] mat_op_s2;
  reg [KEY_W-1:0] mat_key_s2;
  reg [MDO_SLOT_W-1:0] mat_slot_s2;
  reg [7:0] mat_id_s2;
  reg mat_any_source_s2;
  reg mat_any_tag_s2;
  reg [SET_W-1:0] mat_set0_s2;
  reg [SET_W-1:0] mat_set1_s2;

  reg [1:0] mat_op_s3;
  reg [KEY_W-1:0] mat_key_s3;
  reg [MDO_SLOT_W-1:0] mat_slot_s3;
  reg [7:0] mat_id_s3;
  reg mat_any_source_s3;
  reg mat_any_tag_s3;
  reg [SET_W-1:0] mat_set0_s3;
  reg [SET_W-1:0] mat_set1_s3;

  reg [1:0] mat_op_s4;
  reg [KEY_W-1:0] mat_key_s4;
  reg [MDO_SLOT_W-1:0] mat_slot_s4;
  reg [7:0] mat_id_s4;
  reg mat_any_source_s4;
  reg mat_any_tag_s4;
  reg [SET_W-1:0] mat_set0_s4;
  reg [SET_W-1:0] mat_set1_s4;

  reg [1:0] mat_op_s5;
  reg [KEY_W-1:0] mat_key_s5;
  reg [MDO_SLOT_W-1:0] mat_slot_s5;
  reg [7:0] mat_id_s5;
  reg mat_any_source_s5;
  reg mat_any_tag_s5;
  reg [SET_W-1:0] mat_set0_s5;
  reg [SET_W-1:0] mat_set1_s5;
  reg mat_hit_s5;
  reg [CELL_W-1:0] mat_hit_cell_s5;
  reg [ENTRY_W-1:0] mat_hit_entry_s5;
  reg mat_room_s5;
  reg [CELL_W-1:0] mat_free_cell_s5;
  reg [RECORD_W-1:0] mat_record_s5;
  reg [MDO_SLOT_W-1:0] mat_next_s5;
  reg [MDO_SLOT_W-1:0] mat_prev_s5;

  reg [1:0] mat_op_s6;
  reg [KEY_W-1:0] mat_key_s6;
  reg [MDO_SLOT_W-1:0] mat_slot_s6;
  reg [7:0] mat_id_s6;
  reg mat_any_source_s6;
  reg mat_any_tag_s6;
  reg [SET_W-1:0] mat_set0_s6;
  reg [SET_W-1:0] mat_set1_s6;
  reg mat_hit_s6;
  reg [CELL_W-1:0] mat_hit_cell_s6;
  reg [ENTRY_W-1:0] mat_hit_entry_s6;
  reg mat_room_s6;
  reg [CELL_W-1:0] mat_free_cell_s6;
  reg [RECORD_W-1:0] mat_record_s6;
  reg [MDO_SLOT_W-1:0] mat_next_s6;
  reg [MDO_SLOT_W-1:0] mat_prev_s6;

  reg [1:0] mat_op_s7;
  reg [KEY_W-1:0] mat_key_s7;
  reg [MDO_SLOT_W-1:0] mat_slot_s7;
  reg [7:0] mat_id_s7;
  reg mat_any_source_s7;
  reg mat_any_tag_s7;
  reg [SET_W-1:0] mat_set0_s7;
  reg [SET_W-1:0] mat_set1_s7;
  reg mat_hit_s7;
  reg [CELL_W-1:0] mat_hit_cell_s7;
  reg [ENTRY_W-1:0] mat_hit_entry_s7;
  reg mat_room_s7;
  reg [CELL_W-1:0] mat_free_cell_s7;
  reg [RECORD_W-1:0] mat_record_s7;
  reg [MDO_SLOT_W-1:0] mat_next_s7;
  reg [MDO_SLOT_W-1:0] mat_prev_s7;

  // accept one operation
  always @(posedge clk) begin
    if (mat_issue_s0) begin
      mat_op_s1 <= mat_grant[0] ? OP_POST : mat_grant[1] ? OP_MATCH : OP_UNPOST;
      mat_key_s1 <= mat_grant[0] ? {rcv_post_comm, rcv_post_rank, rcv_post_tag} :
          {rcv_match_comm, rcv_match_rank, rcv_match_tag};
      mat_slot_s1 <= mat_grant[0] ? rcv_post_slot : rcv_unpost_slot;
      mat_id_s1 <= rcv_match_id;
      mat_any_source_s1 <= rcv_post_any_source;
      mat_any_tag_s1 <= rcv_post_any_tag;
    end
  end

  // advance valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_valid_s1 <= 1'b0;
      mat_valid_s2 <= 1'b0;
      mat_valid_s3 <= 1'b0;
      mat_valid_s4 <= 1'b0;
      mat_valid_s5 <= 1'b0;
      mat_valid_s6 <= 1'b0;
      mat_valid_s7 <= 1'b0;
    end else begin
      mat_valid_s1 <= mat_issue_s0;
      mat_valid_s2 <= mat_valid_s1;
      mat_valid_s3 <= mat_valid_s2;
      mat_valid_s4 <= mat_valid_s3;
      mat_valid_s5 <= mat_valid_s4;
      mat_valid_s6 <= mat_valid_s5;
      mat_valid_s7 <= mat_valid_s6;
    end
  end

  // hash the envelope
  wire [SET_W-1:0] mat_set0_s1 = hash_set(mat_key_s1, HASH0_MASKS);
  wire [SET_W-1:0] mat_set1_s1 = hash_set(mat_key_s1, HASH1_MASKS);

  // carry the operation
  always @(posedge clk) begin
    mat_op_s2 <= mat_op_s1;
    mat_key_s2 <= mat_key_s1;
    mat_slot_s2 <= mat_slot_s1;
    mat_id_s2 <= mat_id_s1;
    mat_any_source_s2 <= mat_any_source_s1;
    mat_any_tag_s2 <= mat_any_tag_s1;
    mat_set0_s2 <= mat_set0_s1;
    mat_set1_s2 <= mat_set1_s1;
    mat_op_s3 <= mat_op_s2;
    mat_key_s3 <= mat_key_s2;
    mat_slot_s3 <= mat_slot_s2;
    mat_id_s3 <= mat_id_s2;
    mat_any_source_s3 <= mat_any_source_s2;
    mat_any_tag_s3 <= mat_any_tag_s2;
    mat_set0_s3 <= mat_set0_s2;
    mat_set1_s3 <= mat_set1_s2;
    mat_op_s4 <= mat_op_s3;
    mat_key_s4 <= mat_key_s3;
    mat_slot_s4 <= mat_slot_s3;
    mat_id_s4 <= mat_id_s3;
    mat_any_source_s4 <= mat_any_source_s3;
    mat_any_tag_s4 <= mat_any_tag_s3;
    mat_set0_s4 <= mat_set0_s3;
    mat_set1_s4 <= mat_set1_s3;
    mat_op_s5 <= mat_op_s4;
    mat_key_s5 <= mat_key_s4;
    mat_slot_s5 <= mat_slot_s4;
    mat_id_s5 <= mat_id_s4;
    mat_any_source_s5 <= mat_any_source_s4;
    mat_any_tag_s5 <= mat_any_tag_s4;
    mat_set0_s5 <= mat_set0_s4;
    mat_set1_s5 <= mat_set1_s4;
    mat_op_s6 <= mat_op_s5;
    mat_key_s6 <= mat_key_s5;
    mat_slot_s6 <= mat_slot_s5;
    mat_id_s6 <= mat_id_s5;
    mat_any_source_s6 <= mat_any_source_s5;
    mat_any_tag_s6 <= mat_any_tag_s5;
    mat_set0_s6 <= mat_set0_s5;
    mat_set1_s6 <= mat_set1_s5;
    mat_op_s7 <= mat_op_s6;
    mat_key_s7 <= mat_key_s6;
    mat_slot_s7 <= mat_slot_s6;
    mat_id_s7 <= mat_id_s6;
    mat_any_source_s7 <= mat_any_source_s6;
    mat_any_tag_s7 <= mat_any_tag_s6;
    mat_set0_s7 <= mat_set0_s6;
    mat_set1_s7 <= mat_set1_s6;
  end

  // operation kinds by stage
  wire mat_lookup_s1 = mat_valid_s1 & (mat_op_s1 != OP_UNPOST);
  wire mat_unpost_s1 = mat_valid_s1 & (mat_op_s1 == OP_UNPOST);
  wire mat_match_s4 = mat_valid_s4 & (mat_op_s4 == OP_MATCH);
  wire mat_unpost_s4 = mat_valid_s4 & (mat_op_s4 == OP_UNPOST);
  wire mat_post_s7 = mat_valid_s7 & (mat_op_s7 == OP_POST);
  wire mat_match_s7 = mat_valid_s7 & (mat_op_s7 == OP_MATCH);
  wire mat_unpost_s7 = mat_valid_s7 & (mat_op_s7 == OP_UNPOST);

  // Table read data. A post or match reads the bins in stage 2 and a match
  // the head's slot in stage 5, an unpost its slot in stage 2 and the bins
  // in stage 5. Each result is used 2 cycles after its read.
  wire [CELL_COUNT*ENTRY_W-1:0] mat_bin_rdata;
  wire [RECORD_W-1:0] mat_record_rdata;
  wire [MDO_SLOT_W-1:0] mat_next_rdata;
  wire [MDO_SLOT_W-1:0] mat_prev_rdata;
  reg [COMM_WORD_W-1:0] mat_comm_word_s7;

  // compare the way entries
  reg [CELL_COUNT-1:0] mat_way_valid_s4;
  reg [CELL_COUNT-1:0] mat_way_hit_s4;
  reg [ENTRY_W-1:0] mat_hit_entry_s4;
  integer way_cell;

  always @(*) begin
    mat_hit_entry_s4 = {ENTRY_W{1'b0}};
    for (way_cell = 0; way_cell < CELL_COUNT; way_cell = way_cell + 1) begin
      mat_way_valid_s4[way_cell] = mat_bin_rdata[way_cell*ENTRY_W+ENTRY_VALID];
      mat_way_hit_s4[way_cell] = mat_way_valid_s4[way_cell]
          & (mat_bin_rdata[way_cell*ENTRY_W+ENTRY_KEY_LSB+:KEY_W] == mat_key_s4);
      mat_hit_entry_s4 = mat_hit_entry_s4
          | (mat_bin_rdata[way_cell*ENTRY_W+:ENTRY_W] & {ENTRY_W{mat_way_hit_s4[way_cell]}});
    end
  end

  wire mat_hit_s4 = |mat_way_hit_s4;
  wire [CELL_W-1:0] mat_hit_cell_s4 = encode8(mat_way_hit_s4);
  wire [MDO_SLOT_W-1:0] mat_hit_head_s4 = mat_hit_entry_s4[ENTRY_HEAD_LSB+:MDO_SLOT_W];

  // choose the emptier set, bank 0 on a tie
  wire [2:0] mat_count0_s4 = count4(mat_way_valid_s4[3:0]);
  wire [2:0] mat_count1_s4 = count4(mat_way_valid_s4[7:4]);
  wire mat_pick_bank1_s4 = (mat_count1_s4 < mat_count0_s4);
  wire [3:0] mat_pick_used_s4 = mat_pick_bank1_s4 ? mat_way_valid_s4[7:4] : mat_way_valid_s4[3:0];
  wire mat_room_s4 = ~(&mat_pick_used_s4);
  wire [CELL_W-1:0] mat_free_cell_s4 = {mat_pick_bank1_s4, first_free4(mat_pick_used_s4)};

  // An unpost finds its bin and communicator in its slot record.
  wire [SET_W-1:0] mat_unpost_set_s4 = mat_record_rdata[SET_W-1:0];
  wire [MDO_COMM_W-1:0] mat_unpost_comm_s4 = mat_record_rdata[RECORD_COMM_LSB+:MDO_COMM_W];

  // register the lookup
  always @(posedge clk) begin
    mat_hit_s5 <= mat_hit_s4;
    mat_hit_cell_s5 <= mat_hit_cell_s4;
    mat_hit_entry_s5 <= mat_hit_entry_s4;
    mat_room_s5 <= mat_room_s4;
    mat_free_cell_s5 <= mat_free_cell_s4;
    mat_record_s5 <= mat_record_rdata;
    mat_next_s5 <= mat_next_rdata;
    mat_prev_s5 <= mat_prev_rdata;
    mat_hit_s6 <= mat_hit_s5;
    mat_hit_cell_s6 <= mat_hit_cell_s5;
    mat_hit_entry_s6 <= mat_hit_entry_s5;
    mat_room_s6 <= mat_room_s5;
    mat_free_cell_s6 <= mat_free_cell_s5;
    mat_record_s6 <= mat_record_s5;
    mat_next_s6 <= mat_next_s5;
    mat_prev_s6 <= mat_prev_s5;
    mat_hit_s7 <= mat_hit_s6;
    mat_hit_cell_s7 <= mat_hit_cell_s6;
    mat_hit_entry_s7 <= mat_hit_entry_s6;
    mat_room_s7 <= mat_room_s6;
    mat_free_cell_s7 <= mat_free_cell_s6;
    mat_record_s7 <= mat_record_s6;
    mat_next_s7 <= mat_next_s6;
    mat_prev_s7 <= mat_prev_s6;
  end

  // Stage 7 operands. An unpost read its bin and communicator in stage 5,
  // a post or match read its bins in stage 2 and registered them.
  wire [RECORD_W-1:0] mat_unpost_record_s7 = mat_record_s7;
  wire [CELL_W-1:0] mat_unpost_cell_s7 = mat_unpost_record_s7[RECORD_CELL_LSB+:CELL_W];
  wire [ENTRY_W-1:0] mat_entry_s7 = mat_unpost_s7 ?
      mat_bin_rdata[mat_unpost_cell_s7*ENTRY_W+:ENTRY_W] : mat_hit_entry_s7;
  wire [MDO_SLOT_W-1:0] mat_head_s7 = mat_entry_s7[ENTRY_HEAD_LSB+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] mat_tail_s7 = mat_entry_s7[MDO_SLOT_W-1:0];
  wire [SEQ_W-1:0] mat_next_seq_s7 = mat_comm_word_s7[SEQ_W-1:0];

  // A post that opens a new quarter needs that quarter empty, so no live
  // sequence number is ever 2^SEQ_W or more behind the next one.
  wire mat_quarter_open_s7 = (mat_next_seq_s7[QUARTER_LOW_W-1:0] == {QUARTER_LOW_W{1'b0}});
  wire mat_quarter_busy_s7 = mat_quarter_open_s7 & (quarter_count(
      mat_comm_word_s7, mat_next_seq_s7[SEQ_W-1-:2]
  ) != {COUNT_W{1'b0}});

  // first store hit of a match or unpost
  wire mat_store_found_s7;
  wire [MDO_SLOT_W-1:0] mat_store_slot_s7;
  wire [SEQ_W-1:0] mat_store_seq_s7;
  wire mat_store_full_s7;

  // pick the older of the FIFO head and the store entry
  wire [SEQ_W-1:0] mat_exact_seq_s7 = mat_record_rdata[RECORD_SEQ_LSB+:SEQ_W];
  wire mat_exact_older_s7 = seq_older(mat_exact_seq_s7, mat_store_seq_s7, mat_next_seq_s7);
  wire mat_take_exact_s7 = mat_hit_s7 & (~mat_store_found_s7 | mat_exact_older_s7);
  wire mat_found_s7 = mat_take_exact_s7 | mat_store_found_s7;
  wire [MDO_SLOT_W-1:0] mat_win_slot_s7 = mat_take_exact_s7 ? mat_head_s7 : mat_store_slot_s7;
  wire [1:0] mat_win_quarter_s7 = mat_take_exact_s7 ? mat_exact_seq_s7[SEQ_W-1-:2] :
      mat_store_seq_s7[SEQ_W-1-:2];
  wire [ENTRY_W-1:0] mat_pop_entry_s7 = (mat_head_s7 == mat_tail_s7) ? {ENTRY_W{1'b0}} :
      {1'b1, mat_key_s7, mat_next_rdata, mat_tail_s7};

  // place a post in the bins or, for a wildcard or two full sets, the store
  wire mat_wild_s7 = mat_any_source_s7 | mat_any_tag_s7;
  wire mat_post_bin_s7 = ~mat_wild_s7 & (mat_hit_s7 | mat_room_s7);
  wire mat_post_ok_s7 = ~mat_quarter_busy_s7 & (mat_post_bin_s7 | ~mat_store_full_s7);
  wire mat_post_store_s7 = mat_post_s7 & mat_post_ok_s7 & ~mat_post_bin_s7;
  wire mat_store_remove_s7 = (mat_match_s7 & mat_store_found_s7 & ~mat_take_exact_s7)
      | (mat_unpost_s7 & mat_store_found_s7);
  wire [CELL_W-1:0] mat_post_cell_s7 = mat_hit_s7 ? mat_hit_cell_s7 : mat_free_cell_s7;
  wire [SET_W-1:0] mat_post_set_s7 = mat_post_cell_s7[CELL_W-1] ? mat_set1_s7 : mat_set0_s7;
  wire [ENTRY_W-1:0] mat_post_entry_s7 = {
    1'b1, mat_key_s7, mat_hit_s7 ? mat_head_s7 : mat_slot_s7, mat_slot_s7
  };

  // Receives are doubly linked, so an unpost from anywhere in a FIFO
  // finishes in one issue slot like a decision.
  wire mat_unpost_live_s7 = mat_unpost_s7 & mat_unpost_record_s7[RECORD_LIVE];
  wire mat_unpost_bin_s7 = mat_unpost_live_s7 & ~mat_unpost_record_s7[RECORD_STORED];
  wire mat_unpost_head_s7 = (mat_slot_s7 == mat_head_s7);
  wire mat_unpost_tail_s7 = (mat_slot_s7 == mat_tail_s7);
  wire mat_unpost_inner_s7 = ~mat_unpost_head_s7 & ~mat_unpost_tail_s7;
  wire [1:0] mat_unpost_quarter_s7 = mat_unpost_record_s7[RECORD_SEQ_LSB+SEQ_W-1-:2];
  reg [ENTRY_W-1:0] mat_unpost_entry_s7;

  always @(*) begin
    mat_unpost_entry_s7 = mat_entry_s7;
    if (mat_unpost_head_s7 & mat_unpost_tail_s7) begin
      mat_unpost_entry_s7 = {ENTRY_W{1'b0}};
    end else if (mat_unpost_head_s7) begin
      mat_unpost_entry_s7[ENTRY_HEAD_LSB+:MDO_SLOT_W] = mat_next_s7;
    end else if (mat_unpost_tail_s7) begin
      mat_unpost_entry_s7[MDO_SLOT_W-1:0] = mat_prev_s7;
    end
  end

  // table writes, taken into the tables' flops and applied in stage 8
  wire mat_bin_write_s7 = (mat_post_s7 & mat_post_ok_s7 & mat_post_bin_s7)
      | (mat_match_s7 & mat_take_exact_s7) | (mat_unpost_bin_s7 & ~mat_unpost_inner_s7);
  wire mat_record_write_s7 = (mat_post_s7 & mat_post_ok_s7) | (mat_match_s7 & mat_found_s7)
      | mat_unpost_live_s7;
  wire mat_next_write_s7 = (mat_post_s7 & mat_post_ok_s7 & mat_post_bin_s7 & mat_hit_s7)
      | (mat_unpost_bin_s7 & mat_unpost_inner_s7);
  wire mat_prev_write_s7 = mat_next_write_s7;
  wire mat_comm_write_s7 = mat_record_write_s7;
  reg [CELL_W-1:0] mat_bin_cell_s7;
  reg [SET_W-1:0] mat_bin_set_s7;
  reg [ENTRY_W-1:0] mat_bin_entry_s7;
  reg [MDO_SLOT_W-1:0] mat_record_slot_s7;
  reg [RECORD_W-1:0] mat_record_data_s7;
  reg [MDO_SLOT_W-1:0] mat_next_slot_s7;
  reg [MDO_SLOT_W-1:0] mat_next_data_s7;
  reg [MDO_SLOT_W-1:0] mat_prev_slot_s7;
  reg [MDO_SLOT_W-1:0] mat_prev_data_s7;
  reg [MDO_COMM_W-1:0] mat_comm_addr_s7;
  reg [COMM_WORD_W-1:0] mat_comm_data_s7;

  always @(*) begin
    mat_record_slot_s7 = mat_slot_s7;
    mat_record_data_s7 = {RECORD_W{1'b0}};
    mat_next_slot_s7 = mat_prev_s7;
    mat_next_data_s7 = mat_next_s7;
    mat_prev_slot_s7 = mat_next_s7;
    mat_prev_data_s7 = mat_prev_s7;
    if (mat_op_s7 == OP_POST) begin
      mat_bin_cell_s7 = mat_post_cell_s7;
      mat_bin_set_s7 = mat_post_set_s7;
      mat_bin_entry_s7 = mat_post_entry_s7;
      mat_record_data_s7 = {
        1'b1,
        ~mat_post_bin_s7,
        mat_key_s7[KEY_W-1-:MDO_COMM_W],
        mat_next_seq_s7,
        mat_post_cell_s7,
        mat_post_set_s7
      };
      mat_next_slot_s7 = mat_tail_s7;
      mat_next_data_s7 = mat_slot_s7;
      mat_prev_slot_s7 = mat_slot_s7;
      mat_prev_data_s7 = mat_tail_s7;
      mat_comm_addr_s7 = mat_key_s7[KEY_W-1-:MDO_COMM_W];
      mat_comm_data_s7 = comm_update(mat_comm_word_s7, mat_next_seq_s7[SEQ_W-1-:2], 1'b1);
    end else if (mat_op_s7 == OP_MATCH) begin
      mat_bin_cell_s7 = mat_hit_cell_s7;
      mat_bin_set_s7 = mat_hit_cell_s7[CELL_W-1] ? mat_set1_s7 : mat_set0_s7;
      mat_bin_entry_s7 = mat_pop_entry_s7;
      mat_record_slot_s7 = mat_win_slot_s7;
      mat_comm_addr_s7 = mat_key_s7[KEY_W-1-:MDO_COMM_W];
      mat_comm_data_s7 = comm_update(mat_comm_word_s7, mat_win_quarter_s7, 1'b0);
    end else begin
      mat_bin_cell_s7 = mat_unpost_cell_s7;
      mat_bin_set_s7 = mat_unpost_record_s7[SET_W-1:0];
      mat_bin_entry_s7 = mat_unpost_entry_s7;
      mat_comm_addr_s7 = mat_unpost_record_s7[RECORD_COMM_LSB+:MDO_COMM_W];
      mat_comm_data_s7 = comm_update(mat_comm_word_s7, mat_unpost_quarter_s7, 1'b0);
    end
  end

  // results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_post_done_valid <= 1'b0;
      mat_decision_valid  <= 1'b0;
    end else begin
      mat_post_done_valid <= mat_post_s7;
      mat_decision_valid  <= mat_match_s7;
    end
  end

  always @(posedge clk) begin
    mat_post_done_ok <= mat_post_ok_s7;
    mat_post_done_slot <= mat_slot_s7;
    mat_decision_found <= mat_found_s7;
    mat_decision_slot <= mat_win_slot_s7;
    mat_decision_id <= mat_id_s7;
  end

  // bin table
  wire mat_bin_read = mat_lookup_s1 | mat_unpost_s4;

  mdo_matcher_bins u_bins (
      .clk(clk),
      .rst_n(rst_n),
      .bin_init_active(mat_init_active),
      .bin_init_index(mat_init_index),
      .bin_read_valid(mat_bin_read),
      .bin_read_set0(mat_unpost_s4 ? mat_unpost_set_s4 : mat_set0_s1),
      .bin_read_set1(mat_unpost_s4 ? mat_unpost_set_s4 : mat_set1_s1),
      .bin_write_valid(mat_bin_write_s7),
      .bin_write_cell(mat_bin_cell_s7),
      .bin_write_set(mat_bin_set_s7),
      .bin_write_entry(mat_bin_entry_s7),
      .bin_read_entries(mat_bin_rdata)
  );

  // slot records and links
  wire mat_slot_read = mat_unpost_s1 | (mat_match_s4 & mat_hit_s4);

  mdo_matcher_slots #(
      .SEQ_W(SEQ_W)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .slt_init_active(mat_init_active),
      .slt_init_index(mat_init_index),
      .slt_read_valid(mat_slot_read),
      .slt_read_slot(mat_unpost_s1 ? mat_slot_s1 : mat_hit_head_s4),
      .slt_read_record(mat_record_rdata),
      .slt_read_next(mat_next_rdata),
      .slt_read_prev(mat_prev_rdata),
      .slt_record_write(mat_record_write_s7),
      .slt_record_slot(mat_record_slot_s7),
      .slt_record_data(mat_record_data_s7),
      .slt_next_write(mat_next_write_s7),
      .slt_next_slot(mat_next_slot_s7),
      .slt_next_data(mat_next_data_s7),
      .slt_prev_write(mat_prev_write_s7),
      .slt_prev_slot(mat_prev_slot_s7),
      .slt_prev_data(mat_prev_data_s7)
  );

  // ordered store
  mdo_matcher_store #(
      .SEQ_W(SEQ_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .sto_find_valid_s4(mat_valid_s4 & (mat_op_s4 != OP_POST)),
      .sto_find_by_slot_s4(mat_op_s4 == OP_UNPOST),
      .sto_find_slot_s4(mat_slot_s4),
      .sto_find_comm_s4(mat_key_s4[KEY_W-1-:MDO_COMM_W]),
      .sto_find_rank_s4(mat_key_s4[MDO_TAG_W+:MDO_RANK_W]),
      .sto_find_tag_s4(mat_key_s4[MDO_TAG_W-1:0]),
      .sto_found_s7(mat_store_found_s7),
      .sto_found_slot_s7(mat_store_slot_s7),
      .sto_found_seq_s7(mat_store_seq_s7),
      .sto_full_s7(mat_store_full_s7),
      .sto_append_s7(mat_post_store_s7),
      .sto_append_slot_s7(mat_slot_s7),
      .sto_append_comm_s7(mat_key_s7[KEY_W-1-:MDO_COMM_W]),
      .sto_append_rank_s7(mat_key_s7[MDO_TAG_W+:MDO_RANK_W]),
      .sto_append_tag_s7(mat_key_s7[MDO_TAG_W-1:0]),
      .sto_append_any_source_s7(mat_any_source_s7),
      .sto_append_any_tag_s7(mat_any_tag_s7),
      .sto_append_seq_s7(mat_next_seq_s7),
      .sto_remove_s7(mat_store_remove_s7)
  );

  // Communicator words, read by every operation in stage 5 and cleared by
  // the first 64 cycles of the sweep. The table is one macro, but it keeps
  // the same registered ports as the others so that its stage 5 read and
  // stage 8 write line up with theirs.
  wire mat_comm_read = mat_valid_s4;
  wire mat_comm_sweep = mat_init_active & ~(|mat_init_index[SET_W-1:MDO_COMM_W]);
  wire [MDO_COMM_W-1:0] mat_comm_read_addr = mat_unpost_s4 ? mat_unpost_comm_s4 :
      mat_key_s4[KEY_W-1-:MDO_COMM_W];
  reg mat_comm_en_q;
  reg mat_comm_we_q;
  reg [MDO_COMM_W-1:0] mat_comm_addr_q;
  reg [COMM_WORD_W-1:0] mat_comm_wdata_q;
  wire [COMM_WORD_W-1:0] mat_comm_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_comm_en_q <= 1'b0;
      mat_comm_we_q <= 1'b0;
    end else begin
      mat_comm_en_q <= mat_comm_sweep | mat_comm_read | mat_comm_write_s7;
      mat_comm_we_q <= mat_comm_sweep | mat_comm_write_s7;
    end
  end

  always @(posedge clk) begin
    mat_comm_addr_q <= mat_comm_sweep ? mat_init_index[MDO_COMM_W-1:0] :
        mat_comm_write_s7 ? mat_comm_addr_s7 : mat_comm_read_addr;
    mat_comm_wdata_q <= mat_comm_sweep ? {COMM_WORD_W{1'b0}} : mat_comm_data_s7;
    mat_comm_word_s7 <= mat_comm_rdata;
  end

  mdo_ram_sp #(
      .WIDTH (COMM_WORD_W),
      .DEPTH (MDO_COMM_COUNT),
      .ADDR_W(MDO_COMM_W)
  ) u_comm (
      .clk(clk),
      .ram_en(mat_comm_en_q),
      .ram_we(mat_comm_we_q),
      .ram_addr(mat_comm_addr_q),
      .ram_wdata(mat_comm_wdata_q),
      .ram_rdata(mat_comm_rdata)
  );

  // schedule not needed for matching
  wire unused_post_sched = ^rcv_post_sched;

endmodule
