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
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    snd_cpl_sched,
    snd_cpl_vertex,
    abt_aborting,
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
  output wire snd_cpl_valid;
  input wire rsv_snd_cpl_ready;
  output wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] snd_busy;
  output wire snd_abort_valid;
  output wire [MDO_SCHED_W-1:0] snd_abort_sched;
  output wire [MDO_ERR_W-1:0] snd_abort_error;
  output wire snd_cnt_stale;
  output wire snd_cnt_unmatched;

  localparam DSC_LOCAL_RANK_LSB = MDO_DSC_LOCAL_RANK_LSB;

  // Unused descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire desc_unused = ^dsp_snd_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot states
  localparam ST_FREE = 2'd0;
  localparam ST_UNMATCHED = 2'd1;
  localparam ST_MATCHED = 2'd2;
  localparam ST_DONE = 2'd3;

  // slot state word
  localparam SW_STATE = 0;
  localparam SW_GEN = 2;
  localparam SW_PEND = 14;
  localparam SW_QUEUED = 17;
  localparam SW_RSLOT = 18;
  localparam SW_RGEN = 30;
  localparam SW_ANY_TAG = 42;
  localparam SW_WILD = 43;
  localparam SW_IN_ENV = 44;
  localparam SW_IN_PEER = 45;
  localparam SW_IN_MATCH = 46;
  localparam SW_W = 47;

  // pending work bits
  localparam PEND_SND_RDY = 3'b001;
  localparam PEND_ACK = 3'b010;
  localparam PEND_FIN_ACK = 3'b100;

  // descriptor word
  localparam DW_SCHED = 0;
  localparam DW_VERTEX = 6;
  localparam DW_COMM = 21;
  localparam DW_RANK = 27;
  localparam DW_SRC_RANK = 43;
  localparam DW_PEER = 59;
  localparam DW_TAG = 75;
  localparam DW_LENGTH = 107;
  localparam DW_ADDR = 139;
  localparam DW_W = 203;

  // index keys
  localparam ENV_KEY_W = MDO_COMM_W + MDO_RANK_W + MDO_TAG_W;
  localparam PEER_KEY_W = MDO_COMM_W + MDO_PEER_W;
  localparam MATCH_KEY_W = MDO_PEER_W + MDO_SLOT_W;

  // list operations
  localparam OP_APPEND = 2'd0;
  localparam OP_REMOVE = 2'd1;
  localparam OP_HEAD = 2'd2;
  localparam OP_NEXT = 2'd3;

  // requesters
  localparam REQ_MSG = 0;
  localparam REQ_POST = 1;
  localparam REQ_ABORT = 2;
  localparam REQ_DRAIN = 3;

  // sequencer states
  localparam S_INIT = 6'd0;
  localparam S_IDLE = 6'd1;
  localparam S_POST_READ = 6'd2;
  localparam S_POST_LINK = 6'd3;
  localparam S_POST_WAIT = 6'd4;
  localparam S_POST_WRITE = 6'd5;
  localparam S_DRAIN_SLOT = 6'd6;
  localparam S_DRAIN_SEND = 6'd7;
  localparam S_MSG = 6'd8;
  localparam S_FIN_READ = 6'd9;
  localparam S_WALK_WAIT = 6'd10;
  localparam S_WALK_NEXT = 6'd11;
  localparam S_WALK_CHECK = 6'd12;
  localparam S_WALK_DECIDE = 6'd13;
  localparam S_WALK_ADVANCE = 6'd14;
  localparam S_FIN_REANSWER = 6'd15;
  localparam S_FIN_DONE = 6'd16;
  localparam S_FIN_WAIT = 6'd17;
  localparam S_FIN_WRITE = 6'd18;
  localparam S_READY_END = 6'd19;
  localparam S_ANS_HEAD = 6'd20;
  localparam S_ANS_WAIT = 6'd21;
  localparam S_ANS_LATCH = 6'd22;
  localparam S_ANS_LINK_WAIT = 6'd23;
  localparam S_ANS_WRITE = 6'd24;
  localparam S_RST_LINK = 6'd25;
  localparam S_RST_WAIT = 6'd26;
  localparam S_RST_WRITE = 6'd27;
  localparam S_ABT_HEAD = 6'd28;
  localparam S_ABT_WAIT = 6'd29;
  localparam S_ABT_LATCH = 6'd30;
  localparam S_ABT_REMOVE_WAIT = 6'd31;
  localparam S_ABT_FREE = 6'd32;

  reg [5:0] snd_state_q;
  reg [5:0] snd_return_q;

  // ---------------------------------------------------------------
  // Field helpers
  // ---------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  function [ENV_KEY_W-1:0] env_key;
    input [DW_W-1:0] dsc;
    begin
      env_key = {dsc[DW_COMM+:MDO_COMM_W], dsc[DW_RANK+:MDO_RANK_W], dsc[DW_TAG+:MDO_TAG_W]};
    end
  endfunction

  function [PEER_KEY_W-1:0] peer_key;
    input [DW_W-1:0] dsc;
    begin
      peer_key = {dsc[DW_COMM+:MDO_COMM_W], dsc[DW_PEER+:MDO_PEER_W]};
    end
  endfunction

  function [MATCH_KEY_W-1:0] match_key;
    input [DW_W-1:0] dsc;
    input [MDO_SLOT_W-1:0] rslot;
    begin
      match_key = {dsc[DW_PEER+:MDO_PEER_W], rslot};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Advance the reuse count of a freed slot
  function [SW_W-1:0] freed_word;
    input [SW_W-1:0] word;
    begin
      freed_word = {SW_W{1'b0}};
      freed_word[SW_STATE+:2] = ST_FREE;
      freed_word[SW_GEN+8+:MDO_INCARNATION_W] = word[SW_GEN+8+:MDO_INCARNATION_W];
      freed_word[SW_GEN+:MDO_GEN_COUNT_W] = word[SW_GEN+:MDO_GEN_COUNT_W] + 1'b1;
      freed_word[SW_QUEUED] = word[SW_QUEUED];
    end
  endfunction

  // ---------------------------------------------------------------
  // Slot, descriptor, free stack and pending RAMs
  // ---------------------------------------------------------------

  reg st_en;
  reg st_we;
  reg [MDO_SLOT_W-1:0] st_addr;
  reg [SW_W-1:0] st_wdata;
  wire [SW_W-1:0] st_rdata;

  reg dw_en;
  reg dw_we;
  reg [MDO_SLOT_W-1:0] dw_addr;
  reg [DW_W-1:0] dw_wdata;
  wire [DW_W-1:0] dw_rdata;

  reg stack_en;
  reg stack_we;
  reg [MDO_SLOT_W-1:0] stack_addr;
  reg [MDO_SLOT_W-1:0] stack_wdata;
  wire [MDO_SLOT_W-1:0] stack_rdata;

  reg pq_en;
  reg pq_we;
  reg [MDO_SLOT_W-1:0] pq_addr;
  reg [MDO_SLOT_W-1:0] pq_wdata;
  wire [MDO_SLOT_W-1:0] pq_rdata;

  mdo_ram_sp #(
      .WIDTH (SW_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_state (
      .clk(clk),
      .ram_en(st_en),
      .ram_we(st_we),
      .ram_addr(st_addr),
      .ram_wdata(st_wdata),
      .ram_rdata(st_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (DW_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_descriptor (
      .clk(clk),
      .ram_en(dw_en),
      .ram_we(dw_we),
      .ram_addr(dw_addr),
      .ram_wdata(dw_wdata),
      .ram_rdata(dw_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_free_stack (
      .clk(clk),
      .ram_en(stack_en),
      .ram_we(stack_we),
      .ram_addr(stack_addr),
      .ram_wdata(stack_wdata),
      .ram_rdata(stack_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_pending (
      .clk(clk),
      .ram_en(pq_en),
      .ram_we(pq_we),
      .ram_addr(pq_addr),
      .ram_wdata(pq_wdata),
      .ram_rdata(pq_rdata)
  );

  // ---------------------------------------------------------------
  // Lists: unmatched by envelope, unmatched by peer, matched, schedule
  // ---------------------------------------------------------------

  reg env_cmd_valid;
  reg [1:0] env_cmd_op;
  reg [ENV_KEY_W-1:0] env_cmd_key;
  reg [MDO_SLOT_W-1:0] env_cmd_slot;
  wire env_init_done;
  wire env_idle;
  wire env_found;
  wire env_full;
  wire [MDO_SLOT_W-1:0] env_slot;

  reg peer_cmd_valid;
  reg [1:0] peer_cmd_op;
  reg [PEER_KEY_W-1:0] peer_cmd_key;
  reg [MDO_SLOT_W-1:0] peer_cmd_slot;
  wire peer_init_done;
  wire peer_idle;
  wire peer_found;
  wire peer_full;
  wire [MDO_SLOT_W-1:0] peer_slot;

  reg match_cmd_valid;
  reg [1:0] match_cmd_op;
  reg [MATCH_KEY_W-1:0] match_cmd_key;
  reg [MDO_SLOT_W-1:0] match_cmd_slot;
  wire match_init_done;
  wire match_idle;
  wire match_found;
  wire match_full;
  wire [MDO_SLOT_W-1:0] match_slot;

  reg sched_cmd_valid;
  reg [1:0] sched_cmd_op;
  reg [MDO_SCHED_W-1:0] sched_cmd_key;
  reg [MDO_SLOT_W-1:0] sched_cmd_slot;
  wire sched_init_done;
  wire sched_idle;
  wire sched_found;
  wire [MDO_SLOT_W-1:0] sched_slot;
  wire [MDO_SCHED_COUNT-1:0] sched_occupied;

  // Only the schedule list reports occupancy, and it never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MDO_SCHED_COUNT-1:0] env_occupied;
  wire [MDO_SCHED_COUNT-1:0] peer_occupied;
  wire [MDO_SCHED_COUNT-1:0] match_occupied;
  wire sched_full;
  /* verilator lint_on UNUSEDSIGNAL */

  mdo_send_list #(
      .KEY_W(ENV_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_env_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_init_done(env_init_done),
      .lst_cmd_valid(env_cmd_valid),
      .lst_cmd_op(env_cmd_op),
      .lst_cmd_key(env_cmd_key),
      .lst_cmd_slot(env_cmd_slot),
      .lst_idle(env_idle),
      .lst_found(env_found),
      .lst_full(env_full),
      .lst_slot(env_slot),
      .lst_occupied(env_occupied)
  );

  mdo_send_list #(
      .KEY_W(PEER_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_peer_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_init_done(peer_init_done),
      .lst_cmd_valid(peer_cmd_valid),
      .lst_cmd_op(peer_cmd_op),
      .lst_cmd_key(peer_cmd_key),
      .lst_cmd_slot(peer_cmd_slot),
      .lst_idle(peer_idle),
      .lst_found(peer_found),
      .lst_full(peer_full),
      .lst_slot(peer_slot),
      .lst_occupied(peer_occupied)
  );

  mdo_send_list #(
      .KEY_W(MATCH_KEY_W),
      .DIRECT(0),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_match_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_init_done(match_init_done),
      .lst_cmd_valid(match_cmd_valid),
      .lst_cmd_op(match_cmd_op),
      .lst_cmd_key(match_cmd_key),
      .lst_cmd_slot(match_cmd_slot),
      .lst_idle(match_idle),
      .lst_found(match_found),
      .lst_full(match_full),
      .lst_slot(match_slot),
      .lst_occupied(match_occupied)
  );

  mdo_send_list #(
      .KEY_W(MDO_SCHED_W),
      .DIRECT(1),
      .DIR_COUNT(MDO_SCHED_COUNT)
  ) u_sched_list (
      .clk(clk),
      .rst_n(rst_n),
      .lst_init_done(sched_init_done),
      .lst_cmd_valid(sched_cmd_valid),
      .lst_cmd_op(sched_cmd_op),
      .lst_cmd_key(sched_cmd_key),
      .lst_cmd_slot(sched_cmd_slot),
      .lst_idle(sched_idle),
      .lst_found(sched_found),
      .lst_full(sched_full),
      .lst_slot(sched_slot),
      .lst_occupied(sched_occupied)
  );

  wire lists_idle = env_idle & peer_idle & match_idle & sched_idle;

  // ---------------------------------------------------------------
  // Reset sweep, free stack and pending queue pointers
  // ---------------------------------------------------------------

  reg init_active_q;
  reg [MDO_SLOT_W-1:0] init_index_q;
  reg [MDO_SLOT_W:0] stack_count_q;
  reg [MDO_SLOT_W-1:0] pq_head_q;
  reg [MDO_SLOT_W-1:0] pq_tail_q;
  reg [MDO_SLOT_W:0] pq_count_q;

  wire engine_ready = ~init_active_q & env_init_done & peer_init_done & match_init_done
      & sched_init_done;
  assign snd_init_done = engine_ready;

  // ---------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------

  // inbound message
  reg [MDO_MSG_TYPE_W-1:0] msg_type_q;
  reg [MDO_PEER_W-1:0] msg_peer_q;
  reg [MDO_SLOT_W-1:0] msg_sslot_q;
  reg [MDO_GEN_W-1:0] msg_sgen_q;
  reg [MDO_SLOT_W-1:0] msg_rslot_q;
  reg [MDO_GEN_W-1:0] msg_rgen_q;
  wire msg_is_fin = (msg_type_q == MDO_MSG_FIN);

  // subject slot: FIN target, post or abort victim
  reg [MDO_SLOT_W-1:0] subj_slot_q;
  reg [SW_W-1:0] subj_st_q;
  reg [DW_W-1:0] subj_dw_q;
  reg subj_live_q;

  // candidate slot: answer or restart
  reg [MDO_SLOT_W-1:0] cand_slot_q;
  reg [SW_W-1:0] cand_st_q;
  reg [DW_W-1:0] cand_dw_q;
  reg [MDO_SLOT_W-1:0] cand_next_q;
  reg cand_next_live_q;

  // request pattern to answer
  reg [MDO_COMM_W-1:0] pat_comm_q;
  reg [MDO_RANK_W-1:0] pat_rank_q;
  reg [MDO_TAG_W-1:0] pat_tag_q;
  reg [MDO_PEER_W-1:0] pat_peer_q;
  reg pat_any_tag_q;
  reg pat_wild_q;
  reg [MDO_SLOT_W-1:0] pat_rslot_q;
  reg [MDO_GEN_W-1:0] pat_rgen_q;
  reg answered_q;

  reg [MDO_SCHED_W-1:0] abort_sched_q;

  // slot taken off the pending queue
  reg [MDO_SLOT_W-1:0] pq_rdata_q;

  // pulses and the control message register
  reg stale_q;
  reg unmatched_q;
  reg full_valid_q;
  reg [MDO_SCHED_W-1:0] full_sched_q;
  reg ctl_valid_q;
  reg [MDO_PEER_W-1:0] ctl_peer_q;
  reg [MDO_SCHED_W-1:0] ctl_sched_q;
  reg [MDO_CTL_DATA_W-1:0] ctl_data_q;

  // ---------------------------------------------------------------
  // Arbitration between inbound, posts, abort walk and drain
  // ---------------------------------------------------------------

  wire cpl_in_ready;
  wire [MDO_MSG_TYPE_W-1:0] in_type = xp_snd_msg_data[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire [MDO_SCHED_W-1:0] in_sched = dsp_snd_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  wire in_sched_aborting = abt_aborting[in_sched];
  wire [MDO_SCHED_COUNT-1:0] abort_work = abt_aborting & sched_occupied;

  reg [MDO_SCHED_W-1:0] abort_pick;
  integer pick_index;
  always @(*) begin
    abort_pick = {MDO_SCHED_W{1'b0}};
    for (pick_index = MDO_SCHED_COUNT - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (abort_work[pick_index]) begin
        abort_pick = pick_index[MDO_SCHED_W-1:0];
      end
    end
  end

  wire idle = (snd_state_q == S_IDLE) & engine_ready;
  wire [3:0] arb_request;
  reg [3:0] arb_grant;

  assign arb_request[REQ_MSG] = idle & xp_snd_msg_valid & ((in_type != MDO_MSG_FIN) | cpl_in_ready);
  assign arb_request[REQ_POST] = idle & dsp_snd_valid
      & (in_sched_aborting | (stack_count_q != {(MDO_SLOT_W + 1) {1'b0}}));
  assign arb_request[REQ_ABORT] = idle & (|abort_work);
  assign arb_request[REQ_DRAIN] = idle & (pq_count_q != {(MDO_SLOT_W + 1) {1'b0}}) & ~ctl_valid_q;

  reg [1:0] arb_last_q;
  wire arb_grant_valid = |arb_request;

  // rotate priority past the last grant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] arb_doubled = {arb_request, arb_request} >> (arb_last_q + 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] arb_offset;
  always @(*) begin
    casez (arb_doubled[3:0])
      4'b???1: arb_offset = 2'd0;
      4'b??10: arb_offset = 2'd1;
      4'b?100: arb_offset = 2'd2;
      default: arb_offset = 2'd3;
    endcase
    arb_grant = 4'b0001 << (arb_last_q + 2'd1 + arb_offset);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= 2'd3;
    end else if (arb_grant_valid) begin
      arb_last_q <= arb_last_q + 2'd1 + arb_offset;
    end
  end

  wire take_msg = arb_grant_valid & arb_grant[REQ_MSG];
  wire take_post = arb_grant_valid & arb_grant[REQ_POST];
  wire take_abort = arb_grant_valid & arb_grant[REQ_ABORT];
  wire take_drain = arb_grant_valid & arb_grant[REQ_DRAIN];
  wire post_slot = take_post & ~in_sched_aborting;

  assign snd_msg_ready = take_msg;
  assign snd_dsp_ready = take_post;

  // ---------------------------------------------------------------
  // Decisions taken on RAM read data
  // ---------------------------------------------------------------

  // FIN target live at the message's generation
  wire fin_gen_match = (st_rdata[SW_GEN+:MDO_GEN_W] == msg_sgen_q);
  wire fin_live = msg_is_fin & fin_gen_match
      & ((st_rdata[SW_STATE+:2] == ST_UNMATCHED) | (st_rdata[SW_STATE+:2] == ST_MATCHED));
  wire fin_stale = msg_is_fin & ((st_rdata[SW_STATE+:2] == ST_FREE) | ~fin_gen_match);

  // walked send matched to the finished or cancelled receive
  wire walk_restart = (cand_st_q[SW_STATE+:2] == ST_MATCHED)
      & (cand_st_q[SW_RSLOT+:MDO_SLOT_W] == msg_rslot_q)
      & (cand_st_q[SW_RGEN+:MDO_GEN_W] == msg_rgen_q)
      & ~((cand_slot_q == subj_slot_q) & subj_live_q);

  // FIN target holds another request than the one this FIN names
  wire fin_reanswer = msg_is_fin & subj_live_q & (subj_st_q[SW_STATE+:2] == ST_MATCHED)
      & ~((subj_st_q[SW_RSLOT+:MDO_SLOT_W] == msg_rslot_q)
          & (subj_st_q[SW_RGEN+:MDO_GEN_W] == msg_rgen_q));

  wire ans_found = pat_any_tag_q ? peer_found : env_found;
  wire [MDO_SLOT_W-1:0] ans_slot = pat_any_tag_q ? peer_slot : env_slot;

  // drain choice, FIN_ACK first
  wire [2:0] drain_pend = st_rdata[SW_PEND+:3];
  wire [2:0] drain_pick = drain_pend[2] ? PEND_FIN_ACK : drain_pend[1] ? PEND_ACK :
      drain_pend[0] ? PEND_SND_RDY : 3'b000;
  wire [2:0] drain_rest = drain_pend & ~drain_pick;
  wire drain_free = drain_pick[2] & (drain_rest == 3'b000) & (st_rdata[SW_STATE+:2] == ST_DONE);

  // ---------------------------------------------------------------
  // Next slot words
  // ---------------------------------------------------------------

  reg [SW_W-1:0] post_word;
  reg [SW_W-1:0] answer_word;
  reg [SW_W-1:0] restart_word;
  reg [SW_W-1:0] done_word;
  reg [SW_W-1:0] drain_word;

  always @(*) begin
    post_word = {SW_W{1'b0}};
    post_word[SW_STATE+:2] = ST_UNMATCHED;
    post_word[SW_GEN+8+:MDO_INCARNATION_W] = csr_incarnation;
    post_word[SW_GEN+:MDO_GEN_COUNT_W] = subj_st_q[SW_GEN+:MDO_GEN_COUNT_W];
    post_word[SW_PEND+:3] = PEND_SND_RDY;
    post_word[SW_QUEUED] = 1'b1;
    post_word[SW_IN_ENV] = ~env_full;
    post_word[SW_IN_PEER] = ~peer_full;

    answer_word = cand_st_q;
    answer_word[SW_STATE+:2] = ST_MATCHED;
    answer_word[SW_RSLOT+:MDO_SLOT_W] = pat_rslot_q;
    answer_word[SW_RGEN+:MDO_GEN_W] = pat_rgen_q;
    answer_word[SW_ANY_TAG] = pat_any_tag_q;
    answer_word[SW_WILD] = pat_wild_q;
    answer_word[SW_IN_ENV] = 1'b0;
    answer_word[SW_IN_PEER] = 1'b0;
    answer_word[SW_IN_MATCH] = ~match_full;
    answer_word[SW_PEND+:3] = cand_st_q[SW_PEND+:3] | (pat_wild_q ? PEND_SND_RDY : PEND_ACK);
    answer_word[SW_QUEUED] = 1'b1;

    restart_word = cand_st_q;
    restart_word[SW_STATE+:2] = ST_UNMATCHED;
    restart_word[SW_IN_ENV] = ~env_full;
    restart_word[SW_IN_PEER] = ~peer_full;
    restart_word[SW_IN_MATCH] = 1'b0;
    restart_word[SW_PEND+:3] = (cand_st_q[SW_PEND+:3] & ~PEND_ACK) | PEND_SND_RDY;
    restart_word[SW_QUEUED] = 1'b1;

    done_word = subj_st_q;
    done_word[SW_STATE+:2] = ST_DONE;
    done_word[SW_RSLOT+:MDO_SLOT_W] = msg_rslot_q;
    done_word[SW_RGEN+:MDO_GEN_W] = msg_rgen_q;
    done_word[SW_ANY_TAG] = 1'b0;
    done_word[SW_WILD] = 1'b0;
    done_word[SW_IN_ENV] = 1'b0;
    done_word[SW_IN_PEER] = 1'b0;
    done_word[SW_IN_MATCH] = 1'b0;
    done_word[SW_PEND+:3] = PEND_FIN_ACK;
    done_word[SW_QUEUED] = 1'b1;

    if (drain_free) begin
      drain_word = freed_word(st_rdata);
      drain_word[SW_QUEUED] = 1'b0;
    end else begin
      drain_word = st_rdata;
      drain_word[SW_PEND+:3] = drain_rest;
      drain_word[SW_QUEUED] = (drain_rest != 3'b000);
    end
  end

  // ---------------------------------------------------------------
  // Control message build
  // ---------------------------------------------------------------

  reg [MDO_CTL_DATA_W-1:0] drain_msg;
  always @(*) begin
    drain_msg = {MDO_CTL_DATA_W{1'b0}};
    drain_msg[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W] = drain_pick[2] ? MDO_MSG_FIN_ACK :
        drain_pick[1] ? MDO_MSG_ACK : MDO_MSG_SND_RDY;
    drain_msg[MDO_MSG_COMM_LSB+:MDO_COMM_W] = dw_rdata[DW_COMM+:MDO_COMM_W];
    drain_msg[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W] = dw_rdata[DW_SRC_RANK+:MDO_RANK_W];
    drain_msg[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W] = dw_rdata[DW_RANK+:MDO_RANK_W];
    drain_msg[MDO_MSG_TAG_LSB+:MDO_TAG_W] = dw_rdata[DW_TAG+:MDO_TAG_W];
    drain_msg[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W] = pq_rdata_q;
    drain_msg[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W] = st_rdata[SW_GEN+:MDO_GEN_W];
    if (!drain_pick[0]) begin
      drain_msg[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W] = st_rdata[SW_RSLOT+:MDO_SLOT_W];
      drain_msg[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W]   = st_rdata[SW_RGEN+:MDO_GEN_W];
    end
    if (!drain_pick[2]) begin
      drain_msg[MDO_MSG_LENGTH_LSB+:MDO_LEN_W] = dw_rdata[DW_LENGTH+:MDO_LEN_W];
      drain_msg[MDO_MSG_ADDR_LSB+:MDO_ADDR_W]  = dw_rdata[DW_ADDR+:MDO_ADDR_W];
    end
  end

  // descriptor packing
  wire [DW_W-1:0] post_dw = {
    dsp_snd_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W],
    dsp_snd_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W],
    dsp_snd_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W],
    dsp_snd_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W],
    dsp_snd_desc[DSC_LOCAL_RANK_LSB+:MDO_RANK_W],
    dsp_snd_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W],
    dsp_snd_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W],
    dsp_snd_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W],
    dsp_snd_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W]
  };

  // ---------------------------------------------------------------
  // RAM and list commands per state
  // ---------------------------------------------------------------

  wire pq_push_subj = ~subj_st_q[SW_QUEUED];
  wire pq_push_cand = ~cand_st_q[SW_QUEUED];

  always @(*) begin
    st_en = 1'b0;
    st_we = 1'b0;
    st_addr = subj_slot_q;
    st_wdata = {SW_W{1'b0}};
    dw_en = 1'b0;
    dw_we = 1'b0;
    dw_addr = subj_slot_q;
    dw_wdata = subj_dw_q;
    stack_en = 1'b0;
    stack_we = 1'b0;
    stack_addr = stack_count_q[MDO_SLOT_W-1:0];
    stack_wdata = subj_slot_q;
    pq_en = 1'b0;
    pq_we = 1'b0;
    pq_addr = pq_tail_q;
    pq_wdata = subj_slot_q;

    env_cmd_valid = 1'b0;
    env_cmd_op = OP_APPEND;
    env_cmd_key = env_key(subj_dw_q);
    env_cmd_slot = subj_slot_q;
    peer_cmd_valid = 1'b0;
    peer_cmd_op = OP_APPEND;
    peer_cmd_key = peer_key(subj_dw_q);
    peer_cmd_slot = subj_slot_q;
    match_cmd_valid = 1'b0;
    match_cmd_op = OP_APPEND;
    match_cmd_key = {msg_peer_q, msg_rslot_q};
    match_cmd_slot = subj_slot_q;
    sched_cmd_valid = 1'b0;
    sched_cmd_op = OP_APPEND;
    sched_cmd_key = subj_dw_q[DW_SCHED+:MDO_SCHED_W];
    sched_cmd_slot = subj_slot_q;

    case (snd_state_q)
      S_INIT: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_addr = init_index_q;
        stack_en = 1'b1;
        stack_we = 1'b1;
        stack_addr = init_index_q;
        stack_wdata = init_index_q;
      end

      S_IDLE: begin
        if (post_slot) begin
          stack_en   = 1'b1;
          stack_addr = stack_count_q[MDO_SLOT_W-1:0] - 1'b1;
        end
        if (take_drain) begin
          pq_en   = 1'b1;
          pq_addr = pq_head_q;
        end
      end

      // post
      S_POST_READ: begin
        st_en   = 1'b1;
        st_addr = stack_rdata;
        dw_en   = 1'b1;
        dw_we   = 1'b1;
        dw_addr = stack_rdata;
      end
      S_POST_LINK: begin
        env_cmd_valid   = 1'b1;
        peer_cmd_valid  = 1'b1;
        sched_cmd_valid = 1'b1;
      end
      S_POST_WRITE: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_wdata = post_word;
        pq_en = pq_push_subj;
        pq_we = 1'b1;
      end

      // drain
      S_DRAIN_SLOT: begin
        st_en   = 1'b1;
        st_addr = pq_rdata;
        dw_en   = 1'b1;
        dw_addr = pq_rdata;
      end
      S_DRAIN_SEND: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_addr = pq_rdata_q;
        st_wdata = drain_word;
        pq_en = (drain_rest != 3'b000);
        pq_we = 1'b1;
        pq_wdata = pq_rdata_q;
        stack_en = drain_free;
        stack_we = 1'b1;
        stack_wdata = pq_rdata_q;
      end

      // FIN and RCV_CANCEL
      S_MSG: begin
        st_en   = msg_is_fin;
        st_addr = msg_sslot_q;
        dw_en   = msg_is_fin;
        dw_addr = msg_sslot_q;
      end
      S_FIN_READ: begin
        match_cmd_valid = (msg_type_q == MDO_MSG_FIN) | (msg_type_q == MDO_MSG_RCV_CANCEL);
        match_cmd_op = OP_HEAD;
      end
      S_WALK_NEXT: begin
        match_cmd_valid = 1'b1;
        match_cmd_op = OP_NEXT;
        match_cmd_slot = cand_slot_q;
        st_en = 1'b1;
        st_addr = cand_slot_q;
        dw_en = 1'b1;
        dw_addr = cand_slot_q;
      end
      S_FIN_DONE: begin
        if (msg_is_fin && subj_live_q) begin
          env_cmd_valid = (subj_st_q[SW_STATE+:2] == ST_UNMATCHED) & subj_st_q[SW_IN_ENV];
          env_cmd_op = OP_REMOVE;
          peer_cmd_valid = (subj_st_q[SW_STATE+:2] == ST_UNMATCHED) & subj_st_q[SW_IN_PEER];
          peer_cmd_op = OP_REMOVE;
          match_cmd_valid = (subj_st_q[SW_STATE+:2] == ST_MATCHED) & subj_st_q[SW_IN_MATCH];
          match_cmd_op = OP_REMOVE;
          match_cmd_key = match_key(subj_dw_q, subj_st_q[SW_RSLOT+:MDO_SLOT_W]);
          sched_cmd_valid = 1'b1;
          sched_cmd_op = OP_REMOVE;
        end
      end
      S_FIN_WRITE: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_wdata = done_word;
        pq_en = pq_push_subj;
        pq_we = 1'b1;
      end

      // answer a request
      S_ANS_HEAD: begin
        env_cmd_valid = ~pat_any_tag_q;
        env_cmd_op = OP_HEAD;
        env_cmd_key = {pat_comm_q, pat_rank_q, pat_tag_q};
        peer_cmd_valid = pat_any_tag_q;
        peer_cmd_op = OP_HEAD;
        peer_cmd_key = {pat_comm_q, pat_peer_q};
      end
      S_ANS_WAIT: begin
        if (lists_idle && ans_found) begin
          st_en   = 1'b1;
          st_addr = ans_slot;
          dw_en   = 1'b1;
          dw_addr = ans_slot;
        end
      end
      S_ANS_LATCH: begin
        env_cmd_valid = st_rdata[SW_IN_ENV];
        env_cmd_op = OP_REMOVE;
        env_cmd_key = env_key(dw_rdata);
        env_cmd_slot = cand_slot_q;
        peer_cmd_valid = st_rdata[SW_IN_PEER];
        peer_cmd_op = OP_REMOVE;
        peer_cmd_key = peer_key(dw_rdata);
        peer_cmd_slot = cand_slot_q;
        match_cmd_valid = 1'b1;
        match_cmd_op = OP_APPEND;
        match_cmd_key = match_key(dw_rdata, pat_rslot_q);
        match_cmd_slot = cand_slot_q;
      end
      S_ANS_WRITE: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_addr = cand_slot_q;
        st_wdata = answer_word;
        pq_en = pq_push_cand;
        pq_we = 1'b1;
        pq_wdata = cand_slot_q;
      end

      // restart a matched send
      S_RST_LINK: begin
        env_cmd_valid = 1'b1;
        env_cmd_key = env_key(cand_dw_q);
        env_cmd_slot = cand_slot_q;
        peer_cmd_valid = 1'b1;
        peer_cmd_key = peer_key(cand_dw_q);
        peer_cmd_slot = cand_slot_q;
        match_cmd_valid = cand_st_q[SW_IN_MATCH];
        match_cmd_op = OP_REMOVE;
        match_cmd_key = match_key(cand_dw_q, cand_st_q[SW_RSLOT+:MDO_SLOT_W]);
        match_cmd_slot = cand_slot_q;
      end
      S_RST_WRITE: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_addr = cand_slot_q;
        st_wdata = restart_word;
        pq_en = pq_push_cand;
        pq_we = 1'b1;
        pq_wdata = cand_slot_q;
      end

      // abort walk
      S_ABT_HEAD: begin
        sched_cmd_valid = 1'b1;
        sched_cmd_op = OP_HEAD;
        sched_cmd_key = abort_sched_q;
      end
      S_ABT_WAIT: begin
        if (lists_idle && sched_found) begin
          st_en   = 1'b1;
          st_addr = sched_slot;
          dw_en   = 1'b1;
          dw_addr = sched_slot;
        end
      end
      S_ABT_LATCH: begin
        env_cmd_valid = (st_rdata[SW_STATE+:2] == ST_UNMATCHED) & st_rdata[SW_IN_ENV];
        env_cmd_op = OP_REMOVE;
        env_cmd_key = env_key(dw_rdata);
        peer_cmd_valid = (st_rdata[SW_STATE+:2] == ST_UNMATCHED) & st_rdata[SW_IN_PEER];
        peer_cmd_op = OP_REMOVE;
        peer_cmd_key = peer_key(dw_rdata);
        match_cmd_valid = (st_rdata[SW_STATE+:2] == ST_MATCHED) & st_rdata[SW_IN_MATCH];
        match_cmd_op = OP_REMOVE;
        match_cmd_key = match_key(dw_rdata, st_rdata[SW_RSLOT+:MDO_SLOT_W]);
        sched_cmd_valid = 1'b1;
        sched_cmd_op = OP_REMOVE;
        sched_cmd_key = abort_sched_q;
      end
      S_ABT_FREE: begin
        st_en = 1'b1;
        st_we = 1'b1;
        st_wdata = freed_word(subj_st_q);
        stack_en = 1'b1;
        stack_we = 1'b1;
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_state_q <= S_INIT;
      snd_return_q <= S_IDLE;
      init_active_q <= 1'b1;
      init_index_q <= {MDO_SLOT_W{1'b0}};
      stack_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      pq_head_q <= {MDO_SLOT_W{1'b0}};
      pq_tail_q <= {MDO_SLOT_W{1'b0}};
      pq_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      ctl_valid_q <= 1'b0;
      stale_q <= 1'b0;
      unmatched_q <= 1'b0;
      full_valid_q <= 1'b0;
    end else begin
      stale_q <= 1'b0;
      unmatched_q <= 1'b0;
      full_valid_q <= 1'b0;
      if (ctl_valid_q && xp_snd_ctl_ready) begin
        ctl_valid_q <= 1'b0;
      end

      // pending queue
      if (pq_en && pq_we) begin
        pq_tail_q <= pq_tail_q + 1'b1;
      end
      if (snd_state_q == S_IDLE && take_drain) begin
        pq_head_q <= pq_head_q + 1'b1;
      end
      if ((pq_en && pq_we) && !(snd_state_q == S_IDLE && take_drain)) begin
        pq_count_q <= pq_count_q + 1'b1;
      end else if (!(pq_en && pq_we) && (snd_state_q == S_IDLE && take_drain)) begin
        pq_count_q <= pq_count_q - 1'b1;
      end

      // free stack
      if (stack_en && stack_we && snd_state_q != S_INIT) begin
        stack_count_q <= stack_count_q + 1'b1;
      end
      if (snd_state_q == S_IDLE && post_slot) begin
        stack_count_q <= stack_count_q - 1'b1;
      end

      case (snd_state_q)
        S_INIT: begin
          init_index_q <= init_index_q + 1'b1;
          if (init_index_q == MDO_SLOT_COUNT[MDO_SLOT_W-1:0] - 1'b1) begin
            init_active_q <= 1'b0;
            stack_count_q <= MDO_SLOT_COUNT[MDO_SLOT_W:0];
            snd_state_q   <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (engine_ready) begin
            if (take_msg) begin
              snd_state_q <= S_MSG;
            end else if (post_slot) begin
              snd_state_q <= S_POST_READ;
            end else if (take_abort) begin
              snd_state_q <= S_ABT_HEAD;
            end else if (take_drain) begin
              snd_state_q <= S_DRAIN_SLOT;
            end
          end
        end

        S_POST_READ: snd_state_q <= S_POST_LINK;
        S_POST_LINK: snd_state_q <= S_POST_WAIT;
        S_POST_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= S_POST_WRITE;
          end
        end
        S_POST_WRITE: begin
          full_valid_q <= env_full | peer_full;
          snd_state_q  <= S_IDLE;
        end

        S_DRAIN_SLOT: snd_state_q <= S_DRAIN_SEND;
        S_DRAIN_SEND: begin
          if (drain_pick != 3'b000) begin
            ctl_valid_q <= 1'b1;
          end
          snd_state_q <= S_IDLE;
        end

        S_MSG: begin
          if (msg_type_q == MDO_MSG_RCV_RDY) begin
            snd_return_q <= S_READY_END;
            snd_state_q  <= S_ANS_HEAD;
          end else if (msg_type_q == MDO_MSG_FIN || msg_type_q == MDO_MSG_RCV_CANCEL) begin
            snd_state_q <= S_FIN_READ;
          end else begin
            snd_state_q <= S_IDLE;
          end
        end
        S_FIN_READ: begin
          stale_q <= fin_stale;
          snd_state_q <= S_WALK_WAIT;
        end
        S_WALK_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= match_found ? S_WALK_NEXT : S_FIN_REANSWER;
          end
        end
        S_WALK_NEXT:  snd_state_q <= S_WALK_CHECK;
        S_WALK_CHECK: snd_state_q <= S_WALK_DECIDE;
        S_WALK_DECIDE: begin
          if (lists_idle) begin
            if (walk_restart) begin
              snd_return_q <= S_WALK_ADVANCE;
              snd_state_q  <= S_RST_LINK;
            end else begin
              snd_state_q <= S_WALK_ADVANCE;
            end
          end
        end
        S_WALK_ADVANCE: begin
          snd_state_q <= cand_next_live_q ? S_WALK_NEXT : S_FIN_REANSWER;
        end
        S_FIN_REANSWER: begin
          if (fin_reanswer) begin
            snd_return_q <= S_FIN_DONE;
            snd_state_q  <= S_ANS_HEAD;
          end else begin
            snd_state_q <= S_FIN_DONE;
          end
        end
        S_FIN_DONE: begin
          snd_state_q <= (msg_is_fin && subj_live_q) ? S_FIN_WAIT : S_IDLE;
        end
        S_FIN_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= S_FIN_WRITE;
          end
        end
        S_FIN_WRITE:  snd_state_q <= S_IDLE;

        S_READY_END: begin
          unmatched_q <= ~answered_q;
          snd_state_q <= S_IDLE;
        end

        S_ANS_HEAD:  snd_state_q <= S_ANS_WAIT;
        S_ANS_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= ans_found ? S_ANS_LATCH : snd_return_q;
          end
        end
        S_ANS_LATCH: snd_state_q <= S_ANS_LINK_WAIT;
        S_ANS_LINK_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= S_ANS_WRITE;
          end
        end
        S_ANS_WRITE: begin
          full_valid_q <= match_full;
          snd_state_q  <= snd_return_q;
        end

        S_RST_LINK: snd_state_q <= S_RST_WAIT;
        S_RST_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= S_RST_WRITE;
          end
        end
        S_RST_WRITE: begin
          full_valid_q <= env_full | peer_full;
          snd_state_q  <= snd_return_q;
        end

        S_ABT_HEAD:  snd_state_q <= S_ABT_WAIT;
        S_ABT_WAIT: begin
          if (lists_idle) begin
            snd_state_q <= sched_found ? S_ABT_LATCH : S_IDLE;
          end
        end
        S_ABT_LATCH: snd_state_q <= S_ABT_REMOVE_WAIT;
        S_ABT_REMOVE_WAIT: begin
          if (lists_idle) begin
            if (subj_st_q[SW_STATE+:2] == ST_MATCHED) begin
              snd_return_q <= S_ABT_FREE;
              snd_state_q  <= S_ANS_HEAD;
            end else begin
              snd_state_q <= S_ABT_FREE;
            end
          end
        end
        S_ABT_FREE:  snd_state_q <= S_IDLE;

        default: snd_state_q <= S_IDLE;
      endcase
    end
  end

  // working registers
  always @(posedge clk) begin
    case (snd_state_q)
      S_IDLE: begin
        if (take_msg) begin
          msg_type_q <= in_type;
          msg_peer_q <= xp_snd_msg_peer;
          msg_sslot_q <= xp_snd_msg_data[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
          msg_sgen_q <= xp_snd_msg_data[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
          msg_rslot_q <= xp_snd_msg_data[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
          msg_rgen_q <= xp_snd_msg_data[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
          subj_slot_q <= xp_snd_msg_data[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
          subj_live_q <= 1'b0;
          pat_comm_q <= xp_snd_msg_data[MDO_MSG_COMM_LSB+:MDO_COMM_W];
          pat_rank_q <= xp_snd_msg_data[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W];
          pat_tag_q <= xp_snd_msg_data[MDO_MSG_TAG_LSB+:MDO_TAG_W];
          pat_peer_q <= xp_snd_msg_peer;
          pat_any_tag_q <= xp_snd_msg_data[MDO_MSG_ANY_TAG_BIT];
          pat_wild_q <= xp_snd_msg_data[MDO_MSG_WILDCARD_BIT]
              | xp_snd_msg_data[MDO_MSG_ANY_SOURCE_BIT] | xp_snd_msg_data[MDO_MSG_ANY_TAG_BIT];
          pat_rslot_q <= xp_snd_msg_data[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
          pat_rgen_q <= xp_snd_msg_data[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
        end
        if (post_slot) begin
          subj_dw_q <= post_dw;
        end
        if (take_abort) begin
          abort_sched_q <= abort_pick;
        end
      end
      S_POST_READ: subj_slot_q <= stack_rdata;
      S_POST_LINK: subj_st_q <= st_rdata;
      S_DRAIN_SLOT: pq_rdata_q <= pq_rdata;
      S_FIN_READ: begin
        subj_st_q   <= st_rdata;
        subj_dw_q   <= dw_rdata;
        subj_live_q <= fin_live;
      end
      S_WALK_WAIT: cand_slot_q <= match_slot;
      S_WALK_CHECK: begin
        cand_st_q <= st_rdata;
        cand_dw_q <= dw_rdata;
      end
      S_WALK_DECIDE: begin
        cand_next_q <= match_slot;
        cand_next_live_q <= match_found;
      end
      S_WALK_ADVANCE: cand_slot_q <= cand_next_q;
      S_FIN_REANSWER: begin
        pat_comm_q <= subj_dw_q[DW_COMM+:MDO_COMM_W];
        pat_rank_q <= subj_dw_q[DW_RANK+:MDO_RANK_W];
        pat_tag_q <= subj_dw_q[DW_TAG+:MDO_TAG_W];
        pat_peer_q <= subj_dw_q[DW_PEER+:MDO_PEER_W];
        pat_any_tag_q <= subj_st_q[SW_ANY_TAG];
        pat_wild_q <= subj_st_q[SW_WILD];
        pat_rslot_q <= subj_st_q[SW_RSLOT+:MDO_SLOT_W];
        pat_rgen_q <= subj_st_q[SW_RGEN+:MDO_GEN_W];
      end
      S_ANS_HEAD: answered_q <= 1'b0;
      S_ANS_WAIT: cand_slot_q <= ans_slot;
      S_ANS_LATCH: begin
        cand_st_q <= st_rdata;
        cand_dw_q <= dw_rdata;
      end
      S_ANS_WRITE: answered_q <= 1'b1;
      S_ABT_WAIT: subj_slot_q <= sched_slot;
      S_ABT_LATCH: begin
        subj_st_q <= st_rdata;
        subj_dw_q <= dw_rdata;
      end
      S_ABT_REMOVE_WAIT: begin
        pat_comm_q <= subj_dw_q[DW_COMM+:MDO_COMM_W];
        pat_rank_q <= subj_dw_q[DW_RANK+:MDO_RANK_W];
        pat_tag_q <= subj_dw_q[DW_TAG+:MDO_TAG_W];
        pat_peer_q <= subj_dw_q[DW_PEER+:MDO_PEER_W];
        pat_any_tag_q <= subj_st_q[SW_ANY_TAG];
        pat_wild_q <= subj_st_q[SW_WILD];
        pat_rslot_q <= subj_st_q[SW_RSLOT+:MDO_SLOT_W];
        pat_rgen_q <= subj_st_q[SW_RGEN+:MDO_GEN_W];
      end
      default: begin
      end
    endcase
  end

  // index full reports the owning schedule
  always @(posedge clk) begin
    case (snd_state_q)
      S_ANS_WRITE, S_RST_WRITE: full_sched_q <= cand_dw_q[DW_SCHED+:MDO_SCHED_W];
      default: full_sched_q <= subj_dw_q[DW_SCHED+:MDO_SCHED_W];
    endcase
  end

  // control message register
  always @(posedge clk) begin
    if (snd_state_q == S_DRAIN_SEND && drain_pick != 3'b000) begin
      ctl_data_q  <= drain_msg;
      ctl_peer_q  <= dw_rdata[DW_PEER+:MDO_PEER_W];
      ctl_sched_q <= dw_rdata[DW_SCHED+:MDO_SCHED_W];
    end
  end

  // per-schedule slot counts
  wire count_up = (snd_state_q == S_POST_WRITE);
  wire count_down_abort = (snd_state_q == S_ABT_FREE);
  wire count_down_drain = (snd_state_q == S_DRAIN_SEND) & drain_free;
  wire [MDO_SCHED_W-1:0] count_sched = count_down_drain ? dw_rdata[DW_SCHED+:MDO_SCHED_W] :
      subj_dw_q[DW_SCHED+:MDO_SCHED_W];

  genvar gs;
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_count
      reg [MDO_SLOT_W:0] count_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {(MDO_SLOT_W + 1) {1'b0}};
        end else if (count_sched == gs) begin
          if (count_up) begin
            count_q <= count_q + 1'b1;
          end else if (count_down_abort || count_down_drain) begin
            count_q <= count_q - 1'b1;
          end
        end
      end
      // A message waiting in the control register still belongs to its schedule.
      assign snd_busy[gs] = (count_q != {(MDO_SLOT_W + 1) {1'b0}})
          | (ctl_valid_q & (ctl_sched_q == gs));
    end
  endgenerate

  // ---------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] cpl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MDO_SCHED_W+MDO_VERTEX_W-1:0] cpl_out;

  mdo_fifo #(
      .WIDTH (MDO_SCHED_W + MDO_VERTEX_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(snd_state_q == S_FIN_WRITE),
      .fifo_in_ready(cpl_in_ready),
      .fifo_in_data({subj_dw_q[DW_SCHED+:MDO_SCHED_W], subj_dw_q[DW_VERTEX+:MDO_VERTEX_W]}),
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

  assign snd_ctl_valid = ctl_valid_q;
  assign snd_ctl_peer = ctl_peer_q;
  assign snd_ctl_sched = ctl_sched_q;
  assign snd_ctl_data = ctl_data_q;
  assign snd_abort_valid = full_valid_q;
  assign snd_abort_sched = full_sched_q;
  assign snd_abort_error = MDO_ERR_INDEX_FULL;
  assign snd_cnt_stale = stale_q;
  assign snd_cnt_unmatched = unmatched_q;

endmodule
