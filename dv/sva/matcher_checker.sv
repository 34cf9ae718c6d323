// Tag matcher checker

module matcher_checker (
    input logic clk,
    input logic rst_n,
    input logic mat_init_done,
    input logic rcv_post_valid,
    input logic mat_post_ready,
    input logic [11:0] rcv_post_slot,
    input logic [5:0] rcv_post_sched,
    input logic [5:0] rcv_post_comm,
    input logic [15:0] rcv_post_rank,
    input logic [31:0] rcv_post_tag,
    input logic rcv_post_any_source,
    input logic rcv_post_any_tag,
    input logic mat_post_done_valid,
    input logic mat_post_done_ok,
    input logic [11:0] mat_post_done_slot,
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
    input logic [11:0] rcv_unpost_slot,
    input logic mat_init_active,
    input logic mat_issue_s0,
    input logic mat_valid_s4,
    input logic [7:0] mat_way_hit_s4,
    input logic mat_bin_read,
    input logic mat_bin_write_s7,
    input logic mat_slot_read,
    input logic mat_record_write_s7,
    input logic mat_next_write_s7,
    input logic mat_prev_write_s7,
    input logic mat_comm_read,
    input logic mat_comm_write_s7,
    input logic mat_unpost_s7,
    input logic mat_unpost_live_s7,
    input logic mat_unpost_bin_s7,
    input logic mat_store_found_s7,
    input logic mat_post_store_s7,
    input logic mat_store_full_s7
);

  localparam int ISSUE_GAP = 4;
  localparam int DECISION_BOUND = 24;
  localparam int INIT_BOUND = 4096;
  localparam int QUEUE_DEPTH = 8;

  wire post_take = rcv_post_valid && mat_post_ready;
  wire match_take = rcv_match_valid && mat_match_ready;
  wire unpost_take = rcv_unpost_valid && mat_unpost_ready;

  // cycle count, init time and issue spacing
  logic [31:0] now_q;
  logic [31:0] init_cycles_q;
  logic [31:0] last_issue_q;
  logic issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      init_cycles_q <= '0;
      last_issue_q <= '0;
      issued_q <= 1'b0;
    end else begin
      now_q <= now_q + 1;
      if (!mat_init_done) init_cycles_q <= init_cycles_q + 1;
      if (mat_issue_s0) begin
        last_issue_q <= now_q;
        issued_q <= 1'b1;
      end
    end
  end

  // Track when the current match request was first presented, and queue
  // each accepted request with that time for the latency bound.
  logic match_waiting_q;
  logic [31:0] match_arrive_q;
  wire [31:0] match_arrive = match_waiting_q ? match_arrive_q : now_q;

  logic [7:0] match_id_q[QUEUE_DEPTH];
  logic [31:0] match_time_q[QUEUE_DEPTH];
  logic [2:0] match_wr_q;
  logic [2:0] match_rd_q;
  logic [3:0] match_open_q;

  logic [11:0] post_slot_q[QUEUE_DEPTH];
  logic [2:0] post_wr_q;
  logic [2:0] post_rd_q;
  logic [3:0] post_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_waiting_q <= 1'b0;
      match_arrive_q <= '0;
      match_wr_q <= '0;
      match_rd_q <= '0;
      match_open_q <= '0;
      post_wr_q <= '0;
      post_rd_q <= '0;
      post_open_q <= '0;
    end else begin
      match_waiting_q <= rcv_match_valid && !match_take && mat_init_done;
      match_arrive_q  <= match_arrive;
      if (match_take) begin
        match_id_q[match_wr_q] <= rcv_match_id;
        match_time_q[match_wr_q] <= match_arrive;
        match_wr_q <= match_wr_q + 1;
      end
      if (mat_decision_valid) match_rd_q <= match_rd_q + 1;
      match_open_q <= match_open_q + {3'd0, match_take} - {3'd0, mat_decision_valid};
      if (post_take) begin
        post_slot_q[post_wr_q] <= rcv_post_slot;
        post_wr_q <= post_wr_q + 1;
      end
      if (mat_post_done_valid) post_rd_q <= post_rd_q + 1;
      post_open_q <= post_open_q + {3'd0, post_take} - {3'd0, mat_post_done_valid};
    end
  end

  // requests held until taken
  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_post_valid && !mat_post_ready |=> rcv_post_valid && $stable(
      rcv_post_slot
  ) && $stable(
      rcv_post_sched
  ) && $stable(
      rcv_post_comm
  ) && $stable(
      rcv_post_rank
  ) && $stable(
      rcv_post_tag
  ) && $stable(
      rcv_post_any_source
  ) && $stable(
      rcv_post_any_tag
  ));
  a_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_match_valid && !mat_match_ready |=> rcv_match_valid && $stable(
      rcv_match_comm
  ) && $stable(
      rcv_match_rank
  ) && $stable(
      rcv_match_tag
  ) && $stable(
      rcv_match_id
  ));
  a_unpost_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_unpost_valid && !mat_unpost_ready |=> rcv_unpost_valid && $stable(
      rcv_unpost_slot
  ));

  // nothing accepted or answered before the sweep ends
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mat_init_done |-> !mat_post_ready && !mat_match_ready && !mat_unpost_ready);
  a_results_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mat_init_done |-> !mat_post_done_valid && !mat_decision_valid);
  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) mat_init_done |=> mat_init_done);
  a_init_bound :
  assert property (@(posedge clk) disable iff (!rst_n) init_cycles_q <= INIT_BOUND);
  a_init_matches_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) mat_init_done == !mat_init_active);

  // at most one issue every 4 cycles
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {post_take, match_take, unpost_take}
  ));
  a_issue_is_take :
  assert property (@(posedge clk) disable iff (!rst_n) mat_issue_s0 == (post_take || match_take || unpost_take));
  a_issue_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_issue_s0 && issued_q |-> now_q - last_issue_q >= ISSUE_GAP);

  // one decision per match request, in request order, within the bound
  a_decision_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) mat_decision_valid |-> match_open_q != 0);
  a_decision_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_decision_valid |-> mat_decision_id == match_id_q[match_rd_q]);
  a_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_decision_valid |-> now_q - match_time_q[match_rd_q] <= DECISION_BOUND);
  a_decision_pending_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_open_q != 0 |-> now_q - match_time_q[match_rd_q] <= DECISION_BOUND);
  a_match_waiting_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_match_valid && mat_init_done |-> now_q - match_arrive <= DECISION_BOUND);
  a_match_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) match_open_q <= 2);

  // Reference list of posted receives in posting order. The decision of a
  // match must name the first eligible one. An unpost takes effect with the
  // 8-cycle pipeline, after every operation taken before it.
  localparam int PIPELINE = 8;

  typedef struct packed {
    logic [11:0] slot;
    logic [5:0] comm;
    logic [15:0] rank;
    logic [31:0] tag;
    logic any_source;
    logic any_tag;
  } posted_t;

  posted_t posted_list[$];
  posted_t post_envelope_q[4096];
  logic [53:0] match_key_q[QUEUE_DEPTH];
  logic [PIPELINE-1:0] unpost_stage_q;
  logic [11:0] unpost_slot_q[PIPELINE];
  logic expect_found;
  logic [11:0] expect_slot;

  always_comb begin
    automatic logic [53:0] key = match_key_q[match_rd_q];
    expect_found = 1'b0;
    expect_slot = '0;
    foreach (posted_list[index]) begin
      if (!expect_found && posted_list[index].comm == key[53:48]
          && (posted_list[index].any_source || posted_list[index].rank == key[47:32])
          && (posted_list[index].any_tag || posted_list[index].tag == key[31:0])) begin
        expect_found = 1'b1;
        expect_slot = posted_list[index].slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_list.delete();
      unpost_stage_q <= '0;
    end else begin
      if (post_take) begin
        post_envelope_q[rcv_post_slot] <= '{rcv_post_slot, rcv_post_comm, rcv_post_rank, rcv_post_tag,
                                             rcv_post_any_source, rcv_post_any_tag};
      end
      if (match_take) match_key_q[match_wr_q] <= {rcv_match_comm, rcv_match_rank, rcv_match_tag};
      unpost_stage_q <= {unpost_stage_q[PIPELINE-2:0], unpost_take};
      unpost_slot_q[0] <= rcv_unpost_slot;
      for (int stage = 1; stage < PIPELINE; stage++) unpost_slot_q[stage] <= unpost_slot_q[stage-1];
      if (mat_post_done_valid && mat_post_done_ok) posted_list.push_back(post_envelope_q[mat_post_done_slot]);
      if ((mat_decision_valid && mat_decision_found) || unpost_stage_q[PIPELINE-1]) begin
        automatic logic [11:0] leaving = mat_decision_valid ? mat_decision_slot : unpost_slot_q[PIPELINE-1];
        automatic int found_at = -1;
        foreach (posted_list[index]) begin
          if (found_at < 0 && posted_list[index].slot == leaving) found_at = index;
        end
        if (found_at >= 0) posted_list.delete(found_at);
      end
    end
  end

  // a decision takes the earliest eligible posted receive
  a_decision_earliest_found :
  assert property (@(posedge clk) disable iff (!rst_n) mat_decision_valid |-> mat_decision_found == expect_found);
  a_decision_earliest_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_decision_valid && mat_decision_found |-> mat_decision_slot == expect_slot);

  // one post result per post, in order
  a_post_done_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) mat_post_done_valid |-> post_open_q != 0);
  a_post_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_post_done_valid |-> mat_post_done_slot == post_slot_q[post_rd_q]);
  a_post_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) post_open_q <= 2);
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(mat_post_done_valid && mat_decision_valid));

  // an envelope sits in at most one way
  a_one_way_hit :
  assert property (@(posedge clk) disable iff (!rst_n) mat_valid_s4 |-> $onehot0(mat_way_hit_s4));

  // a single-port table never sees a read and a write together
  a_bin_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(mat_bin_read && mat_bin_write_s7));
  a_slot_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mat_slot_read && (mat_record_write_s7 || mat_next_write_s7 || mat_prev_write_s7)));
  a_comm_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(mat_comm_read && mat_comm_write_s7));
  // The tables forward only their last write, so the writes of one table
  // are at least 4 cycles apart.
  logic [2:0] bin_written_q;
  logic [2:0] record_written_q;
  logic [2:0] next_written_q;
  logic [2:0] prev_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_written_q <= '0;
      record_written_q <= '0;
      next_written_q <= '0;
      prev_written_q <= '0;
    end else begin
      bin_written_q <= {bin_written_q[1:0], mat_bin_write_s7};
      record_written_q <= {record_written_q[1:0], mat_record_write_s7};
      next_written_q <= {next_written_q[1:0], mat_next_write_s7};
      prev_written_q <= {prev_written_q[1:0], mat_prev_write_s7};
    end
  end

  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mat_bin_write_s7 && bin_written_q != '0) && !(mat_record_write_s7 && record_written_q != '0)
      && !(mat_next_write_s7 && next_written_q != '0) && !(mat_prev_write_s7 && prev_written_q != '0));

  // a slot record marks exactly the receives that sit in the store
  a_store_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_unpost_s7 |-> mat_store_found_s7 == (mat_unpost_live_s7 && !mat_unpost_bin_s7));
  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) mat_post_store_s7 |-> !mat_store_full_s7);

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_init_active |-> !mat_bin_read && !mat_bin_write_s7 && !mat_slot_read && !mat_record_write_s7
      && !mat_next_write_s7 && !mat_prev_write_s7 && !mat_comm_read && !mat_comm_write_s7);

endmodule

module matcher_store_checker (
    input logic clk,
    input logic rst_n,
    input logic sto_find_valid_s4,
    input logic sto_find_by_slot_s4,
    input logic sto_append_s7,
    input logic sto_remove_s7,
    input logic sto_remove_s8,
    input logic sto_found_s7,
    input logic sto_full_s7,
    input logic [512:0] sto_valid,
    input logic [511:0] sto_hit_s5,
    input logic [511:0] sto_mask_q,
    input logic [11:0] sto_find_slot_s4,
    input logic [5:0] sto_find_comm_s4,
    input logic [15:0] sto_find_rank_s4,
    input logic [31:0] sto_find_tag_s4,
    input logic [11:0] sto_found_slot_s7,
    input logic [11:0] sto_append_slot_s7,
    input logic [5:0] sto_append_comm_s7,
    input logic [15:0] sto_append_rank_s7,
    input logic [31:0] sto_append_tag_s7,
    input logic sto_append_any_source_s7,
    input logic sto_append_any_tag_s7
);

  logic by_slot_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) by_slot_s5 <= 1'b0;
    else by_slot_s5 <= sto_find_valid_s4 && sto_find_by_slot_s4;
  end

  // live entries fill the bottom positions without a gap
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sto_valid[512:1] & ~sto_valid[511:0]) == '0);

  // appends and removals never meet, and each has its entry
  a_append_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(sto_append_s7 && sto_remove_s8));
  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) sto_append_s7 |-> !sto_full_s7);
  a_remove_found :
  assert property (@(posedge clk) disable iff (!rst_n) sto_remove_s7 |-> sto_found_s7);
  a_remove_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      sto_remove_s8 |-> (sto_mask_q & ~{sto_mask_q[510:0], 1'b0} & sto_valid[511:0]) != '0);

  // the shift mask covers the first hit and everything above it
  a_mask_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      sto_remove_s8 |-> (sto_mask_q[510:0] & ~sto_mask_q[511:1]) == '0);

  // a slot sits in the store at most once
  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) by_slot_s5 |-> $onehot0(sto_hit_s5));

  // Reference list of the stored receives in posting order, searched from
  // the oldest when a lookup enters stage 1
  typedef struct packed {
    logic [11:0] slot;
    logic [5:0] comm;
    logic [15:0] rank;
    logic [31:0] tag;
    logic any_source;
    logic any_tag;
  } entry_t;

  entry_t ref_list[$];
  logic [2:0] find_s;
  logic [2:0] expect_found_s;
  logic [11:0] expect_slot_s[3];
  logic expect_found_s1;
  logic [11:0] expect_slot_s1;

  always_comb begin
    expect_found_s1 = 1'b0;
    expect_slot_s1 = '0;
    foreach (ref_list[index]) begin
      if (!expect_found_s1 && (sto_find_by_slot_s4 ? ref_list[index].slot == sto_find_slot_s4 :
          ref_list[index].comm == sto_find_comm_s4
          && (ref_list[index].any_source || ref_list[index].rank == sto_find_rank_s4)
          && (ref_list[index].any_tag || ref_list[index].tag == sto_find_tag_s4))) begin
        expect_found_s1 = 1'b1;
        expect_slot_s1 = ref_list[index].slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_list.delete();
      find_s <= '0;
      expect_found_s <= '0;
    end else begin
      find_s <= {find_s[1:0], sto_find_valid_s4};
      expect_found_s <= {expect_found_s[1:0], expect_found_s1};
      expect_slot_s[0] <= expect_slot_s1;
      expect_slot_s[1] <= expect_slot_s[0];
      expect_slot_s[2] <= expect_slot_s[1];
      if (sto_append_s7) begin
        ref_list.push_back('{sto_append_slot_s7, sto_append_comm_s7, sto_append_rank_s7, sto_append_tag_s7,
                             sto_append_any_source_s7, sto_append_any_tag_s7});
      end
      if (sto_remove_s7) begin
        automatic int found_at = -1;
        foreach (ref_list[index]) begin
          if (found_at < 0 && ref_list[index].slot == sto_found_slot_s7) found_at = index;
        end
        if (found_at >= 0) ref_list.delete(found_at);
      end
    end
  end

  // the lookup finds the oldest eligible receive
  a_earliest_found :
  assert property (@(posedge clk) disable iff (!rst_n) find_s[2] |-> sto_found_s7 == expect_found_s[2]);
  a_earliest_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_s[2] && sto_found_s7 |-> sto_found_slot_s7 == expect_slot_s[2]);

endmodule

bind mdo_matcher matcher_checker u_matcher_checker (.*);
bind mdo_matcher_store matcher_store_checker u_matcher_store_checker (.*);
