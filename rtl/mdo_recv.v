// Receive protocol engine

module mdo_recv (
    clk,
    rst_n,
    csr_incarnation,
    rcv_init_done,
    dsp_rcv_valid,
    rcv_dsp_ready,
    dsp_rcv_desc,
    rcv_back_valid,
    rcv_back_sched,
    rcv_back_vertex,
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
    rcv_unpost_slot,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rcv_msg_peer,
    rcv_ctl_valid,
    xp_rcv_ctl_ready,
    rcv_ctl_peer,
    rcv_ctl_sched,
    rcv_ctl_data,
    rcv_ctl_run,
    rcv_comm_rd_valid,
    rcv_comm_rd_id,
    ldr_comm_rd_valid,
    csr_comm_rd_size,
    csr_comm_rd_base,
    rcv_rankmap_rd_valid,
    rcv_rankmap_rd_index,
    ldr_rankmap_rd_valid,
    csr_rankmap_rd_peer,
    rcv_rd_valid,
    xp_rcv_rd_ready,
    rcv_rd_peer,
    rcv_rd_sched,
    rcv_rd_slot,
    rcv_rd_remote_addr,
    rcv_rd_local_addr,
    rcv_rd_bytes,
    rcv_rd_reduce,
    rcv_rd_chunk,
    rcv_rd_format,
    rcv_rd_operator,
    rcv_rd_saturate,
    rcv_rd_run,
    xp_rcv_rd_done_valid,
    xp_rcv_rd_done_slot,
    xp_rcv_rd_done_error,
    xp_rcv_rd_done_forwarded,
    xp_rcv_rd_done_chunk,
    mov_wdone_valid,
    mov_wdone_owner,
    mov_wdone_id,
    mov_wdone_error,
    rcv_chunk_valid,
    mov_chunk_ready,
    mov_chunk_id,
    rcv_chunk_sched,
    rcv_chunk_addr,
    rcv_chunk_bytes,
    rcv_chunk_free_valid,
    rcv_chunk_free_id,
    mov_chunk_open,
    rcv_chunk_hold,
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    rcv_cpl_sched,
    rcv_cpl_vertex,
    abt_aborting,
    hq_run_number,
    rcv_busy,
    rcv_abort_valid,
    rcv_abort_sched,
    rcv_abort_error,
    rcv_cnt_stale,
    rcv_cnt_unmatched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  output wire rcv_init_done;
  input wire dsp_rcv_valid;
  output wire rcv_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_rcv_desc;
  output wire rcv_back_valid;
  output wire [MDO_SCHED_W-1:0] rcv_back_sched;
  output wire [MDO_VERTEX_W-1:0] rcv_back_vertex;
  output wire rcv_post_valid;
  input wire mat_post_ready;
  output wire [MDO_SLOT_W-1:0] rcv_post_slot;
  output wire [MDO_SCHED_W-1:0] rcv_post_sched;
  output wire [MDO_COMM_W-1:0] rcv_post_comm;
  output wire [MDO_RANK_W-1:0] rcv_post_rank;
  output wire [MDO_TAG_W-1:0] rcv_post_tag;
  output wire rcv_post_any_source;
  output wire rcv_post_any_tag;
  input wire mat_post_done_valid;
  input wire mat_post_done_ok;
  input wire [MDO_SLOT_W-1:0] mat_post_done_slot;
  output wire rcv_match_valid;
  input wire mat_match_ready;
  output wire [MDO_COMM_W-1:0] rcv_match_comm;
  output wire [MDO_RANK_W-1:0] rcv_match_rank;
  output wire [MDO_TAG_W-1:0] rcv_match_tag;
  output wire [7:0] rcv_match_id;
  input wire mat_decision_valid;
  input wire mat_decision_found;
  input wire [MDO_SLOT_W-1:0] mat_decision_slot;
  input wire [7:0] mat_decision_id;
  output wire rcv_unpost_valid;
  input wire mat_unpost_ready;
  output wire [MDO_SLOT_W-1:0] rcv_unpost_slot;
  input wire xp_rcv_msg_valid;
  output wire rcv_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  input wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;
  output wire rcv_ctl_valid;
  input wire xp_rcv_ctl_ready;
  output wire [MDO_PEER_W-1:0] rcv_ctl_peer;
  output wire [MDO_SCHED_W-1:0] rcv_ctl_sched;
  output wire [MDO_CTL_DATA_W-1:0] rcv_ctl_data;
  output wire [MDO_RUN_W-1:0] rcv_ctl_run;
  output wire rcv_comm_rd_valid;
  output wire [MDO_COMM_W-1:0] rcv_comm_rd_id;
  input wire ldr_comm_rd_valid;
  input wire [MDO_RANK_W-1:0] csr_comm_rd_size;
  input wire [MDO_RANKMAP_W-1:0] csr_comm_rd_base;
  output wire rcv_rankmap_rd_valid;
  output wire [MDO_RANKMAP_W-1:0] rcv_rankmap_rd_index;
  input wire ldr_rankmap_rd_valid;
  input wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;
  output wire rcv_rd_valid;
  input wire xp_rcv_rd_ready;
  output wire [MDO_PEER_W-1:0] rcv_rd_peer;
  output wire [MDO_SCHED_W-1:0] rcv_rd_sched;
  output wire [MDO_SLOT_W-1:0] rcv_rd_slot;
  output wire [63:0] rcv_rd_remote_addr;
  output wire [63:0] rcv_rd_local_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_rd_bytes;
  output wire rcv_rd_reduce;
  output wire [MDO_CHUNK_W-1:0] rcv_rd_chunk;
  output wire [MDO_FMT_W-1:0] rcv_rd_format;
  output wire [MDO_ROP_W-1:0] rcv_rd_operator;
  output wire rcv_rd_saturate;
  output wire [MDO_RUN_W-1:0] rcv_rd_run;
  input wire xp_rcv_rd_done_valid;
  input wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  input wire xp_rcv_rd_done_error;
  input wire xp_rcv_rd_done_forwarded;
  input wire [MDO_CHUNK_W-1:0] xp_rcv_rd_done_chunk;
  input wire mov_wdone_valid;
  input wire mov_wdone_owner;
  input wire [MDO_SLOT_W-1:0] mov_wdone_id;
  input wire mov_wdone_error;
  output wire rcv_chunk_valid;
  input wire mov_chunk_ready;
  input wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  output wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  output wire [63:0] rcv_chunk_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  output wire rcv_chunk_free_valid;
  output wire [MDO_CHUNK_W-1:0] rcv_chunk_free_id;
  input wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open;
  output wire [MDO_CHUNK_COUNT-1:0] rcv_chunk_hold;
  output wire rcv_cpl_valid;
  input wire rsv_rcv_cpl_ready;
  output wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  output wire [MDO_SCHED_COUNT-1:0] rcv_busy;
  output wire rcv_abort_valid;
  output wire [MDO_SCHED_W-1:0] rcv_abort_sched;
  output wire [MDO_ERR_W-1:0] rcv_abort_error;
  output wire rcv_cnt_stale;
  output wire rcv_cnt_unmatched;

  // slot pipeline operations
  localparam OP_INIT = 4'd0;
  localparam OP_POST = 4'd1;
  localparam OP_POST_DONE = 4'd2;
  localparam OP_START = 4'd3;
  localparam OP_FIN_ACK = 4'd4;
  localparam OP_FULL = 4'd5;
  localparam OP_READ_DONE = 4'd6;
  localparam OP_WRITE_DONE = 4'd7;
  localparam OP_END = 4'd8;
  localparam OP_UNPOSTED = 4'd9;
  localparam OP_DRAIN = 4'd10;
  localparam OP_SWEEP = 4'd11;

  // index updates
  localparam IDX_INSERT = 2'd1;
  localparam IDX_DELETE = 2'd2;
  localparam IDX_RETIRE = 2'd3;

  // slot word
  localparam SW_ST = 0;
  localparam SW_SCHED = 5;
  localparam SW_VERTEX = 11;
  localparam SW_GEN = 26;
  localparam SW_SPEER = 54;
  localparam SW_SSLOT = 176;
  localparam SW_SGEN = 188;
  localparam SW_RUN = 331;
  localparam SLOT_WORD_W = 339;

  localparam KEY_W = MDO_PEER_W + MDO_SLOT_W + MDO_GEN_W;
  localparam INDEX_W = 2 + KEY_W + MDO_SLOT_W + MDO_GEN_W + 3;
  localparam FENCE_W = MDO_SLOT_W + MDO_GEN_W + 8;
  localparam DONE_W = MDO_SLOT_W + 1;
  localparam READ_W = MDO_SLOT_W + 2 + MDO_CHUNK_W;
  localparam FULL_W = MDO_SLOT_W + MDO_GEN_W;

  // Initialization sweep of the slot words

  reg init_active_q;
  reg [MDO_SLOT_W-1:0] init_index_q;
  wire front_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= {MDO_SLOT_W{1'b0}};
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == {MDO_SLOT_W{1'b1}}) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // Report ready while the last slot word is cleared. The operations granted
  // after it follow it down the slot pipeline and see its write.
  wire init_last = init_active_q & (init_index_q == {MDO_SLOT_W{1'b1}});
  wire ready_all = (~init_active_q | init_last) & front_init_done;
  assign rcv_init_done = ready_all;

  // Descriptor fields

  wire [MDO_SCHED_W-1:0] dsc_sched = dsp_rcv_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  wire [MDO_VERTEX_W-1:0] dsc_vertex = dsp_rcv_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W];
  wire [MDO_OPC_W-1:0] dsc_opcode = dsp_rcv_desc[MDO_DSC_OPCODE_LSB+:MDO_OPC_W];
  wire [MDO_FMT_W-1:0] dsc_format = dsp_rcv_desc[MDO_DSC_FORMAT_LSB+:MDO_FMT_W];
  wire dsc_any_source = dsp_rcv_desc[MDO_DSC_ANY_SOURCE_BIT];
  wire dsc_any_tag = dsp_rcv_desc[MDO_DSC_ANY_TAG_BIT];
  wire [MDO_COMM_W-1:0] dsc_comm = dsp_rcv_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W];
  wire [MDO_RANK_W-1:0] dsc_local_rank = dsp_rcv_desc[MDO_DSC_LOCAL_RANK_LSB+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] dsc_rank = dsp_rcv_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W];
  wire [MDO_PEER_W-1:0] dsc_peer = dsp_rcv_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W];
  wire [MDO_TAG_W-1:0] dsc_tag = dsp_rcv_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W];
  wire [MDO_LEN_W-1:0] dsc_length = dsp_rcv_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W];
  wire dsc_reduce = (dsc_opcode == MDO_OPC_RECV_REDUCE);

  // A receive keeps the run of its schedule at intake for its messages and reads.
  wire [MDO_RUN_W-1:0] dsc_run = hq_run_number[dsc_sched*MDO_RUN_W+:MDO_RUN_W];

  // Queues into the slot pipeline

  wire start_valid;
  wire start_ready;
  wire [MDO_SLOT_W-1:0] start_slot;
  wire [2:0] start_entry;
  wire [MDO_PEER_W-1:0] start_peer;
  wire [MDO_SLOT_W-1:0] start_send_slot;
  wire [MDO_GEN_W-1:0] start_send_gen;
  wire [MDO_RANK_W-1:0] start_src_rank;
  wire [MDO_TAG_W-1:0] start_tag;
  wire [MDO_RANK_W-1:0] start_dst_rank;
  wire [MDO_LEN_W-1:0] start_length;
  wire [MDO_ADDR_W-1:0] start_addr;
  wire finack_valid;
  wire finack_ready;
  wire [MDO_SLOT_W-1:0] finack_slot;
  wire [MDO_GEN_W-1:0] finack_gen;
  wire [MDO_SLOT_W-1:0] finack_send_slot;
  wire [MDO_GEN_W-1:0] finack_send_gen;
  wire index_valid;
  wire index_ready;
  wire [INDEX_W-1:0] index_word;
  wire full_valid;
  wire [MDO_SLOT_W-1:0] full_slot;
  wire [MDO_GEN_W-1:0] full_gen;
  wire front_busy;
  wire front_cnt_unmatched;

  // read completions and write responses wait here for the slot pipeline
  wire read_valid;
  wire read_ready;
  wire [READ_W-1:0] read_word;
  wire read_in_ready;
  wire [5:0] read_count;
  wire write_valid;
  wire write_ready;
  wire [DONE_W-1:0] write_word;
  wire write_in_ready;
  wire [5:0] write_count;
  wire fullq_valid;
  wire fullq_ready;
  wire [FULL_W-1:0] fullq_word;
  wire fullq_in_ready;
  wire [2:0] fullq_count;

  mdo_fifo #(
      .WIDTH (READ_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_read_done (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(xp_rcv_rd_done_valid),
      .fifo_in_ready(read_in_ready),
      .fifo_in_data({
        xp_rcv_rd_done_slot, xp_rcv_rd_done_error, xp_rcv_rd_done_forwarded, xp_rcv_rd_done_chunk
      }),
      .fifo_out_valid(read_valid),
      .fifo_out_ready(read_ready),
      .fifo_out_data(read_word),
      .fifo_count(read_count)
  );

  wire write_event = mov_wdone_valid & ~mov_wdone_owner;

  mdo_fifo #(
      .WIDTH (DONE_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_write_done (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(write_event),
      .fifo_in_ready(write_in_ready),
      .fifo_in_data({mov_wdone_id, mov_wdone_error}),
      .fifo_out_valid(write_valid),
      .fifo_out_ready(write_ready),
      .fifo_out_data(write_word),
      .fifo_count(write_count)
  );

  mdo_fifo #(
      .WIDTH (FULL_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(full_valid),
      .fifo_in_ready(fullq_in_ready),
      .fifo_in_data({full_slot, full_gen}),
      .fifo_out_valid(fullq_valid),
      .fifo_out_ready(fullq_ready),
      .fifo_out_data(fullq_word),
      .fifo_count(fullq_count)
  );

  // Inbound checks and matcher requests

  mdo_recv_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .front_enable(ready_all),
      .front_init_done(front_init_done),
      .xp_rcv_msg_valid(xp_rcv_msg_valid),
      .rcv_msg_ready(rcv_msg_ready),
      .xp_rcv_msg_data(xp_rcv_msg_data),
      .xp_rcv_msg_peer(xp_rcv_msg_peer),
      .rcv_match_valid(rcv_match_valid),
      .mat_match_ready(mat_match_ready),
      .rcv_match_comm(rcv_match_comm),
      .rcv_match_rank(rcv_match_rank),
      .rcv_match_tag(rcv_match_tag),
      .rcv_match_id(rcv_match_id),
      .mat_decision_valid(mat_decision_valid),
      .mat_decision_found(mat_decision_found),
      .mat_decision_slot(mat_decision_slot),
      .mat_decision_id(mat_decision_id),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_slot(start_slot),
      .start_entry(start_entry),
      .start_peer(start_peer),
      .start_send_slot(start_send_slot),
      .start_send_gen(start_send_gen),
      .start_src_rank(start_src_rank),
      .start_tag(start_tag),
      .start_dst_rank(start_dst_rank),
      .start_length(start_length),
      .start_addr(start_addr),
      .finack_valid(finack_valid),
      .finack_ready(finack_ready),
      .finack_slot(finack_slot),
      .finack_gen(finack_gen),
      .finack_send_slot(finack_send_slot),
      .finack_send_gen(finack_send_gen),
      .index_valid(index_valid),
      .index_ready(index_ready),
      .index_op(index_word[INDEX_W-1-:2]),
      .index_key(index_word[INDEX_W-3-:KEY_W]),
      .index_slot(index_word[MDO_SLOT_W+MDO_GEN_W+3-1-:MDO_SLOT_W]),
      .index_gen(index_word[MDO_GEN_W+3-1-:MDO_GEN_W]),
      .index_entry(index_word[2:0]),
      .full_valid(full_valid),
      .full_slot(full_slot),
      .full_gen(full_gen),
      .front_busy(front_busy),
      .front_cnt_unmatched(front_cnt_unmatched)
  );

  // Free slots, owed messages and transfers to sequence

  wire free_top_valid;
  wire [MDO_SLOT_W-1:0] free_top_slot;
  wire [MDO_SLOT_W:0] free_count;
  wire free_init_done;
  reg free_push_s5;
  reg owe_push_s5;
  reg issue_push_s5;
  reg [MDO_SLOT_W-1:0] slot_s5;
  wire owe_head_valid;
  wire [MDO_SLOT_W-1:0] owe_head_slot;
  wire [MDO_SLOT_W:0] owe_count;
  wire issue_pick_valid;
  wire [MDO_SLOT_W-1:0] issue_pick_slot;
  wire issue_pick_take;
  wire [MDO_SLOT_W:0] issue_count;
  reg grant_post;
  reg grant_drain;

  // A slot returns to the stack only from the write that frees it.
  mdo_recv_stack u_free (
      .clk(clk),
      .rst_n(rst_n),
      .stk_init_done(free_init_done),
      .stk_push(free_push_s5),
      .stk_push_slot(slot_s5),
      .stk_top_valid(free_top_valid),
      .stk_top_slot(free_top_slot),
      .stk_pop(grant_post),
      .stk_count(free_count)
  );

  mdo_recv_queue u_owe (
      .clk(clk),
      .rst_n(rst_n),
      .que_push(owe_push_s5),
      .que_push_slot(slot_s5),
      .que_head_valid(owe_head_valid),
      .que_head_slot(owe_head_slot),
      .que_pop(grant_drain),
      .que_count(owe_count)
  );

  mdo_recv_queue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .que_push(issue_push_s5),
      .que_push_slot(slot_s5),
      .que_head_valid(issue_pick_valid),
      .que_head_slot(issue_pick_slot),
      .que_pop(issue_pick_take),
      .que_count(issue_count)
  );

  // Slot pipeline: an operation is chosen in stage 0, asks for its slot word
  // in stage 1, finds it in stage 4 with every earlier update forwarded,
  // and its results leave from the flops of stage 5.

  reg op_valid_s0;
  reg [3:0] op_s0;
  reg [MDO_SLOT_W-1:0] slot_s0;
  reg op_valid_s1;
  reg [3:0] op_s1;
  reg [MDO_SLOT_W-1:0] slot_s1;
  reg op_valid_s2;
  reg [3:0] op_s2;
  reg op_valid_s3;
  reg [3:0] op_s3;
  reg [MDO_SLOT_W-1:0] slot_s2;
  reg [MDO_SLOT_W-1:0] slot_s3;
  reg op_valid_s4;
  reg [3:0] op_s4;
  reg [MDO_SLOT_W-1:0] slot_s4;
  reg op_valid_s5;
  reg [3:0] op_s5;
  wire [SLOT_WORD_W-1:0] word_s4;
  wire [SLOT_WORD_W-1:0] word_new_s4;

  mdo_recv_table #(
      .WIDTH (SLOT_WORD_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_read(op_valid_s1 & (op_s1 != OP_INIT)),
      .tbl_read_addr(slot_s1),
      .tbl_write(op_valid_s4),
      .tbl_write_addr(slot_s4),
      .tbl_write_data(word_new_s4),
      .tbl_read_data(word_s4)
  );

  // output queues filled by stage 5
  wire [3:0] ctl_count;
  wire [3:0] cpl_count;
  wire [3:0] index_count;
  wire [3:0] unpost_count;
  wire unpost_in_ready;

  // Count the operations in stages 1 to 5 that may push to each queue
  function [3:0] class_of;
    input valid;
    input [3:0] op;
    begin
      class_of[0] = valid & (op == OP_DRAIN);
      class_of[1] = valid & (op == OP_FIN_ACK);
      class_of[2] = valid & ((op == OP_START) | (op == OP_FIN_ACK) | (op == OP_DRAIN)
          | (op == OP_SWEEP));
      class_of[3] = valid & (op == OP_SWEEP);
    end
  endfunction

  wire [3:0] class_s1 = class_of(op_valid_s1, op_s1);
  wire [3:0] class_s2 = class_of(op_valid_s2, op_s2);
  wire [3:0] class_s3 = class_of(op_valid_s3, op_s3);
  wire [3:0] class_s4 = class_of(op_valid_s4, op_s4);
  wire [3:0] class_s5 = class_of(op_valid_s5, op_s5);

  // Add up one class over the five stages
  function [3:0] in_flight;
    input [4:0] stages;
    begin
      in_flight = {3'd0, stages[0]} + {3'd0, stages[1]} + {3'd0, stages[2]} + {3'd0, stages[3]}
          + {3'd0, stages[4]};
    end
  endfunction

  wire [3:0] ctl_flight = in_flight(
      {class_s1[0], class_s2[0], class_s3[0], class_s4[0], class_s5[0]}
  );
  wire [3:0] cpl_flight = in_flight(
      {class_s1[1], class_s2[1], class_s3[1], class_s4[1], class_s5[1]}
  );
  wire [3:0] index_flight = in_flight(
      {class_s1[2], class_s2[2], class_s3[2], class_s4[2], class_s5[2]}
  );
  wire [3:0] unpost_flight = in_flight(
      {class_s1[3], class_s2[3], class_s3[3], class_s4[3], class_s5[3]}
  );
  wire ctl_room = (ctl_count + ctl_flight) < 4'd8;
  wire cpl_room = (cpl_count + cpl_flight) < 4'd8;
  wire index_room = (index_count + index_flight) < 4'd8;
  wire unpost_room = (unpost_count + unpost_flight) < 4'd8;

  // unpost fence
  wire [7:0] match_count;
  wire [7:0] decision_count;
  wire [FENCE_W-1:0] fence_word;
  wire fence_due;
  wire fence_ready;

  wire walk_valid;
  wire [MDO_SLOT_W-1:0] walk_slot;
  wire sweep_wait = class_s1[3] | class_s2[3] | class_s3[3];

  // post register toward the matcher
  reg post_valid_q;
  wire back_from_s4;

  // descriptor RAM port use
  wire end_valid;
  wire end_ready;
  wire [MDO_SLOT_W-1:0] end_slot;
  wire [MDO_SLOT_W-1:0] end_issued;

  // An ANY_SOURCE post reads its communicator's size and rank map base in
  // the cycle of its grant, on the loader's port when the loader leaves it free.
  wire post_slot_ok = free_top_valid & ~post_valid_q & (~dsc_any_source | ~ldr_comm_rd_valid);

  // choose the operation of this cycle
  reg grant_post_done;
  reg grant_start;
  reg grant_finack;
  reg grant_full;
  reg grant_read;
  reg grant_write;
  reg grant_end;
  reg grant_unposted;
  reg grant_sweep;
  always @(*) begin
    grant_post_done = 1'b0;
    grant_start = 1'b0;
    grant_finack = 1'b0;
    grant_full = 1'b0;
    grant_read = 1'b0;
    grant_write = 1'b0;
    grant_end = 1'b0;
    grant_unposted = 1'b0;
    grant_post = 1'b0;
    grant_drain = 1'b0;
    grant_sweep = 1'b0;
    if (init_active_q) begin
      grant_post_done = 1'b0;
    end else if (mat_post_done_valid) begin
      grant_post_done = 1'b1;
    end else if (start_valid & index_room) begin
      grant_start = 1'b1;
    end else if (finack_valid & index_room & cpl_room) begin
      grant_finack = 1'b1;
    end else if (fullq_valid) begin
      grant_full = 1'b1;
    end else if (read_valid) begin
      grant_read = 1'b1;
    end else if (write_valid) begin
      grant_write = 1'b1;
    end else if (end_valid) begin
      grant_end = 1'b1;
    end else if (fence_due) begin
      grant_unposted = 1'b1;
    end else if (ready_all & dsp_rcv_valid & post_slot_ok) begin
      grant_post = 1'b1;
    end else if (owe_head_valid & ctl_room & index_room) begin
      grant_drain = 1'b1;
    end else if (walk_valid & unpost_room & index_room) begin
      grant_sweep = 1'b1;
    end
  end

  assign start_ready = grant_start;
  assign finack_ready = grant_finack;
  assign fullq_ready = grant_full;
  assign read_ready = grant_read;
  assign write_ready = grant_write;
  assign end_ready = grant_end;
  assign fence_ready = grant_unposted;
  assign rcv_dsp_ready = grant_post;
  assign rcv_comm_rd_valid = grant_post & dsc_any_source;
  assign rcv_comm_rd_id = dsc_comm;

  always @(*) begin
    op_valid_s0 = 1'b1;
    op_s0 = OP_SWEEP;
    slot_s0 = walk_slot;
    if (init_active_q) begin
      op_s0   = OP_INIT;
      slot_s0 = init_index_q;
    end else if (grant_post_done) begin
      op_s0   = OP_POST_DONE;
      slot_s0 = mat_post_done_slot;
    end else if (grant_start) begin
      op_s0   = OP_START;
      slot_s0 = start_slot;
    end else if (grant_finack) begin
      op_s0   = OP_FIN_ACK;
      slot_s0 = finack_slot;
    end else if (grant_full) begin
      op_s0   = OP_FULL;
      slot_s0 = fullq_word[FULL_W-1-:MDO_SLOT_W];
    end else if (grant_read) begin
      op_s0   = OP_READ_DONE;
      slot_s0 = read_word[READ_W-1-:MDO_SLOT_W];
    end else if (grant_write) begin
      op_s0   = OP_WRITE_DONE;
      slot_s0 = write_word[DONE_W-1-:MDO_SLOT_W];
    end else if (grant_end) begin
      op_s0   = OP_END;
      slot_s0 = end_slot;
    end else if (grant_unposted) begin
      op_s0   = OP_UNPOSTED;
      slot_s0 = fence_word[FENCE_W-1-:MDO_SLOT_W];
    end else if (grant_post) begin
      op_s0   = OP_POST;
      slot_s0 = free_top_slot;
    end else if (grant_drain) begin
      op_s0   = OP_DRAIN;
      slot_s0 = owe_head_slot;
    end else if (!grant_sweep) begin
      op_valid_s0 = 1'b0;
    end
  end

  // operation payloads, taken at the grant
  reg [MDO_SCHED_W-1:0] pay_sched_s1;
  reg [MDO_RUN_W-1:0] pay_run_s1;
  reg [MDO_VERTEX_W-1:0] pay_vertex_s1;
  reg [MDO_PEER_W-1:0] pay_peer_s1;
  reg [MDO_COMM_W-1:0] pay_comm_s1;
  reg [MDO_RANK_W-1:0] pay_rank_s1;
  reg [MDO_TAG_W-1:0] pay_tag_s1;
  reg [MDO_LEN_W-1:0] pay_length_s1;
  reg pay_reduce_s1;
  reg [MDO_FMT_W-1:0] pay_format_s1;
  reg pay_ok_s1;
  reg pay_forwarded_s1;
  reg [MDO_CHUNK_W-1:0] pay_chunk_s1;
  reg [2:0] pay_entry_s1;
  reg [MDO_SLOT_W-1:0] pay_send_slot_s1;
  reg [MDO_GEN_W-1:0] pay_gen_s1;
  reg [MDO_GEN_W-1:0] pay_send_gen_s1;
  reg [MDO_RANK_W-1:0] pay_dst_s1;
  reg [MDO_SLOT_W-1:0] pay_issued_s1;
  reg [MDO_ADDR_W-1:0] pay_addr_s1;
  reg pay_any_source_s1;
  reg pay_any_tag_s1;
  reg [MDO_RANK_W-1:0] pay_src_s1;
  reg [MDO_TAG_W-1:0] pay_tag_start_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_s1 <= OP_INIT;
      op_valid_s2 <= 1'b0;
      op_s2 <= OP_INIT;
      op_valid_s3 <= 1'b0;
      op_s3 <= OP_INIT;
      op_valid_s4 <= 1'b0;
      op_s4 <= OP_INIT;
      op_valid_s5 <= 1'b0;
      op_s5 <= OP_INIT;
    end else begin
      op_valid_s1 <= op_valid_s0;
      op_s1 <= op_s0;
      op_valid_s2 <= op_valid_s1;
      op_s2 <= op_s1;
      op_valid_s3 <= op_valid_s2;
      op_s3 <= op_s2;
      op_valid_s4 <= op_valid_s3;
      op_s4 <= op_s3;
      op_valid_s5 <= op_valid_s4;
      op_s5 <= op_s4;
    end
  end

  always @(posedge clk) begin
    slot_s1 <= slot_s0;
    slot_s2 <= slot_s1;
    slot_s3 <= slot_s2;
    slot_s4 <= slot_s3;
    slot_s5 <= slot_s4;
    pay_sched_s1 <= dsc_sched;
    pay_run_s1 <= dsc_run;
    pay_vertex_s1 <= dsc_vertex;
    pay_comm_s1 <= dsc_comm;
    pay_rank_s1 <= dsc_rank;
    pay_tag_s1 <= dsc_tag;
    pay_length_s1 <= grant_start ? start_length : dsc_length;
    pay_reduce_s1 <= dsc_reduce;
    pay_format_s1 <= dsc_format;
    pay_ok_s1 <= grant_read ? read_word[MDO_CHUNK_W+1] : grant_write ? write_word[0] :
        mat_post_done_ok;
    pay_forwarded_s1 <= read_word[MDO_CHUNK_W];
    pay_chunk_s1 <= read_word[MDO_CHUNK_W-1:0];
    pay_entry_s1 <= start_entry;
    pay_send_slot_s1 <= grant_finack ? finack_send_slot : start_send_slot;
    pay_send_gen_s1 <= grant_finack ? finack_send_gen : start_send_gen;
    pay_gen_s1 <= grant_finack ? finack_gen : grant_full ? fullq_word[MDO_GEN_W-1:0] :
        fence_word[8+:MDO_GEN_W];
    pay_peer_s1 <= grant_start ? start_peer : dsc_peer;
    pay_dst_s1 <= grant_start ? start_dst_rank : dsc_local_rank;
    pay_issued_s1 <= end_issued;
    pay_addr_s1 <= start_addr;
    pay_any_source_s1 <= dsc_any_source;
    pay_any_tag_s1 <= dsc_any_tag;
    pay_src_s1 <= start_src_rank;
    pay_tag_start_s1 <= start_tag;
  end

  // Carry the payload to stage 4. The communicator read of a post returns
  // in stage 1 and joins it there.
  localparam PAY_W = MDO_SCHED_W + MDO_RUN_W + MDO_VERTEX_W + MDO_PEER_W + MDO_COMM_W + 3 * MDO_RANK_W
      + 2 * MDO_TAG_W + MDO_LEN_W + 1 + MDO_FMT_W + 2 + MDO_CHUNK_W + 3 + 2 * MDO_SLOT_W
      + 2 * MDO_GEN_W + MDO_ADDR_W + 2 + MDO_RANK_W + MDO_RANKMAP_W;

  wire [PAY_W-1:0] pay_s1 = {
    pay_sched_s1,
    pay_run_s1,
    pay_vertex_s1,
    pay_peer_s1,
    pay_comm_s1,
    pay_rank_s1,
    pay_dst_s1,
    pay_src_s1,
    pay_tag_s1,
    pay_tag_start_s1,
    pay_length_s1,
    pay_reduce_s1,
    pay_format_s1,
    pay_ok_s1,
    pay_forwarded_s1,
    pay_chunk_s1,
    pay_entry_s1,
    pay_send_slot_s1,
    pay_issued_s1,
    pay_gen_s1,
    pay_send_gen_s1,
    pay_addr_s1,
    pay_any_source_s1,
    pay_any_tag_s1,
    csr_comm_rd_size,
    csr_comm_rd_base
  };
  reg [PAY_W-1:0] pay_s2;
  reg [PAY_W-1:0] pay_s3;
  reg [PAY_W-1:0] pay_s4;

  always @(posedge clk) begin
    pay_s2 <= pay_s1;
    pay_s3 <= pay_s2;
    pay_s4 <= pay_s3;
  end

  wire [MDO_SCHED_W-1:0] pay_sched_s4;
  wire [MDO_RUN_W-1:0] pay_run_s4;
  wire [MDO_VERTEX_W-1:0] pay_vertex_s4;
  wire [MDO_PEER_W-1:0] pay_peer_s4;
  wire [MDO_COMM_W-1:0] pay_comm_s4;
  wire [MDO_RANK_W-1:0] pay_rank_s4;
  wire [MDO_RANK_W-1:0] pay_dst_s4;
  wire [MDO_RANK_W-1:0] pay_src_s4;
  wire [MDO_TAG_W-1:0] pay_tag_s4;
  wire [MDO_TAG_W-1:0] pay_tag_start_s4;
  wire [MDO_LEN_W-1:0] pay_length_s4;
  wire pay_reduce_s4;
  wire [MDO_FMT_W-1:0] pay_format_s4;
  wire pay_ok_s4;
  wire pay_forwarded_s4;
  wire [MDO_CHUNK_W-1:0] pay_chunk_s4;
  wire [2:0] pay_entry_s4;
  wire [MDO_SLOT_W-1:0] pay_send_slot_s4;
  wire [MDO_SLOT_W-1:0] pay_issued_s4;
  wire [MDO_GEN_W-1:0] pay_gen_s4;
  wire [MDO_GEN_W-1:0] pay_send_gen_s4;
  wire [MDO_ADDR_W-1:0] pay_addr_s4;
  wire pay_any_source_s4;
  wire pay_any_tag_s4;
  wire [MDO_RANK_W-1:0] pay_size_s4;
  wire [MDO_RANKMAP_W-1:0] pay_base_s4;

  assign {
    pay_sched_s4,
    pay_run_s4,
    pay_vertex_s4,
    pay_peer_s4,
    pay_comm_s4,
    pay_rank_s4,
    pay_dst_s4,
    pay_src_s4,
    pay_tag_s4,
    pay_tag_start_s4,
    pay_length_s4,
    pay_reduce_s4,
    pay_format_s4,
    pay_ok_s4,
    pay_forwarded_s4,
    pay_chunk_s4,
    pay_entry_s4,
    pay_send_slot_s4,
    pay_issued_s4,
    pay_gen_s4,
    pay_send_gen_s4,
    pay_addr_s4,
    pay_any_source_s4,
    pay_any_tag_s4,
    pay_size_s4,
    pay_base_s4
  } = pay_s4;

  // Stage 4: update the slot word

  wire [2:0] old_st = word_s4[SW_ST+:3];
  wire [MDO_SCHED_W-1:0] old_sched = word_s4[SW_SCHED+:MDO_SCHED_W];
  wire [MDO_GEN_W-1:0] old_gen = word_s4[SW_GEN+:MDO_GEN_W];
  wire [MDO_SLOT_W-1:0] old_send_slot = word_s4[SW_SSLOT+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] old_send_gen = word_s4[SW_SGEN+:MDO_GEN_W];
  wire [MDO_PEER_W-1:0] old_speer = word_s4[SW_SPEER+:MDO_PEER_W];
  wire do_free;
  wire do_chunk_free;
  wire do_delete;
  wire do_back;
  wire do_cpl;
  wire do_stale;
  wire do_abort;
  wire [MDO_ERR_W-1:0] abort_code;
  wire do_insert;
  wire do_retire;
  wire do_unpost;
  wire do_ctl;
  wire do_withdraw;
  wire do_xfer_write;
  wire owe_push_s4;
  wire issue_push_s4;
  wire [255:0] ctl_data_s4;
  wire [MDO_PEER_W-1:0] ctl_peer_s4;
  wire ctl_lookup_s4;
  wire [MDO_RANKMAP_W-1:0] ctl_index_s4;
  wire withdraw_found_s4;
  wire [MDO_RANK_W-1:0] withdraw_rank_s4;
  wire withdraw_past_first_s4;
  wire withdraw_past_cancel_s4;
  wire [MDO_RANK_W-1:0] first_copy_s4;
  wire [MDO_RANK_W-1:0] start_cancel_s4;

  mdo_recv_update u_update (
      .op_s4(op_s4),
      .slot_s4(slot_s4),
      .word_s4(word_s4),
      .abt_aborting(abt_aborting),
      .csr_incarnation(csr_incarnation),
      .pay_sched_s4(pay_sched_s4),
      .pay_run_s4(pay_run_s4),
      .pay_vertex_s4(pay_vertex_s4),
      .pay_peer_s4(pay_peer_s4),
      .pay_comm_s4(pay_comm_s4),
      .pay_rank_s4(pay_rank_s4),
      .pay_tag_s4(pay_tag_s4),
      .pay_length_s4(pay_length_s4),
      .pay_reduce_s4(pay_reduce_s4),
      .pay_format_s4(pay_format_s4),
      .pay_ok_s4(pay_ok_s4),
      .pay_forwarded_s4(pay_forwarded_s4),
      .pay_send_slot_s4(pay_send_slot_s4),
      .pay_gen_s4(pay_gen_s4),
      .pay_send_gen_s4(pay_send_gen_s4),
      .pay_dst_s4(pay_dst_s4),
      .pay_issued_s4(pay_issued_s4),
      .pay_any_source_s4(pay_any_source_s4),
      .pay_any_tag_s4(pay_any_tag_s4),
      .pay_size_s4(pay_size_s4),
      .pay_base_s4(pay_base_s4),
      .pay_src_s4(pay_src_s4),
      .pay_tag_start_s4(pay_tag_start_s4),
      .abort_visit_s4(op_s4 == OP_SWEEP),
      .withdraw_found_s4(withdraw_found_s4),
      .withdraw_rank_s4(withdraw_rank_s4),
      .withdraw_past_first_s4(withdraw_past_first_s4),
      .withdraw_past_cancel_s4(withdraw_past_cancel_s4),
      .first_copy_s4(first_copy_s4),
      .start_cancel_s4(start_cancel_s4),
      .word_new_s4(word_new_s4),
      .do_free(do_free),
      .do_chunk_free(do_chunk_free),
      .do_delete(do_delete),
      .do_back(do_back),
      .do_cpl(do_cpl),
      .do_stale(do_stale),
      .do_abort(do_abort),
      .abort_code(abort_code),
      .do_insert(do_insert),
      .do_retire(do_retire),
      .do_unpost(do_unpost),
      .do_ctl(do_ctl),
      .do_withdraw(do_withdraw),
      .do_xfer_write(do_xfer_write),
      .owe_push_s4(owe_push_s4),
      .issue_push_s4(issue_push_s4),
      .ctl_data_s4(ctl_data_s4),
      .ctl_peer_s4(ctl_peer_s4),
      .ctl_lookup_s4(ctl_lookup_s4),
      .ctl_index_s4(ctl_index_s4)
  );

  wire s4_live = op_valid_s4;

  // Slot lists per schedule, which an abort walks in place of all slots

  mdo_recv_list u_list (
      .clk(clk),
      .rst_n(rst_n),
      .list_read_valid_s1(op_valid_s1),
      .list_read_slot_s1(slot_s1),
      .list_valid_s3(op_valid_s3),
      .list_slot_s3(slot_s3),
      .list_append_s4(op_s4 == OP_POST),
      .list_append_sched_s4(pay_sched_s4),
      .list_remove_s4(do_free),
      .list_visit_s3(op_s3 == OP_SWEEP),
      .list_visit_wait(sweep_wait),
      .abt_aborting(abt_aborting),
      .walk_valid(walk_valid),
      .walk_slot(walk_slot)
  );

  // Stage 5: register the results of stage 4

  localparam CTL_W = 1 + MDO_RANKMAP_W + MDO_RUN_W + MDO_PEER_W + MDO_SCHED_W + 256;
  localparam CPL_W = MDO_SCHED_W + MDO_VERTEX_W;
  localparam UNPOST_W = MDO_SLOT_W + MDO_GEN_W;

  reg ctl_push;
  reg [CTL_W-1:0] ctl_word_s5;
  reg cpl_push;
  reg [CPL_W-1:0] cpl_word_s5;
  reg index_push;
  reg [INDEX_W-1:0] index_word_s5;
  reg unpost_push;
  reg [UNPOST_W-1:0] unpost_word_s5;
  reg xfer_write_s5;
  reg drop_s5;
  reg [MDO_SCHED_W-1:0] sched_s5;
  reg [MDO_ADDR_W-1:0] addr_s5;
  reg [MDO_LEN_W-1:0] length_s5;
  reg [MDO_PEER_W-1:0] peer_s5;
  reg [MDO_CHUNK_W-1:0] chunk_s5;

  wire [1:0] index_kind = do_insert ? IDX_INSERT : do_delete ? IDX_DELETE : IDX_RETIRE;
  wire [KEY_W-1:0] index_key_s4 = do_insert ? {pay_peer_s4, pay_send_slot_s4, pay_send_gen_s4} :
      {old_speer, old_send_slot, old_send_gen};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_push_s5 <= 1'b0;
      owe_push_s5 <= 1'b0;
      issue_push_s5 <= 1'b0;
      ctl_push <= 1'b0;
      cpl_push <= 1'b0;
      index_push <= 1'b0;
      unpost_push <= 1'b0;
      xfer_write_s5 <= 1'b0;
      drop_s5 <= 1'b0;
    end else begin
      free_push_s5 <= s4_live & do_free;
      owe_push_s5 <= s4_live & owe_push_s4;
      issue_push_s5 <= s4_live & issue_push_s4;
      ctl_push <= s4_live & do_ctl;
      cpl_push <= s4_live & do_cpl;
      index_push <= s4_live & (do_insert | do_delete | do_retire);
      unpost_push <= s4_live & do_unpost;
      xfer_write_s5 <= s4_live & do_xfer_write;
      drop_s5 <= s4_live & do_chunk_free;
    end
  end

  always @(posedge clk) begin
    ctl_word_s5 <= {
      ctl_lookup_s4, ctl_index_s4, word_s4[SW_RUN+:MDO_RUN_W], ctl_peer_s4, old_sched, ctl_data_s4
    };
    cpl_word_s5 <= {old_sched, word_s4[SW_VERTEX+:MDO_VERTEX_W]};
    index_word_s5 <= {index_kind, index_key_s4, slot_s4, old_gen, pay_entry_s4};
    unpost_word_s5 <= {slot_s4, old_gen};
    sched_s5 <= old_sched;
    addr_s5 <= pay_addr_s4;
    length_s5 <= pay_length_s4;
    peer_s5 <= pay_peer_s4;
    chunk_s5 <= pay_chunk_s4;
  end

  // Output queues

  wire ctl_in_ready;
  wire ctl_done;
  wire [3:0] withdraw_count;
  wire cpl_in_ready;
  wire index_in_ready;
  wire [2:0] fence_count;

  mdo_recv_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_push(ctl_push),
      .ctl_word(ctl_word_s5),
      .ctl_in_ready(ctl_in_ready),
      .ctl_count(ctl_count),
      .rcv_ctl_valid(rcv_ctl_valid),
      .xp_rcv_ctl_ready(xp_rcv_ctl_ready),
      .rcv_ctl_peer(rcv_ctl_peer),
      .rcv_ctl_sched(rcv_ctl_sched),
      .rcv_ctl_data(rcv_ctl_data),
      .rcv_ctl_run(rcv_ctl_run),
      .ctl_done(ctl_done),
      .withdraw_count(withdraw_count),
      .withdraw_valid(s4_live & do_withdraw),
      .withdraw_slot(slot_s4),
      .withdraw_gen(old_gen),
      .withdraw_found(withdraw_found_s4),
      .withdraw_rank(withdraw_rank_s4),
      .withdraw_first(first_copy_s4),
      .withdraw_cancel(start_cancel_s4),
      .withdraw_past_first(withdraw_past_first_s4),
      .withdraw_past_cancel(withdraw_past_cancel_s4),
      .hold_valid(op_valid_s4 & ((op_s4 == OP_START) | (op_s4 == OP_UNPOSTED))),
      .hold_slot(slot_s4),
      .rcv_rankmap_rd_valid(rcv_rankmap_rd_valid),
      .rcv_rankmap_rd_index(rcv_rankmap_rd_index),
      .ldr_rankmap_rd_valid(ldr_rankmap_rd_valid),
      .csr_rankmap_rd_peer(csr_rankmap_rd_peer),
      .cpl_push(cpl_push),
      .cpl_word(cpl_word_s5),
      .cpl_in_ready(cpl_in_ready),
      .cpl_count(cpl_count),
      .rcv_cpl_valid(rcv_cpl_valid),
      .rsv_rcv_cpl_ready(rsv_rcv_cpl_ready),
      .rcv_cpl_sched(rcv_cpl_sched),
      .rcv_cpl_vertex(rcv_cpl_vertex),
      .index_push(index_push),
      .index_in_word(index_word_s5),
      .index_in_ready(index_in_ready),
      .index_count(index_count),
      .index_valid(index_valid),
      .index_ready(index_ready),
      .index_word(index_word),
      .unpost_push(unpost_push),
      .unpost_word(unpost_word_s5),
      .unpost_in_ready(unpost_in_ready),
      .unpost_count(unpost_count),
      .rcv_unpost_valid(rcv_unpost_valid),
      .mat_unpost_ready(mat_unpost_ready),
      .rcv_unpost_slot(rcv_unpost_slot),
      .rcv_match_valid(rcv_match_valid),
      .mat_match_ready(mat_match_ready),
      .mat_decision_valid(mat_decision_valid),
      .fence_due(fence_due),
      .fence_ready(fence_ready),
      .fence_word(fence_word),
      .fence_count(fence_count),
      .match_count(match_count),
      .decision_count(decision_count)
  );

  // Posts toward the matcher

  reg [ MDO_SLOT_W-1:0] post_slot_q;
  reg [MDO_SCHED_W-1:0] post_sched_q;
  reg [ MDO_COMM_W-1:0] post_comm_q;
  reg [ MDO_RANK_W-1:0] post_rank_q;
  reg [  MDO_TAG_W-1:0] post_tag_q;
  reg                   post_any_source_q;
  reg                   post_any_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid_q <= 1'b0;
    end else begin
      if (grant_post) begin
        post_valid_q <= 1'b1;
      end else if (mat_post_ready) begin
        post_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_post) begin
      post_slot_q <= free_top_slot;
      post_sched_q <= dsc_sched;
      post_comm_q <= dsc_comm;
      post_rank_q <= dsc_rank;
      post_tag_q <= dsc_tag;
      post_any_source_q <= dsc_any_source;
      post_any_tag_q <= dsc_any_tag;
    end
  end

  assign rcv_post_valid = post_valid_q;
  assign rcv_post_slot = post_slot_q;
  assign rcv_post_sched = post_sched_q;
  assign rcv_post_comm = post_comm_q;
  assign rcv_post_rank = post_rank_q;
  assign rcv_post_tag = post_tag_q;
  assign rcv_post_any_source = post_any_source_q;
  assign rcv_post_any_tag = post_any_tag_q;

  // Hand-backs, aborts and counters

  reg back_valid_q;
  reg [MDO_SCHED_W-1:0] back_sched_q;
  reg [MDO_VERTEX_W-1:0] back_vertex_q;
  reg abort_valid_q;
  reg [MDO_SCHED_W-1:0] abort_sched_q;
  reg [MDO_ERR_W-1:0] abort_error_q;
  reg stale_q;

  assign back_from_s4 = s4_live & do_back;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q <= 1'b0;
      back_sched_q <= {MDO_SCHED_W{1'b0}};
      back_vertex_q <= {MDO_VERTEX_W{1'b0}};
      abort_valid_q <= 1'b0;
      abort_sched_q <= {MDO_SCHED_W{1'b0}};
      abort_error_q <= MDO_ERR_NONE;
      stale_q <= 1'b0;
    end else begin
      back_valid_q <= back_from_s4;
      if (back_from_s4) begin
        back_sched_q  <= old_sched;
        back_vertex_q <= word_s4[SW_VERTEX+:MDO_VERTEX_W];
      end
      abort_valid_q <= s4_live & do_abort;
      abort_sched_q <= old_sched;
      abort_error_q <= abort_code;
      stale_q <= s4_live & do_stale;
    end
  end

  assign rcv_back_valid = back_valid_q;
  assign rcv_back_sched = back_sched_q;
  assign rcv_back_vertex = back_vertex_q;
  assign rcv_abort_valid = abort_valid_q;
  assign rcv_abort_sched = abort_sched_q;
  assign rcv_abort_error = abort_error_q;
  assign rcv_cnt_stale = stale_q;
  assign rcv_cnt_unmatched = front_cnt_unmatched;

  // Transfer words, piece sequencer and operand prefetch

  wire issue_active;
  wire [MDO_SCHED_W-1:0] issue_sched;
  wire issue_chunk_req;
  wire issue_free_valid;
  wire pf_free_valid;
  wire pf_req_room;
  wire [MDO_SCHED_COUNT-1:0] pf_busy;

  mdo_recv_xfer u_xfer (
      .clk(clk),
      .rst_n(rst_n),
      .abt_aborting(abt_aborting),
      .xfer_post_valid(grant_post),
      .xfer_post_slot(free_top_slot),
      .xfer_post_run(dsc_run),
      .dsp_rcv_desc(dsp_rcv_desc),
      .xfer_write(xfer_write_s5),
      .xfer_slot(slot_s5),
      .xfer_addr(addr_s5),
      .xfer_length(length_s5),
      .xfer_peer(peer_s5),
      .issue_pick_valid(issue_pick_valid),
      .issue_pick_slot(issue_pick_slot),
      .issue_pick_take(issue_pick_take),
      .drop_valid(drop_s5),
      .drop_chunk(chunk_s5),
      .release_valid(free_push_s5),
      .release_slot(slot_s5),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_slot(end_slot),
      .end_issued(end_issued),
      .issue_active(issue_active),
      .issue_sched(issue_sched),
      .issue_chunk_req(issue_chunk_req),
      .issue_free_valid(issue_free_valid),
      .pf_free_valid(pf_free_valid),
      .pf_req_room(pf_req_room),
      .pf_busy(pf_busy),
      .rcv_rd_valid(rcv_rd_valid),
      .xp_rcv_rd_ready(xp_rcv_rd_ready),
      .rcv_rd_peer(rcv_rd_peer),
      .rcv_rd_sched(rcv_rd_sched),
      .rcv_rd_slot(rcv_rd_slot),
      .rcv_rd_remote_addr(rcv_rd_remote_addr),
      .rcv_rd_local_addr(rcv_rd_local_addr),
      .rcv_rd_bytes(rcv_rd_bytes),
      .rcv_rd_reduce(rcv_rd_reduce),
      .rcv_rd_chunk(rcv_rd_chunk),
      .rcv_rd_format(rcv_rd_format),
      .rcv_rd_operator(rcv_rd_operator),
      .rcv_rd_saturate(rcv_rd_saturate),
      .rcv_rd_run(rcv_rd_run),
      .rcv_chunk_valid(rcv_chunk_valid),
      .mov_chunk_ready(mov_chunk_ready),
      .mov_chunk_id(mov_chunk_id),
      .rcv_chunk_sched(rcv_chunk_sched),
      .rcv_chunk_addr(rcv_chunk_addr),
      .rcv_chunk_bytes(rcv_chunk_bytes),
      .rcv_chunk_free_valid(rcv_chunk_free_valid),
      .rcv_chunk_free_id(rcv_chunk_free_id),
      .mov_chunk_open(mov_chunk_open),
      .rcv_chunk_hold(rcv_chunk_hold)
  );

  // Per-schedule holdings: slots, queued messages and completions

  reg [MDO_SLOT_W:0] held_q[0:MDO_SCHED_COUNT-1];
  // a withdrawn message leaves the count as if it had been sent
  wire ctl_pop = ctl_done;
  reg [MDO_SCHED_W-1:0] withdraw_sched_q;
  reg [3:0] withdraw_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_count_q <= 4'd0;
      withdraw_sched_q <= {MDO_SCHED_W{1'b0}};
    end else begin
      withdraw_count_q <= withdraw_count;
      withdraw_sched_q <= old_sched;
    end
  end

  wire cpl_pop = rcv_cpl_valid & rsv_rcv_cpl_ready;
  wire [MDO_SCHED_W-1:0] ctl_push_sched = ctl_word_s5[256+:MDO_SCHED_W];
  wire [MDO_SCHED_W-1:0] cpl_push_sched = cpl_word_s5[CPL_W-1-:MDO_SCHED_W];
  reg [MDO_SCHED_COUNT-1:0] busy;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin
        held_q[s] <= {(MDO_SLOT_W + 1) {1'b0}};
      end
    end else begin
      for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin
        held_q[s] <= held_q[s]
            + {{MDO_SLOT_W{1'b0}}, grant_post && (dsc_sched == s[MDO_SCHED_W-1:0])}
            + {{MDO_SLOT_W{1'b0}}, ctl_push && (ctl_push_sched == s[MDO_SCHED_W-1:0])}
            + {{MDO_SLOT_W{1'b0}}, cpl_push && (cpl_push_sched == s[MDO_SCHED_W-1:0])}
            - {{MDO_SLOT_W{1'b0}}, free_push_s5 && (sched_s5 == s[MDO_SCHED_W-1:0])}
            - {{MDO_SLOT_W{1'b0}}, ctl_pop && (rcv_ctl_sched == s[MDO_SCHED_W-1:0])}
            - {{MDO_SLOT_W{1'b0}}, cpl_pop && (rcv_cpl_sched == s[MDO_SCHED_W-1:0])}
            - ((withdraw_sched_q == s[MDO_SCHED_W-1:0]) ?
               {{(MDO_SLOT_W - 3) {1'b0}}, withdraw_count_q} : {(MDO_SLOT_W + 1) {1'b0}});
      end
    end
  end

  always @(*) begin
    for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin
      busy[s] = (held_q[s] != {(MDO_SLOT_W + 1) {1'b0}}) | pf_busy[s] |
          (issue_active && (issue_sched == s[MDO_SCHED_W-1:0]));
    end
  end

  assign rcv_busy = busy;

  wire unused_recv = (|read_count) | (|write_count) | (|fullq_count) | read_in_ready |
      write_in_ready | fullq_in_ready | ctl_in_ready | cpl_in_ready | index_in_ready |
      unpost_in_ready | (|fence_count) | (|free_count) | (|owe_count) | (|issue_count) |
      free_init_done | front_busy | (|dsc_opcode[0]) | pf_req_room | (|old_st) | issue_chunk_req |
      issue_free_valid | pf_free_valid | (|match_count) | (|decision_count) | (|fence_word[7:0]);

endmodule
