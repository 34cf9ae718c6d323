// Send engine issue, follow-up queue and restart walker

module mdo_send_issue (
    clk,
    rst_n,
    iss_phase,
    iss_enable,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_snd_msg_peer,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    abt_aborting,
    hq_run_number,
    iss_sched_occupied,
    iss_free_count,
    iss_cpl_count,
    iss_prefetch_valid,
    iss_prefetch_slot,
    iss_guess_valid,
    iss_guess_exact,
    iss_guess_slot,
    iss_post_write,
    iss_post_slot,
    iss_pop,
    iss_stack_slot,
    iss_desc_rdata,
    iss_desc_second,
    iss_a_desc,
    op_a_valid,
    op_a_rec,
    op_a_desc,
    op_b_valid,
    op_b_rec,
    op_b_desc,
    op_b_squash,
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
    wk_read_valid,
    wk_read_slot,
    wk_next_live,
    wk_next,
    iss_chain_active,
    iss_walk_active,
    iss_walk_rslot,
    iss_walk_rgen,
    iss_replay_valid,
    iss_replay_rec,
    iss_busy
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam REC_W = MDO_SREC_W;
  localparam DW_W = MDO_SDW_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_ADDR_W = 3;

  // room the walker leaves in the follow-up queue for the commit stage
  localparam WALK_ROOM = 4'd4;

  // a completion needs room for itself and the two finishes ahead of it
  localparam CPL_ROOM = 4'd5;

  // sources at issue
  localparam SRC_MSG = 0;
  localparam SRC_POST = 1;
  localparam SRC_ABORT = 2;

  input wire clk;
  input wire rst_n;
  input wire [1:0] iss_phase;
  input wire iss_enable;
  input wire xp_snd_msg_valid;
  output wire snd_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  input wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  input wire dsp_snd_valid;
  output wire snd_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_snd_desc;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  input wire [MDO_SCHED_COUNT-1:0] iss_sched_occupied;
  input wire [MDO_SLOT_W:0] iss_free_count;
  input wire [3:0] iss_cpl_count;
  output wire iss_prefetch_valid;
  output wire [MDO_SLOT_W-1:0] iss_prefetch_slot;
  input wire iss_guess_valid;
  input wire iss_guess_exact;
  input wire [MDO_SLOT_W-1:0] iss_guess_slot;
  output wire iss_post_write;
  output wire [MDO_SLOT_W-1:0] iss_post_slot;
  output wire iss_pop;
  input wire [MDO_SLOT_W-1:0] iss_stack_slot;
  input wire [DW_W-1:0] iss_desc_rdata;
  input wire [DW_W-1:0] iss_desc_second;
  output wire [DW_W-1:0] iss_a_desc;
  output reg op_a_valid;
  output reg [REC_W-1:0] op_a_rec;
  output reg [DW_W-1:0] op_a_desc;
  output reg op_b_valid;
  output reg [REC_W-1:0] op_b_rec;
  output reg [DW_W-1:0] op_b_desc;
  output reg op_b_squash;
  input wire cm_push_valid;
  input wire [REC_W-1:0] cm_push_rec;
  input wire cm_confirm;
  input wire [MDO_PEER_W-1:0] cm_confirm_peer;
  input wire cm_confirm_all;
  input wire cm_walk_valid;
  input wire [MDO_PEER_W-1:0] cm_walk_peer;
  input wire [MDO_SLOT_W-1:0] cm_walk_rslot;
  input wire [MDO_GEN_W-1:0] cm_walk_rgen;
  input wire [MDO_SLOT_W-1:0] cm_walk_head;
  input wire [MDO_SLOT_W-1:0] cm_walk_tail;
  input wire cm_walk_after_valid;
  input wire [REC_W-1:0] cm_walk_after_rec;
  output wire wk_read_valid;
  output wire [MDO_SLOT_W-1:0] wk_read_slot;
  input wire wk_next_live;
  input wire [MDO_SLOT_W-1:0] wk_next;
  output wire iss_chain_active;
  output wire iss_walk_active;
  output wire [MDO_SLOT_W-1:0] iss_walk_rslot;
  output wire [MDO_GEN_W-1:0] iss_walk_rgen;
  output wire iss_replay_valid;
  output wire [REC_W-1:0] iss_replay_rec;
  output wire [MDO_SCHED_COUNT-1:0] iss_busy;

  wire phase_issue = (iss_phase == 2'd0);
  wire phase_desc = (iss_phase == 2'd1);
  wire phase_view = (iss_phase == 2'd2);
  wire phase_commit = (iss_phase == 2'd3);

  // Record fields
  /* verilator lint_off UNUSEDSIGNAL */
  function [MDO_SOP_W-1:0] rec_type;
    input [REC_W-1:0] rec;
    begin
      rec_type = rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W];
    end
  endfunction

  function [MDO_PEER_W-1:0] rec_peer;
    input [REC_W-1:0] rec;
    begin
      rec_peer = rec[MDO_SREC_PEER_LSB+:MDO_PEER_W];
    end
  endfunction

  function [MDO_SLOT_W-1:0] rec_slot;
    input [REC_W-1:0] rec;
    begin
      rec_slot = rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Chain starters may leave follow-up work that later requests must see.
  function rec_starter;
    input [REC_W-1:0] rec;
    begin
      rec_starter = (rec_type(rec) == MDO_SOP_FIN) | (rec_type(rec) == MDO_SOP_CANCEL) |
          (rec_type(rec) == MDO_SOP_FIND) | (rec_type(rec) == MDO_SOP_ABORT_FIND);
    end
  endfunction

  // Ops that name their slot when issued
  function rec_slot_known;
    input [REC_W-1:0] rec;
    begin
      case (rec_type(
          rec
      ))
        MDO_SOP_TAKE, MDO_SOP_FIN, MDO_SOP_STEP, MDO_SOP_REANSWER, MDO_SOP_ABORT_SLOT, MDO_SOP_SEEK:
        rec_slot_known = 1'b1;
        default: rec_slot_known = 1'b0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------
  // Inbound message and post decode
  // ---------------------------------------------------------------

  wire [MDO_MSG_TYPE_W-1:0] msg_type = xp_snd_msg_data[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire msg_any_tag = xp_snd_msg_data[MDO_MSG_ANY_TAG_BIT];
  wire msg_wild = xp_snd_msg_data[MDO_MSG_WILDCARD_BIT] | xp_snd_msg_data[MDO_MSG_ANY_SOURCE_BIT]
      | msg_any_tag;

  reg [MDO_SOP_W-1:0] msg_op;
  always @(*) begin
    case (msg_type)
      MDO_MSG_RCV_RDY: msg_op = msg_any_tag ? MDO_SOP_FIND : MDO_SOP_ANSWER;
      MDO_MSG_FIN: msg_op = MDO_SOP_FIN;
      MDO_MSG_RCV_CANCEL: msg_op = MDO_SOP_CANCEL;
      default: msg_op = MDO_SOP_NONE;
    endcase
  end

  reg [REC_W-1:0] msg_rec;
  always @(*) begin
    msg_rec = {REC_W{1'b0}};
    msg_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = msg_op;
    msg_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = xp_snd_msg_data[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
    msg_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = xp_snd_msg_peer;
    msg_rec[MDO_SREC_COMM_LSB+:MDO_COMM_W] = xp_snd_msg_data[MDO_MSG_COMM_LSB+:MDO_COMM_W];
    msg_rec[MDO_SREC_RANK_LSB+:MDO_RANK_W] = xp_snd_msg_data[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W];
    msg_rec[MDO_SREC_TAG_LSB+:MDO_TAG_W] = xp_snd_msg_data[MDO_MSG_TAG_LSB+:MDO_TAG_W];
    msg_rec[MDO_SREC_ANY_TAG_BIT] = msg_any_tag;
    msg_rec[MDO_SREC_WILD_BIT] = msg_wild;
    msg_rec[MDO_SREC_COUNT_BIT] = 1'b1;
    msg_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W] = xp_snd_msg_data[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
    msg_rec[MDO_SREC_RGEN_LSB+:MDO_GEN_W] = xp_snd_msg_data[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
    msg_rec[MDO_SREC_SGEN_LSB+:MDO_GEN_W] = xp_snd_msg_data[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
  end

  wire [MDO_SCHED_W-1:0] post_sched = dsp_snd_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  wire post_aborting = abt_aborting[post_sched];

  // A post is dropped when its schedule was aborting in the cycle ahead of
  // the issue cycle, when the issue stage sampled the port. That is the one
  // register on the aborting flags that the abort settle time allows, and it
  // keeps the descriptor port off the path to the free slot stack.
  reg post_aborting_q;

  reg [REC_W-1:0] post_rec;
  always @(*) begin
    post_rec = {REC_W{1'b0}};
    post_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = post_aborting_q ? MDO_SOP_NONE : MDO_SOP_POST;
    post_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = dsp_snd_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W];
    post_rec[MDO_SREC_COMM_LSB+:MDO_COMM_W] = dsp_snd_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W];
    post_rec[MDO_SREC_RANK_LSB+:MDO_RANK_W] = dsp_snd_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W];
    post_rec[MDO_SREC_TAG_LSB+:MDO_TAG_W] = dsp_snd_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W];
    post_rec[MDO_SREC_SCHED_LSB+:MDO_SCHED_W] = post_sched;
  end

  // A post keeps the run of its schedule at intake, and every message of
  // its slot is charged to that run, however long it waits for credit.
  wire [MDO_RUN_W-1:0] post_run = hq_run_number[post_sched*MDO_RUN_W+:MDO_RUN_W];

  wire [DW_W-1:0] post_desc = {
    post_run,
    dsp_snd_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W],
    dsp_snd_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W],
    dsp_snd_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W],
    dsp_snd_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W],
    dsp_snd_desc[MDO_DSC_LOCAL_RANK_LSB+:MDO_RANK_W],
    dsp_snd_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W],
    dsp_snd_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W],
    dsp_snd_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W],
    dsp_snd_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W]
  };

  // Unused descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire desc_unused = ^dsp_snd_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [REC_W-1:0] abort_rec;
  reg [MDO_SCHED_W-1:0] abort_pick;
  reg [MDO_SCHED_W-1:0] abort_pick_q;
  wire [MDO_SCHED_COUNT-1:0] abort_work = abt_aborting & iss_sched_occupied;
  integer pick_index;
  always @(*) begin
    abort_pick = {MDO_SCHED_W{1'b0}};
    for (pick_index = MDO_SCHED_COUNT - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (abort_work[pick_index]) begin
        abort_pick = pick_index[MDO_SCHED_W-1:0];
      end
    end
    abort_rec = {REC_W{1'b0}};
    abort_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_ABORT_FIND;
    abort_rec[MDO_SREC_SCHED_LSB+:MDO_SCHED_W] = abort_pick_q;
  end

  // ---------------------------------------------------------------
  // Follow-up queue, chain and replay state
  // ---------------------------------------------------------------

  reg chain_q;
  reg chain_all_q;
  reg [MDO_PEER_W-1:0] chain_peer_q;
  reg replay_valid_q;
  reg [REC_W-1:0] replay_rec_q;
  reg [DW_W-1:0] replay_desc_q;

  wire fu_in_valid;
  wire [REC_W-1:0] fu_in_rec;
  // The walker and the commit stage keep room; the checker confirms it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fu_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fu_out_valid;
  wire [REC_W-1:0] fu_out_rec;
  wire fu_out_ready;
  wire [FIFO_ADDR_W:0] fu_count;

  mdo_fifo #(
      .WIDTH (REC_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_followup (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(fu_in_valid),
      .fifo_in_ready(fu_in_ready),
      .fifo_in_data(fu_in_rec),
      .fifo_out_valid(fu_out_valid),
      .fifo_out_ready(fu_out_ready),
      .fifo_out_data(fu_out_rec),
      .fifo_count(fu_count)
  );

  // ---------------------------------------------------------------
  // Descriptor prefetch
  // ---------------------------------------------------------------

  // The descriptor RAM takes its address from flops and its word is
  // registered, so a word read in cycle 2 or 3 is ready in cycle 1 of the
  // next window, when the lists send their keys. The first read takes the
  // follow-up at the head of the queue, else the message at the port. The
  // second read takes what the first missed: a follow-up queued since, the
  // follow-up that op B is sure to leave, a message that arrived since, or
  // a follow-up that op B may leave. An op that names a slot read for
  // neither waits for the next window. A post writes its descriptor in
  // cycle 1, before both reads.
  reg first_valid_q;
  reg second_valid_q;
  reg [MDO_SLOT_W-1:0] first_slot_q;
  reg [MDO_SLOT_W-1:0] second_slot_q;

  wire head_known = fu_out_valid & rec_slot_known(fu_out_rec);
  wire msg_known = ~fu_out_valid & xp_snd_msg_valid & rec_slot_known(msg_rec);
  wire head_read = first_valid_q & (rec_slot(fu_out_rec) == first_slot_q);
  wire msg_read = first_valid_q & (rec_slot(msg_rec) == first_slot_q);

  reg second_read;
  reg [MDO_SLOT_W-1:0] second_slot;
  always @(*) begin
    second_read = 1'b1;
    second_slot = iss_guess_slot;
    if (head_known && !head_read) begin
      second_slot = rec_slot(fu_out_rec);
    end else if (iss_guess_exact) begin
      second_slot = iss_guess_slot;
    end else if (msg_known && !msg_read) begin
      second_slot = rec_slot(msg_rec);
    end else begin
      second_read = iss_guess_valid;
    end
  end

  assign iss_prefetch_valid = (phase_desc & (head_known | msg_known)) | (phase_view & second_read);
  assign iss_prefetch_slot = phase_view ? second_slot : fu_out_valid ? rec_slot(
      fu_out_rec
  ) : rec_slot(
      msg_rec
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (phase_desc) begin
        first_valid_q <= iss_prefetch_valid;
      end
      if (phase_view) begin
        second_valid_q <= iss_prefetch_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (phase_desc) begin
      first_slot_q <= iss_prefetch_slot;
    end
    if (phase_view) begin
      second_slot_q <= iss_prefetch_slot;
    end
  end

  // an op that names its slot issues only with that slot's word at hand
  function desc_ready;
    input [REC_W-1:0] rec;
    input read_first;
    input [MDO_SLOT_W-1:0] read_first_slot;
    input read_second;
    input [MDO_SLOT_W-1:0] read_second_slot;
    begin
      desc_ready = ~rec_slot_known(rec) | (read_first & (rec_slot(rec) == read_first_slot)) |
          (read_second & (rec_slot(rec) == read_second_slot));
    end
  endfunction

  // ---------------------------------------------------------------
  // Issue choice, one op in every fourth cycle
  // ---------------------------------------------------------------

  // A held request waits while the chain of its peer runs, and every
  // chain starter waits for the running chain, so a chain's restarts and
  // answers keep their place in arrival order.
  function allowed;
    input [REC_W-1:0] rec;
    input chain;
    input chain_all;
    input [MDO_PEER_W-1:0] chain_peer;
    begin
      allowed = ~chain | (~chain_all & ~rec_starter(rec) & (rec_peer(rec) != chain_peer));
    end
  endfunction

  function cpl_room;
    input [REC_W-1:0] rec;
    input [3:0] count;
    begin
      cpl_room = (rec_type(rec) != MDO_SOP_FIN) | (count <= CPL_ROOM);
    end
  endfunction

  // Sample the ports in the cycle ahead of the issue cycle. Both ports hold
  // a request until it is taken, so the sample still holds in the issue
  // cycle, and the readies and the stack pop then come from flops.
  reg msg_seen_q;
  reg msg_starter_q;
  reg msg_fin_q;
  reg [MDO_PEER_W-1:0] msg_peer_q;
  reg post_seen_q;
  reg [MDO_PEER_W-1:0] post_peer_q;
  reg abort_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_seen_q <= 1'b0;
      post_seen_q <= 1'b0;
      post_aborting_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else if (phase_commit) begin
      msg_seen_q <= xp_snd_msg_valid & desc_ready(
          msg_rec, first_valid_q, first_slot_q, second_valid_q, second_slot_q
      );
      post_seen_q <= dsp_snd_valid;
      post_aborting_q <= post_aborting;
      abort_seen_q <= |abort_work;
    end
  end

  always @(posedge clk) begin
    if (phase_commit) begin
      msg_starter_q <= rec_starter(msg_rec);
      msg_fin_q <= (rec_type(msg_rec) == MDO_SOP_FIN);
      msg_peer_q <= rec_peer(msg_rec);
      post_peer_q <= dsp_snd_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W];
      abort_pick_q <= abort_pick;
    end
  end

  wire issue_slot = phase_issue & iss_enable;
  wire take_followup = issue_slot & fu_out_valid & desc_ready(
      fu_out_rec, first_valid_q, first_slot_q, second_valid_q, second_slot_q
  );
  wire replay_ok = replay_valid_q & allowed(
      replay_rec_q, chain_q, chain_all_q, chain_peer_q
  ) & cpl_room(
      replay_rec_q, iss_cpl_count
  );
  wire take_replay = issue_slot & ~fu_out_valid & replay_ok;
  wire fresh_slot = issue_slot & ~fu_out_valid & ~replay_valid_q;

  wire msg_allowed = ~chain_q | (~chain_all_q & ~msg_starter_q & (msg_peer_q != chain_peer_q));
  wire post_allowed = ~chain_q | (~chain_all_q & (post_peer_q != chain_peer_q));
  wire msg_room = ~msg_fin_q | (iss_cpl_count <= CPL_ROOM);

  wire [2:0] request;
  assign request[SRC_MSG] = msg_seen_q & msg_allowed & msg_room;
  assign request[SRC_POST] = post_seen_q & post_allowed
      & (post_aborting_q | (iss_free_count != {(MDO_SLOT_W + 1) {1'b0}}));
  assign request[SRC_ABORT] = abort_seen_q & ~chain_q;

  // rotate priority past the last grant
  reg [1:0] last_q;
  reg [2:0] grant;
  always @(*) begin
    grant = 3'b000;
    case (last_q)
      2'd0: grant = request[1] ? 3'b010 : request[2] ? 3'b100 : request[0] ? 3'b001 : 3'b000;
      2'd1: grant = request[2] ? 3'b100 : request[0] ? 3'b001 : request[1] ? 3'b010 : 3'b000;
      default: grant = request[0] ? 3'b001 : request[1] ? 3'b010 : request[2] ? 3'b100 : 3'b000;
    endcase
  end

  wire take_msg = fresh_slot & grant[SRC_MSG];
  wire take_post = fresh_slot & grant[SRC_POST];
  wire take_abort = fresh_slot & grant[SRC_ABORT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 2'd2;
    end else if (take_msg) begin
      last_q <= 2'd0;
    end else if (take_post) begin
      last_q <= 2'd1;
    end else if (take_abort) begin
      last_q <= 2'd2;
    end
  end

  assign snd_msg_ready = take_msg;
  assign snd_dsp_ready = take_post;
  assign fu_out_ready  = take_followup;

  reg [REC_W-1:0] issue_rec;
  reg [ DW_W-1:0] issue_desc;
  always @(*) begin
    issue_rec  = msg_rec;
    issue_desc = post_desc;
    if (take_followup) begin
      issue_rec = fu_out_rec;
    end else if (take_replay) begin
      issue_rec  = replay_rec_q;
      issue_desc = replay_desc_q;
    end else if (take_post) begin
      issue_rec = post_rec;
    end else if (take_abort) begin
      issue_rec = abort_rec;
    end
  end

  wire issue_valid = take_followup | take_replay | take_msg | take_post | take_abort;
  wire issue_post = issue_valid & (rec_type(issue_rec) == MDO_SOP_POST);
  wire issue_prefetched = issue_valid & rec_slot_known(issue_rec) & ~take_replay;
  wire issue_second = ~(first_valid_q & (rec_slot(issue_rec) == first_slot_q));

  // pop a free slot for a post, whose descriptor is written next cycle
  assign iss_pop = take_post & ~post_aborting_q;
  assign iss_post_write = issue_post;
  assign iss_post_slot = iss_pop ? iss_stack_slot : rec_slot(issue_rec);

  // ---------------------------------------------------------------
  // Operation windows
  // ---------------------------------------------------------------

  reg op_a_followup;
  reg op_b_followup;
  reg op_a_squash;
  reg op_a_prefetched;
  reg op_a_second;

  // Squash the op behind a new chain if it could see the chain's work.
  wire squash_a = phase_commit & cm_confirm & op_a_valid & ~op_a_followup
      & (cm_confirm_all | rec_starter(
      op_a_rec
  ) | (rec_peer(
      op_a_rec
  ) == cm_confirm_peer));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_a_valid <= 1'b0;
      op_b_valid <= 1'b0;
      op_a_prefetched <= 1'b0;
      op_a_second <= 1'b0;
      op_a_followup <= 1'b0;
      op_b_followup <= 1'b0;
      op_a_squash <= 1'b0;
      op_b_squash <= 1'b0;
    end else begin
      if (phase_issue) begin
        op_a_valid <= issue_valid;
        op_a_prefetched <= issue_prefetched;
        op_a_second <= issue_second;
        op_a_followup <= take_followup;
        op_a_squash <= 1'b0;
        op_b_valid <= op_a_valid;
        op_b_followup <= op_a_followup;
        op_b_squash <= op_a_squash;
      end
      if (squash_a) begin
        op_a_squash <= 1'b1;
      end
    end
  end

  wire [DW_W-1:0] prefetched_desc = op_a_second ? iss_desc_second : iss_desc_rdata;

  always @(posedge clk) begin
    if (phase_issue) begin
      op_a_rec  <= issue_rec;
      op_b_rec  <= op_a_rec;
      op_b_desc <= op_a_desc;
      if (iss_pop) begin
        op_a_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] <= iss_stack_slot;
        op_a_rec[MDO_SREC_HELD_BIT] <= 1'b1;
      end
      if (issue_post || take_replay) begin
        op_a_desc <= issue_desc;
      end
    end
    if (phase_desc && op_a_prefetched) begin
      op_a_desc <= prefetched_desc;
    end
  end

  // The lists send their keys in cycle 1, before op A holds a prefetched word.
  assign iss_a_desc = op_a_prefetched ? prefetched_desc : op_a_desc;

  // ---------------------------------------------------------------
  // Replay of a squashed op
  // ---------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (squash_a) begin
      replay_valid_q <= 1'b1;
    end else if (take_replay) begin
      replay_valid_q <= 1'b0;
    end
  end

  // No descriptor write meets a held op. Writes come only in phase 1 of a
  // fresh post, which never issues while an op is held.
  always @(posedge clk) begin
    if (squash_a) begin
      replay_rec_q  <= op_a_rec;
      replay_desc_q <= op_a_desc;
    end
  end

  assign iss_replay_valid = replay_valid_q;
  assign iss_replay_rec   = replay_rec_q;

  // ---------------------------------------------------------------
  // Restart walker
  // ---------------------------------------------------------------

  reg walk_q;
  reg walk_after_q;
  reg walk_last_q;
  reg walk_pending_q;
  reg walk_cur_valid_q;
  reg [MDO_SLOT_W-1:0] walk_cur_q;
  reg [MDO_SLOT_W-1:0] walk_step_q;
  reg [MDO_SLOT_W-1:0] walk_tail_q;
  reg [MDO_PEER_W-1:0] walk_peer_q;
  reg [MDO_SLOT_W-1:0] walk_rslot_q;
  reg [MDO_GEN_W-1:0] walk_rgen_q;
  reg [REC_W-1:0] walk_after_rec_q;

  // Read the next link in the two phases that the list leaves free. The
  // slot read last is the one that goes out as a step in the next cycle.
  wire walk_phase = (iss_phase == 2'd0) | (iss_phase == 2'd1);
  wire walk_room = (fu_count < WALK_ROOM);
  wire walk_next_known = walk_pending_q & (walk_step_q != walk_tail_q) & wk_next_live;
  wire walk_read = walk_q & ~walk_last_q & walk_phase & walk_room
      & (walk_pending_q ? walk_next_known : walk_cur_valid_q);
  wire [MDO_SLOT_W-1:0] walk_read_slot = walk_pending_q ? wk_next : walk_cur_q;
  wire walk_push_step = walk_pending_q;

  // The request of the finished send is answered again only once every
  // restarted send has found its place, so that it sees them all.
  wire walk_settled = (fu_count == {(FIFO_ADDR_W + 1) {1'b0}}) & ~(op_a_valid & op_a_followup)
      & ~(op_b_valid & op_b_followup);
  wire walk_push_after = walk_q & walk_last_q & ~walk_pending_q & walk_after_q & ~phase_commit
      & walk_settled;

  assign wk_read_valid = walk_read;
  assign wk_read_slot  = walk_read_slot;

  reg [REC_W-1:0] step_rec;
  always @(*) begin
    step_rec = {REC_W{1'b0}};
    step_rec[MDO_SREC_TYPE_LSB+:MDO_SOP_W] = MDO_SOP_STEP;
    step_rec[MDO_SREC_SLOT_LSB+:MDO_SLOT_W] = walk_step_q;
    step_rec[MDO_SREC_PEER_LSB+:MDO_PEER_W] = walk_peer_q;
    step_rec[MDO_SREC_RSLOT_LSB+:MDO_SLOT_W] = walk_rslot_q;
    step_rec[MDO_SREC_RGEN_LSB+:MDO_GEN_W] = walk_rgen_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      walk_after_q <= 1'b0;
      walk_last_q <= 1'b0;
      walk_pending_q <= 1'b0;
      walk_cur_valid_q <= 1'b0;
    end else if (cm_walk_valid) begin
      walk_q <= 1'b1;
      walk_after_q <= cm_walk_after_valid;
      walk_last_q <= 1'b0;
      walk_pending_q <= 1'b0;
      walk_cur_valid_q <= 1'b1;
    end else begin
      walk_pending_q <= walk_read;
      if (walk_read) begin
        walk_cur_valid_q <= 1'b0;
      end else if (walk_pending_q) begin
        walk_cur_valid_q <= walk_next_known;
        walk_last_q <= ~walk_next_known;
      end
      if (walk_push_after) begin
        walk_after_q <= 1'b0;
      end
      if (walk_q && walk_last_q && !walk_pending_q && (!walk_after_q || walk_push_after)) begin
        walk_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cm_walk_valid) begin
      walk_cur_q <= cm_walk_head;
      walk_tail_q <= cm_walk_tail;
      walk_peer_q <= cm_walk_peer;
      walk_rslot_q <= cm_walk_rslot;
      walk_rgen_q <= cm_walk_rgen;
      walk_after_rec_q <= cm_walk_after_rec;
    end
    if (walk_read) begin
      walk_step_q <= walk_read_slot;
    end
    if (walk_pending_q && !walk_read) begin
      walk_cur_q <= wk_next;
    end
  end

  // The commit stage pushes in its own phase, the walker in the others.
  assign fu_in_valid = (phase_commit & cm_push_valid) | walk_push_step | walk_push_after;
  assign fu_in_rec = (phase_commit & cm_push_valid) ? cm_push_rec :
      walk_push_step ? step_rec : walk_after_rec_q;

  assign iss_walk_active = walk_q;
  assign iss_walk_rslot = walk_rslot_q;
  assign iss_walk_rgen = walk_rgen_q;

  // ---------------------------------------------------------------
  // Chain tracking
  // ---------------------------------------------------------------

  wire chain_ops = (op_a_valid & op_a_followup) | (op_b_valid & op_b_followup);
  wire chain_done = chain_q & ~fu_out_valid & ~walk_q & ~chain_ops & ~fu_in_valid & ~cm_walk_valid;

  // Keep the hold on every peer until the chain ends, because the wildcard
  // answer of a re-answer or an abort confirms for one peer while the chain
  // still has work pending.
  wire chain_all_next = cm_confirm_all | (chain_q & chain_all_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= 1'b0;
      chain_all_q <= 1'b0;
    end else if (phase_commit && cm_confirm) begin
      chain_q <= 1'b1;
      chain_all_q <= chain_all_next;
    end else if (chain_done) begin
      chain_q <= 1'b0;
      chain_all_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (phase_commit && cm_confirm) begin
      chain_peer_q <= cm_confirm_peer;
    end
  end

  assign iss_chain_active = chain_q;

  // ---------------------------------------------------------------
  // Posts still on their way count for their schedule
  // ---------------------------------------------------------------

  genvar gs;
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_busy
      assign iss_busy[gs] = (op_a_valid & (rec_type(
          op_a_rec
      ) == MDO_SOP_POST) & (op_a_rec[MDO_SREC_SCHED_LSB+:MDO_SCHED_W] == gs)) |
          (op_b_valid & (rec_type(
          op_b_rec
      ) == MDO_SOP_POST) & (op_b_rec[MDO_SREC_SCHED_LSB+:MDO_SCHED_W] == gs)) |
          (replay_valid_q & (rec_type(
          replay_rec_q
      ) == MDO_SOP_POST) & (replay_rec_q[MDO_SREC_SCHED_LSB+:MDO_SCHED_W] == gs));
    end
  endgenerate

endmodule
