// Receive protocol engine checker

module recv_checker (
    input logic clk,
    input logic rst_n,
    input logic rcv_init_done,
    input logic dsp_rcv_valid,
    input logic rcv_dsp_ready,
    input logic rcv_post_valid,
    input logic mat_post_ready,
    input logic [11:0] rcv_post_slot,
    input logic [5:0] rcv_post_sched,
    input logic [5:0] rcv_post_comm,
    input logic [15:0] rcv_post_rank,
    input logic [31:0] rcv_post_tag,
    input logic rcv_match_valid,
    input logic mat_match_ready,
    input logic [5:0] rcv_match_comm,
    input logic [15:0] rcv_match_rank,
    input logic [31:0] rcv_match_tag,
    input logic [7:0] rcv_match_id,
    input logic rcv_unpost_valid,
    input logic mat_unpost_ready,
    input logic [11:0] rcv_unpost_slot,
    input logic xp_rcv_msg_valid,
    input logic rcv_msg_ready,
    input logic rcv_ctl_valid,
    input logic xp_rcv_ctl_ready,
    input logic [15:0] rcv_ctl_peer,
    input logic [5:0] rcv_ctl_sched,
    input logic [511:0] rcv_ctl_data,
    input logic [7:0] rcv_ctl_run,
    input logic rcv_comm_rd_valid,
    input logic ldr_comm_rd_valid,
    input logic rcv_rankmap_rd_valid,
    input logic ldr_rankmap_rd_valid,
    input logic rcv_rd_valid,
    input logic xp_rcv_rd_ready,
    input logic [15:0] rcv_rd_peer,
    input logic [5:0] rcv_rd_sched,
    input logic [11:0] rcv_rd_slot,
    input logic [63:0] rcv_rd_remote_addr,
    input logic [63:0] rcv_rd_local_addr,
    input logic [12:0] rcv_rd_bytes,
    input logic rcv_rd_reduce,
    input logic [5:0] rcv_rd_chunk,
    input logic [7:0] rcv_rd_run,
    input logic rcv_chunk_valid,
    input logic mov_chunk_ready,
    input logic [5:0] rcv_chunk_sched,
    input logic [63:0] rcv_chunk_addr,
    input logic [12:0] rcv_chunk_bytes,
    input logic [5:0] mov_chunk_id,
    input logic rcv_chunk_free_valid,
    input logic [5:0] rcv_chunk_free_id,
    input logic rcv_cpl_valid,
    input logic rsv_rcv_cpl_ready,
    input logic [5:0] rcv_cpl_sched,
    input logic [14:0] rcv_cpl_vertex,
    input logic xp_rcv_rd_done_valid,
    input logic write_event,
    input logic full_valid,
    input logic read_in_ready,
    input logic write_in_ready,
    input logic fullq_in_ready,
    input logic ctl_push,
    input logic ctl_in_ready,
    input logic cpl_push,
    input logic cpl_in_ready,
    input logic index_push,
    input logic index_in_ready,
    input logic unpost_push,
    input logic unpost_in_ready,
    input logic op_valid_s4,
    input logic [3:0] op_s4,
    input logic [11:0] slot_s4,
    input logic [338:0] word_new_s4,
    input logic do_withdraw,
    input logic grant_post,
    input logic grant_drain,
    input logic free_init_done,
    input logic free_top_valid,
    input logic [11:0] free_top_slot,
    input logic [11:0] owe_head_slot,
    input logic free_push_s5,
    input logic owe_push_s5,
    input logic issue_push_s5,
    input logic issue_pick_take,
    input logic [11:0] issue_pick_slot,
    input logic [11:0] slot_s5,
    input logic [12:0] free_count,
    input logic [12:0] owe_count,
    input logic [12:0] issue_count,
    input logic [2:0] old_st,
    input logic do_retire,
    input logic do_free,
    input logic issue_free_valid,
    input logic pf_free_valid,
    input logic issue_chunk_req,
    input logic [7:0] match_count,
    input logic [7:0] decision_count,
    input logic [279:0] dsp_rcv_desc,
    input logic [511:0] hq_run_number,
    input logic [300:0] ctl_word_s5
);

  localparam int INIT_BOUND = 4096;
  localparam logic [3:0] OP_POST = 4'd1;
  localparam logic [3:0] OP_START = 4'd3;
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam int SW_OWE = 3;
  localparam int SW_WALK = 251;
  localparam int SW_QUEUED = 330;
  localparam int SLOT_COUNT = 4096;
  localparam int CTL_RUN = 278;

  logic [31:0] init_cycles_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_cycles_q <= '0;
    else if (!rcv_init_done) init_cycles_q <= init_cycles_q + 1;
  end

  // Nothing moves before the clearing pass ends, and rcv_init_done is seen
  // high by the 4,096th clock edge after the reset release.
  a_init_bound : assert property (@(posedge clk) disable iff (!rst_n) init_cycles_q < INIT_BOUND);
  a_init_holds : assert property (@(posedge clk) disable iff (!rst_n) rcv_init_done |=> rcv_init_done);
  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcv_init_done |-> !rcv_dsp_ready && !rcv_msg_ready && !rcv_post_valid && !rcv_match_valid
      && !rcv_unpost_valid && !rcv_ctl_valid && !rcv_rd_valid && !rcv_chunk_valid && !rcv_cpl_valid);

  // valid held until ready, payload stable
  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_post_valid && !mat_post_ready |=> rcv_post_valid && $stable(rcv_post_slot)
      && $stable(rcv_post_sched) && $stable(rcv_post_comm) && $stable(rcv_post_rank) && $stable(rcv_post_tag));
  a_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_match_valid && !mat_match_ready |=> rcv_match_valid && $stable(rcv_match_comm)
      && $stable(rcv_match_rank) && $stable(rcv_match_tag) && $stable(rcv_match_id));
  a_unpost_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_unpost_valid && !mat_unpost_ready |=> rcv_unpost_valid && $stable(rcv_unpost_slot));
  // A RCV_RDY or ANY_SOURCE copy may fall when its receive starts or leaves
  // the matcher
  logic ctl_specific_ready;
  assign ctl_specific_ready = rcv_ctl_data[3:0] == 4'd2;
  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_ctl_valid && !xp_rcv_ctl_ready && !ctl_specific_ready |=> rcv_ctl_valid && $stable(rcv_ctl_peer)
      && $stable(rcv_ctl_sched) && $stable(rcv_ctl_data) && $stable(rcv_ctl_run));
  a_ctl_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_ctl_valid && !xp_rcv_ctl_ready && ctl_specific_ready |=> !rcv_ctl_valid || ($stable(rcv_ctl_peer)
      && $stable(rcv_ctl_sched) && $stable(rcv_ctl_data) && $stable(rcv_ctl_run)));

  // Every message and read of a slot carries the run in which its receive
  // was taken from the dispatcher. A queued message keeps it after the slot
  // is freed.
  logic [7:0] run_of_slot_q[SLOT_COUNT];
  always_ff @(posedge clk) begin
    if (grant_post) run_of_slot_q[free_top_slot] <= hq_run_number[dsp_rcv_desc[5:0]*8+:8];
  end

  a_ctl_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_push |-> ctl_word_s5[CTL_RUN+:8] == run_of_slot_q[slot_s5]);
  a_rd_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_rd_valid |-> rcv_rd_run == run_of_slot_q[rcv_rd_slot]);
  c_ctl_earlier_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      rcv_ctl_valid && xp_rcv_ctl_ready && rcv_ctl_run != hq_run_number[rcv_ctl_sched*8+:8]);

  // no RCV_RDY is offered once its receive has started or left the matcher
  logic [4095:0] started_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= '0;
    else if (op_valid_s4 && op_s4 == OP_POST) started_q[slot_s4] <= 1'b0;
    else if (op_valid_s4 && do_withdraw) started_q[slot_s4] <= 1'b1;
  end

  a_no_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_ctl_valid && ctl_specific_ready |-> !started_q[rcv_ctl_data[139:128]]);
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_rd_valid && !xp_rcv_rd_ready |=> rcv_rd_valid && $stable(rcv_rd_peer) && $stable(rcv_rd_sched)
      && $stable(rcv_rd_slot) && $stable(rcv_rd_remote_addr) && $stable(rcv_rd_local_addr)
      && $stable(rcv_rd_bytes) && $stable(rcv_rd_reduce) && $stable(rcv_rd_chunk) && $stable(rcv_rd_run));
  a_chunk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_chunk_valid && !mov_chunk_ready |=> rcv_chunk_valid && $stable(rcv_chunk_sched)
      && $stable(rcv_chunk_addr) && $stable(rcv_chunk_bytes));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_cpl_valid && !rsv_rcv_cpl_ready |=> rcv_cpl_valid && $stable(rcv_cpl_sched) && $stable(rcv_cpl_vertex));

  // lookups use the loader's ports only in cycles that the loader leaves free
  a_comm_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_comm_rd_valid |-> !ldr_comm_rd_valid);
  a_rankmap_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_rankmap_rd_valid |-> !ldr_rankmap_rd_valid);

  // queues never overflow
  a_read_done_room : assert property (@(posedge clk) disable iff (!rst_n) xp_rcv_rd_done_valid |-> read_in_ready);
  a_write_done_room : assert property (@(posedge clk) disable iff (!rst_n) write_event |-> write_in_ready);
  a_full_room : assert property (@(posedge clk) disable iff (!rst_n) full_valid |-> fullq_in_ready);
  a_ctl_room : assert property (@(posedge clk) disable iff (!rst_n) ctl_push |-> ctl_in_ready);
  a_cpl_room : assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_in_ready);
  a_index_room : assert property (@(posedge clk) disable iff (!rst_n) index_push |-> index_in_ready);
  a_unpost_room : assert property (@(posedge clk) disable iff (!rst_n) unpost_push |-> unpost_in_ready);

  // pieces are 1 to 2,048 bytes inside one 2 KB block of the local buffer
  a_piece_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_rd_valid |-> rcv_rd_bytes != 0 && rcv_rd_bytes <= 13'd2048);
  a_piece_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_rd_valid |-> {2'b00, rcv_rd_local_addr[10:0]} + rcv_rd_bytes <= 13'd2048);
  a_chunk_piece_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_chunk_valid |-> rcv_chunk_bytes != 0 && rcv_chunk_bytes <= 13'd2048);
  a_chunk_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_chunk_valid |-> {2'b00, rcv_chunk_addr[10:0]} + rcv_chunk_bytes <= 13'd2048);
  a_one_chunk_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_free_valid && pf_free_valid));
  // The sequencer reserves a piece's chunk before it asks for the piece's
  // read. A prefetch for another receive may share the chunk port meanwhile.
  a_no_chunk_and_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_chunk_req && rcv_rd_valid));

  // Chunks taken from the mover and not yet returned by the engine. Chunks
  // that the mover frees itself stay marked until they are handed out again,
  // which is enough to catch a chunk returned twice.
  logic [63:0] chunk_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chunk_held_q <= '0;
    else begin
      if (rcv_chunk_free_valid) chunk_held_q[rcv_chunk_free_id] <= 1'b0;
      if (rcv_chunk_valid && mov_chunk_ready) chunk_held_q[mov_chunk_id] <= 1'b1;
    end
  end

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_chunk_free_valid |-> chunk_held_q[rcv_chunk_free_id]);

  // a post takes a free slot, and the matcher only starts receives it holds
  a_post_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s4 && op_s4 == OP_POST |-> old_st == ST_FREE);
  a_start_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s4 && op_s4 == OP_START |-> !do_retire);

  // A slot that owes a message, or still walks its cancels, is queued. The
  // word written by stage 4 carries the queued mark.
  a_owing_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s4 && (word_new_s4[SW_OWE+:2] != 2'd0 || word_new_s4[SW_WALK]) |-> word_new_s4[SW_QUEUED]);

  // no queue of slot numbers passes 4,096 entries
  a_free_count : assert property (@(posedge clk) disable iff (!rst_n) free_count <= 13'(SLOT_COUNT));
  a_owe_count : assert property (@(posedge clk) disable iff (!rst_n) owe_count <= 13'(SLOT_COUNT));
  a_issue_count : assert property (@(posedge clk) disable iff (!rst_n) issue_count <= 13'(SLOT_COUNT));

  // Every slot starts free. A slot is pushed to the free stack only while
  // it is out of it, and is taken from it only while it is in it.
  logic [4095:0] in_free_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_free_q <= '1;
    else begin
      if (grant_post) in_free_q[free_top_slot] <= 1'b0;
      if (free_push_s5) in_free_q[slot_s5] <= 1'b1;
    end
  end

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_push_s5 |-> !in_free_q[slot_s5]);
  a_post_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_post |-> in_free_q[free_top_slot]);
  a_post_top_valid : assert property (@(posedge clk) disable iff (!rst_n) grant_post |-> free_top_valid);

  // Once the stack is filled, every slot is either held by a receive or
  // counted in the stack.
  logic [12:0] slots_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slots_held_q <= '0;
    else slots_held_q <= slots_held_q + 13'(grant_post) - 13'(free_push_s5);
  end

  a_free_held_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_init_done |-> free_count + slots_held_q == 13'(SLOT_COUNT));
  a_free_push_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_push_s5 |-> slots_held_q != '0);
  a_free_top_counted :
  assert property (@(posedge clk) disable iff (!rst_n) free_top_valid |-> free_count != '0);

  // A slot has at most one entry in the owe queue and in the issue queue
  logic [4095:0] in_owe_q;
  logic [4095:0] in_issue_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_owe_q <= '0;
      in_issue_q <= '0;
    end else begin
      if (grant_drain) in_owe_q[owe_head_slot] <= 1'b0;
      if (owe_push_s5) in_owe_q[slot_s5] <= 1'b1;
      if (issue_pick_take) in_issue_q[issue_pick_slot] <= 1'b0;
      if (issue_push_s5) in_issue_q[slot_s5] <= 1'b1;
    end
  end

  a_owe_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_push_s5 |-> !in_owe_q[slot_s5]);
  a_drain_queued :
  assert property (@(posedge clk) disable iff (!rst_n) grant_drain |-> in_owe_q[owe_head_slot]);
  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) issue_push_s5 |-> !in_issue_q[slot_s5]);
  a_decisions_follow_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      (match_count - decision_count) <= 8'd8);

  wire unused_checker = dsp_rcv_valid | xp_rcv_msg_valid | do_free | issue_pick_take;

endmodule

bind mdo_recv recv_checker u_recv_checker (.*);

// Receive slot list checker

module recv_list_checker (
    input logic clk,
    input logic rst_n,
    input logic list_valid_s4,
    input logic [11:0] list_slot_s4,
    input logic do_remove,
    input logic [12:0] next_s4,
    input logic [12:0] prev_s4,
    input logic next_live,
    input logic prev_live,
    input logic [11:0] next_slot,
    input logic [11:0] prev_slot,
    input logic next_write_s4,
    input logic [11:0] next_write_addr_s4,
    input logic [12:0] next_write_data_s4,
    input logic prev_write_s4,
    input logic [11:0] prev_write_addr_s4,
    input logic [12:0] prev_write_data_s4,
    input logic next_write_s5,
    input logic [11:0] next_write_addr_s5,
    input logic prev_write_s5,
    input logic [11:0] prev_write_addr_s5,
    input logic do_append,
    input logic [5:0] list_append_sched_s4,
    input logic [63:0] live_s4,
    input logic [63:0] head_match,
    input logic [63:0] tail_match,
    input logic walk_valid,
    input logic [11:0] walk_slot,
    input logic walk_live_s4,
    input logic [5:0] walk_sched_q,
    input logic [11:0] walk_ptr_s4
);

  localparam int SLOT_COUNT = 4096;

  // Shadow links as stage 4 leaves them, before the tables take the writes
  logic [12:0] shadow_next_q[SLOT_COUNT];
  logic [12:0] shadow_prev_q[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] next_known_q;
  logic [SLOT_COUNT-1:0] prev_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_known_q <= '0;
      prev_known_q <= '0;
    end else begin
      if (next_write_s4) next_known_q[next_write_addr_s4] <= 1'b1;
      if (prev_write_s4) prev_known_q[prev_write_addr_s4] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (next_write_s4) shadow_next_q[next_write_addr_s4] <= next_write_data_s4;
    if (prev_write_s4) shadow_prev_q[prev_write_addr_s4] <= prev_write_data_s4;
  end

  // The links that stage 4 uses, forwarded or read, are the newest written
  a_next_link_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_s4 && next_known_q[list_slot_s4] |-> next_s4 == shadow_next_q[list_slot_s4]);
  a_prev_link_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_s4 && prev_known_q[list_slot_s4] |-> prev_s4 == shadow_prev_q[list_slot_s4]);

  // A removed slot is linked both ways with its neighbours
  a_remove_next_of_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_remove && prev_live |-> next_known_q[prev_slot] && shadow_next_q[prev_slot] == {1'b1, list_slot_s4});
  a_remove_prev_of_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_remove && next_live |-> prev_known_q[next_slot] && shadow_prev_q[next_slot] == {1'b1, list_slot_s4});

  // Shadow list membership, updated with the heads and tails
  logic [SLOT_COUNT-1:0] member_q;
  logic [5:0] owner_q[SLOT_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else if (do_append) begin
      member_q[list_slot_s4] <= 1'b1;
    end else if (do_remove) begin
      member_q[list_slot_s4] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (do_append) owner_q[list_slot_s4] <= list_append_sched_s4;
  end

  // A post takes a slot in no list, and a free takes one out of its list
  a_append_outside :
  assert property (@(posedge clk) disable iff (!rst_n) do_append |-> !member_q[list_slot_s4]);
  a_remove_member :
  assert property (@(posedge clk) disable iff (!rst_n) do_remove |-> member_q[list_slot_s4]);

  // the slot in stage 4 heads and ends at most one list, and only its own
  a_head_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_match));
  a_tail_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_match));
  a_head_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_match != '0 |-> member_q[list_slot_s4] && head_match[owner_q[list_slot_s4]]);
  a_tail_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_match != '0 |-> member_q[list_slot_s4] && tail_match[owner_q[list_slot_s4]]);

  // The walk points into the list it walks, and offers a slot of that list
  // or the one that stage 4 frees in the same cycle
  a_walk_in_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_live_s4 |-> live_s4[walk_sched_q] && member_q[walk_ptr_s4] && owner_q[walk_ptr_s4] == walk_sched_q);
  a_walk_offer_in_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> (member_q[walk_slot] && owner_q[walk_slot] == walk_sched_q)
      || (do_remove && list_slot_s4 == walk_slot));

  // the walk offers a slot that stage 4 frees in the same cycle
  c_walk_offer_freed :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_valid && do_remove && list_slot_s4 == walk_slot);

  // the write of stage 5 is forwarded to the operation right behind
  c_next_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      list_valid_s4 && next_write_s5 && next_write_addr_s5 == list_slot_s4);
  c_prev_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      list_valid_s4 && prev_write_s5 && prev_write_addr_s5 == list_slot_s4);

endmodule

bind mdo_recv_list recv_list_checker u_recv_list_checker (.*);

// Receive table checker

module recv_table_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4096,
    parameter int ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic tbl_read,
    input logic [ADDR_W-1:0] tbl_read_addr,
    input logic tbl_write,
    input logic [ADDR_W-1:0] tbl_write_addr,
    input logic [WIDTH-1:0] tbl_write_data,
    input logic [WIDTH-1:0] tbl_read_data,
    input logic newest_hit_q,
    input logic older_hit_q
);

  // Shadow words as the writes are asked for
  logic [WIDTH-1:0] shadow_q[DEPTH];
  logic [DEPTH-1:0] known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) known_q <= '0;
    else if (tbl_write) known_q[tbl_write_addr] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (tbl_write) shadow_q[tbl_write_addr] <= tbl_write_data;
  end

  // Track each read to its return three cycles later
  logic [2:0] read_q;
  logic [ADDR_W-1:0] read_addr_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= '0;
    else read_q <= {read_q[1:0], tbl_read};
  end

  always_ff @(posedge clk) begin
    read_addr_q[0] <= tbl_read_addr;
    read_addr_q[1] <= read_addr_q[0];
    read_addr_q[2] <= read_addr_q[1];
  end

  wire [ADDR_W-1:0] return_addr = read_addr_q[2];

  // A returning read sees every write asked for before it returns
  a_read_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[2] && known_q[return_addr] |-> tbl_read_data == shadow_q[return_addr]);

  // forwarding of the write right ahead, of an older one, and of both
  c_newest_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) read_q[2] && newest_hit_q);
  c_older_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) read_q[2] && older_hit_q && !newest_hit_q);
  c_both_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) read_q[2] && older_hit_q && newest_hit_q);

endmodule

bind mdo_recv_table recv_table_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_recv_table_checker (
    .*
);
