// Receive protocol engine, placeholder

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
    xp_rcv_rd_done_valid,
    xp_rcv_rd_done_slot,
    xp_rcv_rd_done_error,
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
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    rcv_cpl_sched,
    rcv_cpl_vertex,
    abt_aborting,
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
  input wire xp_rcv_rd_done_valid;
  input wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  input wire xp_rcv_rd_done_error;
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
  output wire rcv_cpl_valid;
  input wire rsv_rcv_cpl_ready;
  output wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] rcv_busy;
  output wire rcv_abort_valid;
  output wire [MDO_SCHED_W-1:0] rcv_abort_sched;
  output wire [MDO_ERR_W-1:0] rcv_abort_error;
  output wire rcv_cnt_stale;
  output wire rcv_cnt_unmatched;

  // Not built yet: every output is tied off and no request is accepted.
  assign rcv_init_done = 1'b1;
  assign rcv_dsp_ready = 0;
  assign rcv_back_valid = 0;
  assign rcv_back_sched = 0;
  assign rcv_back_vertex = 0;
  assign rcv_post_valid = 0;
  assign rcv_post_slot = 0;
  assign rcv_post_sched = 0;
  assign rcv_post_comm = 0;
  assign rcv_post_rank = 0;
  assign rcv_post_tag = 0;
  assign rcv_post_any_source = 0;
  assign rcv_post_any_tag = 0;
  assign rcv_match_valid = 0;
  assign rcv_match_comm = 0;
  assign rcv_match_rank = 0;
  assign rcv_match_tag = 0;
  assign rcv_match_id = 0;
  assign rcv_unpost_valid = 0;
  assign rcv_unpost_slot = 0;
  assign rcv_msg_ready = 0;
  assign rcv_ctl_valid = 0;
  assign rcv_ctl_peer = 0;
  assign rcv_ctl_sched = 0;
  assign rcv_ctl_data = 0;
  assign rcv_rd_valid = 0;
  assign rcv_rd_peer = 0;
  assign rcv_rd_sched = 0;
  assign rcv_rd_slot = 0;
  assign rcv_rd_remote_addr = 0;
  assign rcv_rd_local_addr = 0;
  assign rcv_rd_bytes = 0;
  assign rcv_rd_reduce = 0;
  assign rcv_rd_chunk = 0;
  assign rcv_rd_format = 0;
  assign rcv_rd_operator = 0;
  assign rcv_rd_saturate = 0;
  assign rcv_chunk_valid = 0;
  assign rcv_chunk_sched = 0;
  assign rcv_chunk_addr = 0;
  assign rcv_chunk_bytes = 0;
  assign rcv_chunk_free_valid = 0;
  assign rcv_chunk_free_id = 0;
  assign rcv_cpl_valid = 0;
  assign rcv_cpl_sched = 0;
  assign rcv_cpl_vertex = 0;
  assign rcv_busy = 0;
  assign rcv_abort_valid = 0;
  assign rcv_abort_sched = 0;
  assign rcv_abort_error = 0;
  assign rcv_cnt_stale = 0;
  assign rcv_cnt_unmatched = 0;

endmodule
