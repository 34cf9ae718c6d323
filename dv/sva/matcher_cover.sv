// Tag matcher cover points

module matcher_cover (
    input logic clk,
    input logic rst_n,
    input logic rcv_post_valid,
    input logic mat_post_ready,
    input logic [11:0] rcv_post_slot,
    input logic [5:0] rcv_post_comm,
    input logic [15:0] rcv_post_rank,
    input logic [31:0] rcv_post_tag,
    input logic rcv_post_any_source,
    input logic rcv_post_any_tag,
    input logic mat_post_done_valid,
    input logic mat_post_done_ok,
    input logic rcv_match_valid,
    input logic mat_match_ready,
    input logic [5:0] rcv_match_comm,
    input logic [15:0] rcv_match_rank,
    input logic [31:0] rcv_match_tag,
    input logic [7:0] rcv_match_id,
    input logic mat_decision_valid,
    input logic mat_decision_found,
    input logic [11:0] mat_decision_slot,
    input logic [7:0] mat_decision_id,
    input logic rcv_unpost_valid,
    input logic mat_unpost_ready,
    input logic mat_unpost_s7,
    input logic mat_unpost_live_s7,
    input logic mat_unpost_bin_s7,
    input logic mat_store_found_s7,
    input logic mat_post_store_s7,
    input logic mat_store_full_s7,
    input logic [1:0] mat_gap,
    input logic mat_valid_s2,
    input logic mat_valid_s3,
    input logic mat_valid_s6,
    input logic [1:0] mat_op_s2,
    input logic [1:0] mat_op_s3,
    input logic [11:0] mat_slot_s2,
    input logic [11:0] mat_slot_s3,
    input logic [9:0] mat_set0_s2,
    input logic [9:0] mat_set1_s2,
    input logic [9:0] mat_set0_s3,
    input logic [9:0] mat_set1_s3,
    input logic mat_bin_write_s7,
    input logic [2:0] mat_bin_cell_s7,
    input logic [9:0] mat_bin_set_s7,
    input logic mat_record_write_s7,
    input logic [11:0] mat_record_slot_s7
);

  localparam int SLOTS = 4096;
  localparam int MATCH_GAP = 4;
  localparam logic [1:0] OP_UNPOST = 2'd2;

  wire post_take = rcv_post_valid && mat_post_ready;
  wire match_take = rcv_match_valid && mat_match_ready;
  wire unpost_take = rcv_unpost_valid && mat_unpost_ready;
  wire post_wildcard = rcv_post_any_source || rcv_post_any_tag;

  // Keep the last wildcard and the last specific receive, and which came first
  logic wild_valid_q;
  logic [11:0] wild_slot_q;
  logic [5:0] wild_comm_q;
  logic [15:0] wild_rank_q;
  logic [31:0] wild_tag_q;
  logic wild_any_source_q;
  logic wild_any_tag_q;
  logic specific_valid_q;
  logic [11:0] specific_slot_q;
  logic [5:0] specific_comm_q;
  logic [15:0] specific_rank_q;
  logic [31:0] specific_tag_q;
  logic wild_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wild_valid_q <= 1'b0;
      wild_slot_q <= '0;
      wild_comm_q <= '0;
      wild_rank_q <= '0;
      wild_tag_q <= '0;
      wild_any_source_q <= 1'b0;
      wild_any_tag_q <= 1'b0;
      specific_valid_q <= 1'b0;
      specific_slot_q <= '0;
      specific_comm_q <= '0;
      specific_rank_q <= '0;
      specific_tag_q <= '0;
      wild_first_q <= 1'b0;
    end else if (post_take && post_wildcard) begin
      wild_valid_q <= 1'b1;
      wild_slot_q <= rcv_post_slot;
      wild_comm_q <= rcv_post_comm;
      wild_rank_q <= rcv_post_rank;
      wild_tag_q <= rcv_post_tag;
      wild_any_source_q <= rcv_post_any_source;
      wild_any_tag_q <= rcv_post_any_tag;
      wild_first_q <= 1'b0;
    end else if (post_take) begin
      specific_valid_q <= 1'b1;
      specific_slot_q <= rcv_post_slot;
      specific_comm_q <= rcv_post_comm;
      specific_rank_q <= rcv_post_rank;
      specific_tag_q <= rcv_post_tag;
      wild_first_q <= 1'b1;
    end
  end

  // The wildcard accepts every header that the specific receive accepts
  wire overlap = wild_valid_q && specific_valid_q && wild_comm_q == specific_comm_q &&
      (wild_any_source_q || wild_rank_q == specific_rank_q) && (wild_any_tag_q || wild_tag_q == specific_tag_q);
  wire header_both = overlap && rcv_match_comm == specific_comm_q && rcv_match_rank == specific_rank_q &&
      rcv_match_tag == specific_tag_q;

  // Note per request whether both receives accept its header, and per slot its wildcards
  logic [255:0] both_q;
  logic [SLOTS-1:0] any_source_q;
  logic [SLOTS-1:0] any_tag_q;
  logic [31:0] since_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_q <= '0;
      any_source_q <= '0;
      any_tag_q <= '0;
      since_match_q <= '1;
    end else begin
      if (match_take) both_q[rcv_match_id] <= header_both;
      if (post_take) begin
        any_source_q[rcv_post_slot] <= rcv_post_any_source;
        any_tag_q[rcv_post_slot] <= rcv_post_any_tag;
      end
      if (match_take) since_match_q <= 32'd1;
      else if (since_match_q != '1) since_match_q <= since_match_q + 32'd1;
    end
  end

  wire decided = mat_decision_valid && mat_decision_found;
  wire decided_both = decided && both_q[mat_decision_id];

  // earliest eligible receive
  c_wildcard_before_specific :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided_both && wild_first_q && mat_decision_slot == wild_slot_q);
  c_specific_before_wildcard :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided_both && !wild_first_q && mat_decision_slot == specific_slot_q);
  c_decision_any_source :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && any_source_q[mat_decision_slot] && !any_tag_q[mat_decision_slot]);
  c_decision_any_tag :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && any_tag_q[mat_decision_slot] && !any_source_q[mat_decision_slot]);
  c_decision_both_wildcards :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && any_tag_q[mat_decision_slot] && any_source_q[mat_decision_slot]);
  c_decision_none :
  cover property (@(posedge clk) disable iff (!rst_n) mat_decision_valid && !mat_decision_found);

  // decision rate
  c_match_every_fourth_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) match_take && since_match_q == MATCH_GAP);

  // ordered store
  c_post_into_store :
  cover property (@(posedge clk) disable iff (!rst_n) mat_post_store_s7);
  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) mat_store_full_s7);
  c_post_handed_back :
  cover property (@(posedge clk) disable iff (!rst_n) mat_post_done_valid && !mat_post_done_ok);

  // unposts
  c_unpost_from_bin :
  cover property (@(posedge clk) disable iff (!rst_n) mat_unpost_s7 && mat_unpost_live_s7 && mat_unpost_bin_s7);
  c_unpost_from_store :
  cover property (@(posedge clk) disable iff (!rst_n) mat_unpost_s7 && mat_store_found_s7);
  c_unpost_not_posted :
  cover property (@(posedge clk) disable iff (!rst_n) mat_unpost_s7 && !mat_unpost_live_s7);
  c_unpost_beside_match :
  cover property (@(posedge clk) disable iff (!rst_n)
      (unpost_take && rcv_match_valid) || (match_take && rcv_unpost_valid));


  // A write of stage 7 lands after the stage 2 read of the next operation,
  // which must take it from the table's last-write register.
  wire [9:0] write_read_set_s2 = mat_bin_cell_s7[2] ? mat_set1_s2 : mat_set0_s2;
  wire [9:0] write_read_set_s3 = mat_bin_cell_s7[2] ? mat_set1_s3 : mat_set0_s3;
  wire bin_forward_s2 = mat_valid_s2 && mat_op_s2 != OP_UNPOST && write_read_set_s2 == mat_bin_set_s7;
  wire bin_forward_s3 = mat_valid_s3 && mat_op_s3 != OP_UNPOST && write_read_set_s3 == mat_bin_set_s7;
  wire record_forward_s2 = mat_valid_s2 && mat_op_s2 == OP_UNPOST && mat_slot_s2 == mat_record_slot_s7;
  wire record_forward_s3 = mat_valid_s3 && mat_op_s3 == OP_UNPOST && mat_slot_s3 == mat_record_slot_s7;

  // forwarding and the skipped issue cycle
  c_bin_forward_gap_four :
  cover property (@(posedge clk) disable iff (!rst_n) mat_bin_write_s7 && bin_forward_s3);
  c_bin_forward_gap_five :
  cover property (@(posedge clk) disable iff (!rst_n) mat_bin_write_s7 && bin_forward_s2);
  c_record_forward_gap_four :
  cover property (@(posedge clk) disable iff (!rst_n) mat_record_write_s7 && record_forward_s3);
  c_record_forward_gap_five :
  cover property (@(posedge clk) disable iff (!rst_n) mat_record_write_s7 && record_forward_s2);
  c_issue_skipped_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      (rcv_post_valid || rcv_match_valid || rcv_unpost_valid) && mat_gap == 2'd0 && mat_valid_s6);

endmodule

bind mdo_matcher matcher_cover u_matcher_cover (.*);
