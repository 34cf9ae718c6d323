// Tag matcher, placeholder

module mdo_matcher (
    clk,
    rst_n,
    mat_init_done,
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
    rcv_unpost_slot
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  output wire mat_init_done;
  input wire rcv_post_valid;
  output wire mat_post_ready;
  input wire [MDO_SLOT_W-1:0] rcv_post_slot;
  input wire [MDO_SCHED_W-1:0] rcv_post_sched;
  input wire [MDO_COMM_W-1:0] rcv_post_comm;
  input wire [MDO_RANK_W-1:0] rcv_post_rank;
  input wire [MDO_TAG_W-1:0] rcv_post_tag;
  input wire rcv_post_any_source;
  input wire rcv_post_any_tag;
  output wire mat_post_done_valid;
  output wire mat_post_done_ok;
  output wire [MDO_SLOT_W-1:0] mat_post_done_slot;
  input wire rcv_match_valid;
  output wire mat_match_ready;
  input wire [MDO_COMM_W-1:0] rcv_match_comm;
  input wire [MDO_RANK_W-1:0] rcv_match_rank;
  input wire [MDO_TAG_W-1:0] rcv_match_tag;
  input wire [7:0] rcv_match_id;
  output wire mat_decision_valid;
  output wire mat_decision_found;
  output wire [MDO_SLOT_W-1:0] mat_decision_slot;
  output wire [7:0] mat_decision_id;
  input wire rcv_unpost_valid;
  output wire mat_unpost_ready;
  input wire [MDO_SLOT_W-1:0] rcv_unpost_slot;

  // Not built yet: every output is tied off and no request is accepted.
  assign mat_init_done = 1'b1;
  assign mat_post_ready = 0;
  assign mat_post_done_valid = 0;
  assign mat_post_done_ok = 0;
  assign mat_post_done_slot = 0;
  assign mat_match_ready = 0;
  assign mat_decision_valid = 0;
  assign mat_decision_found = 0;
  assign mat_decision_slot = 0;
  assign mat_decision_id = 0;
  assign mat_unpost_ready = 0;

endmodule
