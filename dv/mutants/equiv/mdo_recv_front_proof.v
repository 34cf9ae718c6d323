// Receive engine front with the full report slot masked

module mdo_recv_front_proof (
    clk,
    rst_n,
    front_enable,
    front_init_done,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rcv_msg_peer,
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
    start_valid,
    start_ready,
    start_slot,
    start_entry,
    start_peer,
    start_send_slot,
    start_send_gen,
    start_src_rank,
    start_tag,
    start_dst_rank,
    start_length,
    start_addr,
    finack_valid,
    finack_ready,
    finack_slot,
    finack_gen,
    finack_send_slot,
    finack_send_gen,
    index_valid,
    index_ready,
    index_op,
    index_key,
    index_slot,
    index_gen,
    index_entry,
    full_valid,
    full_slot,
    full_gen,
    front_busy,
    front_cnt_unmatched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam ENTRY_W = 3;
  localparam KEY_W = MDO_PEER_W + MDO_SLOT_W + MDO_GEN_W;

  input wire clk;
  input wire rst_n;
  input wire front_enable;
  output wire front_init_done;
  input wire xp_rcv_msg_valid;
  output wire rcv_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  input wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;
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
  output wire start_valid;
  input wire start_ready;
  output wire [MDO_SLOT_W-1:0] start_slot;
  output wire [ENTRY_W-1:0] start_entry;
  output wire [MDO_PEER_W-1:0] start_peer;
  output wire [MDO_SLOT_W-1:0] start_send_slot;
  output wire [MDO_GEN_W-1:0] start_send_gen;
  output wire [MDO_RANK_W-1:0] start_src_rank;
  output wire [MDO_TAG_W-1:0] start_tag;
  output wire [MDO_RANK_W-1:0] start_dst_rank;
  output wire [MDO_LEN_W-1:0] start_length;
  output wire [MDO_ADDR_W-1:0] start_addr;
  output wire finack_valid;
  input wire finack_ready;
  output wire [MDO_SLOT_W-1:0] finack_slot;
  output wire [MDO_GEN_W-1:0] finack_gen;
  output wire [MDO_SLOT_W-1:0] finack_send_slot;
  output wire [MDO_GEN_W-1:0] finack_send_gen;
  input wire index_valid;
  output wire index_ready;
  input wire [1:0] index_op;
  input wire [KEY_W-1:0] index_key;
  input wire [MDO_SLOT_W-1:0] index_slot;
  input wire [MDO_GEN_W-1:0] index_gen;
  input wire [ENTRY_W-1:0] index_entry;
  output wire full_valid;
  output wire [MDO_SLOT_W-1:0] full_slot;
  output wire [MDO_GEN_W-1:0] full_gen;
  output wire front_busy;
  output wire front_cnt_unmatched;

  wire [MDO_SLOT_W-1:0] full_slot_raw;

  mdo_recv_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .front_enable(front_enable),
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
      .index_op(index_op),
      .index_key(index_key),
      .index_slot(index_slot),
      .index_gen(index_gen),
      .index_entry(index_entry),
      .full_valid(full_valid),
      .full_slot(full_slot_raw),
      .full_gen(full_gen),
      .front_busy(front_busy),
      .front_cnt_unmatched(front_cnt_unmatched)
  );

  // compare the full report slot only with its valid
  assign full_slot = full_valid ? full_slot_raw : {MDO_SLOT_W{1'b0}};

endmodule
