// Send protocol engine

module mdo_send (
    clk,
    rst_n,
    csr_incarnation,
    snd_init_done,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_snd_msg_peer,
    snd_ctl_valid,
    xp_snd_ctl_ready,
    snd_ctl_peer,
    snd_ctl_sched,
    snd_ctl_data,
    snd_ctl_run,
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    snd_cpl_sched,
    snd_cpl_vertex,
    abt_aborting,
    hq_run_number,
    snd_busy,
    snd_abort_valid,
    snd_abort_sched,
    snd_abort_error,
    snd_cnt_stale,
    snd_cnt_unmatched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  output wire snd_init_done;
  input wire dsp_snd_valid;
  output wire snd_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_snd_desc;
  input wire xp_snd_msg_valid;
  output wire snd_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  input wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  output wire snd_ctl_valid;
  input wire xp_snd_ctl_ready;
  output wire [MDO_PEER_W-1:0] snd_ctl_peer;
  output wire [MDO_SCHED_W-1:0] snd_ctl_sched;
  output wire [MDO_CTL_DATA_W-1:0] snd_ctl_data;
  output wire [MDO_RUN_W-1:0] snd_ctl_run;
  output wire snd_cpl_valid;
  input wire rsv_snd_cpl_ready;
  output wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  output wire [MDO_SCHED_COUNT-1:0] snd_busy;
  output wire snd_abort_valid;
  output wire [MDO_SCHED_W-1:0] snd_abort_sched;
  output wire [MDO_ERR_W-1:0] snd_abort_error;
  output wire snd_cnt_stale;
  output wire snd_cnt_unmatched;

  localparam REC_W = MDO_SREC_W;
  localparam DW_W = MDO_SDW_W;
  localparam SW_W = MDO_SSW_W;

  // index keys
  localparam ENV_KEY_W = MDO_COMM_W + MDO_RANK_W + MDO_TAG_W;
  localparam PEER_KEY_W = MDO_COMM_W + MDO_PEER_W;
  localparam MATCH_KEY_W = MDO_PEER_W + MDO_SLOT_W;

  // phases of the four-cycle issue window
  localparam PH_ISSUE = 2'd0;
  localparam PH_DESC = 2'd1;
  localparam PH_VIEW = 2'd2;
  localparam PH_COMMIT = 2'd3;

  // ---------------------------------------------------------------
  // Phase counter and the clearing sweep after reset
  // ---------------------------------------------------------------

  reg [1:0] snd_phase_q;
  reg init_active_q;
  reg [MDO_SLOT_W-1:0] init_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_phase_q   <= PH_ISSUE;
      init_active_q <= 1'b1;
      init_index_q  <= {MDO_SLOT_W{1'b0}};
    end else begin
      snd_phase_q <= snd_phase_q + 1'b1;
      if (init_active_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == MDO_SLOT_COUNT[MDO_SLOT_W-1:0] - 1'b1) begin
          init_active_q <= 1'b0;
        end
      end
    end
  end

  wire phase_view = (snd_phase_q == PH_VIEW);

  wire env_init_done;
  wire peer_init_done;
  wire match_init_done;
  wire sched_init_done;
  wire engine_ready = ~init_active_q & env_init_done & peer_init_done & match_init_done
      & sched_init_done;
  assign snd_init_done = engine_ready;

  // ---------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------

  wire [MDO_SCHED_COUNT-1:0] sched_occupied;
  wire [MDO_SLOT_W:0] stack_count_q;
  wire [3:0] cpl_count;
  wire iss_prefetch_valid;
  wire [MDO_SLOT_W-1:0] iss_prefetch_slot;
  wire guess_valid;
  wire guess_exact;
  wire [MDO_SLOT_W-1:0] guess_slot;
  wire iss_post_write;
  wire [MDO_SLOT_W-1:0] iss_post_slot;
  wire iss_pop;
  wire [MDO_SLOT_W-1:0] stack_top;
  reg [DW_W-1:0] desc_data_q;
  reg [DW_W-1:0] desc_second_q;
  wire [DW_W-1:0] iss_a_desc;
  wire op_a_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_W-1:0] op_a_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DW_W-1:0] op_a_desc;
  wire op_b_valid;
  wire [REC_W-1:0] op_b_rec;
  wire [DW_W-1:0] op_b_desc;
  wire op_b_squash;
  wire cm_push_valid;
  wire [REC_W-1:0] cm_push_rec;
  wire cm_confirm;
  wire [MDO_PEER_W-1:0] cm_confirm_peer;
  wire cm_confirm_all;
  wire cm_walk_valid;
  wire [MDO_PEER_W-1:0] cm_walk_peer;
  wire [MDO_SLOT_W-1:0] cm_walk_rslot;
  wire [MDO_GEN_W-1:0] cm_walk_rgen;
  wire [MDO_SLOT_W-1:0] cm_walk_head;
  wire [MDO_SLOT_W-1:0] cm_walk_tail;
  wire cm_walk_after_valid;
  wire [REC_W-1:0] cm_walk_after_rec;
  wire wk_read_valid;
  wire [MDO_SLOT_W-1:0] wk_read_slot;
  wire wk_next_live;
  wire [MDO_SLOT_W-1:0] wk_next;
  wire iss_chain_active;
  /* verilator lint_off UNUSEDSIGNAL */
  wire iss_walk_active;
  wire [MDO_SLOT_W-1:0] iss_walk_rslot;
  wire [MDO_GEN_W-1:0] iss_walk_rgen;
  /* verilator lint_on UNUSEDSIGNAL */
  wire iss_replay_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_W-1:0] iss_replay_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MDO_SCHED_COUNT-1:0] iss_busy;

  mdo_send_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .iss_phase(snd_phase_q),
      .iss_enable(engine_ready),
      .xp_snd_msg_valid(xp_snd_msg_valid),
      .snd_msg_ready(snd_msg_ready),
      .xp_snd_msg_data(xp_snd_msg_data),
      .xp_snd_msg_peer(xp_snd_msg_peer),
      .dsp_snd_valid(dsp_snd_valid),
      .snd_dsp_ready(snd_dsp_ready),
      .dsp_snd_desc(dsp_snd_desc),
      .abt_aborting(abt_aborting),
      .hq_run_number(hq_run_number),
      .iss_sched_occupied(sched_occupied),
      .iss_free_count(stack_count_q),
      .iss_cpl_count(cpl_count),
      .iss_prefetch_valid(iss_prefetch_valid),
      .iss_prefetch_slot(iss_prefetch_slot),
      .iss_guess_valid(guess_valid),
      .iss_guess_exact(guess_exact),
      .iss_guess_slot(guess_slot),
      .iss_post_write(iss_post_write),
      .iss_post_slot(iss_post_slot),
      .iss_pop(iss_pop),
      .iss_stack_slot(stack_top),
      .iss_desc_rdata(desc_data_q),
      .iss_desc_second(desc_second_q),
      .iss_a_desc(iss_a_desc),
      .op_a_valid(op_a_valid),
      .op_a_rec(op_a_rec),
      .op_a_desc(op_a_desc),
      .op_b_valid(op_b_valid),
      .op_b_rec(op_b_rec),
      .op_b_desc(op_b_desc),
      .op_b_squash(op_b_squash),
      .cm_push_valid(cm_push_valid),
      .cm_push_rec(cm_push_rec),
      .cm_confirm(cm_confirm),
      .cm_confirm_peer(cm_confirm_peer),
      .cm_confirm_all(cm_confirm_all),
      .cm_walk_valid(cm_walk_valid),
      .cm_walk_peer(cm_walk_peer),
      .cm_walk_rslot(cm_walk_rslot),
      .cm_walk_rgen(cm_walk_rgen),
      .cm_walk_head(cm_walk_head),
      .cm_walk_tail(cm_walk_tail),
      .cm_walk_after_valid(cm_walk_after_valid),
      .cm_walk_after_rec(cm_walk_after_rec),
      .wk_read_valid(wk_read_valid),
      .wk_read_slot(wk_read_slot),
      .wk_next_live(wk_next_live),
      .wk_next(wk_next),
      .iss_chain_active(iss_chain_active),
      .iss_walk_active(iss_walk_active),
      .iss_walk_rslot(iss_walk_rslot),
      .iss_walk_rgen(iss_walk_rgen),
      .iss_replay_valid(iss_replay_valid),
      .iss_replay_rec(iss_replay_rec),
      .iss_busy(iss_busy)
  );

  // ---------------------------------------------------------------
  // List requests in the descriptor phase
  // ---------------------------------------------------------------

  wire [MDO_SOP_W-1:0] a_type = op_a_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];
  wire a_post = (a_type == MDO_SOP_POST);
  wire a_answer = (a_type == MDO_SOP_ANSWER);
  wire a_find = (a_type == MDO_SOP_FIND);
  wire a_take = (a_type == MDO_SOP_TAKE);
  wire a_fin = (a_type == MDO_SOP_FIN);
  wire a_cancel = (a_type == MDO_SOP_CANCEL);
  wire a_step = (a_type == MDO_SOP_STEP);
  wire a_reanswer = (a_type == MDO_SOP_REANSWER);
  wire a_abort_find = (a_type == MDO_SOP_ABORT_FIND);
  wire a_abort_slot = (a_type == MDO_SOP_ABORT_SLOT);
  wire a_seek = (a_type == MDO_SOP_SEEK);

  // a post brings its own descriptor, other ops their slot's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DW_W-1:0] a_desc = iss_a_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MDO_COMM_W-1:0] a_rec_comm = op_a_rec[MDO_SREC_COMM_LSB+:MDO_COMM_W];
  wire [MDO_PEER_W-1:0] a_rec_peer = op_a_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W];
  wire [MDO_SLOT_W-1:0] a_rec_rslot = op_a_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W];
  wire [MDO_COMM_W-1:0] a_desc_comm = a_desc[MDO_SDW_COMM_LSB+:MDO_COMM_W];
  wire [MDO_PEER_W-1:0] a_desc_peer = a_desc[MDO_SDW_PEER_LSB+:MDO_PEER_W];

  wire env_req_valid = op_a_valid
      & (a_post | a_answer | a_take | a_fin | a_step | a_abort_slot | a_seek);
  wire env_req_insert = a_post | a_step | a_seek;
  wire [ENV_KEY_W-1:0] env_req_key = a_answer ? {
    a_rec_comm, op_a_rec[MDO_SREC_RANK_LSB+:MDO_RANK_W], op_a_rec[MDO_SREC_TAG_LSB+:MDO_TAG_W]
  } : {
    a_desc_comm, a_desc[MDO_SDW_RANK_LSB+:MDO_RANK_W], a_desc[MDO_SDW_TAG_LSB+:MDO_TAG_W]
  };

  wire peer_req_valid = op_a_valid
      & (a_post | a_answer | a_find | a_take | a_fin | a_step | a_abort_slot | a_seek);
  wire peer_req_insert = a_post | a_step | a_seek;
  wire [PEER_KEY_W-1:0] peer_req_key = (a_answer | a_find) ? {a_rec_comm, a_rec_peer} :
      {a_desc_comm, a_desc_peer};

  wire match_req_valid = op_a_valid
      & (a_answer | a_take | a_fin | a_cancel | a_step | a_reanswer | a_abort_slot);
  wire match_req_insert = a_answer | a_take;
  wire [MATCH_KEY_W-1:0] match_req_key = {a_rec_peer, a_rec_rslot};

  wire sched_req_valid = op_a_valid & (a_post | a_fin | a_abort_find);
  wire [MDO_SCHED_W-1:0] sched_req_key = a_fin ? a_desc[MDO_SDW_SCHED_LSB+:MDO_SCHED_W] :
      op_a_rec[MDO_SREC_SCHED_LSB+:MDO_SCHED_W];

  // ---------------------------------------------------------------
  // Lists: unmatched by envelope and by peer, matched, schedule
  // ---------------------------------------------------------------

  wire env_view_live;
  wire [MDO_SLOT_W-1:0] env_view_head;
  wire [MDO_SLOT_W-1:0] env_view_tail;
  wire env_view_full;
  wire env_link_prev_live;
  wire [MDO_SLOT_W-1:0] env_link_prev;
  wire [MDO_SLOT_W-1:0] env_link_next;
  wire env_read_valid;
  wire [MDO_SLOT_W-1:0] env_read_slot;
  wire [1:0] env_commit_op;
  wire [MDO_SLOT_W-1:0] env_commit_slot;
  wire peer_view_live;
  wire [MDO_SLOT_W-1:0] peer_view_head;
  wire [MDO_SLOT_W-1:0] peer_view_tail;
  wire peer_view_full;
  wire peer_link_prev_live;
  wire [MDO_SLOT_W-1:0] peer_link_prev;
  wire [MDO_SLOT_W-1:0] peer_link_next;
  wire peer_read_valid;
  wire [MDO_SLOT_W-1:0] peer_read_slot;
  wire [1:0] peer_commit_op;
  wire [MDO_SLOT_W-1:0] peer_commit_slot;
  wire match_view_live;
  wire [MDO_SLOT_W-1:0] match_view_head;
  wire [MDO_SLOT_W-1:0] match_view_tail;
  wire match_view_full;
  wire match_link_next_live;
  wire [MDO_SLOT_W-1:0] match_link_next;
  wire match_read_valid;
  wire [MDO_SLOT_W-1:0] match_read_slot;
  wire [1:0] match_commit_op;
  wire [MDO_SLOT_W-1:0] match_commit_slot;
  wire sched_view_live;
  wire [MDO_SLOT_W-1:0] sched_view_head;
  wire sched_read_valid;
  wire [MDO_SLOT_W-1:0] sched_read_slot;
  wire [1:0] sched_commit_op;
  wire [MDO_SLOT_W-1:0] sched_commit_slot;

  // Outputs that one list or another leaves unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire env_view_hit;
  wire env_link_next_live;
  wire env_walk_next_live;
  wire [MDO_SLOT_W-1:0] env_walk_next;
  wire [MDO_SCHED_COUNT-1:0] env_occupied;
  wire peer_view_hit;
  wire peer_link_next_live;
  wire peer_walk_next_live;
  wire [MDO_SLOT_W-1:0] peer_walk_next;
  wire [MDO_SCHED_COUNT-1:0] peer_occupied;
  wire match_view_hit;
  wire match_link_prev_live;
  wire [MDO_SLOT_W-1:0] match_link_prev;
  wire [MDO_SCHED_COUNT-1:0] match_occupied;
  wire sched_view_hit;
  wire [MDO_SLOT_W-1:0] sched_view_tail;
  wire sched_view_full;
  wire sched_link_prev_live;
  wire [MDO_SLOT_W-1:0] sched_link_prev;
  wire sched_link_next_live;
  wire [MDO_SLOT_W-1:0] sched_link_next;
  wire sched_walk_next_live;
  wire [MDO_SLOT_W-1:0] sched_walk_next;
  /* verilator lint_on UNUSEDSIGNAL */

  mdo_send_list #(
      .KEY_W(ENV_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_env_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_phase(snd_phase_q),
      .lst_init_done(env_init_done),
      .lst_req_valid(env_req_valid),
      .lst_req_insert(env_req_insert),
      .lst_req_key(env_req_key),
      .lst_view_hit(env_view_hit),
      .lst_view_live(env_view_live),
      .lst_view_head(env_view_head),
      .lst_view_tail(env_view_tail),
      .lst_view_full(env_view_full),
      .lst_read_valid(env_read_valid),
      .lst_read_slot(env_read_slot),
      .lst_link_prev_live(env_link_prev_live),
      .lst_link_prev(env_link_prev),
      .lst_link_next_live(env_link_next_live),
      .lst_link_next(env_link_next),
      .lst_commit_op(env_commit_op),
      .lst_commit_slot(env_commit_slot),
      .lst_walk_valid(1'b0),
      .lst_walk_slot({MDO_SLOT_W{1'b0}}),
      .lst_walk_next_live(env_walk_next_live),
      .lst_walk_next(env_walk_next),
      .lst_occupied(env_occupied)
  );

  mdo_send_list #(
      .KEY_W(PEER_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_peer_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_phase(snd_phase_q),
      .lst_init_done(peer_init_done),
      .lst_req_valid(peer_req_valid),
      .lst_req_insert(peer_req_insert),
      .lst_req_key(peer_req_key),
      .lst_view_hit(peer_view_hit),
      .lst_view_live(peer_view_live),
      .lst_view_head(peer_view_head),
      .lst_view_tail(peer_view_tail),
      .lst_view_full(peer_view_full),
      .lst_read_valid(peer_read_valid),
      .lst_read_slot(peer_read_slot),
      .lst_link_prev_live(peer_link_prev_live),
      .lst_link_prev(peer_link_prev),
      .lst_link_next_live(peer_link_next_live),
      .lst_link_next(peer_link_next),
      .lst_commit_op(peer_commit_op),
      .lst_commit_slot(peer_commit_slot),
      .lst_walk_valid(1'b0),
      .lst_walk_slot({MDO_SLOT_W{1'b0}}),
      .lst_walk_next_live(peer_walk_next_live),
      .lst_walk_next(peer_walk_next),
      .lst_occupied(peer_occupied)
  );

  mdo_send_list #(
      .KEY_W(MATCH_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_match_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_phase(snd_phase_q),
      .lst_init_done(match_init_done),
      .lst_req_valid(match_req_valid),
      .lst_req_insert(match_req_insert),
      .lst_req_key(match_req_key),
      .lst_view_hit(match_view_hit),
      .lst_view_live(match_view_live),
      .lst_view_head(match_view_head),
      .lst_view_tail(match_view_tail),
      .lst_view_full(match_view_full),
      .lst_read_valid(match_read_valid),
      .lst_read_slot(match_read_slot),
      .lst_link_prev_live(match_link_prev_live),
      .lst_link_prev(match_link_prev),
      .lst_link_next_live(match_link_next_live),
      .lst_link_next(match_link_next),
      .lst_commit_op(match_commit_op),
      .lst_commit_slot(match_commit_slot),
      .lst_walk_valid(wk_read_valid),
      .lst_walk_slot(wk_read_slot),
      .lst_walk_next_live(wk_next_live),
      .lst_walk_next(wk_next),
      .lst_occupied(match_occupied)
  );

  mdo_send_list #(
      .KEY_W(MDO_SCHED_W),
      .DIRECT(1),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_sched_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_phase(snd_phase_q),
      .lst_init_done(sched_init_done),
      .lst_req_valid(sched_req_valid),
      .lst_req_insert(1'b0),
      .lst_req_key(sched_req_key),
      .lst_view_hit(sched_view_hit),
      .lst_view_live(sched_view_live),
      .lst_view_head(sched_view_head),
      .lst_view_tail(sched_view_tail),
      .lst_view_full(sched_view_full),
      .lst_read_valid(sched_read_valid),
      .lst_read_slot(sched_read_slot),
      .lst_link_prev_live(sched_link_prev_live),
      .lst_link_prev(sched_link_prev),
      .lst_link_next_live(sched_link_next_live),
      .lst_link_next(sched_link_next),
      .lst_commit_op(sched_commit_op),
      .lst_commit_slot(sched_commit_slot),
      .lst_walk_valid(1'b0),
      .lst_walk_slot({MDO_SLOT_W{1'b0}}),
      .lst_walk_next_live(sched_walk_next_live),
      .lst_walk_next(sched_walk_next),
      .lst_occupied(sched_occupied)
  );

  // ---------------------------------------------------------------
  // Slot read and commit
  // ---------------------------------------------------------------

  wire st_read_valid;
  wire [MDO_SLOT_W-1:0] st_read_slot;
  wire [SW_W-1:0] st_rdata;
  wire st_write_valid;
  wire [MDO_SLOT_W-1:0] st_write_slot;
  wire [SW_W-1:0] st_wdata;
  wire cm_free_valid;
  wire [MDO_SLOT_W-1:0] cm_free_slot;
  wire cm_queue_valid;
  wire [MDO_SLOT_W-1:0] cm_queue_slot;
  wire cm_cancel_valid;
  wire [MDO_SLOT_W-1:0] cm_cancel_slot;
  wire cm_cpl_valid;
  wire [MDO_SCHED_W-1:0] cm_cpl_sched;
  wire [MDO_VERTEX_W-1:0] cm_cpl_vertex;
  wire cm_count_up;
  wire cm_count_down;
  wire [MDO_SCHED_W-1:0] cm_count_sched;
  wire cm_post_valid;
  wire ord_env_later;
  wire ord_peer_later;
  wire cm_full_valid;
  wire [MDO_SCHED_W-1:0] cm_full_sched;
  wire cm_cnt_stale;
  wire cm_cnt_unmatched;

  mdo_send_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cm_phase(snd_phase_q),
      .csr_incarnation(csr_incarnation),
      .op_b_valid(op_b_valid),
      .op_b_rec(op_b_rec),
      .op_b_desc(op_b_desc),
      .op_b_squash(op_b_squash),
      .env_view_live(env_view_live),
      .env_view_head(env_view_head),
      .env_view_tail(env_view_tail),
      .env_view_full(env_view_full),
      .env_link_prev_live(env_link_prev_live),
      .env_link_prev(env_link_prev),
      .env_link_next(env_link_next),
      .env_read_valid(env_read_valid),
      .env_read_slot(env_read_slot),
      .env_commit_op(env_commit_op),
      .env_commit_slot(env_commit_slot),
      .peer_view_live(peer_view_live),
      .peer_view_head(peer_view_head),
      .peer_view_tail(peer_view_tail),
      .peer_view_full(peer_view_full),
      .peer_link_prev_live(peer_link_prev_live),
      .peer_link_prev(peer_link_prev),
      .peer_link_next(peer_link_next),
      .peer_read_valid(peer_read_valid),
      .peer_read_slot(peer_read_slot),
      .peer_commit_op(peer_commit_op),
      .peer_commit_slot(peer_commit_slot),
      .match_view_live(match_view_live),
      .match_view_head(match_view_head),
      .match_view_tail(match_view_tail),
      .match_view_full(match_view_full),
      .match_link_next_live(match_link_next_live),
      .match_link_next(match_link_next),
      .match_read_valid(match_read_valid),
      .match_read_slot(match_read_slot),
      .match_commit_op(match_commit_op),
      .match_commit_slot(match_commit_slot),
      .sched_view_live(sched_view_live),
      .sched_view_head(sched_view_head),
      .sched_read_valid(sched_read_valid),
      .sched_read_slot(sched_read_slot),
      .sched_commit_op(sched_commit_op),
      .sched_commit_slot(sched_commit_slot),
      .ord_env_later(ord_env_later),
      .ord_peer_later(ord_peer_later),
      .st_read_valid(st_read_valid),
      .st_read_slot(st_read_slot),
      .st_rdata(st_rdata),
      .st_write_valid(st_write_valid),
      .st_write_slot(st_write_slot),
      .st_wdata(st_wdata),
      .cm_free_valid(cm_free_valid),
      .cm_free_slot(cm_free_slot),
      .cm_queue_valid(cm_queue_valid),
      .cm_queue_slot(cm_queue_slot),
      .cm_cancel_valid(cm_cancel_valid),
      .cm_cancel_slot(cm_cancel_slot),
      .cm_cpl_valid(cm_cpl_valid),
      .cm_cpl_sched(cm_cpl_sched),
      .cm_cpl_vertex(cm_cpl_vertex),
      .cm_push_valid(cm_push_valid),
      .cm_push_rec(cm_push_rec),
      .cm_confirm(cm_confirm),
      .cm_confirm_peer(cm_confirm_peer),
      .cm_confirm_all(cm_confirm_all),
      .cm_walk_valid(cm_walk_valid),
      .cm_walk_peer(cm_walk_peer),
      .cm_walk_rslot(cm_walk_rslot),
      .cm_walk_rgen(cm_walk_rgen),
      .cm_walk_head(cm_walk_head),
      .cm_walk_tail(cm_walk_tail),
      .cm_walk_after_valid(cm_walk_after_valid),
      .cm_walk_after_rec(cm_walk_after_rec),
      .cm_count_up(cm_count_up),
      .cm_count_down(cm_count_down),
      .cm_count_sched(cm_count_sched),
      .cm_post_valid(cm_post_valid),
      .cm_full_valid(cm_full_valid),
      .cm_full_sched(cm_full_sched),
      .cm_cnt_stale(cm_cnt_stale),
      .cm_cnt_unmatched(cm_cnt_unmatched)
  );

  // ---------------------------------------------------------------
  // Posting order of restarted sends
  // ---------------------------------------------------------------

  mdo_send_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .ord_phase(snd_phase_q),
      .ord_post_valid(cm_post_valid),
      .ord_post_slot(st_write_slot),
      .ord_seek_valid(op_a_valid & a_seek),
      .ord_seek_slot(op_a_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W]),
      .ord_env_cursor(op_a_rec[MDO_SREC_ENV_CURSOR_LSB+:MDO_SLOT_W]),
      .ord_peer_cursor(op_a_rec[MDO_SREC_PEER_CURSOR_LSB+:MDO_SLOT_W]),
      .ord_env_later(ord_env_later),
      .ord_peer_later(ord_peer_later)
  );

  // ---------------------------------------------------------------
  // Follow-up that op B may leave, for the descriptor prefetch
  // ---------------------------------------------------------------

  // A live wildcard head or schedule head always leaves a take or an abort
  // of that slot. An answer may leave a take of the send it found. A
  // finish, a step, a seek or an abort of a held slot may leave an op on
  // its own slot (a reanswer, a seek, the next seek, the held abort).
  wire [MDO_SOP_W-1:0] guess_type = op_b_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];
  wire guess_op = op_b_valid & ~op_b_squash;

  assign guess_exact = guess_op & (((guess_type == MDO_SOP_FIND) & peer_view_live)
      | ((guess_type == MDO_SOP_ABORT_FIND) & sched_view_live));
  assign guess_valid = guess_exact | (guess_op & (((guess_type == MDO_SOP_ANSWER) & env_view_live)
      | (guess_type == MDO_SOP_FIN) | (guess_type == MDO_SOP_STEP) | (guess_type == MDO_SOP_SEEK)
      | (guess_type == MDO_SOP_ABORT_SLOT)));
  assign guess_slot = (guess_type == MDO_SOP_FIND) ? peer_view_head :
      (guess_type == MDO_SOP_ANSWER) ? env_view_head :
      (guess_type == MDO_SOP_ABORT_FIND) ? sched_view_head : op_b_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W];

  // ---------------------------------------------------------------
  // Pending work and control messages
  // ---------------------------------------------------------------

  localparam HOLD_COUNT = 3;

  wire dr_st_read_valid;
  wire dr_st_write_valid;
  wire [MDO_SLOT_W-1:0] dr_slot;
  wire [SW_W-1:0] dr_st_wdata;
  wire dr_desc_read_valid;
  wire [MDO_SLOT_W-1:0] dr_desc_slot;
  wire dr_free_valid;
  wire [MDO_SCHED_W-1:0] dr_free_sched;
  wire dr_ctl_loaded;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MDO_SLOT_W:0] dr_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ops that may cancel a slot's announcement
  function cancels;
    input [MDO_SOP_W-1:0] op;
    begin
      cancels = (op == MDO_SOP_FIN) | (op == MDO_SOP_STEP) | (op == MDO_SOP_ABORT_SLOT);
    end
  endfunction

  function restarts;
    input [MDO_SOP_W-1:0] op;
    begin
      restarts = (op == MDO_SOP_FIN) | (op == MDO_SOP_CANCEL);
    end
  endfunction

  wire [MDO_SOP_W-1:0] b_type = op_b_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];
  wire [MDO_SOP_W-1:0] replay_type = iss_replay_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];

  // a wildcard answer re-announces the send it picks
  /* verilator lint_off UNUSEDSIGNAL */
  function announces;
    input [REC_W-1:0] rec;
    begin
      announces = rec[MDO_SREC_WILD_BIT] & ((rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] == MDO_SOP_ANSWER)
          | (rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] == MDO_SOP_FIND)
          | (rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] == MDO_SOP_TAKE));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HOLD_COUNT-1:0] hold_valid = {
    iss_replay_valid & cancels(replay_type),
    op_b_valid & cancels(b_type),
    op_a_valid & cancels(a_type)
  };
  wire [HOLD_COUNT*MDO_SLOT_W-1:0] hold_slot = {
    iss_replay_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W],
    op_b_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W],
    op_a_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W]
  };
  wire hold_ack = iss_chain_active | (op_a_valid & restarts(
      a_type
  )) | (op_b_valid & restarts(
      b_type
  )) | (iss_replay_valid & restarts(
      replay_type
  ));
  wire hold_announce = iss_chain_active | (op_a_valid & announces(
      op_a_rec
  )) | (op_b_valid & announces(
      op_b_rec
  )) | (iss_replay_valid & announces(
      iss_replay_rec
  ));

  mdo_send_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .dr_phase(snd_phase_q),
      .dr_enable(engine_ready),
      .dr_queue_valid(cm_queue_valid),
      .dr_queue_slot(cm_queue_slot),
      .dr_st_read_valid(dr_st_read_valid),
      .dr_st_write_valid(dr_st_write_valid),
      .dr_slot(dr_slot),
      .dr_st_rdata(st_rdata),
      .dr_st_wdata(dr_st_wdata),
      .dr_desc_read_valid(dr_desc_read_valid),
      .dr_desc_slot(dr_desc_slot),
      .dr_desc_rdata(desc_data_q),
      .dr_free_valid(dr_free_valid),
      .dr_free_sched(dr_free_sched),
      .dr_hold_slot_valid(hold_valid),
      .dr_hold_slot(hold_slot),
      .dr_hold_ack(hold_ack),
      .dr_hold_announce(hold_announce),
      .dr_cancel_valid(cm_cancel_valid),
      .dr_cancel_slot(cm_cancel_slot),
      .dr_ctl_loaded(dr_ctl_loaded),
      .snd_ctl_valid(snd_ctl_valid),
      .xp_snd_ctl_ready(xp_snd_ctl_ready),
      .snd_ctl_peer(snd_ctl_peer),
      .snd_ctl_sched(snd_ctl_sched),
      .snd_ctl_data(snd_ctl_data),
      .snd_ctl_run(snd_ctl_run),
      .dr_queue_count(dr_queue_count)
  );

  // ---------------------------------------------------------------
  // Slot, descriptor and free slot RAMs
  // ---------------------------------------------------------------

  // The slot RAM serves the drain in phases 0 and 1 and the commit stage in
  // phases 2 and 3.
  reg st_en;
  reg st_we;
  reg [MDO_SLOT_W-1:0] st_addr;
  reg [SW_W-1:0] st_ram_wdata;

  always @(*) begin
    st_en = 1'b0;
    st_we = 1'b0;
    st_addr = st_read_slot;
    st_ram_wdata = st_wdata;
    if (init_active_q) begin
      st_en = 1'b1;
      st_we = 1'b1;
      st_addr = init_index_q;
      st_ram_wdata = {SW_W{1'b0}};
    end else if (dr_st_read_valid) begin
      st_en   = 1'b1;
      st_addr = dr_slot;
    end else if (dr_st_write_valid) begin
      st_en = 1'b1;
      st_we = 1'b1;
      st_addr = dr_slot;
      st_ram_wdata = dr_st_wdata;
    end else if (st_write_valid) begin
      st_en   = 1'b1;
      st_we   = 1'b1;
      st_addr = st_write_slot;
    end else if (st_read_valid) begin
      st_en = 1'b1;
    end
  end

  mdo_ram_sp #(
      .WIDTH (SW_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_state (
      .clk(clk),
      .ram_en(st_en),
      .ram_we(st_we),
      .ram_addr(st_addr),
      .ram_wdata(st_ram_wdata),
      .ram_rdata(st_rdata)
  );

  // The descriptor RAM spans twelve macros, so its port is driven from
  // flops and its read word is registered. Each user asks a cycle ahead of
  // its access: the drain in phase 3 for phase 0, a post in phase 0 for its
  // write in phase 1, and the issue prefetch in phases 1 and 2 for phases 2
  // and 3. The write data is op A's descriptor, which a post loads in
  // phase 0. The second prefetch has a register of its own, because the
  // drain's word arrives before the first one is used.
  wire [DW_W-1:0] dw_rdata;
  wire desc_post = iss_post_write;
  wire desc_second = phase_view & iss_prefetch_valid;
  reg desc_en_q;
  reg desc_we_q;
  reg desc_later_q;
  reg desc_read_q;
  reg desc_read_second_q;
  reg [MDO_SLOT_W-1:0] desc_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_en_q <= 1'b0;
      desc_we_q <= 1'b0;
      desc_later_q <= 1'b0;
      desc_read_q <= 1'b0;
      desc_read_second_q <= 1'b0;
    end else begin
      desc_en_q <= desc_post | dr_desc_read_valid | iss_prefetch_valid;
      desc_we_q <= desc_post;
      desc_later_q <= desc_second;
      desc_read_q <= desc_en_q & ~desc_we_q & ~desc_later_q;
      desc_read_second_q <= desc_en_q & desc_later_q;
    end
  end

  always @(posedge clk) begin
    desc_addr_q <= desc_post ? iss_post_slot : dr_desc_read_valid ? dr_desc_slot : iss_prefetch_slot;
    if (desc_read_q) begin
      desc_data_q <= dw_rdata;
    end
    if (desc_read_second_q) begin
      desc_second_q <= dw_rdata;
    end
  end

  mdo_ram_sp #(
      .WIDTH (DW_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_descriptor (
      .clk(clk),
      .ram_en(desc_en_q),
      .ram_we(desc_we_q),
      .ram_addr(desc_addr_q),
      .ram_wdata(op_a_desc),
      .ram_rdata(dw_rdata)
  );

  // free slot stack: pop in phase 0, drain frees in phase 1, aborts in phase 3
  wire stack_push = dr_free_valid | cm_free_valid;
  wire [MDO_SLOT_W-1:0] stack_push_slot = dr_free_valid ? dr_slot : cm_free_slot;

  mdo_send_stack u_free_stack (
      .clk(clk),
      .rst_n(rst_n),
      .stk_init_active(init_active_q),
      .stk_init_index(init_index_q),
      .stk_pop(iss_pop),
      .stk_pop_slot(stack_top),
      .stk_push(stack_push),
      .stk_push_slot(stack_push_slot),
      .stk_count(stack_count_q)
  );

  // ---------------------------------------------------------------
  // Per-schedule slot counts
  // ---------------------------------------------------------------

  // Apply every count change a cycle late, because the commit decides its
  // changes late in phase 3 and the drain its frees late in phase 1. Op B
  // still shows a new post in busy during phase 0, and the two sources still
  // fall in different cycles (phases 0 and 2).
  reg count_up_q;
  reg count_down_q;
  reg [MDO_SCHED_W-1:0] count_sched_q;
  reg drain_free_q;
  reg [MDO_SCHED_W-1:0] drain_free_sched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_up_q   <= 1'b0;
      count_down_q <= 1'b0;
      drain_free_q <= 1'b0;
    end else begin
      count_up_q   <= cm_count_up;
      count_down_q <= cm_count_down;
      drain_free_q <= dr_free_valid;
    end
  end

  always @(posedge clk) begin
    count_sched_q <= cm_count_sched;
    drain_free_sched_q <= dr_free_sched;
  end

  genvar gs;
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_count
      reg [MDO_SLOT_W:0] count_q;
      wire up = count_up_q & (count_sched_q == gs);
      wire down = (count_down_q & (count_sched_q == gs))
          | (drain_free_q & (drain_free_sched_q == gs));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {(MDO_SLOT_W + 1) {1'b0}};
        end else if (up && !down) begin
          count_q <= count_q + 1'b1;
        end else if (down && !up) begin
          count_q <= count_q - 1'b1;
        end
      end
      // A message waiting in the control register still belongs to its schedule.
      assign snd_busy[gs] = (count_q != {(MDO_SLOT_W + 1) {1'b0}})
          | (dr_ctl_loaded & (snd_ctl_sched == gs)) | iss_busy[gs];
    end
  endgenerate

  // ---------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------

  wire [MDO_SCHED_W+MDO_VERTEX_W-1:0] cpl_out;

  // Issue leaves room for every finish in flight; the checker confirms it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cpl_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mdo_fifo #(
      .WIDTH (MDO_SCHED_W + MDO_VERTEX_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(cm_cpl_valid),
      .fifo_in_ready(cpl_in_ready),
      .fifo_in_data({cm_cpl_sched, cm_cpl_vertex}),
      .fifo_out_valid(snd_cpl_valid),
      .fifo_out_ready(rsv_snd_cpl_ready),
      .fifo_out_data(cpl_out),
      .fifo_count(cpl_count)
  );

  assign snd_cpl_sched = cpl_out[MDO_VERTEX_W+:MDO_SCHED_W];
  assign snd_cpl_vertex = cpl_out[MDO_VERTEX_W-1:0];

  // ---------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------

  assign snd_abort_valid = cm_full_valid;
  assign snd_abort_sched = cm_full_sched;
  assign snd_abort_error = MDO_ERR_INDEX_FULL;
  assign snd_cnt_stale = cm_cnt_stale;
  assign snd_cnt_unmatched = cm_cnt_unmatched;

endmodule
