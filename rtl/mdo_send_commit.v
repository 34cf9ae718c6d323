// Send engine slot read and commit stage

module mdo_send_commit (
    clk,
    rst_n,
    cm_phase,
    csr_incarnation,
    op_b_valid,
    op_b_rec,
    op_b_desc,
    op_b_squash,
    env_view_live,
    env_view_head,
    env_view_tail,
    env_view_full,
    env_link_prev_live,
    env_link_prev,
    env_link_next,
    env_read_valid,
    env_read_slot,
    env_commit_op,
    env_commit_slot,
    peer_view_live,
    peer_view_head,
    peer_view_tail,
    peer_view_full,
    peer_link_prev_live,
    peer_link_prev,
    peer_link_next,
    peer_read_valid,
    peer_read_slot,
    peer_commit_op,
    peer_commit_slot,
    match_view_live,
    match_view_head,
    match_view_tail,
    match_view_full,
    match_link_next_live,
    match_link_next,
    match_read_valid,
    match_read_slot,
    match_commit_op,
    match_commit_slot,
    sched_view_live,
    sched_view_head,
    sched_read_valid,
    sched_read_slot,
    sched_commit_op,
    sched_commit_slot,
    ord_env_later,
    ord_peer_later,
    st_read_valid,
    st_read_slot,
    st_rdata,
    st_write_valid,
    st_write_slot,
    st_wdata,
    cm_free_valid,
    cm_free_slot,
    cm_queue_valid,
    cm_queue_slot,
    cm_cancel_valid,
    cm_cancel_slot,
    cm_cpl_valid,
    cm_cpl_sched,
    cm_cpl_vertex,
    cm_push_valid,
    cm_push_rec,
    cm_confirm,
    cm_confirm_peer,
    cm_confirm_all,
    cm_walk_valid,
    cm_walk_peer,
    cm_walk_rslot,
    cm_walk_rgen,
    cm_walk_head,
    cm_walk_tail,
    cm_walk_after_valid,
    cm_walk_after_rec,
    cm_count_up,
    cm_count_down,
    cm_count_sched,
    cm_post_valid,
    cm_full_valid,
    cm_full_sched,
    cm_cnt_stale,
    cm_cnt_unmatched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam REC_W = MDO_SREC_W;
  localparam DW_W = MDO_SDW_W;
  localparam SW_W = MDO_SSW_W;

  // list commit operations
  localparam CM_NONE = 2'd0;
  localparam CM_APPEND = 2'd1;
  localparam CM_UNLINK = 2'd2;
  localparam CM_INSERT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] cm_phase;
  input wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  input wire op_b_valid;
  input wire [REC_W-1:0] op_b_rec;
  input wire [DW_W-1:0] op_b_desc;
  input wire op_b_squash;
  input wire env_view_live;
  input wire [MDO_SLOT_W-1:0] env_view_head;
  input wire [MDO_SLOT_W-1:0] env_view_tail;
  input wire env_view_full;
  input wire env_link_prev_live;
  input wire [MDO_SLOT_W-1:0] env_link_prev;
  input wire [MDO_SLOT_W-1:0] env_link_next;
  output reg env_read_valid;
  output reg [MDO_SLOT_W-1:0] env_read_slot;
  output reg [1:0] env_commit_op;
  output wire [MDO_SLOT_W-1:0] env_commit_slot;
  input wire peer_view_live;
  input wire [MDO_SLOT_W-1:0] peer_view_head;
  input wire [MDO_SLOT_W-1:0] peer_view_tail;
  input wire peer_view_full;
  input wire peer_link_prev_live;
  input wire [MDO_SLOT_W-1:0] peer_link_prev;
  input wire [MDO_SLOT_W-1:0] peer_link_next;
  output reg peer_read_valid;
  output reg [MDO_SLOT_W-1:0] peer_read_slot;
  output reg [1:0] peer_commit_op;
  output wire [MDO_SLOT_W-1:0] peer_commit_slot;
  input wire match_view_live;
  input wire [MDO_SLOT_W-1:0] match_view_head;
  input wire [MDO_SLOT_W-1:0] match_view_tail;
  input wire match_view_full;
  input wire match_link_next_live;
  input wire [MDO_SLOT_W-1:0] match_link_next;
  output reg match_read_valid;
  output reg [MDO_SLOT_W-1:0] match_read_slot;
  output reg [1:0] match_commit_op;
  output wire [MDO_SLOT_W-1:0] match_commit_slot;
  input wire sched_view_live;
  input wire [MDO_SLOT_W-1:0] sched_view_head;
  output reg sched_read_valid;
  output reg [MDO_SLOT_W-1:0] sched_read_slot;
  output reg [1:0] sched_commit_op;
  output wire [MDO_SLOT_W-1:0] sched_commit_slot;
  input wire ord_env_later;
  input wire ord_peer_later;
  output reg st_read_valid;
  output reg [MDO_SLOT_W-1:0] st_read_slot;
  input wire [SW_W-1:0] st_rdata;
  output reg st_write_valid;
  output wire [MDO_SLOT_W-1:0] st_write_slot;
  output reg [SW_W-1:0] st_wdata;
  output reg cm_free_valid;
  output wire [MDO_SLOT_W-1:0] cm_free_slot;
  output reg cm_queue_valid;
  output reg [MDO_SLOT_W-1:0] cm_queue_slot;
  output wire cm_cancel_valid;
  output wire [MDO_SLOT_W-1:0] cm_cancel_slot;
  output reg cm_cpl_valid;
  output reg [MDO_SCHED_W-1:0] cm_cpl_sched;
  output reg [MDO_VERTEX_W-1:0] cm_cpl_vertex;
  output reg cm_push_valid;
  output reg [REC_W-1:0] cm_push_rec;
  output reg cm_confirm;
  output wire [MDO_PEER_W-1:0] cm_confirm_peer;
  output reg cm_confirm_all;
  output reg cm_walk_valid;
  output wire [MDO_PEER_W-1:0] cm_walk_peer;
  output wire [MDO_SLOT_W-1:0] cm_walk_rslot;
  output wire [MDO_GEN_W-1:0] cm_walk_rgen;
  output reg [MDO_SLOT_W-1:0] cm_walk_head;
  output wire [MDO_SLOT_W-1:0] cm_walk_tail;
  output reg cm_walk_after_valid;
  output reg [REC_W-1:0] cm_walk_after_rec;
  output reg cm_count_up;
  output reg cm_count_down;
  output reg [MDO_SCHED_W-1:0] cm_count_sched;
  output wire cm_post_valid;
  output reg cm_full_valid;
  output reg [MDO_SCHED_W-1:0] cm_full_sched;
  output reg cm_cnt_stale;
  output reg cm_cnt_unmatched;

  wire phase_view = (cm_phase == 2'd2);
  wire phase_commit = (cm_phase == 2'd3);

  // ---------------------------------------------------------------
  // Op fields
  // ---------------------------------------------------------------

  wire [MDO_SOP_W-1:0] op_type = op_b_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];
  wire [MDO_SLOT_W-1:0] op_slot = op_b_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_PEER_W-1:0] op_peer = op_b_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W];
  wire op_any_tag = op_b_rec[MDO_SREC_ANY_TAG_BIT];
  wire op_wild = op_b_rec[MDO_SREC_WILD_BIT];
  wire op_count = op_b_rec[MDO_SREC_COUNT_BIT];
  wire op_by_env = op_b_rec[MDO_SREC_BY_ENV_BIT];
  wire [MDO_SLOT_W-1:0] op_rslot = op_b_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] op_rgen = op_b_rec[MDO_SREC_RGEN_LSB+:MDO_GEN_W];
  wire [MDO_GEN_W-1:0] op_sgen = op_b_rec[MDO_SREC_SGEN_LSB+:MDO_GEN_W];

  wire is_post = (op_type == MDO_SOP_POST);
  wire is_answer = (op_type == MDO_SOP_ANSWER);
  wire is_find = (op_type == MDO_SOP_FIND);
  wire is_take = (op_type == MDO_SOP_TAKE);
  wire is_fin = (op_type == MDO_SOP_FIN);
  wire is_cancel = (op_type == MDO_SOP_CANCEL);
  wire is_step = (op_type == MDO_SOP_STEP);
  wire is_reanswer = (op_type == MDO_SOP_REANSWER);
  wire is_abort_find = (op_type == MDO_SOP_ABORT_FIND);
  wire is_abort_slot = (op_type == MDO_SOP_ABORT_SLOT);
  wire is_seek = (op_type == MDO_SOP_SEEK);

  wire [1:0] op_env_seek = op_b_rec[MDO_SREC_ENV_SEEK_LSB+:2];
  wire [1:0] op_peer_seek = op_b_rec[MDO_SREC_PEER_SEEK_LSB+:2];
  wire [MDO_SLOT_W-1:0] op_env_cursor = op_b_rec[MDO_SREC_ENV_CURSOR_LSB+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] op_peer_cursor = op_b_rec[MDO_SREC_PEER_CURSOR_LSB+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] op_env_passed = op_b_rec[MDO_SREC_ENV_PASSED_LSB+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] op_peer_passed = op_b_rec[MDO_SREC_PEER_PASSED_LSB+:MDO_SLOT_W];

  // ---------------------------------------------------------------
  // View phase: pick the slot, read its word and links
  // ---------------------------------------------------------------

  reg [MDO_SLOT_W-1:0] subject;
  always @(*) begin
    subject = op_slot;
    if (is_answer) begin
      subject = env_view_head;
    end else if (is_abort_find) begin
      subject = sched_view_head;
    end
  end

  always @(*) begin
    st_read_valid = 1'b0;
    st_read_slot = subject;
    env_read_valid = 1'b0;
    env_read_slot = subject;
    peer_read_valid = 1'b0;
    peer_read_slot = subject;
    match_read_valid = 1'b0;
    match_read_slot = subject;
    sched_read_valid = 1'b0;
    sched_read_slot = subject;
    if (phase_view && op_b_valid) begin
      st_read_valid = is_post | (is_answer & env_view_live) | is_take | is_fin | is_step
          | is_reanswer | (is_abort_find & sched_view_live) | is_abort_slot | is_seek;
      env_read_valid = is_answer | is_take | is_fin | is_abort_slot | is_seek;
      peer_read_valid = is_answer | is_take | is_fin | is_abort_slot | is_seek;
      match_read_valid = is_fin | is_step | is_reanswer | is_abort_slot;
      sched_read_valid = is_fin | is_abort_find;
      if (is_fin) begin
        match_read_slot = match_view_head;
      end
      if (is_seek) begin
        env_read_slot  = op_env_cursor;
        peer_read_slot = op_peer_cursor;
      end
    end
  end

  // hold what the commit phase needs
  reg [MDO_SLOT_W-1:0] subject_q;
  reg env_live_q;
  reg [MDO_SLOT_W-1:0] env_head_q;
  reg [MDO_SLOT_W-1:0] env_tail_q;
  reg env_full_q;
  reg peer_live_q;
  reg [MDO_SLOT_W-1:0] peer_head_q;
  reg [MDO_SLOT_W-1:0] peer_tail_q;
  reg peer_full_q;
  reg match_live_q;
  reg [MDO_SLOT_W-1:0] match_head_q;
  reg [MDO_SLOT_W-1:0] match_tail_q;
  reg match_full_q;
  reg sched_live_q;

  always @(posedge clk) begin
    if (phase_view) begin
      subject_q <= subject;
      env_live_q <= env_view_live;
      env_head_q <= env_view_head;
      env_tail_q <= env_view_tail;
      env_full_q <= env_view_full;
      peer_live_q <= peer_view_live;
      peer_head_q <= peer_view_head;
      peer_tail_q <= peer_view_tail;
      peer_full_q <= peer_view_full;
      match_live_q <= match_view_live;
      match_head_q <= match_view_head;
      match_tail_q <= match_view_tail;
      match_full_q <= match_view_full;
      sched_live_q <= sched_view_live;
    end
  end

  // ---------------------------------------------------------------
  // Commit phase
  // ---------------------------------------------------------------

  wire [1:0] word_state = st_rdata[MDO_SSW_STATE_LSB+:2];
  wire [MDO_GEN_W-1:0] word_gen = st_rdata[MDO_SSW_GEN_LSB+:MDO_GEN_W];
  wire [2:0] word_pend = st_rdata[MDO_SSW_PEND_LSB+:3];
  wire word_queued = st_rdata[MDO_SSW_QUEUED_BIT];
  wire [MDO_SLOT_W-1:0] word_rslot = st_rdata[MDO_SSW_RSLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] word_rgen = st_rdata[MDO_SSW_RGEN_LSB+:MDO_GEN_W];
  wire word_any_tag = st_rdata[MDO_SSW_ANY_TAG_BIT];
  wire word_in_env = st_rdata[MDO_SSW_IN_ENV_BIT];
  wire word_in_peer = st_rdata[MDO_SSW_IN_PEER_BIT];
  wire word_in_match = st_rdata[MDO_SSW_IN_MATCH_BIT];
  wire [MDO_SCHED_W-1:0] word_sched = st_rdata[MDO_SSW_SCHED_LSB+:MDO_SCHED_W];
  wire [MDO_PEER_W-1:0] word_peer = st_rdata[MDO_SSW_PEER_LSB+:MDO_PEER_W];
  wire word_unmatched = (word_state == MDO_SST_UNMATCHED);
  wire word_matched = (word_state == MDO_SST_MATCHED);

  wire [MDO_SCHED_W-1:0] desc_sched = op_b_desc[MDO_SDW_SCHED_LSB+:MDO_SCHED_W];

  // the request that a matched slot took, answered again
  /* verilator lint_off UNUSEDSIGNAL */
  function [REC_W-1:0] answer_rec;
    input [DW_W-1:0] desc;
    input [SW_W-1:0] word;
    begin
      answer_rec = {REC_W{1'b0}};
      answer_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = word[MDO_SSW_ANY_TAG_BIT] ? MDO_SOP_FIND :
          MDO_SOP_ANSWER;
      answer_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = word[MDO_SSW_PEER_LSB+:MDO_PEER_W];
      answer_rec[MDO_SREC_COMM_LSB+:MDO_COMM_W] = desc[MDO_SDW_COMM_LSB+:MDO_COMM_W];
      answer_rec[MDO_SREC_RANK_LSB+:MDO_RANK_W] = desc[MDO_SDW_RANK_LSB+:MDO_RANK_W];
      answer_rec[MDO_SREC_TAG_LSB+:MDO_TAG_W] = desc[MDO_SDW_TAG_LSB+:MDO_TAG_W];
      answer_rec[MDO_SREC_ANY_TAG_BIT] = word[MDO_SSW_ANY_TAG_BIT];
      answer_rec[MDO_SREC_WILD_BIT] = word[MDO_SSW_WILD_BIT];
      answer_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W] = word[MDO_SSW_RSLOT_LSB+:MDO_SLOT_W];
      answer_rec[MDO_SREC_RGEN_LSB+:MDO_GEN_W] = word[MDO_SSW_RGEN_LSB+:MDO_GEN_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Advance the reuse count of a freed slot
  function [SW_W-1:0] freed_word;
    input [SW_W-1:0] word;
    begin
      freed_word = {SW_W{1'b0}};
      freed_word[MDO_SSW_STATE_LSB+:2] = MDO_SST_FREE;
      freed_word[MDO_SSW_GEN_LSB+8+:MDO_INCARNATION_W] = word[MDO_SSW_GEN_LSB+8+:MDO_INCARNATION_W];
      freed_word[MDO_SSW_GEN_LSB+:MDO_GEN_COUNT_W] = word[MDO_SSW_GEN_LSB+:MDO_GEN_COUNT_W] + 1'b1;
      freed_word[MDO_SSW_QUEUED_BIT] = word[MDO_SSW_QUEUED_BIT];
    end
  endfunction

  // FIN checks
  wire fin_live = (word_unmatched | word_matched) & (word_gen == op_sgen);
  wire fin_stale = (word_state == MDO_SST_FREE) | (word_gen != op_sgen);
  wire fin_pop = fin_live & word_matched & word_in_match & (word_rslot == op_rslot)
      & match_live_q & (match_head_q == subject_q);
  wire fin_rest_live = fin_pop ? match_link_next_live : match_live_q;
  wire [MDO_SLOT_W-1:0] fin_rest_head = fin_pop ? match_link_next : match_head_q;
  wire fin_reanswer = fin_live & word_matched
      & ((word_peer != op_peer) | (word_rslot != op_rslot) | (word_rgen != op_rgen));

  // Answer checks. The lists of a send found by envelope belong to its own
  // peer, which a request from another peer does not name, so such a send
  // is taken in a second op that reads its keys first.
  wire take_ok = word_unmatched & (op_by_env ? (env_live_q & (env_head_q == subject_q) & word_in_env) :
      (peer_live_q & (peer_head_q == subject_q) & word_in_peer));
  wire answer_other = is_answer & env_live_q & (word_peer != op_peer);
  wire answer_ok = (is_answer & env_live_q & ~answer_other) | (is_take & take_ok);

  // step checks
  wire step_restart = word_matched & word_in_match & (word_rslot == op_rslot) & (word_rgen == op_rgen);
  wire step_unlink = word_in_match & ~step_restart & (word_state == MDO_SST_DONE);

  // Seek checks of one unmatched list: {linked, list op, next state, next
  // cursor}. A cursor past the head counts only while the send passed last
  // is still its prev link, because other seeks and requests change the list
  // between two seeks, and a cursor that has left the list has no live prev
  // link. Otherwise the seek starts again from the head.
  localparam SEEK_W = 1 + 2 + 2 + MDO_SLOT_W;

  function [SEEK_W-1:0] seek_step;
    input [1:0] state;
    input [MDO_SLOT_W-1:0] cursor;
    input [MDO_SLOT_W-1:0] passed;
    input live;
    input full;
    input [MDO_SLOT_W-1:0] head;
    input [MDO_SLOT_W-1:0] tail;
    input later;
    input prev_live;
    input [MDO_SLOT_W-1:0] prev;
    input [MDO_SLOT_W-1:0] next;
    begin
      if (state == MDO_SSEEK_DONE) begin
        seek_step = {1'b0, CM_NONE, MDO_SSEEK_DONE, cursor};
      end else if (!live) begin
        seek_step = {~full, full ? CM_NONE : CM_APPEND, MDO_SSEEK_DONE, cursor};
      end else if (state == MDO_SSEEK_TAIL) begin
        if ((tail == cursor) && !later) begin
          seek_step = {1'b1, CM_APPEND, MDO_SSEEK_DONE, cursor};
        end else if ((tail == cursor) && (head == cursor)) begin
          seek_step = {1'b1, CM_INSERT, MDO_SSEEK_DONE, cursor};
        end else begin
          seek_step = {1'b0, CM_NONE, MDO_SSEEK_HEAD, head};
        end
      end else if ((state == MDO_SSEEK_HEAD) ? (head != cursor) :
          (!prev_live || (prev != passed))) begin
        seek_step = {1'b0, CM_NONE, MDO_SSEEK_HEAD, head};
      end else if (later) begin
        seek_step = {1'b1, CM_INSERT, MDO_SSEEK_DONE, cursor};
      end else if (tail == cursor) begin
        seek_step = {1'b1, CM_APPEND, MDO_SSEEK_DONE, cursor};
      end else begin
        seek_step = {1'b0, CM_NONE, MDO_SSEEK_WALK, next};
      end
    end
  endfunction

  wire [SEEK_W-1:0] env_seek = seek_step(
      op_env_seek,
      op_env_cursor,
      op_env_passed,
      env_live_q,
      env_full_q,
      env_head_q,
      env_tail_q,
      ord_env_later,
      env_link_prev_live,
      env_link_prev,
      env_link_next
  );
  wire [SEEK_W-1:0] peer_seek = seek_step(
      op_peer_seek,
      op_peer_cursor,
      op_peer_passed,
      peer_live_q,
      peer_full_q,
      peer_head_q,
      peer_tail_q,
      ord_peer_later,
      peer_link_prev_live,
      peer_link_prev,
      peer_link_next
  );
  wire env_seek_linked = env_seek[SEEK_W-1];
  wire [1:0] env_seek_op = env_seek[SEEK_W-2-:2];
  wire [1:0] env_seek_state = env_seek[MDO_SLOT_W+:2];
  wire peer_seek_linked = peer_seek[SEEK_W-1];
  wire [1:0] peer_seek_op = peer_seek[SEEK_W-2-:2];
  wire [1:0] peer_seek_state = peer_seek[MDO_SLOT_W+:2];

  // a restarted send whose list holds sends goes to its posting place by seeks
  wire restart_env_seek = env_live_q;
  wire restart_peer_seek = peer_live_q;

  // the next seek of a restarted send
  function [REC_W-1:0] seek_rec;
    input [MDO_SLOT_W-1:0] slot;
    input [MDO_PEER_W-1:0] peer;
    input [1:0] env_state;
    input [MDO_SLOT_W-1:0] env_cursor;
    input [MDO_SLOT_W-1:0] env_passed;
    input [1:0] peer_state;
    input [MDO_SLOT_W-1:0] peer_cursor;
    input [MDO_SLOT_W-1:0] peer_passed;
    begin
      seek_rec = {REC_W{1'b0}};
      seek_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_SEEK;
      seek_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = slot;
      seek_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = peer;
      seek_rec[MDO_SREC_ENV_SEEK_LSB+:2] = env_state;
      seek_rec[MDO_SREC_ENV_CURSOR_LSB+:MDO_SLOT_W] = env_cursor;
      seek_rec[MDO_SREC_PEER_SEEK_LSB+:2] = peer_state;
      seek_rec[MDO_SREC_PEER_CURSOR_LSB+:MDO_SLOT_W] = peer_cursor;
      seek_rec[MDO_SREC_ENV_PASSED_LSB+:MDO_SLOT_W] = env_passed;
      seek_rec[MDO_SREC_PEER_PASSED_LSB+:MDO_SLOT_W] = peer_passed;
    end
  endfunction

  // a finished send whose FIN_ACK has left
  wire done_sent = (word_state == MDO_SST_DONE) & (word_pend == 3'b000);

  // abort checks
  wire abort_held = word_matched & word_in_match & ((word_peer != op_peer) | (word_rslot != op_rslot));
  wire abort_free = (word_unmatched | word_matched) & ~abort_held;

  wire commit = phase_commit & op_b_valid & ~op_b_squash;

  // Count the matched sends whose request came from another peer than their
  // own. While one exists, a FIN or RCV_CANCEL can restart a send of another
  // peer, so its chain holds the requests of every peer, and a request of the
  // send's own peer right behind it sees the restart.
  wire [MDO_PEER_W-1:0] desc_peer = op_b_desc[MDO_SDW_PEER_LSB+:MDO_PEER_W];
  wire cross_take = is_take & take_ok & (word_peer != op_peer);
  wire cross_leave = word_matched & (word_peer != desc_peer)
      & ((is_step & step_restart) | (is_fin & fin_live) | (is_abort_slot & abort_free));
  reg [MDO_SLOT_W:0] cross_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
    end else if (commit && cross_take) begin
      cross_count_q <= cross_count_q + 1'b1;
    end else if (commit && cross_leave) begin
      cross_count_q <= cross_count_q - 1'b1;
    end
  end

  wire cross_live = (cross_count_q != {(MDO_SLOT_W + 1) {1'b0}});

  reg [SW_W-1:0] next_word;
  reg [2:0] pend;
  reg word_write;
  reg full_any;
  reg [MDO_SCHED_W-1:0] full_sched;

  always @(*) begin
    next_word = st_rdata;
    pend = word_pend;
    word_write = 1'b0;
    env_commit_op = CM_NONE;
    peer_commit_op = CM_NONE;
    match_commit_op = CM_NONE;
    sched_commit_op = CM_NONE;
    cm_free_valid = 1'b0;
    cm_push_valid = 1'b0;
    cm_push_rec = answer_rec(op_b_desc, st_rdata);
    cm_confirm = 1'b0;
    cm_confirm_all = 1'b0;
    cm_walk_valid = 1'b0;
    cm_walk_head = match_head_q;
    cm_walk_after_valid = 1'b0;
    cm_walk_after_rec = {REC_W{1'b0}};
    cm_count_up = 1'b0;
    cm_count_down = 1'b0;
    cm_count_sched = word_sched;
    full_any = 1'b0;
    full_sched = word_sched;

    // post
    if (is_post) begin
      next_word = {SW_W{1'b0}};
      next_word[MDO_SSW_STATE_LSB+:2] = MDO_SST_UNMATCHED;
      next_word[MDO_SSW_GEN_LSB+8+:MDO_INCARNATION_W] = csr_incarnation;
      next_word[MDO_SSW_GEN_LSB+:MDO_GEN_COUNT_W] = word_gen[MDO_GEN_COUNT_W-1:0];
      next_word[MDO_SSW_QUEUED_BIT] = word_queued;
      next_word[MDO_SSW_IN_ENV_BIT] = ~env_full_q;
      next_word[MDO_SSW_IN_PEER_BIT] = ~peer_full_q;
      next_word[MDO_SSW_SCHED_LSB+:MDO_SCHED_W] = desc_sched;
      next_word[MDO_SSW_PEER_LSB+:MDO_PEER_W] = op_b_desc[MDO_SDW_PEER_LSB+:MDO_PEER_W];
      pend = MDO_SPEND_SND_RDY;
      word_write = 1'b1;
      env_commit_op = env_full_q ? CM_NONE : CM_APPEND;
      peer_commit_op = peer_full_q ? CM_NONE : CM_APPEND;
      sched_commit_op = CM_APPEND;
      cm_count_up = 1'b1;
      cm_count_sched = desc_sched;
      full_any = env_full_q | peer_full_q;
      full_sched = desc_sched;
    end

    // answer a request, directly or with the head found by a wildcard
    if (answer_ok) begin
      next_word[MDO_SSW_STATE_LSB+:2] = MDO_SST_MATCHED;
      next_word[MDO_SSW_RSLOT_LSB+:MDO_SLOT_W] = op_rslot;
      next_word[MDO_SSW_RGEN_LSB+:MDO_GEN_W] = op_rgen;
      next_word[MDO_SSW_ANY_TAG_BIT] = op_any_tag;
      next_word[MDO_SSW_WILD_BIT] = op_wild;
      next_word[MDO_SSW_IN_ENV_BIT] = 1'b0;
      next_word[MDO_SSW_IN_PEER_BIT] = 1'b0;
      next_word[MDO_SSW_IN_MATCH_BIT] = ~match_full_q;
      next_word[MDO_SSW_PEER_LSB+:MDO_PEER_W] = op_peer;
      pend = word_pend | (op_wild ? MDO_SPEND_SND_RDY : MDO_SPEND_ACK);
      word_write = 1'b1;
      env_commit_op = word_in_env ? CM_UNLINK : CM_NONE;
      peer_commit_op = word_in_peer ? CM_UNLINK : CM_NONE;
      match_commit_op = match_full_q ? CM_NONE : CM_APPEND;
      full_any = match_full_q;
    end

    // a wildcard found its head: take it in a second op
    if (is_find && peer_live_q) begin
      cm_push_valid = 1'b1;
      cm_push_rec = op_b_rec;
      cm_push_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_TAKE;
      cm_push_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = peer_head_q;
      cm_confirm = 1'b1;
    end

    // a send of another peer answers in a second op, with every other op held
    if (answer_other) begin
      cm_push_valid = 1'b1;
      cm_push_rec = op_b_rec;
      cm_push_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_TAKE;
      cm_push_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = subject_q;
      cm_push_rec[MDO_SREC_BY_ENV_BIT] = 1'b1;
      cm_confirm = 1'b1;
      cm_confirm_all = 1'b1;
    end

    // the head moved before the take, so look again
    if (is_take && !take_ok) begin
      cm_push_valid = 1'b1;
      cm_push_rec = op_b_rec;
      cm_push_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = op_by_env ? MDO_SOP_ANSWER : MDO_SOP_FIND;
    end

    // finish
    if (is_fin) begin
      if (fin_live) begin
        next_word[MDO_SSW_STATE_LSB+:2] = MDO_SST_DONE;
        next_word[MDO_SSW_RSLOT_LSB+:MDO_SLOT_W] = op_rslot;
        next_word[MDO_SSW_RGEN_LSB+:MDO_GEN_W] = op_rgen;
        next_word[MDO_SSW_ANY_TAG_BIT] = 1'b0;
        next_word[MDO_SSW_WILD_BIT] = 1'b0;
        next_word[MDO_SSW_IN_ENV_BIT] = 1'b0;
        next_word[MDO_SSW_IN_PEER_BIT] = 1'b0;
        next_word[MDO_SSW_IN_MATCH_BIT] = word_in_match & ~fin_pop;
        next_word[MDO_SSW_PEER_LSB+:MDO_PEER_W] = op_peer;
        pend = MDO_SPEND_FIN_ACK;
        word_write = 1'b1;
        env_commit_op = (word_unmatched & word_in_env) ? CM_UNLINK : CM_NONE;
        peer_commit_op = (word_unmatched & word_in_peer) ? CM_UNLINK : CM_NONE;
        sched_commit_op = CM_UNLINK;
      end
      if (fin_pop) begin
        match_commit_op = CM_UNLINK;
      end
      cm_walk_head = fin_rest_head;
      cm_walk_valid = fin_rest_live;
      cm_walk_after_valid = fin_reanswer;
      cm_walk_after_rec = answer_rec(op_b_desc, st_rdata);
      cm_walk_after_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_REANSWER;
      cm_walk_after_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = subject_q;
      cm_walk_after_rec[MDO_SREC_ANY_TAG_BIT] = word_any_tag;
      cm_push_valid = fin_reanswer & ~fin_rest_live;
      cm_push_rec = cm_walk_after_rec;
      cm_confirm = fin_rest_live | fin_reanswer;
      cm_confirm_all = (fin_rest_live & cross_live) | fin_reanswer;
    end

    // cancel of a receive that left the matcher
    if (is_cancel && match_live_q) begin
      cm_walk_valid = 1'b1;
      cm_confirm = 1'b1;
      cm_confirm_all = cross_live;
    end

    // one send of a walk: restart it, or unlink a finished one
    if (is_step) begin
      if (step_restart) begin
        next_word[MDO_SSW_STATE_LSB+:2] = MDO_SST_UNMATCHED;
        next_word[MDO_SSW_IN_ENV_BIT] = ~env_full_q & ~restart_env_seek;
        next_word[MDO_SSW_IN_PEER_BIT] = ~peer_full_q & ~restart_peer_seek;
        next_word[MDO_SSW_IN_MATCH_BIT] = 1'b0;
        next_word[MDO_SSW_PEER_LSB+:MDO_PEER_W] = op_b_desc[MDO_SDW_PEER_LSB+:MDO_PEER_W];
        pend = (word_pend & ~MDO_SPEND_ACK) | MDO_SPEND_SND_RDY;
        word_write = 1'b1;
        env_commit_op = (env_full_q | restart_env_seek) ? CM_NONE : CM_APPEND;
        peer_commit_op = (peer_full_q | restart_peer_seek) ? CM_NONE : CM_APPEND;
        match_commit_op = CM_UNLINK;
        full_any = env_full_q | peer_full_q;
        cm_push_valid = restart_env_seek | restart_peer_seek;
        cm_push_rec = seek_rec(
          subject_q,
          op_peer,
          restart_env_seek ? MDO_SSEEK_TAIL : MDO_SSEEK_DONE,
          env_tail_q,
          env_tail_q,
          restart_peer_seek ? MDO_SSEEK_TAIL : MDO_SSEEK_DONE,
          peer_tail_q,
          peer_tail_q
        );
      end
      if (step_unlink) begin
        next_word[MDO_SSW_IN_MATCH_BIT] = 1'b0;
        word_write = 1'b1;
        match_commit_op = CM_UNLINK;
        if (done_sent) begin
          next_word = freed_word(st_rdata);
          cm_free_valid = 1'b1;
          cm_count_down = 1'b1;
        end
      end
    end

    // One seek of a restarted send in each of its unmatched lists. A request
    // of another peer can take the send from the list it has joined already,
    // and the seek then ends.
    if (is_seek && word_unmatched) begin
      next_word[MDO_SSW_IN_ENV_BIT] = word_in_env | env_seek_linked;
      next_word[MDO_SSW_IN_PEER_BIT] = word_in_peer | peer_seek_linked;
      word_write = 1'b1;
      env_commit_op = env_seek_op;
      peer_commit_op = peer_seek_op;
      full_any = ((op_env_seek != MDO_SSEEK_DONE) & ~env_live_q & env_full_q)
          | ((op_peer_seek != MDO_SSEEK_DONE) & ~peer_live_q & peer_full_q);
      cm_push_valid = (env_seek_state != MDO_SSEEK_DONE) | (peer_seek_state != MDO_SSEEK_DONE);
      cm_push_rec = seek_rec(
        subject_q,
        op_peer,
        env_seek_state,
        env_seek[MDO_SLOT_W-1:0],
        op_env_cursor,
        peer_seek_state,
        peer_seek[MDO_SLOT_W-1:0],
        op_peer_cursor
      );
    end

    // a finished send leaves the list of the request it took, which is
    // then answered again
    if (is_reanswer) begin
      if (word_in_match) begin
        next_word[MDO_SSW_IN_MATCH_BIT] = 1'b0;
        word_write = 1'b1;
        match_commit_op = CM_UNLINK;
        if (done_sent) begin
          next_word = freed_word(st_rdata);
          cm_free_valid = 1'b1;
          cm_count_down = 1'b1;
        end
      end
      cm_push_valid = 1'b1;
      cm_push_rec = op_b_rec;
      cm_push_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = op_any_tag ? MDO_SOP_FIND : MDO_SOP_ANSWER;
      cm_push_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = {MDO_SLOT_W{1'b0}};
      cm_push_rec[MDO_SREC_COUNT_BIT] = 1'b0;
    end

    // abort: take a slot off the schedule's list, then free it
    if (is_abort_find && sched_live_q) begin
      sched_commit_op = CM_UNLINK;
      cm_push_valid = 1'b1;
      cm_push_rec = {REC_W{1'b0}};
      cm_push_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_ABORT_SLOT;
      cm_push_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = subject_q;
      cm_push_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = word_peer;
      cm_push_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W] = word_rslot;
      cm_confirm = 1'b1;
      cm_confirm_all = 1'b1;
    end

    if (is_abort_slot) begin
      if (abort_free) begin
        next_word = freed_word(st_rdata);
        pend = 3'b000;
        word_write = 1'b1;
        env_commit_op = (word_unmatched & word_in_env) ? CM_UNLINK : CM_NONE;
        peer_commit_op = (word_unmatched & word_in_peer) ? CM_UNLINK : CM_NONE;
        match_commit_op = (word_matched & word_in_match) ? CM_UNLINK : CM_NONE;
        cm_free_valid = 1'b1;
        cm_count_down = 1'b1;
        cm_push_valid = word_matched;
      end
      if (abort_held) begin
        cm_push_valid = 1'b1;
        cm_push_rec = op_b_rec;
        cm_push_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = word_peer;
        cm_push_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W] = word_rslot;
      end
    end

    // pending work and its queue bit
    next_word[MDO_SSW_PEND_LSB+:3] = pend;
    if (pend != 3'b000) begin
      next_word[MDO_SSW_QUEUED_BIT] = 1'b1;
    end

    // nothing leaves a squashed op
    if (!commit) begin
      word_write = 1'b0;
      env_commit_op = CM_NONE;
      peer_commit_op = CM_NONE;
      match_commit_op = CM_NONE;
      sched_commit_op = CM_NONE;
      cm_free_valid = 1'b0;
      cm_push_valid = 1'b0;
      cm_confirm = 1'b0;
      cm_walk_valid = 1'b0;
      cm_count_up = 1'b0;
      cm_count_down = 1'b0;
      full_any = 1'b0;
    end
  end

  always @(*) begin
    st_write_valid = word_write;
    st_wdata = next_word;
  end

  // a word write that cancels the slot's SND_RDY or ACK, or records SND_RDY again
  assign cm_cancel_valid = word_write & ((is_fin & fin_live) | (is_step & step_restart)
      | (is_abort_slot & abort_free) | (answer_ok & op_wild));

  assign st_write_slot = subject_q;
  assign cm_free_slot = subject_q;
  assign cm_cancel_slot = subject_q;
  assign env_commit_slot = subject_q;
  assign peer_commit_slot = subject_q;
  assign match_commit_slot = subject_q;
  assign sched_commit_slot = subject_q;
  assign cm_confirm_peer = op_peer;
  assign cm_walk_peer = op_peer;
  assign cm_walk_rslot = op_rslot;
  assign cm_walk_rgen = op_rgen;
  assign cm_walk_tail = match_tail_q;
  assign cm_post_valid = cm_count_up;

  // ---------------------------------------------------------------
  // Registered results
  // ---------------------------------------------------------------

  wire queue_new = word_write & (next_word[MDO_SSW_PEND_LSB+:3] != 3'b000) & ~word_queued;
  wire fin_done = commit & is_fin & fin_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_queue_valid <= 1'b0;
      cm_cpl_valid <= 1'b0;
      cm_full_valid <= 1'b0;
      cm_cnt_stale <= 1'b0;
      cm_cnt_unmatched <= 1'b0;
    end else begin
      cm_queue_valid <= queue_new;
      cm_cpl_valid <= fin_done;
      cm_full_valid <= full_any;
      cm_cnt_stale <= commit & is_fin & fin_stale;
      cm_cnt_unmatched <= commit & op_count
          & ((is_answer & ~env_live_q) | (is_find & ~peer_live_q));
    end
  end

  always @(posedge clk) begin
    cm_queue_slot <= subject_q;
    cm_cpl_sched  <= desc_sched;
    cm_cpl_vertex <= op_b_desc[MDO_SDW_VERTEX_LSB+:MDO_VERTEX_W];
    cm_full_sched <= full_sched;
  end

endmodule
